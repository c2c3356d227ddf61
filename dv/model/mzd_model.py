# =============================================================================
# mzd_model.py : floating-point reference model of the detector
# =============================================================================

import itertools

import numpy as np

# =============================================================================
# Formats
# =============================================================================

SAMPLE_FRAC = 11
SIGMA2_FRAC = 16
LLR_FRAC = 2
PIVOT_FLOOR_RESET = 0x100
CLIP_RESET = 12
PERM_ENTRIES = 8

STATUS_PIVOT = 1
STATUS_PERM = 2

# r error that the ordering tolerance allows for, in r units
ORDER_TOL_R = 2.0 ** -12

# Seeds of the named stimulus sets. Change one only together with its expected
# figures, because the accuracy results are quoted per seed.
SEEDS = {
    "smoke_qpsk": 1001,
    "smoke_qpsk_small": 1004,
    "smoke_qpsk_short": 1005,
    "corner_cases": 1003,
    "worked_example": 1002,
    "accuracy_16qam": 2016,
    "accuracy_64qam": 2064,
    "accuracy_qpsk": 2004,
    "accuracy_16qam_seed2120": 2120,
    "accuracy_16qam_seed2126": 2126,
    "accuracy_64qam_seed2164": 2164,
    "llr_saturated": 1006,
    "flush_drain": 1007,
    "unit_checks": 3001,
}


def quantize_sample(x):
    """Complex array to the 16-bit I/Q grid (11 fractional bits), saturating."""
    scale = 1 << SAMPLE_FRAC
    re = np.clip(np.round(np.real(x) * scale), -32768, 32767)
    im = np.clip(np.round(np.imag(x) * scale), -32768, 32767)
    return re.astype(np.int64), im.astype(np.int64)


def dequantize_sample(re, im):
    return (np.asarray(re) + 1j * np.asarray(im)) / (1 << SAMPLE_FRAC)


def quantize_sigma2(sigma2):
    return int(min(max(round(sigma2 * (1 << SIGMA2_FRAC)), 0), (1 << 32) - 1))


# =============================================================================
# Constellation
# =============================================================================

def gray(x):
    return x ^ (x >> 1)


def pam_step(b):
    p = 1 << b
    return np.sqrt(3.0 / (2.0 * (p * p - 1)))


def pam_levels(b):
    p = 1 << b
    return (2 * np.arange(p) - p + 1) * pam_step(b)


def level_bits(b):
    """Bits of level i, MSB first, as an array [P, b]."""
    p = 1 << b
    out = np.zeros((p, b), dtype=np.int64)
    for i in range(p):
        label = gray(p - 1 - i)
        for j in range(b):
            out[i, j] = (label >> (b - 1 - j)) & 1
    return out


def bits_to_level(bits):
    """Inverse of level_bits for one axis."""
    b = len(bits)
    label = 0
    for bit in bits:
        label = (label << 1) | int(bit)
    p = 1 << b
    for i in range(p):
        if gray(p - 1 - i) == label:
            return i
    raise ValueError("bad label")


def dim_bits(d, nt, b):
    """Output bit indices carried by real dimension d."""
    layer = d % nt
    first = layer * 2 * b + (0 if d < nt else b)
    return list(range(first, first + b))


# =============================================================================
# Real-valued model
# =============================================================================

def real_channel(h):
    return np.block([[h.real, -h.imag], [h.imag, h.real]])


def real_vector(y):
    return np.concatenate([y.real, y.imag])


def mmse_output(h, y, sigma2):
    hr = real_channel(h)
    gram = hr.T @ hr
    mf = hr.T @ real_vector(y)
    a = np.linalg.inv(gram + 2.0 * sigma2 * np.eye(gram.shape[0]))
    return a @ mf


def reliabilities(r, b):
    lv = pam_levels(b)
    rel = np.zeros(len(r))
    for d, value in enumerate(r):
        dist = (value - lv) ** 2
        order = np.argsort(dist, kind="stable")
        rel[d] = dist[order[1]] - dist[order[0]]
    return rel


def stable_rank(values):
    """Indices by value descending, ties to the lowest index."""
    return sorted(range(len(values)), key=lambda i: (-values[i], i))


def mmse_order(rel, nt, complex_mode):
    if complex_mode:
        layer_rel = [min(rel[t], rel[nt + t]) for t in range(nt)]
        perm = []
        for t in stable_rank(layer_rel):
            perm += [t, nt + t]
    else:
        perm = stable_rank(list(rel))
    return perm + list(range(2 * nt, PERM_ENTRIES))


