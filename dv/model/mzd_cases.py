#!/usr/bin/env python3
# =============================================================================
# mzd_cases.py : stimulus and expected records for named cases
# =============================================================================

import argparse
import json
import os
import sys

import numpy as np

import mzd_cases_cover as cover
import mzd_cases_multi as multi
import mzd_model as mm

HERE = os.path.dirname(os.path.abspath(__file__))
FIXTURE = os.path.join(HERE, "..", "tests", "fixtures", "worked_example.json")

# Discrete decisions of the block (order, list membership, pivot flag) must not
# depend on rounding, so vectors closer than this to a decision are redrawn.
ORDER_MARGIN = 1e-3
PRUNE_MARGIN = 0.1
PIVOT_MARGIN = 0.5
REDRAW_LIMIT = 200
BITS_MAX = 32

# =============================================================================
# Packet builders
# =============================================================================


def lane_word(re, im):
    return ((int(im) & 0xFFFF) << 16) | (int(re) & 0xFFFF)


def lanes_to_beats(words):
    beats = []
    for first in range(0, len(words), 8):
        value = 0
        for lane, word in enumerate(words[first:first + 8]):
            value |= word << (32 * lane)
        beats.append(value)
    return beats


def header_packet(h_re, h_im, count, flags, prior_beats, tag, sigma2_code):
    nr, nt = h_re.shape
    head = bytearray(32)
    head[0] = nt
    head[1] = nr
    head[2:4] = count.to_bytes(2, "little")
    head[4] = flags
    head[5] = prior_beats
    head[6:8] = (tag & 0xFFFF).to_bytes(2, "little")
    head[8:12] = sigma2_code.to_bytes(4, "little")
    words = [lane_word(h_re[r, t], h_im[r, t]) for t in range(nt) for r in range(nr)]
    return [int.from_bytes(head, "little")] + lanes_to_beats(words)


def vector_packet(y_re, y_im, prior_beats, saved_perm_word, prior_codes):
    beats = lanes_to_beats([lane_word(y_re[r], y_im[r]) for r in range(len(y_re))])
    if prior_beats:
        record = bytearray(32 * prior_beats)
        record[0:3] = saved_perm_word.to_bytes(3, "little")
        for k, code in enumerate(prior_codes):
            if 3 + k < len(record):
                record[3 + k] = int(code) & 0xFF
        for i in range(prior_beats):
            beats.append(int.from_bytes(record[32 * i:32 * i + 32], "little"))
    return beats


# =============================================================================
# Case container
# =============================================================================


class Cell:
    def __init__(self, cell, mod, k, order, clip):
        self.cell = cell
        self.mod = mod
        self.k = k
        self.order = order
        self.clip = clip
        self.in_beats = []
        self.records = []
        self.llrs = []
        self.extra = []

    def add_packet(self, beats):
        for i, beat in enumerate(beats):
            self.in_beats.append((self.cell, int(i == len(beats) - 1), beat))

    def add_record(self, res, index, tag, nt, b, extra=""):
        self.records.append(mm.record_bytes(res, index, tag, nt, b))
        self.llrs.append(res.llr)
        self.extra.append(extra)


def write_case(out, cells, notes):
    os.makedirs(out, exist_ok=True)
    with open(os.path.join(out, "cfg.txt"), "w") as f:
        for c in cells:
            f.write("%d %d %d %d %d %d %d\n" % (c.cell, c.mod, c.k, c.order, c.clip,
                                                len(c.records), len(c.in_beats)))
    for c in cells:
        with open(os.path.join(out, "in_c%d.hex" % c.cell), "w") as f:
            for dest, last, beat in c.in_beats:
                f.write("%x %d %064x\n" % (dest, last, beat))
        with open(os.path.join(out, "exp_c%d.hex" % c.cell), "w") as f:
            for rec in c.records:
                nbeats = len(rec) // 16
                for i in range(nbeats):
                    value = int.from_bytes(rec[16 * i:16 * i + 16], "little")
                    f.write("%d %032x\n" % (int(i == nbeats - 1), value))
        with open(os.path.join(out, "exp_c%d_llr.txt" % c.cell), "w") as f:
            for llr in c.llrs:
                row = list(llr) + [0.0] * (BITS_MAX - len(llr))
                f.write("%d %s\n" % (len(llr), " ".join("%.6f" % v for v in row)))
        with open(os.path.join(out, "info_c%d.txt" % c.cell), "w") as f:
            for line in c.extra:
                f.write(line + "\n")
    with open(os.path.join(out, "notes.txt"), "w") as f:
        for line in notes:
            f.write(line + "\n")


