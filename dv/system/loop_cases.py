#!/usr/bin/env python3
# =============================================================================
# loop_cases.py : closed-loop stimulus and the composed models
# =============================================================================

import argparse
import os
import sys
from multiprocessing import Pool

import numpy as np
from py3gpp import nrCRCEncode

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))
import ldpc_model as lm  # noqa: E402
import loop_glue as glue  # noqa: E402
import mzd_cases as cases  # noqa: E402
import mzd_model as mm  # noqa: E402

# =============================================================================
# Set-up of the loop
# =============================================================================

SETUP = {
    "seed":         4242,
    "snr_db":       14.0,
    "blocks":       80,
    "tile_vectors": 5,
    "nr":           4,
    "list_size":    16,
    "clip":         mm.CLIP_RESET,
    "graph":        2,
    "z":            32,
    "layers":       8,
    "fillers":      16,
    "e":            480,
    "iterations":   8,
    "early":        1,
    "crc":          3,
    "offset":       2,
}

CRC_NAMES = {1: "24A", 2: "24B", 3: "16"}
PASS2_TAG = 0x8000
PASS2_FLAGS = 3


def derived(setup):
    kb = lm.GRAPH[setup["graph"]]["kb"]
    out = dict(setup)
    out["k_info"] = kb * setup["z"] - setup["fillers"]
    out["ncb"] = (66 if setup["graph"] == 1 else 50) * setup["z"]
    out["block_vectors"] = setup["e"] // glue.VECTOR_BITS
    assert setup["e"] % glue.VECTOR_BITS == 0
    assert out["block_vectors"] % setup["tile_vectors"] == 0

    # rv 0 walks no further than the columns of the decoded layers
    assert setup["e"] + setup["fillers"] <= (kb + setup["layers"] - 2) * setup["z"]
    return out


def descriptor(setup):
    """Descriptor beat with a zero tag, which the testbench fills in."""
    fields = [(16, setup["graph"] - 1), (19, 1), (20, setup["early"]), (21, setup["crc"]),
              (24, setup["iterations"]), (32, setup["z"]), (48, setup["layers"]),
              (64, setup["fillers"]), (80, setup["ncb"]), (96, 0), (128, setup["e"])]
    value = 0
    for lsb, field in fields:
        value |= int(field) << lsb
    return value


# =============================================================================
# Composed models: detector model, glue, bit-true decoder model
# =============================================================================

def decode_block(setup, llrs):
    """Decoder model on the channel LLRs of one block, as the decoder returns it."""
    graph, z, fillers, ncb = (setup[k] for k in ("graph", "z", "fillers", "ncb"))
    ch = lm.combine(graph, z, fillers, ncb, 0, llrs)
    app = lm.app_words(graph, z, fillers, ch)
    app, run, clean = lm.decode(graph, z, setup["layers"], app, setup["iterations"],
                                setup["offset"], setup["early"])
    hard = lm.hard_bits(app, z, setup["k_info"])
    crc_ok = int(lm.crc_remainder(hard, setup["crc"]) == 0)
    soft = np.array(lm.soft_llrs(graph, z, fillers, ncb, 0, setup["e"], app, ch), dtype=np.int64)
    return {"hard": hard, "soft": soft, "iterations": run, "parity": int(clean), "crc_ok": crc_ok}


def detect_block(setup, tiles, priors=None, perms=None):
    """Detector model on every vector of a block: codes, float LLRs, permutations."""
    codes, llrs, out_perms, status = [], [], [], []
    vector = 0
    for h_q, sigma2_q, y_q in tiles:
        for y in y_q:
            prior = None if priors is None else priors[vector]
            perm = None if perms is None else perms[vector]
            res = mm.detect(h_q, y, sigma2_q, glue.BITS_AXIS, setup["list_size"], False,
                            setup["clip"], prior, perm)
            codes.append(res.code)
            llrs.append(res.llr)
            out_perms.append(res.perm)
            status.append(res.status)
            vector += 1
    return (np.array(codes, dtype=np.int64), np.array(llrs), out_perms, np.array(status))


