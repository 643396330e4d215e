#!/usr/bin/env python3
# ============================================================================
# flip_store.py
# Flip store fill and wait with one engine per macro
# ============================================================================
"""Cycle model of the flip path from the flip stores to the landings
(specification, sections 9.1 to 9.3).

The model follows the RTL cycle by cycle: the two flip stores of zf_xupd in
eight banks of decode order, the port choice of zf_xupd (outer heads first, a
candidate waits while a port register names its macro), the take rule of
zf_bufctl (a port is taken when its macro's queue has room and no lower port
offers to that macro) and one engine per macro (a queue of FLIP_QUEUE_DEPTH
entries served in order, a pick when the macro has no stream access in the
next two cycles and no read in progress, the read and the write in the two
cycles after the pick). Merges are left out, which can only delay a landing.

Streams repeat one slot pattern in every slot: an inner half and an outer
half, each within the count rules of section 7.3 (class budgets 20 and 13,
round budgets 8 and 8, inner cap 160, at most 16 inner flips and one outer
decode of at most 8 positions a cycle, outer decodes of four or more
positions counted in rounds of four). The script reports, over all 52 stream
phases, the largest fill of each store, the longest wait of a flip from its
store write to its landing, and the last landing of an outer half's flips
after the half's boundary B, which must come before B+206 when the half is
the last of its block.

Usage: scripts/flip_store.py [--slots N] [--seeds N]

The exit status is 1 if a store overflows or an outer flip lands at or after
READ_AFTER_BOUNDARY cycles from its half's boundary.
"""

import argparse
import random
import sys

MACROS = 52
PIECES = 5
PORTS = 8
BANKS = 8
DEPTH = 4
SLOT = 136
IN_STORE = 320
OUT_STORE = 272
BUDGET_IN = 20
BUDGET_OUT = 13
ROUND_IN = 8
ROUND_OUT = 8
INNER_CAP = 160
INNER_RESULT = 16  # flips of one inner result, four codewords
ROUND_RESULTS = 8  # inner results of one round
OUTER_RESULT = 8  # positions of one outer decode
CHIEN_ROUND = 4  # Chien decodes of one outer round
CHIEN_BUDGET = 16
OUTER_DECODES = 64
INNER_FIRST = 8  # first inner result after the boundary
OUTER_DONE = 130  # last outer result after the boundary, at the latest
OUTER_FIRST_DEC = 20  # first outer decode after the commit
OUTER_ROUND_CYCLES = 31  # search cycles of one Chien round
OUTER_ROUND_DEC = 6  # last search cycle of a round to its first decode
ROUND0_END = 28  # last search cycle of round 0 when the half ends at its latest
FLIP_LATENCY = 6  # result to flip store
READ_AFTER_BOUNDARY = 206  # first word of the block read after its last half's boundary

# ============================================================================
# Stream
# ============================================================================


def stream_busy(phase, length):
    """busy[m][c]: macro m has a stream read or write in cycle c."""
    busy = [[False] * length for _ in range(MACROS)]
    for word in range(-10, length + 10):
        cycle = word - phase
        for j in range(PIECES):
            macro = (PIECES * word + j) % MACROS
            for c in (cycle + 2, cycle + 3):
                if 0 <= c < length:
                    busy[macro][c] = True
    return busy


# ============================================================================
# Flip path
# ============================================================================


class Store:
    def __init__(self, size):
        self.size = size
        self.banks = [[] for _ in range(BANKS)]  # (position, macro, tag)
        self.write = 0
        self.peak = 0

    def push(self, macro, tag):
        self.banks[self.write % BANKS].append((self.write, macro, tag))
        self.write += 1

    def fill(self):
        heads = [bank[0][0] for bank in self.banks if bank]
        return self.write - min(heads) if heads else 0


