#!/usr/bin/env python3
# =============================================================================
# ldpc_batch.py : bit-true LDPC decoder over many blocks at once
# =============================================================================
"""The arithmetic of ldpc_model.decode on arrays of blocks x columns x Z.

Used for block error statistics, where the per-block model is too slow. Its
results are compared with ldpc_model.decode on every block that the RTL
runs and on a sample of the others.
"""

import numpy as np

import ldpc_float
import ldpc_model as model


def decode(graph, z, layers, app, iterations, offset, early_term):
    """Bit-true decoder. app: blocks x columns x Z integer APP values,
    offset in steps of 0.25 (the OFFSET register)."""
    plan = ldpc_float.layer_plan(graph, z, layers)

    def update(read, r_old):
        q = model.sat(read - r_old, model.APP_MAX)
        r_new = ldpc_float.min_sum(q, np.minimum(np.abs(q), model.MAG_MAX), offset)
        return model.sat(q + r_new, model.APP_MAX), r_new

    # 16 bits hold every sum before saturation
    app = np.asarray(app, dtype=np.int16)
    return ldpc_float.layered(app, plan, iterations, early_term, update)
