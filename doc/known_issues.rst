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
       only. Its properties have no inductive set, and an induction run of
       depth 3 (a trial outside ``make formal``) fails its step within seconds.
       A full 16-beat burst and the error window after it need about 35 and
       more than 50 cycles, beyond any bounded run that fits the CI time. The
       byte order of the LLR packer (``llr_pack_bytes_bmc4``) is proved to a
       depth of 4. In trials outside ``make formal``, its induction step did
       not finish in 15 minutes with yices or bitwuzla, nor in 10 with ``abc
       pdr``, and the depth of 6 that would cover every packer state was not
       reached. Both rest mainly on the simulation of the same bind modules.
       The packer's strobes, chunk ends and byte counts are proved unbounded.
   * - Layout of the whole block
     - The block is laid out unit by unit at 64 lanes (``make pnr``), and
       ``vol_trellis`` as two blocks and a top. The full design has 2.6
       million cells at 256 lanes (``make synth``), far more than the flow
       takes as one block. The layout configuration changes the lane count
       alone, so eight units are laid out as they are at full size. The
       256-lane design has four times the lanes of ``vol_trellis``,
       ``vol_sweep`` and ``vol_llr`` and two more levels in each tree that
       reduces over the lanes, and the layout shows neither the area of
       those lanes nor the timing of those levels. No layout joins the twelve
       units. ``make gate-level`` runs the synthesized netlist of the layout
       build, and ``make gate-level-routed`` runs the routed units stitched
       into the 64-lane top (see the next entry).
   * - Gate-level run of the routed block
     - ``make gate-level-routed`` stitches the routed netlists of all twelve
       units, with the top and both blocks of ``vol_trellis``, into the
       64-lane top and runs the test ``modes`` on them without timing. It
       passed at seeds 1 to 3 (``GATE_SEED``). The run does not read the
       router violations or slack of a unit, which ``make pnr`` reports, and
       it shows logic and reset behaviour only. A unit counts as routed when
       the flow has written its ``6_final.v``.

Failing tests
-------------

