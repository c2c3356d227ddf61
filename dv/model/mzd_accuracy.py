#!/usr/bin/env python3
# =============================================================================
# mzd_accuracy.py : accuracy figures from dumped output records
# =============================================================================

import argparse
import os
import sys

import numpy as np

BER_RATIO = 1.1
SIGN_AGREEMENT = 0.995
SIGN_MAGNITUDE = 1.0
MAP_AGREEMENT = 0.99


def read_records(path):
    records = []
    beats = []
    with open(path) as f:
        for line in f:
            last, value = line.split()
            beats.append(int(value, 16).to_bytes(16, "little"))
            if int(last):
                records.append(b"".join(beats))
                beats = []
    return records


def record_llrs(rec):
    b = (rec[5] & 3) + 1
    nt = ((rec[5] >> 2) & 3) + 1
    nbits = 2 * nt * b
    codes = np.array([int.from_bytes(rec[8 + k:9 + k], "little", signed=True)
                      for k in range(nbits)])
    return codes


def hard(values):
    return (np.asarray(values) < 0).astype(int)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", required=True)
    parser.add_argument("--dir", required=True)
    parser.add_argument("--cell", type=int, default=1)
    parser.add_argument("--records", help="record dump, default rtl_c<cell>.hex")
    args = parser.parse_args()

    rec_path = args.records or os.path.join(args.dir, "rtl_c%d.hex" % args.cell)
    records = read_records(rec_path)
    model = np.loadtxt(os.path.join(args.dir, "exp_c%d_llr.txt" % args.cell), ndmin=2)
    with open(os.path.join(args.dir, "info_c%d.txt" % args.cell)) as f:
        info = [line.split() for line in f if line.strip()]
    if len(records) != len(info) or len(model) != len(info):
        sys.exit("record count %d, model %d, stimulus %d differ" %
                 (len(records), len(model), len(info)))

    # per-vector data
    snr = np.array([float(row[0]) for row in info])
    tx = [np.array([int(ch) for ch in row[1]]) for row in info]
    rtl = [record_llrs(rec) / 4.0 for rec in records]
    ref = [model[i, 1:1 + int(model[i, 0])] for i in range(len(info))]
    ok = True

    # hard-decision bit errors per SNR
    for level in sorted(set(snr)):
        pick = np.flatnonzero(snr == level)
        bits = sum(len(tx[i]) for i in pick)
        err_rtl = sum(int(np.sum(hard(rtl[i]) != tx[i])) for i in pick)
        err_model = sum(int(np.sum(hard(ref[i]) != tx[i])) for i in pick)
        passed = err_rtl <= BER_RATIO * err_model
        ok &= passed
        print("SNR %5.1f dB: %4d vectors, %6d bits, bit errors block %5d model %5d  %s" %
              (level, len(pick), bits, err_rtl, err_model, "ok" if passed else "FAIL"))

    # sign agreement on confident bits
    model_all = np.concatenate(ref)
    rtl_all = np.concatenate(rtl)
    confident = np.abs(model_all) > SIGN_MAGNITUDE
    agree = np.sign(rtl_all[confident]) == np.sign(model_all[confident])
    fraction = float(np.mean(agree)) if agree.size else 0.0
    passed = fraction >= SIGN_AGREEMENT
    ok &= passed
    print("LLR sign agreement where |model| > %.1f: %.4f of %d bits (%d vectors)  %s" %
          (SIGN_MAGNITUDE, fraction, int(np.sum(confident)), len(info), "ok" if passed else "FAIL"))

    # exhaustive max-log MAP at QPSK
    if len(info[0]) > 2:
        map_llr = [np.array([float(v) for v in row[2:]]) for row in info]
        same = np.concatenate([hard(rtl[i]) == hard(map_llr[i]) for i in range(len(info))])
        fraction = float(np.mean(same))
        passed = fraction >= MAP_AGREEMENT
        ok &= passed
        print("hard decisions equal to max-log MAP: %.4f of %d bits (%d vectors)  %s" %
              (fraction, same.size, len(info), "ok" if passed else "FAIL"))

    print("PASS %s" % args.case if ok else "FAIL %s: accuracy target missed" % args.case)
    sys.exit(0 if ok else 1)


if __name__ == "__main__":
    main()
