#!/usr/bin/env python3
# =============================================================================
# gen_egress_cases.py : bank contents and expected packets for mzd_ldpc_egress
# =============================================================================
"""Writes blocks.txt and per block the APP and CH words of the bank, the
written CH words, and the expected output beats as 'dest last data'.

blocks.txt: name, bg2, z, ncb, fillers, rv, e, crc, soft_out, harq_out, tag,
iterations, parity, desc_error, length_error, beats.
"""

import argparse
import os
import sys

import numpy as np
from py3gpp import nrCRCEncode

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))
sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "ldpc_ratedm"))
import ldpc_model as model  # noqa: E402
from gen_ratedm_cases import words_hex  # noqa: E402

CRC_NAMES = {1: "24A", 2: "24B", 3: "16"}


def case_list(zmax, rng):
    """(name, graph, z, ncb, fillers, rv, e, crc, crc_valid, soft, harq, desc_err, len_err)"""
    sizes = model.lifting_sizes(zmax)
    top = max(sizes)
    cases = [
        (f"bg1_z{top}_all", 1, top, 66 * top, 0, 0, 66 * top, 1, 1, 1, 1, 0, 0),
        (f"bg2_z{top}_all_rv2", 2, top, 50 * top, 3 * top, 2, 50 * top, 2, 1, 1, 1, 0, 0),
        ("desc_error", 1, top, 66 * top, 0, 0, 100, 0, 0, 1, 1, 1, 0),
        ("length_error", 2, top, 50 * top, 0, 0, 100, 0, 0, 1, 1, 0, 1),
    ]
    for kind in (1, 2, 3):
        for valid in (1, 0):
            graph = int(rng.integers(1, 3))
            z = int(rng.choice([s for s in sizes if s >= 8]))
            kb = model.GRAPH[graph]["kb"]
            n = (66 if graph == 1 else 50) * z
            ncb = int(rng.integers((kb - 2) * z, n + 1))
            fillers = int(rng.integers(0, (kb - 2) * z - 24))
            cases.append((f"crc{CRC_NAMES[kind]}_{'good' if valid else 'bad'}_bg{graph}_z{z}",
                          graph, z, ncb, fillers, int(rng.integers(0, 4)),
                          int(rng.integers(1, 2 * ncb)), kind, valid, int(rng.integers(0, 2)),
                          int(rng.integers(0, 2)), 0, 0))
    for index in range(8):
        graph = int(rng.integers(1, 3))
        z = int(rng.choice(list(sizes)))
        kb = model.GRAPH[graph]["kb"]
        n = (66 if graph == 1 else 50) * z
        ncb = int(rng.integers((kb - 2) * z, n + 1))
        fillers = int(rng.integers(0, (kb - 2) * z))
        cases.append((f"random{index}_bg{graph}_z{z}", graph, z, ncb, fillers,
                      int(rng.integers(0, 4)), int(rng.integers(1, 3 * ncb)), 0, 0,
                      int(rng.integers(0, 2)), int(rng.integers(0, 2)), 0, 0))
    # a filler gap that holds k0, and no soft or HARQ packet
    cases.append(("bg1_z8_k0_in_gap", 1, 8, 66 * 8, 40, 1, 300, 0, 0, 1, 1, 0, 0))
    cases.append(("bg2_z16_status_only", 2, 16, 800, 10, 0, 500, 3, 1, 0, 0, 0, 0))
    return cases


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--zmax", type=int, default=model.ZMAX_DEFAULT)
    parser.add_argument("--seed", type=int, default=7)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    lines = []
    for index, case in enumerate(case_list(args.zmax, rng)):
        name, graph, z, ncb, fillers, rv, e, crc, crc_valid, soft, harq, desc_err, len_err = case
        k = model.GRAPH[graph]["kb"] * z
        k_info = k - fillers
        app = np.zeros((68, z), dtype=np.int64)
        app[:, :] = rng.integers(-511, 512, (68, z))
        if crc:
            width = model.CRC_POLYS[crc][1]
            block = nrCRCEncode(rng.integers(0, 2, k_info - width), CRC_NAMES[crc]).reshape(-1)
            if not crc_valid:
                block[int(rng.integers(0, k_info))] ^= 1
            flat = app.reshape(-1)
            magnitude = np.abs(flat[:k_info]) + 1
            flat[:k_info] = np.where(block == 1, -np.minimum(magnitude, 511),
                                     np.minimum(magnitude, 511))
        ch_words = rng.integers(-127, 128, (66, z))
        written = (rng.random(66) < 0.8).astype(int)
        ch = (ch_words * written[:, None]).reshape(-1)[:ncb]
        tag = int(rng.integers(0, 1 << 16))
        iterations = int(rng.integers(1, 32))
        parity = int(rng.integers(0, 2))
        beats = []
        if desc_err or len_err:
            beats.append((0, 1, model.status_beat(tag, desc=desc_err, length=len_err)))
        else:
            hard = model.hard_bits(app, z, k_info)
            crc_ok = int(crc != 0 and model.crc_remainder(hard, crc) == 0)
            beats.append((0, 0, model.status_beat(tag, iterations, parity, crc_ok, 0, 0, k_info)))
            hard_beats = model.bit_beats(hard)
            beats += [(0, int(i == len(hard_beats) - 1), b) for i, b in enumerate(hard_beats)]
            if soft:
                values = model.soft_llrs(graph, z, fillers, ncb, rv, e, app, ch)
                soft_beats = model.llr_beats(values)
                beats += [(1, int(i == len(soft_beats) - 1), b) for i, b in enumerate(soft_beats)]
            if harq:
                values = model.harq_buffer(graph, z, fillers, ncb, ch)
                harq_beats = model.llr_beats(values)
                beats += [(2, int(i == len(harq_beats) - 1), b) for i, b in enumerate(harq_beats)]
        stem = os.path.join(args.out, f"block{index}")
        with open(stem + "_app.hex", "w") as handle:
            handle.write("\n".join(words_hex(app, args.zmax, 10)) + "\n")
        with open(stem + "_ch.hex", "w") as handle:
            handle.write("\n".join(words_hex(ch_words, args.zmax, 8)) + "\n")
        with open(stem + "_written.hex", "w") as handle:
            handle.write("\n".join(str(bit) for bit in written) + "\n")
        with open(stem + "_out.txt", "w") as handle:
            for dest, last, data in beats:
                handle.write(f"{dest} {last} {data:064x}\n")
        lines.append(f"{name} {graph - 1} {z} {ncb} {fillers} {rv} {e} {crc} {soft} {harq} {tag} "
                     f"{iterations} {parity} {desc_err} {len_err} {len(beats)}")
    with open(os.path.join(args.out, "blocks.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"{len(lines)} blocks in {args.out}")


if __name__ == "__main__":
    main()
