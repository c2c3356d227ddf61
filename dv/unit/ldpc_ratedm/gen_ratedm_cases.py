#!/usr/bin/env python3
# =============================================================================
# gen_ratedm_cases.py : blocks, beats and expected words for mzd_ldpc_ratedm
# =============================================================================
"""Writes blocks.txt and per block the input beats, the CH words and the APP
words that the model expects after rate recovery and combining, and which CH
words the walk touches (the others are never written and read as zero).

blocks.txt: name, bg2, z, ncb, fillers, rv, e, harq_in, beats.
"""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))
import ldpc_model as model  # noqa: E402


def words_hex(words, zmax, bits):
    lines = []
    for word in words:
        value = 0
        for lane in range(zmax - 1, -1, -1):
            item = int(word[lane]) if lane < len(word) else 0
            value = (value << bits) | (item & ((1 << bits) - 1))
        lines.append(f"{value:0{zmax * bits // 4}x}")
    return lines


def case_list(zmax, rng):
    """(name, graph, z, ncb, fillers, rv, e, harq_in, full_scale)"""
    sizes = model.lifting_sizes(zmax)
    top = max(sizes)
    n1, n2 = 66 * top, 50 * top
    cases = [
        (f"bg1_z{top}_rv0_full", 1, top, n1, 0, 0, n1, 0, 0),
        (f"bg2_z{top}_rv0_full", 2, top, n2, 0, 0, n2, 0, 0),
    ]
    # every rv with Ncb = N and Ncb below N, fillers, both graphs
    for graph in (1, 2):
        kb = model.GRAPH[graph]["kb"]
        z = 16 if 16 in sizes else top
        n = (66 if graph == 1 else 50) * z
        for rv in range(4):
            for ncb in (n, (kb - 2) * z + int(rng.integers(0, n - (kb - 2) * z))):
                fillers = int(rng.integers(0, (kb - 2) * z))
                e = int(rng.integers(1, 3 * ncb))
                cases.append((f"bg{graph}_z{z}_rv{rv}_ncb{ncb}_f{fillers}_e{e}", graph, z, ncb,
                              fillers, rv, e, 0, 0))
    # k0 inside the filler gap
    cases.append(("bg1_z8_rv1_k0_in_gap", 1, 8, 66 * 8, 40, 1, 300, 0, 0))
    # one beat meets the same positions twice, with the stored buffer
    cases.append(("bg2_z7_f30_ncb56_e32_harq", 2, 7, 56, 30, 0, 32, 1, 1))
    # one non-filler position, every addition into one word
    cases.append(("bg2_z2_single_position", 2, 2, 16, 15, 0, 100, 1, 1))
    # HARQ combining over transmissions of different rv, full scale
    for graph in (1, 2):
        z = 32 if 32 in sizes else top
        kb = model.GRAPH[graph]["kb"]
        n = (66 if graph == 1 else 50) * z
        cases.append((f"bg{graph}_z{z}_harq_rv2_full_scale", graph, z, n, 3 * z, 2,
                      n - 3 * z, 1, 1))
        cases.append((f"bg{graph}_z{top}_harq_rv3_repeat", graph, top,
                      (kb - 2) * top + 5 * top, top // 2, 3, 2 * n, 1, 0))
    # random sizes
    for index in range(6):
        graph = int(rng.integers(1, 3))
        z = int(rng.choice(list(sizes)))
        kb = model.GRAPH[graph]["kb"]
        n = (66 if graph == 1 else 50) * z
        ncb = int(rng.integers((kb - 2) * z, n + 1))
        fillers = int(rng.integers(0, (kb - 2) * z))
        cases.append((f"random{index}_bg{graph}_z{z}", graph, z, ncb, fillers,
                      int(rng.integers(0, 4)), int(rng.integers(1, 2 * ncb)),
                      int(rng.integers(0, 2)), int(rng.integers(0, 2))))
    return cases


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--zmax", type=int, default=model.ZMAX_DEFAULT)
    parser.add_argument("--seed", type=int, default=5)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    lines = []
    for index, case in enumerate(case_list(args.zmax, rng)):
        name, graph, z, ncb, fillers, rv, e, harq_in, full_scale = case
        low, high = (-128, 128) if full_scale else (-40, 41)
        llrs = rng.integers(low, high, e)
        if full_scale:
            llrs = np.where(rng.random(e) < 0.5, np.sign(llrs) * 127, llrs)
            llrs[::7] = -128
        stored = rng.integers(low, high, ncb - fillers) if harq_in else None
        ch = model.combine(graph, z, fillers, ncb, rv, llrs, stored)
        beats = [f"{beat:064x}" for beat in
                 (model.llr_beats(stored) if harq_in else []) + model.llr_beats(llrs)]
        stem = os.path.join(args.out, f"block{index}")
        with open(stem + "_beats.hex", "w") as handle:
            handle.write("\n".join(beats) + "\n")
        touched = set(p // z for p in model.walk(graph, z, fillers, ncb, rv, e))
        if harq_in:
            touched |= set(p // z for p in model.walk(graph, z, fillers, ncb, 0, ncb - fillers, 0))
        with open(stem + "_written.hex", "w") as handle:
            handle.write("\n".join("1" if w in touched else "0" for w in range(66)) + "\n")
        with open(stem + "_ch.hex", "w") as handle:
            handle.write("\n".join(words_hex(model.ch_words(z, ch), args.zmax, 8)) + "\n")
        with open(stem + "_app.hex", "w") as handle:
            handle.write("\n".join(words_hex(model.app_words(graph, z, fillers, ch), args.zmax,
                                             10)) + "\n")
        lines.append(f"{name} {graph - 1} {z} {ncb} {fillers} {rv} {e} {harq_in} {len(beats)}")
    with open(os.path.join(args.out, "blocks.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"{len(lines)} blocks in {args.out}")


if __name__ == "__main__":
    main()
