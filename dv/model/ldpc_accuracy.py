#!/usr/bin/env python3
# =============================================================================
# ldpc_accuracy.py : block errors of the LDPC decoder against floating point
# =============================================================================
"""BPSK over AWGN through the floating-point and the bit-true decoder.

Prints one FIGURE line per point and fails when the bit-true model has more
than 1.1 times the block errors of floating point, or when a point has
fewer than 100 floating-point block errors.
"""

import argparse
import contextlib
import multiprocessing
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import ldpc_batch  # noqa: E402
import ldpc_float  # noqa: E402
import ldpc_model as model  # noqa: E402

# =============================================================================
# Codes and points
# =============================================================================

# Every code sends E = (kb + m - 2) Z bits from rv 0 with Ncb = N and no
# fillers, so LLR k lands on codeword bit 2Z + k and is never combined.
CODES = {
    "bg1_low":  dict(graph=1, z=32, layers=46, snrs=(-3.8, -3.6, -3.4), blocks=(600, 1200, 4000)),
    "bg1_high": dict(graph=1, z=32, layers=4,  snrs=(3.8, 4.1, 4.4),    blocks=(600, 1200, 3000)),
    "bg2_low":  dict(graph=2, z=32, layers=42, snrs=(-6.3, -6.0, -5.7), blocks=(600, 1200, 4000)),
    "bg2_high": dict(graph=2, z=32, layers=4,  snrs=(2.5, 2.9, 3.3),    blocks=(600, 1200, 5000)),
}
CODE_SEEDS = {"bg1_low": 1, "bg1_high": 2, "bg2_low": 3, "bg2_high": 4}

ITERATIONS   = 8
EARLY_TERM   = 1
FRACTION     = 4.0
CHUNK        = 200
RATIO_LIMIT  = 1.1
ERRORS_FLOOR = 100


def code_facts(name):
    code = dict(CODES[name])
    kb = model.GRAPH[code["graph"]]["kb"]
    code["kb"] = kb
    code["k"] = kb * code["z"]
    code["e"] = (kb + code["layers"] - 2) * code["z"]
    code["ncb"] = (66 if code["graph"] == 1 else 50) * code["z"]
    code["rate"] = kb / (kb + code["layers"] - 2)
    return code


def point_seed(name, snr_index):
    return 10 * CODE_SEEDS[name] + snr_index


# Channel LLRs are multiplied by GAIN before both decoders and before
# quantization. Gain 2 keeps steps of 1/8 LLR, because steps of 1/4 cost up
# to a quarter more block errors at rate 1/5. OFFSET is the register value
# and applies to the scaled LLRs, so 4 is an offset of 0.5 in true LLRs.
SCALINGS = {"gain2": dict(gain=2.0, offset=4), "gain1": dict(gain=1.0, offset=2)}
SCALING  = "gain2"


# =============================================================================
# Encoder and channel
# =============================================================================

class Encoder:
    """Codewords of many info words at once, from the reference encoder's
    parts of the parity-check matrix."""

    def __init__(self, graph, z):
        bm = model.base_graph(graph, model.lifting_sizes()[z])
        self.parts = model.py3gpp_ldpc._gen_submat(bm, model.GRAPH[graph]["kb"], z, graph)
        self.graph = graph
        self.z = z

    def encode(self, info):
        part_a, part_b_inv, part_c1, part_c2 = self.parts
        words = info.T.astype(np.float64)
        parity_a = np.mod(part_b_inv @ np.mod(part_a @ words, 2), 2)
        parity_b = np.mod(part_c1 @ words + part_c2 @ parity_a, 2)
        return np.concatenate([words, parity_a, parity_b]).T.astype(np.int8)


def syndromes_ok(graph, z, codewords):
    """True per codeword when every check of its graph holds."""
    plan = ldpc_float.layer_plan(graph, z, model.GRAPH[graph]["rows"])
    ok = np.ones(len(codewords), dtype=bool)
    for index in plan:
        ok &= ~np.logical_xor.reduce(codewords[:, index].astype(bool), axis=1).any(axis=1)
    return ok


def point_blocks(name, snr_index, count, gain=SCALINGS[SCALING]["gain"]):
    """Chunks of (info bits, scaled channel LLRs, quantized LLRs)."""
    code = code_facts(name)
    encoder = Encoder(code["graph"], code["z"])
    rng = np.random.default_rng(point_seed(name, snr_index))
    sigma2 = 0.5 * 10 ** (-code["snrs"][snr_index] / 10)
    first = 2 * code["z"]
    for start in range(0, count, CHUNK):
        size = min(CHUNK, count - start)
        info = rng.integers(0, 2, (size, code["k"])).astype(np.int8)
        codewords = encoder.encode(info)
        if not syndromes_ok(code["graph"], code["z"], codewords).all():
            raise RuntimeError(f"{name}: a codeword fails a check of its graph")
        bits = codewords[:, first:first + code["e"]]
        received = 1.0 - 2.0 * bits + rng.normal(0.0, np.sqrt(sigma2), bits.shape)
        llrs = gain * 2.0 * received / sigma2
        quantized = model.sat(np.round(llrs * FRACTION), model.LLR_MAX).astype(np.int64)
        yield info, llrs, quantized


