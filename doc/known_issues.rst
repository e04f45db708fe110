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
     - Specified in fixed point (Linear mode in ``doc/architecture.rst``) but
       not built. The linear estimate and its SINR are driven to zero by
       ``vol_mf``, and the model returns no result for a linear job.
   * - Noise whitening
     - Specified in fixed point (Noise whitening in ``doc/architecture.rst``)
       but not built. The whitening matrix is the identity, and the
       off-diagonal covariance is ignored.
   * - Purge threshold
     - ``vol_mf`` drives the purge threshold ``T = D(sh_d)`` to zero. Its
       fixed-point rule comes with the trellis search.
   * - Layer pivots at three and four layers
     - Specified and computed for ``NT <= 2`` only.
   * - Top-level testbench in Verilator
     - ``make test`` runs the top-level testbench in the simulator, in four
       states and from a random start state, and runs every unit testbench in
       Verilator too. The top-level run in Verilator is the separate target
       ``make test-verilator-top``, because the C++ build of the whole design
       takes about 20 minutes on eight cores.
   * - Coverage, formal proofs, layout
     - The ``coverage``, ``formal`` and ``pnr`` make targets do not exist yet,
       so line and branch coverage, the proofs and the routed layout with its
       equivalence check have not been run.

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
   * - ``tb_outer_points``
     - At two layers, 256-QAM, orthogonal columns and the SNR just below the
       one where an MMSE bias would move outer points inward (per-layer
       ``|h|^2/N0`` of 6.9), a few bits of noise-free outer points get an LLR
       of 0 or +1 where the double-precision path gives about -3.5 (output
       units at ``LLR_SCALE`` 15). The RTL and the model agree bit for bit, so
       the fixed-point rules set the limit. The bits concerned are the least
       reliable ones of the axis, and the error is about 0.25 in natural LLR
       units. The test runs with seed 3, where it fails.
   * - ``mutants``
     - Mutant m23 (the negative saturation of a Gram entry returns -1 instead
       of the least value) survives its test. The branch cannot be reached:
       each of the eight products of two S11.7 parts is above -2^34, so the
       rounded sum stays above -2^33. The equivalence tool proves mutants
       partition by partition from free registers, where the sum is
       unconstrained, so no proof has run, and the two waivers that the
       mutant rules allow are taken by m10 and m19 (``dv/mutants/waivers.txt``).

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Best figure
   * - Preparation of 48 estimates with both orderings in 192 cycles,
       latency included, at ``NT <= 2``
     - 186 cycles for 48 estimates plus about 77 cycles of latency, from a
       run of the factor unit during design; ``make test`` does not print
       this figure. The sequencer starts the preparation of a half during
       the last symbol of its occupant, which hides most of it, but short
       streams still wait: two-layer 256-QAM jobs of NSC 96 at NSYM 1 and
       one estimate per subcarrier run at 6.01 cycles/RE (``make test``,
       ``tb_throughput``), and jobs of NSC 60 at NSYM 1 at 6.18 cycles/RE
       overall and 5.56 between the first and last job end (``make test``,
       ``tb_top_sim``, short_groups), against 4 cycles/RE of detection.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Reason
   * - Channel resolution at 256-QAM with a priori input
     - On two-layer 256-QAM jobs with a priori input, about 2% of the LLRs
       differ by more than 2 from the double-precision path of the model
       (``test_model`` allows 4%). The S11.7 format of the scaled channel
       causes it: three more fraction bits remove the difference in a trial
       copy of the model.
   * - Dynamic range of the noise floor
     - The hardware minimum of ``N0_FLOOR`` (1024 squared LSBs) keeps the
       scaled channel from saturating, but it caps the entry SNR at about
       60 dB below a full-scale channel mantissa. Channel estimates that use
       only a few bits of their mantissa lose SNR to the floor.
   * - Timing margin
     - ``make synth`` meets 320 MHz by the synthesis tool's layout estimate
       (104 ps to spare), but the slack with ideal clocks and unbuffered wide
       nets is -372 ps. Only place and route can settle it, and ``make pnr``
       does not exist yet.
