#!/usr/bin/env python3
"""Uncoded BER of the fixed-point model against exhaustive max-log, 2x4 64-QAM exact mode."""

import time

import numpy as np

import maxlog
import volmodel

NT, NR, MOD = 2, 4, 2
NSC = 3276
AMP = 2048.0
TARGET_BER = 1e-3
LIMIT_DB = 0.3
SNR_DB = [19.0, 20.0, 21.0, 22.0]
JOBS_PER_POINT = 4


def draw(rng, snr_db):
    """One job's channels, symbols, bits and samples as 16-bit mantissas."""
    n0 = 10 ** (-snr_db / 10)
    points, bits = maxlog.constellation(MOD)
    labels = rng.integers(0, len(points), (NSC, NT))
    h = (rng.standard_normal((NSC, NR, NT)) + 1j * rng.standard_normal((NSC, NR, NT))) / np.sqrt(2)
    noise = np.sqrt(n0 / 2) * (rng.standard_normal((NSC, NR)) + 1j * rng.standard_normal((NSC, NR)))
    hq = np.round(h.real * AMP) + 1j * np.round(h.imag * AMP)
    y = np.einsum("erl,el->er", hq / AMP, points[labels]) + noise
    yq = np.clip(np.round(y.real * AMP), -32768, 32767) + 1j * np.clip(np.round(y.imag * AMP), -32768, 32767)
    sent = bits[labels].reshape(NSC, NT * bits.shape[1])
    return n0, hq, yq, sent


def main():
    report = volmodel.Report("check_ber")
    rng = np.random.default_rng(2024)
    start = time.time()
    ber_fixed, ber_float = [], []

    for snr_db in SNR_DB:
        errors_fixed = errors_float = total = 0
        for _ in range(JOBS_PER_POINT):
            n0, hq, yq, sent = draw(rng, snr_db)

            # Fixed-point model on a stored job
            job = volmodel.Job(NT, NR, MOD, NSC, 1)
            job.h[:] = hq
            job.y[0] = yq
            cov, e_r = volmodel.fit_cov(n0 * AMP * AMP)
            job.cov[:, :NR] = cov
            job.e_r[:] = e_r
            code, llr, _ = job.run()
            if code != 0:
                report.check(False, "model job at %.1f dB ended with code %d" % (snr_db, code))
                report.finish()
            errors_fixed += int(np.sum((llr[0] < 0) != sent))

            # Exhaustive max-log on the same quantized inputs
            ref = maxlog.detect(hq / AMP, yq / AMP, n0, MOD)
            errors_float += int(np.sum((ref < 0) != sent))
            total += sent.size
        ber_fixed.append(errors_fixed / total)
        ber_float.append(errors_float / total)
        print("  %.1f dB: fixed-point BER %.3e (%d errors), exhaustive BER %.3e (%d errors), %d bits, %.0f s"
              % (snr_db, ber_fixed[-1], errors_fixed, ber_float[-1], errors_float, total, time.time() - start),
              flush=True)

    def crossing(bers):
        """SNR at TARGET_BER by linear interpolation of log10(BER) between the bracketing points."""
        logs = np.log10(np.maximum(bers, 1e-9))
        target = np.log10(TARGET_BER)
        for i in range(len(SNR_DB) - 1):
            if logs[i] >= target > logs[i + 1]:
                frac = (logs[i] - target) / (logs[i] - logs[i + 1])
                return SNR_DB[i] + frac * (SNR_DB[i + 1] - SNR_DB[i])
        return None

    snr_fixed, snr_float = crossing(ber_fixed), crossing(ber_float)
    report.check(snr_fixed is not None and snr_float is not None, "BER 1e-3 is inside the swept range")
    if snr_fixed is not None and snr_float is not None:
        print("  SNR at BER 1e-3: fixed-point model %.2f dB, exhaustive max-log %.2f dB" % (snr_fixed, snr_float))
        report.check(abs(snr_fixed - snr_float) <= LIMIT_DB,
                     "fixed-point model within %.1f dB of exhaustive max-log (%.2f dB apart)"
                     % (LIMIT_DB, abs(snr_fixed - snr_float)))
    report.finish()


if __name__ == "__main__":
    main()
