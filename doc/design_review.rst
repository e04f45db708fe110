Design review
=============

The plan of the block was reviewed before design work by reviewers who had
only the requirements and the plan. They worked concrete cases through it and
reported the faults they could show. A second reading of the plan added five
more cases (R2-1 to R2-5). The change that took the factors off the per-RE
records (the three read ports of ``vol_chbuf``, the table lines of
``vol_llr`` and the Gram unit's early header) was reviewed the same way from
the requirements and ``doc/architecture.rst`` alone, which added R3-1 to
R3-3. Its review worked the ports and the release against short groups,
port contention at the densest shapes, the store slots, mode changes, a
poisoned job and a reset, and found no other fault. The reorganization of
the stores, registers and wide controls (the result store of ``vol_mf``,
the row stores of ``vol_chol``, the layer queue of ``vol_llr``, the single
lane input register, the sweep's table stores and the partial sum update
recomputed from path symbols) was reviewed the same way, which added R4-1
to R4-9. None of them was a fault of the RTL. Each was a rule that the text
left open, and the RTL's rule is now written down and checked by an
assertion or a test. The write path that presents data before its address
handshake, the lowered inverse pivot of the factor ring and the smaller stores
of the trellis drive were reviewed the same way, from the requirements,
``doc/architecture.rst`` and ``doc/interface.rst``, which added R5-3 to R5-8.
R5-1, a fault of the RTL, came from a reading of the interface against the
AXI4 rules, and R5-2 from the factor checks. R6-1 to R6-5 came from the
layouts and equivalence proofs of the units, and each fix was measured by the
layout or proof that had failed. R7-1 to R7-5 came from runs of the
released block at its ports and from a reading of its constraints and lint
waivers. The tests named for R7-1 to R7-3 failed before their fixes. R8-1
came from a run of the block at its ports, and the change of the lane
metrics that fixes it was reviewed from the requirements,
``doc/architecture.rst`` and the model alone, with numbers from the model,
which added R8-3 to R8-5. R8-2 came from the model's self-test of the
change. The table gives each failing
case, its severity, the fix or the reason for none, and the test or run that
covers it. A test named as "planned" does not exist yet, and its finding is
open until it runs.

.. list-table::
   :header-rows: 1
   :widths: 6 8 36 30 20

   * - Id
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - DR-1
     - high
     - The loaded Gram matrix makes the search MMSE-extended. With one layer,
       256-QAM, ``|h|^2/N0 = 10`` and a noise-free symbol at I level 15, the
       unconstrained estimate is 13.64 and the b6 LLR favours level 13.
     - A per-level bias cost ``mcq2 ((L-1)^2 - a^2)`` enters the cost tables,
       and the decision-feedback target is scaled by ``kappa``.
     - ``test_model`` outer-point case per modulation and ``check_demod``
       (single-layer signs against py3gpp and NumPy, in exact and linear
       mode), both in ``make test``. ``tb_outer_points`` runs noise-free outer
       points of every modulation at one and two layers at the top level and
       passes at seeds 1 to 3 since the scaled channel has ten fraction bits.
   * - DR-2
     - high
     - Factors scaled by ``2^-e`` with an unscaled matched filter collapse the
       decisions inward when ``N0 = 1/16``.
     - The matched filter is scaled by ``4^-e``, so targets and metrics are in
       lane units.
     - ``n0_sweep`` in ``tb_top_sim``: N0 over eight powers of four (4^6 to
       4^13), bit-exact, signs against the double-precision path.
   * - DR-3
     - medium
     - Linear-mode metrics in LLR units are scaled again by ``K_out``.
     - Linear metrics are formed in ``m D`` units like the lanes.
     - The DR-3 block of ``test_model`` compares linear and exact mode on
       well-conditioned REs with N0 over eight powers of four, three points
       each, and ``tb_linear_sim`` checks linear jobs at ``NT`` 1 to 4
       bit-exact against the model.
   * - DR-4
     - medium
     - Trellis minima taken over all orderings mix metrics with different
       rounding, so the exhaustive comparison passes by construction.
     - A layer's LLRs come only from its reference ordering, and the
       exhaustive reference uses that ordering's metric.
     - ``test_model`` compares the search with the model's exhaustive
       reference (QPSK at ``NT`` 2 and 3, 16-QAM at ``NT`` 2, purge off,
       ``U*P >= M^(NT-1)``), and ``tb_trellis_jobs`` (test
       ``trellis_exhaustive``) checks the RTL against that reference at the
       top level.
   * - DR-5
     - high
     - A reset with bursts outstanding while the memory is not reset lets stale
       beats corrupt the next job.
     - ``rst_ni`` is also the reset of both bus interfaces, and the memory must
       be reset with the block.
     - ``tb_reset`` in ``tb_top_sim``, ``tb_top_random`` and
       ``tb_top_verilator``: reset with read bursts and a write burst open,
       memory reset too, an APB access in the first cycle, then a bit-exact
       job.
   * - DR-6
     - high
     - After a bus error the job stops issuing, detection waits for samples
       that never come, and the queue stops.
     - Remaining records are delivered zero-filled and poisoned, writes are
       dropped, and the job ends at its normal time with its code.
     - ``tb_dma`` error cases and ``tb_bus_error`` (SLVERR and DECERR on a
       sample read and an LLR write, next job bit-exact) and
       ``bus_error_more`` (an error on the next job's channel read during the
       current detection, and ``CYCLES`` equal to a clean run).
   * - DR-7
     - high
     - Job-end state looked up by chbuf half is overwritten by the next-but-one
       job, and a malformed job either ends out of order or delays the next
       preparation.
     - A job sequence number on every command and an in-order job-end FIFO as
       deep as the queue. A malformed job takes no group.
     - ``tb_stream`` (four jobs with 90 to 120 cycles of latency, every
       status record) and ``tb_malformed`` (good, malformed and good in a row,
       codes, error log and order). ``tb_malformed_timing`` compares the third
       job's ``CYCLES`` and status-write cycle with a good-good stream.
   * - DR-8
     - high
     - A drain at every group boundary costs 5.33 cycles per RE at one symbol.
     - No drain between groups. Every item carries its job fields, and a half is
       released after its last read.
     - ``tb_throughput`` prints cycles per RE at NSYM 1, 2 and 14.
   * - DR-9
     - high
     - Preparation at 8 cycles per estimate caps a density-1, one-symbol job at
       8 cycles per RE.
     - Preparation takes one estimate (both orderings) per 4 cycles at
       ``NT <= 2``.
     - ``tb_throughput`` prints cycles per RE at densities 1, 2 and 4, and
       ``tb_short_streams`` checks NSYM 1 at each density.
   * - DR-10
     - high
     - The 4.5 cycles/RE target measured over a stream hides the head and tail
       of a single job (about 4.76 cycles/RE alone by the plan's estimate,
       5.111 measured by ``make test`` in ``tb_throughput``).
     - Not adopted as the definition. The target is measured over 16
       back-to-back jobs, and the single-job time is reported beside it.
     - ``tb_throughput``: 16 back-to-back use-case-1 jobs against 4.5
       cycles/RE, and one job alone, reported beside it.
   * - DR-11
     - medium
     - An LLR unit taking 16 candidates per cycle needs 64 cycles per RE at
       four layers and 256-QAM.
     - Per-PAM minima are taken from every lane's metric in each cycle.
     - ``tb_trellis_throughput``: ``U = P = 1`` at 4x4 64-QAM and 256-QAM
       against the slot of 12 cycles.
   * - DR-12
     - medium
     - A (4,4,4) slot of 16 cycles leaves no margin against the target.
     - The slot is its 12 lane passes.
     - ``tb_trellis_throughput``: 16 back-to-back (4,4,4) jobs at 4x4
       16-QAM against 16 cycles/RE.
   * - DR-13
     - medium
     - ``N0_FLOOR = 0`` with a zero covariance gives ``N0 = 0`` and no scale.
     - ``N0_FLOOR`` and ``COV_LOAD`` have hardware minimums above zero.
     - ``tb_regs`` writes 0 to both and reads the minimums back, and
       ``tb_stress`` runs a zero covariance and a zero channel column in
       exact, trellis and linear mode against the model.
   * - R2-1
     - high
     - Two-layer exact mode with a strong prior on the sliced layer: the slice
       picks the wrong level, and the LLR favours -1 by 11.0 where exact
       max-log favours +1 by 8.0.
     - The slice compares the decision-feedback target with thresholds from
       the lower envelope of the quadratic term plus the level costs of each
       axis, prior included, so it finds the exact minimum over the sliced
       layer. Without a priori input the thresholds are the midpoints.
     - ``review_cases`` (``dv/python/check_review.py``) runs the case and 200
       random REs with strong priors on the model against exhaustive max-log,
       and ``tb_lanes`` and the top-level tests check the RTL against the
       model bit for bit.
   * - R2-2
     - high
     - With a zero covariance the whitening gain undoes the N0 clamp, so LLRs
       are 65 times too confident.
     - When the clamp acts, the difference to the floor is added to the
       covariance diagonal before whitening (rule in ``doc/architecture.rst``).
     - The whitening block of ``test_model`` (a zero covariance with the
       clamp gives ``W = I``, and the job gives the LLRs of white noise at
       ``N0_FLOOR``), ``tb_whiten_sim`` and the top-level ``tb_whiten``.
   * - R2-3
     - high
     - A group's context is overwritten by the next-but-one group while its
       last REs are still in the pipeline, so their LLRs use the wrong scale.
     - Job fields travel with every RE. Each detection unit reads the group
       constants with the entry through a ``vol_chbuf`` port that follows the
       group it is in, and a half is released only after the last port has
       read the group's last RE.
     - ``context_reuse`` in ``tb_top_sim``: three one-group jobs with LLR
       scales 8 and 2 under write responses 300 to 600 cycles late,
       bit-exact.
   * - R2-4
     - high
     - A rounded covariance that is not positive definite makes a whitening
       pivot negative.
     - Whitening pivots are floored at the loading, with a flag and a counter
       (rule in ``doc/architecture.rst``).
     - The whitening block of ``test_model`` (rank-one covariances rounded
       to coarse mantissas are flagged exactly when a double-precision pivot
       falls below the loading), ``tb_whiten_sim`` (hostile covariances) and
       the top-level ``tb_whiten`` (covariances that are not positive
       definite, ``WHITEN`` and ``CNT_WHITEN`` against the model).
   * - R2-5
     - high
     - Groups of 48 and 12 subcarriers alternating at one symbol make detection
       wait 144 cycles per pair of groups.
     - The preparation of a half starts during the last symbol of its
       occupant, and ``vol_chbuf`` writes each entry after its last read.
       Ingest and the factor unit take the next group while the current one
       streams, and the group record is read up to two groups ahead. This
       removes the wait at one estimate per 2 and 4 subcarriers but not at
       one per subcarrier (``doc/known_issues.rst``).
     - ``tb_short_streams`` (``make test``): 16 jobs of NSC 48, 60 and 96
       at NSYM 1 and densities 1, 2 and 4 against 4.00 cycles/RE between
       the first and last job end, and ``short_groups`` in ``tb_top_sim``.
   * - R3-1
     - high
     - With groups of three estimates, ports 0 and 1 run into the next group
       of a half while port 2 is held by write backpressure, and read its
       first entries. If the group constants reached ``vol_chbuf`` only at the
       release of the older group, those reads would take the older job's
       noise exponent and ``mcq2``.
     - The specification said so, but the RTL already sends the constants as
       soon as ``vol_chol`` forms them, into the slot of the half's newer
       group, and a read of the newer group waits for both its entry and its
       constants. The text of ``doc/architecture.rst`` now says this.
     - ``tb_chbuf_sim`` and ``tb_chbuf_verilator``: ports 0 and 1 read ahead
       into the next group of a half some 2,000 times per run, and every
       response's constants are compared with those of its own group.
       ``chbuf_owner`` (``make formal``). ``tb_dense`` (``make test``): jobs of
       different modes and noise levels back to back under random
       backpressure.
   * - R3-2
     - medium
     - When prep waits for memory, a group's header can reach ``vol_gram``
       only one or two cycles before its first estimate, fewer than the two
       cycles it needs for the loading, and no group is open to close.
     - An estimate waits until its group is open, and ``vol_gram`` opens a
       group as soon as its loading is formed when no group is open. This
       was the RTL's behaviour, and the specification now states it.
     - The gap-free group switch test of ``tb_chol`` (headers offered early
       and late, NT 1 to 4), and ``tb_short_streams`` at NSC 12, where prep
       waits for memory (``make test``).
   * - R3-3
     - low
     - The specification bounded the group contexts of ``vol_ingest``
       before their first token to three, but the prep command rule allows
       four (groups ``a``, ``b``, ``z`` and the one after ``z``).
     - The bound is four, which is the depth of the context FIFO of
       ``vol_ingest``. The text now says four.
     - The FIFO's push assertion (``assert_push_has_room``, bound into every
       ``vol_dma_fifo``) in every top-level run, and ``tb_short_streams``
       at NSC 12 (``make test``).
   * - R4-1
     - medium
     - Trellis at ``NT = 2`` and one estimate per subcarrier, with the output
       queue of ``vol_chol`` full because ``vol_chbuf`` frees entries late.
       If a factor slot took its next estimate in the visit of the old
       estimate's last step, the new estimate's depth-1 and depth-2 rows
       would overwrite the saved pivots before the old estimate retired.
     - No change of the RTL. A busy slot takes a new estimate only in the
       visit that retires the old one, and an estimate retires only as the
       oldest in the ring with a free output entry, so a full queue stalls
       the ring's input. The rate holds, because 13 slots each take one
       estimate per 52 cycles at ``NT = 2``. "Factor ring storage" now
       states the rule.
     - Assertions in ``vol_chol_ring`` that a slot takes an estimate only at
       retirement and that no row lands on a slot between its estimate's
       last row and retirement. ``tb_chol``: the write ready held low for
       300 cycles mid-group at ``NT = 2`` trellis and exact and at ``NT =
       4`` (``make test``).
   * - R4-2
     - medium
     - An ``NT = 4`` estimate followed without a gap by ``NT = 1`` and
       ``NT = 2`` estimates. If estimates left the ring out of entry order,
       the 32 entry places of ``vol_chol`` could wrap onto the last ``NT =
       4`` estimate while it waits for ``vol_chbuf``.
     - No change of the RTL. The ring retires strictly in entry order and
       the output queue writes in order, so the places in use are one run
       of at most 13 estimates in the ring and 6 retired ones. The text now
       gives this bound of 19.
     - Assertions in ``vol_chol`` that a place is taken only when free and
       that the run holds at most 19. ``tb_chol``: ``NT = 4, 1, 2, 4, 2, 1``
       groups back to back with the write ready held low at the last ``NT
       = 4`` entry, which reaches 19 places (``make test``).
   * - R4-3
     - medium
     - At ``NT = 3`` five steps sit at depths 1 and 2, and the symbol store
       of the partial sum update holds four sets per context. A fifth set
       written at ``4 ctx + step`` would land in the next context's depth-1
       set.
     - No change of the RTL. Only steps 0 to 3 write a set, at ``4 ctx +
       step``, and step 4 at ``NT = 3`` is never written, because its
       children are last-depth steps and never enter the update. The text
       now says which sets are stored.
     - An elaboration check that the parent of every update step past depth
       1 is below 4 at every ``NT``, and the assertion that a read set index
       is below 4. ``tb_trellis`` and ``tb_trellis_jobs`` (``make test``).
   * - R4-5
     - medium
     - A trellis RE followed by an exact ``NT = 1`` RE. If the sweep took the
       lanes in the cycle after the drive's last pass, its metrics would
       reach ``vol_llr`` before the trellis RE's final pass.
     - No change of the RTL. The owner changes only when an RE of the other
       mode waits and the current owner is idle: the drive after its last
       context is released by the last final pass leaving
       ``vol_trellis_out``, the sweep after its last depth-2 result. The
       per-lane owner copies load in the cycle of the switch, in which the
       new owner is offered its first RE, and an empty unit issues no pass
       in that cycle. The text now states the handover.
     - Assertions in ``vol_trellis`` that no result of one owner arrives
       while the other owns the lanes and that the lanes are empty at a
       switch. ``tb_trellis``: 16 single trellis REs, each followed by an
       exact RE of one and then two layers (``make test``).
   * - R4-7
     - low
     - The text said the drive issues the lowest depth first without saying
       whether per pass or per step. Per pass, a step of the next RE could
       cut into the passes of a last-depth step at 64-QAM.
     - No change of the RTL. A new step is chosen only after the last pass
       of the current one, and the text now says so.
     - The drive's assertion that passes of a step are consecutive, now also
       checking an unchanged step and a pass count that rises by one, in
       ``tb_trellis``, ``tb_trellis_jobs`` and ``tb_trellis_shapes``
       (``make test``).
   * - R4-8
     - low
     - Read literally, the factor slots of a depth-1 step included the
       diagonal, so part 0 would have carried ``l_22 x``.
     - No change of the RTL. A factor slot for a column above the step's
       depth carries no factor, and its term is zero. The text now says so.
     - An assertion in ``vol_trellis_mac`` that such slots carry no factor.
       ``trellis_exhaustive`` in ``tb_trellis_jobs`` (``make test``).
   * - R4-4
     - medium
     - The unit figures of ``doc/architecture.rst`` did not add up and mixed
       runs from before and after the trellis update changed, so the text
       could not show whether the register and macro budgets were met.
     - The synthesis section now gives the full design and every unit from
       one version. That version met the register budget and missed the
       macro budget (202 against 160), which R5-4 closed.
       ``doc/architecture.rst`` gives the figures of this version.
     - ``make synth`` and ``make synth-units``.
   * - R4-6
     - low
     - The text bounded the output queue of ``vol_llr`` by the grant of
       lane REs only, and linear REs also take its slots. With the write
       channel held off in an ``NT = 4`` linear job, a 22nd RE would take a
       slot whose layers are still unread.
     - No change of the RTL. A linear RE starts only with the lanes empty,
       under the same grant, and within the same limit of 16 REs in flight,
       and the grant counts every slot that holds layers, so at most 20 of
       the 21 slots are ever held. The text now states the grant for both.
     - Assertions in ``vol_llr_out`` that no slot is written while it holds
       unread layers and that at most 21 are held, in every top-level run
       (``make test``). No test holds the write channel off for long during
       a linear job, so the queue is not driven to its grant there.
   * - R4-9
     - low
     - The trellis synthesis text named the drive's step buffers as nets of
       5,832 and 3,190 pins and, a paragraph later, no net over 1,280.
     - The step buffers load every cycle, with kept copies of their load
       enable, and the Synthesis section of ``doc/architecture.rst`` now
       gives the widest net of the full design apart from the reset.
     - ``make synth``.
   * - R5-1
     - high
     - A slave that holds ``AWREADY`` low until it has seen ``WVALID``, which
       AXI4 allows. The write path presented a burst's data only after the
       slave had accepted its address, so both sides waited and the job
       hung. The testbench's slave accepted every address on its own.
     - The write engine loads a burst as soon as its address is queued. Data
       stays in address order, at most two bursts ahead of the address
       handshakes, and every beat of a burst is still buffered before its
       address is issued.
     - ``dma_wr_bmc14`` (``make formal``), whose progress property fails on
       the old write path, and a slave mode of the top-level testbench that
       holds the address until it has seen the burst's data (``make test``).
   * - R5-2
     - medium
     - Three layers at high SNR with layers 0 and 2 nearly collinear
       (``tb_chol``, seed 1, ordering (1,2,0)). The inverse square root
       erred by up to 2.42 LSB above and 1.47 below, which moved a Schur
       update by about 4,650 LSB against a true pivot of 4,757. The pivot
       fell to the floor, and ``L^H L`` missed the Gram matrix by 143 times
       the stated bound.
     - The factor's inverse pivot is the interpolated one lowered by 3, which
       is always below the exact value, so rounding only raises later
       pivots. The stated bound is unchanged.
     - ``chol_accuracy`` and ``factor_bound`` at seeds 1 to 3
       (``make test``, ``make seeds``), and the sweep of the inverse pivot
       over every mantissa in ``test_model``.
   * - R5-3
     - medium
     - Read from the text alone, a write burst of a job that already had an
       error took a tracker entry but sent no address, and nothing said when
       that entry left the tracker. If it waited for a response, the job
       would never end and every later job would wait behind it. If responses
       were matched in order, the next job's response would be charged to it.
     - No change of the RTL. A dropped burst's entry expects no response and
       leaves the tracker at its head once its beats are popped, and
       responses are matched to the entries that sent an address. The text
       now says so, and which bytes a failing job writes.
     - ``tb_faults`` and ``bus_error`` (``make test``): an LLR write error in
       the middle job of three, after which every job must end with the
       ``CYCLES`` of the clean run and the next job must be bit-exact.
   * - R5-4
     - medium
     - The stores added up to 202 macros (``make synth``) against the budget
       of 160. Seven stores sat in ``fakeregfile_32x46`` at half their depth,
       and the survivor sets and targets of the trellis drive kept 2,192 and
       896 bits per word where a step reads 1,264 and 56.
     - The wrappers charge every instance 600 um^2 beside its footprint with
       the halo, which moves those seven stores to ``fakeregfile_64x64``
       (20 macros fewer). The drive keeps part 2 of a set only for the split
       steps, in a single-port store with one buffer, and each step's own
       target two to a word (23 fewer). The shape rule is now written in
       Stores.
     - ``make synth``: 159 macros. The drive's assertions on its new store
       order, the trellis benches and ``trellis_ctx_order`` (``make test``,
       ``make formal``).
   * - R5-5
     - low
     - The factor text claimed that every later pivot errs upward. At a load
       of 6 with ``A_11 = A_22 = 265,038`` and ``A_21 = 265,032``, ``l_21``
       rounds up and the depth-1 pivot comes out as 6 against an exact 12.
     - No change of the arithmetic. The text now limits the claim to the
       part of the error that comes from the inverse square root and gives
       this case. The stated bound on ``L^H L`` holds there.
     - ``chol_accuracy`` and ``factor_bound`` (``make test``).
   * - R5-6
     - low
     - The text gave the excess of the interpolated inverse square root as at
       most 2.42, and ``d = 4,781,768,703`` gives 2.4209.
     - The text now says 2.421. The lowering by 3 still covers it.
     - The sweep of the inverse pivot over every mantissa with the worst
       truncation in ``test_model`` (``make test``).
   * - R5-7
     - low
     - The full-design figures and the store table mixed a run from before
       the drive's store change with rows from after it.
     - ``make synth`` and ``make synth-units`` were run again on one version,
       and the README, the store table and ``doc/known_issues.rst`` now give
       those figures.
     - ``make synth``, ``make synth-units``.
   * - R5-8
     - low
     - The text gives no table of the trellis steps with their pairs and
       parents, and does not say whether depths count from 0 or 1 in each
       section. Nor does it say in which cycles the step choice, the take and
       the part-2 read fall, how many address handshakes follow a write
       error, or which steps write symbol sets at ``NT = 3``.
     - No change of the RTL. In ``doc/architecture.rst``, Notation now
       counts depths from 1 in every section, Search steps gives the step
       table with pairs, parents and lane parts, Step issue the cycles of
       the search, the take and the reads (part 2 included), and Partial sum
       update the steps that write and read symbol sets at every ``NT``.
       Section Bus errors of ``doc/interface.rst`` bounds the effect cycle
       of a write error and the addresses of the failing job after it, from
       the queue depths.
     - The drive's assertions on the part 2 port, the target and part 2
       words and the passes of a step, the update's assertions on stored
       parents and set reads, and the step table checks at elaboration, in
       ``tb_trellis`` and every trellis run (``make test``). The testbench
       checks at most 7 addresses of the failing job after its write error
       (``bus_error``, ``bus_error_more``, ``faults``). No test holds a
       write response, so the effect bound rests on reading.
   * - R6-1
     - high
     - ``vol_trellis`` did not route as one block at 64 lanes. Its 494,315
       cells and 48 register file and SRAM macros, whose signal pins all lie
       on one edge, ended detailed routing with 2,220 violations at the
       macro pin edges (first layout), and with the macros in columns at the
       core edges global routing stopped, with 12,956 nets crossing a 116 um
       strip beside 20 of them (second layout). The stores of the drive and
       the MAC array and the wide metric buses of the lanes met in one place.
     - The unit is laid out in two blocks and a top. ``vol_trellis_search``
       holds the drive and the MAC array with all 48 stores, and
       ``vol_trellis_array`` the lanes, the selection, the last depth and the
       final passes, so that the metric buses stay inside one block. The top
       holds the mode control and places both blocks side by side, and every
       net between them is routed at the top. The pins of the blocks stand
       on matching slots across the channel between them. In the search
       block the macros stand in six columns in the left part of the block,
       each column in two stacks clear of a middle band, with their pins off
       the M5 tracks (R6-3). The RTL change is a regrouping of the instances
       of ``vol_trellis`` into the two new modules, and every test gives the
       same results as before.
     - ``make pnr`` and ``make pnr-equivalence`` of both blocks and the top,
       ``make gate-level-routed``, and every trellis test of ``make test``.
   * - R6-2
     - medium
     - ``vol_dma`` left 26 router violations on M5 along the pin edge of its
       column of four read buffer macros. A pair of M5 power stripes crossed
       the row ends 1.8 um in front of the pins, and its via stacks took the
       M4 tracks that the pins escape on. The 1,040 ports on the die edge
       behind the column brought their nets down over the macros into the
       same strip.
     - The read buffer macros stand on a diagonal, each in its own band of
       the core, with every pin edge placed so that the nearest stripe pair
       runs inside the halo in front of it. The ports keep off the die edge
       behind the write buffer column (``syn/layout_macros.tcl``,
       ``syn/config.mk``).
     - ``make pnr`` and ``make pnr-equivalence`` of ``vol_dma``.
   * - R6-3
     - medium
     - ``vol_chol``, clean in release 1.0, left 1,217 router violations at
       the pin edge of its right macro column once its netlist changed. An
       M5 track ran through every pin of that column, so the router dropped
       its vias onto the pins and padded the M4 ends into the power straps
       24 nm behind them. Whether a column's pins sat on a track depended on
       the die size alone.
     - A column whose pins face left moves left until its pins lie halfway
       between two M5 tracks (``syn/layout_macros.tcl``). Columns already
       clear stay in place.
     - ``make pnr`` and ``make pnr-equivalence`` of ``vol_chol``.
   * - R6-4
     - low
     - ``make pnr`` read no count of unrouted nets, so a layout whose router
       left a net without wire and reported no violation for it would pass.
     - The final report counts the signal nets of two or more pins that have
       no wire (``syn/layout_corners.tcl``), and ``scripts/pnr_report.py``
       fails on any such net or on a missing count. A net with a partial
       wire is left to the router's own open count.
     - ``make pnr`` of every unit.
   * - R6-5
     - medium
     - The equivalence proofs of ten units took the unknown values of their
       references as don't-care. Reads that can pass the end of an array in
       ``vol_chol``, ``vol_chbuf``, ``vol_llr_out``, ``vol_mf_result``, the
       trellis drive and the register arrays of the RAM wrappers let the
       netlist return any value there.
     - Those arrays are padded to their index range, and the register arrays
       of the wrappers read zero words above their depth. Every proof now
       holds the unknown values of its reference free, so it passes only
       where none of them reaches an output or a register.
     - ``make pnr-equivalence`` of every unit.
   * - R7-1
     - high
     - With ``APRIORI_EN`` 1, samples far from every candidate under a clamped
       noise level (``NT`` 1, ``NR`` 2, QPSK, covariance diagonal 1000,
       samples of deviation 8,000) drove every channel term to the metric
       ceiling. The bit's own prior cost was lost in the saturated sum, both
       minima read ``2^20 - 1``, and the output became ``-L_A``, the negation
       of the decoder's own belief, in exact, trellis and linear mode.
     - The rule that dropped the subtraction where the carrying minimum was
       at the ceiling was replaced by the metrics of R8-1, which keep the
       bit's own prior cost whole.
     - ``prior_ceiling`` and ``stress`` in both simulators.
   * - R7-2
     - medium
     - In a stream of ten short jobs (``NT`` 1, QPSK, NSC 24, NSYM 2) the
       status writes were presented 1,339 down to 8 cycles after their jobs'
       last LLR write responses. A status write could enter the sequencer's
       output register only when it was empty, and the memory master refused
       every command while its LLR command queue was full, so a finished
       job's end waited for LLR commands of later jobs.
     - Status writes have a channel of their own from the sequencer to the
       memory master, which takes one whenever it holds none. LLR commands
       and status writes also have types of their own.
     - ``end_order`` in both simulators, ``seq_end_order`` and
       ``dma_wr_bmc14``, and ``tb_dma``.
   * - R7-3
     - low
     - A lone job whose mode differed from that of the last lane job took
       its first RE one cycle later (``CYCLES`` 449 against 448), because
       the lanes changed owner only once an RE of the other mode waited.
     - The waiting RE is offered to the new owner in the cycle in which the
       lanes change hands. An empty unit issues no pass in the cycle in which
       it is offered an RE, so the owner copies still load before the first
       pass.
     - ``mode_history`` in both simulators, and ``tb_trellis`` (lone REs of
       random mode, each taken the same number of cycles after its offer).
   * - R7-4
     - medium
     - Each unit was signed off with a minimum input delay of 50 ps and a
       minimum output delay of 0 ps, so a path from one unit to the next was
       hold-checked only as the two port slacks less 50 ps, below every
       routed hold slack.
     - Inputs may change at the clock and outputs hold for 25 ps after it
       (``syn/layout.sdc``), so the budgets meet with up to 25 ps of skew
       between the registers of two units, which the README states.
     - ``make pnr`` of every unit.
   * - R7-5
     - low
     - The lint waiver of synchronous uses of the reset covered the whole
       design, and with the assertions compiled out it still hid the
       synchronizer's own chain, whose last stage shared one variable with
       the stages before it.
     - The released stage of the synchronizer is a variable of its own, the
       waiver names the released reset alone, and ``make lint`` runs the
       layout build once more without assertions and without the waiver.
     - ``make lint``.
   * - R8-1
     - high
     - Where the metric ceiling cut only part of a bit's own prior cost, the
       part that fitted reached the output. In a job of ``NT`` 1, ``NR`` 2,
       QPSK, exact mode, covariance diagonal 1000 and samples (20900, 12500)
       and (3700, -5600) at ``LLR_SCALE`` 128, bit 1 gave 42 and -41 for its
       own a priori bytes of +100 and -100 in place of 0, and a byte of +60
       on bit 0 erased its channel evidence of -41. The lanes and linear mode
       added the costs and the distance in one saturated sum, and the rule of
       R7-1 could only drop the whole prior.
     - The ceiling cuts the distance and the parent's distance only. The
       lanes add the costs of the layer after the ceiling, and the depth-2
       pass of exact mode adds its parent after it, so lane and final metrics
       are 22 bits (``FinalW``). Trellis survivors take the lane metric
       saturated at ``2^20 - 1``, which keeps their ranking and purge as they
       were. Linear mode adds the prior after saturating the distance, no
       cost entry can saturate, and the output stage subtracts every
       ``la_b`` (Architecture, Lanes, Exact mode, Last depth, Linear mode,
       LLR output). The lane compares its sum with a ceiling register in
       place of a constant, so no stage and no adder after the compare was
       added. The reference model follows the same rules.
     - ``prior_own`` in both simulators, the model's self-test of a bit's
       own byte alone in every mode, ``tb_lanes``, ``tb_trellis`` and
       ``tb_select``.
   * - R8-2
     - medium
     - The model's self-test of R8-1 with the purge on (trellis, ``NT`` 2 to
       4) moved 36 of 6,480 outputs by more than 1 with a bit's own byte, by
       up to 58. The purge threshold ``T_t`` is the metric of the
       nearest-symbol vector and holds the reference layer's prior cost, and a
       shared step takes the larger threshold of its pair, so a bit's own
       prior can change which paths are purged.
     - Not changed. The threshold is the one that the purge of the trellis
       search defines, and leaving the reference layer's costs out of it
       would not cover a shared step, whose partner ordering holds them at an
       earlier depth. Architecture, LLR output, states the exception, and the
       known issues list it.
     - The model's self-test prints the purge-on figures. ``prior_own`` runs
       its trellis jobs with the purge off.
   * - R8-3
     - medium
     - The trellis sections did not say what a grid entry without a symbol
       holds. With present final metrics above ``2^20 - 1``, an entry left at
       the old fill of ``2^20 - 1`` would become a minimum of its row (one
       QPSK case gives ``b0`` = -100 in place of 0).
     - Architecture, Last depth, gives ``2^22 - 1`` for such an entry, and
       LLR output takes the minima over the used levels. The stores tables
       give the new widths of the grid and the lane inputs.
     - ``prior_own`` (trellis QPSK and 16-QAM jobs with final metrics above
       ``2^20 - 1``) in both simulators.
   * - R8-4
     - low
     - The widths of the lane sum and of the output's ``delta``, product and
       ``x`` were not given. The one-sum form of the lane needs 23 bits: a
       saturated distance of ``2^21`` on a parent at the ceiling with the
       largest costs exceeds ``2^22 - 1`` before the compare.
     - Architecture, Lanes and LLR output, give the widths (23, 23, 41 and
       23 bits).
     - The reading of the text. No test drives a sum above ``2^22 - 1``.
   * - R8-5
     - low
     - The purge exception named the LLRs only, though the own prior also
       moves ``RECOVERIES`` at every ``NT``. The ranking on the saturated
       metric was stated only under Last depth, and the corner-case rule
       still said that the depth-2 lane adds the full cost of the sliced
       layer.
     - The exception, Survivor selection and the corner-case rule say what
       the design does.
     - The reading of the text.
