#!/usr/bin/env python3
# =============================================================================
# mzd_chol_gen.py : constant tables of mzd_chol
# =============================================================================
"""Writes mzd_chol_sched_pkg.sv (modulo schedule) and mzd_chol_rsqrt_rom.sv.

Run from the repository root: python3 rtl/engine/mzd_chol_gen.py
"""

import math
import os
import shutil
import subprocess
import sys

# =============================================================================
# Machine
# =============================================================================

DIM = 8
II = 8
UPD_LANES = 19
SCL_LANES = 12
LATENCY = {"upd": 2, "scl": 3, "rsq": 3}
IN_BORN = 1
WINDOW = 4

ROM_INDEX_BITS = 9
ROM_FRAC = 7  # index = floor(M * 2^7), M in [1, 4)
C1_FRAC = 19
C3_FRAC = 20
X_FRAC = 18

OUT_DIR = os.path.dirname(os.path.abspath(__file__))


# =============================================================================
# Dataflow graph
# =============================================================================

class Graph:
    def __init__(self):
        self.values = []  # name
        self.index = {}
        self.inputs = []  # value ids written by the input stage
        self.ops = []  # dict(kind, dst, a, b, c, mode)

    def value(self, name):
        if name not in self.index:
            self.index[name] = len(self.values)
            self.values.append(name)
        return self.index[name]

    def op(self, kind, dst, a, b, c=None, mode=0):
        self.ops.append({"kind": kind, "dst": self.value(dst), "a": self.value(a),
                         "b": None if b is None else self.value(b),
                         "c": None if c is None else self.value(c), "mode": mode})


def build_graph():
    g = Graph()

    def gram(level, i, j):
        return f"g_{i}_{j}" if level == DIM else f"a{level}_{i}_{j}"

    def rhs(level, i):
        return f"m_{i}" if level == DIM else f"b{level}_{i}"

    for i in range(DIM):
        for j in range(i + 1):
            g.inputs.append(g.value(gram(DIM, i, j)))
    for i in range(DIM):
        g.inputs.append(g.value(rhs(DIM, i)))
    g.inputs.append(g.value("sig"))

    # factorization, highest level first
    for q in range(DIM - 1, -1, -1):
        g.op("rsq", f"r_{q}", gram(q + 1, q, q), None)
        for p in range(q + 1):
            g.op("scl", f"l_{q}_{p}", gram(q + 1, q, p), f"r_{q}")
        g.op("scl", f"z_{q}", rhs(q + 1, q), f"r_{q}")
        for p1 in range(q):
            for p2 in range(p1 + 1):
                g.op("upd", gram(q, p1, p2), f"l_{q}_{p1}", f"l_{q}_{p2}", gram(q + 1, p1, p2))
            g.op("upd", rhs(q, p1), f"l_{q}_{p1}", f"z_{q}", rhs(q + 1, p1))

    # forward substitution L s = z
    for i in range(DIM):
        acc = f"z_{i}"
        for j in range(i):
            nxt = f"t_{i}_{j + 1}"
            g.op("upd", nxt, f"l_{i}_{j}", f"s_{j}", acc)
            acc = nxt
        g.op("scl", f"s_{i}", acc, f"r_{i}")

    # scaling by 1/sigma
    for q in range(DIM):
        for p in range(q + 1):
            g.op("scl", f"f_{q}_{p}", f"l_{q}_{p}", "sig", mode=1)

    g.outputs = ([g.value(f"f_{q}_{p}") for q in range(DIM) for p in range(q + 1)]
                 + [g.value(f"s_{i}") for i in range(DIM)]
                 + [g.value(f"r_{q}") for q in range(DIM)])
    return g


# =============================================================================
# Modulo list scheduler
# =============================================================================