# =============================================================================
# Tile generation
# =============================================================================


def quantized_tile_inputs(h, sigma2):
    h_re, h_im = mm.quantize_sample(h)
    s2_code = mm.quantize_sigma2(sigma2)
    return h_re, h_im, mm.dequantize_sample(h_re, h_im), s2_code, s2_code / 65536.0


def margins_ok(res):
    if res.status:
        return res.pivot_margin >= PIVOT_MARGIN
    return (res.order_margin >= ORDER_MARGIN and res.prune_margin >= PRUNE_MARGIN
            and res.pivot_margin >= PIVOT_MARGIN)


def draw_vector(rng, hq, sigma2, sigma2_q, b, k, order, clip, prior_codes=None,
                saved_perm=None, condition=True):
    """Redraws bits and noise until the vector is clear of every decision."""
    nt = hq.shape[1]
    for _ in range(REDRAW_LIMIT):
        bits, s = mm.random_symbols(rng, nt, b)
        y = mm.receive(rng, hq, s, sigma2)
        y_re, y_im = mm.quantize_sample(y)
        yq = mm.dequantize_sample(y_re, y_im)
        res = mm.detect(hq, yq, sigma2_q, b, k, bool(order), clip, prior_codes, saved_perm)
        if not condition or margins_ok(res):
            return bits, y_re, y_im, yq, res
    raise RuntimeError("no vector clear of the decision margins")


def smoke_qpsk(rng, cell_id=2, nr_max=16, k=16, tile_count=6, count_max=256):
    cell = Cell(cell=cell_id, mod=0, k=k, order=0, clip=mm.CLIP_RESET)
    nt, b = 4, 1
    tiles = []
    for tile in range(tile_count):
        nr = int(rng.integers(4, nr_max + 1))
        count = int(rng.integers(1, count_max + 1)) if tile else count_max
        snr = float(rng.uniform(-4.0, 4.0))
        sigma2 = mm.sigma2_from_snr(snr)
        while True:
            h = mm.rayleigh(rng, nr, nt)
            h_re, h_im, hq, s2_code, s2_q = quantized_tile_inputs(h, sigma2)
            hr = mm.real_channel(hq)
            if np.min(np.linalg.eigvalsh(hr.T @ hr)) > 0.05:
                break
        vectors = [draw_vector(rng, hq, sigma2, s2_q, b, cell.k, cell.order, cell.clip)
                   for _ in range(count)]
        tiles.append((nr, count, 0x100 + tile, h_re, h_im, hq, s2_code, s2_q, vectors))

    # first pass
    for nr, count, tag, h_re, h_im, hq, s2_code, s2_q, vectors in tiles:
        prior_beats = int(rng.integers(0, 2))
        cell.add_packet(header_packet(h_re, h_im, count, 0, prior_beats, tag, s2_code))
        for index, (bits, y_re, y_im, yq, res) in enumerate(vectors):
            junk = [int(v) for v in rng.integers(-128, 128, size=2 * nt * b)]
            cell.add_packet(vector_packet(y_re, y_im, prior_beats, 0xFFFFFF, junk))
            cell.add_record(res, index, tag, nt, b)

    # later pass with priors and the saved order
    nbits = 2 * nt * b
    for nr, count, tag, h_re, h_im, hq, s2_code, s2_q, vectors in tiles:
        prior_beats = int(rng.integers(1, 3))
        tag2 = tag + 0x1000
        cell.add_packet(header_packet(h_re, h_im, count, 3, prior_beats, tag2, s2_code))
        for index, (bits, y_re, y_im, yq, first) in enumerate(vectors):
            for _ in range(REDRAW_LIMIT):
                priors = rng.integers(-64, 65, size=nbits)
                if rng.random() < 0.1:
                    priors[int(rng.integers(0, nbits))] = int(rng.choice([-128, 127]))
                res = mm.detect(hq, yq, s2_q, b, cell.k, False, cell.clip, priors, first.perm)
                if margins_ok(res):
                    break
            else:
                raise RuntimeError("no prior draw clear of the decision margins")
            cell.add_packet(vector_packet(y_re, y_im, prior_beats, mm.perm_pack(first.perm),
                                          priors))
            cell.add_record(res, index, tag2, nt, b)
    return [cell], []


