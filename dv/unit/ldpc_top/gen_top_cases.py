#!/usr/bin/env python3
# =============================================================================
# gen_top_cases.py : packets and expected output of the LDPC top
# =============================================================================
"""Writes one line per packet to packets.txt and per packet its input beats
(with TLAST) and the expected output beats.

packets.txt: name, offset register, iteration cap register, input beats,
output beats, counted (1 for a decoded block, 2 for a discarded packet),
failed, iterations, action.

The action tells the testbench what to do around the packet: "-" nothing,
"disable" clears CTRL.ENABLE once the descriptor is taken and holds the next
descriptor, "stall" holds the output before the packet's first beat,
"reset_fill", "reset_decode" and "reset_drain" reset the decoder while the
packet's bank fills, decodes or drains. The packet after a reset runs with
the reset values of the registers.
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

OFFSET_RESET = 2
CAP_RESET = 31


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


class PacketList:
    """Packets in input order; registers carry over until a packet names new
    values or a reset puts them back."""

    def __init__(self, rng):
        self.rng = rng
        self.packets = []
        self.offset = OFFSET_RESET
        self.cap = CAP_RESET

    def add(self, name, inputs, lasts, outputs, counted=0, failed=0, iterations=0,
            action="-"):
        self.packets.append((name, inputs, lasts, outputs, self.offset, self.cap, counted,
                             failed, iterations, action))
        if action.startswith("reset"):
            self.offset, self.cap = OFFSET_RESET, CAP_RESET

    def add_good(self, name, spec, offset=None, cap=None, action="-"):
        self.offset = self.offset if offset is None else offset
        self.cap = self.cap if cap is None else cap
        inputs, beats, run, failed = good_packet(spec, self.rng, self.offset, self.cap)
        lasts = [0] * (len(inputs) - 1) + [1]
        self.add(name, inputs, lasts, beats, 1, failed, run, action)

    def add_error(self, name, inputs, lasts, outputs):
        self.add(name, inputs, lasts, outputs, counted=2 if outputs else 0)

    def write(self, out):
        lines = []
        for index, packet in enumerate(self.packets):
            name, inputs, lasts, outputs, offset, cap, counted, failed, run, action = packet
            stem = os.path.join(out, f"packet{index}")
            with open(stem + "_in.txt", "w") as handle:
                handle.write("".join(f"{last} {beat:064x}\n" for beat, last in zip(inputs, lasts)))
            with open(stem + "_out.txt", "w") as handle:
                handle.write("".join(f"{d} {l} {b:064x}\n" for d, l, b in outputs))
            lines.append(f"{name} {offset} {cap} {len(inputs)} {len(outputs)} {counted} "
                         f"{failed} {run} {action}")
        with open(os.path.join(out, "packets.txt"), "w") as handle:
            handle.write("\n".join(lines) + "\n")
        return len(lines)


# =============================================================================
# Errors and register changes, every build
# =============================================================================

def errors_and_registers(packets, sizes, rng):
    top = max(sizes)
    mid = 16 if 16 in sizes else top
    base = dict(crc=1, soft_out=1, harq_out=1)
    packets.add_good("first", spec_of("first", 1, mid, **base, tag=1, snr=0.0))

    # bad descriptor, payload discarded through TLAST
    bad = dict(spec_of("bad_z", 1, mid, tag=2), z=17)
    packets.add_error("bad_z", [descriptor(bad), 1, 2, 3], [0, 0, 0, 1],
                      [(0, 1, model.status_beat(2, desc=1))])
    packets.add_good("after_bad_z", spec_of("after_bad_z", 2, mid, **base, tag=3, harq_in=1,
                                            snr=0.0))

    # bad descriptor that is the whole packet
    bad = dict(spec_of("bad_m", 2, mid, tag=4), layers=43)
    packets.add_error("bad_m", [descriptor(bad)], [1], [(0, 1, model.status_beat(4, desc=1))])

    # the other rules
    for index, change in enumerate((dict(layers=3), dict(fillers=20 * mid), dict(ncb=20 * mid - 1),
                                    dict(ncb=66 * mid + 1), dict(e=0), dict(iterations=0))):
        bad = dict(spec_of(f"bad{index}", 1, mid, tag=10 + index), **change)
        packets.add_error(f"bad_rule{index}", [descriptor(bad), 5], [0, 1],
                          [(0, 1, model.status_beat(10 + index, desc=1))])

    # early TLAST, the next packet intact
    spec = spec_of("short", 1, mid, tag=20, e=40 * mid)
    packets.add_error("short", [descriptor(spec)] + [7] * 5, [0] * 5 + [1],
                      [(0, 1, model.status_beat(20, length=1))])
    packets.add_good("after_short", spec_of("after_short", 1, mid, **base, tag=21, snr=0.0))

    # good descriptor that ends its packet
    spec = spec_of("desc_only", 2, mid, tag=22)
    packets.add_error("desc_only", [descriptor(spec)], [1],
                      [(0, 1, model.status_beat(22, length=1))])

    # missing TLAST: the next packet is lost without a status
    spec = spec_of("no_tlast", 2, mid, tag=23, e=50)
    packets.add_error("no_tlast", [descriptor(spec), 8, 9], [0, 0, 0],
                      [(0, 1, model.status_beat(23, length=1))])
    lost = spec_of("lost", 1, mid, tag=24, e=33)
    packets.add_error("lost", [descriptor(lost), 1, 2], [0, 0, 1], [])

    # register changes between blocks
    packets.add_good("offset7", spec_of("offset7", 1, mid, **base, tag=25, snr=-1.0), offset=7)
    packets.add_good("cap3", spec_of("cap3", 2, mid, **base, tag=26, snr=-3.0, iterations=20),
                     offset=0, cap=3)
    packets.add_good("large", spec_of("large", 1, top, tag=27, crc=2, early=1, snr=1.0),
                     offset=2, cap=31)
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
        packets.add_good(f"mixed{index}", spec, offset=int(rng.integers(0, 8)),
                         cap=int(rng.integers(1, 32)))


# =============================================================================
# Limits, ZMAX 32 build only
# =============================================================================

def enable_and_stall(packets, top):
    base = dict(crc=1, soft_out=1, harq_out=1)

    # enable cleared while a payload streams in
    packets.add_good("enable_off", spec_of("enable_off", 1, top, **base, tag=40, snr=0.5),
                     action="disable")
    packets.add_good("enable_on", spec_of("enable_on", 2, top, **base, tag=41, snr=0.5))

    # long output stall with the input kept busy behind it
    packets.add_good("stall_head", spec_of("stall_head", 1, top, **base, tag=42, harq_in=1,
                                           snr=0.5), action="stall")
    for index in range(3):
        graph = 1 + index % 2
        packets.add_good(f"stall_behind{index}",
                         spec_of(f"stall_behind{index}", graph, top, **base, tag=43 + index,
                                 harq_in=index % 2, snr=0.5))


def every_size(packets, sizes):
    """Both graphs at every lifting size of the build, options rotating."""
    tag = 100
    for z in sizes:
        for graph in (1, 2):
            kb = model.GRAPH[graph]["kb"]
            n = (66 if graph == 1 else 50) * z
            fillers = (tag % 3) * ((kb - 2) * z // 4)
            k_info = kb * z - fillers
            crc = (tag % 4) if k_info > 40 else 0
            spec = spec_of(f"size_bg{graph}_z{z}", graph, z, tag=tag, fillers=fillers,
                           ncb=n - (tag % 2) * z, rv=tag % 4, e=n - fillers + (tag % 5) * z,
                           iterations=6, early=1, crc=crc, harq_in=tag % 2,
                           harq_out=(tag // 2) % 2, soft_out=(tag // 4) % 2, snr=1.5)
            packets.add_good(spec["name"], spec)
            tag += 1


def resets(packets, top):
    base = dict(crc=1, soft_out=1, harq_out=1)
    follow = 0

    def two_after(kind):
        nonlocal follow
        for index in range(2):
            graph = 1 + (follow + index) % 2
            name = f"after_{kind}{index}"
            packets.add_good(name, spec_of(name, graph, top, **base, tag=60 + follow + index,
                                           harq_in=index, snr=0.5))
        follow += 2

    packets.add_good("reset_fill", spec_of("reset_fill", 1, top, **base, tag=50, harq_in=1),
                     offset=OFFSET_RESET, cap=CAP_RESET, action="reset_fill")
    two_after("fill")
    packets.add_good("reset_decode", spec_of("reset_decode", 1, top, **base, tag=51,
                                             iterations=31, snr=-3.0),
                     action="reset_decode")
    two_after("decode")
    packets.add_good("reset_drain", spec_of("reset_drain", 2, top, **base, tag=52, harq_in=1),
                     action="reset_drain")
    two_after("drain")


# =============================================================================
# Outcomes named by the cover points, ZMAX 32 build only
# =============================================================================

def status_of(packets):
    return packets.packets[-1][3][0][2]


def field(status, name, width):
    return status >> model.STATUS[name] & ((1 << width) - 1)


def cover_outcomes(packets, top):
    # rv 0 from a buffer shorter than N
    packets.add_good("rv0_short", spec_of("rv0_short", 2, top, tag=70, ncb=40 * top, rv=0,
                                          e=30 * top, soft_out=1, harq_out=1, snr=2.0))

    # a clean first iteration ends the block
    packets.add_good("clean_first", spec_of("clean_first", 2, top, tag=71, early=1, crc=3,
                                            zero_info=1, snr=10.0))
    status = status_of(packets)
    assert field(status, "iterations", 5) == 1 and field(status, "parity", 1) == 1

    # Every CRC type fails once. One iteration at a low SNR leaves bit errors in
    # the information bits.
    for crc, name in ((2, "crc24b_fail"), (3, "crc16_fail"), (1, "crc24a_fail")):
        packets.add_good(name, spec_of(name, 1, top, tag=70 + 2 * crc, crc=crc, iterations=1,
                                       snr=-4.0))
        assert field(status_of(packets), "crc_ok", 1) == 0


# =============================================================================
# Longest packets, Z 384 in the ZMAX 384 build and Z 6 in the ZMAX 32 build
# =============================================================================

def longest_packets(packets, sizes):
    """E of 131,040 fills 4,095 LLR beats, 131,041 is the first E to need
    4,096 and 131,071 is the largest E of the descriptor. The blocks of
    131,040 come first, so a failure names the first E past them."""
    z = 384 if 384 in sizes else 6
    lead = (1, 131_071) if z == 384 else (2, 131_041)
    rest = [case for case in ((1, 131_041), (2, 131_041)) if case != lead]
    for tag, (graph, e) in enumerate([(1, 131_040), (2, 131_040), lead] + rest, start=200):
        name = f"e{e}_bg{graph}_z{z}"
        if (graph, e) == (1, 131_071):
            spec = spec_of(name, 1, z, tag=tag, layers=4, soft_out=1, e=e)
        else:
            # A soft packet only where E needs the last beat, to save run time. At
            # Z 6 the input of such a block takes about 52,000 cycles and a soft
            # packet about 25,000 more.
            spec = spec_of(name, graph, z, tag=tag, layers=4, iterations=4, early=tag % 2,
                           crc=tag % 3 + 1, rv=tag % 4, harq_in=int(graph == 2 and e > 131_040),
                           harq_out=tag % 2, soft_out=int(e > 131_040), e=e, snr=-2.0)
        packets.add_good(name, spec)


# =============================================================================
# Short list for the gate-level netlist
# =============================================================================

def gate_short(packets, sizes):
    top = max(sizes)
    packets.add_good("gate_crc16", spec_of("gate_crc16", 2, 8, tag=80, layers=8, iterations=3,
                                           early=1, crc=3, soft_out=1, harq_out=1, snr=2.0))
    bad = dict(spec_of("gate_bad_z", 1, 16, tag=81), z=17)
    packets.add_error("gate_bad_z", [descriptor(bad), 1, 2, 3], [0, 0, 0, 1],
                      [(0, 1, model.status_beat(81, desc=1))])
    packets.add_good("gate_harq", spec_of("gate_harq", 1, 16, tag=82, layers=6, iterations=2,
                                          crc=1, harq_in=1, harq_out=1, soft_out=1, snr=1.0),
                     offset=3, cap=31)
    packets.add_good("gate_crc24b", spec_of("gate_crc24b", 2, top, tag=83, layers=5,
                                            iterations=4, early=1, crc=2, rv=2, snr=3.0),
                     offset=2, cap=3)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--zmax", type=int, default=model.ZMAX_DEFAULT)
    parser.add_argument("--seed", type=int, default=13)
    parser.add_argument("--short", action="store_true", help="the gate-level list only")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    sizes = model.lifting_sizes(args.zmax)
    packets = PacketList(rng)
    if args.short:
        gate_short(packets, sizes)
    else:
        errors_and_registers(packets, sizes, rng)
    if args.zmax <= 32 and not args.short:
        top = max(sizes)
        enable_and_stall(packets, top)
        every_size(packets, sizes)
        resets(packets, top)
        cover_outcomes(packets, top)
    if not args.short:
        longest_packets(packets, sizes)
    print(f"{packets.write(args.out)} packets in {args.out}")


if __name__ == "__main__":
    main()
