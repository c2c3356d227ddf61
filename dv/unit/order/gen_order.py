#!/usr/bin/env python3
# =============================================================================
# gen_order.py : stimulus and expected values for the mzd_order testbench
# =============================================================================

import argparse
import json
import math
import os

import numpy as np

# =============================================================================
# Formats
# =============================================================================

SAMPLE_FRAC = 11
SIGMA2_FRAC = 16
GRAM_FRAC = 16
MMSE_FRAC = 20
RECIP_FRAC = 16
MF_FRAC = 16
R_FRAC = 16
KEY_FRAC = 24
DIM_MAX = 8
BITS_MAX = 32
CTX_WORDS = 25

# r within 2 LSB of the model fed with the context's own A and the rounded m
R_TOL_LSB = 2
# mf within 1 LSB
MF_TOL_LSB = 1
# two reliabilities closer than 4a * 2^-12 may come out in either order
KEY_TOL_R = 2.0 ** -12


def pam_levels(b):
    p = 1 << b
    a = math.sqrt(3.0 / (2.0 * (p * p - 1)))
    return (2 * np.arange(p) - p + 1) * a, a


def pack(fields):
    value = 0
    for v, w in fields:
        value = (value << w) | (int(v) & ((1 << w) - 1))
    return value


def sat(x, bits):
    lo, hi = -(1 << (bits - 1)), (1 << (bits - 1)) - 1
    return int(min(max(x, lo), hi))


# =============================================================================
# Model
# =============================================================================

def quantize(z):
    s = 1 << SAMPLE_FRAC
    re = np.clip(np.round(np.real(z) * s), -32768, 32767).astype(np.int64)
    im = np.clip(np.round(np.imag(z) * s), -32768, 32767).astype(np.int64)
    return re, im


def real_model(h):
    return np.block([[h.real, -h.imag], [h.imag, h.real]])


def reliabilities(r, b):
    levels, a = pam_levels(b)
    rel = []
    for v in r:
        dist = np.sort(np.abs(v - levels))
        rel.append(dist[1] ** 2 - dist[0] ** 2)
    return np.array(rel), a


def stable_order(keys):
    return sorted(range(len(keys)), key=lambda i: (-keys[i], i))


def compute_perm(r, nt, b, complex_mode):
    rel, a = reliabilities(r[:2 * nt], b)
    if complex_mode:
        layer = [min(rel[t], rel[nt + t]) for t in range(nt)]
        perm = []
        for t in stable_order(layer):
            perm += [t, nt + t]
        keys = [layer[d % nt] for d in range(2 * nt)]
    else:
        perm = stable_order(list(rel))
        keys = list(rel)
    perm += list(range(2 * nt, DIM_MAX))
    keys += [0.0] * (DIM_MAX - 2 * nt)
    return perm, keys, a


def perm_value(perm):
    return sum((p & 7) << (3 * i) for i, p in enumerate(perm))


def perm_valid(perm, nt):
    n = 2 * nt
    return sorted(perm[:n]) == list(range(n)) and all(perm[i] == i for i in range(n, DIM_MAX))


# =============================================================================
# Tiles, jobs and vectors
# =============================================================================

