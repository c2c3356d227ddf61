#!/usr/bin/env python3
# =============================================================================
# ldpc_model.py : bit-true model of the LDPC decoder core
# =============================================================================
"""Code facts, encoder and the bit-true layered offset min-sum decoder.

Written from "Manzini-MIMO LDPC Decoder: Datapath". The base graphs and the
encoder come from the py3gpp package, an implementation of 3GPP TS 38.212
that shares nothing with the RTL, so codewords checked against the ROM of
the RTL also check its transcription.
"""

import importlib
import re

import numpy as np

py3gpp_ldpc = importlib.import_module("py3gpp.nrLDPCEncode")

APP_MAX = 511
LLR_MAX = 127
MAG_MAX = 63
ZMAX_DEFAULT = 384

SET_BASES = (2, 3, 5, 7, 9, 11, 13, 15)
GRAPH = {
    1: {"rows": 46, "cols": 68, "kb": 22, "edges": 316},
    2: {"rows": 42, "cols": 52, "kb": 10, "edges": 197},
}


# =============================================================================
# Code facts
# =============================================================================

def lifting_sizes(zmax=ZMAX_DEFAULT):
    """{Z: set index} for every lifting size up to zmax."""
    sizes = {}
    for index, base in enumerate(SET_BASES):
        z = base
        while z <= min(zmax, 384):
            sizes[z] = index
            z *= 2
    return dict(sorted(sizes.items()))


def base_graph(graph, set_index):
    """Rows x columns array of V, -1 where the entry is empty."""
    return py3gpp_ldpc._load_basegraph(set_index, graph).astype(int)


def rom_edges(rom_path):
    """Edges of the RTL's ROM as [(graph, layer, column, [V of sets 0..7])]."""
    pattern = re.compile(r"10'd\s*(\d+): word = \{7'd\s*(\d+), 1'b(\d), (.*)\};")
    edges = []
    graph, layer = 1, 0
    for line in open(rom_path):
        match = pattern.search(line)
        if not match:
            continue
        index = int(match.group(1))
        if index == GRAPH[1]["edges"]:
            graph, layer = 2, 0
        values = [int(v) for v in re.findall(r"9'd\s*(\d+)", match.group(4))][::-1]
        edges.append((graph, layer, int(match.group(2)), values))
        if match.group(3) == "1":
            layer += 1
    return edges


def check_rom(rom_path):
    """Every ROM entry against the base graph of the reference encoder."""
    edges = rom_edges(rom_path)
    problems = []
    for graph in (1, 2):
        ours = [e for e in edges if e[0] == graph]
        if len(ours) != GRAPH[graph]["edges"]:
            problems.append(f"BG{graph}: {len(ours)} edges")
        for set_index in range(8):
            bm = base_graph(graph, set_index)
            mine = -np.ones_like(bm)
            for _, layer, column, values in ours:
                if mine[layer, column] != -1:
                    problems.append(f"BG{graph} ({layer},{column}) twice")
                mine[layer, column] = values[set_index]
            if not np.array_equal(mine, bm):
                bad = np.argwhere(mine != bm)
                problems.append(f"BG{graph} set {set_index}: {len(bad)} entries differ, first {bad[0]}")
    return problems


def encode(graph, z, info):
    """Codeword of kb + rows columns of z bits from kb * z info bits."""
    bm = base_graph(graph, lifting_sizes()[z])
    parts = py3gpp_ldpc._gen_submat(bm, GRAPH[graph]["kb"], z, graph)
    return py3gpp_ldpc._encode(np.asarray(info), *parts).astype(np.int8)


def syndrome_ok(graph, z, codeword, layers=None):
    """True when the codeword meets every check of the first layers."""
    bm = base_graph(graph, lifting_sizes()[z])
    rows = bm.shape[0] if layers is None else layers
    word = codeword.reshape(-1, z)
    for row in range(rows):
        total = np.zeros(z, dtype=np.int8)
        for column in np.nonzero(bm[row] >= 0)[0]:
            total ^= np.roll(word[column], -(bm[row, column] % z))
        if total.any():
            return False
    return True


# =============================================================================
# Rate recovery and combining
# =============================================================================

K0_FRACTIONS = {1: (0, 17, 33, 56), 2: (0, 13, 25, 43)}