def corner(rng, nr_max, k_max):
    """One cell at 16-QAM with K = K_MAX and Nr up to NR_MAX, for build corners."""
    cell = Cell(cell=0, mod=1, k=k_max, order=0, clip=mm.CLIP_RESET)
    b = 2
    for tile in range(4):
        nt = int(rng.integers(1, 5))
        nr = int(rng.integers(nt, nr_max + 1)) if tile else nr_max
        nt = min(nt, nr)
        count = int(rng.integers(1, 65))
        sigma2 = mm.sigma2_from_snr(float(rng.uniform(8.0, 16.0)))
        while True:
            h = mm.rayleigh(rng, nr, nt)
            h_re, h_im, hq, s2_code, s2_q = quantized_tile_inputs(h, sigma2)
            hr = mm.real_channel(hq)
            if np.min(np.linalg.eigvalsh(hr.T @ hr)) > 0.05:
                break
        tag = 0x300 + tile
        cell.add_packet(header_packet(h_re, h_im, count, 0, 0, tag, s2_code))
        for index in range(count):
            bits, y_re, y_im, yq, res = draw_vector(rng, hq, sigma2, s2_q, b, cell.k,
                                                    cell.order, cell.clip)
            cell.add_packet(vector_packet(y_re, y_im, 0, 0, []))
            cell.add_record(res, index, tag, nt, b)
    return [cell], []


def smoke_qpsk_small(rng):
    """The smoke set cut to the 1_4_4_1 build, for gate-level simulation."""
    return smoke_qpsk(rng, cell_id=0, nr_max=4, k=4, tile_count=2, count_max=32)


def smoke_qpsk_short(rng):
    """The same cut to tiles of up to 12 vectors, for a gate-level run of under an hour."""
    return smoke_qpsk(rng, cell_id=0, nr_max=4, k=4, tile_count=2, count_max=12)


