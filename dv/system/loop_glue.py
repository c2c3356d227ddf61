# =============================================================================
# loop_glue.py : code block to detector bits and back
# =============================================================================

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
import ldpc_model as lm  # noqa: E402

# =============================================================================
# Loop constants
# =============================================================================

BITS_AXIS = 3
QM = 2 * BITS_AXIS
LAYERS = 4
VECTOR_BITS = QM * LAYERS


# =============================================================================
# Bit selection and interleaving
# =============================================================================

def select_bits(codeword, graph, z, fillers, ncb, rv, e):
    """e_k: codeword bit of buffer position p + 2Z, in the decoder's walk."""
    positions = np.asarray(lm.walk(graph, z, fillers, ncb, rv, e))
    return np.asarray(codeword)[positions + 2 * z]


def interleave(values, qm=QM):
    """f_(i + j Qm) = e_(i E/Qm + j), 3GPP TS 38.212 section 5.4.2.2."""
    values = np.asarray(values)
    return values.reshape(qm, len(values) // qm).T.reshape(-1)


def deinterleave(values, qm=QM):
    values = np.asarray(values)
    return values.reshape(len(values) // qm, qm).T.reshape(-1)


def to_vectors(values):
    """f_n is bit n mod 24 of vector n / 24 in the detector's bit order."""
    return np.asarray(values).reshape(-1, VECTOR_BITS)


def from_vectors(rows):
    return np.asarray(rows).reshape(-1)


# =============================================================================
# Self check against the rate matching of py3gpp
# =============================================================================

def check_against_py3gpp(codeword, graph, z, fillers, e):
    """rv 0 and E within Ncb - F, where py3gpp's walk and ours agree."""
    from py3gpp.nrRateMatchLDPC import nrRateMatchLDPC
    k = lm.GRAPH[graph]["kb"] * z
    coded = np.asarray(codeword[2 * z:], dtype=int).copy()
    coded[k - fillers - 2 * z:k - 2 * z] = -1
    theirs = nrRateMatchLDPC(coded.reshape(-1, 1), e, 0, "64QAM", 1)
    ncb = len(coded)
    ours = interleave(select_bits(codeword, graph, z, fillers, ncb, 0, e))
    return np.array_equal(np.asarray(theirs, dtype=int), ours.astype(int))
