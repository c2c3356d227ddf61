#!/usr/bin/env python3
# =============================================================================
# loop_score.py : closed-loop figures and checks from the simulation dumps
# =============================================================================

import argparse
import math
import os
import sys
from multiprocessing import Pool

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))
import ldpc_model as lm  # noqa: E402
import loop_cases as loop  # noqa: E402
import loop_glue as glue  # noqa: E402
import mzd_model as mm  # noqa: E402

# detector targets of "Manzini-MIMO Detector: Datapath", section 2.4
BER_RATIO = 1.1
SIGN_AGREEMENT = 0.995
SIGN_MAGNITUDE = 1.0

# decoded errors of pass 2: the detector's ratio plus one whole block
BLOCK_ALLOWANCE = 1

# =============================================================================
# Dumps of the testbench
# =============================================================================


def read_records(path, blocks, vectors):
    """Perm, status and LLR codes of every record, per pass."""
    perms = np.zeros((2, blocks * vectors), dtype=np.int64)
    status = np.zeros((2, blocks * vectors), dtype=np.int64)
    codes = np.zeros((2, blocks * vectors, glue.VECTOR_BITS), dtype=np.int64)
    seen = np.zeros((2, blocks * vectors), dtype=bool)
    with open(path) as handle:
        for line in handle:
            pass_number, vector, value = line.split()
            index = int(pass_number) - 1
            raw = int(value, 16).to_bytes(32, "little")
            perms[index, int(vector)] = int.from_bytes(raw[0:3], "little")
            status[index, int(vector)] = raw[3]
            codes[index, int(vector)] = np.frombuffer(raw[8:8 + glue.VECTOR_BITS], dtype=np.int8)
            seen[index, int(vector)] = True
    if not seen.all():
        sys.exit("FAIL loop: %d detector records missing from the dump" % int(np.sum(~seen)))
    shape = (2, blocks, vectors)
    return perms.reshape(shape), status.reshape(shape), codes.reshape(shape + (-1,))


def read_decoder_in(path):
    packets = {}
    with open(path) as handle:
        for line in handle:
            pass_number, block, value = line.split()
            packets.setdefault((int(pass_number), int(block)), []).append(int(value, 16))
    return packets


def read_decoder_out(path):
    """Output beats split per block by the tag of each status beat."""
    packets = {}
    current = None
    with open(path) as handle:
        for line in handle:
            dest, last, value = line.split()
            beat = (int(dest), int(last), int(value, 16))
            if current is None:
                tag = beat[2] & 0xFFFF
                current = packets.setdefault((2 if tag & loop.PASS2_TAG else 1, tag & 0x7FFF), [])
                ends = 0
            current.append(beat)
            if beat[1]:
                ends += 1
                if ends == 2:
                    current = None
    return packets


def read_priors(path):
    priors = {}
    with open(path) as handle:
        for line in handle:
            vector, value = line.split()
            priors[int(vector)] = int(value, 16)
    return priors


# =============================================================================
# Expected beats
# =============================================================================


def decoder_input(setup, tag, llrs):
    return [loop.descriptor(setup) | tag] + lm.llr_beats(llrs)


def decoder_output(setup, tag, result):
    beats = [(0, 0, lm.status_beat(tag, result["iterations"], result["parity"],
                                    result["crc_ok"], 0, 0, setup["k_info"]))]
    hard = lm.bit_beats(result["hard"])
    beats += [(0, int(i == len(hard) - 1), b) for i, b in enumerate(hard)]
    soft = lm.llr_beats(result["soft"])
    beats += [(1, int(i == len(soft) - 1), b) for i, b in enumerate(soft)]
    return beats


def prior_beat(perm, priors):
    value = perm
    for n, code in enumerate(priors):
        value |= (int(code) & 0xFF) << (24 + 8 * n)
    return value


def detect_pass2(args):
    setup, tiles, priors, perms = args
    return loop.detect_block(setup, tiles, priors, perms)[1]


# =============================================================================
# Scoring
# =============================================================================