def corner_cases(rng):
    """Clip, ties, rank-deficient and bad saved-order tiles, with full-scale priors."""
    main = Cell(cell=0, mod=0, k=16, order=0, clip=mm.CLIP_RESET)
    single = Cell(cell=1, mod=1, k=1, order=1, clip=40)
    b = 1
    sigma2 = mm.sigma2_from_snr(6.0)

    # rank-deficient tile: two equal columns, every vector flagged PIVOT. The
    # equal columns tie in the MMSE order, so the tile replays a saved order.
    h = mm.rayleigh(rng, 4, 4)
    h[:, 2] = h[:, 1]
    h_re, h_im, hq, s2_code, s2_q = quantized_tile_inputs(h, sigma2)
    order = [0, 4, 1, 5, 2, 6, 3, 7]
    main.add_packet(header_packet(h_re, h_im, 6, 2, 1, 0x500, s2_code))
    for index in range(6):
        bits, s_sym = mm.random_symbols(rng, 4, b)
        y_re, y_im = mm.quantize_sample(mm.receive(rng, hq, s_sym, sigma2))
        res = mm.detect(hq, mm.dequantize_sample(y_re, y_im), s2_q, b, main.k, False, main.clip,
                        None, order)
        assert res.status == mm.STATUS_PIVOT
        main.add_packet(vector_packet(y_re, y_im, 1, mm.perm_pack(order), []))
        main.add_record(res, index, 0x500, 4, b)

    # the cell continues, with priors at full scale on every bit
    h = mm.rayleigh(rng, 8, 4)
    h_re, h_im, hq, s2_code, s2_q = quantized_tile_inputs(h, sigma2)
    main.add_packet(header_packet(h_re, h_im, 16, 1, 1, 0x501, s2_code))
    for index in range(16):
        priors = [int(v) for v in rng.choice([-128, 127], size=2 * 4 * b)]
        for _ in range(REDRAW_LIMIT):
            bits, s_sym = mm.random_symbols(rng, 4, b)
            y_re, y_im = mm.quantize_sample(mm.receive(rng, hq, s_sym, sigma2))
            res = mm.detect(hq, mm.dequantize_sample(y_re, y_im), s2_q, b, main.k, False,
                            main.clip, priors)
            if margins_ok(res):
                break
        main.add_packet(vector_packet(y_re, y_im, 1, 0, priors))
        main.add_record(res, index, 0x501, 4, b)

    # tied reliabilities: H = I and equal components, so every dimension ties
    h = np.eye(4, dtype=complex)
    h_re, h_im, hq, s2_code, s2_q = quantized_tile_inputs(h, sigma2)
    main.add_packet(header_packet(h_re, h_im, 2, 0, 0, 0x502, s2_code))
    for index, value in enumerate((0.25 + 0.25j, -0.25 - 0.25j)):
        y_re, y_im = mm.quantize_sample(np.full(4, value))
        res = mm.detect(hq, mm.dequantize_sample(y_re, y_im), s2_q, b, main.k, False, main.clip)
        assert list(res.perm) == list(range(8))
        main.add_packet(vector_packet(y_re, y_im, 0, 0, []))
        main.add_record(res, index, 0x502, 4, b)

    # an Nt = 4 saved order replayed on an Nt = 2 tile: flagged PERM
    h = mm.rayleigh(rng, 4, 2)
    h_re, h_im, hq, s2_code, s2_q = quantized_tile_inputs(h, sigma2)
    bad = [2, 6, 0, 4, 1, 5, 3, 7]
    main.add_packet(header_packet(h_re, h_im, 2, 3, 1, 0x503, s2_code))
    for index in range(2):
        bits, s_sym = mm.random_symbols(rng, 2, b)
        y_re, y_im = mm.quantize_sample(mm.receive(rng, hq, s_sym, sigma2))
        res = mm.detect(hq, mm.dequantize_sample(y_re, y_im), s2_q, b, main.k, False, main.clip,
                        [0] * (2 * 2 * b), bad)
        assert res.status == mm.STATUS_PERM
        main.add_packet(vector_packet(y_re, y_im, 1, mm.perm_pack(bad), [0] * (2 * 2 * b)))
        main.add_record(res, index, 0x503, 2, b)

    # K = 1: no bit has a counter-hypothesis, so every LLR is the clip value
    b = 2
    sigma2 = mm.sigma2_from_snr(14.0)
    h = mm.rayleigh(rng, 8, 4)
    h_re, h_im, hq, s2_code, s2_q = quantized_tile_inputs(h, sigma2)
    single.add_packet(header_packet(h_re, h_im, 12, 0, 0, 0x504, s2_code))
    for index in range(12):
        bits, y_re, y_im, yq, res = draw_vector(rng, hq, sigma2, s2_q, b, single.k,
                                                single.order, single.clip)
        assert np.all(np.abs(res.code) == single.clip)
        single.add_packet(vector_packet(y_re, y_im, 0, 0, []))
        single.add_record(res, index, 0x504, 4, b)
    return [main, single], []


# =============================================================================
# Worked example of the reference document
# =============================================================================

SOURCE = ("Iterative Reconfigurable Tree Search Detection of MIMO Systems, "
          "Section 4, Example 1")

PAPER_H = [["0.0910+0.8047j", "-0.1856-0.2338j", "0.0080-0.3864j", "-0.6999-0.6040j"],
           ["0.4642-0.4838j", "-0.8578-0.5965j", "-0.4562-0.5987j", "0.9472-0.8495j"],
           ["0.8258-0.9135j", "-0.9330+0.3520j", "0.5697-0.1742j", "0.2047-0.0848j"],
           ["-0.3257-0.0516j", "0.6585+1.0525j", "0.1638+0.4688j", "1.0458-0.0462j"]]
PAPER_Y = ["-0.0672+0.6564j", "-1.1688-0.9705j", "-3.8602-2.2125j", "0.0822-1.6471j"]
PAPER_R = ["0.6924-0.2594j", "0.2722+0.2224j", "-0.3132-0.4420j", "-0.1043-0.5477j"]


def to_complex(value):
    if isinstance(value, str):
        return complex(value.replace(" ", "").replace("i", "j"))
    if isinstance(value, dict):
        return complex(value.get("re", 0.0), value.get("im", 0.0))
    if isinstance(value, (list, tuple)):
        return complex(value[0], value[1])
    return complex(value)


