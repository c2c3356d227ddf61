# =============================================================================
# tree_model.py : exact integer model of the K-best search
# =============================================================================
"""Bit-exact model of mzd_tree, written from the datapath description.

Every value is a Python integer. Shifts of negative numbers floor, as the
arithmetic shifts of the RTL do.
"""

DIM_MAX = 8
K_LIMIT = 32
BITS_MAX = 32

FACTOR_W = 24
SOL_W = 24
COST_W = 24
LLR_W = 8

RES_FRAC = 14
PROD_SHIFT = 12 + 16 - RES_FRAC
BIAS_LIMIT = 1 << (18 + RES_FRAC)
MAG_SHIFT = RES_FRAC - 8
MAG_W = 17
SQUARE_SHIFT = 2 * 8 - 6
PRIOR_SHIFT = 5
COST_MAX = (1 << COST_W) - 1

# round(2^16 * sqrt(3 / (2 (P^2 - 1)))) for P = 2, 4, 8, 16
AMP = [46341, 20724, 10112, 5026]


def round_shift(value, shift):
    """Round half up, then drop `shift` bits."""
    return (value + (1 << (shift - 1))) >> shift


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


# -----------------------------------------------------------------------------
# Coefficients
# -----------------------------------------------------------------------------

def coefficients(vec):
    """Return (coef[q][p], offset[q]) in units of 2^-14 for every level."""
    bits = vec["bits_m1"] + 1
    nt = vec["nt_m1"] + 1
    amp = AMP[vec["bits_m1"]]
    coef = [[0] * DIM_MAX for _ in range(DIM_MAX)]
    offset = [0] * DIM_MAX
    for q in range(DIM_MAX):
        if q >= 2 * nt:
            continue
        bias = 0
        for p in range(q + 1):
            fac = vec["factor"][q][p]
            coef[q][p] = round_shift(fac * amp, PROD_SHIFT)
            bias += round_shift(fac * vec["sol"][p], PROD_SHIFT)
        bias = max(-BIAS_LIMIT, min(BIAS_LIMIT, bias))
        total = sum(coef[q][: q + 1])
        offset[q] = total - (total << bits) - bias
    return coef, offset


# -----------------------------------------------------------------------------
# Prior term
# -----------------------------------------------------------------------------

def axis_priors(vec, level):
    """The b prior bytes of the axis searched at tree level `level`."""
    bits = vec["bits_m1"] + 1
    nt = vec["nt_m1"] + 1
    dim = (vec["perm"] >> (3 * level)) & 7
    axis_q = dim >= nt
    layer = ((dim - nt) & 7) if axis_q else dim
    base = (layer * 2 * bits + (bits if axis_q else 0)) & 63
    return [vec["prior"][(base + j) & 31] for j in range(bits)]


def prior_cost(llrs, bits, index):
    """2 * sum of |L_A| over bits that disagree with sign(L_A), cost units."""
    levels = 1 << bits
    mirror = (levels - 1 - index) & (levels - 1)
    label = mirror ^ (mirror >> 1)
    cost = 0
    for j, llr in enumerate(llrs):
        bit = (label >> (bits - 1 - j)) & 1
        if (llr > 0 and bit == 1) or (llr < 0 and bit == 0):
            cost += abs(llr) << PRIOR_SHIFT
    return cost


# -----------------------------------------------------------------------------
# Branch metric
# -----------------------------------------------------------------------------

def increment(residual):
    """Squared residual in cost units, None when it saturates the cost."""
    magnitude = (abs(residual) + (1 << (MAG_SHIFT - 1))) >> MAG_SHIFT
    if magnitude >= 1 << MAG_W:
        return None
    return (magnitude * magnitude) >> SQUARE_SHIFT


def search(vec, k_max):
    """K-best list: [(cost, levels)] ascending, at most min(K, P^(2Nt)) long."""
    bits = vec["bits_m1"] + 1
    nt = vec["nt_m1"] + 1
    k = min(max(vec["k"], 1), k_max)
    coef, offset = coefficients(vec)
    paths = [(0, [0] * DIM_MAX)]
    for q in range(DIM_MAX):
        if q >= 2 * nt:
            continue
        llrs = axis_priors(vec, q)
        children = []
        for cost, levels in paths:
            partial = sum(2 * coef[q][p] * levels[p] for p in range(q))
            for index in range(1 << bits):
                residual = partial + 2 * coef[q][q] * index + offset[q]
                step = increment(residual)
                total = cost + (step or 0) + prior_cost(llrs, bits, index)
                if step is None or total > COST_MAX:
                    total = COST_MAX
                child = list(levels)
                child[q] = index
                children.append((total, child))
        # stable: equal costs keep enumeration order
        children.sort(key=lambda entry: entry[0])
        paths = children[:k]
    return paths


# -----------------------------------------------------------------------------
# Packed formats
# -----------------------------------------------------------------------------

def pack(fields):
    """Concatenate (value, width) pairs, first pair most significant."""
    word = 0
    for value, width in fields:
        word = (word << width) | (value & ((1 << width) - 1))
    return word


def info_fields(vec):
    return [
        (vec["cell"], 3), (vec["nt_m1"], 2), (vec["bits_m1"], 2), (vec["k"], 6),
        (vec["clip"], 8), (vec["index"], 8), (vec["tag"], 16), (vec["out_base"], 10),
        (vec["out_size"], 11), (vec["out_offset"], 10), (vec["last"], 1),
    ]


def array_field(values, width):
    """Packed array [n-1:0][width-1:0] with element 0 least significant."""
    return (pack([(v, width) for v in reversed(values)]), width * len(values))


def pass_fields(vec):
    return info_fields(vec) + [
        (vec["pivot"], 1), (vec["perm_flag"], 1), (vec["perm"], 24),
        array_field(vec["prior"], LLR_W),
    ]


def pack_chol_vec(vec):
    factor = [vec["factor"][q][p] for q in range(DIM_MAX) for p in range(DIM_MAX)]
    return pack(pass_fields(vec) + [
        array_field(factor, FACTOR_W), array_field(vec["sol"], SOL_W)])


CHOL_VEC_W = 77 + 2 + 24 + 256 + 64 * 24 + 8 * 24
TREE_VEC_W = 77 + 2 + 24 + 256 + 6 + K_LIMIT * (COST_W + 32)


def pack_tree_vec(vec, paths):
    cands = []
    for i in range(K_LIMIT):
        if i < len(paths):
            cost, levels = paths[i]
            cands.append(pack([(cost, COST_W)] + [(v, 4) for v in reversed(levels)]))
        else:
            cands.append(0)
    return pack(pass_fields(vec) + [(len(paths), 6), array_field(cands, COST_W + 32)])
