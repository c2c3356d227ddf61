#!/usr/bin/env python3
# =============================================================================
# gen_prep_vectors.py : prep stimulus and NumPy expected values
# =============================================================================
"""Writes the tile list read by tb_prep.sv.

Every tile carries its header packet, the exact Gram matrix in G format (an
integer computation on the quantized H), the MMSE matrix from numpy.linalg.inv
and the noise reciprocals in floating point.
"""
import sys

import numpy as np

SAMPLE_SCALE = 2.0**11
SIGMA2_SCALE = 2.0**16


def quantize(h):
    re = np.clip(np.round(h.real * SAMPLE_SCALE), -32768, 32767).astype(np.int64)
    im = np.clip(np.round(h.imag * SAMPLE_SCALE), -32768, 32767).astype(np.int64)
    return re, im


def real_form(re, im):
    return np.block([[re, -im], [im, re]])


def header_beat(nt, nr, count, flags, prior_len, tag, sigma2):
    data = bytearray(32)
    data[0] = nt
    data[1] = nr
    data[2:4] = count.to_bytes(2, "little")
    data[4] = flags
    data[5] = prior_len
    data[6:8] = tag.to_bytes(2, "little")
    data[8:12] = sigma2.to_bytes(4, "little")
    data[12:32] = bytes(np.random.randint(0, 256, 20, dtype=np.int64).tolist())
    return int.from_bytes(bytes(data), "little")


def chan_beats(re, im, nr, nt):
    entries = nr * nt
    beats = [0] * ((entries + 7) // 8)
    for t in range(nt):
        for r in range(nr):
            e = t * nr + r
            lane = ((int(im[r, t]) & 0xFFFF) << 16) | (int(re[r, t]) & 0xFFFF)
            beats[e // 8] |= lane << (32 * (e % 8))
    return beats


def tile(rng, phase, cell, arrival, nt, nr, sigma2_raw, h):
    re, im = quantize(h)
    flags = int(rng.integers(0, 4))
    prior_len = int(rng.integers(1, 3)) if flags else int(rng.integers(0, 3))
    count = int(rng.integers(1, 257))
    tag = int(rng.integers(0, 65536))
    beats = [header_beat(nt, nr, count, flags, prior_len, tag, sigma2_raw)]
    beats += chan_beats(re, im, nr, nt)

    # exact Gram matrix: sums of products with 22 fractional bits, rounded half
    # away from zero to 16 fractional bits
    hr = real_form(re, im)
    exact = hr.T @ hr
    gram = np.zeros((8, 8), dtype=np.int64)
    gram[: 2 * nt, : 2 * nt] = np.sign(exact) * ((np.abs(exact) + 32) >> 6)

    # MMSE matrix from the float Gram matrix of the quantized channel
    sigma2 = sigma2_raw / SIGMA2_SCALE
    gf = (hr / SAMPLE_SCALE).T @ (hr / SAMPLE_SCALE)
    reg = gf + 2.0 * sigma2 * np.eye(2 * nt)
    mmse = np.zeros((8, 8))
    mmse[: 2 * nt, : 2 * nt] = np.linalg.inv(reg)
    cond = np.linalg.cond(reg)

    inv_sigma2 = 1.0 / sigma2 if sigma2_raw else float("inf")
    inv_sigma = 1.0 / np.sqrt(sigma2) if sigma2_raw else float("inf")
    lines = [f"tile {phase} {cell} {arrival} {nt} {nr} {len(beats)} {cond:.6e}"]
    lines += [f"{b:064x}" for b in beats]
    lines.append(" ".join(str(int(v)) for v in gram.flatten()))
    lines.append(" ".join(f"{v:.17e}" for v in mmse.flatten()))
    lines.append(f"{inv_sigma2:.17e} {inv_sigma:.17e}")
    return lines


def rayleigh(rng, nr, nt):
    return (rng.standard_normal((nr, nt)) + 1j * rng.standard_normal((nr, nt))) * np.sqrt(0.5)


def sigma2_draw(rng):
    return max(1, int(round(10 ** rng.uniform(-3, np.log10(4)) * SIGMA2_SCALE)))


def main():
    out = sys.argv[1]
    rng = np.random.default_rng(20240611)
    np.random.seed(7)
    lines = []

    # phase 0: arrival order, one small tile per cell with staggered arrivals
    arrivals = [40, 10, 300, 25, 60, 25, 90, 5]
    for cell in range(8):
        lines += tile(rng, 0, cell, arrivals[cell], 2, 4, sigma2_draw(rng), rayleigh(rng, 4, 2))

    # phase 1: random Rayleigh tiles over all shapes, then ill-conditioned ones
    for _ in range(240):
        nt = int(rng.integers(1, 5))
        nr = int(rng.integers(1, 17))
        cell = int(rng.integers(0, 8))
        lines += tile(rng, 1, cell, 0, nt, nr, sigma2_draw(rng), rayleigh(rng, nr, nt))
    for n in range(40):
        nt = int(rng.integers(2, 5))
        nr = int(rng.integers(nt, 17))
        cell = int(rng.integers(0, 8))
        h = rayleigh(rng, nr, nt)
        h[:, 1] = h[:, 0] * (0.9 + 0.2 * rng.random()) + 1e-3 * rayleigh(rng, nr, 1)[:, 0]
        if n % 4 == 0:
            h = h * 3.9  # entries near full scale
        sigma2_raw = int(rng.integers(66, 200))  # about 0.001 to 0.003
        lines += tile(rng, 1, cell, 0, nt, nr, sigma2_raw, h)
    for _ in range(12):
        nt = 4
        nr = int(rng.integers(1, 4))  # rank deficient: Nr < Nt
        lines += tile(rng, 1, int(rng.integers(0, 8)), 0, nt, nr, 66, rayleigh(rng, nr, nt))

    # phase 2: back to back at Nr = 16, Nt = 4
    for n in range(24):
        lines += tile(rng, 2, n % 8, 0, 4, 16, sigma2_draw(rng), rayleigh(rng, 16, 4))

    with open(out, "w") as handle:
        handle.write(f"{sum(1 for line in lines if line.startswith('tile'))}\n")
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