def schedule(g):
    lanes = {"upd": UPD_LANES, "scl": SCL_LANES, "rsq": 1}
    busy = {k: [[False] * II for _ in range(n)] for k, n in lanes.items()}
    producer = {op["dst"]: n for n, op in enumerate(g.ops)}

    # height: longest latency from the op to the end of the graph
    users = {v: [] for v in range(len(g.values))}
    for n, op in enumerate(g.ops):
        for src in (op["a"], op["b"], op["c"]):
            if src is not None:
                users[src].append(n)
    height = [0] * len(g.ops)
    for n in range(len(g.ops) - 1, -1, -1):
        op = g.ops[n]
        h = 0
        for u in users[op["dst"]]:
            h = max(h, height[u])
        height[n] = h + LATENCY[op["kind"]]

    # Cycle-driven list scheduling by latest start time. An op with slack is
    # held back until WINDOW cycles before its latest start, so it does not
    # take a phase that the critical chain needs later.
    span = max(height)
    latest = [span - h for h in height]
    born = {v: IN_BORN for v in g.inputs}
    issue = [None] * len(g.ops)
    lane_of = [None] * len(g.ops)
    pending = set(range(len(g.ops)))
    cycle = 0
    while pending:
        phase = cycle % II
        ready = []
        for n in pending:
            op = g.ops[n]
            if cycle < latest[n] - WINDOW:
                continue
            ok = all(born.get(s, 1 << 30) <= cycle for s in (op["a"], op["b"]) if s is not None)
            if op["c"] is not None:
                ok = ok and born.get(op["c"], 1 << 30) <= cycle + 1
            if ok:
                ready.append(n)
        ready.sort(key=lambda n: (latest[n], n))
        for n in ready:
            kind = g.ops[n]["kind"]
            for lane in range(lanes[kind]):
                if not busy[kind][lane][phase]:
                    busy[kind][lane][phase] = True
                    issue[n] = cycle
                    lane_of[n] = lane
                    born[g.ops[n]["dst"]] = cycle + LATENCY[kind]
                    pending.discard(n)
                    break
        cycle += 1
        if cycle > 4000:
            sys.exit("schedule did not converge")
    out_cycle = max(born[v] for v in g.outputs)
    return issue, lane_of, born, out_cycle, producer


# =============================================================================
# Register chains
# =============================================================================

