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
FLIP_BUDGET_IN = 20
FLIP_BUDGET_OUT = 13
FLIP_ROUND_IN = 8
FLIP_ROUND_OUT = 8
GROUP_BUDGET_OUT = 12

CODE_RATE = 3824 / 4080
EBN0_DB = 5.5
OPERATING_P = 3.83e-3

FIRST_BLOCK = 2
BLOCKS = 12
STRESS_CI_BLOCKS = 8
COUNTER_SPACING = 3
COUNTER_BLOCKS = 28
PULSE_BLOCKS = 40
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
# Inner code
# ============================================================================

IN_N = 996
IN_PAR_BITS = 40
IN_T = 4
GF_ORDER = 1023
GF_PRIMITIVE = 0b10000001001


def gf_tables():
    exp = np.zeros(2 * GF_ORDER, dtype=np.int64)
    log = np.zeros(GF_ORDER + 1, dtype=np.int64)
    value = 1
    for power in range(GF_ORDER):
        exp[power] = value
        log[value] = power
        value <<= 1
        if value >> 10:
            value ^= GF_PRIMITIVE
    exp[GF_ORDER:] = exp[:GF_ORDER]
    return exp, log


GF_EXP, GF_LOG = gf_tables()


def gf_mul(x, y):
    if x == 0 or y == 0:
        return 0
    return int(GF_EXP[GF_LOG[x] + GF_LOG[y]])


def gf_inv(x):
    return int(GF_EXP[(GF_ORDER - GF_LOG[x]) % GF_ORDER])


def inner_generator():
    """Coefficients of g_in(x), lowest degree first."""
    generator = [1]
    done = set()
    for j in (1, 3, 5, 7):
        conjugates = []
        power = j
        while power not in conjugates:
            conjugates.append(power)
            power = 2 * power % GF_ORDER
        if j in done:
            continue
        done.update(conjugates)
        for power in conjugates:
            root = int(GF_EXP[power])
            product = [0] * (len(generator) + 1)
            for k, coefficient in enumerate(generator):
                product[k + 1] ^= coefficient
                product[k] ^= gf_mul(coefficient, root)
            generator = product
    if any(c not in (0, 1) for c in generator):
        sys.exit("inner generator is not binary")
    return generator


def inner_decodes(degrees):
    """True when an inner codeword with errors at these degrees has a
    syndrome that the decoder accepts, for any iteration."""
    degrees = np.asarray(degrees, dtype=np.int64)
    syndromes = [0] * (2 * IN_T + 1)
    for j in range(1, 2 * IN_T + 1):
        value = 0
        for term in GF_EXP[(j * degrees) % GF_ORDER]:
            value ^= int(term)
        syndromes[j] = value
    if not any(syndromes[1:]):
        return False

    # Berlekamp-Massey
    locator = [1]
    previous = [1]
    length = 0
    shift = 1
    scale = 1
    for step in range(2 * IN_T):
        discrepancy = syndromes[step + 1]
        for k in range(1, length + 1):
            if k < len(locator):
                discrepancy ^= gf_mul(locator[k], syndromes[step + 1 - k])
        if discrepancy == 0:
            shift += 1
            continue
        factor = gf_mul(discrepancy, gf_inv(scale))
        update = locator + [0] * max(0, len(previous) + shift - len(locator))
        for k, coefficient in enumerate(previous):
            update[k + shift] ^= gf_mul(factor, coefficient)
        if 2 * length <= step:
            previous = locator
            length = step + 1 - length
            scale = discrepancy
            shift = 1
        else:
            shift += 1
        locator = update
    while len(locator) > 1 and locator[-1] == 0:
        locator.pop()
    if length > IN_T or len(locator) - 1 != length:
        return False

    # Roots a^(-d) for 0 <= d < n
    d = np.arange(IN_N, dtype=np.int64)
    total = np.zeros(IN_N, dtype=np.int64)
    for k, coefficient in enumerate(locator):
        if coefficient:
            total ^= GF_EXP[(GF_LOG[coefficient] - k * d) % GF_ORDER]
    return int(np.count_nonzero(total == 0)) == length


def inner_degree(bits):
    return 995 - np.asarray(bits, dtype=np.int64) // IN_CW


def inner_bit(codeword, degree):
    q = 995 - degree
    return IN_CW * q + (codeword - q) % IN_CW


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
# Block loads
# ============================================================================

INNER_BITS = [np.flatnonzero(MAP["inner"] == c) for c in range(IN_CW)]
OUTER_BITS = [np.flatnonzero(MAP["outer"] == j) for j in range(OUT_CW)]

# Keep FAS and MFAS out of every load, so that only the relock cases move
# the frame or the block phase.
ROW_POSITION = np.arange(BLOCK_PAYLOAD, dtype=np.int64) % PAYLOAD_BITS
ROW_INDEX = np.arange(BLOCK_PAYLOAD, dtype=np.int64) // PAYLOAD_BITS
SAFE = ~((ROW_POSITION < 56) & (ROW_INDEX % 4 == 0))

# MFAS least significant bit, row bit 55
MFAS_BUS_BIT = WORD_W - 1 - 55
FRAME_WORDS = 4 * ROW_WORDS


class BlockLoad:
    """Errors of one block, each bit used once.

    Sink outer codewords hold nine or more errors for the whole run, and a
    pinned inner codeword has nine errors on its crossing with a sink, so
    neither ever decodes and the block runs every iteration. Loads that must
    survive the other code's halves sit on pinned inner codewords or on
    sinks.
    """

    def __init__(self, rng, sinks=()):
        self.rng = rng
        self.used = np.zeros(BLOCK_PAYLOAD, dtype=bool)
        self.sinks = sorted(sinks)
        self.pinned = []
        self.pin_bits = {}
        self.held = []

    def take(self, bits, count, what):
        free = bits[~self.used[bits] & SAFE[bits]]
        if len(free) < count:
            sys.exit(f"{what}: {len(free)} free bits for {count} errors")
        chosen = self.rng.choice(free, size=count, replace=False)
        self.used[chosen] = True
        return chosen

    def in_inner(self, inner, count, where=None):
        bits = INNER_BITS[inner]
        if where is not None:
            bits = bits[where[bits]]
        return self.take(bits, count, f"inner codeword {inner}")

    def in_outer(self, outer, count, where=None):
        bits = OUTER_BITS[outer]
        if where is not None:
            bits = bits[where[bits]]
        return self.take(bits, count, f"outer codeword {outer}")

    def pin(self, inners):
        for inner in inners:
            if inner in self.pinned:
                continue
            sink = self.sinks[len(self.pinned) % len(self.sinks)]
            self.pin_bits[inner] = self.take(intersection(inner, sink), 9,
                                             f"pin of inner codeword {inner}")
            self.pinned.append(inner)

    def decodes_ever(self, inner, fixed):
        """True when the inner codeword has a syndrome that the decoder
        accepts in some state of the run. Its bits on the outer codewords of
        held stay wrong, and the outer halves correct its other bits by
        outer codeword index."""
        bits = np.flatnonzero(self.used & (MAP["inner"] == inner))
        bits = bits[~np.isin(bits, fixed)]
        stays = np.isin(MAP["outer"][bits], self.held)
        fixed = np.concatenate([fixed, bits[stays]])
        loads = bits[~stays]
        loads = loads[np.argsort(MAP["outer"][loads], kind="stable")]
        outers = MAP["outer"][loads]
        for start in range(len(loads) + 1):
            if start and start < len(loads) and outers[start] == outers[start - 1]:
                continue
            if inner_decodes(inner_degree(np.concatenate([fixed, loads[start:]]))):
                return True
        return False

    def secure_pins(self):
        """Redraw the pin of every pinned inner codeword that would be
        accepted in some state of the run. Nine errors are beyond the code,
        but about one syndrome in 27 still decodes to four wrong bits."""
        for inner in self.pinned:
            for _ in range(40):
                if not self.decodes_ever(inner, self.pin_bits[inner]):
                    break
                old = self.pin_bits[inner]
                sink = int(MAP["outer"][old[0]])
                self.used[old] = False
                self.pin_bits[inner] = self.take(intersection(inner, sink), 9,
                                                 f"pin of inner codeword {inner}")
            else:
                sys.exit(f"no safe pin for inner codeword {inner}")

    def on_sinks(self, outers=None):
        return np.isin(MAP["outer"], self.sinks if outers is None else outers)

    def free_outers(self):
        return [j for j in range(OUT_CW) if j not in self.sinks]

    def all_bits(self):
        return np.flatnonzero(self.used)


