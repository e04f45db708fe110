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
   * - Top-level testbench in Verilator
     - ``make test`` runs the top-level testbench in the simulator, in four
       states and from a random start state, and runs every unit testbench in
       Verilator too. The top-level run in Verilator is the separate target
       ``make test-verilator-top``, because Verilator's own conversion of the
       whole design takes more than ten minutes before the C++ build starts
       (measured at 685 s for the 64-lane layout build on a loaded machine).
   * - Coverage, formal proofs, layout
     - The ``coverage`` and ``pnr`` make targets do not exist yet, so line and
       branch coverage and the routed layout with its equivalence check have
       not been run. ``make formal`` holds one proof (the bound of the Gram
       sums in ``vol_gram_prep``, by k-induction). The proofs of ordering,
       ownership and progress that the closure asks for are not written.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``chol_accuracy``
     - One of about 3,300 factors of the ``tb_chol`` dump exceeds the stated
       bound on ``L^H L - P^T G P`` at seed 1 and one at seed 3, and none at
       seed 2 (``make test``, ``chol_accuracy``). They belong to nearly
       collinear columns at high SNR, where a layer's Schur complement is
       smaller than the rounding of the factor entries. The 385-entry table
       brought the relative error of the inverse square root from 8.6e-5 to
       4.3e-5 and the failures from about ten per seed to at most one. The
       reference model has the same arithmetic, so the RTL matches it bit for
       bit.
   * - ``tb_trellis_throughput``
     - Use case 2 meets its target (13.159 cycles/RE against 16), but the slot
       checks between the last LLR writes of a stream read 12.003 cycles/RE
       for (4,4,4) at 4x4 16-QAM and 12.146 for ``U = P = 1`` at 4x4 64-QAM
       and 256-QAM, against the slot of 12 (``make test``,
       ``tb_trellis_throughput``). At ``NT`` of 3 and 4 the preparation takes
       one estimate per 12 cycles, which equals the slot, so the group and
       job switches of these streams are not hidden.
   * - ``tb_short_streams``
     - Fails its checks at one estimate per subcarrier and at NSC 48 with one
       estimate per 4 subcarriers. The figures are under Missed targets.
   * - ``factor_bound``
     - Measures the unit test's factor bound on the model's own factors over
       the same channel classes. It fails at seed 2 on one nearly collinear
       channel (6.1 times the bound) and passes at seeds 1 and 3 (worst 0.73
       of the bound), for the reason given under ``chol_accuracy``.
   * - ``mutants``
     - Four mutants survive their tests. m04 (``<`` to ``<=`` in the
       survivor count of ``vol_seq``) picks the least of two equal values
       either way, and its equivalence was proved by eqy on an earlier
       ``vol_seq``. The sequencer changed since, and the rerun of
       ``make mutants-equivalence`` split it into 9,304 partitions and was
       stopped after 1,030 had been proved and none had failed. m29 was
       proved again on the current RTL. Three of the rows drawn over the new
       RTL survive too. m34
       (``<`` to ``<=`` in the least-of-two function of ``vol_trellis_last``)
       changes only which of two equal keys is returned, and m51 (``<`` to
       ``<=`` in the item limit of the normalized covariance in
       ``vol_ingest_whiten``) adds a write of a zero operand to an item that
       does not exist. Both look equivalent by reading, and their equivalence
       proofs had not finished when this list was written. m32 (``&&`` to
       ``||`` in the buffer load of the trellis driver's stage B) reloads the
       step buffers in idle cycles, which the next valid pass, always the
       first of its step, overwrites. No test sees it, and no proof was
       attempted. The two waivers that the rules allow are taken by m10 and
       m19. m37 does not build and m11's line is gone, so both rows left the
       table.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Best figure
   * - Preparation of 48 estimates with both orderings in 192 cycles,
       latency included, at ``NT <= 2``
     - The Gram unit and the factor ring each take one estimate per 4 cycles
       at ``NT <= 2``, so 48 estimates take 192 cycles without the latency.
       The preparation of a group now overlaps the previous group and the
       whitening runs one group ahead, so short streams of 48 and 96
       subcarriers reach four cycles per RE, but a stream whose groups are
       48 and 12 subcarriers has no margin for the group switches.
   * - Two-layer 256-QAM short streams (NSYM 1) at 4.00 cycles/RE between the
       first and last job end
     - Between the first and last job end of 16 jobs at a fixed 100-cycle
       latency (``make test``, ``tb_short_streams``, seed 1): at one estimate
       per subcarrier 4.167 (NSC 48), 4.267 (NSC 60) and 4.167 (NSC 96)
       cycles/RE; at one per 2 subcarriers 4.000 for all three; at one per 4
       subcarriers 4.003 (NSC 48, 2,882 cycles against 2,880), 4.000 and
       4.000. Streams of NSC 12 read 8.93 and have no target, because two
       halves cannot hide their preparation. At one estimate per subcarrier
       the preparation rate equals the detection rate, so every group switch
       shows. A job's last LLR burst waits until its data is complete, so a
       job end moves by up to about 15 cycles with the burst's length.
   * - Linear mode at ``NT`` of 3 and 4 with one estimate per subcarrier and
       one symbol
     - About 11 cycles/RE (measured during design with a directed run, not
       printed by ``make test``). Detection takes 4 cycles per RE, but the
       preparation of 3 and 4 layers takes one estimate per 12 cycles, as the
       specification sizes it, so such jobs wait for their factors.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Reason
   * - Noise-free outer points below the DR-1 edge SNR
     - ``tb_outer_points`` passes at seeds 1 to 3 with the S11.10 channel. A
       model run over 600,000 two-layer 256-QAM REs at a per-layer
       ``|h|^2/N0`` of 6.9 found 17 bits of noise-free outer points with the
       wrong sign, because each depth rounds its quadratic term to 4
       fraction bits (0.94 LLR units per step at ``m = 1`` and
       ``LLR_SCALE`` 15) and the bias cost of level 13 rounds by a fixed
       -0.27 step. Metrics in U16.6 (``MetricW`` 22, with the roundings of
       the lanes, cost tables, thresholds and ``K_out`` moved by two bits)
       removed them in a trial copy of the model. The change touches every
       unit from ``vol_mf`` to ``vol_llr`` and is not made.
   * - Dynamic range of the noise floor
     - The hardware minimum of ``N0_FLOOR`` (1024 squared LSBs) keeps ``e``
       at 5 or above, where the largest scaled channel part is 724 (S11.10
       holds 1024), the largest Gram entry 4.19e6 (S24.10 holds 8.4e6) and
       the largest matched-filter part 5.9e6. A floor of 256 would need an
       S12.10 channel and 36-bit Gram and matched-filter words. So channel
       estimates that use only a few bits of their mantissa lose SNR to the
       floor.
   * - Whitening of covariances far from positive definite
     - The off-diagonal entries of ``W`` saturate at S16.14 for some rank-one
       covariances at the least ``COV_LOAD`` (809 of 4,000 model draws at
       ``DELTA`` 16, 11 at 0x400). The pivots are floored and flagged as
       specified, and the RTL matches the model, but such a group's LLRs are
       not those of exact whitening.
   * - Recovery counts of long jobs
     - ``RECOVERIES`` of the status record is 16 bits and saturates. With
       the purge on, every symbol above the threshold counts, so a long
       256-QAM job at four layers can pass 65,535, and ``CNT_RECOVERIES``
       then adds the saturated value.
   * - Timing margin
     - ``make synth`` meets 320 MHz by the synthesis tool's layout estimate
       (112 ps to spare), but with ideal clocks the per-bit minima of
       ``vol_llr_out`` (``layer_min_q`` to ``bit_min_q``) miss by up to
       350 ps. The path needs one more pipeline stage, which is not built.
       ``vol_trellis`` synthesized alone misses by 181 ps on paths from its
       ``sweep_lane_i`` inputs under the unit's 625 ps input delay, and meets
       with 43 ps to spare when those inputs come from registers, as they do
       in the full design. ``make pnr`` does not exist yet.
