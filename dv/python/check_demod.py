#!/usr/bin/env python3
"""Single-layer LLR signs of the model in exact and linear mode against py3gpp's soft demodulator."""

import numpy as np
from py3gpp import nrSymbolDemodulate

import maxlog
import volmodel

NR = 2
NSC, NSYM = 96, 4
AMP = 2048.0
SNR_DB = {0: 6.0, 1: 12.0, 2: 18.0, 3: 24.0}
# py3gpp 0.6.0 returns no soft output for 64QAM and 256QAM, so those are checked against NumPy only
PY3GPP_MODS = (0, 1)


def main():
    report = volmodel.Report("check_demod")
    rng = np.random.default_rng(99)

    for mod, name in enumerate(volmodel.MOD_NAMES):
        q = volmodel.bits_per_symbol(mod)
        n0 = 10 ** (-SNR_DB[mod] / 10)
        points, _ = maxlog.constellation(mod)
        print("%s: %d REs at %.0f dB" % (name, NSC * NSYM, SNR_DB[mod]), flush=True)

        # Build a single-layer job with one channel per subcarrier
        job = volmodel.Job(1, NR, mod, NSC, NSYM, llr_scale=32)
        h = (rng.standard_normal((NSC, NR, 1)) + 1j * rng.standard_normal((NSC, NR, 1))) / np.sqrt(2)
        job.h[:] = np.round(h.real * AMP) + 1j * np.round(h.imag * AMP)
        hq = job.h / AMP
        labels = rng.integers(0, len(points), (NSYM, NSC))
        y = hq[None, :, :, 0] * points[labels][..., None]
        y = y + np.sqrt(n0 / 2) * (rng.standard_normal(y.shape) + 1j * rng.standard_normal(y.shape))
        job.y[:] = np.clip(np.round(y.real * AMP), -32768, 32767) + 1j * np.clip(np.round(y.imag * AMP), -32768, 32767)
        cov, e_r = volmodel.fit_cov(n0 * AMP * AMP)
        job.cov[:, :NR] = cov
        job.e_r[:] = e_r
        results = {}
        for mode, mode_name in ((volmodel.MODE_EXACT, "exact"), (volmodel.MODE_LINEAR, "linear")):
            job.mode = mode
            code, llr, _ = job.run()
            report.check(code == 0, "%s %s job ends OK" % (name, mode_name))
            if code == 0:
                results[mode_name] = llr
        yq = job.y / AMP

        # Equalize each RE for the scalar demodulators
        gain = np.sum(np.abs(hq[:, :, 0]) ** 2, axis=1)
        x = np.einsum("kr,skr->sk", hq[:, :, 0].conj(), yq) / gain[None, :]
        nvar = n0 / gain

        if mod in PY3GPP_MODS:
            ref = np.zeros((NSYM, NSC, q))
            for s in range(NSYM):
                for k in range(NSC):
                    ref[s, k] = nrSymbolDemodulate(np.array([x[s, k]]), name, nvar[k], "soft")
            source = "py3gpp nrSymbolDemodulate"
        else:
            flat = maxlog.detect(np.broadcast_to(hq, (NSYM,) + hq.shape).reshape(-1, NR, 1), yq.reshape(-1, NR), n0,
                                 mod)
            ref = flat.reshape(NSYM, NSC, q)
            source = "NumPy max-log (py3gpp has no soft %s)" % name

        # Compare signs where the model's LLR is at least 2 units from zero. A zero LLR has no sign.
        for mode_name, llr in results.items():
            firm = np.abs(llr) >= 2
            agree = np.sign(llr) == np.sign(ref)
            wrong = int(np.sum(firm & ~agree))
            unit_wrong = int(np.sum((np.abs(llr) == 1) & ~agree))
            zeros = int(np.sum(llr == 0))
            print("  %s mode, %d bits: %d firm disagreements, %d disagreements at one unit, %d zero LLRs"
                  % (mode_name, llr.size, wrong, unit_wrong, zeros), flush=True)
            report.check(wrong == 0, "%s %s mode signs agree with %s" % (name, mode_name, source))
            report.check(unit_wrong <= llr.size // 100, "%s %s mode disagreements at one unit under 1%%"
                         % (name, mode_name))
    report.finish()


if __name__ == "__main__":
    main()
