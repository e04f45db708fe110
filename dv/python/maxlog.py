"""Double-precision exhaustive max-log detector."""

import itertools

import numpy as np
from py3gpp import nrSymbolModulate

MOD_NAMES = ["QPSK", "16QAM", "64QAM", "256QAM"]


def constellation(mod):
    """Unit-energy points of every label (b0 in the MSB) and their bits, from the TS 38.211 mapper."""
    q = 2 * (mod + 1)
    bits = np.array([[(label >> (q - 1 - b)) & 1 for b in range(q)] for label in range(1 << q)])
    points = nrSymbolModulate(bits.reshape(-1), MOD_NAMES[mod].lower())
    return points, bits


def detect(h, y, n0, mod, la=None, chunk=256):
    """LLRs of every layer and bit, positive favouring 0.

    h is [RE, NR, NT], y is [RE, NR], n0 a scalar or [RE]. la (natural units, positive favouring 0) is
    [RE, NT*q] or None. The metric is |y - H s|^2 / N0 - sum_k x_k la_k / 2 with x_k = 1 - 2 b_k,
    evaluated over all M^NT vectors.
    """
    nre, _, nt = h.shape
    points, bits = constellation(mod)
    q = bits.shape[1]
    m = len(points)
    combos = np.array(list(itertools.product(range(m), repeat=nt)))
    vectors = points[combos]
    vec_bits = bits[combos].reshape(len(combos), nt * q)
    n0 = np.broadcast_to(np.asarray(n0, dtype=np.float64), (nre,))
    llr = np.zeros((nre, nt * q))

    for start in range(0, nre, chunk):
        stop = min(start + chunk, nre)
        hs = np.einsum("erl,vl->evr", h[start:stop], vectors)
        metric = np.sum(np.abs(y[start:stop, None, :] - hs) ** 2, axis=2) / n0[start:stop, None]
        if la is not None:
            signs = 1 - 2 * vec_bits
            metric = metric - 0.5 * la[start:stop].astype(np.float64) @ signs.T
        for k in range(nt * q):
            one = vec_bits[:, k] == 1
            llr[start:stop, k] = metric[:, one].min(axis=1) - metric[:, ~one].min(axis=1)
    return llr
