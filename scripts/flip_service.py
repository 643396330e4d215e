#!/usr/bin/env python3
# ============================================================================
# flip_service.py
# Flip storage depth and deadline of one macro class
# ============================================================================
"""Check the flip storage bound of the specification (section 9.2).

A cycle-exact model of one class of the receive store at full rate: the
stream reads word a - 2652 in cycle a + 2 and writes word a in cycle a + 3 on
macros 5a .. 5a + 4 (mod 52), and the engine starts a flip when it holds one
and its macro is free in this cycle and the next. The script checks the
service bound S(L) over all 52 stream phases, then places the flips of one
slot as late as the offer rules allow and those of the next slot as early,
and prints the closed-form depth and backlog beside the enumerated ones.

Usage: scripts/flip_service.py [IN,OUT ...]
"""

import sys

MACROS = 52
PIECES = 5
SLOT = 136
INNER_LAST = 94  # last slot cycle in which an inner flip is offered
SERVICE_ROUND = 20  # flips per 52 cycles of a busy class
READ_AFTER_SLOT = 71  # first word of the block read after its last slot

# ============================================================================
# Closed form
# ============================================================================


def service(cycles):
    return max(0, SERVICE_ROUND * cycles // MACROS - 1)


def slot_tail(start, budget_in, budget_out):
    left = SLOT - start
    return min(left, min(budget_out, left) + min(budget_in, max(0, INNER_LAST + 1 - start)))


def depth_bound(budget_in, budget_out):
    total = budget_in + budget_out
    worst = max(min(last, total) - service(last) for last in range(SLOT + 1))
    for start in range(SLOT + 1):
        tail = slot_tail(start, budget_in, budget_out)
        for last in range(SLOT + 1):
            worst = max(worst, tail + min(last, total) - service(SLOT - start + last))
    return worst + 1


def backlog_bound(budget_in, budget_out):
    return max(slot_tail(s, budget_in, budget_out) - service(SLOT - s) for s in range(SLOT + 1))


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


def run(phase, stored, length):
    """stored: cycle -> flips stored. Returns occupancy per cycle and writes."""
    busy = stream_busy(phase, length)
    count = 0
    writing = False
    occupancy = []
    writes = []
    for cycle in range(length):
        count += stored.get(cycle, 0)
        occupancy.append(count)
        if writing:
            writes.append(cycle)
            writing = False
        elif count > 0 and not busy[cycle] and not busy[cycle + 1]:
            count -= 1
            writing = True
    return occupancy, writes


def service_check(limit=300):
    for cycles in range(1, limit):
        for phase in range(MACROS):
            stored = {0: 10 * limit}
            _, writes = run(phase, stored, limit + 20)
            for start in range(0, 20):
                landed = sum(1 for c in writes if start <= c < start + cycles)
                if landed < service(cycles):
                    return cycles
    return None


def worst_slots(budget_in, budget_out):
    peak = 0
    backlog = 0
    landing = 0
    for phase in range(MACROS):
        offers = set()
        cycle = SLOT - 1
        for _ in range(budget_out):
            offers.add(cycle)
            cycle -= 1
        cycle = min(cycle, INNER_LAST)
        for _ in range(budget_in):
            while cycle in offers:
                cycle -= 1
            offers.add(cycle)
            cycle -= 1
        cycle = SLOT
        for _ in range(budget_in + budget_out):
            offers.add(cycle)
            cycle += 1
        stored = {c + 2: 1 for c in offers}
        occupancy, writes = run(phase, stored, 3 * SLOT)
        peak = max(peak, max(occupancy))
        backlog = max(backlog, occupancy[SLOT + 1])
        landing = max(landing, writes[budget_in + budget_out - 1] - (SLOT - 1))
    return peak, backlog, landing


# ============================================================================
# Report
# ============================================================================


def main():
    pairs = [tuple(int(v) for v in arg.split(",")) for arg in sys.argv[1:]]
    if not pairs:
        pairs = [(32, 12), (28, 12), (24, 12), (20, 12), (20, 8), (16, 8), (12, 6), (8, 4)]
    failed = service_check()
    print("service bound S(L) = 20 L / 52 - 1:", "holds" if failed is None else f"fails at L = {failed}")
    print("in  out  depth  peak  backlog bound  backlog  last landing")
    status = 0 if failed is None else 1
    for budget_in, budget_out in pairs:
        depth = depth_bound(budget_in, budget_out)
        bound = backlog_bound(budget_in, budget_out)
        peak, backlog, landing = worst_slots(budget_in, budget_out)
        print(f"{budget_in:3d} {budget_out:4d} {depth:6d} {peak:5d} {bound:14d} {backlog:8d} {landing:13d}")
        if peak > depth or backlog > bound or landing >= READ_AFTER_SLOT:
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
