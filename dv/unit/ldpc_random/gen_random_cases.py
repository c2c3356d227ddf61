#!/usr/bin/env python3
# =============================================================================
# gen_random_cases.py : random LDPC packets and their expected output
# =============================================================================
"""Writes a case folder for tb_ldpc_random.

packets.txt has one line per packet: kind, OFFSET and ITER_CAP register
values, input gap and output ready percentages, input beats, output beats,
counted (1 decoded, 2 discarded, 0 lost), failed, iterations.
in.txt holds the input beats as "last data", out.txt the expected output
beats as "packet dest last data".
"""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))
import ldpc_model as model  # noqa: E402

# =============================================================================
# Mix
# =============================================================================

OFFSET_RESET = 2
SMALL_Z = 16
E_SMALL = 600
ITER_WEIGHTS = {1: 3, 2: 3, 3: 3, 4: 3, 5: 2, 6: 2, 8: 2, 12: 1, 20: 1, 31: 1}
READY_PCT = (30, 60, 90, 100)
GAP_PCT = (0, 20, 50)
ERROR_KINDS = ("desc", "short", "long_extra", "long_victim")
ERROR_SHARE = 0.15
TINY_SHARE = 0.08
FIELD_BREAKS = ("z_zero", "z_one", "z_above", "z_set", "layers_low", "layers_high", "fillers",
                "ncb_low", "ncb_high", "e", "iterations")


def pick(rng, choices):
    return choices[int(rng.integers(len(choices)))]


def pick_iterations(rng):
    values = list(ITER_WEIGHTS)
    weights = np.array([ITER_WEIGHTS[v] for v in values], dtype=float)
    return int(rng.choice(values, p=weights / weights.sum()))


def pick_e(rng, k, ncb, fillers, limit):
    """E below K, between K and Ncb - F, or past Ncb - F (repetition)."""
    span = ncb - fillers
    band = int(rng.integers(3))
    if band == 0:
        e = int(rng.integers(1, k))
    elif band == 1:
        e = int(rng.integers(min(k, span), span + 1))
    else:
        e = int(rng.integers(span + 1, 2 * span + 2))
    return max(1, min(e, limit))


def random_fields(rng, sizes, tag, big=False, e_limit=E_SMALL):
    graph = 1 + int(rng.integers(2))
    kb, rows = model.GRAPH[graph]["kb"], model.GRAPH[graph]["rows"]
    if big:
        z = pick(rng, [z for z in sizes if z > 32])
    else:
        z = pick(rng, [z for z in sizes if z <= SMALL_Z])
    n = (model.GRAPH[graph]["cols"] - 2) * z
    k = kb * z

    layers = pick(rng, [4, rows, int(rng.integers(4, rows + 1))])
    fillers = 0 if rng.random() < 0.4 else int(rng.integers(1, (kb - 2) * z))
    ncb = n if rng.random() < 0.5 else int(rng.integers((kb - 2) * z, n + 1))

    # a few buffers of fewer than 32 non-filler positions, so one beat wraps
    if rng.random() < TINY_SHARE:
        ncb = (kb - 2) * z + int(rng.integers(4))
        fillers = max(0, (kb - 2) * z - int(rng.integers(1, 32)))
    return {"tag": tag, "bg2": graph - 1, "harq_in": int(rng.random() < 0.3),
            "harq_out": int(rng.random() < 0.3), "soft_out": int(rng.random() < 0.3),
            "early": int(rng.random() < 0.5), "crc": int(rng.integers(4)),
            "iterations": pick_iterations(rng), "z": z, "layers": layers, "fillers": fillers,
            "ncb": ncb, "rv": int(rng.integers(4)), "e": pick_e(rng, k, ncb, fillers, e_limit)}


# =============================================================================
# Stimulus
# =============================================================================

def info_with_crc(rng, k_info, crc):
    """Info bits whose last bits are the CRC when there is room for one."""
    if crc == 0 or k_info <= model.CRC_POLYS[crc][1]:
        return rng.integers(0, 2, k_info)
    width = model.CRC_POLYS[crc][1]
    payload = rng.integers(0, 2, k_info - width)
    remainder = model.crc_remainder(payload, crc)
    parity = [(remainder >> (width - 1 - i)) & 1 for i in range(width)]
    bits = np.concatenate([payload, parity])
    assert model.crc_remainder(bits, crc) == 0
    return bits