def order_keys(rel, nt, complex_mode):
    if complex_mode:
        return [min(rel[t], rel[nt + t]) for t in range(nt)]
    return list(rel)


def order_margin(rel, nt, complex_mode):
    """Smallest gap between neighbours in the ranking (inf if one entry)."""
    ranked = sorted(order_keys(rel, nt, complex_mode), reverse=True)
    gaps = [ranked[i] - ranked[i + 1] for i in range(len(ranked) - 1)]
    return min(gaps) if gaps else np.inf


def order_tolerance(b):
    """Reliabilities this close may rank either way: rho moves 4a per unit of r."""
    return 4.0 * pam_step(b) * ORDER_TOL_R


def allowed_orders(rel, nt, b, complex_mode):
    """Every permutation the block may return, the stable order first.

    A ranking is allowed when no key ranks below another that is larger by
    more than the tolerance. Only runs of neighbours within the tolerance are
    permuted, and the pairwise rule then trims runs wider than it.
    """
    tol = order_tolerance(b)
    keys = order_keys(rel, nt, complex_mode)
    ranked = stable_rank(keys)
    runs = [[ranked[0]]]
    for prev, item in zip(ranked, ranked[1:]):
        if keys[prev] - keys[item] <= tol:
            runs[-1].append(item)
        else:
            runs.append([item])
    rankings = [[]]
    for run in runs:
        rankings = [done + list(tail) for done in rankings
                    for tail in itertools.permutations(run)]
    orders = []
    for ranking in rankings:
        if any(keys[ranking[i]] + tol < keys[ranking[j]]
               for i in range(len(ranking)) for j in range(i + 1, len(ranking))):
            continue
        perm = []
        for entry in ranking:
            perm += [entry, nt + entry] if complex_mode else [entry]
        orders.append(perm + list(range(2 * nt, PERM_ENTRIES)))
    return orders


def perm_pack(perm):
    word = 0
    for i, entry in enumerate(perm):
        word |= (entry & 7) << (3 * i)
    return word


def perm_unpack(word):
    return [(word >> (3 * i)) & 7 for i in range(PERM_ENTRIES)]


def perm_valid(perm, nt):
    n = 2 * nt
    if sorted(perm[:n]) != list(range(n)):
        return False
    return all(perm[i] == i for i in range(n, PERM_ENTRIES))


# =============================================================================
# Permuted Gram and index-reversed Cholesky
# =============================================================================

def reversed_cholesky(gp):
    """L lower triangular with gp = L' L. Returns L and the pivots l_qq^2."""
    n = gp.shape[0]
    factor = np.zeros((n, n))
    pivots = np.zeros(n)
    for q in range(n - 1, -1, -1):
        pivot = gp[q, q] - np.sum(factor[q + 1:, q] ** 2)
        pivots[q] = pivot
        if pivot <= 0.0:
            return factor, pivots
        factor[q, q] = np.sqrt(pivot)
        for p in range(q):
            acc = gp[q, p] - np.dot(factor[q + 1:, q], factor[q + 1:, p])
            factor[q, p] = acc / factor[q, q]
    return factor, pivots


def unconstrained(factor, mp):
    """Solve L' z = mp (back substitution), then L s = z (forward)."""
    n = len(mp)
    z = np.zeros(n)
    for i in range(n - 1, -1, -1):
        z[i] = (mp[i] - np.dot(factor[i + 1:, i], z[i + 1:])) / factor[i, i]
    s = np.zeros(n)
    for i in range(n):
        s[i] = (z[i] - np.dot(factor[i, :i], s[:i])) / factor[i, i]
    return s


# =============================================================================
# K-best search
# =============================================================================

def prior_penalty(bits, prior_llr):
    """2 |L_A| summed over bits that disagree with the sign of their prior."""
    cost = 0.0
    for bit, la in zip(bits, prior_llr):
        if (la > 0 and bit == 1) or (la < 0 and bit == 0):
            cost += 2.0 * abs(la)
    return cost


