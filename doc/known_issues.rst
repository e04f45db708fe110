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
   * - Coverage in CI
     - ``make coverage`` runs on its own, and ``.ci/run`` does not call it
       yet. It took 19 minutes on eight shared cores, most of it the
       top-level build with coverage, and it fails on cover points that no
       test reaches (see Failing tests).
   * - Proofs only bounded
     - The write path (``dma_wr_bmc14``) is proved to a depth of 14 cycles
       only, because its properties have no inductive set, and a full
       16-beat burst and the error window after it need far more cycles than
       a bounded run can reach. The byte order of the LLR packer
       (``llr_pack_bytes_bmc4``) is proved to a depth of 4, because its
       induction step did not finish, so it rests mainly on the simulation of
       the same bind module. The packer's strobes, chunk ends and byte counts
       are proved unbounded. In the top-level runs the cover of a pop from a
       full matched-filter FIFO never fires.
   * - Layout
     - The ``pnr`` make target does not exist, so the routed layout and its
       equivalence check have not been run.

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
   * - ``make coverage``
     - Lines (96.2%) and branches (97.8%) are above 90% after the 67
       exclusions of ``dv/coverage_exclusions.txt``, but 7 of the 135 cover
       points of ``dv/test_plan.rst`` are never hit (``make coverage``, seed
       1). Descriptor checks 2, 4, 11, 13 and 14 (``field[N]``) are missed
       because the ``malformed`` test breaks random fields in three rounds
       only. ``noise_white`` is missed because the job generator always draws
       off-diagonal covariance entries. ``reads_full`` (16 read bursts
       outstanding) is reached by the 256-lane runs in the simulator but not
       by the 64-lane coverage build. The three throughput tests are left out
       of the coverage runs, because their targets hold at 256 lanes only and
       a failing Verilator run writes no data.
   * - ``factor_bound``
     - Measures the unit test's factor bound on the model's own factors over
       the same channel classes. It fails at seed 2 on one nearly collinear
       channel (6.1 times the bound) and passes at seeds 1 and 3 (worst 0.73
       of the bound), for the reason given under ``chol_accuracy``.
   * - ``mutants``
     - Four mutants survive their tests, and by reading none of them can
       change an output. m04 (``<`` to ``<=`` in the survivor count of
       ``vol_seq``) gives the same value in both branches when they are
       equal. Its eqy proof (``make mutants-equivalence``, SAT induction per
       partition) passed in 7 minutes on the sequencer before the clean-up
       of this version. On the current one, where the pending-group queue is
       a ``vol_dma_fifo`` and the job-end entries are reset, it was stopped
       after 28 minutes with 1,957 of 3,520 partitions proved and none
       failed. m32 (``&&`` to ``||`` in the buffer load of the trellis
       driver's stage B) also loads the step buffers in idle cycles, but they
       are read only in the cycle after a valid first pass, which loads them
       in both versions. m34 (``<`` to ``<=`` in the least-of-two function of
       ``vol_trellis_last``) returns one of two equal keys, and the key is
       all that the function returns. m51 (``<`` to ``<=`` in the item limit
       of the normalized covariance in ``vol_ingest_whiten``) reaches item
       10, which is neither a diagonal nor an off-diagonal entry, so nothing
       is stored. Their eqy runs at 256 lanes did not finish on a loaded
       machine (m34 one partition with abc pdr after 27 minutes, m32 stopped
       on the memories of the RAM wrappers, m51 about 5 minutes for each of
       about 70 partitions). m29 and m23 are proved and m10 and m19 hold the
       two waivers. m37 does not build and m11's line is gone, so both rows
       left the table.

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
   * - Wide nets of the trellis lane drive
     - In ``vol_trellis`` synthesized alone, the nets below still drive
       thousands of pins, counted through the buffers and inverters of
       synthesis. The router must build a tree on each of them. The fix is the
       same as for the lane owner, a registered copy per group of lanes.

       * the input handshake of ``vol_trellis_drive`` (10,841 pins), from
         ``re_valid_i``, ``llr_credit_i`` and the intake registers;
       * ``b_q`` and ``b_valid_q`` of the drive (5,984 pins) and ``c_q`` with
         ``c_valid_q`` (3,190 pins);
       * single bits of ``c_q`` (up to 3,012 pins each) and the decode of
         ``c_q[36:35]`` (up to 2,821 pins);
       * two bits of the RE input ``re_i`` (``re_i[8802:8801]``, 3,201 pins),
         decoded by the intake.
   * - Arrays read past their end in the netlist
     - The synthesis front end still warns that reads of arrays whose size is
       not a power of two can pass their end in ``vol_chol``,
       ``vol_dma_fifo`` (the write path's 20-beat buffer), ``vol_chbuf`` and
       the register arrays of ``vol_ram_sp`` and ``vol_ram_1r1w`` (depths 48
       and 14). Their pointers wrap or are checked by assertions, so no such
       read happens in operation, but the netlist is free to return any value
       there. The other units' arrays were padded to their index range.
   * - Timing margin
     - ``make synth`` meets 320 MHz by the synthesis tool's layout estimate
       with 51 ps to spare (3,377,210 cells), but with ideal clocks before
       repair the worst path misses by 575 ps and the total negative slack
       is 1,084 ns. The worst paths run from the slicer's item register in
       ``vol_llr_cost`` to the occupancy of the matched-filter side FIFO
       (the ready chain from the LLR stage back into ``vol_mf``, -575 ps),
       from ``kw9_q`` to ``kappa_q`` in ``vol_chol_post`` (-385 ps), into the
       high partial products of ``vol_gram_mf`` (-360 ps) and into the work
       registers of ``vol_chol_ring`` (-358 ps). The ready chain needs a
       register slice between the two units, and the others one more stage
       each, which are not built. The per-bit minima of ``vol_llr_out``,
       which missed by 350 ps before, now take two stages and are no longer
       among the 20 worst endpoints.
       ``vol_trellis`` synthesized alone (``make synth-units``) meets by the
       layout estimate with 4 ps to spare, and misses by 95 ps with ideal
       clocks, on paths from the survivor registers into the products of the
       partial sum update.
