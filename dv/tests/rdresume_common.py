from dv.model import bridge as bm


def check_no_okay_after_flush_error(env, handle, what, beats_per_line):
    """Once a piece of a burst has ended SLVERR in the flush, no later piece may be OKAY."""
    pieces = [handle.rresp[index:index + beats_per_line]
              for index in range(0, len(handle.rresp), beats_per_line)]
    if len(handle.rresp) != handle.expect.length:
        env.error(f"{what}: got {len(handle.rresp)} of {handle.expect.length} beats")
        return
    first_error = next((number for number, beats in enumerate(pieces)
                        if bm.SLVERR in beats), None)
    if first_error is None:
        env.error(f"{what}: no piece ended SLVERR, so the flush came after the last piece "
                  f"had taken a tracker and the case was not reached")
        return
    late = [number for number, beats in enumerate(pieces)
            if number > first_error and bm.OKAY in beats]
    env.log.info("%s: %d pieces OKAY before the first SLVERR piece, %d OKAY after it",
                 what, first_error, len(late))
    if late:
        env.error(f"{what}: {len(late)} pieces returned OKAY after the SLVERR piece "
                  f"{first_error}, the first of them piece {late[0]}")