No test is listed as failing (``dv/known_failures.txt`` holds no entry).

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
       at ``NT <= 2``, so 48 estimates take 192 cycles plus a latency of 76.
       The prep of a group overlaps the detection of the group before it and
       a group switch costs no estimate slot, so every short stream with a
       target runs at 4.000 cycles/RE (``make test``, ``tb_short_streams``),
       but prep has no rate margin at one estimate per subcarrier, and any
       new gap in the estimate stream would show at once.
   * - CI time of ten minutes for ``lint``, ``test`` and ``elab``
     - 28 min 55 s for the test command on two processors that no other
       job used, while layouts, synthesis, equivalence proofs and gate-level
       runs used the six other processors of the machine, of which ``make
       test`` took 1,218 s and ``make formal`` 426 s (``.ci/run``). The half
       hour is met there, and the ten minutes for ``lint``, ``test`` and
       ``elab`` are missed by the test step, which runs the testbenches in
       both simulators and the mutants (370 s).

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Reason
   * - Waived mutants, and mutant proofs that rest on rules checked in
       simulation
     - Two rows of ``dv/mutants/mutants.csv`` are waived. m51 (``<=`` for
       ``<`` in the item loop of ``vol_ingest_whiten``) has no finished
       proof, because two cut proofs and a sequential miter of the whole unit
       from reset gave no answer. m67 (``&&`` to ``||`` in the rebuild
       factors of ``vol_llr_cost``) has a cut proof of ``vol_llr_cost`` with
       a mask of the factors that no reader takes, which ``make test`` runs.
       Beyond that it rests on the rule that ``vol_trellis_mac`` routes a
       rebuild factor only for a step that marks a rebuild at the layer count
       of the record that wrote it. The testbench checker
       ``dv/tb/vol_tb_table_check.sv`` checks that rule in every top-level
       simulation, so a job shape that no test runs is not covered. Two
       proofs of the table assume an environment rule that the design
       asserts in simulation and no formal proof covers. m85 assumes the
       credit rule of ``vol_llr_out``, and m19 rests on the sweep grid proofs
       of ``make formal``, which take the lanes to return every sweep pass
       header after the lane latency, as ``vol_trellis_lanes`` and
       ``vol_trellis`` assert (``dv/mutants/README.rst``).
   * - Undefined values in the mutant proofs
     - The cut proofs of ``dv/mutants`` set every undefined (x) constant of
       the miter to 0 in both copies before they prove it. Each proof
       therefore holds for that one choice of the values that a branch leaves
       unassigned or that a read past the end of an array returns, and the
       runner prints the number of such bits for every proof (up to 1,028, in
       m67). An output port that a register drives directly is left undriven
       by the cut in both copies and compared as 0 (m70).
   * - Noise-free outer points below the DR-1 edge SNR
     - ``tb_outer_points`` passes at seeds 1 to 3 with the S11.10 channel. A
       model run outside the make targets, over 600,000 two-layer 256-QAM REs
       at a per-layer ``|h|^2/N0`` of 6.9, found 17 bits of noise-free outer
       points with the wrong sign, because each depth rounds its
       quadratic term to 4 fraction bits (0.94 LLR units per step at ``m = 1``
       and ``LLR_SCALE`` 15) and the bias cost of level 13 rounds by a fixed
       -0.27 step. Metrics in U16.6 (``MetricW`` 22, with the roundings of the
       lanes, cost tables, thresholds and ``K_out`` moved by two bits) removed
       them in a trial copy of the model, which is not committed. The change
       touches every unit from ``vol_mf`` to ``vol_llr`` and is not made.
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
       ``DELTA`` 16, 11 at 0x400, in a model run outside the make targets). The
       pivots are floored and flagged as specified, and the RTL matches the
       model, but such a group's LLRs are not those of exact whitening.
   * - Unknown values in the equivalence references
     - No read of the design can pass the end of its array in the netlist.
       The references of ``make pnr-equivalence`` still name unknown values
       at reads whose index has more bits than its array needs, where a
       unique case or a test beside the read keeps the index in range (the
       Gram entries of ``vol_chol_ring``, the diagonal of
       ``vol_ingest_whiten`` and the lane tables of ``vol_sweep``), and at
       the empty default of a choice whose conditions synthesis finds
       exclusive (``vol_dma``, ``vol_gram``, ``vol_ingest``, ``vol_chol``,
       ``vol_llr``, ``vol_sweep`` and ``vol_seq``). Every proof holds these
       values free and passes only where none of them reaches an output or
       a register, so the routed netlists of the proved units and blocks do
       not depend on them. Simulation still gives x there if a later change
       lets such a read go out of range.
   * - Timing margin
     - Every unit synthesized alone meets 3,125 ps by the synthesis tool's
       layout estimate, with 2 to 802 ps to spare, and the full design meets it
       with 47 ps (``make synth-units`` on an earlier version, ``make
       synth``). With ideal clocks and unbuffered wires before repair the worst
       paths miss: in the full design by 370 ps in the slice sums of the cost
       stage in ``vol_llr`` (``u_slice.select1_q`` to ``u_slice.sum_q``), and
       in the units alone, on the earlier version,
       by 365 ps in ``vol_trellis``, 342 ps in
       ``vol_chol``, 297 ps in ``vol_sweep`` (from its input ``res_pass_i`` to
       its output ``lane_o``), 244 ps in ``vol_gram``, 242 ps in ``vol_llr``,
       212 ps in ``vol_mf``, 177 ps in ``vol_ingest``, 146 ps in ``vol_mon``
       and 117 ps in ``vol_seq``. After routing, every unit and trellis block
       meets 3,125 ps at the slow corner, with 245 ps or more to spare
       (``make pnr``, table in ``doc/architecture.rst``), so these figures are
       not a timing verdict.
   * - Logic after a macro read in the sweep
     - The sweep builds the level tables of a lane slot from the read data of
       its line and slice stores in the same cycle, which breaks the rule
       that no logic follows a macro read. The unit meets 3,125 ps by the
       layout estimate with 11 ps to spare (``make synth-units``), but the
       macro's output delay sits on that path.
   * - Drain of the factor unit's output queue
     - The head of the output queue of ``vol_chol`` reads one ordering per
       cycle, so a queue that backed up behind the factor buffer drains at one
       entry per ``NT + 1`` cycles instead of one per cycle. No throughput test
       shows a change, but the margin at one estimate per 4 cycles is one
       cycle at ``NT = 2``.
   * - Working matrix store of the factor ring
     - The store of the working matrix block has 16 words of 315 bits for 13
       slots, because the slot index has 16 values. At 13 words it would stay
       in registers under the wrappers' 4,096-bit threshold. At 16 it takes 5
       ``fakeregfile_64x64`` at a quarter of their depth and saves about 4,400
       registers (``make synth-units``).
   * - Factor pivots biased upward
     - The factor ring lowers the interpolated inverse pivot by 3, so that
       the error of the inverse square root only raises later pivots (Factors
       in ``doc/architecture.rst``). The rounding of the rows can still move
       a pivot either way. The relative error of the inverse pivot grows from
       at most 4.3e-5 of either sign to at most 1.33e-4, always below. The
       worst factor error of the unit test is 0.225 of its bound at seed 1
       (``make test``, ``chol_accuracy``). The pivot of a nearly
       collinear layer is therefore mostly slightly too large, and such a
       layer is erased at a slightly lower true pivot than exact arithmetic
       would give.
   * - Gate-level runs without timing
     - ``make gate-level`` runs the netlist with the cell models' specify
       blocks off and without SDF, so it shows logic and reset behaviour only.
       Timing rests on the synthesis tool's estimate until the block is
       routed. The netlist has run the test ``modes`` at seeds 1 to 3 and
       the default tests at seed 1, except ``bus_error_more``, which
       cannot run there because it watches an internal handshake of the RTL.
       It fails at once when you select it. The trellis, linear, whitening,
       stress, fault and dense tests have not been run on the netlist, and
       the default tests take 38 minutes there (``make gate-level``, see
       ``dv/tb/README.rst``).
   * - Configuration of the stitched units
     - ``make gate-level-routed`` checks every port of every unit instance by
       name and width, and that every unit box of the glue carries the same
       ``Cfg`` value. It cannot read the configuration that a unit netlist
       was synthesized with, because the netlist keeps none. ``make pnr``
       synthesizes every unit with the configuration of the layout build, so
       a unit netlist of another configuration with the same port widths
       would be found only by the test itself.
   * - Reset check by pin name
     - The gate-level reset check lists the registers with a ``RESETN`` or
       ``SETN`` pin, which are every register with the asynchronous reset of
       the house style (7,186 in the synthesized layout netlist, ``make
       gate-level``). A register reset through its data input would not be
       listed. Note that all but the synchronizer's own registers sit behind
       the reset synchronizer, which keeps them in reset for two cycles after
       ``rst_ni`` rises, so the check one cycle after release reads their
       reset values. The second check, one cycle after the internal reset
       ends, sees them after their first clock edge in operation.
   * - Bounds after a write error by reading only
     - A write error takes effect in the 2nd to 17th cycle after its
       response, and the failing job presents at most 7 LLR addresses after
       it (section Bus errors of ``doc/interface.rst``). The upper bounds
       follow from the queue depths of the memory master. No test is built
       to hold a taken response behind dropped bursts or a full report
       queue, or to queue addresses behind the failing burst. The testbench
       fails a run in which a beat accepted more than 8 cycles after the
       failing response writes an LLR byte of the job. That is tighter than
       the rule, because a beat presented before the error takes effect
       keeps its strobes until it is accepted, so a slave that holds
       ``w_ready`` low for long enough at that point would fail the check.
   * - Time limit of ``trellis_ctx_order``
     - The proof stops at the limit of 3,600 s in its file. In a run of
       ``make formal`` on the shared machine at a load average of 14 to 46 it
       passed after 56 min 48 s, more than half of it in reading the design.
       On a machine as loaded it can end as a time-out, which fails ``make
       formal``. In the two-processor ``.ci/run`` measurement it took 285 s.
   * - Arc of XOR2 and XNOR2 left out at the fast corner
     - The fast-corner library of the platform gives ``XOR2x1``,
       ``XOR2x2``, ``XNOR2x1`` and ``XNOR2x2`` an unconditional timing arc
       from each input to Y besides the two arcs for the other input low and
       high, and the slow-corner cells, to which the netlist is linked, have
       only the two conditional arcs. The timer leaves the unconditional arc
       from A out at the fast corner and times pin A with the other two. At
       every entry of its delay tables the arc left out is no faster than
       the faster of the two, so leaving it out does not make a hold slack
       through pin A optimistic. One such path was reported by hand on an
       earlier layout of ``make pnr``: hold through pin A of the single ``XOR2x2``
       of ``vol_csr`` at the fast corner, met with 77.6 ps. The timer warns
       of no arc from B, and which of the fast library's three arcs from B
       it times was not checked. The routed netlists of the previous layouts held 1,170 of these
       cells in ``vol_ingest``, 1,102 in ``vol_mf``, 1,068 in ``vol_llr``,
       932 in ``vol_trellis`` (520 in its array block, 410 in its search
       block and 2 in its top), 696 in ``vol_chol``, 469 in ``vol_sweep``,
       363 in ``vol_gram``, 70 in ``vol_seq``, 53 in ``vol_dma``, 23 in
       ``vol_mon`` and 1 in ``vol_csr`` (``make pnr``).
   * - Layer queue of ``vol_llr`` at its grant in linear mode
     - Linear REs take slots of the layer queue of ``vol_llr_out`` under the
       grant of the lane REs, so at most 20 of its 21 slots are held. Its
       assertions check this in every top-level run (``make test``), but no
       test holds the write channel off for long during a linear job, so no
       run drives the queue to its grant in linear mode.
   * - Signed fields of a type parameter in Verilator
     - Verilator 5.052 dropped ``$signed`` on a field of a packed struct that
       a module took as a type parameter, so ``tb_chol`` failed in Verilator
       and passed in the simulator while the factor ring was being split into
       files. The submodules of ``vol_chol_ring`` therefore take named-width
       arrays, and the matched-filter types live in ``vol_mf_pkg``. A later
       module that does signed arithmetic on such a field can meet the same
       fault, which only a test in both simulators shows.
   * - A priori input of other bits at the metric ceiling
     - A bit's output does not depend on its own a priori LLR beyond
       rounding (Architecture, LLR output), but it moves with the a priori
       LLRs of the other bits, as max-log does, and where the ceiling of
       2^20 - 1 cuts their costs it moves differently from an unsaturated
       max-log. The ceiling keeps the costs of the reference layer whole
       only. It can cut the costs of the layers before it in a trellis
       survivor, the costs of the sliced layer at the depth-2 pass of exact
       mode, and, in both, the other axis's costs of the same layer through
       the distance. ``prior_ceiling`` compares each job with and without a
       priori input. It holds every bit to the run without a priori input in
       the one-layer QPSK jobs of linear mode, where each axis keeps its own
       minima, and holds the bits for which the model moves to the model
       alone in exact and trellis mode. At two layers and 256-QAM the
       comparison is not made at all (``dv/test_plan.rst``). No bit of the
       one-layer QPSK jobs moves (``make test``, ``tb_prior_ceiling``).
   * - Own a priori LLR under the purge
     - With ``PURGE_EN = 1`` the threshold ``T_t`` holds the reference
       layer's prior cost at the nearest symbol, and a shared step takes the
       larger threshold of its pair, so a bit's own a priori LLR can change
       which paths are purged and move its output (Architecture, LLR
       output). The model's self-test with the purge on (trellis, ``NT`` 2 to
       4, far samples and clamped noise levels) moves 36 of 6,480 outputs by
       more than 1, by up to 58 (``make test``, ``test_model``). ``prior_own`` runs its trellis jobs with the
       purge off, where no output moves by more than 1.
   * - Saturation of the cumulative counters
     - The 32-bit counters saturate at 0xFFFFFFFF. That takes 2^32 events,
       so no test reaches it, and the saturation rests on reading
       ``vol_mon``.
