#!/usr/bin/env python3
# =============================================================================
# gen_tree.py : stimulus and expected lists for the tree testbench
# =============================================================================
"""Write one stimulus and one expected-output hex file per test into a folder.

Usage: gen_tree.py --kmax N --out DIR
"""

import argparse
import os

import numpy as np

import tree_model as tm

SEED = 20240611
FACTOR_MIN = -(1 << (tm.FACTOR_W - 1))
FACTOR_MAX = (1 << (tm.FACTOR_W - 1)) - 1


def clip(value, low, high):
    return int(max(low, min(high, value)))


# -----------------------------------------------------------------------------
# Vector builders
# -----------------------------------------------------------------------------

def base_vector(rng, nt, bits, k):
    vec = {
        "cell": int(rng.integers(0, 8)), "nt_m1": nt - 1, "bits_m1": bits - 1, "k": k,
        "clip": int(rng.integers(0, 128)), "index": int(rng.integers(0, 256)),
        "tag": int(rng.integers(0, 1 << 16)), "out_base": int(rng.integers(0, 1024)),
        "out_size": int(rng.integers(0, 2048)), "out_offset": int(rng.integers(0, 1024)),
        "last": int(rng.integers(0, 2)), "pivot": 0, "perm_flag": 0,
        "prior": [0] * tm.BITS_MAX,
        "factor": [[0] * tm.DIM_MAX for _ in range(tm.DIM_MAX)],
        "sol": [0] * tm.DIM_MAX,
    }
    order = list(rng.permutation(2 * nt)) + list(range(2 * nt, tm.DIM_MAX))
    vec["perm"] = sum(int(d) << (3 * i) for i, d in enumerate(order))
    # entries the search never reads: upper triangle and levels >= 2Nt
    for q in range(tm.DIM_MAX):
        for p in range(tm.DIM_MAX):
            if p > q or q >= 2 * nt:
                vec["factor"][q][p] = int(rng.integers(FACTOR_MIN, FACTOR_MAX + 1))
    return vec


def set_priors(rng, vec, kind):
    nbits = (vec["nt_m1"] + 1) * 2 * (vec["bits_m1"] + 1)
    for i in range(nbits):
        if kind == "random":
            vec["prior"][i] = int(rng.integers(-128, 128))
        elif kind == "saturated":
            vec["prior"][i] = int(rng.choice([-128, 127]))


def channel_vector(rng, nt, bits, k):
    """A Rayleigh channel, factored as the Cholesky unit does, scaled by 1/sigma."""
    vec = base_vector(rng, nt, bits, k)
    nr = int(rng.integers(nt, 9))
    dim = 2 * nt
    levels = 1 << bits
    amp = np.sqrt(3.0 / (2.0 * (levels * levels - 1)))
    h = (rng.normal(size=(nr, nt)) + 1j * rng.normal(size=(nr, nt))) * np.sqrt(0.5)
    hr = np.block([[h.real, -h.imag], [h.imag, h.real]])
    snr_db = rng.uniform(0.0, 30.0)
    sigma2 = nt / (10.0 ** (snr_db / 10.0)) / 2.0
    s = (2 * rng.integers(0, levels, size=dim) - levels + 1) * amp
    y = hr @ s + rng.normal(size=2 * nr) * np.sqrt(sigma2)
    perm = [(vec["perm"] >> (3 * i)) & 7 for i in range(dim)]
    hp = hr[:, perm]
    gram = hp.T @ hp
    rev = np.eye(dim)[::-1]
    lower = rev @ np.linalg.cholesky(rev @ gram @ rev).T @ rev
    sol = np.linalg.solve(gram, hp.T @ y)
    scale = 1.0 / np.sqrt(sigma2)
    for q in range(dim):
        for p in range(q + 1):
            vec["factor"][q][p] = clip(round(lower[q, p] * scale * 4096), FACTOR_MIN, FACTOR_MAX)
    for p in range(tm.DIM_MAX):
        vec["sol"][p] = clip(round(sol[p] * 65536), FACTOR_MIN, FACTOR_MAX) if p < dim else 0
    return vec


def random_vector(rng, nt, bits, k, full_range):
    """Random factor and solution words, small or over the whole format."""
    vec = base_vector(rng, nt, bits, k)
    span = (FACTOR_MAX + 1) if full_range else (1 << 15)
    for q in range(2 * nt):
        for p in range(q + 1):
            vec["factor"][q][p] = int(rng.integers(-span, span))
        vec["sol"][q] = int(rng.integers(-span, span))
    return vec


