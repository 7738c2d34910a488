from dv.model.hn_flit import OP_LOCK, OP_LOCK_GRANT, OP_UNLOCK, Msg
from dv.model.hn_lock import LockModel

WINDOW = (0x100, 0x100)
LOCK_A = 0x100040
LOCK_B = 0x100080
OUTSIDE = 0x200000


def model():
    return LockModel(4, WINDOW)


def lock(m, cycle, agent, txn, line=LOCK_A):
    m.arrive(cycle, agent, Msg(OP_LOCK, txn=txn, addr=line))


def unlock(m, cycle, agent, line=LOCK_A):
    m.arrive(cycle, agent, Msg(OP_UNLOCK, addr=line))


def grant(m, cycle, agent, txn, line=LOCK_A, err=False):
    m.grant(cycle, agent, Msg(OP_LOCK_GRANT, txn=txn, addr=line, err=err))


def test_grant_and_hand_off_in_arrival_order():
    m = model()
    lock(m, 1, 0, 5)
    lock(m, 2, 1, 6)
    lock(m, 3, 2, 7)
    grant(m, 4, 0, 5)
    unlock(m, 10, 0)
    grant(m, 12, 1, 6)
    unlock(m, 20, 1)
    grant(m, 22, 2, 7)
    unlock(m, 30, 2)
    m.final(40)
    assert not m.errors, m.errors
    assert m.granted == 3 and m.error_counts() == [0]


def test_hand_off_out_of_arrival_order_is_caught():
    m = model()
    lock(m, 1, 0, 5)
    lock(m, 2, 1, 6)
    lock(m, 3, 2, 7)
    grant(m, 4, 0, 5)
    unlock(m, 10, 0)
    grant(m, 12, 2, 7)
    assert m.errors


def test_same_cycle_order_is_free():
    for first in (1, 2):
        m = model()
        lock(m, 1, 0, 5)
        lock(m, 2, 1, 6)
        lock(m, 2, 2, 7)
        grant(m, 3, 0, 5)
        unlock(m, 9, 0)
        grant(m, 11, first, 5 + first)
        unlock(m, 15, first)
        other = 3 - first
        grant(m, 17, other, 5 + other)
        unlock(m, 20, other)
        m.final(30)
        assert not m.errors, m.errors


def test_grant_before_unlock_and_duplicate_grant_are_caught():
    m = model()
    lock(m, 1, 0, 5)
    lock(m, 2, 1, 6)
    grant(m, 3, 0, 5)
    grant(m, 4, 1, 6)
    assert m.errors
    m = model()
    lock(m, 1, 0, 5)
    grant(m, 3, 0, 5)
    grant(m, 4, 0, 5)
    assert m.errors


def test_errors_outside_window_waiting_twice_and_fifth_node():
    m = model()
    lock(m, 1, 0, 1, OUTSIDE)
    grant(m, 3, 0, 1, OUTSIDE, err=True)
    lines = [LOCK_A + 0x40 * index for index in range(5)]
    for index, line in enumerate(lines[:4]):
        lock(m, 10 + index, 1, 10 + index, line)
        grant(m, 20 + index, 1, 10 + index, line)
    lock(m, 30, 1, 20, lines[4])
    grant(m, 32, 1, 20, lines[4], err=True)
    lock(m, 40, 2, 30, lines[0])
    lock(m, 41, 2, 31, lines[0])
    grant(m, 43, 2, 31, lines[0], err=True)
    assert not m.errors, m.errors
    unlock(m, 50, 1, lines[0])
    grant(m, 52, 2, 30, lines[0])
    m.final(60)
    assert not m.errors, m.errors
    assert m.error_counts() == [3]


def test_relock_by_holder_queues_behind_its_own_node():
    m = model()
    lock(m, 1, 0, 5)
    grant(m, 3, 0, 5)
    lock(m, 5, 1, 6)
    lock(m, 6, 0, 7)
    unlock(m, 7, 0)
    grant(m, 9, 1, 6)
    unlock(m, 12, 1)
    grant(m, 14, 0, 7)
    m.final(20)
    assert not m.errors, m.errors


def test_stale_unlock_changes_nothing():
    m = model()
    lock(m, 1, 0, 5)
    grant(m, 3, 0, 5)
    unlock(m, 4, 1)
    lock(m, 5, 1, 6)
    unlock(m, 8, 0)
    grant(m, 10, 1, 6)
    m.final(20)
    assert not m.errors, m.errors
    assert m.error_counts() == [1]


def test_link_down_of_holder_and_waiter():
    m = model()
    lock(m, 1, 0, 5)
    grant(m, 3, 0, 5)
    lock(m, 4, 1, 6)
    lock(m, 5, 2, 7)
    lock(m, 6, 3, 8)
    m.link_down(8, 1)
    unlock(m, 10, 0)
    grant(m, 12, 2, 7)
    m.link_down(14, 2)
    grant(m, 16, 3, 8)
    m.final(30)
    assert not m.errors, m.errors
    m = model()
    lock(m, 1, 0, 5)
    lock(m, 4, 1, 6)
    m.link_down(8, 0)
    m.final(30)
    assert m.errors, "the waiter's hand-off after the holder's link-down must be due"


def test_message_waiting_at_link_down_is_decided_after_it():
    # Agent 1's second lock arrives while it waits, but is taken after the holder's link-down hands it the lock.
    m = model()
    lock(m, 1, 0, 5)
    grant(m, 2, 0, 5)
    lock(m, 3, 1, 6)
    lock(m, 4, 1, 7)
    m.link_down(8, 0)
    grant(m, 12, 1, 6)
    unlock(m, 20, 1)
    grant(m, 22, 1, 7)
    unlock(m, 30, 1)
    m.final(40)
    assert not m.errors, m.errors


def test_message_taken_before_link_down_keeps_its_error():
    m = model()
    lock(m, 1, 0, 5)
    grant(m, 2, 0, 5)
    lock(m, 3, 1, 6)
    lock(m, 4, 1, 7)
    grant(m, 6, 1, 7, err=True)
    m.link_down(8, 0)
    grant(m, 12, 1, 6)
    unlock(m, 20, 1)
    m.final(40)
    assert not m.errors, m.errors


def test_grant_to_a_node_removed_at_link_down_is_caught():
    m = model()
    lock(m, 1, 0, 5)
    grant(m, 2, 0, 5)
    lock(m, 3, 1, 6)
    m.link_down(8, 1)
    unlock(m, 10, 0)
    grant(m, 12, 1, 6)
    assert m.errors
