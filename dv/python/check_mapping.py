#!/usr/bin/env python3
"""Constellation mapping of the model against py3gpp."""

import ctypes

import numpy as np
from py3gpp import nrSymbolModulate

import volmodel


def main():
    report = volmodel.Report("check_mapping")
    lib = volmodel.load()
    lib.vol_cq.restype = ctypes.c_int64
    lib.vol_cq2.restype = ctypes.c_int64
    lib.vol_cqinv.restype = ctypes.c_int64

    for mod, name in enumerate(volmodel.MOD_NAMES):
        q = volmodel.bits_per_symbol(mod)
        print("%s: %d labels" % (name, 1 << q), flush=True)

        # Map every label both ways
        bits = np.array([[(label >> (q - 1 - b)) & 1 for b in range(q)] for label in range(1 << q)])
        reference = nrSymbolModulate(bits.reshape(-1), name.lower())
        model = volmodel.model_map(mod) * volmodel.cq(mod)
        err = np.max(np.abs(model - reference))
        report.check(err < 1e-12, "%s mapping equals nrSymbolModulate (max error %.1e)" % (name, err))

        # Compare the table constants with c_q
        c = volmodel.cq(mod)
        ok = (lib.vol_cq(mod) == round(c * 65536) and lib.vol_cq2(mod) == round(c * c * 65536)
              and lib.vol_cqinv(mod) == round(1 / (c * c)))
        report.check(ok, "%s constants CQ, CQ2 and CQINV" % name)

    report.finish()


if __name__ == "__main__":
    main()