def channel(rng, graph, fields, codeword, count, rv):
    z, fillers, ncb = fields["z"], fields["fillers"], fields["ncb"]
    bits = np.array([codeword[p + 2 * z] for p in model.walk(graph, z, fillers, ncb, rv, count)])
    style = int(rng.integers(6))
    if style == 0:
        return [int(v) for v in rng.integers(-128, 128, count)]
    if style == 1:
        flips = rng.random(count) < 0.03
        values = np.where(bits ^ flips, -128, 127)
        return [int(v) for v in values]
    snr = float(rng.uniform(1.0, 8.0))
    return [int(v) for v in model.channel_llrs(bits, snr, rng)]


def stimulus(rng, fields):
    """Channel LLRs and, with HARQ_IN, the stored buffer."""
    graph = 2 if fields["bg2"] else 1
    z, fillers, ncb = fields["z"], fields["fillers"], fields["ncb"]
    k_info = model.GRAPH[graph]["kb"] * z - fillers
    info = np.concatenate([info_with_crc(rng, k_info, fields["crc"]), np.zeros(fillers, dtype=int)])
    codeword = model.encode(graph, z, info)
    llrs = channel(rng, graph, fields, codeword, fields["e"], fields["rv"])
    stored = None
    if fields["harq_in"]:
        if rng.random() < 0.3:
            stored = [int(v) for v in rng.integers(-128, 128, ncb - fillers)]
        else:
            previous_rv = int(rng.integers(4))
            count = int(rng.integers(1, 2 * (ncb - fillers)))
            first = channel(rng, graph, fields, codeword, count, previous_rv)
            ch = model.combine(graph, z, fillers, ncb, previous_rv, first)
            stored = model.harq_buffer(graph, z, fillers, ncb, ch)
    return llrs, stored


# =============================================================================
# Packets
# =============================================================================

def break_field(rng, fields, zmax, what):
    """A copy of the descriptor with one field outside its rule."""
    bad = dict(fields)
    graph = 2 if fields["bg2"] else 1
    kb, rows = model.GRAPH[graph]["kb"], model.GRAPH[graph]["rows"]
    z = fields["z"]
    n = (model.GRAPH[graph]["cols"] - 2) * z
    if what == "z_zero":
        bad["z"] = 0
    elif what == "z_one":
        bad["z"] = 1
    elif what == "z_above":
        bad["z"] = pick(rng, [v for v in model.lifting_sizes() if v > zmax] + [385, 511])
    elif what == "z_set":
        bad["z"] = pick(rng, [v for v in range(2, zmax + 1) if v not in model.lifting_sizes(zmax)])
    elif what == "layers_low":
        bad["layers"] = int(rng.integers(4))
    elif what == "layers_high":
        bad["layers"] = int(rng.integers(rows + 1, 64))
    elif what == "fillers":
        bad["fillers"] = int(rng.integers((kb - 2) * z, min(1 << 14, kb * z + 1)))
    elif what == "ncb_low":
        bad["ncb"] = int(rng.integers((kb - 2) * z))
    elif what == "ncb_high":
        bad["ncb"] = int(rng.integers(n + 1, min(1 << 15, 2 * n + 2)))
    elif what == "e":
        bad["e"] = 0
    else:
        bad["iterations"] = 0
    assert not model.descriptor_ok(bad, zmax)
    return bad


def summary(fields, status):
    run, parity, crc_ok = status
    return int(parity == 0 or (fields["crc"] != 0 and crc_ok == 0)), run


def write_case(out, packets):
    """packets: [(kind, offset, cap, gap, ready, inputs, outputs, counted, failed, iterations)]"""
    os.makedirs(out, exist_ok=True)
    with open(os.path.join(out, "in.txt"), "w") as handle:
        for packet in packets:
            for last, data in packet[5]:
                handle.write(f"{last} {data:064x}\n")
    with open(os.path.join(out, "out.txt"), "w") as handle:
        for index, packet in enumerate(packets):
            for dest, last, data in packet[6]:
                handle.write(f"{index} {dest} {last} {data:064x}\n")
    with open(os.path.join(out, "packets.txt"), "w") as handle:
        for kind, offset, cap, gap, ready, inputs, outputs, counted, failed, run in packets:
            handle.write(f"{kind} {offset} {cap} {gap} {ready} {len(inputs)} {len(outputs)} "
                         f"{counted} {failed} {run}\n")