def channel_llrs(codes):
    return glue.deinterleave(glue.from_vectors(codes))


def priors_of(soft):
    return glue.to_vectors(glue.interleave(soft))


# =============================================================================
# One block: bits, channel, both passes of the models
# =============================================================================

def symbol(bits):
    levels = mm.pam_levels(glue.BITS_AXIS)
    b = glue.BITS_AXIS
    return levels[mm.bits_to_level(bits[:b])] + 1j * levels[mm.bits_to_level(bits[b:])]


def make_block(args):
    setup, block = args
    rng = np.random.default_rng([setup["seed"], block])
    graph, z, fillers = setup["graph"], setup["z"], setup["fillers"]
    width = lm.CRC_POLYS[setup["crc"]][1]
    info = nrCRCEncode(rng.integers(0, 2, setup["k_info"] - width),
                       CRC_NAMES[setup["crc"]]).reshape(-1).astype(np.int64)
    codeword = lm.encode(graph, z, np.concatenate([info, np.zeros(fillers, dtype=np.int64)]))
    assert lm.syndrome_ok(graph, z, codeword)
    e_bits = glue.select_bits(codeword, graph, z, fillers, setup["ncb"], 0, setup["e"])
    tx = glue.to_vectors(glue.interleave(e_bits))

    # Tiles that the model flags PIVOT at the reset floor are redrawn, as for
    # the accuracy figures of the detector.
    sigma2 = mm.sigma2_from_snr(setup["snr_db"])
    tiles, stimulus, redrawn = [], [], 0
    count = setup["tile_vectors"]
    for first in range(0, setup["block_vectors"], count):
        while True:
            h = mm.rayleigh(rng, setup["nr"], glue.LAYERS)
            h_re, h_im, h_q, sigma2_code, sigma2_q = cases.quantized_tile_inputs(h, sigma2)
            y_codes, y_q = [], []
            for vector in range(first, first + count):
                s = np.array([symbol(tx[vector][t * glue.QM:(t + 1) * glue.QM])
                              for t in range(glue.LAYERS)])
                y_re, y_im = mm.quantize_sample(mm.receive(rng, h_q, s, sigma2))
                y_codes.append((y_re, y_im))
                y_q.append(mm.dequantize_sample(y_re, y_im))
            flagged = any(mm.detect(h_q, y, sigma2_q, glue.BITS_AXIS, 1).status for y in y_q)
            if not flagged:
                break
            redrawn += 1
        tiles.append((h_q, sigma2_q, y_q))
        stimulus.append((h_re, h_im, sigma2_code, y_codes))

    # pass 1, decode, priors, pass 2 with the saved order, decode
    codes1, llr1, perms1, status1 = detect_block(setup, tiles)
    result1 = decode_block(setup, channel_llrs(codes1))
    priors = priors_of(result1["soft"])
    codes2, llr2, _, status2 = detect_block(setup, tiles, priors, perms1)
    result2 = decode_block(setup, channel_llrs(codes2))
    return {"info": info, "tx": tx, "stimulus": stimulus, "tiles": tiles, "redrawn": redrawn,
            "pass": [{"codes": codes1, "llr": llr1, "perms": perms1, "status": status1,
                      "decoded": result1},
                     {"codes": codes2, "llr": llr2, "perms": perms1, "status": status2,
                      "decoded": result2, "priors": priors}]}


def run_blocks(setup, jobs):
    work = [(setup, block) for block in range(setup["blocks"])]
    if jobs <= 1:
        return [make_block(item) for item in work]
    with Pool(jobs) as pool:
        return pool.map(make_block, work, chunksize=1)


# =============================================================================
# Files for the testbench
# =============================================================================