def kbest(factor, shat, sigma, perm, prior, nt, b, k):
    """Returns the final list [(cost, levels per tree level)] and the prune margin."""
    n = 2 * nt
    lv = pam_levels(b)
    lbits = level_bits(b)
    paths = [(0.0, [])]
    margin = np.inf
    for q in range(n):
        bit_index = dim_bits(perm[q], nt, b)
        la = [prior[i] for i in bit_index]
        children = []
        for cost, levels in paths:
            partial = sum(factor[q, p] * (lv[levels[p]] - shat[p]) for p in range(q))
            for i in range(len(lv)):
                term = (factor[q, q] * (lv[i] - shat[q]) + partial) / sigma
                children.append((cost + term * term + prior_penalty(lbits[i], la), levels + [i]))
        children.sort(key=lambda c: c[0])
        if len(children) > k:
            gap = children[k][0] - children[k - 1][0]
            margin = min(margin, gap - 0.002 * children[k - 1][0])
        paths = children[:k]
    return paths, margin


def candidate_bits(levels, perm, nt, b):
    lbits = level_bits(b)
    bits = np.zeros(2 * nt * b, dtype=np.int64)
    for q, i in enumerate(levels):
        bits[dim_bits(perm[q], nt, b)] = lbits[i]
    return bits


# =============================================================================
# LLRs
# =============================================================================

def round_half_away(x):
    return np.sign(x) * np.floor(np.abs(x) + 0.5)


def list_llrs(cands, perm, prior, prior_int, nt, b, clip):
    """Float extrinsic LLRs and their 8-bit codes from a sorted final list."""
    nbits = 2 * nt * b
    bits = [candidate_bits(levels, perm, nt, b) for _, levels in cands]
    best_cost = cands[0][0]
    llr = np.zeros(nbits)
    code = np.zeros(nbits, dtype=np.int64)
    for k in range(nbits):
        sgn = 1 if bits[0][k] == 0 else -1
        counter = next((j for j in range(1, len(cands)) if bits[j][k] != bits[0][k]), None)
        if counter is None:
            llr[k] = sgn * clip / (1 << LLR_FRAC)
            code[k] = sgn * clip
            continue
        half = (cands[counter][0] - best_cost) / 2.0
        llr[k] = sgn * half - prior[k]
        quarters = round_half_away(half * (1 << LLR_FRAC))
        if half > 0.0 and quarters == 0:
            quarters = 1
        value = sgn * quarters - prior_int[k]
        code[k] = int(np.clip(value, -128, 127))
    return llr, code


# =============================================================================
# Detector
# =============================================================================

class Result:
    def __init__(self):
        self.perm = None
        self.status = 0
        self.llr = None
        self.code = None
        self.r = None
        self.rel = None
        self.factor = None
        self.shat = None
        self.cands = None
        self.order_margin = np.inf
        self.prune_margin = np.inf
        self.pivot_margin = np.inf


def detect(h, y, sigma2, b, k, complex_mode=False, clip=CLIP_RESET, prior_int=None,
           saved_perm=None, pivot_floor=PIVOT_FLOOR_RESET):
    """One vector. h is Nr x Nt complex, prior_int one LLR code per output bit."""
    nt = h.shape[1]
    nbits = 2 * nt * b
    n = 2 * nt
    res = Result()
    if prior_int is None:
        prior_int = np.zeros(nbits, dtype=np.int64)
    prior_int = np.asarray(prior_int, dtype=np.int64)
    prior = prior_int / float(1 << LLR_FRAC)

    # ordering
    if saved_perm is not None:
        res.perm = list(saved_perm)
        if not perm_valid(res.perm, nt):
            res.status = STATUS_PERM
            res.llr = np.zeros(nbits)
            res.code = np.zeros(nbits, dtype=np.int64)
            return res
    else:
        res.r = mmse_output(h, y, sigma2)
        rel = reliabilities(res.r, b)
        res.rel = rel
        res.perm = mmse_order(rel, nt, complex_mode)
        res.order_margin = order_margin(rel, nt, complex_mode)

    # permuted Gram and factor
    hr = real_channel(h)
    gram = hr.T @ hr
    mf = hr.T @ real_vector(y)
    idx = res.perm[:n]
    gp = gram[np.ix_(idx, idx)]
    mp = mf[idx]
    res.factor, pivots = reversed_cholesky(gp)
    floor = pivot_floor / float(1 << SIGMA2_FRAC)
    res.pivot_margin = float(np.min(np.abs(pivots - floor) / max(floor, 1e-12)))
    if np.any(pivots < floor):
        res.status = STATUS_PIVOT
        res.llr = np.zeros(nbits)
        res.code = np.zeros(nbits, dtype=np.int64)
        return res

    # search and LLRs
    res.shat = unconstrained(res.factor, mp)
    res.cands, res.prune_margin = kbest(res.factor, res.shat, np.sqrt(sigma2), res.perm,
                                        prior, nt, b, k)
    res.llr, res.code = list_llrs(res.cands, res.perm, prior, prior_int, nt, b, clip)
    return res


