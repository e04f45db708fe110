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
   * - ``factor_bound``
     - Measures the unit test's factor bound on the model's own factors over
       the same channel classes. It fails at seed 2 on one nearly collinear
       channel (6.1 times the bound) and passes at seeds 1 and 3 (worst 0.73
       of the bound), for the reason given under ``chol_accuracy``.
   * - ``mutants``
     - Survivors of ``dv/mutants/mutants.csv`` that are neither proved nor
       waived (``make test``, ``mutants``). m32 (``&&`` to ``||`` in the
       buffer load of the trellis driver's stage B) also loads the step
       buffers in idle cycles, but they are read only in the cycle after a
       valid first pass, which loads them in both versions. m51 (``<`` to
       ``<=`` in the item limit of the normalized covariance in
       ``vol_ingest_whiten``) reaches item 10, which is neither a diagonal
       nor an off-diagonal entry, so nothing is stored. Their proofs on the
       unit alone did not close (``dv/mutants/README.rst``). Four rows drawn
       over the new cost-stage lines of ``vol_llr_cost`` survive both the
       default top-level test and the trellis jobs, and by reading none can
       change an LLR: m62 (``<`` to ``<=`` in the bit loop of the line costs)
       adds the weight of a bit that no level of the axis has, so every
       level of the axis gets the same amount and every min-difference is
       unchanged until a cost saturates; m63 (``<`` to ``<=`` in the level
       limit) writes one table entry past the modulation's levels, which no
       lane reads; m65 (``>`` to ``>=`` in the saturation of a line cost)
       gives the same value when the sum equals the ceiling; m67 (``&&`` to
       ``||`` in the rebuild factors) reaches only parts 0 and 1, which the
       step tables never mark for a rebuild. No proof was run for these four.
       m19 holds the one waiver, m04, m23, m29, m34 and m70 are proved, and
       m10, waived before, is now killed by an assertion of the RAM wrapper
       in ``tb_chol``.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Best figure
   * - Register budget of 350,000 at 256 lanes
     - The units synthesized alone add up to about 420,000 registers: 178,741
       in ``vol_trellis``, 44,864 in ``vol_llr``, 45,552 in ``vol_sweep``,
       40,462 in ``vol_mf``, 34,977 in ``vol_chol``, 29,175 in
       ``vol_ingest``, 20,728 in ``vol_gram``, 11,232 in ``vol_dma`` and
       14,789 in ``vol_seq``, ``vol_mon``, ``vol_csr`` and ``vol_chbuf``
       (``make synth-units``, run on each unit after its last change of this
       version except ``vol_trellis``, which was run before
       the depth-first issue and the narrow records reached it). The per-RE records no longer carry
       group data and the stores of ``vol_dma``, ``vol_chol`` and ``vol_mf``
       sit in RAM wrappers, which took the sum down from about 552,000. The
       full design had 472,146 registers before the factor ring's stores
       moved (``make synth``). The
       next cuts are known: the lane inputs are registered three times
       (``lane_q`` of ``vol_sweep`` and of the trellis drive, 21,760 and
       22,272 bits, and the lanes' own input registers, 22,272), where one
       register after the owner select would do, the selection tree holds
       18,704 bits, and the MAC array's pipeline (51,711) carries every
       survivor's partial sums through seven stages.
   * - ``.ci/run`` within 60 minutes on two processors
     - Not measured on two processors. ``.ci/run`` on a clean clone with
       eight processors took 2,031 s and 8,092 processor seconds (``make
       test`` 957 s and 5,239, ``make formal`` 722 s and 1,585, ``make
       coverage`` 227 s and 1,139), which on two processors is at least 67
       minutes (``.ci/run`` prints both figures for every step). Most of it is ``make test`` (the simulator's
       top-level runs at 256 lanes, the 64-lane Verilator build with
       coverage, and the 69 mutants), then the formal proofs and the unit
       coverage builds.
   * - Preparation of 48 estimates with both orderings in 192 cycles,
       latency included, at ``NT <= 2``
     - The Gram unit and the factor ring each take one estimate per 4 cycles
       at ``NT <= 2``, so 48 estimates take 192 cycles plus a latency of 76.
       The prep of a group overlaps the detection of the group before it and
       a group switch costs no estimate slot, so every short stream with a
       target runs at 4.000 cycles/RE (``make test``, ``tb_short_streams``),
       but prep has no rate margin at one estimate per subcarrier, and any
       new gap in the estimate stream would show at once.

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
   * - Wide nets of the trellis lane drive
     - In ``vol_trellis`` synthesized alone (``make synth-units``), the
       nets below still drive thousands of pins, counted through the buffers
       and inverters of synthesis. The router must build a tree on each of
       them. The fix is the same as for the lane owner, a registered copy per
       group of lanes.

       * ``b_q`` with ``b_valid_q`` of the drive (5,832 pins);
       * ``c_q`` with ``c_valid_q`` (3,190 pins), single bits of ``c_q`` (up
         to 2,879 pins each) and the decode of ``c_q[36:35]`` (2,902 pins).
   * - Arrays read past their end in the netlist
     - The synthesis front end still warns that reads of arrays whose size is
       not a power of two can pass their end in ``vol_chol``, ``vol_chbuf``
       and the register arrays of ``vol_ram_sp`` and ``vol_ram_1r1w`` (depths
       such as 6, 13, 14, 20 and 48). Their pointers wrap or are checked by assertions, so no such
       read happens in operation, but the netlist is free to return any value
       there. The other units' arrays were padded to their index range.
   * - Timing margin
     - Every unit synthesized alone meets 3,125 ps by the synthesis tool's
       layout estimate, with 5 to 799 ps to spare (``make synth-units``).
       With ideal clocks and unbuffered wires before repair the worst paths
       miss: by 1,164 ps in ``vol_chol``, from the ring pointer through the
       select of the Gram slots and the permutation into ``s1_col_q``, whose
       unbuffered fan-out dominates it (reading the selected slot into a
       register a cycle ahead would take the select off the path), by 353 ps
       in ``vol_mf`` (the rounding stage of substitution), by 301 ps in
       ``vol_gram`` (the high partial products of the matched filter), by
       270 ps in ``vol_llr``, by 231 ps in ``vol_sweep``
       and by 189 ps in ``vol_trellis``. The full design, synthesized before
       the factor ring's stores moved, meets by the layout estimate with 26
       ps to spare, and with ideal clocks misses by 410 ps in the rounding
       stage of substitution in ``vol_mf``, with a total negative slack of
       1,549 ns (``make synth``). The ready chain from the LLR stage
       back into the matched-filter FIFO is gone, because ``vol_llr`` takes
       its records through a registered input FIFO. No routed layout exists
       yet, so none of these figures is a timing verdict.
   * - Macro count of the RAM wrappers
     - The wrappers pick each macro shape by its footprint with the
       placement halo, so shallow stores become many narrow register-file
       macros: 148 ``fakeregfile_32x46`` in ``vol_chol`` (stores of 6 and 13
       words) and 68 in ``vol_mf``. A slice store of the sweep that would
       have taken 90 two-word macros was left in registers. The shape rule
       needs a cost per instance so that few, wide macros win, which the
       layout will need.
