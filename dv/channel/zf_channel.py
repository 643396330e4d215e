#!/usr/bin/env python3
# ============================================================================
# zf_channel.py
# Error patterns for the top-level testbench
# ============================================================================
"""Writes the bit errors of one scenario as lines "WORD MASK".

WORD counts 320-bit words of the framed line stream from word 0 of the first
frame (MFAS 0), so word 816 b starts block b. MASK is 80 hex digits, bus bit
319 first, and is added to that word before the bit offset is applied.
"""

import argparse
import math
import sys

import numpy as np

# ============================================================================
# Frame and code constants
# ============================================================================

WORD_W = 320
ROW_WORDS = 102
ROW_BITS = 32640
BLOCK_ROWS = 8
BLOCK_WORDS = BLOCK_ROWS * ROW_WORDS
PAYLOAD_BITS = 30592
BLOCK_PAYLOAD = BLOCK_ROWS * PAYLOAD_BITS
IN_CW = 256
OUT_CW = 64
RX_MACROS = 52
PIECE_W = 64

CODE_RATE = 3824 / 4080
EBN0_DB = 5.5

FIRST_BLOCK = 2
BLOCKS = 12
STREAM_WORDS = (FIRST_BLOCK + BLOCKS + 2) * BLOCK_WORDS


# ============================================================================
# Bit-to-codeword map
# ============================================================================

def block_map():
    """Inner codeword, outer codeword, block word, bus bit and macro class of
    every payload bit n of a block."""
    n = np.arange(BLOCK_PAYLOAD, dtype=np.int64)
    column = n // IN_CW
    inner = (n + column) % IN_CW
    row = n // PAYLOAD_BITS
    position = n % PAYLOAD_BITS
    outer = BLOCK_ROWS * row + position % 8
    word = ROW_WORDS * row + position // WORD_W
    bus_bit = WORD_W - 1 - position % WORD_W
    piece = (position % WORD_W) // PIECE_W
    macro_class = (5 * word + piece) % RX_MACROS
    return {
        "inner": inner,
        "outer": outer,
        "word": word,
        "bus_bit": bus_bit,
        "class": macro_class,
    }


MAP = block_map()
PAIR = MAP["inner"] * OUT_CW + MAP["outer"]
PAIR_ORDER = np.argsort(PAIR, kind="stable")
PAIR_START = np.searchsorted(PAIR[PAIR_ORDER], np.arange(IN_CW * OUT_CW + 1))


def intersection(inner, outer):
    """Payload bits that lie in both codewords, in stream order."""
    key = inner * OUT_CW + outer
    return PAIR_ORDER[PAIR_START[key]:PAIR_START[key + 1]]


# ============================================================================
# Pattern store
# ============================================================================