def record_beats(nt, b):
    return (8 + 2 * nt * b + 15) // 16


def record_bytes(res, index, tag, nt, b):
    nbeats = record_beats(nt, b)
    data = bytearray(16 * nbeats)
    word = perm_pack(res.perm)
    data[0:3] = word.to_bytes(3, "little")
    data[3] = res.status
    data[4] = index & 0xFF
    data[5] = (b - 1) | ((nt - 1) << 2)
    data[6:8] = (tag & 0xFFFF).to_bytes(2, "little")
    for k, code in enumerate(res.code):
        data[8 + k] = int(code) & 0xFF
    return bytes(data)


# =============================================================================
# Exhaustive max-log MAP
# =============================================================================

def map_llrs(h, y, sigma2, b, prior_int=None):
    """Max-log MAP extrinsic LLRs over every real vector."""
    nt = h.shape[1]
    n = 2 * nt
    nbits = n * b
    prior = np.zeros(nbits) if prior_int is None else np.asarray(prior_int) / 4.0
    lv = pam_levels(b)
    lbits = level_bits(b)
    p = len(lv)
    hr = real_channel(h)
    yr = real_vector(y)
    best = {0: np.full(nbits, np.inf), 1: np.full(nbits, np.inf)}
    for flat in range(p ** n):
        levels = [(flat // p ** d) % p for d in range(n)]
        s = lv[levels]
        bits = np.zeros(nbits, dtype=np.int64)
        for d in range(n):
            bits[dim_bits(d, nt, b)] = lbits[levels[d]]
        cost = np.sum((yr - hr @ s) ** 2) / sigma2 + prior_penalty(bits, prior)
        for k in range(nbits):
            side = best[int(bits[k])]
            side[k] = min(side[k], cost)
    return (best[1] - best[0]) / 2.0 - prior


# =============================================================================
# Channel
# =============================================================================

def sigma2_from_snr(snr_db):
    """SNR is Es/N0 per receive antenna, Es = 1 and N0 = 2 sigma^2."""
    return 1.0 / (2.0 * 10.0 ** (snr_db / 10.0))


def rayleigh(rng, nr, nt):
    return (rng.standard_normal((nr, nt)) + 1j * rng.standard_normal((nr, nt))) * np.sqrt(0.5)


def random_symbols(rng, nt, b):
    """Random bits and the complex symbols that carry them."""
    lv = pam_levels(b)
    bits = rng.integers(0, 2, size=2 * nt * b)
    s = np.zeros(nt, dtype=complex)
    for t in range(nt):
        base = t * 2 * b
        re = lv[bits_to_level(bits[base:base + b])]
        im = lv[bits_to_level(bits[base + b:base + 2 * b])]
        s[t] = re + 1j * im
    return bits, s


def receive(rng, h, s, sigma2):
    nr = h.shape[0]
    noise = (rng.standard_normal(nr) + 1j * rng.standard_normal(nr)) * np.sqrt(sigma2)
    return h @ s + noise


# =============================================================================
# Self checks
# =============================================================================

def self_check():
    rng = np.random.default_rng(SEEDS["unit_checks"])

    # constellation
    for b in range(1, 5):
        lv = pam_levels(b)
        assert abs(2 * np.mean(lv ** 2) - 1.0) < 1e-12
        lb = level_bits(b)
        assert all(lb[i][0] == (0 if lv[i] > 0 else 1) for i in range(len(lv)))
        for i in range(len(lv) - 1):
            assert np.sum(lb[i] != lb[i + 1]) == 1

    # index-reversed Cholesky against numpy.linalg
    for trial in range(200):
        nt = 1 + trial % 4
        h = rayleigh(rng, 4 + trial % 13, nt)
        hr = real_channel(h)
        gram = hr.T @ hr
        perm = list(rng.permutation(2 * nt))
        gp = gram[np.ix_(perm, perm)]
        factor, pivots = reversed_cholesky(gp)
        rev = np.eye(2 * nt)[::-1]
        ref = rev @ np.linalg.cholesky(rev @ gp @ rev).T @ rev
        assert np.allclose(factor, ref, atol=1e-10)
        assert np.allclose(np.tril(factor), factor)
        assert np.allclose(factor.T @ factor, gp, atol=1e-10)
        assert np.allclose(pivots, np.diag(factor) ** 2)
        mp = rng.standard_normal(2 * nt)
        assert np.allclose(unconstrained(factor, mp), np.linalg.solve(gp, mp), atol=1e-8)

    # K-best with a full list equals exhaustive max-log MAP at 4x4 QPSK
    for trial in range(20):
        h = rayleigh(rng, 4, 4)
        sigma2 = sigma2_from_snr(4.0 + trial)
        _, s = random_symbols(rng, 4, 1)
        y = receive(rng, h, s, sigma2)
        prior_int = rng.integers(-40, 41, size=8) if trial % 2 else None
        res = detect(h, y, sigma2, 1, 256, complex_mode=bool(trial % 3), clip=127,
                     prior_int=prior_int)
        assert len(res.cands) == 256
        ref = map_llrs(h, y, sigma2, 1, prior_int)
        assert np.allclose(res.llr, ref, atol=1e-8), (res.llr, ref)

    # final list size, ascending and distinct
    h = rayleigh(rng, 4, 2)
    _, s = random_symbols(rng, 2, 2)
    y = receive(rng, h, s, 0.05)
    for k in (1, 5, 16, 32):
        res = detect(h, y, 0.05, 2, k)
        assert len(res.cands) == min(k, 16 ** 2)
        costs = [c for c, _ in res.cands]
        assert costs == sorted(costs)
        assert len({tuple(lv) for _, lv in res.cands}) == len(res.cands)

    # tie rule of the ordering
    assert stable_rank([1.0, 2.0, 2.0, 0.5]) == [1, 2, 0, 3]
    assert mmse_order([0.3, 0.3, 0.3, 0.3], 2, False) == [0, 1, 2, 3, 4, 5, 6, 7]
    assert mmse_order([0.1, 0.5, 0.4, 0.5], 2, True) == [1, 3, 0, 2, 4, 5, 6, 7]

    # orders allowed within the tolerance
    tol = order_tolerance(4)
    assert allowed_orders([0.01, 0.005, 0.002, 0.0], 2, 4, False) == [[0, 1, 2, 3, 4, 5, 6, 7]]
    near = allowed_orders([0.01, 0.01 - tol / 2, 0.002, 0.0], 2, 4, False)
    assert near == [[0, 1, 2, 3, 4, 5, 6, 7], [1, 0, 2, 3, 4, 5, 6, 7]]
    chain = allowed_orders([0.01, 0.01 - 0.6 * tol, 0.01 - 1.2 * tol, 0.0], 2, 4, False)
    assert len(chain) == 3 and [2, 1, 0, 3, 4, 5, 6, 7] not in chain
    assert allowed_orders([0.01, 0.01 - tol / 4, 0.02, 0.03], 2, 4, True) == [
        [0, 2, 1, 3, 4, 5, 6, 7], [1, 3, 0, 2, 4, 5, 6, 7]]

    # saved permutation validity
    assert perm_valid([1, 0, 3, 2, 4, 5, 6, 7], 2)
    assert not perm_valid([4, 1, 2, 3, 0, 5, 6, 7], 2)
    assert not perm_valid([0, 0, 2, 3, 4, 5, 6, 7], 2)
    assert perm_unpack(perm_pack([2, 6, 0, 4, 1, 5, 3, 7])) == [2, 6, 0, 4, 1, 5, 3, 7]

    # rounding is half away from zero
    assert round_half_away(2.5) == 3 and round_half_away(-2.5) == -3

    # a cost difference below 0.25 gives one LSB, signed as the best bit, and a tie 0
    for diff, code in ((0.0, 0), (0.2, -1), (0.3, -1)):
        _, codes = list_llrs([(1.0, [0, 0]), (1.0 + diff, [0, 1])], list(range(8)), np.zeros(2),
                             np.zeros(2, dtype=np.int64), 1, 1, CLIP_RESET)
        assert list(codes) == [-CLIP_RESET, code], (diff, codes)
    print("mzd_model self check passed")


if __name__ == "__main__":
    self_check()
