#!/usr/bin/env python3
# ============================================================================
# flip_service.py
# Flip service bound and deadline of the macro engines
# ============================================================================
"""Check the flip service bound and deadline of the specification (section 9.3).

A cycle-exact model of one macro of the receive store at full rate: the
stream reads word a - 2652 in cycle a + 2 and writes word a in cycle a + 3 on
macros 5a .. 5a + 4 (mod 52), and a flip reads its macro row in a cycle in
which the macro has no stream access in that cycle and the next, and writes
it back in the next. The script checks the service bound S(L) over all 52
stream phases, then prints the closed-form bounds of the specification for
the given queue depth and budgets beside the last landing that the model
gives for the tail of a block's last half: the queue and both round budgets
on one macro at once.

Every macro has an engine of its own that serves its queue in order, so no
flip is passed by a flip of another macro. The flip stores ahead of the
engines are modelled by flip_store.py.

Usage: scripts/flip_service.py [DEPTH,ROUND_IN,ROUND_OUT ...]

The first set is taken as the design's, and the script exits with an error if
the service bound fails, the model lands later than the closed form, or the
design's last landing bound reaches the read.
"""

import sys

MACROS = 52
PIECES = 5
SLOT = 136
SERVICE_ROUND = 20  # flips per 52 cycles of a busy macro
BUDGET_IN = 20
BUDGET_OUT = 13
OUTER_DONE = 130  # last result of an outer half after its boundary
FLIP_LATENCY = 6  # result to flip offer
TAKE_TO_LAND = 4  # earliest landing after a take
READ_AFTER_BOUNDARY = 206  # first word of the block read after the last half's boundary

# ============================================================================
# Closed form
# ============================================================================


def service(cycles):
    return max(0, SERVICE_ROUND * cycles // MACROS - 1)


def least_cycles(flips):
    cycles = 1
    while service(cycles) < flips:
        cycles += 1
    return cycles


def last_landing_bound(depth, round_in, round_out):
    """Last landing of a block's flips after its last half's boundary."""
    half = least_cycles(depth + BUDGET_IN + BUDGET_OUT)
    tail = least_cycles(depth + round_in + round_out)
    offer = OUTER_DONE + FLIP_LATENCY
    return max(half, offer + tail) + TAKE_TO_LAND, half, tail


# ============================================================================
# Cycle model
# ============================================================================


def stream_busy(phase, length):
    busy = [False] * (length + 2)
    for word in range(-MACROS - 10, length + MACROS):
        cycle = word - phase
        if any((PIECES * word + j) % MACROS == 0 for j in range(PIECES)):
            for c in (cycle + 2, cycle + 3):
                if 0 <= c < len(busy):
                    busy[c] = True
    return busy


def writes_of(phase, flips, length):
    """Cycles of the writes of flips queued from cycle 0 on one macro."""
    busy = stream_busy(phase, length)
    left = flips
    writing = False
    writes = []
    for cycle in range(length):
        if writing:
            writes.append(cycle)
            writing = False
        elif left > 0 and not busy[cycle] and not busy[cycle + 1]:
            left -= 1
            writing = True
    return writes


def service_check(limit=300):
    for cycles in range(1, limit):
        for phase in range(MACROS):
            writes = writes_of(phase, 10 * limit, limit + 20)
            for start in range(0, 20):
                landed = sum(1 for c in writes if start <= c < start + cycles)
                if landed < service(cycles):
                    return cycles
    return None


def tail_landing(flips):
    """Worst last write over all phases for flips queued at once on one macro."""
    return max(writes_of(phase, flips, 8 * SLOT)[flips - 1] for phase in range(MACROS))


# ============================================================================
# Report
# ============================================================================


def main():
    sets = [tuple(int(v) for v in arg.split(",")) for arg in sys.argv[1:]]
    if not sets:
        sets = [(4, 8, 8), (8, 8, 8), (8, 4, 4), (4, 6, 6), (8, 6, 6)]
    failed = service_check()
    print("service bound S(L) = 20 L / 52 - 1:", "holds" if failed is None else f"fails at L = {failed}")
    print(f"a slot puts at most {BUDGET_IN + BUDGET_OUT} flips on a macro, S({SLOT}) = {service(SLOT)}")
    print("depth  round in  round out  L(half)  L(tail)  tail model  last landing bound  read")
    status = 0 if failed is None else 1
    for index, (depth, round_in, round_out) in enumerate(sets):
        bound, half, tail = last_landing_bound(depth, round_in, round_out)
        model = tail_landing(depth + round_in + round_out)
        late = bound >= READ_AFTER_BOUNDARY
        print(f"{depth:5d} {round_in:9d} {round_out:10d} {half:8d} {tail:8d} {model:11d} {bound:19d}  "
              f"{READ_AFTER_BOUNDARY}{'  misses the read' if late else ''}")
        if model > tail or depth + BUDGET_IN + BUDGET_OUT > service(SLOT) or (index == 0 and late):
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