class Pattern:
    def __init__(self):
        self.masks = {}

    def flip_word_bit(self, word, bus_bit):
        self.masks[word] = self.masks.get(word, 0) ^ (1 << bus_bit)

    def flip_payload(self, block, bits):
        base = block * BLOCK_WORDS
        for n in bits:
            self.flip_word_bit(base + int(MAP["word"][n]), int(MAP["bus_bit"][n]))

    def flip_stream(self, flips):
        for index in flips:
            self.flip_word_bit(int(index) // WORD_W, WORD_W - 1 - int(index) % WORD_W)

    def write(self, handle):
        for word in sorted(self.masks):
            if self.masks[word]:
                handle.write(f"{word} {self.masks[word]:080x}\n")


def on_intersection(rng, inner, outer, count):
    bits = intersection(inner, outer)
    if count > len(bits):
        sys.exit(f"codewords {inner} and {outer} share only {len(bits)} bits")
    return rng.choice(bits, size=count, replace=False)


def on_crossings(rng, crossings):
    """One distinct bit on each (inner, outer) crossing of the list."""
    bits = []
    for inner, outer in crossings:
        free = np.setdiff1d(intersection(int(inner), int(outer)), bits)
        bits.append(int(rng.choice(free)))
    return bits


def in_codeword(rng, inner, where, count):
    """count bits of one inner codeword that also satisfy the mask where."""
    bits = np.flatnonzero(where & (MAP["inner"] == inner))
    if count > len(bits):
        sys.exit(f"inner codeword {inner} has only {len(bits)} bits in the chosen set")
    return rng.choice(bits, size=count, replace=False)


def outer_group(group):
    return MAP["outer"] % 8 == group


def inner_group_codewords(group):
    return range(32 * group, 32 * group + 32)


def spread(first, second, per_first):
    """Crossings that give every codeword of first per_first crossings and
    spread them evenly over the codewords of second."""
    return [(node, second[(per_first * index + k) % len(second)])
            for index, node in enumerate(first) for k in range(per_first)]


# ============================================================================
# Scenarios
# ============================================================================

def awgn_flips(rng, words):
    """Hard decisions of BPSK over AWGN at the operating point."""
    sigma = math.sqrt(1.0 / (2.0 * CODE_RATE * 10.0 ** (EBN0_DB / 10.0)))
    flips = []
    chunk = 1 << 20
    total = words * WORD_W
    for start in range(0, total, chunk):
        size = min(chunk, total - start)
        received = 1.0 + sigma * rng.standard_normal(size)
        flips.append(start + np.flatnonzero(received < 0.0))
    return np.concatenate(flips)


def blocks():
    return range(FIRST_BLOCK, FIRST_BLOCK + BLOCKS)


def scenario_awgn(rng, pattern):
    pattern.flip_stream(awgn_flips(rng, STREAM_WORDS))


def scenario_burst(rng, pattern):
    lengths = [16, 64, 200, 320, 640, 1000]
    for index, block in enumerate(blocks()):
        length = lengths[index % len(lengths)]
        start = block * BLOCK_WORDS * WORD_W + int(rng.integers(0, 96 * WORD_W))
        hits = np.flatnonzero(rng.integers(0, 2, size=length))
        pattern.flip_stream(start + hits)


def scenario_intersect_t_t1(rng, pattern):
    # Inner t and t+1, outer t and t+1, on one crossing each
    counts = [4, 5, 8, 9]
    for index, block in enumerate(blocks()):
        inner = int(rng.integers(0, IN_CW))
        outer = int(rng.integers(0, OUT_CW))
        count = counts[index % len(counts)]
        pattern.flip_payload(block, on_intersection(rng, inner, outer, count))


def scenario_shortened_miscorrect(rng, pattern):
    # Five errors in a quarter of the inner codewords: some decode to a
    # locator with a root in the shortened range.
    for block in blocks():
        for inner in rng.choice(IN_CW, size=IN_CW // 4, replace=False):
            bits = np.flatnonzero(MAP["inner"] == inner)
            pattern.flip_payload(block, rng.choice(bits, size=5, replace=False))


def scenario_same_cycle_outer(rng, pattern):
    # The four codewords of each inner group cross one outer codeword, so
    # their corrections add to it in one cycle.
    for block in blocks():
        for group in range(IN_CW // 4):
            outer = (group * 5 + block) % OUT_CW
            for engine in range(4):
                inner = 4 * group + engine
                pattern.flip_payload(block, on_intersection(rng, inner, outer, 2))


def scenario_chien_budget(rng, pattern):
    # 24 outer codewords with six errors each, all in inner codewords that
    # hold six errors, so the first outer half has 24 Chien candidates.
    candidates = 24
    for block in blocks():
        outers = rng.choice(OUT_CW, size=candidates, replace=False)
        inners = rng.choice(IN_CW, size=candidates, replace=False)
        for index, outer in enumerate(outers):
            for k in range(6):
                inner = inners[(index + k) % candidates]
                pattern.flip_payload(block, on_intersection(rng, int(inner), int(outer), 1))


def scenario_nonconverge(rng, pattern):
    # Nine errors on one crossing: beyond both codes, in every block
    for block in blocks():
        inner = int(rng.integers(0, IN_CW))
        outer = int(rng.integers(0, OUT_CW))
        pattern.flip_payload(block, on_intersection(rng, inner, outer, 9))


def scenario_flip_class(rng, pattern):
    # Four errors in every inner codeword, all in one macro class, and a
    # 640-bit burst in every other block
    for index, block in enumerate(blocks()):
        target = int(rng.integers(0, RX_MACROS))
        in_class = MAP["class"] == target
        for inner in range(IN_CW):
            bits = np.flatnonzero(in_class & (MAP["inner"] == inner))
            if len(bits) >= 4:
                pattern.flip_payload(block, rng.choice(bits, size=4, replace=False))
        if index % 2:
            start = block * BLOCK_WORDS * WORD_W + int(rng.integers(0, 90 * WORD_W))
            hits = np.flatnonzero(rng.integers(0, 2, size=2 * WORD_W))
            pattern.flip_stream(start + hits)


def scenario_worst_case(rng, pattern):
    # Five errors in every inner codeword. Outer codewords 48 to 63 get five
    # each and so need a Chien search, the others get 25.
    for block in blocks():
        used = set()
        slot = 0
        for inner in range(IN_CW):
            for _ in range(5):
                if slot < 80:
                    outer = 48 + slot % 16
                else:
                    outer = (slot - 80) % 48
                slot += 1
                bits = [b for b in intersection(inner, outer) if b not in used]
                choice = int(rng.choice(bits))
                used.add(choice)
                pattern.flip_payload(block, [choice])


def scenario_inner_outer_group(rng, pattern):
    # Every inner correction of the first half lands in outer group g: one,
    # two or three errors in every inner codeword, on bits of that group only
    for index, block in enumerate(blocks()):
        where = outer_group(block % 8)
        count = [2, 3, 1][index % 3]
        for inner in range(IN_CW):
            pattern.flip_payload(block, in_codeword(rng, inner, where, count))


def scenario_outer_inner_group(rng, pattern):
    # Every outer codeword gets two or three errors, all in the 32 inner
    # codewords of group g, which then hold four to six errors each. The
    # inner half refuses them and the outer half corrects them.
    for index, block in enumerate(blocks()):
        count = [3, 2][index % 2]
        inners = list(inner_group_codewords(block % 8))
        crossings = [(inner, outer) for outer, inner in spread(range(OUT_CW), inners, count)]
        pattern.flip_payload(block, on_crossings(rng, crossings))


def scenario_flip_classes(rng, pattern):
    # Sixteen macro classes at the inner flip budget of 32 in the first half,
    # two errors in each inner codeword, which is also the correction cap of
    # 512. Every other block puts one error more into the first codeword of
    # each class, so the last decode of every class is deferred.
    for index, block in enumerate(blocks()):
        classes = rng.choice(RX_MACROS, size=16, replace=False)
        for inner in range(IN_CW):
            where = MAP["class"] == classes[inner % 16]
            count = 3 if index % 2 and inner < 16 else 2
            pattern.flip_payload(block, in_codeword(rng, inner, where, count))


def scenario_two_engine_outer(rng, pattern):
    # One error in every inner codeword. In each group of four codewords that
    # the four engines take together, two of them (every pair in turn) cross
    # one outer codeword.
    pairs = [(0, 1), (2, 3), (0, 2), (1, 3), (0, 3), (1, 2)]
    for block in blocks():
        crossings = []
        for group in range(IN_CW // 4):
            first, second = pairs[group % len(pairs)]
            shared, *others = rng.choice(OUT_CW, size=3, replace=False)
            rest = [engine for engine in range(4) if engine not in (first, second)]
            crossings += [(4 * group + first, shared), (4 * group + second, shared)]
            crossings += [(4 * group + engine, outer) for engine, outer in zip(rest, others)]
        pattern.flip_payload(block, on_crossings(rng, crossings))


def scenario_back_to_back(rng, pattern):
    # Heavy blocks at the operating point with error-free blocks between,
    # both on blocks that wait for their lane and on blocks that do not
    heavy = [1, 1, 0, 1, 0, 0, 1, 1, 0, 1, 0, 1]
    for index, block in enumerate(blocks()):
        if heavy[index]:
            start = block * BLOCK_WORDS * WORD_W
            pattern.flip_stream(start + awgn_flips(rng, BLOCK_WORDS))


def scenario_inner_tail_group(rng, pattern):
    # Only inner codewords 240 to 255 carry errors, three or four each, all
    # in four outer codewords of group g, which then hold 12 or 16 errors and
    # stay beyond the outer code. Every correction of the inner half comes
    # from its last 16 decodes and lands in one outer group.
    for index, block in enumerate(blocks()):
        group = block % 8
        outers = [group + 8 * k for k in rng.choice(8, size=4, replace=False)]
        count = [3, 4][index % 2]
        pattern.flip_payload(block, on_crossings(rng, spread(range(240, 256), outers, count)))


def chien_set(first, inners, errors):
    """Outer codewords with errors each, spread over the given inner
    codewords so that each of those holds as many."""
    per_inner = errors * len(first) // len(inners)
    return spread(inners, first, per_inner)


def scenario_chien_round_group(rng, pattern):
    # Sixteen Chien candidates with six or eight errors each. The eight with
    # the highest indices, which take the second Chien round, have all their
    # errors in eight inner codewords of group g and the first eight in eight
    # of another group, so the inner half refuses both.
    for index, block in enumerate(blocks()):
        group = block % 8
        errors = [6, 8][index % 2]
        outers = np.sort(rng.choice(OUT_CW, size=16, replace=False))
        second = rng.choice(list(inner_group_codewords(group)), size=8, replace=False)
        first = rng.choice(list(inner_group_codewords((group + 3) % 8)), size=8, replace=False)
        crossings = chien_set(outers[:8], first, errors) + chien_set(outers[8:], second, errors)
        pattern.flip_payload(block, on_crossings(rng, crossings))


def scenario_chien_degree8(rng, pattern):
    # 32 outer codewords with eight errors each on 32 inner codewords, four
    # in each inner group. The lower 16 take the Chien engines in the first
    # outer half and the upper 16 in the second, each with a locator of
    # degree 8. Every inner codeword holds four errors of each set, so it
    # stays refused until both outer halves are done.
    for block in blocks():
        outers = np.sort(rng.choice(OUT_CW, size=32, replace=False))
        inners = [32 * group + int(k) for group in range(8)
                  for k in rng.choice(32, size=4, replace=False)]
        crossings = chien_set(outers[:16], inners, 8) + chien_set(outers[16:], inners, 8)
        pattern.flip_payload(block, on_crossings(rng, crossings))


def scenario_none(rng, pattern):
    del rng, pattern


SCENARIOS = {
    "tx_loopback_clean": scenario_none,
    "tx_loopback_gaps": scenario_none,
    "offsets": scenario_none,
    "bit_slip": scenario_none,
    "los_relock": scenario_none,
    "lof_mid_block": scenario_none,
    "reset_mid_traffic": scenario_none,
    "apb_first_cycle": scenario_none,
    "decode_off": scenario_awgn,
    "awgn": scenario_awgn,
    "cfg_every_slot": scenario_awgn,
    "burst": scenario_burst,
    "intersect_t_t1": scenario_intersect_t_t1,
    "shortened_miscorrect": scenario_shortened_miscorrect,
    "same_cycle_outer": scenario_same_cycle_outer,
    "chien_budget": scenario_chien_budget,
    "nonconverge_full_rate": scenario_nonconverge,
    "flip_class_adversarial": scenario_flip_class,
    "worst_case_budget": scenario_worst_case,
    "inner_outer_group": scenario_inner_outer_group,
    "outer_inner_group": scenario_outer_inner_group,
    "flip_classes": scenario_flip_classes,
    "two_engine_outer": scenario_two_engine_outer,
    "back_to_back": scenario_back_to_back,
    "inner_tail_group": scenario_inner_tail_group,
    "chien_round_group": scenario_chien_round_group,
    "chien_degree8": scenario_chien_degree8,
    "reset_mid_decode": scenario_same_cycle_outer,
    "reset_mid_apb": scenario_intersect_t_t1,
    "reset_mid_tx": scenario_none,
    "plain_line": scenario_none,
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--scenario", required=True, choices=sorted(SCENARIOS))
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    pattern = Pattern()
    SCENARIOS[args.scenario](rng, pattern)
    with open(args.out, "w", encoding="ascii") as handle:
        pattern.write(handle)


if __name__ == "__main__":
    main()
