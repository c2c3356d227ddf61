#!/usr/bin/env python3
# =============================================================================
# gen_decode_cases.py : coded blocks and expected packets for mzd_ldpc_decode
# =============================================================================
"""Encodes blocks, rate-matches and sends them over BPSK and AWGN, and writes
the input beats and the output beats the bit-true model expects. A block's
harq_in is the count of earlier transmissions in its stored buffer.

blocks.txt: name, bg2, z, set, layers, fillers, ncb, rv, e, iterations,
early, crc, harq_in, harq_out, soft_out, offset, tag, input beats, output
beats, measured.
"""

import argparse
import os
import sys

import numpy as np
from py3gpp import nrCRCEncode

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))
import ldpc_model as model  # noqa: E402

CRC_NAMES = {1: "24A", 2: "24B", 3: "16"}


def transmit(graph, z, fillers, ncb, rv, e, codeword, snr, rng):
    """Channel LLRs of e_k, the codeword bit at buffer position p + 2Z."""
    bits = np.array([codeword[p + 2 * z] for p in model.walk(graph, z, fillers, ncb, rv, e)])
    return model.channel_llrs(bits, snr, rng)


def make_block(spec, rng):
    graph, z, layers, fillers, ncb, crc = (spec[k] for k in ("graph", "z", "layers", "fillers",
                                                           "ncb", "crc"))
    k = model.GRAPH[graph]["kb"] * z
    k_info = k - fillers
    if crc:
        width = model.CRC_POLYS[crc][1]
        info = nrCRCEncode(rng.integers(0, 2, k_info - width), CRC_NAMES[crc]).reshape(-1)
    else:
        info = rng.integers(0, 2, k_info)
    # A punctured column starts at APP 0, read as hard bit 0, so a first
    # iteration can only be clean when those codeword bits are 0.
    if spec.get("zero_info"):
        info = np.zeros_like(info)
    codeword = model.encode(graph, z, np.concatenate([info, np.zeros(fillers, dtype=int)]))
    assert model.syndrome_ok(graph, z, codeword)
    # earlier transmissions of other rv, each combined into the stored buffer
    stored = None
    for earlier in range(spec["harq_in"]):
        rv = (spec["rv"] + 1 + earlier) % 4
        llrs = transmit(graph, z, fillers, ncb, rv, spec["e"], codeword, spec["snr"], rng)
        ch = model.combine(graph, z, fillers, ncb, rv, llrs, stored)
        stored = model.harq_buffer(graph, z, fillers, ncb, ch)
    llrs = transmit(graph, z, fillers, ncb, spec["rv"], spec["e"], codeword, spec["snr"], rng)
    if spec.get("full_scale"):
        llrs = np.where(llrs < 0, -128, 127)
    return llrs, stored


def expected(spec, llrs, stored):
    graph, z, fillers, ncb, rv, e = (spec[k] for k in ("graph", "z", "fillers", "ncb", "rv", "e"))
    ch = model.combine(graph, z, fillers, ncb, rv, llrs, stored)
    app = model.app_words(graph, z, fillers, ch)
    app, run, clean = model.decode(graph, z, spec["layers"], app, spec["iterations"],
                                   spec["offset"], spec["early"])
    k_info = model.GRAPH[graph]["kb"] * z - fillers
    hard = model.hard_bits(app, z, k_info)
    crc_ok = int(spec["crc"] != 0 and model.crc_remainder(hard, spec["crc"]) == 0)
    beats = [(0, 0, model.status_beat(spec["tag"], run, int(clean), crc_ok, 0, 0, k_info))]
    hard_beats = model.bit_beats(hard)
    beats += [(0, int(i == len(hard_beats) - 1), b) for i, b in enumerate(hard_beats)]
    if spec["soft_out"]:
        soft = model.llr_beats(model.soft_llrs(graph, z, fillers, ncb, rv, e, app, ch))
        beats += [(1, int(i == len(soft) - 1), b) for i, b in enumerate(soft)]
    if spec["harq_out"]:
        harq = model.llr_beats(model.harq_buffer(graph, z, fillers, ncb, ch))
        beats += [(2, int(i == len(harq) - 1), b) for i, b in enumerate(harq)]
    return beats, run


def spec_of(name, graph, z, **fields):
    kb = model.GRAPH[graph]["kb"]
    n = (66 if graph == 1 else 50) * z
    spec = dict(name=name, graph=graph, z=z, layers=model.GRAPH[graph]["rows"], fillers=0, ncb=n,
                rv=0, e=n, iterations=8, early=0, crc=0, harq_in=0, harq_out=0, soft_out=0,
                offset=2, tag=0, snr=1.0, measured=0)
    spec.update(fields)
    assert spec["fillers"] < (kb - 2) * z and (kb - 2) * z <= spec["ncb"] <= n
    return spec


