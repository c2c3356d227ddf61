# =============================================================================
# mzd_cases_multi.py : multi-cell, recovery and measurement cases
# =============================================================================

import os

import numpy as np

import mzd_cases as mc
import mzd_model as mm

SEEDS = {
    "multi_cell": 4001,
    "isolation_stall": 4002,
    "isolation_overrun": 4003,
    "flush_reenable": 4004,
    "reconfig": 4005,
    "reset_midtraffic": 4006,
    "throughput_64qam": 4007,
    "throughput_k32": 4007,
    "throughput_one_cell_tile32": 4018,
    "fairness": 4008,
    "fairness_rate_window": 4008,
    "weight_change": 4008,
    "start_latency": 4009,
    "start_latency_small_tiles": 4018,
    "isolation_format": 4010,
    "isolation_pivot": 4011,
    "order_256qam": 4012,
    "flush_credit_hold": 4013,
    "prep_bound_cell": 4014,
    "fairness_paced_tile32": 4015,
    "fairness_paced_tile33": 4015,
    "fairness_paced_tile16": 4016,
    "fairness_paced_mixed": 4017,
    "fairness_paced_mixed_prep": 4017,
    "fairness_paced_startup": 4015,
}

FLAG_PRIORS = 1
FLAG_REUSE = 2

# Reconfiguration needs a vector clear of the margins under every configuration
# of the chain, so it is allowed more draws than a single configuration.
CHAIN_DRAW_LIMIT = 2000

# tiles in the short-tile file of prep_bound_cell, replayed while the others run
PREP_BOUND_TILES = 32

# tiles per load cell in start_latency_small_tiles, each of 1 to 4 vectors
SMALL_TILES = 40

# tiles per cell in fairness_paced_mixed (part 0) and fairness_paced_mixed_prep (part 1)
PACED_MIXED_TILES = [[48, 20, 100, 24], [8, 40, 57, 200]]

# SNR per bits per axis, high enough that most draws clear the margins
SNR_DB = {1: 6.0, 2: 14.0, 3: 20.0, 4: 30.0}


class Config:
    def __init__(self, mod, k, order, clip):
        self.mod = mod
        self.k = k
        self.order = order
        self.clip = clip

    @property
    def b(self):
        return self.mod + 1

    def key(self):
        return (self.mod, self.k, self.order, self.clip)


# =============================================================================
# Vector pools
# =============================================================================


class Pool:
    """One channel and a few vectors with their results under each configuration."""

    def __init__(self, rng, nr, nt, draw_b, configs, size, flags=0, prior_beats=0):
        self.nr = nr
        self.nt = nt
        self.configs = configs
        self.flags = flags
        self.prior_beats = prior_beats
        # one prior record serves every configuration, so a chain carries none
        if len(configs) > 1 and flags:
            raise ValueError("a configuration chain takes no prior record")
        sigma2 = mm.sigma2_from_snr(SNR_DB[draw_b])
        while True:
            h = mm.rayleigh(rng, nr, nt)
            self.h_re, self.h_im, hq, self.s2_code, s2_q = mc.quantized_tile_inputs(h, sigma2)
            hr = mm.real_channel(hq)
            if np.min(np.linalg.eigvalsh(hr.T @ hr)) > 0.05:
                break
        self.vectors = []
        for _ in range(size):
            self.vectors.append(self.draw(rng, hq, sigma2, s2_q, draw_b))

    def draw(self, rng, hq, sigma2, s2_q, draw_b):
        nt = self.nt
        for _ in range(CHAIN_DRAW_LIMIT):
            _, s = mm.random_symbols(rng, nt, draw_b)
            y = mm.receive(rng, hq, s, sigma2)
            y_re, y_im = mm.quantize_sample(y)
            yq = mm.dequantize_sample(y_re, y_im)
            results = []
            perm_word = 0
            priors = []
            for cfg in self.configs:
                nbits = 2 * nt * cfg.b
                codes = None
                if self.flags & FLAG_PRIORS:
                    codes = rng.integers(-48, 49, size=nbits)
                    usable = max(0, 32 * self.prior_beats - 3)
                    codes[usable:] = 0
                saved = None
                if self.flags & FLAG_REUSE:
                    first = mm.detect(hq, yq, s2_q, cfg.b, cfg.k, bool(cfg.order), cfg.clip)
                    saved = first.perm
                res = mm.detect(hq, yq, s2_q, cfg.b, cfg.k, bool(cfg.order), cfg.clip, codes,
                                saved)
                if not mc.margins_ok(res):
                    break
                results.append(res)
                if saved is not None:
                    perm_word = mm.perm_pack(saved)
                if codes is not None:
                    priors = [int(v) for v in codes]
            else:
                return y_re, y_im, perm_word, priors, results
        raise RuntimeError("no vector clear of the decision margins")


