# =============================================================================
# mzd_cases_cover.py : directed cases for the functional cover points
# =============================================================================

import numpy as np

import mzd_cases_multi as multi
from mzd_cases_multi import FLAG_REUSE, Config, Phase, Pool

SEEDS = {
    "cover_points": 4101,
}


def cover_points(rng):
    # 256-QAM replays a saved order, because few of its vectors clear the ordering margin
    sweep = [Config(0, 16, 1, 12), Config(1, 5, 0, 12), Config(2, 16, 0, 20),
             Config(3, 16, 0, 12)]
    phases = []
    tag = 0x8100
    for cell, cfg in enumerate(sweep):
        phase = Phase(cell, 0, [cfg])
        flags = FLAG_REUSE if cfg.mod == 3 else 0
        for nt in range(1, 5):
            pool = Pool(rng, 4, nt, cfg.b, [cfg], 4, flags, 1 if flags else 0)
            phase.add_tile(pool, 4, tag)
            tag += 1
        phases.append(phase)
    flushed, _ = multi.runners(rng, [4], [Config(2, 16, 0, 12)], [128, 128], nr=8, tag=tag,
                               pool_size=16)
    notes = ["cells 0-3 sweep Nt 1 to 4 in each constellation, cell 4 is flushed under load"]
    return phases + flushed, notes


CASES = {
    "cover_points": cover_points,
}


def build(name, out):
    rng = np.random.default_rng(SEEDS[name])
    phases, notes = CASES[name](rng)
    multi.write_phases(out, phases, notes)
    return sum(len(p.records[0]) for p in phases), notes
