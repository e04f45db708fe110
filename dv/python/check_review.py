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


def random_priors(report, mod, rng):
    """Two-layer REs on 2x2 Rayleigh channels with strong a priori LLRs, against exhaustive max-log.

    Three quarters of the priors agree with the sent bits and every |L_A| is 16 to 100, so the prior
    of the sliced layer often outweighs its channel term. Where the exhaustive extrinsic LLR exceeds 2
    in magnitude the model must give the same sign, and at most 1% of those bits may differ. The
    allowance is for the fixed-point formats, mainly the scaled channel (S11.7), whose rounding moves
    a metric most when a prior pulls the best path far from y. It can flip a bit whose extrinsic value
    lies just above 2, although the slice itself takes the exact minimum over the sliced layer.
    """
    res, nr = 100, 2
    job = volmodel.Job(2, nr, mod, 108, 1, apriori=True, llr_scale=16)
    q = job.q
    points, bits = maxlog.constellation(mod)
    g = (rng.standard_normal(job.h.shape) + 1j * rng.standard_normal(job.h.shape)) / np.sqrt(2)
    job.h[:] = np.round(g.real * AMP) + 1j * np.round(g.imag * AMP)

    # Set one noise level per group
    n0 = np.zeros(job.groups)
    for group in range(job.groups):
        snr_db = rng.uniform(12.0, 22.0)
        cov, e_r = volmodel.fit_cov(AMP * AMP * 10 ** (-snr_db / 10))
        job.cov[group, :nr] = cov
        job.e_r[group] = e_r
        n0[group] = cov * 2.0 ** e_r / (AMP * AMP)

    # Send random symbols and draw priors around the sent bits
    labels = rng.integers(0, len(points), (job.nsc, 2))
    sent = bits[labels].reshape(job.nsc, 2 * q)
    noise = (rng.standard_normal((job.nsc, nr)) + 1j * rng.standard_normal((job.nsc, nr))) / np.sqrt(2)
    y = np.einsum("erl,el->er", job.h / AMP, points[labels]) + np.sqrt(n0[np.arange(job.nsc) // 48])[:, None] * noise
    y = np.clip(np.round(y.real * AMP), -32767, 32767) + 1j * np.clip(np.round(y.imag * AMP), -32767, 32767)
    job.y[0] = y
    agree = rng.random((job.nsc, 2 * q)) < 0.75
    sign = np.where(agree, 1 - 2 * sent, 2 * sent - 1)
    job.la[0] = (sign * rng.integers(16, 101, (job.nsc, 2 * q))).astype(np.int8)
    code, llr, _ = job.run()
    report.check(code == 0, "%s job runs (code %d)" % (volmodel.MOD_NAMES[mod], code))
    if code != 0:
        return

    # Compare signs where the exhaustive extrinsic LLR is clear of zero
    la = job.la[0, :res].astype(float)
    post = maxlog.detect(job.h[:res] / AMP, job.y[0, :res] / AMP, n0[np.arange(res) // 48], mod, la=la)
    extrinsic = post - la
    model = llr[0, :res]
    clear = np.abs(extrinsic) > 2.0
    wrong = int(np.sum(clear & (np.sign(model) != np.sign(extrinsic))))
    compared = int(np.sum(clear))
    print("  %s: %d REs, %d of %d bits with |extrinsic| > 2 differ in sign"
          % (volmodel.MOD_NAMES[mod], res, wrong, compared), flush=True)
    report.check(compared > 0 and 100 * wrong <= compared,
                 "%s random priors: %d of %d signs differ, at most 1%% allowed"
                 % (volmodel.MOD_NAMES[mod], wrong, compared))


def main():
    report = volmodel.Report("check_review")
    print("review case R2-1: prior on the sliced layer", flush=True)
    prior_on_sliced_layer(report)

    rng = np.random.default_rng(21)
    for mod in (1, 2):
        print("random strong priors at NT=2, %s" % volmodel.MOD_NAMES[mod], flush=True)
        random_priors(report, mod, rng)
    report.finish()


if __name__ == "__main__":
    main()