def k0(graph, rv, ncb, z):
    """Starting position of Table 5.4.2.1-2."""
    d = 66 if graph == 1 else 50
    return (K0_FRACTIONS[graph][rv] * ncb // (d * z)) * z


def filler_gap(graph, z, fillers):
    """Buffer positions of the filler bits, [start, end)."""
    k = GRAPH[graph]["kb"] * z
    return k - fillers - 2 * z, k - 2 * z


def walk(graph, z, fillers, ncb, rv, count, start=None):
    """Buffer positions of LLRs 0 to count - 1, from k0 with wrap and gap."""
    gap_start, gap_end = filler_gap(graph, z, fillers)
    position = k0(graph, rv, ncb, z) if start is None else start
    out = []
    while len(out) < count:
        if not gap_start <= position < gap_end:
            out.append(position)
        position = (position + 1) % ncb
    return out


def combine(graph, z, fillers, ncb, rv, llrs, stored=None):
    """CH over buffer positions 0 to Ncb - 1, fillers at 0. A stored value
    is added to zero, so -128 is taken as -127."""
    ch = np.zeros(ncb, dtype=np.int64)
    if stored is not None:
        for position, value in zip(walk(graph, z, fillers, ncb, 0, len(stored), start=0), stored):
            ch[position] = sat(value, LLR_MAX)
    for position, value in zip(walk(graph, z, fillers, ncb, rv, len(llrs)), llrs):
        ch[position] = sat(ch[position] + value, LLR_MAX)
    return ch


def harq_buffer(graph, z, fillers, ncb, ch):
    """Stored buffer: positions 0 to Ncb - 1 without the fillers."""
    return [int(ch[p]) for p in walk(graph, z, fillers, ncb, 0, ncb - fillers, start=0)]


def ch_words(z, ch, words=66):
    """CH as column words: word w lane l holds position w Z + l."""
    out = np.zeros((words, z), dtype=np.int64)
    out.reshape(-1)[:len(ch)] = ch
    return out


def app_words(graph, z, fillers, ch, words=68):
    """APP at the start of decoding: punctured columns 0, fillers +511."""
    out = np.zeros((words, z), dtype=np.int64)
    flat = out.reshape(-1)
    flat[2 * z:2 * z + len(ch)] = ch
    k = GRAPH[graph]["kb"] * z
    flat[k - fillers:k] = APP_MAX
    return out


# =============================================================================
# Output packets
# =============================================================================

CRC_POLYS = {1: (0x864CFB, 24), 2: (0x800063, 24), 3: (0x1021, 16)}
STATUS = {"iterations": 16, "parity": 21, "crc_ok": 22, "desc": 24, "length": 25, "k": 32}


def crc_remainder(bits, kind):
    """Remainder of the bits, first bit the highest power, from zero."""
    poly, width = CRC_POLYS[kind]
    crc = 0
    for bit in bits:
        feedback = ((crc >> (width - 1)) & 1) ^ int(bit)
        crc = ((crc << 1) & ((1 << width) - 1)) ^ (poly if feedback else 0)
    return crc


def hard_bits(app, z, k_info):
    """Hard decisions of codeword bits 0 to K' - 1, 1 where APP is negative."""
    flat = np.asarray(app)[:, :z].reshape(-1)
    return (flat[:k_info] < 0).astype(np.int64)


def status_beat(tag, iterations=0, parity=0, crc_ok=0, desc=0, length=0, k_info=0):
    value = tag & 0xFFFF
    value |= iterations << STATUS["iterations"]
    value |= parity << STATUS["parity"]
    value |= crc_ok << STATUS["crc_ok"]
    value |= desc << STATUS["desc"]
    value |= length << STATUS["length"]
    value |= k_info << STATUS["k"]
    return value


def bit_beats(bits):
    """Bit i of the sequence in bit i mod 256 of beat i / 256."""
    beats = []
    for start in range(0, len(bits), 256):
        value = 0
        for index, bit in enumerate(bits[start:start + 256]):
            value |= int(bit) << index
        beats.append(value)
    return beats


def llr_beats(values):
    """LLR i in byte i mod 32 of beat i / 32."""
    beats = []
    for start in range(0, len(values), 32):
        value = 0
        for index, llr in enumerate(values[start:start + 32]):
            value |= (int(llr) & 0xFF) << (8 * index)
        beats.append(value)
    return beats


def soft_llrs(graph, z, fillers, ncb, rv, e, app, ch):
    """sat8(APP - CH) of the positions of e_k, repeated positions repeated."""
    flat = np.asarray(app)[:, :z].reshape(-1)
    return [int(sat(flat[p + 2 * z] - ch[p], LLR_MAX)) for p in walk(graph, z, fillers, ncb, rv, e)]


# =============================================================================
# Packets
# =============================================================================

DESC_FIELDS = {"tag": (0, 16), "bg2": (16, 1), "harq_in": (17, 1), "harq_out": (18, 1),
               "soft_out": (19, 1), "early": (20, 1), "crc": (21, 2), "iterations": (24, 5),
               "z": (32, 9), "layers": (48, 6), "fillers": (64, 14), "ncb": (80, 15),
               "rv": (96, 2), "e": (128, 17)}
DEST = {"status": 0, "soft": 1, "harq": 2}
ITER_MAX = 31


def descriptor_word(fields):
    """Descriptor beat of a dict of DESC_FIELDS, each field cut to its width."""
    value = 0
    for name, (lsb, width) in DESC_FIELDS.items():
        value |= (int(fields.get(name, 0)) & ((1 << width) - 1)) << lsb
    return value


def descriptor_fields(word):
    return {name: (word >> lsb) & ((1 << width) - 1) for name, (lsb, width) in DESC_FIELDS.items()}


def descriptor_ok(fields, zmax=ZMAX_DEFAULT):
    """True when every field of the descriptor keeps its rule."""
    graph = 2 if fields["bg2"] else 1
    kb, rows = GRAPH[graph]["kb"], GRAPH[graph]["rows"]
    z = fields["z"]
    if z not in lifting_sizes(zmax):
        return False
    n = (GRAPH[graph]["cols"] - 2) * z
    return (4 <= fields["layers"] <= rows and fields["fillers"] < (kb - 2) * z
            and (kb - 2) * z <= fields["ncb"] <= n and fields["e"] >= 1
            and 1 <= fields["iterations"] <= ITER_MAX)


def packet_beats(fields, llrs, stored=None):
    """Input beats of a well-formed packet as (last, data)."""
    data = [descriptor_word(fields)]
    data += (llr_beats(stored) if stored is not None else []) + llr_beats(llrs)
    return [(int(i == len(data) - 1), d) for i, d in enumerate(data)]


def error_packet(tag, desc=0, length=0):
    """Output of a packet discarded with DESC or LENGTH: the status beat alone."""
    return [(DEST["status"], 1, status_beat(tag, desc=desc, length=length))]


def block_packets(fields, llrs, stored, offset, iteration_cap):
    """Output beats (dest, last, data) of a decoded block, and its status
    summary (iterations run, PARITY, CRC_OK)."""
    graph = 2 if fields["bg2"] else 1
    z, fillers, ncb, rv, e = (fields[name] for name in ("z", "fillers", "ncb", "rv", "e"))
    ch = combine(graph, z, fillers, ncb, rv, llrs, stored if fields["harq_in"] else None)
    app = app_words(graph, z, fillers, ch)
    iterations = min(fields["iterations"], iteration_cap)
    app, run, clean = decode(graph, z, fields["layers"], app, iterations, offset, fields["early"])
    k_info = GRAPH[graph]["kb"] * z - fillers
    hard = hard_bits(app, z, k_info)
    crc_ok = int(fields["crc"] != 0 and crc_remainder(hard, fields["crc"]) == 0)

    packets = [[status_beat(fields["tag"], run, int(clean), crc_ok, 0, 0, k_info)] + bit_beats(hard)]
    dests = [DEST["status"]]
    if fields["soft_out"]:
        packets.append(llr_beats(soft_llrs(graph, z, fillers, ncb, rv, e, app, ch)))
        dests.append(DEST["soft"])
    if fields["harq_out"]:
        packets.append(llr_beats(harq_buffer(graph, z, fillers, ncb, ch)))
        dests.append(DEST["harq"])
    beats = []
    for dest, packet in zip(dests, packets):
        beats += [(dest, int(i == len(packet) - 1), d) for i, d in enumerate(packet)]
    return beats, (run, int(clean), crc_ok)


# =============================================================================
# Bit-true decoder
# =============================================================================

def sat(value, limit):
    return np.clip(value, -limit, limit)


def decode(graph, z, layers, app, iterations, offset, early_term):
    """Layered offset min-sum over layers 0 to layers - 1.

    app: columns x z integer APP values, updated in place and returned.
    Returns (app, iterations run, parity of the last iteration).
    """
    bm = base_graph(graph, lifting_sizes()[z])
    plan = []
    for row in range(layers):
        columns = np.nonzero(bm[row] >= 0)[0]
        plan.append([(int(c), int(bm[row, c] % z)) for c in columns])
    lanes = np.arange(z)
    r_old = [np.zeros((len(edges), z), dtype=np.int64) for edges in plan]
    app = np.asarray(app, dtype=np.int64).copy()
    run = 0
    clean = False
    for iteration in range(iterations):
        clean = True
        for row, edges in enumerate(plan):
            read = np.array([app[c][(lanes + s) % z] for c, s in edges])
            if (np.bitwise_xor.reduce((read < 0).astype(np.int64), axis=0) != 0).any():
                clean = False
            q = sat(read - r_old[row], APP_MAX)
            mag = np.minimum(np.abs(q), MAG_MAX)
            neg = (q < 0).astype(np.int64)
            order = np.sort(mag, axis=0)
            first = np.argmin(mag, axis=0)
            product = np.bitwise_xor.reduce(neg, axis=0)
            for e in range(len(edges)):
                other = np.where(first == e, order[1], order[0])
                r_mag = np.maximum(other - offset, 0)
                r_new = np.where(product ^ neg[e], -r_mag, r_mag)
                written = sat(q[e] + r_new, APP_MAX)
                if ((written < 0) != (read[e] < 0)).any():
                    clean = False
                r_old[row][e] = r_new
                column, shift = edges[e]
                app[column][(lanes + shift) % z] = written
        run = iteration + 1
        if early_term and clean:
            break
    return app, run, clean


# =============================================================================
# Channel
# =============================================================================

def channel_llrs(codeword, snr_db, rng, scale=4.0):
    """BPSK over AWGN at Es/N0 of snr_db, LLRs with 2 fractional bits
    saturated to 8 bits."""
    sigma2 = 0.5 * 10 ** (-snr_db / 10)
    symbols = 1.0 - 2.0 * codeword
    received = symbols + rng.normal(0, np.sqrt(sigma2), size=len(codeword))
    llr = 2.0 * received / sigma2
    return sat(np.round(llr * scale), LLR_MAX).astype(np.int64)