def run(phase, slots, pattern, depth=DEPTH):
    """Run `slots` slots of one pattern; returns peaks, longest wait and the
    latest landing of an outer flip after the boundary of its slot."""
    length = (slots + 2) * SLOT
    busy = stream_busy(phase, length + 4)
    inner = Store(IN_STORE)
    outer = Store(OUT_STORE)
    arrivals = {}
    for slot in range(slots):
        base = slot * SLOT
        for cycle, macros, outer_flip in pattern:
            arrivals.setdefault(base + cycle + FLIP_LATENCY, []).append((macros, outer_flip, slot))

    port_valid = [False] * PORTS
    port_item = [None] * PORTS  # (macro, tag)
    take = [None] * PORTS
    queue = [[] for _ in range(MACROS)]
    reading = [None] * MACROS
    writing = [None] * MACROS
    longest = 0
    latest = 0
    for cycle in range(length):
        # Take rule, from the queue state at the start of the cycle
        inflight = {item[0] for item in take if item is not None}
        ready = [False] * PORTS
        seen = set()
        for p in range(PORTS):
            if not port_valid[p]:
                continue
            macro = port_item[p][0]
            room = depth - len(queue[macro]) - (1 if macro in inflight else 0)
            ready[p] = macro not in seen and room > 0
            seen.add(macro)
        # Engines: landings, picks
        for m in range(MACROS):
            if writing[m] is not None:
                store_cycle, slot, outer_flip = writing[m]
                longest = max(longest, cycle - store_cycle)
                if outer_flip:
                    latest = max(latest, cycle - slot * SLOT)
            picked = None
            if queue[m] and reading[m] is None and not busy[m][cycle + 1] and not busy[m][cycle + 2]:
                picked = queue[m].pop(0)
            writing[m] = reading[m]
            reading[m] = picked
        for item in take:
            if item is not None:
                queue[item[0]].append(item[1])
        take = [port_item[p] if port_valid[p] and ready[p] else None for p in range(PORTS)]
        # Port choice
        reg_macros = {port_item[p][0] for p in range(PORTS) if port_valid[p]}
        reg_free = [not port_valid[p] or ready[p] for p in range(PORTS)]
        out_heads = [bank[0] if bank else None for bank in outer.banks]
        in_heads = [bank[0] if bank else None for bank in inner.banks]
        out_free = [h is not None and reg_free[b] and h[1] not in reg_macros for b, h in enumerate(out_heads)]
        out_sel = [out_free[b] and not any(out_free[y] and out_heads[y][1] == out_heads[b][1] for y in range(b))
                   for b in range(BANKS)]
        in_free = [h is not None and reg_free[b] and h[1] not in reg_macros and not out_sel[b]
                   for b, h in enumerate(in_heads)]
        in_sel = []
        for b in range(BANKS):
            chosen = in_free[b]
            if chosen:
                macro = in_heads[b][1]
                if any(out_sel[y] and out_heads[y][1] == macro for y in range(BANKS)):
                    chosen = False
                if any(in_free[y] and in_heads[y][1] == macro for y in range(b)):
                    chosen = False
            in_sel.append(chosen)
        for b in range(BANKS):
            held = port_valid[b] and not ready[b]
            if out_sel[b]:
                _, macro, tag = outer.banks[b].pop(0)
                port_valid[b], port_item[b] = True, (macro, tag)
            elif in_sel[b]:
                _, macro, tag = inner.banks[b].pop(0)
                port_valid[b], port_item[b] = True, (macro, tag)
            elif not held:
                port_valid[b] = False
        # Store writes of this cycle's results
        for macros, outer_flip, slot in arrivals.get(cycle, []):
            store = outer if outer_flip else inner
            for macro in macros:
                store.push(macro, (cycle, slot, outer_flip))
        inner.peak = max(inner.peak, inner.fill())
        outer.peak = max(outer.peak, outer.fill())
    return inner.peak, outer.peak, longest, latest


# ============================================================================
# Patterns
# ============================================================================


