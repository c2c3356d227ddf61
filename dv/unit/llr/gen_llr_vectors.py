#!/usr/bin/env python3
# =============================================================================
# gen_llr_vectors.py : candidate lists and expected records for mzd_llr
# =============================================================================
"""Writes stimulus and expected output records for the mzd_llr testbench.

The expected LLRs follow the max-log rule of "Iterative Reconfigurable Tree
Search Detection of MIMO Systems", section 3, equation (13), in the team's
fixed-point format. Rounding uses exact fractions, not the shift form of the
RTL.
"""

import argparse
import os
from fractions import Fraction
import math

import numpy as np

# =============================================================================
# Formats
# =============================================================================

K_LIMIT = 32
DIM_MAX = 8
BITS_MAX = 32
COST_W = 24
COST_FRAC = 6
LLR_FRAC = 2
REC_BYTES = 48

# cell: (ring base, ring size) in beats
RINGS = [(0, 300), (300, 129), (429, 97), (526, 64),
         (590, 3), (593, 7), (600, 13), (613, 411)]

# job phases understood by the testbench
(PH_RANDOM, PH_BACKLOG, PH_STREAM, PH_ROUND, PH_FLUSH_PRE, PH_FLUSH_POST, PH_PASS,
 PH_FLUSH_TWO, PH_AFTER) = range(9)


