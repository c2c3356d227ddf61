#!/usr/bin/env python3
# =============================================================================
# gen_accuracy_cases.py : accuracy points and the RTL blocks of the middle ones
# =============================================================================
"""Runs every accuracy point through both model decoders, prints their
FIGURE lines, and writes the first blocks of each middle point for the RTL.

codes.txt: name, Es/N0 (dB), blocks, input beats per block, output beats
per block, floating-point and bit-true block errors of those blocks, blocks
without PARITY, iterations summed, OFFSET register. Per code, <name>_in.txt
holds TLAST and the input beats, <name>_out.txt the expected output beats
with TDEST and TLAST, and <name>_info.txt the hard-bit beats of the info
bits sent.
"""

import argparse
import multiprocessing
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))
sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "ldpc_top"))
import ldpc_accuracy as accuracy  # noqa: E402
import ldpc_model as model  # noqa: E402
from gen_top_cases import descriptor  # noqa: E402

MIDDLE = 1


def block_spec(code, tag):
    return dict(tag=tag, graph=code["graph"], harq_in=0, harq_out=0, soft_out=0,
                early=accuracy.EARLY_TERM, crc=0, iterations=accuracy.ITERATIONS, z=code["z"],
                layers=code["layers"], fillers=0, ncb=code["ncb"], rv=0, e=code["e"])


def write_code(task):
    """Blocks 0 to count - 1 of the middle point, checked against ldpc_model.
    Returns the line of codes.txt and the blocks where the batch differs."""
    out, name, count, result = task
    code = accuracy.code_facts(name)
    offset = accuracy.SCALINGS[accuracy.SCALING]["offset"]
    gain = accuracy.SCALINGS[accuracy.SCALING]["gain"]
    inputs, outputs, infos = [], [], []
    mismatches = []
    failed_parity = iterations = 0
    done = 0

    # The whole point is drawn, because the draws of a chunk depend on its size.
    for info, llrs, quantized in accuracy.point_blocks(name, MIDDLE, code["blocks"][MIDDLE], gain):
        if done >= count:
            break
        _, fixed = accuracy.decode_both(code, llrs, quantized, offset)
        for row in range(min(len(info), count - done)):
            tag = done + row
            app, run, clean = accuracy.model_result(code, quantized[row], offset)
            if not (np.array_equal(app, fixed[0][row]) and run == fixed[1][row]
                    and bool(clean) == bool(fixed[2][row])):
                mismatches.append(tag)
            hard = model.hard_bits(app, code["z"], code["k"])
            status = model.status_beat(tag, run, int(clean), 0, 0, 0, code["k"])
            hard_beats = model.bit_beats(hard)
            inputs.append([descriptor(block_spec(code, tag))] + model.llr_beats(quantized[row]))
            outputs.append([status] + hard_beats)
            infos.append(model.bit_beats(info[row]))
            failed_parity += int(not clean)
            iterations += int(run)
        done += len(info)

    with open(os.path.join(out, f"{name}_in.txt"), "w") as handle:
        for beats in inputs:
            handle.write("".join(f"{int(i == len(beats) - 1)} {b:064x}\n"
                                 for i, b in enumerate(beats)))
    with open(os.path.join(out, f"{name}_out.txt"), "w") as handle:
        for beats in outputs:
            handle.write("".join(f"0 {int(i == len(beats) - 1)} {b:064x}\n"
                                 for i, b in enumerate(beats)))
    with open(os.path.join(out, f"{name}_info.txt"), "w") as handle:
        for beats in infos:
            handle.write("".join(f"{b:064x}\n" for b in beats))

    float_errors = sum(1 for i in result["float_failed"] if i < count)
    fixed_errors = sum(1 for i in result["fixed_failed"] if i < count)
    line = (f"{name} {code['snrs'][MIDDLE]:.1f} {count} {len(inputs[0])} {len(outputs[0])} "
            f"{float_errors} {fixed_errors} {failed_parity} {iterations} {offset}")
    return line, mismatches


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--rtl-blocks", type=int, required=True)
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("JOBS", "2")))
    parser.add_argument("--points", choices=("all", "middle"), default="all")
    args = parser.parse_args()
    if any(args.rtl_blocks > code["blocks"][MIDDLE] for code in accuracy.CODES.values()):
        sys.exit(f"FAIL {args.rtl_blocks} RTL blocks is more than a middle point holds")
    os.makedirs(args.out, exist_ok=True)
    start = time.time()

    # model figures
    indices = range(3) if args.points == "all" else (MIDDLE,)
    tasks = [(name, index, accuracy.SCALING, 50) for name in accuracy.CODES for index in indices]
    results = accuracy.run_points(tasks, args.jobs)
    problems = accuracy.report(results)
    print(f"{len(tasks)} model points in {time.time() - start:.0f} s with {args.jobs} jobs")

    # RTL blocks, each checked against ldpc_model
    middles = [r for r in results if r["snr_index"] == MIDDLE]
    tasks = [(args.out, name, args.rtl_blocks, result)
             for name, result in zip(accuracy.CODES, middles)]
    with multiprocessing.Pool(args.jobs) as pool:
        written = pool.map(write_code, tasks, chunksize=1)
    lines = []
    for name, (line, mismatches) in zip(accuracy.CODES, written):
        lines.append(line)
        if mismatches:
            problems.append(f"{name}: batch differs from ldpc_model.decode on RTL blocks "
                            f"{mismatches[:8]}")
    print(f"{len(lines)} codes of {args.rtl_blocks} RTL blocks, {time.time() - start:.0f} s")
    for problem in problems:
        print(f"FAIL {problem}")

    # The list is left unwritten after a failure, so that make runs the writer again.
    if problems:
        sys.exit(1)
    with open(os.path.join(args.out, "codes.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