def inner_half(order, rng=None):
    """Inner results of a half: a list of per-round macro lists, placed
    greedily into results of 16 flips, four codewords of at most four."""
    results = []
    for round_index, macros in enumerate(order):
        first = INNER_FIRST + round_index * ROUND_RESULTS
        for k in range(0, len(macros), INNER_RESULT):
            results.append((first + k // INNER_RESULT, macros[k:k + INNER_RESULT], False))
    return results


def check_inner(order):
    total = 0
    half = {}
    for macros in order:
        assert len(macros) <= ROUND_RESULTS * INNER_RESULT
        count = {}
        for m in macros:
            count[m] = count.get(m, 0) + 1
            half[m] = half.get(m, 0) + 1
        assert max(count.values(), default=0) <= ROUND_IN
        total += len(macros)
    assert max(half.values(), default=0) <= BUDGET_IN and total <= INNER_CAP


def outer_half(decodes, shift=0):
    """Outer results of a half, timed as zf_outer delivers them: closed-form
    decodes one a cycle from OUTER_FIRST_DEC on, then Chien decodes, job
    4r + e of round r at the earliest OUTER_ROUND_DEC + e cycles after the
    round's last search cycle, one decode a cycle. Rounds search for
    OUTER_ROUND_CYCLES each, and round 3 ends at cycle 121 when the half ends
    at its latest (shift 0); a negative shift moves the rounds earlier."""
    results = []
    cycle = OUTER_FIRST_DEC
    job = 0
    for macros in decodes:
        if len(macros) >= 4:
            round_index, engine = divmod(job, CHIEN_ROUND)
            ready = ROUND0_END + shift + OUTER_ROUND_CYCLES * round_index + OUTER_ROUND_DEC + engine
            cycle = max(cycle, ready)
            job += 1
        results.append((cycle, macros, True))
        cycle += 1
    return results


def check_outer(decodes):
    half = {}
    chien = [d for d in decodes if len(d) >= 4]
    assert len(chien) <= CHIEN_BUDGET and len(decodes) <= OUTER_DECODES
    for d in decodes:
        assert len(d) <= OUTER_RESULT
        for m in d:
            half[m] = half.get(m, 0) + 1
    for r in range(0, len(chien), CHIEN_ROUND):
        count = {}
        for d in chien[r:r + CHIEN_ROUND]:
            for m in d:
                count[m] = count.get(m, 0) + 1
        assert max(count.values(), default=0) <= ROUND_OUT
    assert max(half.values(), default=0) <= BUDGET_OUT


def pattern_set(seeds):
    """Named patterns, each an (inner rounds, outer decodes) pair."""
    patterns = {}
    loaded = [m for m in range(MACROS) if m % 8 == 0]
    spread = [loaded * ROUND_IN, loaded * ROUND_IN, loaded * (BUDGET_IN - 2 * ROUND_IN)]
    runs = [sorted(r) for r in spread]
    chien = [loaded + loaded[:1], loaded[1:] + loaded[:2], loaded[2:] + loaded[:3],
             loaded[3:] + loaded[:4]] * 3
    chien = [d[:OUTER_RESULT] for d in chien]
    left = {m: BUDGET_OUT for m in loaded}
    trimmed = []
    for d in chien:
        kept = []
        for m in d:
            if left[m] > 0:
                kept.append(m)
                left[m] -= 1
        trimmed.append(kept)
    chien = [d for d in trimmed if d] + [[m for m in loaded if left[m] > 0]]
    chien = [d for d in chien if d]
    patterns["set of 7, all budgets, spread"] = ([[]] * 5 + spread, chien)
    patterns["set of 7, all budgets, runs"] = ([[]] * 5 + runs, chien)
    patterns["set of 7, early rounds, runs"] = (runs + [[]] * 5, chien)
    twenty = [[m for m in range(16) for _ in range(ROUND_IN)]]
    patterns["16 macros x 8 in round 7, runs"] = ([[]] * 7 + twenty, [])
    patterns["16 macros x 8 in round 0, runs"] = (twenty, [])
    ten = [m for m in range(10) for _ in range(ROUND_IN)]
    patterns["10 macros x 16, runs, last rounds"] = ([[]] * 6 + [ten, ten], [])
    closed = [[(3 * k + j) % MACROS for j in range(3)] for k in range(48)]
    wide = [[(8 * k + j) % 16 for j in range(OUTER_RESULT)] for k in range(CHIEN_BUDGET)]
    patterns["outer 272 flips"] = ([], closed + wide)
    patterns["inner runs and outer 272"] = ([ten, ten] + [[]] * 6, closed + wide)
    # Outer closed-form decodes in runs of one macro, then Chien runs
    closed_runs = [m for m in range(11) for _ in range(BUDGET_OUT)][:3 * 48]
    closed_runs = [closed_runs[k:k + 3] for k in range(0, len(closed_runs), 3)]
    chien_runs = [m for m in range(20, 36) for _ in range(OUTER_RESULT)]
    chien_runs = [chien_runs[k:k + OUTER_RESULT] for k in range(0, len(chien_runs), OUTER_RESULT)]
    patterns["outer runs, closed form then Chien"] = ([], closed_runs + chien_runs)
    pairs = [[20 + k] * OUTER_RESULT for k in range(4)]
    pairs += [[20 + k] * (BUDGET_OUT - OUTER_RESULT) + [24 + k] * (2 * OUTER_RESULT - BUDGET_OUT)
              for k in range(4)]
    pairs += [[28 + k] * OUTER_RESULT for k in range(4)]
    pairs += [[28 + k] * (BUDGET_OUT - OUTER_RESULT) + [24 + k] * (2 * OUTER_RESULT - BUDGET_OUT)
              for k in range(4)]
    patterns["outer runs, Chien rounds of one macro"] = ([], closed_runs + pairs)
    all_closed = [m for m in range(15) for _ in range(BUDGET_OUT)][:3 * OUTER_DECODES]
    all_closed = [all_closed[k:k + 3] for k in range(0, len(all_closed), 3)]
    patterns["outer, 64 closed-form decodes in runs"] = ([], all_closed)
    # Found by a local search for the largest outer fill, which a store of
    # 128 positions could not hold
    searched = [[17, 29, 9], [28, 48, 50], [36, 47, 30], [22, 38, 47], [7, 16, 20], [35, 10, 29],
                 [26, 34, 35], [36, 5, 47], [14, 11, 24], [13, 4, 49], [17, 24, 34], [7, 18, 48],
                 [26, 30, 41], [20, 30, 45], [30, 3, 47], [51, 30, 27], [10, 26, 30], [23, 2, 25],
                 [6, 11, 31], [19, 5, 30], [20, 32, 16], [2, 19, 22], [34, 2, 11], [30, 22, 40],
                 [22, 42, 32], [29, 47, 5], [6, 44, 46], [6, 14, 38], [49, 48, 1], [34, 6, 36], [6, 6, 38],
                 [39, 9, 50], [25, 49, 24], [1, 6, 51], [21, 23, 12], [11, 8, 27], [49, 47, 20],
                 [33, 6, 26], [3, 35, 48], [11, 38, 47], [29, 9, 34], [2, 9, 9], [15, 16, 39], [6, 19, 42],
                 [35, 34, 51], [7, 10, 7], [16, 44, 41], [21, 26], [5, 18, 4, 21, 21, 36, 39, 48],
                 [17, 21, 21, 21, 27, 28, 32, 44], [0, 5, 21, 41, 31, 41, 50, 48],
                 [2, 14, 42, 17, 21, 26, 37, 39], [15, 21, 25, 25, 39, 48, 49, 51],
                 [4, 8, 17, 38, 21, 21, 21, 34], [4, 5, 25, 26, 28, 29, 39, 47],
                 [45, 38, 19, 32, 39, 45, 40, 51], [3, 40, 11, 0, 24, 27, 27, 46],
                 [4, 2, 27, 19, 42, 42, 7, 47], [4, 34, 47, 39, 20, 4, 40, 50],
                 [3, 4, 9, 51, 38, 36, 48, 50], [2, 30, 19, 40, 40, 24, 36, 40],
                 [39, 34, 37, 47, 46, 24, 49, 49], [10, 11, 14, 30, 40, 39, 39, 43],
                 [9, 19, 27, 27, 32, 36, 37, 39]]
    patterns["outer, searched"] = ([], searched)
    # One macro at the head of every outer decode, so one bank holds it
    heads = [[40] + [(7 * k + j) % 39 for j in range(OUTER_RESULT - 1)] for k in range(BUDGET_OUT)]
    heads += [[(7 * k + j) % 39 for j in range(OUTER_RESULT)] for k in range(CHIEN_BUDGET - BUDGET_OUT)]
    closed_heads = [[41, (3 * k) % 39, (3 * k + 1) % 39] if k % 8 == 0 else
                    [(3 * k + j) % 39 for j in range(3)] for k in range(48)]
    patterns["outer, one macro per decode in one bank"] = ([], closed_heads + heads)
    # One macro on every eighth inner position, its whole budget
    columns = []
    for r in range(3):
        macros = []
        for k in range(ROUND_RESULTS * INNER_RESULT):
            macros.append(44 + (k % BANKS) % 4 if k % BANKS < 4 else k % 40)
        columns.append(macros)
    half = {}
    for r, macros in enumerate(columns):
        kept = []
        count = {}
        for m in macros:
            if count.get(m, 0) < ROUND_IN and half.get(m, 0) < BUDGET_IN and \
                    sum(len(x) for x in columns[:r]) + len(kept) < INNER_CAP:
                kept.append(m)
                count[m] = count.get(m, 0) + 1
                half[m] = half.get(m, 0) + 1
        columns[r] = kept
    patterns["inner, one macro per bank"] = ([[]] * 5 + columns, heads)
    patterns["inner and outer on the same seven, outer runs"] = \
        ([[]] * 5 + runs, [sorted(d) for d in chien])
    rng = random.Random(1)
    for s in range(seeds):
        count = rng.choice([4, 7, 10, 20, 52])
        chosen = rng.sample(range(MACROS), count)
        order = []
        half = {m: 0 for m in chosen}
        total = 0
        for r in range(8):
            macros = []
            for m in chosen:
                room = min(ROUND_IN, BUDGET_IN - half[m], INNER_CAP - total - len(macros),
                           ROUND_RESULTS * INNER_RESULT - len(macros))
                take = rng.randint(0, max(0, room)) if rng.random() < 0.6 else max(0, room)
                macros += [m] * take
                half[m] += take
            total += len(macros)
            if rng.random() < 0.5:
                rng.shuffle(macros)
            order.append(macros)
        decodes = []
        left = {m: BUDGET_OUT for m in chosen}
        for k in range(OUTER_DECODES):
            size = 8 if k >= OUTER_DECODES - CHIEN_BUDGET else 3
            d = []
            for _ in range(size):
                options = [m for m in chosen if left[m] > 0]
                if not options:
                    break
                m = rng.choice(options)
                d.append(m)
                left[m] -= 1
            decodes.append(d)
        decodes = [d for d in decodes if d]
        # Chien rounds kept within their budget
        fixed = []
        chien_seen = []
        for d in decodes:
            if len(d) >= 4:
                round_start = len(chien_seen) - len(chien_seen) % CHIEN_ROUND
                window = chien_seen[round_start:]
                count_m = {}
                for prev in window:
                    for m in prev:
                        count_m[m] = count_m.get(m, 0) + 1
                kept = []
                for m in d:
                    if count_m.get(m, 0) < ROUND_OUT:
                        kept.append(m)
                        count_m[m] = count_m.get(m, 0) + 1
                d = kept if len(kept) >= 4 else kept[:3]
                if len(d) >= 4:
                    if len(chien_seen) >= CHIEN_BUDGET:
                        continue
                    chien_seen.append(d)
            if d:
                fixed.append(d)
        patterns[f"random {s} ({count} macros)"] = (order, fixed)
    return patterns


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--slots", type=int, default=4)
    parser.add_argument("--seeds", type=int, default=24)
    parser.add_argument("--phases", type=int, default=MACROS)
    parser.add_argument("--depth", type=int, default=DEPTH)
    args = parser.parse_args()
    status = 0
    print(f"stores {IN_STORE} and {OUT_STORE}, queues of {args.depth} per macro, {args.slots} slots a run")
    print("pattern                               inner peak  outer peak  longest wait  last outer landing")
    for name, (rounds, decodes) in pattern_set(args.seeds).items():
        check_inner(rounds)
        check_outer(decodes)
        worst = [0, 0, 0, 0]
        for shift in (0, -12):
            pattern = inner_half(rounds) + outer_half(decodes, shift)
            assert max(cycle for cycle, _, _ in pattern) <= OUTER_DONE
            for phase in range(0, MACROS, max(1, MACROS // args.phases)):
                result = run(phase, args.slots, pattern, args.depth)
                worst = [max(a, b) for a, b in zip(worst, result)]
        bad = worst[0] > IN_STORE or worst[1] > OUT_STORE or worst[3] >= READ_AFTER_BOUNDARY
        status |= bad
        print(f"{name:37s} {worst[0]:10d} {worst[1]:11d} {worst[2]:13d} {worst[3]:13d}"
              f"{'  fails' if bad else ''}")
    return status


if __name__ == "__main__":
    sys.exit(main())
