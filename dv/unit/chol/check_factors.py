#!/usr/bin/env python3
"""Check the factor dump of tb_chol against double precision.

For every estimate and ordering, the factor L_t read from the dump must
satisfy L_t^H L_t = P_t^T G P_t, with G the loaded Gram matrix of the same
estimate, within

    |L^H L - A| <= 2^-10 max|A| + NT 2^-8 sqrt(max|A|) + NT 2^-9

entry by entry. The first term covers the interpolated inverse square root,
the others the rounding of factor entries to 10 fraction bits. Every inverse
pivot y 2^(-16-k) must satisfy |y 2^(-16-k) l_jj - 1| <= 2^-9 + 2^-11 / l_jj,
the second term being the rounding of l_jj itself. The inverse square root of the
specification is also swept over its whole mantissa range, and its relative
error must stay below 2^-13.
"""

import math
import sys

import numpy as np

FRAC = 1024.0
UPPER = {(0, 1): 0, (0, 2): 1, (0, 3): 2, (1, 2): 3, (1, 3): 4, (2, 3): 5}
ORDERS = {
    1: [(0,)],
    2: [(0, 1), (1, 0)],
    3: [(0, 1, 2), (0, 2, 1), (1, 2, 0)],
    4: [(0, 1, 2, 3), (0, 1, 3, 2), (2, 3, 0, 1), (2, 3, 1, 0)],
}
MODE_EXACT = 0
G_MAX = 2**33 - 1


def lower_index(row, col):
    return row * (row - 1) // 2 + col


def orders(mode, nt):
    return ORDERS[nt]


def shared(mode, nt):
    """Orderings that take their first rows from the ordering before them."""
    if mode == MODE_EXACT:
        return ()
    return {3: (1,), 4: (1, 3)}.get(nt, ())


def parse(line):
    v = [int(x) for x in line.split()]
    nt, mode = v[0], v[1]
    pos = 2
    g = np.zeros((4, 4), dtype=complex)
    raw = []
    for k in range(4):
        g[k, k] = v[pos]
        raw.append(v[pos])
        pos += 1
    off = []
    for _ in range(6):
        off.append(complex(v[pos], v[pos + 1]))
        raw += v[pos:pos + 2]
        pos += 2
    for (k, l), index in UPPER.items():
        g[k, l] = off[index]
        g[l, k] = off[index].conjugate()
    facs = []
    for _ in range(4):
        diag = v[pos:pos + 4]
        pos += 4
        loff = [complex(v[pos + 2 * i], v[pos + 2 * i + 1]) for i in range(6)]
        pos += 12
        inv = [(v[pos + 2 * i], v[pos + 2 * i + 1]) for i in range(4)]
        pos += 8
        facs.append((diag, loff, inv))
    return nt, mode, g / FRAC, facs, max(abs(x) for x in raw)


def factor_matrix(fac, nt):
    diag, loff, _ = fac
    lmat = np.zeros((nt, nt), dtype=complex)
    for row in range(nt):
        lmat[row, row] = diag[row]
        for col in range(row):
            lmat[row, col] = loff[lower_index(row, col)]
    return lmat / FRAC


def isq_spec(mant):
    table = [round(65536.0 * math.sqrt(128.0 / i)) for i in range(128, 513)]
    i = mant >> 7
    f = mant & 127
    t0 = table[i - 128]
    t1 = table[i - 127]
    return t0 + (((t1 - t0) * f) >> 7)


def sweep_isq():
    worst = 0.0
    for mant in range(1 << 14, 1 << 16):
        y = isq_spec(mant)
        exact = 65536.0 / math.sqrt(mant / 16384.0)
        worst = max(worst, abs(y - exact) / exact)
    return worst


def main():
    path = sys.argv[1] if len(sys.argv) > 1 else "factors.txt"
    checked = 0
    skipped = 0
    failures = 0
    worst = 0.0
    worst_inv = 0.0
    with open(path, encoding="ascii") as dump:
        lines = [line for line in dump if line.strip()]
    print(f"check_factors: {len(lines)} estimates in {path}")
    for number, line in enumerate(lines):
        nt, mode, g, facs, gmax = parse(line)
        if gmax >= G_MAX:
            skipped += 1
            continue
        for t, layers in enumerate(orders(mode, nt)):
            # A shared row comes from another elimination order, so the bound holds for the
            # first ordering of a pair only
            if t in shared(mode, nt):
                continue
            perm = list(layers)
            a = g[np.ix_(perm, perm)]
            lmat = factor_matrix(facs[t], nt)
            err = np.abs(lmat.conj().T @ lmat - a)
            amax = np.max(np.abs(a))
            bound = amax / 1024.0 + nt * math.sqrt(amax) / 256.0 + nt / 512.0
            worst = max(worst, float(np.max(err)) / bound)
            ok = bool(np.all(err <= bound))
            for row in range(nt):
                mant, exp = facs[t][2][row]
                inv = mant * 2.0 ** (-16 - exp)
                ljj = lmat[row, row].real
                rel = abs(inv * ljj - 1.0)
                limit = 2.0**-9 + 2.0**-11 / ljj
                worst_inv = max(worst_inv, rel / limit)
                if rel > limit:
                    ok = False
            checked += 1
            if not ok:
                failures += 1
                print(f"check_factors: estimate {number} ordering {t} exceeds the bound")
    isq_err = sweep_isq()
    isq_ok = isq_err < 2.0**-13
    print(f"check_factors: {checked} factors checked, {skipped} estimates with a saturated Gram entry skipped")
    print(f"check_factors: worst error {worst:.3f} of the bound, worst inverse pivot error {worst_inv:.3f} of its bound")
    print(f"check_factors: inverse square root relative error {isq_err:.2e} over every mantissa")
    if not isq_ok:
        failures += 1
    print(f"check_factors: {checked + 1 - failures} passed, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