def app_start(code, llrs):
    """APP at the start of decoding: punctured columns 0, the rest the LLRs."""
    app = np.zeros((len(llrs), 68, code["z"]), dtype=llrs.dtype)
    flat = app.reshape(len(llrs), -1)
    flat[:, 2 * code["z"]:2 * code["z"] + code["e"]] = llrs
    return app


# =============================================================================
# One point through both decoders
# =============================================================================

def decode_both(code, llrs, quantized, offset):
    """(float result, bit-true result), each (app, iterations, parity)."""
    args = (code["graph"], code["z"], code["layers"])
    floating = ldpc_float.decode(*args, app_start(code, llrs), ITERATIONS, offset / FRACTION,
                                 EARLY_TERM)
    fixed = ldpc_batch.decode(*args, app_start(code, quantized), ITERATIONS, offset, EARLY_TERM)
    return floating, fixed


def block_errors(code, app, info):
    hard = (app.reshape(len(app), -1)[:, :code["k"]] < 0)
    return (hard != info.astype(bool)).any(axis=1)


def model_result(code, quantized, offset):
    """ldpc_model.decode of one block through its own combining and APP start."""
    graph, z = code["graph"], code["z"]
    ch = model.combine(graph, z, 0, code["ncb"], 0, quantized)
    app = model.app_words(graph, z, 0, ch)
    return model.decode(graph, z, code["layers"], app, ITERATIONS, offset, EARLY_TERM)


def compare_with_model(code, quantized, fixed, indices, offset):
    """Blocks of indices whose batch result differs from ldpc_model.decode."""
    app, run, parity = fixed
    wrong = []
    for index in indices:
        ref_app, ref_run, ref_parity = model_result(code, quantized[index], offset)
        if not (np.array_equal(ref_app, app[index]) and ref_run == run[index]
                and bool(ref_parity) == bool(parity[index])):
            wrong.append(int(index))
    return wrong


@contextlib.contextmanager
def unbounded_model():
    """ldpc_model without saturation, for checking the floating-point decoder."""
    saved = model.APP_MAX, model.MAG_MAX
    model.APP_MAX = model.MAG_MAX = 1 << 40
    try:
        yield
    finally:
        model.APP_MAX, model.MAG_MAX = saved


def check_float(code, quantized, indices, offset):
    """Floating-point decoder on LLRs that are multiples of 0.25 against
    ldpc_model with its limits lifted. The two must agree exactly, because
    every value stays a multiple of 0.25."""
    llrs = quantized[indices] / FRACTION
    app, run, parity = ldpc_float.decode(code["graph"], code["z"], code["layers"],
                                         app_start(code, llrs), ITERATIONS, offset / FRACTION,
                                         EARLY_TERM)
    wrong = []
    with unbounded_model():
        for row, index in enumerate(indices):
            ref_app, ref_run, ref_parity = model_result(code, quantized[index], offset)
            if not (np.array_equal(ref_app, app[row] * FRACTION) and ref_run == run[row]
                    and bool(ref_parity) == bool(parity[row])):
                wrong.append(int(index))
    return wrong