def tie_vector(rng, nt, bits, k, kind):
    """Many equal costs: zero factors, tiny factors or saturating ones."""
    vec = base_vector(rng, nt, bits, k)
    for q in range(2 * nt):
        for p in range(q + 1):
            if kind == "zero":
                value = 0
            elif kind == "tiny":
                value = int(rng.integers(-3, 4))
            else:
                value = int(rng.choice([FACTOR_MIN, FACTOR_MAX]))
            vec["factor"][q][p] = value
        vec["sol"][q] = int(rng.integers(-8, 9)) if kind != "saturate" else FACTOR_MAX
    if kind == "tiny":
        magnitude = int(rng.integers(1, 128))
        nbits = nt * 2 * bits
        for i in range(nbits):
            vec["prior"][i] = int(rng.choice([-magnitude, 0, magnitude]))
    return vec


# -----------------------------------------------------------------------------
# Test sets
# -----------------------------------------------------------------------------

def k_values(k_max):
    return sorted({k for k in (1, 2, 3, 4, 8, 13, 16, k_max) if k <= k_max})


def random_set(rng, k_max):
    vectors = []
    kinds = ["zero", "random", "saturated"]
    for bits in range(1, 5):
        for k in k_values(k_max):
            for nt in range(1, 5):
                for prior in kinds + kinds:
                    pick = rng.random()
                    if pick < 0.5:
                        vec = channel_vector(rng, nt, bits, k)
                    else:
                        vec = random_vector(rng, nt, bits, k, pick > 0.8)
                    set_priors(rng, vec, prior)
                    vec["pivot"] = int(rng.random() < 0.05)
                    vectors.append(vec)
    # a bad saved permutation still passes in order
    for _ in range(4):
        vec = random_vector(rng, int(rng.integers(1, 5)), int(rng.integers(1, 5)),
                            int(rng.choice(k_values(k_max))), False)
        vec["perm"] = int(rng.integers(0, 1 << 24))
        vec["perm_flag"] = 1
        set_priors(rng, vec, "random")
        vectors.append(vec)
    order = rng.permutation(len(vectors))
    return [vectors[i] for i in order]


def tie_set(rng, k_max):
    vectors = []
    for bits in range(1, 5):
        for k in k_values(k_max):
            for kind in ("zero", "tiny", "saturate"):
                nt = int(rng.integers(1, 5))
                vectors.append(tie_vector(rng, nt, bits, k, kind))
    return vectors


def rate_set(rng, k, bits, count):
    vectors = []
    for _ in range(count):
        vec = channel_vector(rng, 4, bits, k)
        set_priors(rng, vec, "random")
        vectors.append(vec)
    return vectors


def interval(k, bits):
    return max(8, -(-k * (1 << bits) // 16))


def mixed_set(rng, k_max, count):
    """K and modulation change at every vector, all at an interval of 8 cycles."""
    modes = [(k, bits) for bits in range(1, 5) for k in k_values(k_max)
             if interval(k, bits) == 8 and k >= min(8, k_max)]
    vectors = []
    for _ in range(count):
        k, bits = modes[int(rng.integers(0, len(modes)))]
        vec = channel_vector(rng, 4, bits, k)
        set_priors(rng, vec, "random")
        vectors.append(vec)
    return vectors


def write_set(folder, name, vectors, k_max):
    with open(os.path.join(folder, name + "_stim.hex"), "w") as stim, \
            open(os.path.join(folder, name + "_exp.hex"), "w") as expect:
        for vec in vectors:
            paths = tm.search(vec, k_max)
            stim.write("%x\n" % tm.pack_chol_vec(vec))
            expect.write("%x\n" % tm.pack_tree_vec(vec, paths))
    return len(vectors)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--kmax", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    rng = np.random.default_rng(SEED + args.kmax)
    k_rate = min(16, args.kmax)
    sets = [
        ("random", random_set(rng, args.kmax)),
        ("ties", tie_set(rng, args.kmax)),
        ("rate_64qam", rate_set(rng, k_rate, 3, 64)),
        ("rate_256qam", rate_set(rng, k_rate, 4, 64)),
        ("rate_qpsk", rate_set(rng, k_rate, 1, 64)),
    ]
    sets.append(("rate_mixed", mixed_set(rng, args.kmax, 256)))
    if args.kmax >= 32:
        sets.append(("rate_k32_256qam", rate_set(rng, 32, 4, 64)))
    with open(os.path.join(args.out, "counts.txt"), "w") as counts:
        for name, vectors in sets:
            counts.write("%d\n" % write_set(args.out, name, vectors, args.kmax))


if __name__ == "__main__":
    main()
