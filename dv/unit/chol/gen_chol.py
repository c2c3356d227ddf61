#!/usr/bin/env python3
# =============================================================================
# gen_chol.py : stimulus and numpy expectations for tb_chol
# =============================================================================
"""Writes one stimulus file per test into the build folder.

Usage: gen_chol.py BUILD_DIR
"""

import os
import sys

import numpy as np

# =============================================================================
# Formats
# =============================================================================

DIM = 8
SAMPLE_FRAC = 11
GRAM_FRAC = 16
MF_FRAC = 16
RECIP_FRAC = 16
FACTOR_W = 24
FACTOR_FRAC = 12
SOL_W = 24
SOL_FRAC = 16
FLOOR_FRAC = 16
FLOOR_RESET = 0x100

# Relative backward error allowed for the fixed-point factorization: the
# reciprocal square root is good to 2^-17, L keeps 16 and G 20 fractional bits.
RHO = 2.0 ** -14
KAPPA_MAX = 2000.0
FLAG_DONT_CARE = 2

CONSTELLATIONS = [2, 4, 8, 16]  # levels per axis


# =============================================================================
# Helpers
# =============================================================================

def quant(x, frac, bits=32):
    v = np.round(np.asarray(x) * (1 << frac)).astype(np.int64)
    lim = 1 << (bits - 1)
    return np.clip(v, -lim, lim - 1)


def sat(v, bits):
    lim = 1 << (bits - 1)
    return int(max(-lim, min(lim - 1, v)))


def hexw(v, bits=32):
    return f"{int(v) & ((1 << bits) - 1):0{(bits + 3) // 4}x}"


def real_model(h):
    hr = np.block([[h.real, -h.imag], [h.imag, h.real]])
    return hr


def pivots_of(gp):
    """Pivots of the index-reversed Cholesky, highest level first, no failure."""
    a = gp[::-1, ::-1].astype(np.float64).copy()
    n = a.shape[0]
    piv = np.zeros(n)
    for k in range(n):
        piv[k] = a[k, k]
        if piv[k] <= 0:
            break
        col = a[k + 1:, k] / np.sqrt(piv[k])
        a[k + 1:, k + 1:] -= np.outer(col, col)
    return piv[::-1]  # index q in tree-level order


class Case:
    """One vector of one job, with its numpy expectations."""

    def __init__(self, rng, nt, gram_int, mf_int, perm, inv_sigma_int, floor_int):
        self.nt = nt
        n = 2 * nt
        self.perm = perm
        full_perm = list(perm) + list(range(n, DIM))
        self.perm_word = sum(p << (3 * i) for i, p in enumerate(full_perm))
        self.mf_int = mf_int
        gp = gram_int[np.ix_(perm, perm)].astype(np.float64) / (1 << GRAM_FRAC)
        mp = mf_int[perm].astype(np.float64) / (1 << MF_FRAC)
        inv_sigma = inv_sigma_int / (1 << RECIP_FRAC)
        floor = floor_int / (1 << FLOOR_FRAC)

        piv = pivots_of(gp)
        norm = np.linalg.norm(gp, 2)
        margin = 2.0 ** -11 * norm + 2.0 ** -8 * floor
        below = [q for q in range(n) if piv[q] < floor - margin]
        unclear = [q for q in range(n) if abs(piv[q] - floor) <= margin]
        if below:
            self.flag = 1
        elif unclear:
            self.flag = FLAG_DONT_CARE
        else:
            self.flag = 0
        self.min_pivot = float(np.min(piv[:n]))

        self.factor = np.zeros((DIM, DIM), dtype=np.int64)
        self.factor_tol = np.zeros((DIM, DIM), dtype=np.int64)
        self.sol = np.zeros(DIM, dtype=np.int64)
        self.sol_tol = np.zeros(DIM, dtype=np.int64)
        self.kappa = np.inf
        self.checked = False
        if self.flag != 1 and np.all(piv[:n] > 0):
            self.kappa = np.linalg.cond(gp)
            c = np.linalg.cholesky(gp[::-1, ::-1])
            lower = c[::-1, ::-1].T  # G_p = L' L, L lower triangular
            s = np.linalg.solve(gp, mp)
            if self.kappa <= KAPPA_MAX:
                self.checked = True
                err_l = RHO * self.kappa * np.sqrt(norm)
                err_s = RHO * self.kappa * np.linalg.norm(s) / (1.0 - RHO * self.kappa)
                for q in range(n):
                    for p in range(q + 1):
                        ref = lower[q, p] * inv_sigma * (1 << FACTOR_FRAC)
                        self.factor[q, p] = sat(int(np.round(ref)), FACTOR_W)
                        self.factor_tol[q, p] = 2 + int(np.ceil(err_l * inv_sigma * (1 << FACTOR_FRAC)))
                    ref = s[q] * (1 << SOL_FRAC)
                    self.sol[q] = sat(int(np.round(ref)), SOL_W)
                    self.sol_tol[q] = 2 + int(np.ceil(err_s * (1 << SOL_FRAC)))
        self.info = {
            "cell": int(rng.integers(0, 8)),
            "nt_m1": nt - 1,
            "bits_m1": int(rng.integers(0, 4)),
            "k": int(rng.integers(1, 33)),
            "clip": int(rng.integers(0, 128)),
            "tag": int(rng.integers(0, 1 << 16)),
            "out_base": int(rng.integers(0, 1024)),
            "out_size": int(rng.integers(0, 2048)),
            "out_offset": int(rng.integers(0, 1024)),
        }
        self.prior = [int(x) for x in rng.integers(0, 1 << 32, size=8, dtype=np.uint64)]
        self.flag_perm = 0