def random_packets(rng, zmax, count, big_count):
    sizes = list(model.lifting_sizes(zmax))
    # every descriptor rule is broken at least once, at slots of their own
    slots = rng.choice(np.arange(count), size=big_count + len(FIELD_BREAKS), replace=False).tolist()
    big_slots = set(slots[:big_count])
    forced_breaks = dict(zip(slots[big_count:], FIELD_BREAKS))
    offset, cap = OFFSET_RESET, model.ITER_MAX
    packets = []
    victim_next = False
    while len(packets) < count or victim_next:
        tag = int(rng.integers(1 << 16))
        if rng.random() < 0.08:
            offset = int(rng.integers(8))
        if rng.random() < 0.08:
            cap = int(pick(rng, [1, 2, 4, 8, 31, int(rng.integers(1, 32))]))
        gap, ready = pick(rng, GAP_PCT), pick(rng, READY_PCT)
        big = len(packets) in big_slots
        fields = random_fields(rng, sizes, tag, big=big, e_limit=1500 if big else E_SMALL)
        llrs, stored = stimulus(rng, fields)
        inputs = model.packet_beats(fields, llrs, stored)

        if victim_next:
            packets.append(("victim", offset, cap, gap, ready, inputs, [], 0, 0, 0))
            victim_next = False
            continue
        kind = pick(rng, ERROR_KINDS) if (rng.random() < ERROR_SHARE and not big) else "good"
        what = pick(rng, FIELD_BREAKS)
        if len(packets) in forced_breaks:
            kind, what = "desc", forced_breaks[len(packets)]
        if kind == "good":
            outputs, status = model.block_packets(fields, llrs, stored, offset, cap)
            failed, run = summary(fields, status)
            packets.append((kind, offset, cap, gap, ready, inputs, outputs, 1, failed, run))
        elif kind == "desc":
            bad = break_field(rng, fields, zmax, what)
            extra = int(rng.integers(6))
            beats = [model.descriptor_word(bad)] + [int(v) for v in rng.integers(0, 1 << 62, extra)]
            inputs = [(int(i == len(beats) - 1), d) for i, d in enumerate(beats)]
            packets.append((kind, offset, cap, gap, ready, inputs, model.error_packet(tag, desc=1),
                            2, 0, 0))
        elif kind == "short":
            cut = int(rng.integers(len(inputs) - 1))
            inputs = [(int(i == cut), d) for i, (_, d) in enumerate(inputs[:cut + 1])]
            packets.append((kind, offset, cap, gap, ready, inputs,
                            model.error_packet(tag, length=1), 2, 0, 0))
        else:
            inputs = [(0, d) for _, d in inputs]
            if kind == "long_extra":
                extra = 1 + int(rng.integers(4))
                inputs += [(int(i == extra - 1), int(rng.integers(0, 1 << 62))) for i in range(extra)]
            else:
                victim_next = True
            packets.append((kind, offset, cap, gap, ready, inputs,
                            model.error_packet(tag, length=1), 2, 0, 0))
    return packets


# =============================================================================
# Throughput blocks
# =============================================================================

THROUGHPUT_BLOCKS = 7
THROUGHPUT_CASES = (("bg1", 1, 46, False), ("bg1_options", 1, 46, True), ("bg2", 2, 42, False),
                    ("bg2_options", 2, 42, True))


def throughput_packets(rng):
    """Back-to-back blocks at Z 384 and 8 iterations, each block repeated."""
    cases = []
    for name, graph, layers, options in THROUGHPUT_CASES:
        z = 384
        n = (model.GRAPH[graph]["cols"] - 2) * z
        fields = {"tag": len(cases), "bg2": graph - 1, "harq_in": int(options),
                  "harq_out": int(options), "soft_out": int(options), "early": 0, "crc": 1,
                  "iterations": 8, "z": z, "layers": layers, "fillers": 0, "ncb": n, "rv": 0,
                  "e": n}
        llrs, stored = stimulus(np.random.default_rng(int(rng.integers(1 << 30))), fields)
        inputs = model.packet_beats(fields, llrs, stored)
        outputs, status = model.block_packets(fields, llrs, stored, OFFSET_RESET, model.ITER_MAX)
        failed, run = summary(fields, status)
        packet = (name, OFFSET_RESET, model.ITER_MAX, 0, 100, inputs, outputs, 1, failed, run)
        cases += [packet] * THROUGHPUT_BLOCKS
    return cases


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--zmax", type=int, default=model.ZMAX_DEFAULT)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--packets", type=int, default=200)
    parser.add_argument("--big", type=int, default=0, help="packets with Z above 32")
    parser.add_argument("--throughput", action="store_true")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    if args.throughput:
        packets = throughput_packets(rng)
    else:
        packets = random_packets(rng, args.zmax, args.packets, args.big)
    write_case(args.out, packets)
    kinds = {}
    for packet in packets:
        kinds[packet[0]] = kinds.get(packet[0], 0) + 1
    decoded = [packet for packet in packets if packet[7] == 1]
    print(f"{args.out}: {len(packets)} packets, "
          + ", ".join(f"{k} {v}" for k, v in sorted(kinds.items()))
          + f"; {len(decoded)} decoded, {sum(p[8] for p in decoded)} failed")


if __name__ == "__main__":
    main()
