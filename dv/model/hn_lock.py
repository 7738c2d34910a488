from collections import namedtuple
from itertools import permutations

from dv.model.hn_flit import OP_LOCK, OP_LOCK_GRANT, OP_UNLOCK, describe

LOCKS_PER_AGENT = 4
PAGE_SHIFT = 12
PAGE_MASK = 0x0FFF_FFFF
STATE_LIMIT = 2048
TRAIL = 128  # lock events kept, more than the lock messages the home can hold before the unit takes them

# One hypothesis about the lock unit. queues: sorted tuple of (line, nodes), a node being (agent, txn)
# and the first node the holder. due: lock-grants decided and not yet seen, as (agent, txn, line, err).
LockState = namedtuple("LockState", ["queues", "due", "errors"])


def page_of(line):
    return (line >> PAGE_SHIFT) & PAGE_MASK


def in_window(line, window):
    base, limit = window
    return base <= page_of(line) <= limit


class LockModel:
    """Reference of the lock unit, driven by the lock and unlock flits at the pins and the lock-grants seen.

    The messages of one cycle are taken in every order, because the order of two agents' messages in
    one cycle is free. Messages of a later cycle are taken after them, so the queue of a lock keeps
    the arrival order at the pins. A lock-grant that no hypothesis has due is an error, which catches
    a lost, duplicated or early grant and a hand-off out of order.
    """

    def __init__(self, num_agents, window=(PAGE_MASK, 0)):
        self.num_agents = num_agents
        self.window = window
        self.states = {LockState((), frozenset(), 0)}
        self.batch = []
        self.batch_cycle = None
        self.down = set()
        self.errors = []
        self.holder = {}  # line -> agent, from the lock-grant seen to that agent's unlock flit
        self.granted = 0  # lock-grants without err seen
        self.refused = 0  # lock-grants with err seen
        self.history = []
        self.broken = False
        self.trail = []  # (states before, agents down before, event) since the last link event or window change

    def error(self, cycle, text):
        self.errors.append(f"cycle {cycle}: lock unit: {text}")

    # QUEUE STEPS
    @staticmethod
    def _queue(state, line):
        for key, nodes in state.queues:
            if key == line:
                return nodes
        return ()

    @staticmethod
    def _with_queue(state, line, nodes):
        queues = tuple(item for item in state.queues if item[0] != line)
        if nodes:
            queues = tuple(sorted(queues + ((line, nodes),)))
        return state._replace(queues=queues)

    def _nodes_of(self, state, agent):
        return sum(1 for _, nodes in state.queues for node in nodes if node[0] == agent)

    def _lock(self, state, agent, txn, line):
        nodes = self._queue(state, line)
        waits = any(node[0] == agent for node in nodes[1:])
        if not in_window(line, self.window) or waits or self._nodes_of(state, agent) >= LOCKS_PER_AGENT:
            return state._replace(due=state.due | {(agent, txn, line, True)}, errors=state.errors + 1)
        state = self._with_queue(state, line, nodes + ((agent, txn),))
        if not nodes:
            state = state._replace(due=state.due | {(agent, txn, line, False)})
        return state

    def _hand_on(self, state, line, nodes):
        state = self._with_queue(state, line, nodes)
        if nodes and nodes[0][0] not in self.down:
            state = state._replace(due=state.due | {(nodes[0][0], nodes[0][1], line, False)})
        return state

    def _unlock(self, state, agent, line):
        nodes = self._queue(state, line)
        if not nodes or nodes[0][0] != agent:
            return state._replace(errors=state.errors + 1)
        return self._hand_on(state, line, nodes[1:])

    def _take(self, state, message):
        agent, op, txn, line = message
        if op == OP_LOCK:
            return self._lock(state, agent, txn, line)
        return self._unlock(state, agent, line)

    # EVENTS
    def arrive(self, cycle, agent, msg):
        """A lock or unlock flit on the REQ pins of agent in cycle."""
        if msg.op not in (OP_LOCK, OP_UNLOCK):
            raise ValueError(f"not a lock message: {describe(msg)}")
        if self.batch_cycle is not None and cycle != self.batch_cycle:
            self._flush()
        self.batch_cycle = cycle
        self.batch.append((agent, msg.op, msg.txn, msg.line))
        self._note(cycle, f"agent {agent} {describe(msg)}")
        if msg.op == OP_UNLOCK and self.holder.get(msg.line) == agent:
            del self.holder[msg.line]

    def _flush(self):
        if not self.batch:
            self.batch_cycle = None
            return
        batch = tuple(self.batch)
        self._remember(("batch", batch))
        after = self._take_batch(self.states, batch)
        if len(after) > STATE_LIMIT:
            self.error(self.batch_cycle, f"more than {STATE_LIMIT} hypotheses; the lock unit is no longer checked")
            self.broken = True
        self.states = after
        self.batch = []
        self.batch_cycle = None

    def _take_batch(self, states, batch):
        after = set()
        for state in states:
            for order in self._orders(batch):
                current = state
                for message in order:
                    current = self._take(current, message)
                after.add(current)
        return after

    def _remember(self, event):
        self.trail.append((self.states, frozenset(self.down), event))
        if len(self.trail) > TRAIL:
            del self.trail[0]

    @staticmethod
    def _orders(batch):
        """Orders of one cycle's messages that can differ: only messages of one lock change each other."""
        by_line = {}
        for message in batch:
            by_line.setdefault(message[3], []).append(message)
        orders = [[]]
        for group in by_line.values():
            orders = [done + list(order) for done in orders for order in set(permutations(group))]
        return orders

    def grant(self, cycle, agent, msg):
        """A lock-grant seen on the RSP pins of agent."""
        self._flush()
        self._note(cycle, f"lock-grant to agent {agent} {describe(msg)}")
        if msg.op != OP_LOCK_GRANT:
            raise ValueError(f"not a lock-grant: {describe(msg)}")
        if msg.err:
            self.refused += 1
        else:
            self.granted += 1
            holder = self.holder.get(msg.line)
            if holder is not None:
                self.error(cycle, f"lock {msg.line:#x} granted to agent {agent} while agent {holder} holds it "
                                  f"(no unlock seen since its grant)")
            self.holder[msg.line] = agent
        if agent in self.down:
            self.error(cycle, f"lock-grant to agent {agent}, whose link is down")
        if self.broken:
            return
        key = (agent, msg.txn, msg.line, msg.err)
        self._remember(("grant", key))
        after = self._seen(self.states, key)
        if not after:
            kind = "lock-grant with err" if msg.err else "lock-grant"
            self.error(cycle, f"{kind} to agent {agent} txn={msg.txn} lock {msg.line:#x} is due in no order of "
                              f"the lock messages seen (lost, duplicated, early or out of arrival order)\n"
                              f"{self.describe()}")
            self.broken = True
            return
        self.states = after

    @staticmethod
    def _seen(states, key):
        return {state._replace(due=state.due - {key}) for state in states if key in state.due}

    def link_down(self, cycle, agent):
        """The agent's nodes leave their queues; a lock it holds goes to the next node."""
        self._flush()
        self._note(cycle, f"link of agent {agent} down")
        for line in [line for line, who in self.holder.items() if who == agent]:
            del self.holder[line]
        after = set()
        down = set(self.down)
        # Placed ahead of the last messages, which then find the removals done, or after all of them
        for start in range(len(self.trail) + 1):
            if start < len(self.trail):
                states, self.down, _ = self.trail[start]
                self.down = set(self.down)
            else:
                states, self.down = self.states, set(down)
            self.down.add(agent)
            states = {self._remove(state, agent) for state in states}
            for _, _, event in self.trail[start:]:
                kind, what = event
                if kind == "batch":
                    states = self._take_batch(states, tuple(m for m in what if m[0] != agent))
                else:
                    states = self._seen(states, what)
            after |= states
        self.down = down | {agent}
        self.trail = []
        if not self.broken and len(after) > STATE_LIMIT:
            self.error(cycle, f"more than {STATE_LIMIT} hypotheses; the lock unit is no longer checked")
            self.broken = True
        self.states = after

    def _remove(self, state, agent):
        state = state._replace(due=frozenset(item for item in state.due if item[0] != agent))
        for line, nodes in state.queues:
            if not any(node[0] == agent for node in nodes):
                continue
            kept = tuple(node for node in nodes if node[0] != agent)
            if nodes[0][0] == agent:
                state = self._hand_on(state, line, kept)
            else:
                state = self._with_queue(state, line, kept)
        return state

    def link_up(self, agent):
        self._flush()
        self.down.discard(agent)
        self.trail = []

    def set_window(self, base, limit):
        self._flush()
        self.trail = []
        self.window = (base & PAGE_MASK, limit & PAGE_MASK)

    # QUERIES
    def settled(self):
        """Every decided lock-grant has been seen, in some hypothesis."""
        self._flush()
        return any(not state.due for state in self.states)

    def error_counts(self):
        """Lock errors (error answers and stale unlocks) in the hypotheses with nothing due."""
        self._flush()
        return sorted({state.errors for state in self.states if not state.due})

    def holders(self):
        return dict(self.holder)

    def describe(self):
        lines = [f"{len(self.states)} hypotheses"]
        for state in list(self.states)[:3]:
            queues = ", ".join(f"{line:#x}: {list(nodes)}" for line, nodes in state.queues) or "none"
            lines.append(f"  queues {queues}; due {sorted(state.due)}; errors {state.errors}")
        lines.append("  recent events:")
        lines += [f"    {event}" for event in self.history[-16:]]
        return "\n".join(lines)

    def _note(self, cycle, text):
        self.history.append(f"cycle {cycle}: {text}")
        if len(self.history) > 64:
            del self.history[:32]

    def final(self, cycle):
        self._flush()
        if self.broken:
            return
        if not any(not state.due for state in self.states):
            self.error(cycle, f"lock-grants never sent\n{self.describe()}")
