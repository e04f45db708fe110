#!/usr/bin/env python3
"""Directed cases from the review of the plan, run on the fixed-point model."""

import numpy as np

import maxlog
import volmodel

AMP = 2048.0


def prior_on_sliced_layer(report):
    """Two-layer QPSK with a strong prior on the layer that exact mode slices.

    Layer 0 has gain 1 and layer 1 gain 0.5 on one antenna, both send +1 per axis, and the noise
    pulls y from 1.5 to 0.9 per axis. The decoder favours +1 on layer 1 with |L_A| = 20. Exact
    max-log favours +1 for the bits of layer 0 by about 8, and the extrinsic LLR must keep that sign.
    """
    n0 = 0.4
    job = volmodel.Job(2, 2, 0, 12, 1, apriori=True, llr_scale=16)
    job.h[:, 0, 0] = AMP * np.sqrt(2) * (1 + 0j)
    job.h[:, 0, 1] = AMP * np.sqrt(2) * (0.5 + 0j)
    job.h[:, 1, :] = 0
    y = 0.9 * (1 + 1j) * AMP
    job.y[:, :, 0] = np.round(y.real) + 1j * np.round(y.imag)
    job.y[:, :, 1] = 0
    cov, e_r = volmodel.fit_cov(n0 * AMP * AMP)
    job.cov[:, :2] = cov
    job.e_r[:] = e_r
    la = np.zeros(4)
    la[2:] = 20.0
    job.la[:, :, :] = (la * job.llr_scale / 16).astype(np.int8)
    code, llr, _ = job.run()
    report.check(code == 0, "case R2-1 job runs (code %d)" % code)
    if code != 0:
        return

    # Compare the extrinsic sign of layer 0 with exact max-log
    h = job.h[0] / AMP
    yv = job.y[0, 0] / AMP
    post = maxlog.detect(h[None], yv[None], n0, 0, la=la[None])[0]
    extrinsic = post - la
    for bit in range(2):
        model = int(llr[0, 0, bit])
        want = extrinsic[bit]
        report.check(np.sign(model) == np.sign(want),
                     "case R2-1 layer 0 bit %d: model %d, exact max-log extrinsic %.2f" % (bit, model, want))


def main():
    report = volmodel.Report("check_review")
    print("review case R2-1: prior on the sliced layer", flush=True)
    prior_on_sliced_layer(report)
    report.finish()


if __name__ == "__main__":
    main()