# =============================================================================
# Channels
# =============================================================================

def rayleigh(rng, nr, nt):
    return (rng.normal(0, np.sqrt(0.5), (nr, nt)) + 1j * rng.normal(0, np.sqrt(0.5), (nr, nt)))


def qam_symbols(rng, nt, levels):
    a = np.sqrt(3.0 / (2.0 * (levels ** 2 - 1)))
    i = rng.integers(0, levels, nt)
    q = rng.integers(0, levels, nt)
    return (2 * i - levels + 1) * a + 1j * (2 * q - levels + 1) * a


def gram_and_mf(rng, h, sigma2):
    nr, nt = h.shape
    hq = quant(h.real, SAMPLE_FRAC, 16) / (1 << SAMPLE_FRAC) + \
        1j * quant(h.imag, SAMPLE_FRAC, 16) / (1 << SAMPLE_FRAC)
    s = qam_symbols(rng, nt, CONSTELLATIONS[rng.integers(0, 4)])
    noise = rng.normal(0, np.sqrt(sigma2), nr) + 1j * rng.normal(0, np.sqrt(sigma2), nr)
    y = hq @ s + noise
    yq = quant(y.real, SAMPLE_FRAC, 16) / (1 << SAMPLE_FRAC) + \
        1j * quant(y.imag, SAMPLE_FRAC, 16) / (1 << SAMPLE_FRAC)
    hr = real_model(hq)
    yr = np.concatenate([yq.real, yq.imag])
    g = hr.T @ hr
    g = (g + g.T) / 2
    gram = np.zeros((DIM, DIM), dtype=np.int64)
    gram[:2 * nt, :2 * nt] = quant(g, GRAM_FRAC)
    mf = np.zeros(DIM, dtype=np.int64)
    mf[:2 * nt] = quant(hr.T @ yr, MF_FRAC)
    return gram, mf


def random_perm(rng, nt):
    return [int(x) for x in rng.permutation(2 * nt)]


# =============================================================================
# Tests
# =============================================================================