def load_fixture():
    if not os.path.exists(FIXTURE):
        os.makedirs(os.path.dirname(FIXTURE), exist_ok=True)
        pair = lambda z: [to_complex(z).real, to_complex(z).imag]
        own = {"source": SOURCE,
               "H": [[pair(z) for z in row] for row in PAPER_H],
               "y": [pair(z) for z in PAPER_Y],
               "sigma2": 2.0047,
               "r": [pair(z) for z in PAPER_R],
               "order": [3, 1, 2, 4]}
        with open(FIXTURE, "w") as f:
            json.dump(own, f, indent=2)
            f.write("\n")
    with open(FIXTURE) as f:
        fix = json.load(f)
    h = np.array([[to_complex(z) for z in row] for row in fix["H"]])
    y = np.array([to_complex(z) for z in fix["y"]])
    r = np.array([to_complex(z) for z in fix["r"]])
    # misprinted signs, 1-based as in the document
    for fix_sign in fix.get("sign_corrections", []):
        part = 1.0 if fix_sign["part"] == "re" else 1j
        if fix_sign["field"] == "H":
            row, col = fix_sign["row"] - 1, fix_sign["col"] - 1
            value = h[row, col]
            h[row, col] = value - 2 * part * (value.real if part == 1.0 else value.imag)
        else:
            index = fix_sign["index"] - 1
            value = y[index]
            y[index] = value - 2 * part * (value.real if part == 1.0 else value.imag)
    order = [int(v) for v in fix["order"]]
    if min(order) == 1:
        order = [v - 1 for v in order]
    return h, y, float(fix["sigma2"]), r, order


def worked_example(rng):
    h, y, sigma2, r_paper, order = load_fixture()
    nt = h.shape[1]
    cell = Cell(cell=0, mod=0, k=16, order=1, clip=mm.CLIP_RESET)
    h_re, h_im, hq, s2_code, s2_q = quantized_tile_inputs(h, sigma2)
    y_re, y_im = mm.quantize_sample(y)
    yq = mm.dequantize_sample(y_re, y_im)
    res = mm.detect(hq, yq, s2_q, 1, cell.k, True, cell.clip)
    paper_perm = []
    for t in order:
        paper_perm += [t, nt + t]
    paper_perm += list(range(2 * nt, 8))

    cell.add_packet(header_packet(h_re, h_im, 1, 0, 0, 0x4001, s2_code))
    cell.add_packet(vector_packet(y_re, y_im, 0, 0, []))
    cell.add_record(res, 0, 0x4001, nt, 1)

    r_model = res.r[:nt] + 1j * res.r[nt:]
    notes = ["paper_perm %06x %s" % (mm.perm_pack(paper_perm), paper_perm),
             "model_perm %06x %s" % (mm.perm_pack(res.perm), res.perm),
             "model_r %s" % np.round(r_model, 4),
             "paper_r %s" % np.round(r_paper, 4)]
    if res.perm != paper_perm:
        notes.append("mismatch: the fixture's H, y and sigma2 do not give the document's order")
    return [cell], notes


# =============================================================================
# Accuracy sets
# =============================================================================

ACCURACY = {
    "accuracy_qpsk": (1, 16, [4.0], 256),
    "accuracy_16qam": (2, 16, [8.0, 11.0, 14.0], 256),
    "accuracy_64qam": (3, 16, [14.0, 17.0, 20.0], 256),
}

# the same sets on further seeds, because the targets must hold on any fixed seed
ACCURACY.update({name: ACCURACY[name.split("_seed")[0]] for name in
                 ("accuracy_16qam_seed2120", "accuracy_16qam_seed2126", "accuracy_64qam_seed2164")})


def accuracy(rng, name):
    b, k, snrs, per_snr = ACCURACY[name]
    nt, nr = 4, 4
    cell = Cell(cell=1, mod=b - 1, k=k, order=0, clip=mm.CLIP_RESET)
    tag = 0x2000
    redrawn = 0
    for snr in snrs:
        sigma2 = mm.sigma2_from_snr(snr)
        left = per_snr
        while left:
            count = min(32, left)
            h = mm.rayleigh(rng, nr, nt)
            h_re, h_im, hq, s2_code, s2_q = quantized_tile_inputs(h, sigma2)
            vectors = [draw_vector(rng, hq, sigma2, s2_q, b, k, 0, cell.clip, condition=False)
                       for _ in range(count)]

            # Tiles that the default pivot floor would flag are redrawn, because
            # the figures describe channels the block detects.
            if any(res.status for *_, res in vectors):
                redrawn += 1
                continue
            cell.add_packet(header_packet(h_re, h_im, count, 0, 0, tag, s2_code))
            for index, (bits, y_re, y_im, yq, res) in enumerate(vectors):
                cell.add_packet(vector_packet(y_re, y_im, 0, 0, []))
                extra = "%.1f %s" % (snr, "".join(str(int(v)) for v in bits))
                if b == 1:
                    ref = mm.map_llrs(hq, yq, s2_q, b)
                    extra += " " + " ".join("%.6f" % v for v in ref)
                cell.add_record(res, index, tag, nt, b, extra)
            tag += 1
            left -= count
    return [cell], ["tiles redrawn for a pivot below the floor: %d" % redrawn]


