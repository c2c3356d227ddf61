#!/usr/bin/env python3
# =============================================================================
# gen_top_cases.py : packets, register writes and expected output of the top
# =============================================================================
"""Writes one line per packet to packets.txt and per packet its input beats
(with TLAST) and the expected output beats.

packets.txt: name, offset register, iteration cap register, input beats,
output beats, counted (1 for a decoded block, 2 for a discarded packet),
failed, iterations.
"""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))
sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "ldpc_decode"))
import ldpc_model as model  # noqa: E402
from gen_decode_cases import expected, make_block, spec_of  # noqa: E402

FIELDS = {"tag": (0, 16), "bg2": (16, 1), "harq_in": (17, 1), "harq_out": (18, 1),
          "soft_out": (19, 1), "early": (20, 1), "crc": (21, 2), "iterations": (24, 5),
          "z": (32, 9), "layers": (48, 6), "fillers": (64, 14), "ncb": (80, 15), "rv": (96, 2),
          "e": (128, 17)}


def descriptor(spec):
    value = 0
    for name, (lsb, width) in FIELDS.items():
        field = spec["graph"] - 1 if name == "bg2" else spec[name]
        if name == "harq_in":
            field = int(spec[name] > 0)
        value |= (int(field) & ((1 << width) - 1)) << lsb
    return value


def good_packet(spec, rng, offset, cap):
    """Input beats with TLAST and the expected output of a valid block."""
    llrs, stored = make_block(spec, rng)
    run_spec = dict(spec, offset=offset, iterations=min(spec["iterations"], cap))
    beats, run = expected(run_spec, llrs, stored)
    payload = (model.llr_beats(stored) if stored is not None else []) + model.llr_beats(llrs)
    inputs = [descriptor(spec)] + payload
    failed = int(beats[0][2] >> model.STATUS["parity"] & 1 == 0
                 or (spec["crc"] != 0 and beats[0][2] >> model.STATUS["crc_ok"] & 1 == 0))
    return inputs, beats, run, failed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--zmax", type=int, default=model.ZMAX_DEFAULT)
    parser.add_argument("--seed", type=int, default=13)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    sizes = model.lifting_sizes(args.zmax)
    top = max(sizes)
    mid = 16 if 16 in sizes else top
    packets = []

    def add(name, inputs, lasts, outputs, offset=2, cap=31, counted=0, failed=0, iterations=0):
        packets.append((name, inputs, lasts, outputs, offset, cap, counted, failed, iterations))

    def add_good(name, spec, offset=2, cap=31):
        inputs, beats, run, failed = good_packet(spec, rng, offset, cap)
        lasts = [0] * (len(inputs) - 1) + [1]
        add(name, inputs, lasts, beats, offset, cap, 1, failed, run)
        return inputs

    base = dict(crc=1, soft_out=1, harq_out=1)
    add_good("first", spec_of("first", 1, mid, **base, tag=1, snr=0.0))
    # a descriptor outside its rules, with a payload discarded through TLAST
    bad = dict(spec_of("bad_z", 1, mid, tag=2), z=17)
    add("bad_z", [descriptor(bad), 1, 2, 3], [0, 0, 0, 1],
        [(0, 1, model.status_beat(2, desc=1))], counted=2)
    add_good("after_bad_z", spec_of("after_bad_z", 2, mid, **base, tag=3, harq_in=1, snr=0.0))
    # a bad descriptor that is the whole packet
    bad = dict(spec_of("bad_m", 2, mid, tag=4), layers=43)
    add("bad_m", [descriptor(bad)], [1], [(0, 1, model.status_beat(4, desc=1))], counted=2)
    # every other rule
    for index, change in enumerate((dict(layers=3), dict(fillers=20 * mid), dict(ncb=20 * mid - 1),
                                    dict(ncb=66 * mid + 1), dict(e=0), dict(iterations=0))):
        bad = dict(spec_of(f"bad{index}", 1, mid, tag=10 + index), **change)
        add(f"bad_rule{index}", [descriptor(bad), 5], [0, 1],
            [(0, 1, model.status_beat(10 + index, desc=1))], counted=2)
    # TLAST before the declared end: status LENGTH only, the next packet is intact
    spec = spec_of("short", 1, mid, tag=20, e=40 * mid)
    inputs = [descriptor(spec)] + [7] * 5
    add("short", inputs, [0] * 5 + [1], [(0, 1, model.status_beat(20, length=1))], counted=2)
    add_good("after_short", spec_of("after_short", 1, mid, **base, tag=21, snr=0.0))
    # a good descriptor that ends its packet
    spec = spec_of("desc_only", 2, mid, tag=22)
    add("desc_only", [descriptor(spec)], [1], [(0, 1, model.status_beat(22, length=1))], counted=2)
    # no TLAST on the declared last beat: the next packet is lost without a status
    spec = spec_of("no_tlast", 2, mid, tag=23, e=50)
    add("no_tlast", [descriptor(spec), 8, 9], [0, 0, 0],
        [(0, 1, model.status_beat(23, length=1))], counted=2)
    lost = spec_of("lost", 1, mid, tag=24, e=33)
    add("lost", [descriptor(lost), 1, 2], [0, 0, 1], [], counted=0)
    # register changes between blocks take effect at the next descriptor
    add_good("offset7", spec_of("offset7", 1, mid, **base, tag=25, snr=-1.0), offset=7)
    add_good("cap3", spec_of("cap3", 2, mid, **base, tag=26, snr=-3.0, iterations=20), offset=0,
             cap=3)
    add_good("large", spec_of("large", 1, top, tag=27, crc=2, early=1, snr=1.0))
    for index in range(6):
        graph = int(rng.integers(1, 3))
        z = int(rng.choice(list(sizes)))
        kb = model.GRAPH[graph]["kb"]
        n = (66 if graph == 1 else 50) * z
        spec = spec_of(f"mixed{index}", graph, z, tag=30 + index,
                       layers=int(rng.integers(4, model.GRAPH[graph]["rows"] + 1)),
                       fillers=int(rng.integers(0, max(1, (kb - 2) * z - 24))),
                       ncb=int(rng.integers((kb - 2) * z, n + 1)), rv=int(rng.integers(0, 4)),
                       e=int(rng.integers(z, 2 * n)), iterations=int(rng.integers(1, 32)),
                       early=int(rng.integers(0, 2)), crc=int(rng.integers(0, 4)),
                       harq_in=int(rng.integers(0, 2)), harq_out=int(rng.integers(0, 2)),
                       soft_out=int(rng.integers(0, 2)), snr=float(rng.uniform(-2.0, 3.0)))
        add_good(f"mixed{index}", spec, offset=int(rng.integers(0, 8)),
                 cap=int(rng.integers(1, 32)))

    lines = []
    for index, (name, inputs, lasts, outputs, offset, cap, counted, failed, run) in \
            enumerate(packets):
        stem = os.path.join(args.out, f"packet{index}")
        with open(stem + "_in.txt", "w") as handle:
            handle.write("\n".join(f"{last} {beat:064x}" for beat, last in zip(inputs, lasts))
                         + "\n")
        with open(stem + "_out.txt", "w") as handle:
            handle.write("".join(f"{d} {l} {b:064x}\n" for d, l, b in outputs))
        lines.append(f"{name} {offset} {cap} {len(inputs)} {len(outputs)} {counted} {failed} {run}")
    with open(os.path.join(args.out, "packets.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"{len(lines)} packets in {args.out}")


if __name__ == "__main__":
    main()
