#!/usr/bin/env python3
"""Exhaustive max-log detector against the model's double-precision exact mode."""

import numpy as np

import maxlog
import volmodel


def float_re(h, y, n0, mod, la=None, llr_scale=16):
    """LLRs of the model's double path for one RE, in natural units."""
    lib = volmodel.load()
    nr, nt = h.shape
    q = volmodel.bits_per_symbol(mod)
    hf = np.zeros(16, dtype=complex)
    for r in range(nr):
        hf[r * 4:r * 4 + nt] = h[r]
    h_re, h_im = np.ascontiguousarray(hf.real), np.ascontiguousarray(hf.imag)
    y_re, y_im = np.ascontiguousarray(y.real), np.ascontiguousarray(y.imag)
    la_bytes = (la if la is not None else np.zeros(nt * q, dtype=np.int8)).astype(np.int8).tobytes()
    out = np.zeros(nt * q)
    c_double = volmodel.ctypes.c_double
    lib.vol_float_re(nt, nr, mod, volmodel.ptr(h_re, c_double), volmodel.ptr(h_im, c_double),
                     volmodel.ptr(y_re, c_double), volmodel.ptr(y_im, c_double), n0, int(la is not None),
                     la_bytes, llr_scale, volmodel.ptr(out, c_double))
    # Undo LLR_SCALE (U4.4) and the extrinsic subtraction
    scale = llr_scale / 16.0
    if la is not None:
        out = out + la
    return out / scale


def main():
    report = volmodel.Report("check_maxlog")
    rng = np.random.default_rng(11)

    for mod in range(4):
        for nt in (1, 2):
            for prior in (False, True):
                nre, nr = 40, 4
                q = volmodel.bits_per_symbol(mod)
                print("%s NT=%d a priori %s: %d REs" % (volmodel.MOD_NAMES[mod], nt, prior, nre), flush=True)
                h = (rng.standard_normal((nre, nr, nt)) + 1j * rng.standard_normal((nre, nr, nt))) / np.sqrt(2)
                points, _ = maxlog.constellation(mod)
                s = points[rng.integers(0, len(points), (nre, nt))]
                n0 = 10 ** (-rng.uniform(0.5, 2.5, nre))
                y = np.einsum("erl,el->er", h, s)
                y += np.sqrt(n0 / 2)[:, None] * (rng.standard_normal((nre, nr)) + 1j * rng.standard_normal((nre, nr)))
                la = rng.integers(-60, 61, (nre, nt * q)).astype(np.int8) if prior else None
                llr_scale = 16

                # Natural-unit a priori LLRs are the bytes over LLR_SCALE
                la_nat = la.astype(float) / (llr_scale / 16.0) if prior else None
                ref = maxlog.detect(h, y, n0, mod, la_nat)
                got = np.array([float_re(h[e], y[e], n0[e], mod, la[e] if prior else None, llr_scale)
                                for e in range(nre)])
                err = np.max(np.abs(got - ref) / (1.0 + np.abs(ref)))
                report.check(err < 1e-9, "%s NT=%d a priori %s equals exhaustive max-log (max rel. error %.1e)"
                             % (volmodel.MOD_NAMES[mod], nt, prior, err))
    report.finish()


if __name__ == "__main__":
    main()
