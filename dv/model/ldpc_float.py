#!/usr/bin/env python3
# =============================================================================
# ldpc_float.py : floating-point layered offset min-sum decoder
# =============================================================================
"""Decodes many blocks at once with the layer order, offset, iteration count
and early termination rule of the bit-true model, in real arithmetic.

APP arrays are blocks x columns x Z. The floating-point decoder takes LLRs
and the offset in LLR units, and neither saturates nor quantizes.
"""

import numpy as np

import ldpc_model as model


# =============================================================================
# Layer plan
# =============================================================================

def layer_plan(graph, z, layers):
    """Per layer, the flat APP index (column * Z + lane) of every edge and row.

    Row r of layer l reads lane (r + s) mod Z of each column of the layer, so
    entry [e, r] is the APP value that edge e brings to row r.
    """
    bm = model.base_graph(graph, model.lifting_sizes()[z])
    lanes = np.arange(z)
    plan = []
    for row in range(layers):
        columns = np.nonzero(bm[row] >= 0)[0]
        plan.append(np.array([column * z + (lanes + bm[row, column] % z) % z
                              for column in columns]))
    return plan


# =============================================================================
# Layered schedule with early termination
# =============================================================================

def layered(app, plan, iterations, early_term, update):
    """Runs layers 0 to m - 1 per iteration on every block.

    update(read, r_old) returns (written, r_new) for one layer, arrays of
    blocks x edges x Z. Returns (app, iterations run, parity of the last
    iteration), the last two per block.
    """
    blocks = app.shape[0]
    out = app.reshape(blocks, -1).copy()
    run = np.zeros(blocks, dtype=np.int64)
    parity = np.zeros(blocks, dtype=bool)

    # blocks still decoding, compacted when some stop early
    active = np.arange(blocks)
    work = out.copy()
    r_old = [np.zeros((blocks,) + index.shape, dtype=out.dtype) for index in plan]

    for iteration in range(iterations):
        clean = np.ones(len(active), dtype=bool)
        for layer, index in enumerate(plan):
            read = work[:, index]
            hard = read < 0
            clean &= ~np.logical_xor.reduce(hard, axis=1).any(axis=1)
            written, r_old[layer] = update(read, r_old[layer])
            clean &= ~((written < 0) != hard).any(axis=(1, 2))
            work[:, index] = written
        run[active] = iteration + 1
        parity[active] = clean

        if early_term and clean.any():
            out[active[clean]] = work[clean]
            keep = ~clean
            active = active[keep]
            work = work[keep]
            r_old = [r[keep] for r in r_old]
            if len(active) == 0:
                break

    out[active] = work
    return out.reshape(app.shape), run, parity


# =============================================================================
# Check node update
# =============================================================================

def min_sum(q, mag, offset):
    """R_new from Q and the magnitudes that the minima are taken over."""
    edges = q.shape[1]
    neg = q < 0
    first = np.argmin(mag, axis=1)[:, None, :]
    two = np.partition(mag, 1, axis=1)
    other = np.where(np.arange(edges)[None, :, None] == first, two[:, 1:2], two[:, 0:1])
    r_mag = np.maximum(other - offset, 0)
    sign = np.logical_xor.reduce(neg, axis=1, keepdims=True) ^ neg
    return np.where(sign, -r_mag, r_mag)


def decode(graph, z, layers, app, iterations, offset, early_term):
    """Floating-point decoder. app: blocks x columns x Z in LLR units,
    offset in LLR units."""
    plan = layer_plan(graph, z, layers)

    def update(read, r_old):
        q = read - r_old
        r_new = min_sum(q, np.abs(q), offset)
        return q + r_new, r_new

    return layered(np.asarray(app, dtype=np.float64), plan, iterations, early_term, update)