def rec_beats(nt, b):
    return -(-(8 + nt * 2 * b) // 16)


def label(level, b):
    """Gray label of a PAM level, MSB first."""
    p = 1 << b
    x = p - 1 - level
    g = x ^ (x >> 1)
    return [(g >> (b - 1 - j)) & 1 for j in range(b)]


def candidate_bits(levels, perm, nt, b):
    """Bits of one candidate in output order."""
    bits = []
    for t in range(nt):
        for axis in range(2):
            dim = t if axis == 0 else nt + t
            q = perm.index(dim)
            bits.extend(label(levels[q], b))
    return bits


def saturate(value):
    return max(-128, min(127, value))


def round_half_away(x):
    """Round a Fraction to an integer, half away from zero."""
    mag = math.floor(abs(x) + Fraction(1, 2))
    return mag if x >= 0 else -mag


def expected_llrs(vec):
    """Extrinsic LLRs in output order and the number of clipped bits."""
    nt, b = vec["nt"], vec["b"]
    nbits = nt * 2 * b
    if vec["pivot"] or vec["permflag"]:
        return [0] * nbits, 0
    count = vec["count"]
    bits = [candidate_bits(vec["levels"][c], vec["perm"], nt, b) for c in range(count)]
    out = []
    clipped = 0
    for k in range(nbits):
        best = bits[0][k]
        sgn = 1 if best == 0 else -1
        counter = next((j for j in range(1, count) if bits[j][k] != best), None)
        if counter is None:
            out.append(saturate(sgn * vec["clip"]))
            clipped += 1
            continue
        diff = vec["costs"][counter] - vec["costs"][0]
        quarter = round_half_away(Fraction(diff, 2 << COST_FRAC) * (1 << LLR_FRAC))
        # a nonzero difference never rounds to 0
        if diff > 0:
            quarter = max(quarter, 1)
        out.append(saturate(sgn * quarter - vec["prior"][k]))
    return out, clipped


def expected_record(vec):
    rec = bytearray(REC_BYTES)
    perm_word = sum(p << (3 * i) for i, p in enumerate(vec["perm"]))
    rec[0:3] = perm_word.to_bytes(3, "little")
    rec[3] = (vec["permflag"] << 1) | vec["pivot"]
    rec[4] = vec["index"]
    rec[5] = (vec["b"] - 1) | ((vec["nt"] - 1) << 2)
    rec[6:8] = vec["tag"].to_bytes(2, "little")
    llrs, clipped = expected_llrs(vec)
    for k, llr in enumerate(llrs):
        rec[8 + k] = llr & 0xFF
    return rec, clipped


# =============================================================================
# Random candidate lists
# =============================================================================


class Generator:
    def __init__(self, seed, kmax):
        self.rng = np.random.default_rng(seed)
        self.case_rng = np.random.default_rng(seed + 1)
        self.kmax = kmax
        self.vectors = []
        self.jobs = []

    def perm(self, nt):
        dims = 2 * nt
        perm = list(self.rng.permutation(dims)) + list(range(dims, DIM_MAX))
        return [int(p) for p in perm]

    def costs(self, count, style):
        if style == "small":
            steps = self.rng.integers(0, 200, count)
        elif style == "ties":
            steps = self.rng.integers(0, 3, count) * 16
        elif style == "large":
            steps = self.rng.integers(0, 1 << 18, count)
        else:
            steps = self.rng.integers(0, 3000, count)
        base = int(self.rng.integers(0, 1 << 16))
        if style == "top":
            base = (1 << COST_W) - 1 - int(steps.sum())
        costs = np.cumsum(steps) + base
        costs[0] = base
        costs = np.minimum(costs, (1 << COST_W) - 1)
        return [int(c) for c in costs]

    def vector(self, nt, b, k, clip, index, tag, flag_rate=0.05, cost_style=None):
        rng = self.rng
        p = 1 << b
        count = min(k, p ** (2 * nt))
        dims = 2 * nt
        # distinct level vectors; some lists share most levels to force clips
        share = rng.random() < 0.25
        fixed = rng.integers(0, p, dims)
        free = set(rng.choice(dims, size=max(1, dims // 3), replace=False).tolist())
        seen = set()
        levels = []
        while len(levels) < count:
            lv = rng.integers(0, p, dims)
            if share and len(seen) < (p ** len(free)):
                lv = np.array([lv[q] if q in free else fixed[q] for q in range(dims)])
            key = tuple(int(x) for x in lv)
            if key in seen:
                continue
            seen.add(key)
            levels.append(list(key) + [int(x) for x in rng.integers(0, 16, DIM_MAX - dims)])
        for _ in range(count, K_LIMIT):
            levels.append([int(x) for x in rng.integers(0, 16, DIM_MAX)])
        style = cost_style or rng.choice(["small", "ties", "large", "mid", "top"],
                                         p=[0.35, 0.15, 0.15, 0.3, 0.05])
        costs = self.costs(count, style)
        costs += [int(x) for x in rng.integers(0, 1 << COST_W, K_LIMIT - count)]
        prior = [int(x) for x in rng.integers(-128, 128, BITS_MAX)]
        if rng.random() < 0.3:
            prior = [int(x) for x in rng.choice([-128, 127, 0, -1, 1], BITS_MAX)]
        elif rng.random() < 0.3:
            prior = [0] * BITS_MAX
        pivot = int(rng.random() < flag_rate)
        permflag = int(rng.random() < flag_rate)
        perm = self.perm(nt)
        if permflag and rng.random() < 0.5:
            perm = [int(x) for x in rng.integers(0, 8, DIM_MAX)]
        if permflag or pivot:
            count = int(rng.integers(0, k + 1))
        vec = dict(nt=nt, b=b, k=k, clip=clip, index=index, tag=tag, count=count,
                   levels=levels, costs=costs, prior=prior, pivot=pivot,
                   permflag=permflag, perm=perm)
        vec["record"], vec["clipped"] = expected_record(vec)
        self.vectors.append(vec)
        return vec

    def job(self, phase, cell, engine, nvec, nt, b, k, clip=None, flag_rate=0.05,
            cost_style=None):
        rng = self.rng
        clip = int(rng.choice([0, 12, 127, int(rng.integers(0, 128))])) if clip is None else clip
        tag = int(rng.integers(0, 1 << 16))
        first = len(self.vectors)
        start = int(rng.integers(0, 256 - nvec + 1))
        for i in range(nvec):
            self.vector(nt, b, k, clip, start + i, tag, flag_rate, cost_style)
        self.jobs.append(dict(phase=phase, cell=cell, engine=engine, first=first, nvec=nvec))

    def max_vectors(self, cell, nt, b):
        return min(32, RINGS[cell][1] // rec_beats(nt, b))

    def random_job(self, phase, cells):
        rng = self.rng
        cell = int(rng.choice(cells))
        nt = int(rng.integers(1, 5))
        b = int(rng.integers(1, 5))
        k = int(rng.integers(1, self.kmax + 1))
        if rng.random() < 0.15:
            k = self.kmax
        cap = self.max_vectors(cell, nt, b)
        nvec = int(rng.integers(1, min(cap, 12) + 1))
        self.job(phase, cell, int(rng.integers(0, 2)), nvec, nt, b, k)


# =============================================================================
# Directed lists
# =============================================================================


def complement_level(level, b):
    """Level whose label differs from that of level in every bit."""
    want = [1 - x for x in label(level, b)]
    return next(i for i in range(1 << b) if label(i, b) == want)


class DirectedLists:
    """Saturated counter-hypothesis costs and cost differences below one LSB.

    These lists come from a generator of their own, so the random traffic of
    every other job is the same with or without them.
    """

    def __init__(self, gen):
        self.gen = gen
        self.rng = gen.case_rng

    def levels(self, dims, b, count, first=()):
        rng = self.rng
        levels = [list(x) for x in first]
        seen = {tuple(x) for x in levels}
        while len(levels) < count:
            key = tuple(int(x) for x in rng.integers(0, 1 << b, dims))
            if key in seen:
                continue
            seen.add(key)
            levels.append(list(key))
        levels = [lv + [int(x) for x in rng.integers(0, 16, DIM_MAX - dims)] for lv in levels]
        levels += [[int(x) for x in rng.integers(0, 16, DIM_MAX)] for _ in range(count, K_LIMIT)]
        return levels

    def prior(self, style):
        rng = self.rng
        if style == 0:
            return [0] * BITS_MAX
        if style == 1:
            return [int(x) for x in rng.choice([-128, 127, 0, -1, 1], BITS_MAX)]
        return [int(x) for x in rng.integers(-128, 128, BITS_MAX)]

    def vector(self, nt, b, k, count, levels, costs, prior, index, tag):
        rng = self.rng
        costs = costs + [int(x) for x in rng.integers(0, 1 << COST_W, K_LIMIT - count)]
        perm = [int(x) for x in rng.permutation(2 * nt)] + list(range(2 * nt, DIM_MAX))
        clip = int(rng.choice([0, 12, 127]))
        vec = dict(nt=nt, b=b, k=k, clip=clip, index=index, tag=tag, count=count,
                   levels=levels, costs=costs, prior=prior, pivot=0, permflag=0, perm=perm)
        vec["record"], vec["clipped"] = expected_record(vec)
        self.gen.vectors.append(vec)

    def job(self, cell, engine, nvec, make):
        rng = self.rng
        tag = int(rng.integers(0, 1 << 16))
        start = int(rng.integers(0, 256 - nvec + 1))
        first = len(self.gen.vectors)
        for i in range(nvec):
            make(i, start + i, tag)
        self.gen.jobs.append(dict(phase=PH_RANDOM, cell=cell, engine=engine, first=first,
                                  nvec=nvec))

    def saturated(self, cell, engine, nt, b):
        """Best cost below 16, counter-hypotheses at or just under 2^24 - 1."""
        kmax = self.gen.kmax
        count = min(kmax, (1 << b) ** (2 * nt))
        top = (1 << COST_W) - 1

        def make(i, index, tag):
            rng = self.rng
            best = [0, 15, int(rng.integers(1, 15))][i % 3]
            if i % 3 == 2:
                tail = sorted(int(x) for x in rng.integers(top - 31, top + 1, count - 1))
            else:
                tail = [top] * (count - 1)
            levels = self.levels(2 * nt, b, count)
            self.vector(nt, b, kmax, count, levels, [best] + tail, self.prior(i % 3), index, tag)

        self.job(cell, engine, 3, make)

    def near_tie(self, cell, engine, nt, b, steps):
        """Candidate 1 differs from candidate 0 in every bit at a cost of steps[i] more."""
        kmax = self.gen.kmax

        def make(i, index, tag):
            rng = self.rng
            k = int(rng.integers(2, kmax + 1))
            count = min(k, (1 << b) ** (2 * nt))
            best = [int(x) for x in rng.integers(0, 1 << b, 2 * nt)]
            other = [complement_level(x, b) for x in best]
            levels = self.levels(2 * nt, b, count, first=(best, other))
            base = int(rng.integers(0, 1 << 20))
            costs = [base, base + steps[i]]
            for _ in range(2, count):
                costs.append(costs[-1] + int(rng.integers(0, 40)))
            prior = self.prior(0 if i % 4 else 1)
            self.vector(nt, b, k, count, levels, costs, prior, index, tag)

        self.job(cell, engine, len(steps), make)


# =============================================================================
# Files
# =============================================================================


def write_hex(path, values, width_bits):
    digits = (width_bits + 3) // 4
    with open(path, "w") as handle:
        for value in values:
            handle.write(f"{value:0{digits}x}\n")


def pack_vectors(vectors):
    cands, priors, misc, records = [], [], [], []
    for vec in vectors:
        word = 0
        for i in range(K_LIMIT):
            lv = sum((vec["levels"][i][q] & 0xF) << (4 * q) for q in range(DIM_MAX))
            word |= ((vec["costs"][i] << 32) | lv) << (56 * i)
        cands.append(word)
        priors.append(sum((p & 0xFF) << (8 * k) for k, p in enumerate(vec["prior"])))
        perm_word = sum((p & 7) << (3 * i) for i, p in enumerate(vec["perm"]))
        fields = [(perm_word, 24), (vec["pivot"], 1), (vec["permflag"], 1), (vec["count"], 6),
                  (vec["nt"] - 1, 2), (vec["b"] - 1, 2), (vec["k"] & 63, 6), (vec["clip"], 8),
                  (vec["index"], 8), (vec["tag"], 16)]
        value = 0
        for field, width in fields:
            value = (value << width) | (field & ((1 << width) - 1))
        misc.append(value)
        records.append(int.from_bytes(bytes(vec["record"]), "little"))
    return cands, priors, misc, records


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=20240611)
    parser.add_argument("--kmax", type=int, default=32)
    parser.add_argument("--random-jobs", type=int, default=260)
    args = parser.parse_args()

    gen = Generator(args.seed, args.kmax)

    # mixed traffic on every cell
    for _ in range(args.random_jobs):
        gen.random_job(PH_RANDOM, list(range(8)))
    # every modulation and layer count at full K, at least once
    for nt in range(1, 5):
        for b in range(1, 5):
            cell = 7
            gen.job(PH_RANDOM, cell, (nt + b) % 2, min(4, gen.max_vectors(cell, nt, b)),
                    nt, b, args.kmax)

    # saturated costs and sub-LSB cost differences, every modulation and layer count
    cases = DirectedLists(gen)
    near_steps = list(range(1, 16)) + [0, 16, 17, 31, 32]
    for nt in range(1, 5):
        for b in range(1, 5):
            cases.saturated(0, b % 2, nt, b)
            group = 5 * (4 * (nt - 1) + b - 1)
            steps = [near_steps[(group + i) % len(near_steps)] for i in range(5)]
            cases.near_tie(7, nt % 2, nt, b, steps)

    # one-beat backlog on cell 0, then a full-rate stream of two-beat records on cell 7
    for i in range(8):
        gen.job(PH_BACKLOG, 0, i % 2, 32, 1, 1, min(4, args.kmax), flag_rate=0.0)
    for i in range(6):
        gen.job(PH_STREAM, 7, i % 2, 32, 4, 3, args.kmax, flag_rate=0.02)

    # commit order over three backlogged cells
    for cell in (0, 1, 2):
        for i in range(2):
            gen.job(PH_ROUND, cell, i % 2, 20, 4, 2, args.kmax)

    # a cell without credits passed over, then a flush of a cell holding two
    # jobs and the commits after it, eight two-beat records per job
    for i, cell in enumerate((0, 1, 2, 0, 2)):
        gen.job(PH_PASS, cell, i % 2, 8, 4, 2, args.kmax)
    for i, cell in enumerate((1, 1, 0, 2)):
        gen.job(PH_FLUSH_TWO, cell, i % 2, 8, 4, 2, args.kmax)
    for i, cell in enumerate((0, 1, 2)):
        gen.job(PH_AFTER, cell, i % 2, 8, 4, 2, args.kmax)

    # flush of cell 3
    for i in range(4):
        gen.job(PH_FLUSH_PRE, 3, i % 2, 8, 2, 2 + (i % 2), args.kmax)
    for i in range(3):
        gen.job(PH_FLUSH_POST, 3, i % 2, 6, 3, 2, args.kmax)

    os.makedirs(args.out, exist_ok=True)
    cands, priors, misc, records = pack_vectors(gen.vectors)
    write_hex(os.path.join(args.out, "vec_cand.hex"), cands, 56 * K_LIMIT)
    write_hex(os.path.join(args.out, "vec_prior.hex"), priors, 8 * BITS_MAX)
    write_hex(os.path.join(args.out, "vec_misc.hex"), misc, 74)
    write_hex(os.path.join(args.out, "vec_record.hex"), records, 8 * REC_BYTES)
    jobs = [(j["phase"] << 32) | (j["cell"] << 28) | (j["engine"] << 24) | (j["first"] << 8)
            | j["nvec"] for j in gen.jobs]
    write_hex(os.path.join(args.out, "jobs.hex"), jobs, 36)
    rings = [(base << 16) | size for base, size in RINGS]
    write_hex(os.path.join(args.out, "rings.hex"), rings, 32)
    write_hex(os.path.join(args.out, "counts.hex"), [len(gen.vectors), len(gen.jobs)], 32)

    clips = sum(v["clipped"] for v in gen.vectors)
    print(f"gen_llr_vectors: {len(gen.vectors)} vectors, {len(gen.jobs)} jobs, "
          f"{clips} clipped bits, "
          f"{sum(v['pivot'] or v['permflag'] for v in gen.vectors)} flagged vectors")


if __name__ == "__main__":
    main()