class Test:
    def __init__(self, name, floor, ready_pct, valid_pct, job_pct):
        self.name = name
        self.floor = floor
        self.ready_pct = ready_pct
        self.valid_pct = valid_pct
        self.job_pct = job_pct
        self.jobs = []  # (gram, inv_sigma, [cases])

    def add_job(self, gram, inv_sigma, cases):
        self.jobs.append((gram, inv_sigma, cases))

    def write(self, folder):
        cases = [c for _, _, js in self.jobs for c in js]
        path = os.path.join(folder, f"chol_{self.name}.txt")
        with open(path, "w") as fh:
            fh.write(f"{hexw(self.floor)} {self.ready_pct} {self.valid_pct} {self.job_pct} "
                     f"{len(self.jobs)} {len(cases)}\n")
            for gram, inv_sigma, _ in self.jobs:
                fh.write(hexw(inv_sigma) + " " +
                         " ".join(hexw(gram[i, j]) for i in range(DIM) for j in range(DIM)) + "\n")
            index = 0
            for _, _, js in self.jobs:
                for k, c in enumerate(js):
                    last = int(k == len(js) - 1)
                    info = c.info
                    fields = [hexw(info["cell"], 4), hexw(info["nt_m1"], 4), hexw(info["bits_m1"], 4),
                              hexw(info["k"], 8), hexw(info["clip"], 8), hexw(index & 0xff, 8),
                              hexw(info["tag"], 16), hexw(info["out_base"], 12),
                              hexw(info["out_size"], 12), hexw(info["out_offset"], 12), str(last),
                              str(c.flag_perm), hexw(c.perm_word, 24)]
                    fields += [hexw(x) for x in c.mf_int]
                    fields += [hexw(x) for x in c.prior]
                    fields.append(str(c.flag))
                    fields.append(str(int(c.checked)))
                    for q in range(DIM):
                        for p in range(q + 1):
                            fields += [hexw(c.factor[q, p]), str(int(c.factor_tol[q, p]))]
                    for q in range(DIM):
                        fields += [hexw(c.sol[q]), str(int(c.sol_tol[q]))]
                    fh.write(" ".join(fields) + "\n")
                    index += 1
        checked = sum(c.checked for c in cases)
        flags = [c.flag for c in cases]
        kappas = [c.kappa for c in cases if c.checked]
        print(f"{self.name}: {len(self.jobs)} jobs, {len(cases)} vectors, {checked} numeric, "
              f"flag 0/1/any = {flags.count(0)}/{flags.count(1)}/{flags.count(FLAG_DONT_CARE)}, "
              f"max kappa {max(kappas) if kappas else 0:.1f}")


def inv_sigma_of(sigma2):
    return int(round((1.0 / np.sqrt(sigma2)) * (1 << RECIP_FRAC)))


SIGMA2 = [0.005, 0.05, 0.3, 1.0, 4.0]


def well_job(rng, test, nt=None, nr=None, vectors=None, floor=FLOOR_RESET):
    """Random Rayleigh job whose Gram matrix is numerically checkable."""
    while True:
        t = nt or int(rng.integers(1, 5))
        r = nr or int(rng.integers(t, 17))
        sigma2 = SIGMA2[rng.integers(0, len(SIGMA2))]
        h = rayleigh(rng, r, t)
        gram, mf = gram_and_mf(rng, h, sigma2)
        gp = gram[:2 * t, :2 * t] / (1 << GRAM_FRAC)
        if np.linalg.cond(gp) <= KAPPA_MAX and np.min(np.linalg.eigvalsh(gp)) > 0:
            break
    inv_sigma = inv_sigma_of(sigma2)
    count = vectors or int(rng.integers(1, 7))
    cases = []
    for _ in range(count):
        _, mf = gram_and_mf(rng, h, sigma2)
        cases.append(Case(rng, t, gram, mf, random_perm(rng, t), inv_sigma, floor))
    test.add_job(gram, inv_sigma, cases)