# =============================================================================
# Saturated LLRs and flushes under output traffic
# =============================================================================

# I and Q magnitudes of H on strong channels, near the top of the Q4.11 range
STRONG_H = {1: (9.0, 11.0), 2: (9.0, 10.0)}
SAMPLE_MAX = 15.9
SIGMA2_FLOOR_CODE = 0x100

# The block's 1/sigma saturates at 2^16 for sigma^2 = 0, so the model runs those
# tiles at sigma^2 = 2^-32, which leaves the list order unchanged. The block's
# costs there follow from its scaled factor, which saturates at 2^11.
SIGMA2_ZERO_MODEL = 2.0 ** -32
FACTOR_LIMIT = 2.0 ** 11

# Below a best cost of 0.25 LLR the biased difference to a saturated cost passes
# 2^24, so noisy vectors are kept only well below that bound.
NOISY_COST_MAX = 0.15
CLEAN_COST_MAX = 0.05

SATURATED_TILE = 8
FLUSH_TILE = 128
FLUSH_PARTNER_TILE = 64


class ChosenTile:
    """Vectors already detected, in the form that Phase.add_tile reads."""

    def __init__(self, h_re, h_im, s2_code, vectors):
        self.h_re = h_re
        self.h_im = h_im
        self.nt = h_re.shape[1]
        self.s2_code = s2_code
        self.flags = 0
        self.prior_beats = 0
        self.vectors = vectors


def strong_channel(rng, nr, b):
    low, high = STRONG_H[b]
    parts = [rng.uniform(low, high, size=(nr, 1)) * rng.choice([-1.0, 1.0], size=(nr, 1))
             for _ in range(2)]
    h_re, h_im = mm.quantize_sample(parts[0] + 1j * parts[1])
    return h_re, h_im, mm.dequantize_sample(h_re, h_im)


def saturated_tile(rng, cfg, s2_code, noise_std, cost_max, nr=4):
    h_re, h_im, hq = strong_channel(rng, nr, cfg.b)
    s2_model = s2_code / 65536.0 if s2_code else SIGMA2_ZERO_MODEL
    s2_cost = s2_code / 65536.0 if s2_code else np.sum(np.abs(hq) ** 2) / FACTOR_LIMIT ** 2
    vectors = []
    while len(vectors) < SATURATED_TILE:
        _, s = mm.random_symbols(rng, 1, cfg.b)
        clean = hq @ s
        if max(np.max(np.abs(clean.real)), np.max(np.abs(clean.imag))) > SAMPLE_MAX:
            continue
        noise = noise_std * (rng.standard_normal(nr) + 1j * rng.standard_normal(nr))
        y_re, y_im = mm.quantize_sample(clean + noise)
        yq = mm.dequantize_sample(y_re, y_im)
        res = mm.detect(hq, yq, s2_model, cfg.b, cfg.k, bool(cfg.order), cfg.clip)
        best = mm.detect(hq, yq, s2_cost, cfg.b, cfg.k, bool(cfg.order), cfg.clip).cands[0]
        if best[0] >= cost_max:
            continue
        assert best[1] == res.cands[0][1]
        assert res.status == 0 and all(code in (-128, 127) for code in res.code)
        vectors.append((y_re, y_im, 0, [], [res]))
    return ChosenTile(h_re, h_im, s2_code, vectors)