def case_list(zmax, rng):
    sizes = model.lifting_sizes(zmax)
    top = max(sizes)
    cases = []
    # throughput: five blocks back to back, without and with every option; the
    # first block of a group fills an empty pipeline and is not measured
    for repeat in range(5):
        cases.append(spec_of(f"bg1_z{top}_plain_{repeat}", 1, top, snr=-4.0, measured=1))
    for repeat in range(5):
        cases.append(spec_of(f"bg2_z{top}_plain_{repeat}", 2, top, snr=-5.0, measured=2))
    for repeat in range(5):
        cases.append(spec_of(f"bg1_z{top}_options_{repeat}", 1, top, snr=-4.0, harq_in=1,
                             harq_out=1, soft_out=1, measured=3))
    for repeat in range(5):
        cases.append(spec_of(f"bg2_z{top}_options_{repeat}", 2, top, snr=-5.0, harq_in=1,
                             harq_out=1, soft_out=1, measured=4))
    # every option on smaller blocks: CRCs, fillers, rv, Ncb below N, early termination
    for index in range(10):
        graph = int(rng.integers(1, 3))
        z = int(rng.choice(list(sizes)))
        kb = model.GRAPH[graph]["kb"]
        n = (66 if graph == 1 else 50) * z
        crc = int(rng.integers(0, 4))
        fillers = int(rng.integers(0, max(1, (kb - 2) * z - 24)))
        cases.append(spec_of(f"mixed{index}_bg{graph}_z{z}", graph, z,
                             layers=int(rng.integers(4, model.GRAPH[graph]["rows"] + 1)),
                             fillers=fillers, ncb=int(rng.integers((kb - 2) * z, n + 1)),
                             rv=int(rng.integers(0, 4)), e=int(rng.integers(z, 2 * n)),
                             iterations=int(rng.integers(1, 32)), early=int(rng.integers(0, 2)),
                             crc=crc, harq_in=int(rng.integers(0, 3)),
                             harq_out=int(rng.integers(0, 2)), soft_out=int(rng.integers(0, 2)),
                             offset=int(rng.integers(0, 8)), tag=int(rng.integers(0, 1 << 16)),
                             snr=float(rng.uniform(-2.0, 3.0))))
    cases.append(spec_of("full_scale_bg2_z16", 2, min(16, top), soft_out=1, harq_out=1,
                         full_scale=1, crc=3, early=1))
    # HARQ combining over two to four transmissions of different rv, at a
    # rate where the first one alone does not decode
    for count in (1, 2, 3):
        graph = 1 + count % 2
        z = 32 if 32 in sizes else top
        n = (66 if graph == 1 else 50) * z
        cases.append(spec_of(f"harq_{count + 1}_transmissions_bg{graph}", graph, z, rv=count % 4,
                             e=n // 3, harq_in=count, harq_out=1, soft_out=1, crc=1, early=1,
                             snr=-1.0, tag=100 + count))
    return cases


def hex_lines(beats):
    return [f"{dest} {last} {data:064x}" for dest, last, data in beats]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--zmax", type=int, default=model.ZMAX_DEFAULT)
    parser.add_argument("--seed", type=int, default=11)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    sizes = model.lifting_sizes(args.zmax)
    lines = []
    for index, spec in enumerate(case_list(args.zmax, rng)):
        llrs, stored = make_block(spec, rng)
        beats, run = expected(spec, llrs, stored)
        inputs = (model.llr_beats(stored) if stored is not None else []) + model.llr_beats(llrs)
        stem = os.path.join(args.out, f"block{index}")
        with open(stem + "_in.hex", "w") as handle:
            handle.write("\n".join(f"{beat:064x}" for beat in inputs) + "\n")
        with open(stem + "_out.txt", "w") as handle:
            handle.write("\n".join(hex_lines(beats)) + "\n")
        s = spec
        lines.append(f"{s['name']} {s['graph'] - 1} {s['z']} {sizes[s['z']]} {s['layers']} "
                     f"{s['fillers']} {s['ncb']} {s['rv']} {s['e']} {s['iterations']} {s['early']} "
                     f"{s['crc']} {int(s['harq_in'] > 0)} {s['harq_out']} {s['soft_out']} {s['offset']} "
                     f"{s['tag']} {len(inputs)} {len(beats)} {s['measured']}")
    with open(os.path.join(args.out, "blocks.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"{len(lines)} blocks in {args.out}")


if __name__ == "__main__":
    main()