class Tile:
    def __init__(self, h, sigma2):
        self.nr, self.nt = h.shape
        self.h_re, self.h_im = quantize(h)
        self.hq = (self.h_re + 1j * self.h_im) / (1 << SAMPLE_FRAC)
        self.s2_code = int(round(sigma2 * (1 << SIGMA2_FRAC)))
        s2 = self.s2_code / (1 << SIGMA2_FRAC)
        hr = real_model(self.hq)
        g = hr.T @ hr
        a = np.linalg.inv(g + 2 * s2 * np.eye(2 * self.nt))
        self.g_code = np.round(g * (1 << GRAM_FRAC)).astype(np.int64)
        self.a_code = np.vectorize(lambda x: sat(round(x * (1 << MMSE_FRAC)), 32))(a)
        self.inv_sigma = int(round((1 << RECIP_FRAC) / math.sqrt(s2)))

    def ctx_words(self, job):
        words = [0] * CTX_WORDS
        nt, nr = self.nt, self.nr
        hdr = pack([(nt - 1, 2), (nr - 1, 4), (job["vectors"], 9), (job["priors"], 1),
                    (job["reuse_order"], 1), (job["prior_beats"], 2), (job["tag"], 16),
                    (self.s2_code, 32)])
        meta = pack([(hdr, 67), (0, 10), (1 + (nr * nt + 7) // 8, 4), (job["vec_beats"], 3),
                     (0, 32), (self.inv_sigma, 32)])
        words[0] = meta
        for t in range(nt):
            for r in range(nr):
                e = t * nr + r
                lane = ((int(self.h_im[r, t]) & 0xFFFF) << 16) | (int(self.h_re[r, t]) & 0xFFFF)
                words[1 + e // 8] |= lane << (32 * (e % 8))
        for i in range(2 * nt):
            for j in range(2 * nt):
                words[9 + i] |= (int(self.g_code[i, j]) & 0xFFFFFFFF) << (32 * j)
                words[17 + i] |= (int(self.a_code[i, j]) & 0xFFFFFFFF) << (32 * j)
        return words


def job_word(job):
    return pack([(job["cell"], 3), (job["nt"] - 1, 2), (job["nr"] - 1, 4), (job["b"] - 1, 2),
                 (job["k"], 6), (job["complex"], 1), (job["clip"], 8), (job["priors"], 1),
                 (job["reuse_order"], 1), (job["prior_beats"], 2), (job["vec_beats"], 3),
                 (job["vectors"], 6), (job["first_index"], 8), (job["tag"], 16),
                 (job["out_base"], 10), (job["out_size"], 11), (job["out_offset"], 10)])


class Group:
    def __init__(self, name, vec_pct=100, chol_pct=100, gap_pct=0, interval=0):
        self.name = name
        self.lines = ["test %s %d %d %d %d" % (name, vec_pct, chol_pct, gap_pct, interval)]
        self.vectors = 0

    def text(self):
        return "\n".join(self.lines + ["end"]) + "\n"


def add_job(group, rng, tile, ys, b, complex_mode, k=16, priors=0, reuse=0, prior_beats=None,
            records=None, r_expect=None, r_tol=None, perm_expect=None, strict=False):
    """One job of len(ys) vectors on a tile; records are the prior records (bytes)."""
    nt, nr = tile.nt, tile.nr
    if prior_beats is None:
        prior_beats = 1 if (priors or reuse) else 0
    y_beats = (nr + 7) // 8
    out_size = int(rng.integers(3, 1025))
    job = dict(cell=int(rng.integers(0, 8)), nt=nt, nr=nr, b=b, k=k, complex=int(complex_mode),
               clip=int(rng.integers(0, 128)), priors=priors, reuse_order=reuse,
               prior_beats=prior_beats, vec_beats=y_beats + prior_beats, vectors=len(ys),
               first_index=int(rng.integers(0, 256)), tag=int(rng.integers(0, 1 << 16)),
               out_base=int(rng.integers(0, 1024)), out_size=out_size,
               out_offset=int(rng.integers(0, out_size)))
    group.lines.append("job %x" % job_word(job))
    for w, value in enumerate(tile.ctx_words(job)):
        group.lines.append("ctx %d %x" % (w, value))
    nbits = nt * 2 * b
    rec_beats = (8 + nbits + 15) // 16
    hr = real_model(tile.hq)
    a_q = tile.a_code / float(1 << MMSE_FRAC)
    for v, y in enumerate(ys):
        y_re, y_im = quantize(y)
        # receive beats, lanes past Nr carry junk
        lanes = [int(rng.integers(0, 1 << 32)) for _ in range(8 * y_beats)]
        for r in range(nr):
            lanes[r] = ((int(y_im[r]) & 0xFFFF) << 16) | (int(y_re[r]) & 0xFFFF)
        for bt in range(y_beats):
            group.lines.append("beat %x" % sum(lanes[8 * bt + l] << (32 * l) for l in range(8)))
        record = bytearray(records[v]) if records is not None else bytearray()
        record = record[:32 * prior_beats] + bytearray(max(0, 32 * prior_beats - len(record)))
        for bt in range(prior_beats):
            group.lines.append("beat %x" % int.from_bytes(record[32 * bt:32 * bt + 32], "little"))

        # matched filter and MMSE output
        yq = (y_re + 1j * y_im) / (1 << SAMPLE_FRAC)
        m = hr.T @ np.concatenate([yq.real, yq.imag])
        mf_code = [int(math.floor(x * (1 << MF_FRAC) + 0.5)) for x in m]
        r = a_q @ (np.array(mf_code) / float(1 << MF_FRAC))
        perm, keys, a = compute_perm(r, nt, b, complex_mode)

        # saved permutation and priors
        saved = None
        flag_perm = 0
        if reuse:
            word = int.from_bytes(record[0:3], "little") if prior_beats else 0
            saved = [(word >> (3 * i)) & 7 for i in range(DIM_MAX)]
            flag_perm = 0 if perm_valid(saved, nt) else 1
        prior = [0] * BITS_MAX
        if priors:
            for kk in range(nbits):
                prior[kk] = record[3 + kk] if 3 + kk < len(record) else 0
        out_perm = saved if reuse else (perm_expect if perm_expect is not None else perm)

        mf_full = [0] * DIM_MAX
        mf_full[:2 * nt] = mf_code
        info = pack([(job["cell"], 3), (nt - 1, 2), (b - 1, 2), (k, 6), (job["clip"], 8),
                     ((job["first_index"] + v) & 0xFF, 8), (job["tag"], 16),
                     (job["out_base"], 10), (job["out_size"], 11),
                     ((job["out_offset"] + v * rec_beats) % job["out_size"], 10),
                     (int(v == len(ys) - 1), 1)])
        vec = pack([(info, 77), (0, 1), (flag_perm, 1), (perm_value(out_perm), 24)]
                   + [(prior[kk], 8) for kk in reversed(range(BITS_MAX))]
                   + [(mf_full[d], 32) for d in reversed(range(DIM_MAX))])
        group.lines.append("exp %x %d %d %d %d" % (vec, nt, int(complex_mode), reuse, int(strict)))
        key_tol = int(math.ceil(4 * a * KEY_TOL_R * (1 << KEY_FRAC)))
        group.lines.append("key " + " ".join("%d" % min(int(round(x * (1 << KEY_FRAC))), 2**31 - 1) for x in keys)
                           + " %d" % key_tol)
        rr = r if r_expect is None else r_expect
        tol = R_TOL_LSB if r_tol is None else r_tol
        r_code = [int(round(x * (1 << R_FRAC))) for x in rr] + [0] * (DIM_MAX - 2 * nt)
        group.lines.append("r " + " ".join("%d" % x for x in r_code) + " %d" % tol)
        group.vectors += 1
    return job


# =============================================================================
# Channels
# =============================================================================

def rayleigh(rng, nr, nt):
    return (rng.standard_normal((nr, nt)) + 1j * rng.standard_normal((nr, nt))) * math.sqrt(0.5)


def received(rng, h, b, sigma2):
    levels, _ = pam_levels(b)
    nt = h.shape[1]
    s = rng.choice(levels, nt) + 1j * rng.choice(levels, nt)
    n = (rng.standard_normal(h.shape[0]) + 1j * rng.standard_normal(h.shape[0])) * math.sqrt(sigma2)
    return h @ s + n


def random_tile(rng, nt=None, nr=None, b=None, snr_db=None):
    nt = nt or int(rng.integers(1, 5))
    nr = nr or int(rng.integers(nt, 17))
    b = b or int(rng.integers(1, 5))
    snr_db = snr_db if snr_db is not None else float(rng.uniform(5.0, 30.0))
    sigma2 = 10 ** (-snr_db / 10) / 2
    h = rayleigh(rng, nr, nt)
    return Tile(h, sigma2), h, b, sigma2


def random_records(rng, count, beats):
    return [bytes(rng.integers(0, 256, 32 * beats, dtype=np.uint8)) for _ in range(count)]


# =============================================================================
# Groups
# =============================================================================

def group_random(rng, complex_mode):
    g = Group("complex_random" if complex_mode else "real_random", 70, 60, 30)
    for _ in range(24):
        tile, h, b, s2 = random_tile(rng)
        n = int(rng.integers(1, 7))
        ys = [received(rng, h, b, s2) for _ in range(n)]
        priors = int(rng.integers(0, 2))
        beats = int(rng.integers(0, 3)) if not priors else int(rng.integers(1, 3))
        add_job(g, rng, tile, ys, b, complex_mode, k=int(rng.integers(1, 17)), priors=priors,
                prior_beats=beats, records=random_records(rng, n, max(beats, 1)))
    return g


def load_fixture(path, corrected):
    with open(path) as f:
        fix = json.load(f)
    h = np.array([[complex(*z) for z in row] for row in fix["H"]])
    y = np.array([complex(*z) for z in fix["y"]])
    if corrected:
        for c in fix["sign_corrections"]:
            target = h if c["field"] == "H" else y
            index = (c["row"] - 1, c["col"] - 1) if c["field"] == "H" else c["index"] - 1
            z = target[index]
            target[index] = complex(-z.real, z.imag) if c["part"] == "re" else complex(z.real, -z.imag)
    r = np.array([complex(*z) for z in fix["r"]])
    return h, y, fix["sigma2"], r, [t - 1 for t in fix["order"]]


def group_worked(rng, fixture, corrected):
    name = "worked_example" if corrected else "worked_example_as_printed"
    g = Group(name)
    h, y, sigma2, r_doc, order = load_fixture(fixture, corrected)
    tile = Tile(h, sigma2)
    nt = tile.nt
    r_real = np.concatenate([r_doc.real, r_doc.imag])
    perm_doc = []
    for t in order:
        perm_doc += [t, nt + t]
    perm_doc += list(range(2 * nt, DIM_MAX))
    # the figures carry four decimals and H, y are rounded to 11 fraction bits
    tol = int(math.ceil(2.0 ** -10 * (1 << R_FRAC)))
    add_job(g, rng, tile, [y], 1, True, r_expect=r_real, r_tol=tol, perm_expect=perm_doc,
            strict=True)
    return g


def tie_tile(nt, b, values):
    """Diagonal real channel, so equal y entries give bit-equal r."""
    h = np.eye(nt) * 0.75
    sigma2 = 0.05
    gain = 0.75 / (0.75 ** 2 + 2 * sigma2)
    y = (np.array(values[:nt]) + 1j * np.array(values[nt:])) / gain
    return Tile(h, sigma2), y


def group_ties(rng):
    g = Group("ties", 80, 80, 10)
    cases = [
        (4, 1, False, [0.3, 0.6, 0.3, 0.6, 0.6, 0.3, 0.9, 0.3]),
        (4, 2, False, [0.2, 0.2, 0.2, 0.2, 0.2, 0.2, 0.2, 0.2]),
        (3, 2, False, [0.5, 0.1, 0.5, 0.1, 0.5, 0.1]),
        (4, 1, True, [0.3, 0.6, 0.3, 0.6, 0.6, 0.3, 0.9, 0.3]),
        (4, 2, True, [0.2, 0.2, 0.2, 0.2, 0.2, 0.2, 0.2, 0.2]),
        (2, 3, True, [0.4, 0.1, 0.1, 0.4]),
    ]
    for nt, b, cm, values in cases:
        tile, y = tie_tile(nt, b, values)
        add_job(g, rng, tile, [y], b, cm)
    return g


def saved_record(perm, rng, beats=1):
    rec = bytearray(rng.integers(0, 256, 32 * beats, dtype=np.uint8))
    rec[0:3] = perm_value(perm).to_bytes(3, "little")
    return bytes(rec)


def group_saved(rng):
    g = Group("saved_perm", 75, 75, 20)
    cases = [
        (4, [3, 7, 1, 5, 0, 4, 2, 6]),
        (4, [0, 0, 1, 2, 3, 4, 5, 6]),
        (4, [0, 1, 2, 3, 4, 5, 6, 6]),
        (2, [1, 3, 0, 2, 4, 5, 6, 7]),
        (2, [4, 1, 2, 3, 0, 5, 6, 7]),
        (2, [2, 6, 0, 4, 1, 5, 3, 7]),
        (2, [0, 1, 2, 3, 5, 4, 6, 7]),
        (1, [1, 0, 2, 3, 4, 5, 6, 7]),
        (1, [0, 1, 2, 3, 4, 5, 6, 7]),
        (3, [5, 0, 4, 1, 3, 2, 6, 7]),
        (3, [5, 0, 4, 1, 3, 6, 2, 7]),
    ]
    for nt, perm in cases:
        tile, h, b, s2 = random_tile(rng, nt=nt)
        ys = [received(rng, h, b, s2) for _ in range(2)]
        recs = [saved_record(perm, rng) for _ in ys]
        add_job(g, rng, tile, ys, b, bool(rng.integers(0, 2)), priors=int(rng.integers(0, 2)),
                reuse=1, prior_beats=1, records=recs)
    return g


def group_priors(rng):
    g = Group("priors", 75, 75, 20)
    cases = [(4, 4, 1, 1), (4, 4, 2, 1), (2, 1, 2, 1), (4, 3, 1, 1), (3, 2, 1, 0), (4, 4, 2, 0),
             (1, 4, 2, 1)]
    for nt, b, beats, priors in cases:
        tile, h, _, s2 = random_tile(rng, nt=nt, b=b)
        ys = [received(rng, h, b, s2) for _ in range(3)]
        add_job(g, rng, tile, ys, b, False, priors=priors, prior_beats=beats,
                records=random_records(rng, 3, beats))
    return g


def group_interval(rng, b, interval, name, vec_pct=100, chol_pct=100, gap_pct=0):
    g = Group(name, vec_pct, chol_pct, gap_pct, interval)
    for n in (8, 12, 8, 32, 8, 9):
        tile, h, _, s2 = random_tile(rng, nt=4, nr=16, b=b, snr_db=20.0)
        ys = [received(rng, h, b, s2) for _ in range(n)]
        add_job(g, rng, tile, ys, b, bool(rng.integers(0, 2)), k=16, priors=1, prior_beats=2,
                records=random_records(rng, n, 2))
    return g


# =============================================================================
# Main
# =============================================================================

def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--out", required=True)
    ap.add_argument("--fixture", required=True)
    ap.add_argument("--seed", type=int, default=3101)
    args = ap.parse_args()
    os.makedirs(args.out, exist_ok=True)
    rng = np.random.default_rng(args.seed)

    main_groups = [
        group_random(rng, False),
        group_random(rng, True),
        group_worked(rng, args.fixture, True),
        group_ties(rng),
        group_saved(rng),
        group_priors(rng),
        group_interval(rng, 3, 8, "interval_64qam"),
        group_interval(rng, 4, 16, "interval_256qam"),
        group_interval(rng, 3, 0, "backpressure_64qam", 60, 50, 40),
    ]
    with open(os.path.join(args.out, "order_main.txt"), "w") as f:
        for grp in main_groups:
            f.write(grp.text())
    with open(os.path.join(args.out, "order_printed.txt"), "w") as f:
        f.write(group_worked(rng, args.fixture, False).text())
    print("wrote %d vectors" % sum(grp.vectors for grp in main_groups))


if __name__ == "__main__":
    main()