def hard(values):
    return (np.asarray(values) < 0).astype(np.int64)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("MZD_JOBS", "2")))
    args = parser.parse_args()

    models = np.load(os.path.join(args.dir, "models.npz"))
    setup = loop.load_setup(models)
    blocks, vectors = setup["blocks"], setup["block_vectors"]
    perms, status, codes = read_records(os.path.join(args.dir, "rtl_records.txt"), blocks,
                                        vectors)
    dec_in = read_decoder_in(os.path.join(args.dir, "rtl_decoder_in.txt"))
    dec_out = read_decoder_out(os.path.join(args.dir, "rtl_decoder_out.txt"))
    sent_priors = read_priors(os.path.join(args.dir, "rtl_priors.txt"))
    info = models["info"]
    tx = models["tx"]
    problems = []

    # decoder model on the RTL detector's own LLRs, and the testbench glue
    rtl = {1: [], 2: []}
    glue_errors = 0
    decoder_errors = 0
    for pass_number in (1, 2):
        for block in range(blocks):
            tag = block | (loop.PASS2_TAG if pass_number == 2 else 0)
            llrs = loop.channel_llrs(codes[pass_number - 1, block])
            if dec_in.get((pass_number, block)) != decoder_input(setup, tag, llrs):
                glue_errors += 1
                problems.append("pass %d block %d: decoder input differs from the glue" %
                                (pass_number, block))
            result = loop.decode_block(setup, llrs)
            seen = dec_out.get((pass_number, block))
            if seen != decoder_output(setup, tag, result):
                decoder_errors += 1
                problems.append("pass %d block %d: decoder output differs from the decoder model" %
                                (pass_number, block))
                if seen is not None and seen[0] != decoder_output(setup, tag, result)[0]:
                    problems.append("  status %x, model %x" %
                                    (seen[0][2], decoder_output(setup, tag, result)[0][2]))
            got = np.zeros(setup["k_info"], dtype=np.int64)
            if seen is not None:
                words = [b[2] for b in seen if b[0] == 0][1:]
                bits = [(words[n // 256] >> (n % 256)) & 1 for n in range(setup["k_info"])]
                got = np.array(bits, dtype=np.int64)
                soft = [((b[2] >> (8 * lane)) & 0xFF) for b in seen if b[0] == 1
                        for lane in range(32)][:setup["e"]]
                result["rtl_soft"] = np.array([v - 256 if v > 127 else v for v in soft])
            result["rtl_hard"] = got
            rtl[pass_number].append(result)

    # pass 2 priors sent by the testbench against the glue
    for block in range(blocks):
        priors = glue.to_vectors(glue.interleave(rtl[1][block].get("rtl_soft",
                                                                  np.zeros(setup["e"]))))
        for vector in range(vectors):
            number = block * vectors + vector
            if sent_priors.get(number) != prior_beat(int(perms[0, block, vector]), priors[vector]):
                glue_errors += 1
                problems.append("vector %d: prior record differs from the glue" % number)
                break

    # detector accuracy of each pass against the model on the same inputs
    tiles = []
    for block in range(blocks):
        tiles.append([(models["h"][block][t], float(models["sigma2"][block][t]),
                       list(models["y"][block][t])) for t in range(models["h"].shape[1])])
    work = []
    for block in range(blocks):
        priors = glue.to_vectors(glue.interleave(rtl[1][block].get("rtl_soft",
                                                                  np.zeros(setup["e"]))))
        saved = [mm.perm_unpack(int(word)) for word in perms[0, block]]
        work.append((setup, tiles[block], priors, saved))
    with Pool(max(1, args.jobs)) as pool:
        same_input = pool.map(detect_pass2, work, chunksize=1)
    model_llr = {1: models["pass1_llr"], 2: np.array(same_input)}
    detector_ok = True
    for pass_number in (1, 2):
        reference = model_llr[pass_number].reshape(-1)
        block_codes = codes[pass_number - 1].reshape(-1) / 4.0
        bits = tx.reshape(-1)
        err_rtl = int(np.sum(hard(block_codes) != bits))
        err_model = int(np.sum(hard(reference) != bits))
        confident = np.abs(reference) > SIGN_MAGNITUDE
        agree = float(np.mean(np.sign(block_codes[confident]) == np.sign(reference[confident])))
        ok = err_rtl <= BER_RATIO * err_model and agree >= SIGN_AGREEMENT
        detector_ok &= ok
        print("FIGURE loop detector pass %d: hard-decision bit errors block %d model %d of %d, "
              "sign agreement %.4f of %d bits  %s" % (pass_number, err_rtl, err_model, bits.size,
                                                        agree, int(np.sum(confident)),
                                                        "ok" if ok else "FAIL"))
    if not detector_ok:
        problems.append("the detector misses its accuracy target on the loop's own inputs")

    # block and bit errors after decoding
    figures = {}
    for pass_number in (1, 2):
        name = "pass%d_hard" % pass_number
        model_bits = np.sum(models[name] != info, axis=1)
        rtl_bits = np.array([np.sum(r["rtl_hard"] != info[b]) for b, r in
                             enumerate(rtl[pass_number])])
        figures[("model", pass_number)] = (int(np.sum(model_bits > 0)), int(np.sum(model_bits)))
        figures[("rtl", pass_number)] = (int(np.sum(rtl_bits > 0)), int(np.sum(rtl_bits)))
    total_bits = blocks * setup["k_info"]
    for who in ("model", "rtl"):
        for pass_number in (1, 2):
            block_errors, bit_errors = figures[(who, pass_number)]
            print("FIGURE loop %s pass %d: block errors %d of %d, bit errors %d of %d" %
                  (who, pass_number, block_errors, blocks, bit_errors, total_bits))

    # the loop's gain in the models, and pass 2 of the RTL against the models
    model1, model2 = figures[("model", 1)], figures[("model", 2)]
    rtl1, rtl2 = figures[("rtl", 1)], figures[("rtl", 2)]
    if not model2[0] < model1[0]:
        problems.append("the models show no gain: pass 2 has %d block errors, pass 1 %d" %
                        (model2[0], model1[0]))
    if not rtl2[0] < rtl1[0]:
        problems.append("the RTL shows no gain: pass 2 has %d block errors, pass 1 %d" %
                        (rtl2[0], rtl1[0]))
    block_limit = math.floor(BER_RATIO * model2[0]) + BLOCK_ALLOWANCE
    bit_limit = math.floor(BER_RATIO * model2[1]) + BLOCK_ALLOWANCE * setup["k_info"]
    print("FIGURE loop rtl pass 2 against the models: block errors %d, limit %d; bit errors %d, "
          "limit %d" % (rtl2[0], block_limit, rtl2[1], bit_limit))
    if rtl2[0] > block_limit or rtl2[1] > bit_limit:
        problems.append("pass 2 of the RTL is outside its tolerance against the models")
    print("decoder blocks equal to the decoder model: %d of %d" %
          (2 * blocks - decoder_errors, 2 * blocks))
    print("glue mismatches of the testbench: %d" % glue_errors)

    for line in problems[:20]:
        print("ERROR " + line)
    if problems:
        print("FAIL loop: %d problems" % len(problems))
        sys.exit(1)
    print("PASS loop")


if __name__ == "__main__":
    main()
