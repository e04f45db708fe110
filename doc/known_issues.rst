Known issues
============

This list holds every feature that is not built yet, every target that is not
met or not measured, every test that fails, and every weakness found by
reasoning. Each entry gives the reason.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - State
   * - Trellis search
     - ``vol_trellis`` holds the metric lanes only. A trellis-mode job is
       accepted by the descriptor check but its detection is not built, and
       its fixed-point rules (purge threshold, best-p selection and its
       tie-break order, recovery) are not yet specified.
   * - Linear mode
     - Not built and not specified in fixed point. The linear estimate and its
       SINR are driven to zero by ``vol_mf``.
   * - Noise whitening
     - The whitening matrix is the identity, and the off-diagonal covariance
       is ignored. Two rules are planned for it: when the N0 clamp acts, the
       difference to the floor is added to the covariance diagonal before the
       factorization, and every whitening pivot is floored at the loading
       ``delta`` with a flag and the ``CNT_WHITEN`` counter.
   * - Layer pivots at three and four layers
     - Specified and computed for ``NT <= 2`` only.
   * - Coverage, formal proofs, mutants, layout
     - The ``coverage``, ``formal``, ``mutants``, ``synth`` and ``pnr`` make
       targets do not exist yet.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``chol_accuracy``
     - About 10 of 3,200 factors of the ``tb_chol`` dump exceed the stated
       bound on ``L^H L - P^T G P``. They belong to nearly collinear columns at
       high SNR. The interpolated inverse square root has a relative error of
       about 1e-4, which the Schur update turns into an absolute error of about
       1e-4 of the largest Gram entry, so the complement of the second layer is
       lost under it and floors at the loading. The reference model has the
       same arithmetic, so the RTL matches it bit for bit. A Newton step after
       the table would remove the error. The failure depends on the drawn
       channels, and some seeds pass.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Reason
   * - Scaled channel saturation
     - ``Hs`` saturates when an entry's SNR reaches about 60 dB, which bends
       the decision regions. Software must keep ``N0_FLOOR`` high enough for
       the channel's scale.