def chains(g, issue, born, out_cycle):
    reads = {v: [] for v in range(len(g.values))}
    for n, op in enumerate(g.ops):
        reads[op["a"]].append(issue[n])
        if op["b"] is not None:
            reads[op["b"]].append(issue[n])
        if op["c"] is not None:
            reads[op["c"]].append(issue[n] + 1)
    for v in g.outputs:
        reads[v].append(out_cycle)
    depth = []
    for v in range(len(g.values)):
        assert reads[v], g.values[v]
        for t in reads[v]:
            assert t >= born[v], g.values[v]
        depth.append(max(t // II - born[v] // II for t in reads[v]) + 1)
    base = []
    total = 0
    for d in depth:
        base.append(total)
        total += d
    return depth, base, total


KIND_CODE = {"A": 0, "L": 1, "R": 2, "F": 3}
KIND_BITS = {"A": 36, "L": 26, "R": 27, "F": 24}


def kind(name):
    head = name.split("_")[0]
    if head in ("r", "sig"):
        return "R"
    if head in ("l", "z", "s"):
        return "L"
    if head == "f":
        return "F"
    return "A"


def tap(v, cycle, born, base):
    k = cycle // II - born[v] // II
    return base[v] + k


# =============================================================================
# Reciprocal square root seed table
# =============================================================================

def rom_entries():
    """c1 - x*c3 is one Newton step from the seed y0 = (mid)^-1/2, centred."""
    entries = {}
    lo_index = 1 << ROM_FRAC
    hi_index = 4 << ROM_FRAC
    for i in range(lo_index, hi_index):
        x0 = i / (1 << ROM_FRAC)
        x1 = (i + 1) / (1 << ROM_FRAC)
        y0 = ((x0 + x1) / 2) ** -0.5
        c1 = 1.5 * y0
        c3 = 0.5 * y0 ** 3
        errs = []
        for k in range(65):
            x = x0 + (x1 - x0) * k / 64
            errs.append((c1 - x * c3) * math.sqrt(x) - 1.0)
        c1 -= (max(errs) + min(errs)) / 2 * y0
        entries[i] = (round(c1 * (1 << C1_FRAC)), round(c3 * (1 << C3_FRAC)))
    return entries


def rom_model(x_int, entries):
    """Bit model of the rsqrt datapath: x_int is M in Q2.18."""
    idx = x_int >> (X_FRAC - ROM_FRAC)
    c1, c3 = entries[idx]
    prod = x_int * c3
    shift = X_FRAC + C3_FRAC - C1_FRAC
    return c1 - ((prod + (1 << (shift - 1))) >> shift)


def rom_error(entries):
    worst = 0.0
    for x_int in range(1 << X_FRAC, 4 << X_FRAC, 37):
        r = rom_model(x_int, entries) / (1 << C1_FRAC)
        worst = max(worst, abs(r * math.sqrt(x_int / (1 << X_FRAC)) - 1.0))
    return worst


# =============================================================================
# Writers
# =============================================================================

BANNER = "// " + "=" * 77


def sv_list(items, per_line=12, indent="      "):
    rows = []
    for k in range(0, len(items), per_line):
        rows.append(indent + ", ".join(str(x) for x in items[k:k + per_line]))
    return ",\n".join(rows)


def sv_table2(name, rows):
    body = ",\n".join("      '{" + ", ".join(str(x) for x in row) + "}" for row in rows)
    return f"  localparam int unsigned {name}[{len(rows)}][{len(rows[0])}] = '{{\n{body}\n  }};\n"


def write_pkg(g, issue, lane_of, born, out_cycle, depth, base, total):
    nlanes_upd = UPD_LANES
    nlanes_scl = SCL_LANES
    lane_rsq = nlanes_upd + nlanes_scl
    lanes = lane_rsq + 1
    nin = len(g.inputs)

    writer = [0] * len(g.values)
    wphase = [0] * len(g.values)
    for k, v in enumerate(g.inputs):
        writer[v] = lanes + k
        wphase[v] = (born[v] - 1) % II
    for n, op in enumerate(g.ops):
        offset = {"upd": 0, "scl": nlanes_upd, "rsq": lane_rsq}[op["kind"]]
        writer[op["dst"]] = offset + lane_of[n]
        wphase[op["dst"]] = (born[op["dst"]] - 1) % II

    upd_a = [[0] * II for _ in range(nlanes_upd)]
    upd_b = [[0] * II for _ in range(nlanes_upd)]
    upd_c = [[0] * II for _ in range(nlanes_upd)]
    scl_a = [[0] * II for _ in range(nlanes_scl)]
    scl_r = [[0] * II for _ in range(nlanes_scl)]
    scl_f = [[0] * II for _ in range(nlanes_scl)]
    rsq_a = [0] * II
    used = {"upd": 0, "scl": 0, "rsq": 0}
    for n, op in enumerate(g.ops):
        t = issue[n]
        ph = t % II
        lane = lane_of[n]
        used[op["kind"]] += 1
        if op["kind"] == "upd":
            upd_a[lane][ph] = tap(op["a"], t, born, base)
            upd_b[lane][ph] = tap(op["b"], t, born, base)
            upd_c[lane][(t + 1) % II] = tap(op["c"], t + 1, born, base)
        elif op["kind"] == "scl":
            scl_a[lane][ph] = tap(op["a"], t, born, base)
            scl_r[lane][ph] = tap(op["b"], t, born, base)
            scl_f[lane][ph] = op["mode"]
        else:
            rsq_a[ph] = tap(op["a"], t, born, base)

    def out_tap(name):
        return tap(g.index[name], out_cycle, born, base)

    factor = [[out_tap(f"f_{q}_{p}") if p <= q else 0 for p in range(DIM)] for q in range(DIM)]
    sol = [out_tap(f"s_{i}") for i in range(DIM)]
    flag = [out_tap(f"r_{q}") for q in range(DIM)]

    text = []
    text.append(BANNER)
    text.append("// mzd_chol_sched_pkg.sv : modulo schedule of the Cholesky datapath")
    text.append(BANNER)
    text.append("")
    text.append("// Generated by mzd_chol_gen.py, do not edit.")
    text.append(f"// Products per vector: {used['upd']} update, {used['scl']} scale, "
                f"{used['rsq']} reciprocal square root.")
    bits = sum(d * KIND_BITS[kind(name)] for d, name in zip(depth, g.values))
    text.append(f"// Chain registers: {total} words, {bits} bits. Output at cycle {out_cycle}.")
    text.append("")
    text.append("package mzd_chol_sched_pkg;")
    text.append("")
    text.append(f"  localparam int unsigned Interval   = {II};")
    text.append(f"  localparam int unsigned UpdLanes   = {nlanes_upd};")
    text.append(f"  localparam int unsigned SclLanes   = {nlanes_scl};")
    text.append(f"  localparam int unsigned Lanes      = {lanes};")
    text.append(f"  localparam int unsigned RsqLane    = {lane_rsq};")
    text.append(f"  localparam int unsigned InWords    = {nin};")
    text.append(f"  localparam int unsigned Sources    = {lanes + nin};")
    text.append(f"  localparam int unsigned Values     = {len(g.values)};")
    text.append(f"  localparam int unsigned Taps       = {total};")
    text.append(f"  localparam int unsigned OutPhase   = {out_cycle % II};")
    text.append(f"  localparam int unsigned OutSlot    = {out_cycle // II};")
    text.append("")
    text.append("  // value chains")
    kinds = [KIND_CODE[kind(name)] for name in g.values]
    for name, data in (("ValWriter", writer), ("ValPhase", wphase), ("ValDepth", depth),
                       ("ValTap", base), ("ValKind", kinds)):
        text.append(f"  localparam int unsigned {name}[{len(data)}] = '{{\n{sv_list(data)}\n  }};")
    text.append("")
    text.append("  // lane operands by issue phase, UpdTapC by second-stage phase")
    text.append(sv_table2("UpdTapA", upd_a))
    text.append(sv_table2("UpdTapB", upd_b))
    text.append(sv_table2("UpdTapC", upd_c))
    text.append(sv_table2("SclTapA", scl_a))
    text.append(sv_table2("SclTapR", scl_r))
    text.append(sv_table2("SclSigma", scl_f))
    text.append(f"  localparam int unsigned RsqTap[{II}] = '{{{', '.join(map(str, rsq_a))}}};")
    text.append("")
    text.append("  // output taps")
    text.append(sv_table2("OutFactorTap", factor))
    text.append(f"  localparam int unsigned OutSolTap[{DIM}] = '{{{', '.join(map(str, sol))}}};")
    text.append(f"  localparam int unsigned OutFlagTap[{DIM}] = '{{{', '.join(map(str, flag))}}};")
    text.append("")
    text.append("endpackage")
    with open(os.path.join(OUT_DIR, "mzd_chol_sched_pkg.sv"), "w") as fh:
        fh.write("\n".join(text) + "\n")
    return used


def write_rom(entries):
    text = []
    text.append(BANNER)
    text.append("// mzd_chol_rsqrt_rom.sv : seed table of the reciprocal square root")
    text.append(BANNER)
    text.append("")
    text.append("// Generated by mzd_chol_gen.py, do not edit.")
    text.append(f"// Entry i covers M in [i/128, (i+1)/128): c1 = 1.5 y0 (Q1.{C1_FRAC}), "
                f"c3 = 0.5 y0^3 (Q0.{C3_FRAC}).")
    text.append("")
    text.append("module mzd_chol_rsqrt_rom (")
    text.append(f"    input  logic [{ROM_INDEX_BITS - 1}:0] index_i,")
    text.append("    output logic [19:0] c1_o,")
    text.append("    output logic [19:0] c3_o")
    text.append(");")
    text.append("")
    text.append("  always_comb begin")
    text.append("    unique case (index_i)")
    for i in sorted(entries):
        c1, c3 = entries[i]
        text.append(f"      9'd{i:<3}: {{c1_o, c3_o}} = {{20'h{c1:05x}, 20'h{c3:05x}}};")
    text.append("      default: {c1_o, c3_o} = '0;")
    text.append("    endcase")
    text.append("  end")
    text.append("")
    text.append("endmodule")
    with open(os.path.join(OUT_DIR, "mzd_chol_rsqrt_rom.sv"), "w") as fh:
        fh.write("\n".join(text) + "\n")


# =============================================================================
# Main
# =============================================================================

def main():
    g = build_graph()
    issue, lane_of, born, out_cycle, _ = schedule(g)
    depth, base, total = chains(g, issue, born, out_cycle)
    used = write_pkg(g, issue, lane_of, born, out_cycle, depth, base, total)
    entries = rom_entries()
    write_rom(entries)
    # keep the committed text identical to what the team formatter produces
    if shutil.which("verible-verilog-format"):
        for name in ("mzd_chol_sched_pkg.sv", "mzd_chol_rsqrt_rom.sv"):
            subprocess.run(["verible-verilog-format", "--inplace", os.path.join(OUT_DIR, name)],
                           check=True)
    rsq = [issue[n] for n, op in enumerate(g.ops) if op["kind"] == "rsq"]
    print(f"products: {used}, output cycle {out_cycle}, chain words {total}")
    print(f"rsqrt issue cycles: {rsq}")
    print(f"rsqrt table relative error: {rom_error(entries):.3e}")


if __name__ == "__main__":
    main()