class OrderPool(Pool):
    """MMSE-ordered vectors, each with its result under every order allowed."""

    def draw(self, rng, hq, sigma2, s2_q, draw_b):
        cfg = self.configs[0]
        nt = self.nt
        for _ in range(CHAIN_DRAW_LIMIT):
            _, s = mm.random_symbols(rng, nt, draw_b)
            y = mm.receive(rng, hq, s, sigma2)
            y_re, y_im = mm.quantize_sample(y)
            yq = mm.dequantize_sample(y_re, y_im)
            codes = None
            priors = []
            if self.flags & FLAG_PRIORS:
                codes = rng.integers(-48, 49, size=2 * nt * cfg.b)
                codes[max(0, 32 * self.prior_beats - 3):] = 0
                priors = [int(v) for v in codes]
            first = mm.detect(hq, yq, s2_q, cfg.b, cfg.k, bool(cfg.order), cfg.clip, codes)
            orders = mm.allowed_orders(first.rel, nt, cfg.b, bool(cfg.order))
            results = [mm.detect(hq, yq, s2_q, cfg.b, cfg.k, False, cfg.clip, codes, order)
                       for order in orders]

            # Ordering is left to the tolerance, every other decision keeps its margin.
            if not all(mc.margins_ok(res) for res in results):
                continue
            assert (mm.record_bytes(first, 0, 0, nt, cfg.b)
                    == mm.record_bytes(results[0], 0, 0, nt, cfg.b))
            return y_re, y_im, 0, priors, [first] + results[1:]
        raise RuntimeError("no vector clear of the pruning and pivot margins")


# =============================================================================
# Phases of one cell
# =============================================================================


class Phase:
    def __init__(self, cell, phase, configs, weight=1, orders=False):
        self.cell = cell
        self.phase = phase
        self.configs = configs
        self.weight = weight
        self.in_beats = []
        self.records = [[] for _ in configs]
        self.llrs = [[] for _ in configs]
        self.last_beat = []
        self.table = []
        self.orders = orders
        self.alternates = []

    def add_packet(self, beats):
        for i, beat in enumerate(beats):
            self.in_beats.append((self.cell, int(i == len(beats) - 1), beat))

    def add_tile(self, pool, count, tag, first=0, header_only=False):
        flags = pool.flags
        beats = mc.header_packet(pool.h_re, pool.h_im, count, flags, pool.prior_beats, tag,
                                 pool.s2_code)
        self.add_packet(beats)
        if header_only:
            return
        for index in range(count):
            y_re, y_im, perm_word, priors, results = pool.vectors[(first + index) %
                                                                  len(pool.vectors)]
            self.add_packet(mc.vector_packet(y_re, y_im, pool.prior_beats, perm_word, priors))
            self.last_beat.append(len(self.in_beats) - 1)
            for j, (cfg, res) in enumerate(zip(self.configs, results)):
                rec = mm.record_bytes(res, index, tag, pool.nt, cfg.b)
                self.records[j].append(rec)
                self.llrs[j].append(res.llr)
                self.table.append((self.cell, tag, index, cfg, rec))
            # results past the configurations are other orders of the first one
            if self.orders:
                self.alternates.append(
                    [(mm.record_bytes(res, index, tag, pool.nt, self.configs[0].b), res.llr)
                     for res in results[len(self.configs):]])


