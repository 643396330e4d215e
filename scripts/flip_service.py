#!/usr/bin/env python3
# ============================================================================
# flip_service.py
# Flip service bound and deadline of the engines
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

It then models one engine of seven macros whose buffer holds every flip, as
a flip path without stores ahead of the engines would need. A burst stream
that keeps every count rule (both halves of a slot at their fastest on all
seven macros) gives the largest buffer fill, and a tail stream (the last
half's budget in its last Chien decodes, beside the other lane's last inner
rounds) the last write of a block's flips after the boundary B of its last
half. Both are reported beside the budget bound of seven macros at 33 flips
each and are not part of the exit status.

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
OUTER_DONE = 127  # last result of an outer half after its boundary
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
    passed = depth - 1
    half = least_cycles(depth + BUDGET_IN + BUDGET_OUT)
    tail = least_cycles(depth + round_in + round_out)
    offer = OUTER_DONE + FLIP_LATENCY
    return max(half, offer + tail) + passed + TAKE_TO_LAND, half, tail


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
# Engine buffer
# ============================================================================

ENGINES = 8
PICK_SLOTS = 2
INNER_RESULT = 16  # positions of one inner result
OUTER_RESULT = 8  # positions of one outer decode
ROUND_RESULTS = 8  # inner results of one round
CHIEN_ROUND = 4  # outer decodes of one round
ENTRY_BITS = 8 + 6 + 1 + 3  # macro row, bit, payload mark, macro within the engine


def engine_macros(engine):
    return (MACROS - engine + ENGINES - 1) // ENGINES


def macro_busy(phase, macro, length):
    busy = [False] * (length + 2)
    for word in range(-MACROS - 10, length + MACROS):
        cycle = word - phase
        if any((PIECES * word + j) % MACROS == macro for j in range(PIECES)):
            for c in (cycle + 2, cycle + 3):
                if 0 <= c < len(busy):
                    busy[c] = True
    return busy


def spread(total, per_result):
    """Split total flips into results of at most per_result flips."""
    results = []
    while total > 0:
        take = min(total, per_result)
        results.append(take)
        total -= take
    return results


def burst_arrivals(engine, inner_start, outer_start, round_in, round_out):
    """Flips per cycle on one engine: both halves of a slot at their fastest.

    The inner half puts its round budget on every macro of the engine in the
    last results of round 0 and the first of round 1, and the rest of its half
    budget in the first results of round 2. The outer half puts its rounds of
    Chien decodes, one decode a cycle, until its half budget is spent. Every
    count rule of the halves holds: the inner flips beyond the group budgets'
    128 crossings lie on inner parity bits, within the cap.
    """
    count = engine_macros(engine)
    arrivals = {}

    def add(cycle, flips):
        arrivals[cycle] = arrivals.get(cycle, 0) + flips

    rounds = [round_in, round_in, BUDGET_IN - 2 * round_in]
    for index, per_class in enumerate(rounds):
        loads = spread(per_class * count, INNER_RESULT)
        first = index * ROUND_RESULTS
        if index == 0:
            first = ROUND_RESULTS - len(loads)
        for k, flips in enumerate(loads):
            add(inner_start + first + k, flips)
    left = BUDGET_OUT * count
    cycle = outer_start
    while left > 0:
        per_round = min(round_out * count, CHIEN_ROUND * OUTER_RESULT, left)
        for flips in spread(per_round, OUTER_RESULT):
            add(cycle, flips)
            cycle += 1
        left -= per_round
    return arrivals, count


