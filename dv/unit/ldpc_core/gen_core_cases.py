#!/usr/bin/env python3
# =============================================================================
# gen_core_cases.py : blocks and expected APP words for the core testbench
# =============================================================================
"""Writes blocks.txt and one pair of APP files per block.

blocks.txt has one line per block: name, bg2, z, set, layers, iterations,
early termination, offset, expected iterations, expected parity, degree of
layer 0, measured flag. block<N>_in.hex and block<N>_out.hex hold the 68 APP
words before and after decoding, lane 0 in the low bits.
"""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))
import ldpc_model as model  # noqa: E402

APP_WORDS = 68
APP_BITS = 10


def app_init(graph, z, fillers, llrs):
    """Punctured columns at 0, fillers at the largest APP value."""
    info = model.GRAPH[graph]
    app = np.zeros((APP_WORDS, z), dtype=np.int64)
    flat = app[:info["cols"]].reshape(-1)
    flat[2 * z:] = llrs
    k = info["kb"] * z
    flat[k - fillers:k] = model.APP_MAX
    app[:info["cols"]] = flat.reshape(-1, z)
    return app


def write_words(path, app, zmax):
    with open(path, "w") as handle:
        for word in app:
            value = 0
            for lane in range(len(word) - 1, -1, -1):
                value = (value << APP_BITS) | (int(word[lane]) & ((1 << APP_BITS) - 1))
            handle.write(f"{value:0{zmax * APP_BITS // 4}x}\n")


def make_block(rng, graph, z, layers, snr, fillers=0, scale=4.0):
    """A negative fillers count zeroes the punctured bits instead, so that a
    clean channel gives a clean first iteration."""
    info = model.GRAPH[graph]
    k = info["kb"] * z
    bits = rng.integers(0, 2, k)
    if fillers < 0:
        bits[:2 * z] = 0
        fillers = 0
    bits[k - fillers:] = 0
    codeword = model.encode(graph, z, bits)
    assert model.syndrome_ok(graph, z, codeword), f"BG{graph} Z {z}: codeword fails the ROM checks"
    llrs = model.channel_llrs(codeword[2 * z:], snr, rng, scale)
    return app_init(graph, z, fillers, llrs)