def llr_saturated(rng):
    """Nt 1 on strong channels, so every counter-hypothesis cost saturates."""
    sigma = np.sqrt(SIGMA2_FLOOR_CODE / 65536.0)
    plan = [
        (0, multi.Config(0, 16, 1, mm.CLIP_RESET), [(SIGMA2_FLOOR_CODE, 0.0, CLEAN_COST_MAX),
                                                    (0, 0.0, CLEAN_COST_MAX)]),
        (1, multi.Config(1, 16, 1, mm.CLIP_RESET), [(SIGMA2_FLOOR_CODE, 0.0, CLEAN_COST_MAX),
                                                    (SIGMA2_FLOOR_CODE, sigma / 8, NOISY_COST_MAX),
                                                    (0, 0.0, CLEAN_COST_MAX)]),
    ]
    phases = []
    tag = 0x7100
    for cell, cfg, tiles in plan:
        phase = multi.Phase(cell, 0, [cfg])
        for _ in range(2):
            for s2_code, noise_std, cost_max in tiles:
                phase.add_tile(saturated_tile(rng, cfg, s2_code, noise_std, cost_max),
                               SATURATED_TILE, tag)
                tag += 1
        phases.append(phase)
    notes = ["Nt 1, Nr 4, H entries of magnitude 9 to 11, sigma^2 0x100 and 0, "
             "noise of sigma/8 on the noisy 16-QAM tiles"]
    return phases, notes


def flush_drain(rng):
    """Cell 0 at 256-QAM then 64-QAM, flushed while its records leave, beside two busy cells."""
    plan = [
        (0, 0, multi.Config(3, 8, 0, mm.CLIP_RESET), multi.FLAG_REUSE, 1, FLUSH_TILE),
        (0, 1, multi.Config(2, 16, 0, mm.CLIP_RESET), 0, 0, FLUSH_TILE),
        (1, 0, multi.Config(0, 16, 0, mm.CLIP_RESET), 0, 0, FLUSH_PARTNER_TILE),
        (2, 0, multi.Config(1, 16, 1, mm.CLIP_RESET), 0, 0, FLUSH_PARTNER_TILE),
    ]
    phases = []
    tag = 0x7200
    for cell, phase_id, cfg, flags, prior_beats, count in plan:
        phase = multi.Phase(cell, phase_id, [cfg])
        pool = multi.Pool(rng, 4, 4, cfg.b, [cfg], 16, flags, prior_beats)
        tag = multi.tiles(phase, pool, [count], tag)
        phases.append(phase)
    notes = ["256-QAM replays a saved order, because few of its vectors clear the ordering margin"]
    return phases, notes


PHASE_CASES = {
    "llr_saturated": llr_saturated,
    "flush_drain": flush_drain,
}


# =============================================================================
# Main
# =============================================================================

CASES = {
    "smoke_qpsk": smoke_qpsk,
    "smoke_qpsk_small": smoke_qpsk_small,
    "smoke_qpsk_short": smoke_qpsk_short,
    "corner_cases": corner_cases,
    "worked_example": worked_example,
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    for group in (multi, cover):
        if args.case in group.CASES:
            records, notes = group.build(args.case, args.out)
            for line in notes:
                print(line)
            print("%s: %d records written to %s" % (args.case, records, args.out))
            return
    if args.case.startswith("corner_") and args.case[7:8].isdigit():
        # corner_<NR_MAX>_<K_MAX>, with a fixed seed of its own
        nr_max, k_max = (int(value) for value in args.case.split("_")[1:3])
        cells, notes = corner(np.random.default_rng(20261 + nr_max * 64 + k_max), nr_max, k_max)
        write_case(args.out, cells, notes)
        print("%s: %d records written to %s" % (args.case, len(cells[0].records), args.out))
        return
    rng = np.random.default_rng(mm.SEEDS[args.case])
    if args.case in PHASE_CASES:
        phases, notes = PHASE_CASES[args.case](rng)
        multi.write_phases(args.out, phases, notes)
        for line in notes:
            print(line)
        print("%s: %d records written to %s" % (args.case, sum(len(p.records[0]) for p in phases),
                                                 args.out))
        return
    if args.case in CASES:
        cells, notes = CASES[args.case](rng)
    elif args.case in ACCURACY:
        cells, notes = accuracy(rng, args.case)
    else:
        sys.exit("unknown case %s" % args.case)
    write_case(args.out, cells, notes)
    for line in notes:
        print(line)
    print("%s: %d records written to %s" % (args.case, sum(len(c.records) for c in cells),
                                             args.out))


if __name__ == "__main__":
    main()