def write_records(stem, pairs):
    with open(stem + ".hex", "w") as f:
        for rec, _ in pairs:
            nbeats = len(rec) // 16
            for i in range(nbeats):
                value = int.from_bytes(rec[16 * i:16 * i + 16], "little")
                f.write("%d %032x\n" % (int(i == nbeats - 1), value))
    with open(stem + "_llr.txt", "w") as f:
        for _, llr in pairs:
            row = list(llr) + [0.0] * (mc.BITS_MAX - len(llr))
            f.write("%d %s\n" % (len(llr), " ".join("%.6f" % v for v in row)))


def write_phases(out, phases, notes):
    os.makedirs(out, exist_ok=True)
    with open(os.path.join(out, "phases.txt"), "w") as f:
        for p in phases:
            cfg = p.configs[0]
            f.write("%d %d %d %d %d %d %d %d %d %d\n" % (
                p.cell, p.phase, cfg.mod, cfg.k, cfg.order, cfg.clip, p.weight,
                len(p.records[0]), len(p.in_beats), len(p.configs)))
    for p in phases:
        stem = os.path.join(out, "c%d_p%d" % (p.cell, p.phase))
        with open(stem + "_in.hex", "w") as f:
            for dest, last, beat in p.in_beats:
                f.write("%x %d %064x\n" % (dest, last, beat))
        with open(stem + "_last.txt", "w") as f:
            for value in p.last_beat:
                f.write("%d\n" % value)
        with open(stem + "_cfg.txt", "w") as f:
            for cfg in p.configs:
                f.write("%d %d %d %d\n" % cfg.key())
        for j in range(len(p.configs)):
            write_records("%s_a%d" % (stem, j), list(zip(p.records[j], p.llrs[j])))
        if p.orders:
            write_records(stem + "_x", [pair for group in p.alternates for pair in group])
            with open(stem + "_x_count.txt", "w") as f:
                for group in p.alternates:
                    f.write("%d\n" % len(group))

    # record table for the behavioural stand-in of the block
    seen = set()
    with open(os.path.join(out, "table.txt"), "w") as f:
        for p in phases:
            for cell, tag, index, cfg, rec in p.table:
                key = (cell, tag, index) + cfg.key()
                if key in seen:
                    continue
                seen.add(key)
                words = [int.from_bytes(rec[16 * i:16 * i + 16], "little")
                         for i in range(len(rec) // 16)]
                f.write("%d %d %d %d %d %d %d %d %s\n" % (
                    cell, tag, index, cfg.mod, cfg.k, cfg.order, cfg.clip, len(words),
                    " ".join("%032x" % w for w in words)))
    with open(os.path.join(out, "notes.txt"), "w") as f:
        for line in notes:
            f.write(line + "\n")


def tiles(phase, pool, counts, tag):
    for count in counts:
        phase.add_tile(pool, count, tag, first=tag)
        tag += 1
    return tag


# =============================================================================
# Cases
# =============================================================================


def multi_cell(rng):
    phases = []
    plan = [
        (0, Config(0, 16, 0, 12), [(12, 0, 0, [1, 256, 37]), (5, FLAG_PRIORS, 1, [5, 2])]),
        (3, Config(1, 8, 1, 20), [(16, 0, 1, [64, 1]), (8, FLAG_PRIORS, 2, [130])]),
        (5, Config(2, 12, 0, 12), [(8, 0, 0, [20, 1]), (4, FLAG_PRIORS, 1, [256])]),
        (6, Config(3, 16, 1, 40), [(16, FLAG_REUSE, 1, [3, 100]),
                                   (4, FLAG_REUSE | FLAG_PRIORS, 2, [1, 17])]),
    ]
    tag = 0x5100
    for cell, cfg, groups in plan:
        phase = Phase(cell, 0, [cfg])
        for nr, flags, prior_beats, counts in groups:
            pool = Pool(rng, nr, 4, cfg.b, [cfg], 24, flags, prior_beats)
            tag = tiles(phase, pool, counts, tag)
        phases.append(phase)
    notes = ["256-QAM tiles use REUSE_ORDER, because almost no 256-QAM vector clears "
             "the ordering margin"]
    return phases, notes


def runners(rng, cells, configs, counts, nr=4, phase_id=0, tag=0x6000, pool_size=24,
            flags=0, prior_beats=0):
    phases = []
    for cell, cfg in zip(cells, configs):
        phase = Phase(cell, phase_id, [cfg])
        pool = Pool(rng, nr, 4, cfg.b, [cfg], pool_size, flags, prior_beats)
        tag = tiles(phase, pool, counts, tag)
        phases.append(phase)
    return phases, tag


def isolation_stall(rng):
    cfg = Config(1, 16, 0, 12)
    phases, _ = runners(rng, [0, 1, 2, 3], [cfg] * 4, [256])
    return phases, ["each phase file is one tile of 256 vectors, replayed by the testbench"]


def isolation_overrun(rng):
    cfgs = [Config(0, 16, 0, 12), Config(1, 8, 1, 12), Config(2, 16, 0, 12), Config(1, 16, 0, 16)]
    phases, tag = runners(rng, [0, 1, 2, 3], cfgs, [100, 60, 90])
    again, _ = runners(rng, [3], [cfgs[3]], [40, 7], phase_id=1, tag=tag)
    return phases + again, []


def flush_reenable(rng):
    cfgs = [Config(0, 16, 1, 12), Config(2, 16, 0, 12), Config(1, 4, 0, 12), Config(1, 16, 1, 12)]
    phases, tag = runners(rng, [0, 1, 2, 3], cfgs, [256, 128, 256], pool_size=16)
    header = Phase(3, 1, [cfgs[3]])
    pool = Pool(rng, 16, 4, cfgs[3].b, [cfgs[3]], 4)
    header.add_tile(pool, 32, tag, header_only=True)
    again, tag = runners(rng, [3], [cfgs[3]], [32, 9], phase_id=2, tag=tag + 1)
    late, tag = runners(rng, [3], [cfgs[3]], [256], phase_id=3, tag=tag)
    last, _ = runners(rng, [3], [cfgs[3]], [48], phase_id=4, tag=tag)
    return phases + [header] + again + late + last, []


def reconfig(rng):
    old = Config(1, 8, 0, 12)
    new = Config(0, 16, 1, 20)
    # registers are written in the order CLIP, ORDER, K, MOD
    chain = [old,
             Config(old.mod, old.k, old.order, new.clip),
             Config(old.mod, old.k, new.order, new.clip),
             Config(old.mod, new.k, new.order, new.clip),
             new]
    phase = Phase(1, 0, chain)
    tag = 0x7100
    for tile in range(8):
        pool = Pool(rng, 8, 4, old.b if tile < 4 else new.b, chain, 12)
        phase.add_tile(pool, 32, tag)
        tag += 1
    others, _ = runners(rng, [0, 2], [Config(2, 16, 0, 12), Config(1, 12, 1, 12)],
                        [128, 128], tag=0x7200)
    return [phase] + others, ["configuration chain in register write order: CLIP, ORDER, K, MOD"]


def reset_midtraffic(rng):
    cfgs = [Config(0, 16, 0, 12), Config(1, 16, 1, 12), Config(2, 8, 0, 12), Config(1, 4, 0, 12)]
    before, tag = runners(rng, [0, 1, 2, 3], cfgs, [256, 64], pool_size=16)
    after, _ = runners(rng, [0, 1, 2, 3], cfgs, [40, 3], phase_id=1, tag=tag)
    return before + after, []


def throughput_64qam(rng):
    q64 = Config(2, 16, 0, 12)
    q256 = Config(3, 16, 0, 12)
    q64_k32 = Config(2, 32, 0, 12)
    wide, tag = runners(rng, [0], [q64], [256], nr=16, pool_size=32, flags=FLAG_PRIORS,
                        prior_beats=1)
    narrow, tag = runners(rng, [1], [q64], [32] * 8, nr=16, phase_id=1, tag=tag, pool_size=32,
                          flags=FLAG_PRIORS, prior_beats=1)
    dense, tag = runners(rng, [2], [q256], [256], nr=16, phase_id=2, tag=tag, pool_size=32,
                         flags=FLAG_PRIORS | FLAG_REUSE, prior_beats=2)
    dense_narrow, tag = runners(rng, [3], [q256], [32] * 8, nr=16, phase_id=3, tag=tag,
                                pool_size=32, flags=FLAG_PRIORS | FLAG_REUSE, prior_beats=2)
    deep, tag = runners(rng, [4], [q64_k32], [256], nr=16, phase_id=4, tag=tag, pool_size=32,
                        flags=FLAG_PRIORS, prior_beats=1)
    deep_narrow, _ = runners(rng, [5], [q64_k32], [32] * 8, nr=16, phase_id=5, tag=tag,
                             pool_size=32, flags=FLAG_PRIORS, prior_beats=1)
    notes = ["one tile file per setting, replayed on every cell of the setting",
             "256-QAM tiles use REUSE_ORDER with full priors (4 input beats per vector)",
             "K 32 phases run only in a build with K_MAX 32"]
    return wide + narrow + dense + dense_narrow + deep + deep_narrow, notes


def throughput_one_cell_tile32(rng):
    q64 = Config(2, 16, 0, 12)
    phases, _ = runners(rng, [0], [q64], [32] * 32, nr=16, pool_size=32, flags=FLAG_PRIORS,
                        prior_beats=1)
    return phases, ["cell 0 alone, 32 tiles of 32 vectors"]


def fairness(rng):
    q64 = Config(2, 16, 0, 12)
    wide, tag = runners(rng, [0], [q64], [256], nr=8, pool_size=32)
    narrow, _ = runners(rng, [1], [q64], [32] * 8, nr=8, phase_id=1, tag=tag, pool_size=32)
    return wide + narrow, ["one tile file per setting, replayed on every cell"]


def fairness_paced(rng):
    q64 = Config(2, 16, 0, 12)
    wide, tag = runners(rng, [0], [q64], [256], nr=8, pool_size=32)
    narrow, tag = runners(rng, [1], [q64], [32] * 8, nr=8, phase_id=1, tag=tag, pool_size=32)
    odd, _ = runners(rng, [3], [q64], [33] * 8, nr=8, phase_id=2, tag=tag, pool_size=33)
    return wide + narrow + odd, ["one tile file per setting, replayed on every cell: tiles of "
                                 "256 (phase 0), 32 (phase 1) and 33 vectors (phase 2)"]


def fairness_paced_tile16(rng):
    q64 = Config(2, 16, 0, 12)
    short, _ = runners(rng, [0], [q64], [16] * 16, nr=8, pool_size=32)
    return short, ["one file of 16 tiles of 16 vectors, replayed on every cell"]


def fairness_paced_mixed(rng):
    q64 = Config(2, 16, 0, 12)
    phases = []
    tag = 0x6000
    for part, sizes in enumerate(PACED_MIXED_TILES):
        for cell, size in enumerate(sizes):
            count = max(1, 256 // size)
            more, tag = runners(rng, [cell], [q64], [size] * count, nr=8, phase_id=part,
                                tag=tag, pool_size=min(size, 32))
            phases += more
    notes = ["part %d: cells 0-3 on tiles of %s vectors" % (part, ", ".join(map(str, sizes)))
             for part, sizes in enumerate(PACED_MIXED_TILES)]
    return phases, notes


def isolation_format(rng):
    cfg = Config(1, 16, 0, 12)
    phases, tag = runners(rng, [0, 1, 2, 3], [cfg] * 4, [256])

    # a short tile, then a header with Nt = 5 and a tile that must produce nothing
    healthy = Phase(3, 1, [cfg])
    pool = Pool(rng, 4, 4, cfg.b, [cfg], 24)
    healthy.add_tile(pool, 32, tag)
    header = mc.header_packet(pool.h_re, pool.h_im, 32, 0, 0, tag + 1, pool.s2_code)
    header[0] = (header[0] & ~0xFF) | 5
    dropped = Phase(3, 1, [cfg])
    dropped.add_tile(pool, 32, tag + 2)
    broken = Phase(3, 3, [cfg])
    broken.add_packet(header)
    broken.add_packet([beat for _, _, beat in dropped.in_beats])

    again, _ = runners(rng, [3], [cfg], [40], phase_id=2, tag=tag + 3)
    notes = ["cell 3: phase 1 is a tile of 32 vectors, phase 3 a header with Nt = 5 "
             "followed by 32 vectors, phase 2 the tile after recovery"]
    return phases + [healthy] + again + [broken], notes


def pivot_phase(rng, cell, phase_id, cfg, count, tag):
    """A tile with two equal columns, so every vector falls below the pivot floor."""
    phase = Phase(cell, phase_id, [cfg])
    sigma2 = mm.sigma2_from_snr(SNR_DB[cfg.b])
    h = mm.rayleigh(rng, 4, 4)
    h[:, 2] = h[:, 1]
    h_re, h_im, hq, s2_code, s2_q = mc.quantized_tile_inputs(h, sigma2)

    # the equal columns tie in the MMSE order, so the tile replays a saved order
    order = [0, 4, 1, 5, 2, 6, 3, 7]
    phase.add_packet(mc.header_packet(h_re, h_im, count, FLAG_REUSE, 1, tag, s2_code))
    for index in range(count):
        _, s = mm.random_symbols(rng, 4, cfg.b)
        y_re, y_im = mm.quantize_sample(mm.receive(rng, hq, s, sigma2))
        res = mm.detect(hq, mm.dequantize_sample(y_re, y_im), s2_q, cfg.b, cfg.k, False,
                        cfg.clip, None, order)
        assert res.status == mm.STATUS_PIVOT and res.pivot_margin >= mc.PIVOT_MARGIN
        phase.add_packet(mc.vector_packet(y_re, y_im, 1, mm.perm_pack(order), []))
        phase.last_beat.append(len(phase.in_beats) - 1)
        rec = mm.record_bytes(res, index, tag, 4, cfg.b)
        phase.records[0].append(rec)
        phase.llrs[0].append(res.llr)
        phase.table.append((cell, tag, index, cfg, rec))
    return phase


def isolation_pivot(rng):
    cfg = Config(1, 16, 0, 12)
    phases, tag = runners(rng, [0, 1, 2], [cfg] * 3, [256])
    healthy, tag = runners(rng, [3], [cfg], [256], tag=tag, flags=FLAG_REUSE, prior_beats=1)
    flagged = pivot_phase(rng, 3, 1, cfg, 256, tag)
    notes = ["cell 3 runs a healthy tile (phase 0) or a rank-deficient one (phase 1) of the "
             "same shape, both with a saved order"]
    return phases + healthy + [flagged], notes


def order_256qam(rng):
    real = Config(3, 16, 0, 12)
    layered = Config(3, 16, 1, 20)
    plan = [(0, real, 8, 0, 0, [64, 40]),
            (1, layered, 8, 0, 0, [64, 40]),
            (2, real, 16, FLAG_PRIORS, 1, [48, 17])]
    phases = []
    tag = 0x8100
    for cell, cfg, nr, flags, prior_beats, counts in plan:
        phase = Phase(cell, 0, [cfg], orders=True)
        for count in counts:
            pool = OrderPool(rng, nr, 4, cfg.b, [cfg], count, flags, prior_beats)
            phase.add_tile(pool, count, tag)
            tag += 1
        phases.append(phase)
    notes = []
    for p in phases:
        wide = sum(1 for group in p.alternates if group)
        notes.append("cell %d: %d of %d vectors have more than one allowed order, %d orders "
                     "in all" % (p.cell, wide, len(p.alternates),
                                 len(p.alternates) + sum(len(g) for g in p.alternates)))
    return phases, notes


def flush_credit_hold(rng):
    steady = Config(1, 16, 0, 12)
    flushed = Config(2, 16, 1, 12)
    phases, tag = runners(rng, [0, 1], [steady, flushed], [256, 37], nr=8, pool_size=16)
    after, _ = runners(rng, [1], [flushed], [128], nr=8, phase_id=1, tag=tag, pool_size=16)
    notes = ["cell 0 replays phase 0 through the test, cell 1 is flushed during phase 0 "
             "and runs phase 1 after it is enabled again"]
    return phases + after, notes


def start_latency(rng):
    q64 = Config(2, 16, 0, 12)
    load, tag = runners(rng, [0], [q64], [256], nr=8, pool_size=32)
    probe, _ = runners(rng, [7], [q64], [32], nr=8, phase_id=1, tag=tag, pool_size=32)
    return load + probe, ["load file replayed on seven cells, probe tile of 32 vectors"]


def start_latency_small_tiles(rng):
    q64 = Config(2, 16, 0, 12)
    phases = []
    tag = 0x6000
    for cell in range(7):
        counts = [int(v) for v in rng.integers(1, 5, size=SMALL_TILES)]
        load, tag = runners(rng, [cell], [q64], counts, nr=16, tag=tag, pool_size=16)
        phases += load
    probe, _ = runners(rng, [7], [q64], [32], nr=16, tag=tag, pool_size=32)
    notes = ["cells 0-6 each replay %d tiles of 1 to 4 vectors (%s vectors), cell 7 one "
             "tile of 32 vectors" % (SMALL_TILES, ", ".join(str(len(p.records[0]))
                                                         for p in phases))]
    return phases + probe, notes


def prep_bound_cell(rng):
    q64 = Config(2, 16, 0, 12)
    wide, tag = runners(rng, [0, 1, 2], [q64] * 3, [256], nr=16, pool_size=32)
    counts = [int(v) for v in rng.integers(1, 5, size=PREP_BOUND_TILES)]
    short, _ = runners(rng, [3], [q64], counts, nr=16, tag=tag, pool_size=16)
    notes = ["cells 0-2 replay one tile of 256 vectors each, cell 3 replays %d tiles of 1 to 4 "
             "vectors (%d vectors)" % (len(counts), sum(counts))]
    return wide + short, notes


CASES = {
    "multi_cell": multi_cell,
    "isolation_stall": isolation_stall,
    "isolation_overrun": isolation_overrun,
    "flush_reenable": flush_reenable,
    "reconfig": reconfig,
    "reset_midtraffic": reset_midtraffic,
    "throughput_64qam": throughput_64qam,
    "throughput_k32": throughput_64qam,
    "throughput_one_cell_tile32": throughput_one_cell_tile32,
    "fairness": fairness,
    "fairness_rate_window": fairness,
    "fairness_paced_tile32": fairness_paced,
    "fairness_paced_tile33": fairness_paced,
    "fairness_paced_tile16": fairness_paced_tile16,
    "fairness_paced_mixed": fairness_paced_mixed,
    "fairness_paced_mixed_prep": fairness_paced_mixed,
    "fairness_paced_startup": fairness_paced,
    "weight_change": fairness,
    "start_latency": start_latency,
    "start_latency_small_tiles": start_latency_small_tiles,
    "isolation_format": isolation_format,
    "isolation_pivot": isolation_pivot,
    "order_256qam": order_256qam,
    "flush_credit_hold": flush_credit_hold,
    "prep_bound_cell": prep_bound_cell,
}


def build(name, out):
    rng = np.random.default_rng(SEEDS[name])
    phases, notes = CASES[name](rng)
    write_phases(out, phases, notes)
    return sum(len(p.records[0]) for p in phases), notes
