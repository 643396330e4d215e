#!/usr/bin/env python3
# ============================================================================
# flip_service.py
# Flip storage depth and deadline of one macro class
# ============================================================================
"""Check the flip storage bound of the specification (section 9.2).

A cycle-exact model of one class of the receive store at full rate: the
stream reads word a - 2652 in cycle a + 2 and writes word a in cycle a + 3 on
macros 5a .. 5a + 4 (mod 52), and the engine starts a flip when it holds one
and its macro is free in this cycle and the next. A class takes at most one
flip every SPACING cycles, and the flips of a slot are offered from the slot's
first cycle up to LATE cycles after its last one. The script checks the
service bound S(L) over all 52 stream phases, then offers the flips of one
slot as late as allowed and those of the following slots as early as allowed,
and prints the closed-form depth and last landing bound (with the backlog B
and the drain L of the specification) beside the enumerated peak and the last
landing of the first slot's flips after that slot. The last column gives the
landing bound if the next slot's flips could be taken ahead of the slot's last
flip, as they could be without the age order of the requester.

Usage: scripts/flip_service.py [IN,OUT ...]
"""

import sys

MACROS = 52
PIECES = 5
SLOT = 136
SPACING = 2  # cycles between two flips taken into one class
LATE = 32  # cycles after its slot by which every flip of a slot is offered
SERVICE_ROUND = 20  # flips per 52 cycles of a busy class
READ_AFTER_SLOT = 71  # first word of the block read after its last slot

# ============================================================================
# Closed form
# ============================================================================


def service(cycles):
    return max(0, SERVICE_ROUND * cycles // MACROS - 1)


def window_flips(cycles, budget):
    """Most flips of one class offered in any window of `cycles` cycles."""
    most = 0
    for offset in range(SLOT):
        flips = 0
        slot = -1
        while slot * SLOT <= offset + cycles:
            first = max(offset, slot * SLOT)
            last = min(offset + cycles - 1, slot * SLOT + SLOT - 1 + LATE)
            if last >= first:
                flips += min(budget, (last - first + SPACING) // SPACING)
            slot += 1
        most = max(most, flips)
    return min(most, (cycles + SPACING - 1) // SPACING)


def depth_bound(budget_in, budget_out):
    budget = budget_in + budget_out
    worst = max(window_flips(cycles, budget) - service(cycles) for cycles in range(1, 4 * SLOT + 1))
    return worst + 1


def last_backlog(budget_in, budget_out, next_slot=False):
    """Flips of a slot and the slots before it held when its last flip is offered.

    With next_slot, the flips of the following slot may be taken ahead of it,
    as they can be without the age order.
    """
    budget = budget_in + budget_out
    finish = SLOT - 1 + LATE
    worst = 0
    for cycles in range(1, 4 * SLOT + 1):
        flips = 0
        for slot in range(-4, 2 if next_slot else 1):
            first = max(finish - cycles + 1, slot * SLOT)
            last = min(finish, slot * SLOT + SLOT - 1 + LATE)
            if last >= first:
                flips += min(budget, (last - first + SPACING) // SPACING)
        worst = max(worst, min(flips, (cycles + SPACING - 1) // SPACING) - service(cycles))
    return worst


def last_landing(budget_in, budget_out, next_slot=False):
    """Bound on the last landing of a slot's flips, in cycles after the slot."""
    backlog = last_backlog(budget_in, budget_out, next_slot)
    cycles = 1
    while service(cycles) < backlog:
        cycles += 1
    return backlog, cycles, LATE + 2 + cycles


def stable(budget_in, budget_out):
    """A class drains a full slot of flips within a slot."""
    return budget_in + budget_out <= service(SLOT)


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


def worst_slots(budget_in, budget_out, slots=4):
    budget = budget_in + budget_out
    peak = 0
    landing = 0
    for phase in range(MACROS):
        # The slot before and the first slot as late as allowed
        last = SLOT - 1 + LATE
        offers = [last - SPACING * i for i in range(budget)]
        earlier = min(last - SLOT, min(offers) - SPACING)
        offers += [earlier - SPACING * i for i in range(budget)]
        for slot in range(1, slots):
            first = max(slot * SLOT, last + SPACING)
            offers += [first + SPACING * i for i in range(budget)]
            last = first + SPACING * (budget - 1)
        base = min(offers)
        stored = {}
        for cycle in offers:
            stored[cycle - base + 2] = stored.get(cycle - base + 2, 0) + 1
        occupancy, writes = run(phase, stored, (slots + 2) * SLOT + LATE)
        peak = max(peak, max(occupancy))
        landing = max(landing, writes[2 * budget - 1] - (SLOT - 1 - base))
    return peak, landing


# ============================================================================
# Report
# ============================================================================


def main():
    pairs = [tuple(int(v) for v in arg.split(",")) for arg in sys.argv[1:]]
    if not pairs:
        pairs = [(32, 12), (28, 12), (24, 12), (20, 13), (20, 12), (20, 8), (16, 8), (12, 6), (8, 4)]
    failed = service_check()
    print("service bound S(L) = 20 L / 52 - 1:", "holds" if failed is None else f"fails at L = {failed}")
    print("in  out  depth  peak  backlog  L  landing bound  last landing  without age order")
    status = 0 if failed is None else 1
    for budget_in, budget_out in pairs:
        if not stable(budget_in, budget_out):
            print(f"{budget_in:3d} {budget_out:4d}  budgets above the service of a slot, {service(SLOT)}")
            status = 1
            continue
        depth = depth_bound(budget_in, budget_out)
        peak, landing = worst_slots(budget_in, budget_out)
        backlog, drain, bound = last_landing(budget_in, budget_out)
        unordered = last_landing(budget_in, budget_out, next_slot=True)
        print(f"{budget_in:3d} {budget_out:4d} {depth:6d} {peak:5d} {backlog:8d} {drain:2d} {bound:14d} {landing:13d}"
              f"  {unordered[2]:3d} (B {unordered[0]}, L {unordered[1]})")
        if peak > depth or landing >= READ_AFTER_SLOT or bound >= READ_AFTER_SLOT:
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