def build(folder):
    rng = np.random.default_rng(20240611)
    tests = []

    # random channels, every Nt and Nr, downstream always ready
    t = Test("rayleigh", FLOOR_RESET, 100, 100, 100)
    for nt in range(1, 5):
        for nr in range(nt, 17):
            well_job(rng, t, nt=nt, nr=nr, vectors=int(rng.integers(1, 4)))
    tests.append(t)

    # ill-conditioned but regular: nearly collinear columns, reset floor
    t = Test("illcond", FLOOR_RESET, 100, 100, 100)
    while len(t.jobs) < 40:
        nt = int(rng.integers(2, 5))
        nr = int(rng.integers(nt, 17))
        h = rayleigh(rng, nr, nt)
        a, b = rng.choice(nt, 2, replace=False)
        eps = 10.0 ** -rng.uniform(0.5, 1.6)
        h[:, b] = h[:, a] + eps * rayleigh(rng, nr, 1)[:, 0]
        sigma2 = SIGMA2[rng.integers(0, len(SIGMA2))]
        gram, _ = gram_and_mf(rng, h, sigma2)
        gp = gram[:2 * nt, :2 * nt] / (1 << GRAM_FRAC)
        if not (100.0 <= np.linalg.cond(gp) <= KAPPA_MAX):
            continue
        cases = []
        for _ in range(int(rng.integers(1, 4))):
            _, mf = gram_and_mf(rng, h, sigma2)
            cases.append(Case(rng, nt, gram, mf, random_perm(rng, nt), inv_sigma_of(sigma2),
                              FLOOR_RESET))
        t.add_job(gram, inv_sigma_of(sigma2), cases)
    tests.append(t)

    # rank-deficient: two equal columns, or fewer receive ports than layers
    floor = int(0.25 * (1 << FLOOR_FRAC))
    t = Test("rankdef", floor, 100, 100, 100)
    for k in range(40):
        nt = int(rng.integers(2, 5))
        if k % 2 == 0:
            nr = int(rng.integers(nt, 17))
            h = rayleigh(rng, nr, nt)
            a, b = rng.choice(nt, 2, replace=False)
            h[:, b] = h[:, a]
        else:
            h = rayleigh(rng, int(rng.integers(1, nt)), nt)
        sigma2 = SIGMA2[rng.integers(0, len(SIGMA2))]
        gram, _ = gram_and_mf(rng, h, sigma2)
        cases = []
        for _ in range(int(rng.integers(1, 4))):
            _, mf = gram_and_mf(rng, h, sigma2)
            cases.append(Case(rng, nt, gram, mf, random_perm(rng, nt), inv_sigma_of(sigma2), floor))
        t.add_job(gram, inv_sigma_of(sigma2), cases)
    tests.append(t)

    # pivots on both sides of several floors
    for name, floor_value in (("floor_low", 0.5), ("floor_mid", 2.0), ("floor_high", 6.0)):
        floor = int(floor_value * (1 << FLOOR_FRAC))
        t = Test(name, floor, 100, 100, 100)
        for _ in range(40):
            well_job(rng, t, floor=floor)
        tests.append(t)

    # random backpressure, gaps on both inputs, flagged permutations
    t = Test("backpressure", FLOOR_RESET, 45, 70, 60)
    for _ in range(40):
        well_job(rng, t)
    for _, _, cases in t.jobs[::5]:
        cases[0].flag_perm = 1
        cases[0].flag = FLAG_DONT_CARE
    tests.append(t)

    # initiation interval over back-to-back vectors and job switches
    t = Test("interval", FLOOR_RESET, 100, 100, 100)
    while sum(len(c) for _, _, c in t.jobs) < 96:
        well_job(rng, t, vectors=int(rng.integers(1, 5)))
    tests.append(t)

    # a job switch at every vector, back to back, every Nt in turn
    t = Test("switch", FLOOR_RESET, 100, 100, 100)
    for k in range(64):
        well_job(rng, t, nt=k % 4 + 1, vectors=1)
    tests.append(t)

    # random stalls from the output side only, inputs always offered
    t = Test("stalls", FLOOR_RESET, 35, 100, 100)
    for _ in range(40):
        well_job(rng, t)
    tests.append(t)

    os.makedirs(folder, exist_ok=True)
    for t in tests:
        t.write(folder)
    with open(os.path.join(folder, "chol_tests.txt"), "w") as fh:
        for t in tests:
            fh.write(t.name + "\n")


if __name__ == "__main__":
    build(sys.argv[1] if len(sys.argv) > 1 else ".")