def case_list(zmax, rng):
    """(name, graph, z, layers, iterations, early, offset, snr, fillers, scale, measured)"""
    sizes = model.lifting_sizes(zmax)
    top = max(sizes)

    def fit(z):
        return z if z in sizes else top

    cases = []
    # throughput at the largest Z, back to back
    for repeat in range(2):
        cases.append((f"bg1_z{top}_m46_it8_{repeat}", 1, top, 46, 8, 0, 2, -3.0, 0, 4.0, 1))
    for repeat in range(2):
        cases.append((f"bg2_z{top}_m42_it8_{repeat}", 2, top, 42, 8, 0, 2, -4.0, 0, 4.0, 1))
    # early termination in iteration 1, then a block of the same graph
    cases.append((f"bg1_z{top}_clean_it1", 1, top, 46, 8, 1, 2, 12.0, -1, 4.0, 0))
    cases.append((f"bg1_z{top}_after_clean", 1, top, 46, 8, 1, 2, -2.0, 0, 4.0, 0))
    cases.append((f"bg2_z{top}_clean_it1", 2, top, 42, 8, 1, 2, 12.0, -1, 4.0, 0))
    cases.append((f"bg2_z{top}_after_clean", 2, top, 42, 8, 1, 2, -3.0, 0, 4.0, 0))
    # early termination in a later iteration, back to back with the same graph
    cases.append((f"bg1_z{top}_late_stop", 1, top, 46, 20, 1, 2, -2.5, 0, 4.0, 0))
    cases.append((f"bg1_z{top}_late_stop_next", 1, top, 46, 20, 1, 2, -2.3, 0, 4.0, 0))
    # one and 31 iterations
    cases.append((f"bg1_z{fit(64)}_it1", 1, fit(64), 10, 1, 0, 2, -1.0, 0, 4.0, 0))
    cases.append((f"bg2_z{fit(52)}_it31", 2, fit(52), 20, 31, 0, 2, -5.0, 0, 4.0, 0))
    # every set of lifting sizes in both graphs, m from 4 to the largest
    for graph in (1, 2):
        for set_index in range(8):
            choices = [z for z, s in sizes.items() if s == set_index]
            z = int(rng.choice(choices))
            layers = int(rng.integers(4, model.GRAPH[graph]["rows"] + 1))
            offset = int(rng.integers(0, 8))
            cases.append((f"bg{graph}_set{set_index}_z{z}_m{layers}", graph, z, layers, 6, 1, offset,
                          float(rng.uniform(-2.0, 1.0)), 0, 4.0, 0))
    # smallest Z and four layers
    cases.append(("bg2_z2_m4", 2, 2, 4, 5, 0, 2, -2.0, 0, 4.0, 0))
    cases.append(("bg1_z3_m4", 1, 3, 4, 5, 1, 1, -1.0, 0, 4.0, 0))
    # fillers at low SNR
    cases.append((f"bg1_z{fit(64)}_fillers", 1, fit(64), 30, 8, 0, 2, -4.0, 300, 4.0, 0))
    cases.append(("bg2_z15_fillers", 2, 15, 42, 8, 1, 3, -3.0, 40, 4.0, 0))
    # full-scale LLRs with the largest and no offset
    cases.append(("bg1_z32_full_scale_off7", 1, 32, 46, 10, 0, 7, 0.0, 20, 64.0, 0))
    cases.append(("bg2_z32_full_scale_off0", 2, 32, 42, 10, 0, 0, 0.0, 0, 64.0, 0))
    # Four long layers stop in a later iteration. The first write of the next
    # iteration is ready as soon as the last one of the stopping iteration
    # leaves, so only the decision holds it back.
    for graph in (1, 2):
        for snr in (2.0, 3.0, 4.0, 5.0):
            cases.append((f"bg{graph}_z{fit(16)}_m4_stop_{snr:.0f}db", graph, fit(16), 4, 20, 1, 2,
                          snr, 0, 4.0, 0))
    return cases


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--zmax", type=int, default=model.ZMAX_DEFAULT)
    parser.add_argument("--seed", type=int, default=3)
    parser.add_argument("--rom", default="rtl/ldpc/mzd_ldpc_bg_rom.sv")
    args = parser.parse_args()
    problems = model.check_rom(args.rom)
    if problems:
        sys.exit("ROM differs from the reference tables: " + "; ".join(problems))
    os.makedirs(args.out, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    sizes = model.lifting_sizes(args.zmax)
    lines = []
    for index, case in enumerate(case_list(args.zmax, rng)):
        name, graph, z, layers, iterations, early, offset, snr, fillers, scale, measured = case
        app = make_block(rng, graph, z, layers, snr, fillers, scale)
        fillers = max(fillers, 0)
        out, run, clean = model.decode(graph, z, layers, app, iterations, offset, early)
        padded_in = np.zeros((APP_WORDS, args.zmax), dtype=np.int64)
        padded_out = np.zeros((APP_WORDS, args.zmax), dtype=np.int64)
        padded_in[:, :z] = app
        padded_out[:, :z] = out
        write_words(os.path.join(args.out, f"block{index}_in.hex"), padded_in, args.zmax)
        write_words(os.path.join(args.out, f"block{index}_out.hex"), padded_out, args.zmax)
        degree = int((model.base_graph(graph, sizes[z])[0] >= 0).sum())
        lines.append(f"{name} {graph - 1} {z} {sizes[z]} {layers} {iterations} {early} {offset} "
                     f"{run} {int(clean)} {degree} {measured}")
    with open(os.path.join(args.out, "blocks.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"{len(lines)} blocks in {args.out}")


if __name__ == "__main__":
    main()