def engine_peak(phase, engine, arrivals, count, length=3 * SLOT, loaded=None):
    """Largest number of flips held by one engine under its pick rules, and
    the cycle of the last write.

    Flips enter the buffer in their arrival cycle and spread over the loaded
    macros in turn. Each pick slot starts, every cycle, its oldest flip whose
    macro has no stream access in that cycle and the next and no flip in
    progress.
    """
    if loaded is None:
        loaded = list(range(count))
    busy = [macro_busy(phase, ENGINES * j + engine, length + 4) for j in range(count)]
    held = []
    free_at = [0] * count
    turn = 0
    peak = 0
    last = 0
    for cycle in range(length):
        for _ in range(arrivals.get(cycle, 0)):
            held.append(loaded[turn % len(loaded)])
            turn += 1
        peak = max(peak, len(held))
        for slot in range(PICK_SLOTS):
            for index, macro in enumerate(held):
                if macro % PICK_SLOTS != slot:
                    continue
                if free_at[macro] <= cycle and not busy[macro][cycle] and not busy[macro][cycle + 1]:
                    free_at[macro] = cycle + 2
                    last = cycle + 1
                    del held[index]
                    break
    return peak, last


def tail_arrivals(count, inner_first, round_in, round_out):
    """Flips per cycle on one engine in the slot of a block's last half,
    from the boundary B on.

    The other lane's inner half puts its last three rounds (round budget,
    round budget, rest of the half budget) on every loaded macro from
    inner_first on. The last half puts its half budget on them in its last
    Chien decodes, the last one at OUTER_DONE, and its flips are offered
    FLIP_LATENCY later.
    """
    arrivals = {}

    def add(cycle, flips):
        arrivals[cycle] = arrivals.get(cycle, 0) + flips

    rounds = [round_in, round_in, BUDGET_IN - 2 * round_in]
    for index, per_class in enumerate(rounds):
        for k, flips in enumerate(spread(per_class * count, INNER_RESULT)):
            add(inner_first + index * ROUND_RESULTS + k, flips)
    decodes = []
    left = BUDGET_OUT * count
    while left > 0:
        per_round = min(round_out * count, CHIEN_ROUND * OUTER_RESULT, left)
        decodes += spread(per_round, OUTER_RESULT)
        left -= per_round
    for k, flips in enumerate(reversed(decodes)):
        add(OUTER_DONE + FLIP_LATENCY - k, flips)
    return arrivals


def engine_tail(round_in, round_out):
    """Worst last write after B of the tail stream, over phases, inner
    offsets and the choice of loaded macros: all of the engine, or the four
    of pick slot 0."""
    count = engine_macros(0)
    choices = [list(range(count)), list(range(0, count, PICK_SLOTS))]
    worst = (0, 0, 0)
    for loaded in choices:
        for inner_first in range(13 + 40, 13 + 57, 4):
            arrivals = tail_arrivals(len(loaded), inner_first, round_in, round_out)
            for phase in range(MACROS):
                _, last = engine_peak(phase, 0, arrivals, count, 2 * SLOT + 64, loaded)
                if last > worst[0]:
                    worst = (last, phase, len(loaded))
    return worst


def engine_buffer(round_in, round_out, offsets=range(-24, 25, 4)):
    """Worst peak of the burst stream over stream phases and half offsets."""
    worst = (0, 0, 0, 0)
    for offset in offsets:
        arrivals, count = burst_arrivals(0, 40, 40 + offset, round_in, round_out)
        for phase in range(MACROS):
            peak, last = engine_peak(phase, 0, arrivals, count)
            if peak > worst[0]:
                worst = (peak, last - 40, phase, offset)
    return worst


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
    print()
    print("engine buffers holding every flip, both halves of a slot on one engine of 7 macros")
    print("round in  round out  budget bound  burst peak  bits, 8 engines  tail last write  read")
    for _, round_in, round_out in sets[:1]:
        bound = engine_macros(0) * (BUDGET_IN + BUDGET_OUT)
        peak, _, _, _ = engine_buffer(round_in, round_out)
        last, _, _ = engine_tail(round_in, round_out)
        bits = ENGINES * peak * ENTRY_BITS
        print(f"{round_in:8d} {round_out:10d} {bound:13d} {peak:11d} {bits:16d} {last:16d}  "
              f"{READ_AFTER_BOUNDARY}{'  misses the read' if last >= READ_AFTER_BOUNDARY else ''}")
    return status


if __name__ == "__main__":
    sys.exit(main())