def write_case(out, setup, blocks):
    os.makedirs(out, exist_ok=True)
    with open(os.path.join(out, "loop_cfg.txt"), "w") as handle:
        handle.write("%d %d %d %d %d %d %d %064x\n" % (
            setup["blocks"], setup["block_vectors"], setup["tile_vectors"], setup["e"],
            setup["k_info"], setup["clip"], setup["list_size"], descriptor(setup)))

    # pass 2 marks the beat of each prior record, which the testbench fills in
    with open(os.path.join(out, "det_pass1.hex"), "w") as pass1, \
            open(os.path.join(out, "det_pass2.hex"), "w") as pass2:
        tile = 0
        for block, data in enumerate(blocks):
            for h_re, h_im, sigma2_code, y_codes in data["stimulus"]:
                count = len(y_codes)
                header = cases.header_packet(h_re, h_im, count, 0, 0, tile, sigma2_code)
                for index, beat in enumerate(header):
                    pass1.write("%d %064x\n" % (int(index == len(header) - 1), beat))
                header = cases.header_packet(h_re, h_im, count, PASS2_FLAGS, 1, PASS2_TAG | tile,
                                             sigma2_code)
                for index, beat in enumerate(header):
                    pass2.write("%d 0 %d %064x\n" % (block, int(index == len(header) - 1), beat))
                for y_re, y_im in y_codes:
                    (beat,) = cases.vector_packet(y_re, y_im, 0, 0, [])
                    pass1.write("1 %064x\n" % beat)
                    pass2.write("%d 0 0 %064x\n" % (block, beat))
                    pass2.write("%d 1 1 %064x\n" % (block, 0))
                tile += 1


def save_models(out, setup, blocks):
    """The stimulus and both passes of the composed models, for the scorer."""
    keep = {"setup_keys": np.array(sorted(setup)),
            "setup_values": np.array([setup[k] for k in sorted(setup)], dtype=float)}
    keep["info"] = np.array([b["info"] for b in blocks])
    keep["tx"] = np.array([b["tx"] for b in blocks])
    keep["h"] = np.array([[t[0] for t in b["tiles"]] for b in blocks])
    keep["sigma2"] = np.array([[t[1] for t in b["tiles"]] for b in blocks])
    keep["y"] = np.array([[t[2] for t in b["tiles"]] for b in blocks])
    for index in range(2):
        name = "pass%d_" % (index + 1)
        keep[name + "codes"] = np.array([b["pass"][index]["codes"] for b in blocks])
        keep[name + "llr"] = np.array([b["pass"][index]["llr"] for b in blocks])
        keep[name + "perms"] = np.array([b["pass"][index]["perms"] for b in blocks])
        keep[name + "status"] = np.array([b["pass"][index]["status"] for b in blocks])
        for field in ("hard", "soft", "iterations", "parity", "crc_ok"):
            keep[name + field] = np.array([b["pass"][index]["decoded"][field] for b in blocks])
    np.savez_compressed(os.path.join(out, "models.npz"), **keep)


def load_setup(models):
    return {k: int(v) if float(v).is_integer() else float(v)
            for k, v in zip(models["setup_keys"], models["setup_values"])}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("MZD_JOBS", "2")))
    parser.add_argument("--blocks", type=int)
    parser.add_argument("--snr", type=float)
    args = parser.parse_args()
    setup = dict(SETUP)
    if args.blocks:
        setup["blocks"] = args.blocks
    if args.snr is not None:
        setup["snr_db"] = args.snr
    setup = derived(setup)

    # the glue against the rate matching of py3gpp, on the first block's code
    probe = lm.encode(setup["graph"], setup["z"],
                      np.concatenate([np.ones(setup["k_info"], dtype=np.int64),
                                      np.zeros(setup["fillers"], dtype=np.int64)]))
    if not glue.check_against_py3gpp(probe, setup["graph"], setup["z"], setup["fillers"],
                                     setup["e"]):
        sys.exit("FAIL loop: bit selection and interleaving differ from py3gpp")

    blocks = run_blocks(setup, args.jobs)
    write_case(args.out, setup, blocks)
    save_models(args.out, setup, blocks)
    redrawn = sum(b["redrawn"] for b in blocks)
    print("loop: %d blocks of %d vectors written to %s, %d tiles redrawn for a pivot" %
          (setup["blocks"], setup["block_vectors"], args.out, redrawn))


if __name__ == "__main__":
    main()