def run_point(task):
    """Block errors of one point, with the batch checked on a sample."""
    name, snr_index, scaling, sample = task
    gain, offset = SCALINGS[scaling]["gain"], SCALINGS[scaling]["offset"]
    code = code_facts(name)
    count = code["blocks"][snr_index]
    start = time.time()
    failed = {"float": [], "fixed": [], "rounded": []}
    iterations = {"float": 0, "fixed": 0}
    checked = 0
    mismatches = []
    float_mismatches = []
    for chunk, (info, llrs, quantized) in enumerate(point_blocks(name, snr_index, count, gain)):
        base = chunk * CHUNK
        results = dict(zip(("float", "fixed"), decode_both(code, llrs, quantized, offset)))
        for kind, (app, run, _) in results.items():
            failed[kind] += list(base + np.nonzero(block_errors(code, app, info))[0])
            iterations[kind] += int(run.sum())

        # floating point on the quantized LLRs shows the loss of quantization alone
        if scaling != SCALING:
            app = ldpc_float.decode(code["graph"], code["z"], code["layers"],
                                    app_start(code, quantized / FRACTION), ITERATIONS,
                                    offset / FRACTION, EARLY_TERM)[0]
            failed["rounded"] += list(base + np.nonzero(block_errors(code, app, info))[0])

        # every sample-th block against the per-block models
        picks = np.arange(chunk % sample, len(info), sample)
        checked += len(picks)
        mismatches += [base + i for i in compare_with_model(code, quantized, results["fixed"],
                                                            picks, offset)]
        float_mismatches += [base + i for i in check_float(code, quantized, picks[:1], offset)]

    return dict(name=name, snr_index=snr_index, snr=code["snrs"][snr_index], blocks=count,
                scaling=scaling, float_failed=failed["float"], fixed_failed=failed["fixed"],
                float_errors=len(failed["float"]), fixed_errors=len(failed["fixed"]),
                rounded_errors=len(failed["rounded"]),
                float_iterations=iterations["float"] / count,
                fixed_iterations=iterations["fixed"] / count, checked=checked,
                mismatches=mismatches, float_mismatches=float_mismatches,
                seconds=time.time() - start)


# =============================================================================
# Report
# =============================================================================

def verdict(result, checked=True):
    """Problems of one point, empty when it meets the target. Without checked,
    only a batch that differs from the per-block models is a problem."""
    problems = []
    name = f"{result['name']} at {result['snr']:.1f} dB"
    if checked and result["float_errors"] < ERRORS_FLOOR:
        problems.append(f"{name}: {result['float_errors']} floating-point block errors, "
                        f"fewer than {ERRORS_FLOOR}")
    if checked and result["fixed_errors"] > RATIO_LIMIT * result["float_errors"]:
        problems.append(f"{name}: bit-true {result['fixed_errors']} block errors against "
                        f"{result['float_errors']} in floating point, over {RATIO_LIMIT} times")
    if result["mismatches"]:
        problems.append(f"{name}: batch differs from ldpc_model.decode on blocks "
                        f"{result['mismatches'][:8]}")
    if result["float_mismatches"]:
        problems.append(f"{name}: floating-point decoder differs from the unbounded model on "
                        f"blocks {result['float_mismatches'][:8]}")
    return problems


def figure_line(result):
    code = code_facts(result["name"])
    ratio = result["fixed_errors"] / max(result["float_errors"], 1)
    return (f"FIGURE ldpc_accuracy {result['scaling']} {result['name']} Z {code['z']} "
            f"m {code['layers']} E {code['e']} Es/N0 {result['snr']:.1f} dB: block errors "
            f"float {result['float_errors']}, bit-true {result['fixed_errors']} of "
            f"{result['blocks']} (ratio {ratio:.3f}, mean iterations "
            f"{result['float_iterations']:.2f} and {result['fixed_iterations']:.2f}, "
            f"{result['checked']} blocks equal to ldpc_model, {result['seconds']:.0f} s)")


def run_points(tasks, jobs):
    # longest points first, so that the workers end together
    tasks = sorted(tasks, key=lambda task: -code_facts(task[0])["blocks"][task[1]]
                   * code_facts(task[0])["e"])
    if jobs > 1:
        with multiprocessing.Pool(jobs) as pool:
            results = pool.map(run_point, tasks, chunksize=1)
    else:
        results = [run_point(task) for task in tasks]
    return sorted(results, key=lambda r: (list(CODES).index(r["name"]), r["snr_index"]))


def report(results, checked=True):
    """Prints the FIGURE lines and returns the problems."""
    problems = []
    for result in results:
        extra = "" if checked else (f", float on the quantized LLRs {result['rounded_errors']}"
                                    ", not checked")
        print(figure_line(result) + extra)
        problems += verdict(result, checked)
    return problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--points", choices=("all", "middle"), default="all")
    parser.add_argument("--scaling", choices=tuple(SCALINGS), default=SCALING)
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("JOBS", "2")))
    parser.add_argument("--sample", type=int, default=50,
                        help="every n-th block is checked against ldpc_model.decode")
    args = parser.parse_args()
    indices = (0, 1, 2) if args.points == "all" else (1,)
    checked = args.scaling == SCALING
    start = time.time()
    tasks = [(name, index, args.scaling, args.sample) for index in indices for name in CODES]
    problems = report(run_points(tasks, args.jobs), checked)
    print(f"{len(tasks)} points in {time.time() - start:.0f} s with {args.jobs} jobs")
    for problem in problems:
        print(f"FAIL {problem}")
    if problems:
        sys.exit(1)
    print(f"PASS {len(tasks)} points" + ("" if checked else ", ratio and floor not checked"))


if __name__ == "__main__":
    main()