def sink_groups(*groups):
    return [g + 8 * k for g in groups for k in range(OUT_CW // 8)]


def inner_group_mask(group):
    """Bits of the inner codewords of one group."""
    return np.isin(MAP["inner"], list(inner_group_codewords(group)))


def outer_spread(load, outers, count, where):
    """count errors in each outer codeword, on bits of where."""
    for outer in outers:
        load.in_outer(int(outer), count, where)


def heavy_outer(load, filler_group, candidate_group, candidates, fillers=24, held_where=None):
    """Every outer half runs 16 Chien jobs and accepts only those of the
    last round, with a full group budget on one inner group.

    Closed-form decodes come first in decode order and fill the budget of
    filler_group, four a half for six halves. Sinks are Chien jobs too,
    since their locators are random and of degree 8, and they fail. The
    lowest candidates, with their errors in filler_group, are deferred in
    every half, so that with the sinks below them they take the first 12
    jobs. The highest candidates sit in candidate_group and take the last
    round: two of them are accepted a half and the rest deferred."""
    load.pin(inner_group_codewords(filler_group))
    load.pin(inner_group_codewords(candidate_group))
    free = load.free_outers()
    late = free[len(free) - candidates:]
    below = sum(1 for sink in load.sinks if sink < late[0])
    held = free[:max(0, 12 - below)]
    filler = free[len(held):len(held) + fillers]
    if filler[-1] >= late[0]:
        sys.exit("outer half load: filler and candidates overlap")
    where = inner_group_mask(filler_group)
    outer_spread(load, held, 6, where if held_where is None else where & held_where)
    load.held = list(held)
    outer_spread(load, filler, 3, inner_group_mask(filler_group))
    outer_spread(load, late, 6, inner_group_mask(candidate_group))


def inner_tail(load, inners, count, group):
    """count errors in each of the inner codewords, all on the sinks of one
    outer group, so only the inner halves correct them."""
    where = load.on_sinks([j for j in load.sinks if j % 8 == group])
    for inner in inners:
        load.in_inner(inner, count, where)


def nonconverging_core(rng, load):
    inner = int(rng.integers(0, IN_CW))
    outer = int(rng.integers(0, OUT_CW))
    load.take(intersection(inner, outer), 9, "core crossing")


def flip_mfas(pattern, frame, received):
    """Make frame carry the MFAS value received instead of its own."""
    difference = (frame ^ received) & 0xFF
    for bit in range(8):
        if difference >> bit & 1:
            pattern.flip_word_bit(frame * FRAME_WORDS, MFAS_BUS_BIT + bit)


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


def scenario_wait_solver_read(rng, pattern):
    # Every block runs all twelve halves with its outer halves 1 to 6 and
    # its inner halves 3 to 6 at their worst case. Blocks that wait retire
    # in the slot in which the next waiting block is admitted to their lane.
    for block in blocks():
        load = BlockLoad(rng, sink_groups(7))
        heavy_outer(load, 2, 5, 12)
        inner_tail(load, range(240, 256), 4, 7)
        pattern.flip_payload(block, load.all_bits())


def scenario_wait_worst_halves(rng, pattern):
    # Blocks that wait for their lane carry the worst case of every half
    # that a count rule allows: sixteen Chien jobs whose last round fills an
    # inner group in every outer half, three-error decodes at codewords 224
    # to 239 for the first inner halves and four-error decodes at 240 to 255
    # for the later ones, each set at an outer group budget. The other
    # blocks only keep their lane busy.
    for block in blocks():
        if block % 2:
            load = BlockLoad(rng, sink_groups(3, 7))
            heavy_outer(load, 2, 5, 12)
            inner_tail(load, range(224, 240), 3, 3)
            inner_tail(load, range(240, 256), 4, 7)
        else:
            load = BlockLoad(rng)
            nonconverging_core(rng, load)
        pattern.flip_payload(block, load.all_bits())


def scenario_retire_class_burst(rng, pattern):
    # Closed-form decodes fill the flip budget of class 1 in outer halves 1
    # to 5, which defers a Chien candidate with three errors in word 0 of
    # the block until its last half. The first inner half of the block two
    # later, in the next slot, puts 20 flips into its class 5, which is the
    # same macro.
    word_zero = MAP["word"] == 0
    for block in blocks():
        load = BlockLoad(rng, range(56, 64))
        burst = list(range(7))
        for index, inner in enumerate(burst):
            load.in_inner(inner, 3 if index < 6 else 2, MAP["class"] == 5)
        others = ~np.isin(MAP["inner"], burst)
        class_one = (MAP["class"] == 1) & others
        candidate = 1
        filler = [j for j in load.free_outers() if j != candidate][:20]
        chosen = [load.in_outer(j, 3, class_one) for j in filler]
        chosen.append(load.in_outer(candidate, 3, class_one & word_zero))
        chosen.append(load.in_outer(candidate, 3, (MAP["class"] != 1) & others))
        load.pin(sorted({int(c) for c in MAP["inner"][np.concatenate(chosen)]}))
        pattern.flip_payload(block, load.all_bits())


def relock_pattern(rng, pattern, block, skip=()):
    # Every block runs all its halves. Frames 2b to 2b+2 carry the MFAS of
    # the frame after them, so the count is reloaded with a new low bit and
    # a relock is flagged on word 0 of block b+1. The count is reloaded back
    # three frames later, which flags a second relock.
    for each in blocks():
        if each in skip:
            continue
        load = BlockLoad(rng)
        nonconverging_core(rng, load)
        pattern.flip_payload(each, load.all_bits())
    for frame in range(2 * block, 2 * block + 3):
        flip_mfas(pattern, frame, frame + 1)


def scenario_relock_lane_entry(rng, pattern):
    # Block 6 enters the lane whose block ends its last half in the slot of
    # the admission, and the relock falls into the next slot.
    relock_pattern(rng, pattern, 6)


def scenario_relock_drop_wait(rng, pattern):
    # Block 7 waits for its lane, and the relock falls into its waiting slot.
    relock_pattern(rng, pattern, 7)


def scenario_outer_drain_meet(rng, pattern):
    # Even blocks (lane 0) accept only their last Chien round in every outer
    # half, with a full budget on inner group 5. Odd blocks (lane 1) fill the
    # same group with closed-form decodes first in their outer halves, which
    # run in the next slot.
    for block in blocks():
        load = BlockLoad(rng, sink_groups(7))
        if block % 2 == 0:
            heavy_outer(load, 2, 5, 12)
        else:
            load.pin(inner_group_codewords(5))
            outer_spread(load, load.free_outers()[:24], 3, inner_group_mask(5))
        pattern.flip_payload(block, load.all_bits())


def scenario_chien_inner_group0(rng, pattern):
    # Sixteen Chien candidates with six errors. The second round's four have
    # all theirs in six inner codewords of group 0, four errors each, so two
    # of them are accepted with a full group budget and leave those inner
    # codewords two errors each for the next inner half, which reads group 0
    # first. The other twelve sit in eighteen codewords of groups 3 to 6.
    for block in blocks():
        load = BlockLoad(rng)
        outers = np.sort(rng.choice(OUT_CW, size=16, replace=False))
        second = outers[4:8]
        rest = np.concatenate([outers[:4], outers[8:]])
        group_zero = np.sort(rng.choice(32, size=6, replace=False))
        others = [32 * group + int(k) for group in (3, 4, 5, 6)
                  for k in rng.choice(32, size=5, replace=False)][:18]
        crossings = chien_set(second, group_zero, 6) + chien_set(rest, others, 6)
        for inner, outer in crossings:
            load.take(intersection(int(inner), int(outer)), 1, "Chien crossing")
        pattern.flip_payload(block, load.all_bits())


def scenario_flip_budget_macro(rng, pattern):
    # All loads of every block sit in the class that maps to one macro.
    # Forty two-error inner decodes fill the inner flip budget of that class
    # for four inner halves, each with its two errors on two sinks of
    # different outer groups, which are row 0 and below every candidate. Twenty
    # closed-form outer decodes fill the outer flip budget for five outer
    # halves and defer two Chien candidates with six and seven errors in the
    # class until the block's last half, where they are its last decodes.
    # The inner half of the other lane in that slot is at its own budget.
    for block in blocks():
        # Each block moves the macro of a class by 5 x 816 mod 52 = 24.
        target = (17 - 24 * block) % RX_MACROS
        in_class = MAP["class"] == target
        load = BlockLoad(rng, range(8))
        first = in_class & load.on_sinks(range(4)) & SAFE
        second = in_class & load.on_sinks(range(4, 8)) & SAFE
        chosen = []
        for inner in range(IN_CW):
            bits = INNER_BITS[inner]
            if first[bits].any() and second[bits].any():
                chosen.append(inner)
            if len(chosen) == 40:
                break
        for inner in chosen:
            load.in_inner(inner, 1, first)
            load.in_inner(inner, 1, second)
        others = in_class & ~np.isin(MAP["inner"], chosen)
        free = load.free_outers()
        picked = [load.in_outer(j, 3, others) for j in free[:20]]
        picked.append(load.in_outer(free[-2], 6, others))
        picked.append(load.in_outer(free[-1], 7, others))
        load.pin(sorted({int(c) for c in MAP["inner"][np.concatenate(picked)]}))
        pattern.flip_payload(block, load.all_bits())


def scenario_flip_queue_hold(rng, pattern):
    # Four errors in every inner codeword, so every engine decodes four from
    # iteration 3 on. Each run of five codewords shares one of eight macro
    # classes, which fills those classes' flip budgets early in the half.
    classes = rng.choice(np.arange(1, RX_MACROS), size=8, replace=False)
    for block in blocks():
        load = BlockLoad(rng)
        for inner in range(IN_CW):
            target = classes[(inner // 5) % len(classes)]
            load.in_inner(inner, 4, MAP["class"] == target)
        pattern.flip_payload(block, load.all_bits())


def scenario_wait_group0_read(rng, pattern):
    # The outer halves of wait_solver_read with the last Chien round on
    # inner group 0, which the next inner half reads first. Inner halves 3
    # to 5 fill the budget of outer group 7 with early decodes (codewords 32
    # to 43), so only inner half 6 ends with 16 crossings on it, from
    # codewords 252 to 255, while the next waiting block is admitted to the
    # lane.
    for block in blocks():
        load = BlockLoad(rng, sink_groups(7))
        heavy_outer(load, 2, 0, 12)
        inner_tail(load, list(range(32, 44)) + list(range(252, 256)), 4, 7)
        load.secure_pins()
        pattern.flip_payload(block, load.all_bits())


def scenario_wait_last_iterations(rng, pattern):
    # The worst halves of wait_group0_read in iterations 5 and 6 both, with
    # early decodes in inner halves 3 and 4 only. With 20 closed-form
    # decodes the filler group is free in outer half 6, so two of the held
    # Chien candidates, with their errors in block words 0 to 10, are
    # accepted in the block's last half.
    first_words = MAP["word"] < 11
    for block in blocks():
        load = BlockLoad(rng, sink_groups(7))
        heavy_outer(load, 2, 0, 12, fillers=20, held_where=first_words)
        inner_tail(load, list(range(32, 40)) + list(range(248, 256)), 4, 7)
        load.secure_pins()
        pattern.flip_payload(block, load.all_bits())


def scenario_group_fifo_bursts(rng, pattern):
    # Inner half 3 accepts codewords 32g to 32g+3 with their four
    # corrections on outer group g, two on each codeword of the group, for
    # g = 0 to 6, and codewords 252 to 255 in the same way on group 7. Every
    # outer codeword is a sink with its own pinned inner codeword, so the
    # outer halves leave the bursts and the four-error decodes wait for
    # iteration 3. The block then runs all its halves.
    bursts = [list(range(32 * g, 32 * g + 4)) for g in range(7)] + [list(range(252, 256))]
    others = [c for c in range(IN_CW) if all(c not in burst for burst in bursts)]
    for block in blocks():
        load = BlockLoad(rng, range(OUT_CW))
        load.pin(sorted(rng.choice(others, size=OUT_CW, replace=False)))
        for group, inners in enumerate(bursts):
            outers = [group + 8 * k for k in range(OUT_CW // 8)]
            for inner, outer in spread(inners, outers, 4):
                load.take(intersection(inner, outer), 1, f"burst on outer codeword {outer}")
        load.secure_pins()
        pattern.flip_payload(block, load.all_bits())


# Class flips of each codeword of inner half 3 of flip_engine_tail. The
# round budget holds round 7 (codewords 224 to 255) to FLIP_ROUND_IN flips of
# the class, so the last result (252 to 255) carries 8 and rounds 5 and 6
# the other 12 of the class budget.
ENGINE_TAIL_CLASS = {**{c: 2 for c in range(252, 256)}, **{c: 0 for c in range(244, 252)},
                     **{c: 2 for c in range(220, 224)}, **{c: 1 for c in range(188, 192)}}


def scenario_flip_engine_tail(rng, pattern):
    # Inner half 3 ends with 20 flips, the class budget, on the class of one
    # macro: 8 in its last result (codewords 252 to 255, four errors each),
    # the round budget, 8 in round 6 and 4 in round 5. All errors sit on one
    # outer codeword per group, which holds at least nine and at most 16 of
    # them.
    tail = sorted(ENGINE_TAIL_CLASS)
    for block in blocks():
        load = BlockLoad(rng)

        # Sinks and class with room for the class flips of every codeword
        best = None
        for _ in range(50):
            sinks = [g + 8 * int(rng.integers(0, OUT_CW // 8)) for g in range(8)]
            on_sinks = load.on_sinks(sinks) & SAFE
            for target in range(RX_MACROS):
                where = on_sinks & (MAP["class"] == target)
                room = [min(ENGINE_TAIL_CLASS[c], int(np.count_nonzero(where[INNER_BITS[c]])))
                        for c in tail]
                score = sum(room)
                if best is None or score > best[0]:
                    best = (score, target, sinks)
            if best[0] == FLIP_BUDGET_IN:
                break
        target, sinks = best[1], best[2]
        on_sinks = load.on_sinks(sinks) & SAFE
        in_class = MAP["class"] == target
        count = dict.fromkeys(sinks, 0)
        placed = 0

        def put(inner, where, number):
            for _ in range(number):
                bits = INNER_BITS[inner]
                bits = bits[where[bits] & ~load.used[bits]]
                if len(bits) == 0:
                    sys.exit(f"inner codeword {inner}: no free bit")
                # Least loaded sink first
                loads = np.array([count[int(j)] for j in MAP["outer"][bits]])
                choice = rng.choice(bits[loads == loads.min()])
                load.used[choice] = True
                count[int(MAP["outer"][choice])] += 1

        for inner in reversed(tail):
            share = ENGINE_TAIL_CLASS[inner]
            put(inner, on_sinks & in_class, share)
            placed += share
            put(inner, on_sinks & ~in_class, 4 - share)
        if placed != FLIP_BUDGET_IN or min(count.values()) < 9 or max(count.values()) > 16:
            sys.exit(f"flip_engine_tail: {placed} class flips, sink loads {sorted(count.values())}")
        pattern.flip_payload(block, load.all_bits())


def chien_rows(first, slots):
    """Four errors for each outer codeword of first, on the inner codewords
    of slots taken in turn, so that one codeword's errors sit apart."""
    count = len(first)
    return [(slots[k + count * e], int(first[k])) for k in range(count) for e in range(4)]


def scenario_early_stop_relock(rng, pattern):
    # Block 6 enters its lane at admission and stops clean at its outer half
    # 3, which accepts 16 Chien decodes. 48 outer codewords have four errors
    # each, and the outer halves take them 16 at a time by index. The last
    # round of outer half 3 puts 12 crossings on two inner codewords of one
    # group, so its drain is the longest that the group budget allows. No
    # inner codeword holds fewer than six errors before that half, so the
    # inner halves never decode. Block 7 is admitted in the slot of that
    # half's end and waits, and the relock in the next slot drops it. Its two
    # errors in each of 20 inner codewords show whether a first inner half
    # ran.
    relock_pattern(rng, pattern, 7, skip=(6, 7))
    load = BlockLoad(rng)
    outers = np.sort(rng.choice(OUT_CW, size=48, replace=False))
    late = int(rng.integers(0, 8))
    pair = [32 * late + int(k) for k in rng.choice(32, size=2, replace=False)]
    spread_cw = [32 * g + int(rng.integers(0, 32)) for g in range(8) if g != late]
    halves = pair * 4 + [c for c in spread_cw for _ in range(8)]
    first_rounds = [c for c in spread_cw for _ in range(7)][:48]
    crossings = chien_rows(outers[:16], halves) + chien_rows(outers[16:32], halves)
    crossings += chien_rows(outers[32:44], first_rounds)
    for k, outer in enumerate(outers[44:]):
        row = [pair[k % 2], pair[k % 2], pair[1 - k % 2], spread_cw[k]]
        crossings += [(inner, int(outer)) for inner in row]
    inners = sorted({inner for inner, _ in crossings})
    for inner in inners:
        mine = [[(i, j) for i, j in crossings[16 * 4 * k:16 * 4 * (k + 1)] if i == inner]
                for k in range(3)]
        for _ in range(40):
            chosen = [load.take(intersection(i, j), 1, "Chien crossing") for part in mine
                      for i, j in part]
            bits = np.concatenate(chosen)
            sets = [bits[sum(len(p) for p in mine[:k]):] for k in range(3)]
            if not any(inner_decodes(inner_degree(state)) for state in sets):
                break
            load.used[bits] = False
        else:
            sys.exit(f"inner codeword {inner} decodes")
    pattern.flip_payload(6, load.all_bits())

    load = BlockLoad(rng)
    nonconverging_core(rng, load)
    for inner in rng.choice(IN_CW, size=20, replace=False):
        load.in_inner(int(inner), 2)
    pattern.flip_payload(7, load.all_bits())


def scenario_miscorrect_restore(rng, pattern):
    # Even blocks: one inner codeword holds the 20 bits of a shifted
    # generator that are not among three chosen ones, so inner half 1
    # decodes it to those three and flips three good bits. The codeword then
    # holds all 23 bits of a codeword, which the outer halves correct, three
    # of them back. Odd blocks carry two errors in each of 24 inner
    # codewords and no repeated flip.
    generator = inner_generator()
    support = np.flatnonzero(generator)
    for block in blocks():
        load = BlockLoad(rng)
        if block % 2 == 0:
            while True:
                inner = int(rng.integers(0, IN_CW))
                shift = int(rng.integers(IN_PAR_BITS, IN_N - len(generator) + 1))
                bits = np.array([inner_bit(inner, int(shift + d)) for d in support])
                if SAFE[bits].all() and np.bincount(MAP["outer"][bits]).max() <= 3:
                    break
            good = rng.choice(len(bits), size=3, replace=False)
            wrong = np.delete(bits, good)
            if not inner_decodes(inner_degree(wrong)):
                sys.exit("the miscorrection is not accepted")
            load.used[wrong] = True
        else:
            for inner in rng.choice(IN_CW, size=24, replace=False):
                load.in_inner(int(inner), 2)
        pattern.flip_payload(block, load.all_bits())


# ============================================================================
# Admission by slots and the last inner half
# ============================================================================

def chien_ladder(rng, load, counts, inners):
    """Outer codewords with four errors each, counts[k] of them by index for
    outer half k + 1, which the Chien budget takes lowest index first. Each
    codeword's errors sit on four of the inner codewords in turn, and no
    inner codeword decodes before the last outer half has cleared it."""
    outers = np.sort(rng.choice(OUT_CW, size=sum(counts), replace=False))
    sets = []
    start = 0
    for count in counts:
        sets.append(outers[start:start + count])
        start += count
    crossings = [[(inners[(4 * k + e) % len(inners)], int(outer))
                  for k, outer in enumerate(part) for e in range(4)] for part in sets]
    for inner in inners:
        mine = [[pair for pair in part if pair[0] == inner] for part in crossings]
        for _ in range(40):
            chosen = [[load.take(intersection(i, j), 1, "ladder crossing")[0] for i, j in part]
                      for part in mine]
            states = [np.array([bit for part in chosen[k:] for bit in part], dtype=np.int64)
                      for k in range(len(chosen))]
            if not any(inner_decodes(inner_degree(state)) for state in states):
                break
            for part in chosen:
                load.used[part] = False
        else:
            sys.exit(f"inner codeword {inner} decodes")


def ladder_inners(rng, count):
    """One inner codeword in each of count inner groups."""
    groups = rng.choice(8, size=count, replace=False)
    return [32 * int(g) + int(rng.integers(0, 32)) for g in groups]


def plain_cut_load(rng):
    load = BlockLoad(rng)
    nonconverging_core(rng, load)
    for inner in rng.choice(IN_CW, size=20, replace=False):
        load.in_inner(int(inner), 2)
    return load.all_bits()


def scenario_admit_nine_chien_relock(rng, pattern):
    # Block 6 enters its lane at admission and stops clean at its outer half
    # 3, which runs exactly nine Chien jobs, so its third Chien round holds
    # one job and ends after the slot. Block 7 is admitted at the end of that
    # slot, and the relock falls into the next. Block 7 carries two errors in
    # each of 20 inner codewords, which its first inner half would correct.
    relock_pattern(rng, pattern, 7, skip=(6, 7))
    load = BlockLoad(rng)
    chien_ladder(rng, load, (16, 16, 9), ladder_inners(rng, 7))
    pattern.flip_payload(6, load.all_bits())
    pattern.flip_payload(7, plain_cut_load(rng))


def scenario_admit_unsettled_clean(rng, pattern):
    # Even blocks enter their lane at admission and stop clean at outer half
    # 3, which runs 16 Chien jobs. Each odd block is admitted at the end of
    # that slot and runs all its halves in the other lane.
    for block in blocks():
        load = BlockLoad(rng)
        if block % 2 == 0:
            chien_ladder(rng, load, (16, 16, 16), ladder_inners(rng, 8))
        else:
            nonconverging_core(rng, load)
        pattern.flip_payload(block, load.all_bits())


def scenario_admit_read_open(rng, pattern):
    # Every block runs all twelve halves at the worst case that the count
    # rules allow: 16 Chien jobs whose last round fills inner group 0, which
    # the next inner half reads first, three-error decodes at codewords 224
    # to 239 in the first inner halves and four-error decodes at 240 to 255
    # from inner half 3 on, each set at an outer group budget. Each waiting
    # block is admitted while the other lane runs its last inner half.
    for block in blocks():
        load = BlockLoad(rng, sink_groups(3, 7))
        heavy_outer(load, 2, 0, 12)
        inner_tail(load, range(224, 240), 3, 3)
        inner_tail(load, range(240, 256), 4, 7)
        load.secure_pins()
        pattern.flip_payload(block, load.all_bits())


LAST_INNER_EARLY = 22
LAST_INNER_FLIPS = 8 * (10 * 3 + 12 * 4) + 32 * 3


def scenario_last_inner_bursts(rng, pattern):
    # Codewords 224 to 255 hold three errors each, and codewords 4g to 4g+3
    # of that range all theirs on one sink of outer group g, so groups 0 to
    # 7 take 12 crossings each in consecutive result cycles. Codewords 8m+g
    # for m = 0 to 21 fill the budget of group g in inner halves 1 to 5 (five
    # of three errors in each of the first two, four of four errors in each
    # later one), which defers the run until inner half 6, the last. Each
    # sink is pinned, so the block runs all its halves. Bits are picked so
    # that no class passes its round or half budget.
    for block in blocks():
        load = BlockLoad(rng, [g + 8 * int(rng.integers(0, OUT_CW // 8)) for g in range(8)])
        load.pin(range(176, 184))
        class_load = {}

        def put(inner, sink, count, half):
            bits = intersection(inner, sink)
            bits = bits[~load.used[bits] & SAFE[bits]]
            round_key = (half, inner // 32)
            for _ in range(count):
                loads = np.array([class_load.get((round_key, int(c)), 0) * 4
                                  + class_load.get((half, int(c)), 0) for c in MAP["class"][bits]])
                choice = int(rng.choice(bits[loads == loads.min()]))
                load.used[choice] = True
                bits = bits[bits != choice]
                for key in (round_key, half):
                    name = (key, int(MAP["class"][choice]))
                    class_load[name] = class_load.get(name, 0) + 1

        sink_of = {sink % 8: sink for sink in load.sinks}
        for g in range(8):
            sink = sink_of[g]
            for m in range(LAST_INNER_EARLY):
                half = m // 5 if m < 10 else 2 + (m - 10) // 4
                put(8 * m + g, sink, 3 if m < 10 else 4, half)
            for inner in range(224 + 4 * g, 228 + 4 * g):
                put(inner, sink, 3, 5)
        worst_round = max(v for (key, _), v in class_load.items() if isinstance(key, tuple))
        worst_half = max(v for (key, _), v in class_load.items() if not isinstance(key, tuple))
        if worst_round > 8 or worst_half > FLIP_BUDGET_IN:
            sys.exit(f"last_inner_bursts: class loads {worst_round} a round, {worst_half} a half")
        load.secure_pins()
        pattern.flip_payload(block, load.all_bits())
# Full-rate worst cases and stress
# ============================================================================

ITERATIONS = 6

# Sinks of outer groups 3 and 7 below every late Chien candidate, so that
# they take the first 12 Chien jobs of every outer half
LOW_SINKS = [j for j in sink_groups(3, 7) if j < 48]
LATE_CANDIDATES = 14


def spread_on_class(load, inners, total, where, target):
    """total errors on the class target over the inner codewords, at least
    one and at most three in each, all on bits of where."""
    room = [min(3, int(np.count_nonzero((where & (MAP["class"] == target) & ~load.used
                                         & SAFE)[INNER_BITS[inner]])))
            for inner in inners]
    counts = [1] * len(inners)
    for _ in range(total - len(inners)):
        spare = [k for k in range(len(inners)) if counts[k] < room[k]]
        if not spare:
            sys.exit(f"class {target}: no room for {total} errors in {list(inners)}")
        counts[min(spare, key=lambda k: counts[k])] += 1
    if min(room) < 1:
        sys.exit(f"class {target}: an inner codeword of {list(inners)} has no bit")
    for inner, count in zip(inners, counts):
        load.in_inner(inner, count, where & (MAP["class"] == target))


def chien_tail(load, filler_group, candidate_group, candidates, late_where=None, late_counts=None):
    """The outer halves of heavy_outer, with late_where choosing late_counts
    of the six errors of each late candidate. With the sinks of LOW_SINKS and
    14 candidates, every outer half has four candidates in its last round."""
    load.pin(inner_group_codewords(filler_group))
    load.pin(inner_group_codewords(candidate_group))
    free = load.free_outers()
    late = free[len(free) - candidates:]
    below = sum(1 for sink in load.sinks if sink < late[0])
    held = free[:max(0, 12 - below)]
    filler = free[len(held):len(held) + 24]
    outer_spread(load, held, 6, inner_group_mask(filler_group))
    load.held = list(held)
    outer_spread(load, filler, 3, inner_group_mask(filler_group))
    group = inner_group_mask(candidate_group)
    for index, outer in enumerate(late):
        if late_where is None:
            load.in_outer(outer, 6, group)
        else:
            load.in_outer(outer, late_counts[index], group & late_where)
            load.in_outer(outer, 6 - late_counts[index], group & ~late_where)


def class_with_room(rng, needs):
    """A class, in random order, with at least count bits of where in each
    inner codeword, for every (where, inners, count) of needs."""
    for target in rng.permutation(RX_MACROS):
        in_class = MAP["class"] == target
        if all(np.count_nonzero((where & in_class)[INNER_BITS[inner]]) >= count
               for where, inners, count in needs for inner in inners):
            return int(target)
    sys.exit("no class has room for the load")


def block_class(block, base):
    """The class that maps to the macro of class base in block 0. Each
    block moves it by 5 x 816 mod 52 = 24."""
    return (base - 24 * block) % RX_MACROS


def scenario_flip_round_macro(rng, pattern):
    # Every inner half h accepts the issue group 200 + 4(h-1) in round 6
    # and 232 + 4(h-1) in round 7, each with 8 flips on the class of one
    # macro, which fills the round budget, so the next groups wait for the
    # next half. Half 5 ends with codewords 248 to 251. Every outer half
    # accepts two Chien decodes of its last round with 8 of their 12 errors
    # on the same macro. All inner loads sit on sinks.
    sinks = np.isin(MAP["outer"], LOW_SINKS) & SAFE
    late = [j for j in range(OUT_CW) if j not in LOW_SINKS][-LATE_CANDIDATES:]

    def inner_fits(target):
        in_class = MAP["class"] == target
        for first in list(range(200, 224, 4)) + list(range(232, 256, 4)):
            room = [min(3, int(np.count_nonzero((sinks & in_class)[INNER_BITS[inner]])))
                    for inner in range(first, first + 4)]
            if min(room) < 1 or sum(room) < 8:
                return False
        return True

    def outer_counts(target, group):
        """Class errors of each late candidate, 8 for every pair that one
        outer half accepts, or None."""
        where = inner_group_mask(group) & SAFE & (MAP["class"] == target)
        room = [min(6, int(np.count_nonzero(where[OUTER_BITS[outer]]))) for outer in late]
        counts = []
        for first, second in zip(room[0::2], room[1::2]):
            count = min(first, max(4, 8 - second))
            if 8 - count > second:
                return None
            counts += [count, 8 - count]
        return counts

    def place(target):
        if not inner_fits(target):
            return None
        for group in (0, 1, 3, 4, 5):
            counts = outer_counts(target, group)
            if counts:
                return group, counts
        return None

    # One macro for as many blocks as it fits, another class where not
    bases = rng.permutation(RX_MACROS)
    base = max(bases, key=lambda each: sum(place(block_class(block, each)) is not None
                                           for block in blocks()))
    for block in blocks():
        target = block_class(block, int(base))
        if place(target) is None:
            target = next(int(each) for each in bases if place(each) is not None)
        group, counts = place(target)
        load = BlockLoad(rng, LOW_SINKS)
        chien_tail(load, 2, group, LATE_CANDIDATES, MAP["class"] == target, counts)
        on_sinks = load.on_sinks()
        for half in range(ITERATIONS):
            spread_on_class(load, range(200 + 4 * half, 204 + 4 * half), 8, on_sinks, target)
            spread_on_class(load, range(232 + 4 * half, 236 + 4 * half), 8, on_sinks, target)
        load.secure_pins()
        pattern.flip_payload(block, load.all_bits())


def scenario_group_burst_runs(rng, pattern):
    # Inner half 1: codewords 224 to 255 with three errors each, the twelve
    # of codewords 224 + 4g to 227 + 4g all on outer group g. Outer half 1:
    # sixteen Chien decodes, twelve of four errors and, in the last round,
    # four of eight errors, the k-th all on inner group k. Each outer
    # codeword's errors sit four to one inner codeword, which the limit of
    # iteration 1 refuses, and the block is clean after two halves.
    for block in blocks():
        load = BlockLoad(rng)
        for group in range(8):
            for inner in range(224 + 4 * group, 228 + 4 * group):
                load.in_inner(inner, 3, outer_group(group))
        outers = np.sort(rng.choice(OUT_CW, size=16, replace=False))
        first = [32 * g + int(k) for g in (4, 5, 6) for k in rng.choice(32, size=3, replace=False)]
        first += [32 * g + int(rng.integers(0, 16)) for g in (0, 1, 2)]
        for outer, inner in zip(outers[:12], first):
            load.take(intersection(inner, int(outer)), 4, "Chien host")
        for group, outer in enumerate(outers[12:]):
            for inner in rng.choice(range(32 * group + 16, 32 * group + 32), size=2, replace=False):
                load.take(intersection(int(inner), int(outer)), 4, "Chien host")
        pattern.flip_payload(block, load.all_bits())


def split_on_groups(load, inners, target, first, second, on_first):
    """Two errors on the class target in each inner codeword, on_first of
    them in all on bits of first and the rest on bits of second."""
    in_class = (MAP["class"] == target) & ~load.used & SAFE
    rooms = [(min(2, int(np.count_nonzero((first & in_class)[INNER_BITS[inner]]))),
              min(2, int(np.count_nonzero((second & in_class)[INNER_BITS[inner]]))))
             for inner in inners]
    counts = []
    left = on_first
    for index, (room_first, room_second) in enumerate(rooms):
        later = sum(room for room, _ in rooms[index + 1:])
        count = max(2 - room_second, left - later, 0)
        if count > min(room_first, left):
            return False
        counts.append(count)
        left -= count
    for inner, count in zip(inners, counts):
        load.in_inner(inner, count, first & in_class)
        load.in_inner(inner, 2 - count, second & in_class)
    return True


def worst_halves(rng, load):
    """Both halves of every iteration at the worst case that the count
    rules allow. Inner halves 1 and 2 end with the issue groups 232 to 235
    and 236 to 239 (three errors each), which with the groups 216 to 219
    and 220 to 223 of round 6 fill the budget of outer group 7. A class
    per round keeps each pair to its own half. Inner halves 3 to 6 end
    with four-error decodes of 240 to 255, four a half, 16 crossings on
    outer group 7. Every outer half runs 16 Chien jobs and accepts two of
    its last round, 12 crossings on inner group 0."""
    chien_tail(load, 2, 0, LATE_CANDIDATES)
    group_three = load.on_sinks([j for j in load.sinks if j % 8 == 3]) & SAFE
    group_seven = load.on_sinks([j for j in load.sinks if j % 8 == 7]) & SAFE
    tail_class = class_with_room(rng, [(group_seven, range(232, 240), 2)])
    for half in range(2):
        for inner in range(232 + 4 * half, 236 + 4 * half):
            load.in_inner(inner, 2, group_seven & (MAP["class"] == tail_class))
            load.in_inner(inner, 1, group_seven & (MAP["class"] != tail_class))
    for round_class in rng.permutation(RX_MACROS):
        if all(split_on_groups(load, range(216 + 4 * half, 220 + 4 * half), round_class,
                               group_seven, group_three, 4) for half in range(2)):
            break
    else:
        sys.exit("no class has room for the round 6 loads")
    inner_tail(load, range(240, 256), 4, 7)
    load.secure_pins()


def scenario_worst_halves_lane(rng, pattern):
    for block in blocks():
        load = BlockLoad(rng, LOW_SINKS)
        worst_halves(rng, load)
        pattern.flip_payload(block, load.all_bits())


def raw_flips(rng, words, rate):
    """Independent bit errors at a raw rate."""
    flips = []
    chunk = 1 << 22
    total = words * WORD_W
    for start in range(0, total, chunk):
        size = min(chunk, total - start)
        count = rng.binomial(size, rate)
        flips.append(start + np.unique(rng.integers(0, size, size=count)))
    return np.concatenate(flips)


def scenario_stress_random(rng, pattern):
    # Random words in place of every block, frame alignment and MFAS
    # bytes kept
    first = FIRST_BLOCK * BLOCK_WORDS
    for word in range(first, first + BLOCKS * BLOCK_WORDS):
        mask = int.from_bytes(rng.bytes(WORD_W // 8), "big")
        if word % FRAME_WORDS == 0:
            mask &= (1 << (WORD_W - 56)) - 1
        pattern.masks[word] = mask


def scenario_stress_awgn_5e3(rng, pattern):
    pattern.flip_stream(raw_flips(rng, STREAM_WORDS, 5e-3))


def scenario_stress_awgn_1e2(rng, pattern):
    pattern.flip_stream(raw_flips(rng, STREAM_WORDS, 1e-2))


def scenario_operating_point(rng, pattern):
    pattern.flip_stream(raw_flips(rng, STREAM_WORDS, OPERATING_P))


def scenario_counter_distance(rng, pattern):
    # Errored blocks two error-free blocks apart, so that no other block's
    # counts can land between two snapshots (see the testbench)
    for block in range(FIRST_BLOCK, FIRST_BLOCK + BLOCKS, COUNTER_SPACING):
        start = block * BLOCK_WORDS * WORD_W
        pattern.flip_stream(start + raw_flips(rng, BLOCK_WORDS, OPERATING_P))


def scenario_stress_worst(rng, pattern):
    scenario_worst_halves_lane(rng, pattern)


# ============================================================================
# Flip engine loads
# ============================================================================

# A load aims at the set of macros m with m mod LOAD_STRIDE = set, seven or
# six macros, and set LOAD_SET unless the scenario picks another.
LOAD_STRIDE = 8
LOAD_SET = 0

# Aligned word k of the receive store is stream word k - 1 at the testbench's
# bit offset, because the aligner takes each word from the window of the
# previous and the current line word.
ALIGN_LAG = 1

# Sinks take the two top outer codewords of every group, so inner loads can
# reach every group port and the Chien loads below them come first.
ENGINE_SINKS = list(range(48, 64))
ENGINE_PINS_PER_GROUP = 3
ENGINE_CHIEN_LOADS = 43
ENGINE_DRAWS = 20

# Share of inner loads that take a codeword with parity bits of their
# class where the round has one. A larger share often leaves a load of the
# round without a codeword.
PARITY_FIRST = 0.6

# Inner flips of one class in decode order. Iterations 1 and 2 take the
# three-error decodes, a half each, and iterations 3 to 6 the four-error
# ones, five a half on a macro of pick slot 0 and four on the others.
ENGINE_INNER_EARLY = [3, 3, 3, 3, 3, 3, 2]
ENGINE_INNER_LATE_FULL = 5
ENGINE_INNER_LATE_PART = 4
ROUNDS = IN_CW // 32


def engine_macros(engine):
    return list(range(engine, RX_MACROS, LOAD_STRIDE))


def macro_class(macro, block):
    """Class whose pieces lie in the macro in this stream block."""
    return (macro - 5 * (BLOCK_WORDS * block + ALIGN_LAG)) % RX_MACROS


def parity_bits(inner):
    """Block word, bus bit and class of the 40 parity bits of an inner
    codeword."""
    row = inner // 32
    bits = []
    for k in range(IN_PAR_BITS):
        position = 31360 + IN_PAR_BITS * (inner % 32) + k
        word = ROW_WORDS * row + position // WORD_W
        piece = (position % WORD_W) // PIECE_W
        bits.append((word, WORD_W - 1 - position % WORD_W, (5 * word + piece) % RX_MACROS))
    return bits


class NoRoom(Exception):
    """The drawn pins and codewords leave no room for a load."""


def spread_rounds(count, shift):
    """Round of each of count items, in order, spread over the half and
    turned by shift rounds."""
    return sorted((k * ROUNDS // count + shift) % ROUNDS for k in range(count))


class EngineLoad:
    """One block whose every half loads the macros of one flip engine.

    Inner loads sit on sinks or on inner parity bits, so only inner halves
    correct them, and the class budget of each half defers the rest to the
    next inner half. Chien loads of eight errors sit on pinned inner
    codewords, and the class budget of 13 takes seven of them a half."""

    def __init__(self, rng, block, engine, sinks=ENGINE_SINKS, group_pins=ENGINE_PINS_PER_GROUP):
        self.rng = rng
        self.block = block
        macros = engine_macros(engine)
        self.slot0 = [macro_class(m, block) for m in macros[0::2]]
        self.slot1 = [macro_class(m, block) for m in macros[1::2]]
        self.load = BlockLoad(rng, sinks)
        self.parity = []
        self.parity_used = set()
        self.group_use = np.zeros(8, dtype=np.int64)
        pins = []
        for group in range(8):
            picks = rng.choice(32, group_pins, replace=False)
            pins += [32 * group + int(k) for k in picks]
        self.load.pin(sorted(pins))
        self.load.held = list(sinks)

    def inner_where(self):
        """Bits that an inner load may take."""
        return self.load.on_sinks()

    def inner_item(self, inner, target, count):
        """count flips of one class in one inner codeword, parity bits
        first, then sink bits of the least used outer groups."""
        free = [(word, bit) for word, bit, c in parity_bits(inner)
                if c == target and (word, bit) not in self.parity_used]
        taken = min(count, len(free))
        for index in self.rng.choice(len(free), taken, replace=False) if taken else []:
            self.parity_used.add(free[index])
            self.parity.append(free[index])
        for _ in range(count - taken):
            bits = INNER_BITS[inner]
            bits = bits[self.inner_where()[bits] & (MAP["class"][bits] == target)
                        & ~self.load.used[bits] & SAFE[bits]]
            if len(bits) == 0:
                return False
            groups = MAP["outer"][bits] % 8
            use = self.group_use[groups]
            choice = int(self.rng.choice(bits[use == use.min()]))
            self.load.used[choice] = True
            self.group_use[MAP["outer"][choice] % 8] += 1
        return True

    def room(self, inner, target):
        bits = INNER_BITS[inner]
        crossing = np.count_nonzero(self.inner_where()[bits] & (MAP["class"][bits] == target)
                                    & ~self.load.used[bits] & SAFE[bits])
        parity = sum(1 for word, bit, c in parity_bits(inner)
                     if c == target and (word, bit) not in self.parity_used)
        return crossing + parity

    def inner_items(self):
        items = {r: [] for r in range(ROUNDS)}
        for shift, target in enumerate(self.slot0 + self.slot1):
            if target in self.slot0:
                early = ENGINE_INNER_EARLY * 2
                late = [4] * (4 * ENGINE_INNER_LATE_FULL)
            else:
                early = [3] * 12
                late = [4] * (4 * ENGINE_INNER_LATE_PART)
            for counts in (early, late):
                rounds = spread_rounds(len(counts), shift)
                for rnd, count in zip(rounds, counts):
                    items[rnd].append((target, count))
        return items

    def inner_loads(self):
        items = self.inner_items()
        for rnd in range(ROUNDS):
            free = [c for c in range(32 * rnd, 32 * rnd + 32) if c not in self.load.pinned]
            wanted = items[rnd]
            if len(wanted) > len(free):
                raise NoRoom(f"engine load: round {rnd} needs {len(wanted)} codewords")
            placed = self.place_round(free, wanted)
            if placed is None:
                raise NoRoom(f"engine load: no room in round {rnd} for {len(wanted)} loads")
            for (target, count), inner in zip(wanted, placed):
                if not self.inner_item(inner, target, count):
                    raise NoRoom(f"engine load: codeword {inner} lacks bits of class {target}")

    def place_round(self, free, wanted):
        """Codewords for the loads of one round. The loads of each class
        take rising codewords in their order, so each class meets its
        budgets in the planned order."""
        targets = sorted(set(t for t, _ in wanted))
        room = {(c, t): self.room(c, t) for c in free for t in targets}
        parity_room = {(c, t): sum(1 for word, bit, each in parity_bits(c)
                                   if each == t and (word, bit) not in self.parity_used)
                       for c in free for t in targets}
        for _ in range(200):
            slots = set(free)
            placed = [None] * len(wanted)
            for target in self.rng.permutation(targets):
                last = -1
                for k in [k for k in range(len(wanted)) if wanted[k][0] == target]:
                    fits = [c for c in sorted(slots)
                            if c > last and room[(c, target)] >= wanted[k][1]]
                    if not fits:
                        break
                    # Parity bits cross no group, so they are taken where a
                    # codeword has them.
                    parity = [c for c in fits if parity_room[(c, target)] >= wanted[k][1]]
                    if parity and self.rng.random() < PARITY_FIRST:
                        pick = parity[0]
                    else:
                        pick = fits[0] if self.rng.random() < 0.5 or len(fits) == 1 else fits[1]
                    placed[k] = pick
                    slots.remove(pick)
                    last = pick
            if all(p is not None for p in placed):
                return placed
        return None

    def one_inner_half(self):
        """Loads that one inner half takes whole: 20 flips on every macro of
        the engine in three-error decodes."""
        items = {r: [] for r in range(ROUNDS)}
        for shift, target in enumerate(self.slot0 + self.slot1):
            rounds = spread_rounds(len(ENGINE_INNER_EARLY), shift)
            for rnd, count in zip(rounds, ENGINE_INNER_EARLY):
                items[rnd].append((target, count))
        for rnd in range(ROUNDS):
            free = [c for c in range(32 * rnd, 32 * rnd + 32) if c not in self.load.pinned]
            placed = self.place_round(free, items[rnd])
            if placed is None:
                raise NoRoom(f"one inner half: no room in round {rnd}")
            for (target, count), inner in zip(items[rnd], placed):
                if not self.inner_item(inner, target, count):
                    raise NoRoom(f"one inner half: codeword {inner} lacks bits of class {target}")

    def chien_loads(self):
        on_pins = np.isin(MAP["inner"], self.load.pinned) & SAFE
        free = [j for j in range(OUT_CW) if j not in ENGINE_SINKS
                and all(np.count_nonzero((on_pins & (MAP["class"] == t))[OUTER_BITS[j]]) >= 2
                        for t in self.slot0)]
        if len(free) < ENGINE_CHIEN_LOADS:
            raise NoRoom(f"engine load: {len(free)} outer codewords with room for the Chien loads")
        chosen = sorted(int(j) for j in self.rng.choice(free, ENGINE_CHIEN_LOADS, replace=False))

        # Each half takes seven loads in index order. Their crossings are
        # spread over the inner groups, so that no group budget defers one
        # and changes that order.
        group_use = np.zeros(8, dtype=np.int64)
        for index, outer in enumerate(chosen):
            if index % 7 == 0:
                group_use[:] = 0
            if index % 7 == 6:
                counts = [(t, 1) for t in self.slot0]
                counts += list(zip(self.slot1 + self.slot1, [2, 1, 1]))
            else:
                counts = [(t, 2) for t in self.slot0]
            for target, count in counts:
                for _ in range(count):
                    self.take_outer_bit(outer, on_pins & (MAP["class"] == target), group_use,
                                        f"engine load: outer codeword {outer} lacks pinned bits "
                                        f"of class {target}")
            if group_use.max() > GROUP_BUDGET_OUT:
                raise NoRoom(f"engine load: Chien loads put {group_use.max()} crossings "
                             "on an inner group")

    def take_outer_bit(self, outer, allowed, group_use, missing):
        """Marks a free bit of outer codeword outer that allowed admits, on
        an inner group with the fewest crossings so far."""
        bits = OUTER_BITS[outer]
        bits = bits[allowed[bits] & ~self.load.used[bits]]
        if len(bits) == 0:
            raise NoRoom(missing)
        use = group_use[MAP["inner"][bits] // 32]
        choice = int(self.rng.choice(bits[use == use.min()]))
        self.load.used[choice] = True
        group_use[MAP["inner"][choice] // 32] += 1

    def write(self, pattern):
        self.load.secure_pins()
        pattern.flip_payload(self.block, self.load.all_bits())
        base = self.block * BLOCK_WORDS
        for word, bit in self.parity:
            pattern.flip_word_bit(base + word, bit)


# Paced inner loads. A class takes at most FLIP_ROUND_IN = 8 flips of a round
# in one half, two decodes of three or four errors, so the loads of one
# class and round leave two a half. PACED_EARLY three-error decodes in a
# round last for iterations 1 and 2 and PACED_LATE four-error decodes for
# iterations 3 to 6, so the last inner half keeps the load of the others.
PACED_EARLY = 4
PACED_LATE = 8


def paced_items(classes, early_rounds, late_rounds):
    """Loads of each round for the classes in order, with early_rounds and
    late_rounds rounds per class. Each class takes its rounds where the
    fewest loads are so far, early and late rounds apart."""
    items = {r: [] for r in range(ROUNDS)}
    for index, target in enumerate(classes):
        taken = []
        for rounds, count, errors in ((early_rounds[index], PACED_EARLY, 3),
                                      (late_rounds[index], PACED_LATE, 4)):
            order = sorted((r for r in range(ROUNDS) if r not in taken),
                           key=lambda r: (len(items[r]), (r - 3 * index) % ROUNDS))
            for rnd in sorted(order[:rounds]):
                items[rnd] += [(target, errors)] * count
                taken.append(rnd)
    return items


class PacedLoad(EngineLoad):
    """EngineLoad with paced inner loads: three early rounds and two late
    rounds a class, which put 18 flips a class on the first two inner
    halves and 16 on each later one."""

    early_rounds = 3
    late_rounds = 2

    def inner_items(self):
        classes = self.slot0 + self.slot1
        return paced_items(classes, [self.early_rounds] * len(classes),
                           [self.late_rounds] * len(classes))


def drawn(block, draw):
    """The first load that draw places within ENGINE_DRAWS tries."""
    for _ in range(ENGINE_DRAWS):
        try:
            return draw()
        except NoRoom as reason:
            problem = reason
    sys.exit(f"block {block}: {problem}")


def engine_block(rng, block, engine):
    load = EngineLoad(rng, block, engine)
    load.inner_loads()
    load.chien_loads()
    return load


def paced_block(rng, block, engine):
    load = PacedLoad(rng, block, engine)
    load.inner_loads()
    load.chien_loads()
    return load


def scenario_flip_engine_flood(rng, pattern):
    # Every half of every block loads the seven macros of one flip engine.
    # Inner halves aim at 20 flips a macro (18 on the three macros of pick
    # slot 1 in iterations 1 and 2, 16 later), and every outer half puts
    # 13 on each macro of pick slot 0.
    for block in blocks():
        drawn(block, lambda: engine_block(rng, block, LOAD_SET)).write(pattern)


READ_FIRST_SINKS = list(range(4, 12))
READ_FIRST_WORDS = 11
READ_FIRST_FLOOD = 5
READ_FIRST_ROW0 = 5


def word0_engine(block):
    """Engine of the macro that holds piece 0 of the block's first word,
    which is class 0."""
    return (5 * (BLOCK_WORDS * block + ALIGN_LAG)) % RX_MACROS % LOAD_STRIDE


class ReadFirstLoad(EngineLoad):
    """A block of one iteration whose outer half, its last, first fills
    the engine of its first word's macro with closed-form decodes, then
    corrects block words 0 to 10 in the first Chien round, and puts the
    round budget on that macro in the last Chien round."""

    def __init__(self, rng, block):
        super().__init__(rng, block, word0_engine(block), READ_FIRST_SINKS)
        self.first = 0
        self.slot0 = self.slot0 + self.slot1
        self.slot1 = []
        self.others = [target for target in self.slot0 if target != self.first]

    def inner_where(self):
        """The inner half comes first and corrects all its loads, so they
        may sit on any outer codeword."""
        return np.ones(BLOCK_PAYLOAD, dtype=bool)

    def outer_loads(self):
        on_pins = np.isin(MAP["inner"], self.load.pinned) & SAFE
        early_words = MAP["word"] < READ_FIRST_WORDS
        group_use = np.zeros(8, dtype=np.int64)

        def put(outer, where, count):
            for _ in range(count):
                self.take_outer_bit(outer, where & on_pins, group_use,
                                    f"read-first load: outer codeword {outer} lacks bits")

        # Closed-form decodes first, three flips each on the engine's other
        # classes, READ_FIRST_FLOOD a class
        flood = [(t, 1) for t in self.others for _ in range(READ_FIRST_FLOOD)]
        closed = list(range(16, OUT_CW))
        for k in range(0, len(flood), 3):
            outer = closed[k // 3]
            for target, count in flood[k:k + 3]:
                put(outer, MAP["class"] == target, count)

        # First Chien round: block words 0 to 10 of outer codewords 0 to 3,
        # off the first word's class, which the last round fills
        for outer in range(4):
            put(outer, early_words & (MAP["class"] != self.first), READ_FIRST_ROW0)

        # Last Chien round: two flips of the first word's class each, the
        # round budget, and one on each other class of the engine
        for outer in range(12, 16):
            put(outer, MAP["class"] == self.first, 2)
            for target in self.others:
                put(outer, MAP["class"] == target, 1)
        if group_use.max() > GROUP_BUDGET_OUT:
            raise NoRoom(f"read-first load: {group_use.max()} crossings on an inner group")


def read_first_block(rng, block):
    load = ReadFirstLoad(rng, block)
    load.one_inner_half()
    load.outer_loads()
    return load


def scenario_flip_tail_read_first(rng, pattern):
    # Even blocks run six iterations with the loads of flip_engine_flood on
    # the engine of the next block's first word. Odd blocks run one
    # iteration, whose outer half ends in the tail of ReadFirstLoad while
    # the even block before runs its inner half 5 in the other lane.
    for block in blocks():
        if block % 2 == 0:
            load = drawn(block, lambda: paced_block(rng, block, word0_engine(block + 1)))
        else:
            load = drawn(block, lambda: read_first_block(rng, block))
        load.write(pattern)


def scenario_flip_inner_store_short(rng, pattern):
    # The shortest stream found for the inner store: block 2 with the load
    # of flip_engine_flood, and block 3 with one inner half of 20 flips on
    # every macro of the same engine.
    drawn(2, lambda: engine_block(rng, 2, LOAD_SET)).write(pattern)

    def one_half():
        load = EngineLoad(rng, 3, LOAD_SET)
        load.one_inner_half()
        return load

    drawn(3, one_half).write(pattern)


def scenario_flip_outer_store_short(rng, pattern):
    # The shortest stream found for the outer store: block 2 with the Chien
    # loads of flip_engine_flood alone on the engine of block 3's first
    # word, and block 3 as an odd block of flip_tail_read_first.
    def chien_only():
        load = EngineLoad(rng, 2, word0_engine(3))
        load.chien_loads()
        return load

    drawn(2, chien_only).write(pattern)
    drawn(3, lambda: read_first_block(rng, 3)).write(pattern)


def scenario_flip_engine_relock(rng, pattern):
    # The loads of flip_engine_flood on even blocks, and nine errors on one
    # crossing in odd blocks, so that both lanes run every half but only
    # one carries the flip loads, which the flip stores hold. Frames 14 to
    # 16 carry the MFAS of the frame after them, so a relock is flagged on
    # word 0 of block 8 and another three frames later.
    for block in blocks():
        if block % 2:
            load = BlockLoad(rng)
            nonconverging_core(rng, load)
            pattern.flip_payload(block, load.all_bits())
            continue
        drawn(block, lambda: engine_block(rng, block, LOAD_SET)).write(pattern)
    for frame in range(14, 17):
        flip_mfas(pattern, frame, frame + 1)


# ============================================================================
# Flip order by macro
# ============================================================================

CLUSTER_PINS_PER_GROUP = 6

# Chien loads of one outer half in decode order, as (class index within pick
# slot 0, errors). Each decode puts all its flips on one macro, and the
# second round turns back, so the class budget of 13 is reached on every
# macro of the slot.
CLUSTER_CHIEN = [(0, 8), (1, 8), (2, 8), (3, 8), (3, 5), (2, 5), (1, 5), (0, 5)]


class ClusterLoad(EngineLoad):
    """The loads of EngineLoad, placed so that the decodes of every inner
    round take the macros of the engine one after the other, each macro's
    loads on consecutive codewords. Odd rounds turn the order back, so the
    last macro of a round is also the first of the next."""

    def __init__(self, rng, block, engine, group_pins=ENGINE_PINS_PER_GROUP, paced=None):
        super().__init__(rng, block, engine, group_pins=group_pins)
        self.paced = paced

    def inner_items(self):
        """The loads of EngineLoad, or paced loads with the early and late
        rounds of each class that paced gives."""
        if self.paced is None:
            return super().inner_items()
        early, late = self.paced
        return paced_items(self.slot0 + self.slot1, early, late)

    def order(self, rnd):
        classes = self.slot0 + self.slot1
        return classes if rnd % 2 == 0 else classes[::-1]

    def inner_loads(self):
        """Each round takes its loads in the macro order, every load on the
        next codeword with room for it. A load that finds none is left out,
        and the testbench checks the loads that the model applied."""
        items = self.inner_items()
        self.left_out = 0
        for rnd in range(ROUNDS):
            free = [c for c in range(32 * rnd, 32 * rnd + 32) if c not in self.load.pinned]
            order = self.order(rnd)
            wanted = sorted(items[rnd], key=lambda item: order.index(item[0]))
            last = -1
            taken = set()
            for target, count in wanted:
                fits = [c for c in free if c > last and self.room(c, target) >= count]

                # Paced loads must all be placed, since the last inner half
                # lives on them. One that finds no codeword further on takes
                # the first free one of its round.
                if not fits and self.paced is not None:
                    fits = [c for c in free if c not in taken and self.room(c, target) >= count]
                if not fits:
                    self.left_out += 1
                    continue
                if not self.inner_item(fits[0], target, count):
                    raise NoRoom(f"cluster load: codeword {fits[0]} lacks bits of class {target}")
                taken.add(fits[0])
                last = max(last, fits[0])

    def chien_loads(self):
        """Chien loads of eight or five errors on one macro each, on pinned
        bits, eight a half in the order of CLUSTER_CHIEN."""
        on_pins = np.isin(MAP["inner"], self.load.pinned) & SAFE
        outers = [j for j in range(OUT_CW) if j not in ENGINE_SINKS]
        group_use = np.zeros(8, dtype=np.int64)
        for index, outer in enumerate(outers):
            if index % len(CLUSTER_CHIEN) == 0:
                group_use[:] = 0
            slot, count = CLUSTER_CHIEN[index % len(CLUSTER_CHIEN)]
            target = self.slot0[slot]
            for _ in range(count):
                self.take_outer_bit(outer, on_pins & (MAP["class"] == target), group_use,
                                    f"cluster load: outer codeword {outer} lacks pinned bits "
                                    f"of class {target}")
            if group_use.max() > GROUP_BUDGET_OUT:
                raise NoRoom(f"cluster load: Chien loads put {group_use.max()} crossings "
                             "on an inner group")


def cluster_block(rng, block, chien, paced=None):
    """A block of ClusterLoad with the Chien loads of EngineLoad ("flood"),
    of ClusterLoad ("cluster") or none, and paced inner loads if given."""
    load = ClusterLoad(rng, block, LOAD_SET,
                       CLUSTER_PINS_PER_GROUP if chien == "cluster" else ENGINE_PINS_PER_GROUP,
                       paced)
    load.inner_loads()
    if chien == "cluster":
        load.chien_loads()
    elif chien == "flood":
        EngineLoad.chien_loads(load)
    print(f"block {block}: {load.left_out} inner loads without a codeword", file=sys.stderr)
    return load


# Early and late rounds of each class, pick slot 0 first. With six pinned
# codewords a group, 208 codewords take the 168 loads of the second set.
CLUSTER_PACED = ([3] * 7, [2] * 7)
CLUSTER_BOTH_PACED = ([3, 3, 3, 3, 2, 2, 2], [2, 2, 2, 2, 2, 1, 1])


def scenario_flip_cluster_inner(rng, pattern):
    # The Chien loads of flip_engine_flood and paced inner loads, with every
    # inner round taking the engine's macros one after the other.
    for block in blocks():
        drawn(block, lambda: cluster_block(rng, block, "flood", CLUSTER_PACED)).write(pattern)


def scenario_flip_cluster_both(rng, pattern):
    # flip_cluster_inner, with every Chien decode of an outer half on one
    # macro, in the order of CLUSTER_CHIEN.
    for block in blocks():
        drawn(block, lambda: cluster_block(rng, block, "cluster",
                                           CLUSTER_BOTH_PACED)).write(pattern)


# ============================================================================
# Port sharing of the two flip stores
# ============================================================================

SHARE_SINKS = list(range(56, 64))
SHARE_CHIEN = range(0, 16)
SHARE_CLOSED = range(16, 56)
SHARE_FIRST_ROUND = range(0, 4)
SHARE_SHORT_CHIEN = range(0, 8)
SHARE_LIGHT_CLOSED = range(16, 40)
SHARE_FULL_CLASSES = 16


def outer_parity_bits(outer):
    """Block word, bus bit and class of the 96 parity bits of a block-wide
    outer codeword."""
    row = outer // 8
    bits = []
    for position in range(PAYLOAD_BITS + outer % 8, 31360, 8):
        word = ROW_WORDS * row + position // WORD_W
        piece = (position % WORD_W) // PIECE_W
        bits.append((word, WORD_W - 1 - position % WORD_W, (5 * word + piece) % RX_MACROS))
    return bits


class ShareLoad:
    """A block of one iteration whose outer half, its last, fills as many
    macros of the other seven engines as the budgets allow: closed-form
    decodes of three errors on 16 to 55 and Chien decodes of eight on 0 to
    15, the first Chien round on block words 0 to 10. Each flip takes the
    class with the most flips that still has room, so the half puts the
    class budget on about 19 macros. Flips sit on pinned inner codewords,
    at most the group budget on each inner group, or on the codeword's own
    parity bits, which cross nothing."""

    def __init__(self, rng, block, engine, closed=SHARE_CLOSED, chien=SHARE_CHIEN):
        self.rng = rng
        self.block = block
        self.closed = closed
        self.chien = chien
        self.load = BlockLoad(rng, SHARE_SINKS)
        pins = []
        for group in range(8):
            picks = rng.choice(32, ENGINE_PINS_PER_GROUP, replace=False)
            pins += [32 * group + int(k) for k in picks]
        self.load.pin(sorted(pins))
        self.allowed = np.array([(c + 5 * (BLOCK_WORDS * block + ALIGN_LAG)) % RX_MACROS
                                 % LOAD_STRIDE != engine for c in range(RX_MACROS)])
        self.parity = []
        self.half_use = np.zeros(RX_MACROS, dtype=np.int64)
        self.group_use = np.zeros(8, dtype=np.int64)

    def put(self, outer, count, round_use, where, parity_ok):
        on_pins = np.isin(MAP["inner"], self.load.pinned) & SAFE & where
        own_parity = [(w, b, c) for w, b, c in outer_parity_bits(outer)
                      if (w, b) not in self.parity] if parity_ok else []
        for _ in range(count):
            bits = OUTER_BITS[outer]
            bits = bits[on_pins[bits] & ~self.load.used[bits]]
            groups = MAP["inner"][bits] // 32
            bits = bits[self.group_use[groups] < GROUP_BUDGET_OUT]
            candidates = [(int(MAP["class"][n]), ("payload", int(n))) for n in bits]
            candidates += [(c, ("parity", (w, b))) for w, b, c in own_parity
                           if (w, b) not in self.parity]
            candidates = [(c, what) for c, what in candidates if self.allowed[c]
                          and self.half_use[c] < FLIP_BUDGET_OUT
                          and round_use.get(c, 0) < FLIP_ROUND_OUT]
            if not candidates:
                raise NoRoom(f"share load: outer codeword {outer} has no bit with room")
            most = max(self.half_use[c] for c, _ in candidates)
            best = [what for c, what in candidates if self.half_use[c] == most]
            kind, value = best[int(self.rng.integers(len(best)))]
            if kind == "payload":
                self.load.used[value] = True
                self.group_use[MAP["inner"][value] // 32] += 1
                target = int(MAP["class"][value])
            else:
                self.parity.append(value)
                target = next(c for w, b, c in own_parity if (w, b) == value)
            self.half_use[target] += 1
            round_use[target] = round_use.get(target, 0) + 1

    def outer_loads(self):
        # Closed-form decodes on parity bits alone, which leaves the group
        # budgets to the Chien decodes
        nowhere = np.zeros(BLOCK_PAYLOAD, dtype=bool)
        for outer in self.closed:
            self.put(outer, 3, {}, nowhere, True)
        early_words = MAP["word"] < READ_FIRST_WORDS
        anywhere = np.ones(BLOCK_PAYLOAD, dtype=bool)
        for first in range(self.chien.start, self.chien.stop, 4):
            round_use = {}
            for outer in range(first, first + 4):
                if outer in SHARE_FIRST_ROUND:
                    self.put(outer, 8, round_use, early_words, False)
                else:
                    self.put(outer, 8, round_use, anywhere, True)

    def write(self, pattern):
        self.load.secure_pins()
        pattern.flip_payload(self.block, self.load.all_bits())
        base = self.block * BLOCK_WORDS
        for word, bit in self.parity:
            pattern.flip_word_bit(base + word, bit)


def share_block(rng, block, closed=SHARE_CLOSED, chien=SHARE_CHIEN, least_full=0):
    """A ShareLoad block, drawn again while fewer than least_full classes
    reach the class budget."""
    load = ShareLoad(rng, block, LOAD_SET, closed, chien)
    load.outer_loads()
    full = int(np.count_nonzero(load.half_use == FLIP_BUDGET_OUT))
    if full < least_full:
        raise NoRoom(f"share load: {full} classes at the class budget, not {least_full}")
    return load


def scenario_flip_share_short(rng, pattern):
    # The odd block of flip_port_share alone, as block 3, with its first
    # two Chien rounds only. This is the smallest of its loads found to
    # overflow the outer flip store with this seed, where one round (152
    # flips) or the Chien decodes alone (128) do not.
    drawn(3, lambda: share_block(rng, 3, SHARE_CLOSED, SHARE_SHORT_CHIEN)).write(pattern)


def scenario_flip_share_light(rng, pattern):
    # flip_port_share with odd blocks of 104 flips, which the outer flip
    # store can hold: closed-form decodes of 16 to 39 and the first Chien
    # round alone. Odd blocks of 152 flips, with all the closed-form
    # decodes, were seen to overflow it with some draws.
    for block in blocks():
        if block % 2 == 0:
            load = drawn(block, lambda: cluster_block(rng, block, "none"))
        else:
            load = drawn(block, lambda: share_block(rng, block, SHARE_LIGHT_CLOSED,
                                                    SHARE_FIRST_ROUND))
        load.write(pattern)


def scenario_flip_port_share(rng, pattern):
    # Even blocks run six iterations with the inner loads of
    # flip_cluster_inner and no Chien loads. Odd blocks run one iteration,
    # whose outer half keeps the ports busy with flips for other engines
    # while the even block before runs its inner half 5 in the other lane.
    for block in blocks():
        if block % 2 == 0:
            load = drawn(block, lambda: cluster_block(rng, block, "none"))
        else:
            load = drawn(block, lambda: share_block(rng, block, least_full=SHARE_FULL_CLASSES))
        load.write(pattern)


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
    "wait_solver_read": scenario_wait_solver_read,
    "wait_worst_halves": scenario_wait_worst_halves,
    "retire_class_burst": scenario_retire_class_burst,
    "relock_lane_entry": scenario_relock_lane_entry,
    "outer_drain_meet": scenario_outer_drain_meet,
    "relock_drop_wait": scenario_relock_drop_wait,
    "chien_inner_group0": scenario_chien_inner_group0,
    "flip_budget_macro": scenario_flip_budget_macro,
    "flip_queue_hold": scenario_flip_queue_hold,
    "wait_group0_read": scenario_wait_group0_read,
    "wait_last_iterations": scenario_wait_last_iterations,
    "group_fifo_bursts": scenario_group_fifo_bursts,
    "flip_engine_tail": scenario_flip_engine_tail,
    "early_stop_relock": scenario_early_stop_relock,
    "miscorrect_restore": scenario_miscorrect_restore,
    "admit_nine_chien_relock": scenario_admit_nine_chien_relock,
    "admit_unsettled_clean": scenario_admit_unsettled_clean,
    "admit_read_open": scenario_admit_read_open,
    "last_inner_bursts": scenario_last_inner_bursts,
    "flip_round_macro": scenario_flip_round_macro,
    "group_burst_runs": scenario_group_burst_runs,
    "worst_halves_lane": scenario_worst_halves_lane,
    "stress_random": scenario_stress_random,
    "stress_awgn_5e3": scenario_stress_awgn_5e3,
    "stress_awgn_1e2": scenario_stress_awgn_1e2,
    "stress_worst": scenario_stress_worst,
    "flip_engine_flood": scenario_flip_engine_flood,
    "flip_engine_gaps": scenario_flip_engine_flood,
    "flip_engine_relock": scenario_flip_engine_relock,
    "stress_flip_engine": scenario_flip_engine_flood,
    "flip_tail_read_first": scenario_flip_tail_read_first,
    "flip_inner_store_short": scenario_flip_inner_store_short,
    "flip_outer_store_short": scenario_flip_outer_store_short,
    "flip_cluster_inner": scenario_flip_cluster_inner,
    "flip_cluster_both": scenario_flip_cluster_both,
    "flip_port_share": scenario_flip_port_share,
    "flip_port_share_gaps": scenario_flip_port_share,
    "flip_share_short": scenario_flip_share_short,
    "flip_share_light": scenario_flip_share_light,
    "reset_edge_read": scenario_operating_point,
    "reset_pulse_decode": scenario_operating_point,
    "counter_distance": scenario_counter_distance,
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--scenario", required=True, choices=sorted(SCENARIOS))
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--blocks", type=int, help="errored blocks (default 12)")
    args = parser.parse_args()

    # The stress scenarios run fewer blocks unless a count is given.
    global BLOCKS, STREAM_WORDS
    if args.blocks or args.scenario.startswith("stress_"):
        BLOCKS = args.blocks or STRESS_CI_BLOCKS
        STREAM_WORDS = (FIRST_BLOCK + BLOCKS + 2) * BLOCK_WORDS
    elif args.scenario == "counter_distance":
        BLOCKS = COUNTER_BLOCKS
        STREAM_WORDS = (FIRST_BLOCK + BLOCKS + 2) * BLOCK_WORDS
    elif args.scenario == "reset_pulse_decode":
        # The runs between its resets take the pattern one after another.
        STREAM_WORDS = PULSE_BLOCKS * BLOCK_WORDS

    rng = np.random.default_rng(args.seed)
    pattern = Pattern()
    SCENARIOS[args.scenario](rng, pattern)
    with open(args.out, "w", encoding="ascii") as handle:
        pattern.write(handle)


if __name__ == "__main__":
    main()
