Architecture
============

Volery-MIMO detects one to four spatial layers on two to four receive
antennas, QPSK to 256-QAM, and writes 8-bit extrinsic max-log LLRs. Software
queues jobs over APB. The block fetches channel estimates, noise covariance,
received samples and a priori LLRs over a 256-bit AXI4 master and raises one
interrupt as jobs end. There is one clock (``clk_i``, 320 MHz on ASAP7) and one
active-low asynchronous reset (``rst_ni``) whose release is synchronized inside
the block.

The ports, registers and memory layouts are given in ``doc/interface.rst``.
This document gives the data flow, the schedule and every fixed-point rule that
the RTL and the reference model share. The algorithms come from two papers,
which are cited by title:

* "Parallelism/Regularity-Driven MIMO Detection Algorithm Design" (the trellis
  search with u states, v sub-nodes and p survivors, the threshold purge and
  the reordered soft output).
* "Low-Complexity High Throughput VLSI Architecture of Soft-Output ML MIMO
  Detector" (the exact two-layer sweep with decision feedback, the shared
  scalar products, the inverse square root by table and interpolation, and the
  per-PAM minimum registers).

Units and streams
-----------------

Units talk through valid/ready streams whose payloads are packed structs of
``vol_pkg``. Inside a unit, fixed-latency pipelines are used, and a unit only
accepts work it has room to finish. There is no global stall net.

.. code-block:: text

    APB -> vol_csr -> vol_seq -> vol_dma <-> AXI4
                        |            |
                        |            +-> group record, channel --> vol_ingest
                        |            +-> samples ----------------> vol_ingest
                        |            +-> a priori LLRs ----------> vol_llr
                        v
    prep:    vol_ingest -> vol_gram -> vol_chol -> vol_chbuf (one half)
    detect:  vol_ingest -> vol_gram -> vol_mf -> vol_llr (costs)
                              ^           ^         ^
                              +-----------+---------+--- vol_chbuf (read by estimate)
                -> vol_trellis (lanes) <-> vol_sweep
                -> vol_llr (minima, LLRs, packing) -> vol_dma
    events:  every unit -> vol_mon -> vol_csr

.. list-table:: Units
   :header-rows: 1

   * - Unit
     - Function
   * - vol_csr
     - APB4 slave, registers, 16-entry job queue, descriptor check, error log, interrupt
   * - vol_seq
     - Splits jobs into groups, runs the schedule, issues memory commands and RE tokens, ends jobs in order
   * - vol_dma
     - AXI4 master, read streams with 16 bursts outstanding, LLR and status writes, abort and drain on errors
   * - vol_ingest
     - Exponent alignment, clip detection, noise level and its clamp, noise whitening
   * - vol_gram
     - Scaled channel and loaded Gram matrix per estimate, matched filter per RE
   * - vol_chol
     - Factors of every ordering, inverse pivots, decision-feedback constants, layer pivots, group constants
   * - vol_chbuf
     - Two halves of 48 estimate entries in single-port RAM, reused for every symbol of a group, with three read ports
   * - vol_mf
     - Substitution per RE and ordering, unconstrained estimate, decision-feedback target, purge threshold, linear estimate and weight
   * - vol_trellis
     - The metric lanes and the trellis search around them
   * - vol_sweep
     - Exact-mode enumeration on the lanes with the decision-feedback slice
   * - vol_llr
     - Per-RE cost tables, linear-mode metrics, per-PAM minima, LLR scaling, extrinsic output, packing
   * - vol_mon
     - Per-job and cumulative event counters, worst pivot, job cycle count

Every RE carries its job fields (``vol_jobinfo_t``) from the token onwards,
together with its own data only. The factors, pivots and group constants stay
in ``vol_chbuf``, and each detection unit reads them by half and estimate index
through a read port of its own (see `Factor buffer ports`_). A half can be
reused by the next group as soon as the last of these ports has read its last
entry.

Records and tables of the back end
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Past the matched filter an RE record holds only the RE's own data. The
factors and group constants of the estimate are read again by ``vol_llr``,
and the tables that the lanes read on every pass are written once into the
store of the unit that reads them.

``vol_llr`` takes each RE and its a priori record into input registers of
two entries, so that its readiness never reaches ``vol_mf`` or ``vol_dma``.
It then asks ``vol_chbuf`` for the RE's estimate (``vol_chb_rd_t``), one read
per RE in RE order. The response (``vol_chb_fac_t``) arrives ``ChbReadLatency`` cycles
after the request was accepted, and the RE and its a priori bytes stay in
their input registers until then. From the response the cost stage builds
the cost tables, the slice thresholds and the purge thresholds, and it writes
the tables as lines into a slot of the reader's store, one line per cycle.
The record follows the lines and names the same slot.

.. list-table:: Streams of the cost stage
   :header-rows: 1
   :widths: 22 10 68

   * - Type
     - Bits
     - Contents
   * - ``vol_re_cost_t``
     - 1,177
     - RE header, erase flags, store slot, ``K_out``, targets ``c`` of every
       ordering and depth, ``z0`` of the two exact orderings, purge thresholds
       ``T_t``
   * - ``vol_tab_line_t``
     - 1,318
     - Store, slot and index, the costs of layer ``index``, and the factor
       fields of step pair ``index`` (trellis) or ordering ``index`` (exact)
   * - ``vol_tab_slice_t``
     - 785
     - Slot and ordering, and the slice thresholds ``T_1`` to ``T_15`` of
       both axes

.. list-table:: Table stores
   :header-rows: 1
   :widths: 20 12 38 30

   * - Reader
     - Slots
     - Written per RE
     - Slot freed
   * - ``vol_trellis_drive``
     - 16 contexts
     - One line per step pair (1, 2, 4 or 6 lines at ``NT`` 1 to 4), which
       carries the costs of layer ``index`` while ``index < NT``
     - After the last final pass of the context
   * - ``vol_sweep``
     - 8
     - ``NT`` lines and two slice items
     - When the sweep takes the record into a lane slot

A linear RE writes no lines. Its record carries its a priori bytes instead
(see Linear mode), and it is released in the cycle after its response is
joined. Each store is used in ring order. The cost stage counts the slots in
use of every store and takes an RE only when its store has a free slot, a
record slot is free (six records) and the a priori store has room. Lines have no
ready, because a free slot is their flow control. A record leaves the cost
stage only after the cycle in which its last line or slice item was written,
so the reader always finds the tables in place.

The responses of two REs are joined at least four cycles apart, and a
trellis RE with more lines takes one cycle per line. The lines read the
weight and factor registers that the next response overwrites, and the slice
thresholds take four cycles per RE. The input registers hold two REs, so the
cost stage can ask for the next estimate one cycle before its response may be
joined. Such a response waits a cycle in a register, which hides a single
cycle in which the shared chbuf port is not ready. A longer stall delays the
RE and is not made up later.

The trellis drive takes from the record the target of every step (the target
of the step's ordering at the step's depth) when it takes the RE, and writes
them into a per-context memory one step pair per cycle (see Stores of the
drive). The pivots, the partial sum factors and the costs are already in their
memories by then. The sweep reads the store slot of the waiting record one
ordering per cycle and builds its lane slot from the store words and the
record (see Sweep schedule). When you add a table that the lanes read on every
pass, give it a line and a store word rather than a field of the record.

A record holds only what a later step reads. Exact mode reads the targets
of orderings 0 and 1 and linear mode reads none, so ``vol_llr`` keeps the
fields of these modes in the target bits that the mode leaves free, from the
input registers on. An exact RE keeps its decision-feedback targets above the
targets of orderings 0 and 1 (``vol_llr_exact_t``), and the ``z0`` field of
the record is wired from those bits. A linear RE keeps its estimates, weights,
a priori bytes and ``K_in`` there (``vol_llr_linear_t``), and
``vol_llr_lin`` reads them from ``c``.

Schedule
--------

``vol_seq`` takes checked jobs from ``vol_csr`` in queue order and cuts each
job into channel groups of up to 48 subcarriers. Every group has two phases.
Prep reads the group record and the group's channel entries and fills one
half of ``vol_chbuf`` with the factors of every estimate. Detect streams the
group's REs past those factors, symbol by symbol. Groups take the two halves
in turn, across job boundaries, and the prep of the next group (which may
belong to the next job) runs while the current group is detected. Tokens are
issued on a fixed cadence, so the time of a job depends on its shape alone.
Memory backpressure can delay the schedule, but no value that is read changes
it.

Every command and token carries the job sequence number ``jseq``. It is the
index of the job's entry in the in-order job-end FIFO (16 entries, as deep as
the job queue) and is allocated when ``vol_seq`` takes the job, malformed jobs
included. The first job after reset gets 0, and each later job gets the next
number modulo 16.

Groups
~~~~~~

A job of ``NSC`` subcarriers has ``G = ceil(NSC/48)`` groups. Group ``g``
covers subcarriers ``48g`` to ``48g + n_g - 1``. With ``D = DENSITY``, the
group uses the estimates below, and the estimate of subcarrier ``k`` within
the group is ``(k - 48g) >> D``.

.. list-table:: Quantities of group g
   :header-rows: 1
   :widths: 30 70

   * - Quantity
     - Value
   * - Subcarriers ``n_g``
     - ``min(48, NSC - 48g)``, so only the last group can have 12, 24 or 36
   * - First estimate
     - ``(48g) >> D``
   * - Estimates ``n_est``
     - ``n_g >> D``
   * - Half
     - ``i mod 2``, where ``i`` counts the groups of all good jobs since reset, starting at 0
   * - Last group
     - ``g = G - 1``

RE slot
~~~~~~~

The RE slot ``L`` is the least number of cycles between two tokens. It
depends on the job's shape only.

.. list-table:: RE slot per mode
   :header-rows: 1
   :widths: 30 70

   * - Mode
     - ``L``
   * - Exact, ``NT`` of 1 or 2
     - ``max(4, NT^2 * passes)``, where ``passes`` is the passes of one
       depth (Exact mode): 1 at 256 lanes, and at 64 lanes 2 at 64-QAM and
       4 at 256-QAM
   * - Linear
     - 4
   * - Trellis
     - ``max(4, passes)``

With ``M`` constellation points, ``S_0 = 1`` and ``S_i = min(U*P, S_(i-1)*M)``
survivor slots after depth ``i``, a trellis RE takes

  ``passes = sum over i = 1..NT of N_i * ceil(pow2(S_(i-1))*M / lanes)``

where ``pow2(x)`` is the least power of two not below ``x``, ``lanes`` is the
number of metric lanes (256 in the full build) and ``N_i`` is the number of
distinct search prefixes at depth ``i``, because orderings that share a prefix
search it once. The survivor slots of a depth are padded to a power of two so
that the extended paths of every state fill an aligned block of lanes (see
Trellis search), which costs passes only when ``P`` is not a power of two.

.. list-table:: Distinct prefixes per depth
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - ``NT``
     - ``N_1``
     - ``N_2``
     - ``N_3``
     - ``N_4``
   * - 1
     - 1
     -
     -
     -
   * - 2
     - 2
     - 2
     -
     -
   * - 3
     - 2
     - 3
     - 3
     -
   * - 4
     - 2
     - 2
     - 4
     - 4

For example, (U, P) = (4, 4) at 4x4 16-QAM and U = P = 1 at 4x4 256-QAM both
give ``L = 12``. A four-layer RE can hold its search context for about 200
cycles, so a stream at ``L = 12`` runs at about 12.5 cycles per RE at 256
lanes and 12.6 at 64 lanes, set by the 16 contexts. ``make test`` (``tb_trellis_throughput``)
measures 12.500 cycles per RE in long streams of both shapes, and of U = P = 1
at 4x4 64-QAM, at NSYM 2 with one estimate per subcarrier and no purge, and
12.000 in the use-case-2 stream at NSYM 1 with one estimate per two
subcarriers and the purge on.

The trellis drive issues one pass per cycle, so at ``L = 12`` it has no spare
cycle. Among the steps whose parents are stored, it takes the lowest depth
first, then the oldest context, then the lowest step. A step is taken in the
cycle of the last pass of the step before (see Step issue), so the passes of
a step always issue on consecutive cycles and no pass of another step comes
between them. When REs arrive 12 cycles apart, every depth but the last
issues at a fixed time after its RE is taken, and the last depth, whose steps
go in RE order, takes the remaining cycles. Every RE of such a stream then
has the same time from its start to its last final pass. The last REs of a stream finish sooner, because no younger RE
takes cycles from their last depth.

Order of commands and tokens
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each stream below is issued in job order, and within a job in the order
given. The order between different streams is set by the timing rules of the
next section only.

For every group of a good job, the prep command and the group record read are
presented together. The channel read of the group is presented later, when
the group's half is free (see Timing rules).

.. list-table:: Commands of group g
   :header-rows: 1
   :widths: 25 75

   * - Stream
     - Fields
   * - Prep command
     - Job fields, half, ``n_est``, first estimate, last group, global registers of the job
   * - Group record read
     - Address ``GRP_ADDR + 64g``, 64 bytes, records of 32 bytes
   * - Channel read
     - Address ``CH_ADDR + first estimate * E``, ``n_est * E`` bytes, records of 32 bytes, where ``E`` is 32 when ``NR*NT`` is at most 8 and 64 otherwise

Detection walks the groups in order, the symbols ``s = 0 .. NSYM-1`` of each
group, and the subcarriers of each symbol in ascending order. The REs of one
group and one symbol form a chunk, which starts at RE index
``r0 = s*NSC + 48g``. With ``q`` bits per symbol, every chunk has the
following commands, presented together.

.. list-table:: Commands of one chunk
   :header-rows: 1
   :widths: 25 75

   * - Stream
     - Fields
   * - Sample read
     - Address ``Y_ADDR + r0*NR*4``, ``n_g*NR*4`` bytes, records of ``NR*4`` bytes
   * - A priori read (only with ``APRIORI_EN``)
     - Address ``LA_ADDR + r0*NT*q``, ``n_g*NT*q`` bytes, records of ``NT*q`` bytes
   * - LLR write
     - Address ``LLR_ADDR + 32*floor(r0*NT*q / 32)``, beats ``floor((r0*NT*q + n_g*NT*q - 1)/32) - floor(r0*NT*q / 32) + 1``

The chunk's ``n_g`` tokens follow in subcarrier order. A token carries the
job fields, the half, and the values below for subcarrier ``k`` of symbol
``s``.

.. list-table:: Token fields
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Value
   * - ``est``
     - ``(k - 48g) >> D``
   * - ``sym``
     - ``s``
   * - ``re_idx``
     - ``s*NSC + k``
   * - ``first_chunk``, ``last_chunk``
     - First and last RE of the chunk
   * - ``last_sym``
     - ``s = NSYM - 1``
   * - ``last_group``
     - Last RE of the group's last symbol
   * - ``last_job``
     - Last RE of the job's last group

A malformed job issues no prep command, read, LLR write or token.

Timing rules
~~~~~~~~~~~~

Tokens follow a slot counter. After a token is accepted, the next one is
offered ``L`` cycles later at the earliest, where ``L`` is the slot of the
accepted token's job. As long as ``vol_ingest`` accepts every token at once,
which in trellis mode needs a free search context, and the reads are ahead,
tokens are exactly ``L`` cycles apart, also from one group or job to the
next, and the detection of a job takes ``NSC * NSYM * L`` cycles.

The chunk commands run ahead of the tokens to hide the read latency. A chunk
is started only when at most 96 REs, its own included, have their commands
issued but no token yet. The tokens of a chunk wait until every command of
the chunk has been accepted. LLR write commands pass through a four-entry
queue to the memory master. Status writes reach it on a channel of their own,
so that a status write never waits behind an LLR command and a status write
held by the memory master never stops the chunk walk. At four cycles per RE, a chunk of 48 REs is
therefore issued at least 192 cycles before its first token, which covers
100 cycles of memory latency. The memory master applies its own
backpressure on top of this window.

The prep command and group record read of a group are presented when those of
the group before it have been accepted and the channel read of the group two
places before it in the stream has been presented. They run up to two groups
ahead of the channel reads, so that ``vol_ingest`` can compute the group's
whitening matrix before its channel entries arrive. The channel read of a
group is presented when the channel read of the group before it has been
accepted and its half is free for it. ``vol_ingest`` sends the header of a
group only after the group's first channel record has arrived, so the factor
unit never sees a group before its half is free. A half is free when it
holds no group, or when it holds exactly one group whose first token of its
last symbol has been issued. A half stops holding a group when ``vol_chbuf``
reports the release of that half, which it does after its last read port has
read the group's last RE. So a half holds at most two groups, the older one being
read and the newer one being written, and at most three groups are prepared
ahead of the token stream.

Reuse of a half during its last symbol
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The newer group of a half may start prep while the older group still reads
the same half in its last symbol. ``vol_chbuf`` keeps the two apart entry by
entry:

* It writes entry ``e`` of the newer group only after the older group has read entry ``e`` for the last time, that is after port 2 has read an RE with ``last_sym`` whose ``est`` exceeds ``e``, or after the release of the older group.
* It keeps the group constants of the newer group apart from those of the older group until the release of the older group.
* It holds back a read whose entry has not yet been written by the group that the port is in.

A held write stalls only the prep path, and the older group's reads never
depend on it, because every read command of its last symbol was issued before
the channel read of the newer group. This rule also bounds the number of group
contexts that ``vol_ingest`` holds before their first token to four (for
example the groups ``a``, ``b``, ``z`` and the one after ``z`` below, from the
record of the last until the first token of ``a``), which is the depth of its
context FIFO.

Factor buffer ports
~~~~~~~~~~~~~~~~~~~

An entry holds the scaled channel of one estimate (672 bits) and, for every
ordering, the factor, inverse pivots and decision-feedback constants, with the
layer pivots and erase flags (2,336 bits). Each half keeps the two parts in
separate sets of 256-bit single-port banks, 3 for the channel and 10 for the
factors, so that a channel read and a factor read of one half can happen in
the same cycle. The group constants (``vol_grp_const_t``) are held in
registers, for the current and the next group of each half, and go out with
every response.

Each port takes a request (``vol_chb_rd_t``) on a valid/ready handshake. The
request copies ``half``, ``est``, ``last_sym`` and ``last_group`` of the RE
token. The response has a valid and no ready, and comes exactly
``ChbReadLatency`` (2) cycles after the cycle in which the request was
accepted. The banks are read in the cycle after acceptance, and the response
is driven from the bank outputs through the select of the half. Each port
registers one copy of that select per bank (256 response bits each), with the
synthesis attribute ``keep``, so that no select drives more than a bank.

.. list-table:: Read ports of ``vol_chbuf``
   :header-rows: 1
   :widths: 10 18 30 42

   * - Port
     - Reader
     - Response
     - Contents
   * - 0
     - ``vol_gram_mf``
     - ``vol_chb_hs_t`` (678 bits)
     - Scaled channel and the group's ``n0_e``
   * - 1
     - ``vol_mf``
     - ``vol_chb_fac_t`` (2,472 bits)
     - Factors of every ordering, pivots, erase flags, group constants
   * - 2
     - ``vol_llr``
     - ``vol_chb_fac_t`` (2,472 bits)
     - Same as port 1

Every port reads each RE's entry exactly once and in RE order. Because the
REs pass ``vol_gram``, ``vol_mf`` and ``vol_llr`` in order, port 2 is the last
reader of every entry. It drives the release of a half (at its read with
``last_group``) and the entry-by-entry reuse above. Ports 0 and 1 can run
ahead of port 2 by as many REs as the pipeline between them holds, which can
reach the next group of the same half when groups are short (12 subcarriers
at one estimate per four subcarriers give three estimates). For each half,
ports 0 and 1 therefore count the groups they have finished ahead of port 2.
At zero they read the current group, at one the next group, with its written
entries and its constants, and at two they wait for the release.

Accesses to the banks of one half are arbitrated per cycle in which the banks
are used:

* Port 0 alone reads the channel banks.
* Ports 1 and 2 share the factor banks. When both ask for the same half in one
  cycle, port 2 is accepted and port 1 sees ready low, because port 2 serves
  the oldest RE.
* A write from ``vol_chol`` fills both bank sets of an entry at once and waits
  while any port reads the same half.

.. list-table:: Bank use per RE slot at the densest shapes (one estimate per subcarrier, NSYM 1)
   :header-rows: 1
   :widths: 28 18 18 36

   * - Shape
     - RE slot
     - Accesses per half
     - Use
   * - Exact mode, ``NT = 2``
     - 4 cycles
     - 3 reads, 1 write
     - Up to 3 cycles with reads and 1 with the write, all 4 cycles in the worst case
   * - Trellis, ``NT = 4``
     - 12 cycles
     - 3 reads, 1 write
     - Up to 3 cycles with reads and 1 with the write, 8 cycles free

At these shapes each RE has an estimate of its own, so every slot brings one
read on each port and one write of the newer group. The newer group writes the
half that the older group is reading, because its channel read is presented
at the first token of the older group's only symbol. Its writes trail port 2
entry by entry, and a write that meets a read waits for the next free cycle.
A held write stalls only the prep path. The short streams at one estimate per
subcarrier run at the same rate as with one read port (``make test``,
``tb_short_streams``).

Per-RE records
~~~~~~~~~~~~~~

An RE carries its token and flags (``vol_re_hdr_t``) through the whole detection
path, and only the data that it produced itself.

.. list-table:: Per-RE records
   :header-rows: 1
   :widths: 22 22 12 44

   * - Record
     - Between
     - Bits
     - Contents
   * - ``vol_re_t``
     - ``vol_ingest``, ``vol_gram``
     - 263
     - Token, clip and poisoned flags, whitened samples
   * - ``vol_re_mf_t``
     - ``vol_gram``, ``vol_mf``
     - 343
     - Header, matched-filter vector
   * - ``vol_re_sol_t``
     - ``vol_mf``, ``vol_llr``
     - 2,123
     - Header, erase flags, substitution results and threshold part per ordering, linear estimate and weight

The side FIFO of ``vol_mf`` holds the header and the erase flags of each RE.
The factors and ``mcq2`` of an RE wait in a hold buffer of two REs and leave
it once the last ordering of the RE is issued. The factor entries that later
substitution steps need are written into the factor stores at issue (see
Substitution).

Prep and detect time per shape
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Detection of group ``g`` takes ``Det_g = n_g * NSYM * L`` cycles. Prep takes
one estimate every ``c`` cycles, where ``c`` is 4 at ``NT`` of 1 or 2 and 12
at ``NT`` of 3 and 4. The whitening of a channel estimate takes ``2 NT``
cycles, the Gram unit holds each estimate for ``c`` cycles, and the factor
ring runs 1, 4, 8 or 12 pivot steps per estimate at ``NT`` of 1 to 4, one step
per cycle. Prep delivers the first entry of a group ``T_first = T_mem +
T_prep`` cycles after its channel read and one entry every ``c`` cycles after
that, where ``T_mem`` is the read latency of the group's channel records and
``T_prep`` the latency of the prep path.

A group's prep takes ``n_est * c`` cycles. With one estimate per subcarrier
and ``NSYM = 1`` this equals its detection time in exact mode at ``NT`` of 2
and in trellis mode with ``L = 12`` at ``NT`` of 3 and 4. Prep then has no
rate margin, and a stream of such jobs runs at the prep rate. The schedule
therefore keeps the estimate stream free of gaps at group and job switches,
and everything that a new group needs travels beside the estimates of the
group before it:

* ``vol_ingest`` forms the whitening matrix of a group two groups ahead (see
  below), and it sends the group's header in the cycle after the last
  channel estimate of the group before it has entered the whitening, as soon
  as the group's first channel record is in.
* ``vol_gram`` holds one header beside the open group and forms its loading
  in the two cycles after it takes the header. It opens the new group with
  the last estimate of the open one, or as soon as the loading is formed
  when no group is open. An estimate waits until its group is open, so a
  header that arrives fewer than three cycles ahead of its group's first
  estimate costs those cycles. That happens only when prep waits for memory,
  where the estimate stream has gaps anyway.
* ``vol_chol`` holds one header beside the open group in the same way, forms
  the group constants while the estimates of the open group enter the ring,
  and opens the new group with the last Gram record of the open one. Its
  constants go to ``vol_chbuf`` as soon as they are formed, ahead of the
  group's first entry. ``vol_chbuf`` keeps them in the constant slot of the
  half's newer group, which has been free since the half's previous release,
  so a port that reads ahead into the newer group finds them there even while
  port 2 holds the release back.

Note that the factor ring does not absorb a gap in the Gram stream. A late
estimate waits for the next context slot that retires, so a gap of a single
cycle costs ``c`` cycles of prep. Any new work between two groups must
therefore overlap the estimates of the first one, as above.

The alternative was to raise the prep rate to one estimate every 3 cycles at
``NT`` of 1 or 2 and every 11 at ``NT`` of 3 and 4. That needs a third
whitening lane for channel estimates, shorter Gram slots and a second pivot
pipeline in the ring for the last step of every ordering, with an inverse
square root of its own (207 um² alone). The gap-free schedule adds 29 um² to
``vol_gram`` (20,896 to 20,926 um²) and leaves ``vol_ingest`` and
``vol_chol`` as they are, so it was chosen. The areas are at the slow corner,
from ``make synth-units`` with ``SYNTH_UNITS`` set to the unit.

The whitening matrix takes 61, 78 or 96 cycles at ``NR`` of 2, 3 or 4 after
the group record arrives. Because the record is read with the prep command,
two groups ahead of the channel read, this time is spent while earlier
groups are detected and is not part of ``T_prep``, as long as the two groups
before ``a`` below take longer than the whitening in detection.

Take three consecutive groups ``a``, ``b`` and ``z`` of the token stream,
where ``z`` uses the half of ``a``. The channel read of ``z`` is presented at
the first token of the last symbol of ``a``, and the detection of ``z``
follows the last tokens of ``a`` and ``b``, so the first RE of ``z`` waits

  ``W = max(0, T_first - n_a * L - Det_b)``

cycles, and later entries arrive in time as long as ``c`` is at most
``L * 2^D``. Had the channel read of ``z`` waited for the release of ``a``, it
would start ``Δ`` cycles after the last token of ``a``, where ``Δ`` is the
latency from a token to its chbuf read, and the wait would be
``max(0, T_first + Δ - Det_b)``. The table gives both for
``T_mem = 100``, ``T_prep = 90`` and ``L = 4``.

.. list-table:: Wait before detection of a group
   :header-rows: 1
   :widths: 46 18 18 18

   * - Stream of jobs
     - ``n_a * L + Det_b``
     - ``W``
     - ``W`` if the channel read waited for the release
   * - 48 subcarriers, ``NSYM`` = 12 (use case 1)
     - 2496
     - 0
     - 0
   * - 48 subcarriers, ``NSYM`` = 1, several groups per job
     - 384
     - 0
     - ``Δ - 2``
   * - ``NSC`` = 60, ``NSYM`` = 1, density 1 (groups of 48 and 12)
     - 240
     - 0
     - ``142 + Δ``
   * - ``NSC`` = 12, ``NSYM`` = 1
     - 96
     - 94
     - ``142 + Δ``

The last row is the one case the two halves cannot hide, because two groups
of 12 REs last less than one prep latency. Such a stream settles at one group
every ``T_first / 2`` cycles, about 95 cycles for 12 REs. A change of mode,
``NT`` or modulation between jobs costs no drain in ``vol_seq``.

Where prep has no rate margin, the REs of a group wait a few cycles at
``vol_chbuf`` for their entries, so detection follows prep, and any delay of
the estimate stream shows in the output. The write of entry ``e`` of ``z``
comes about ``n_a * L + Det_b`` cycles after the last read of entry ``e`` by
``a``, 240 cycles for a stream of ``NSC = 60``, so a later last read of an
entry delays no write of these streams. A later release of a half is
different. The channel read of ``z`` also waits for the release of the group
before ``a`` in the same half, which today comes shortly after its last
token and ahead of the first token of ``a``. A release that comes ``δ``
cycles after the first token of the last symbol of ``a`` delays the channel
read of ``z`` by ``δ``, and the wait becomes
``W = max(0, T_first + δ - n_a * L - Det_b)`` at any prep rate. The tightest
stream with a target is ``NSC = 60`` at ``NSYM = 1``, where a group of 48
follows a group of 12.

Where ``n_est * c`` is below ``Det_g``, prep runs ahead of detection, and a
held write delays prep but not detection. In linear mode at ``NT`` of 3 and 4
the slot is 4 cycles and prep takes 12 cycles per estimate, so a stream at
one estimate per subcarrier and ``NSYM = 1`` runs at the prep rate.

Factor ring storage
~~~~~~~~~~~~~~~~~~~

The factor ring of ``vol_chol`` has 13 context slots and visits one slot per
cycle, so each slot comes round every 13 cycles. A step is issued when its
slot is visited. Its row leaves the pipeline at stage 8 and its Schur update
at stage 11, two cycles before the slot comes round again.

An estimate enters a slot that is idle or that retires its estimate in the
same visit, and it stays there until it retires. It issues one step per visit,
1, 4, 8 or 12 steps at ``NT`` of 1 to 4. It retires at the first visit after
its last step at which it is the oldest estimate in the ring and the output
queue has an entry free for it, and the slot can take the next estimate in
that visit. At ``NT = 2`` a slot thus takes an estimate every 52 cycles (four
visits to issue and the fifth to retire), and the 13 slots take one estimate
every 4 cycles. At ``NT = 4`` a slot takes one every 156 cycles, and the ring
one every 12 cycles.

An estimate that cannot retire keeps its slot busy. This happens when the
output queue is full because ``vol_chbuf`` holds the write, and when an older
estimate is still issuing steps (an ``NT = 1`` estimate behind the last one of
an ``NT = 4`` job). A visit to a busy slot that does not retire refuses the
Gram input, so new estimates stop entering once the free slots are used up,
while the other estimates go on issuing steps. The saved pivots, ``l_21`` and
inverse pivots of a slot are read into the retirement registers in the cycle
that retires the estimate. The next estimate of the slot writes them no
earlier than stage 8 of its first step, so the gain never reads values of
another estimate.

The context of the slot that is visited next is copied into registers one
cycle ahead: its busy flag, step, step count, sequence number, layer count,
loading and Gram matrix. The issue therefore starts from registers, and the
select among the 13 slots is not on the path from the ring pointer to stage 1.
Only the slot under the pointer is written in any cycle, so the copy is always
current, and an assertion in ``vol_chol_ring`` checks it.

The first step of an ordering permutes the Gram matrix of the slot. Every
later step reads and updates only the top-left 3x3 block of the working
matrix (three diagonal and three off-diagonal entries, 315 bits). The block
as issued waits in ``u_work_ram`` for the subtraction at stage 11, and the
updated block goes through two register stages straight back to the issue,
where it arrives exactly when the slot comes round. The updated matrix is
therefore never stored in a RAM.

The channel and the rows of the factors are kept per estimate rather than per
slot, from the estimate's entry into the ring until its write to
``vol_chbuf``. Their RAMs are addressed by the estimate's place in entry
order, counted modulo 32. Estimates retire in entry order, and the output
queue writes them in that order, so the places in use form one run from the
head of the queue to the next place to be taken. The run holds at most 19
estimates, one per slot and at most 6 retired and not yet written, because the
ring retires only into a free queue entry and counts a retirement in flight as
taken. A place is therefore never taken while it is in use, however long
``vol_chbuf`` holds the write, because a held write stops retirement first and
entry after it. Each depth has one row RAM, in which the four orderings of an
estimate lie at four consecutive addresses, and a row is written once, in the
cycle after the step computes it.

When an estimate is at the head of the output queue, its rows are read into
the head registers one ordering per cycle, ``NT`` cycles in all. A row that an
ordering shares with the ordering before it (depths 1 and 2 of orderings 1
and 3 at ``NT = 4``, depth 1 of ordering 1 at ``NT = 3``) is taken from that
ordering's head registers, and a row that the estimate never computes is sent
as zero. The channel RAM is read for the next head in every cycle, and its
output goes straight to the write port of ``vol_chbuf``. A retired head is
complete at most ``NT + 1`` cycles after the write of the entry before it,
which is less than
the prep period of 4 cycles at ``NT`` of 1 and 2 and of 12 cycles at ``NT`` of
3 and 4. In normal operation the head is complete long before the gain
pipeline finishes 12 cycles after retirement, so the output timing is that of
an entry read in one cycle.

.. list-table:: Stores of ``vol_chol`` over 2,048 bits (macros from ``make synth-units``)
   :header-rows: 1
   :widths: 20 12 22 22 24

   * - Store
     - Words x bits
     - Written
     - Read
     - Kept in
   * - ``u_ring.u_work_ram``
     - 16 x 315
     - at issue, with the block as issued
     - at stage 9 of the step
     - 5 ``fakeregfile_64x64``, 16 of 64 rows
   * - ``u_hs_ram``
     - 32 x 672
     - when the estimate enters the ring
     - for the next head, every cycle
     - 11 ``fakeregfile_64x64``, 32 of 64 rows
   * - ``g_row[r].u_row_ram``
     - 128 x (47 + 48 r)
     - at the row's step, one row per cycle
     - one ordering per cycle into the head registers
     - 1, 2, 3 and 3 ``fakeregfile_128x64`` for ``r`` of 0 to 3, 128 rows
   * - ``u_ring.gram_q``
     - 13 x 544
     - when the estimate enters the slot
     - into the copy of the next slot
     - registers
   * - ``u_ring.dsave_q``
     - 13 x 204
     - at the rows of depths 1 and 2 of orderings 0 to 2
     - by the depth-2 pivots and at retirement
     - registers

The block RAM spans the 16 values of a slot index, which maps it to macros;
with 13 words it would stay in 4,095 bits of flip-flops. The Gram slots stay
in registers, because a RAM of 13 words of 544 bits would take 9 macros. The
``l_21`` and inverse pivot of depth 2 saved per slot (1,846 bits) are
registers as well. The gain reads them at retirement, and the depth-2 pivots
at four layers read ``l_21`` one step after it was saved.

Reading a whole entry from the RAMs in one cycle would take 2,292 bits at once,
36 columns of 64 bits. Reading one ordering per cycle needs 9, which is why
the head is assembled in registers (1,762 bits in ``make synth-units``).

In the macro build, a read of the word being written in the same cycle
returns undefined data, and no logic may follow a RAM read in the same cycle.
The block RAM is never read at the slot being issued, and the rows of an
estimate are all written before it retires, so the head never reads a place
being written. The assertions in ``vol_chol_ring`` and ``vol_chol`` check
both rules. They also check that a busy slot takes a new estimate only in
the visit that retires the old one, that no row of an estimate is written
between its last row and its retirement, and that a place is taken only when
it is free. The block goes from its RAM into ``work_head_q``, the rows into
the head registers, and the channel to ``vol_chbuf``, each without logic in
between.

Job end
~~~~~~~

A job is complete when all of its tokens have been issued and every LLR write
command issued for it has been reported done by the memory master. The
status stage takes complete jobs in ``jseq`` order. For a job with an aligned
``STATUS_ADDR`` it points ``rec_jseq_o`` at the job, takes the monitor's
record one cycle later, replaces the tag, code and field with the job's own,
and issues a one-beat status write with the record as its data on the status
channel to the memory master. The status writes of several jobs can be
outstanding together. A job without a status record (misaligned
``STATUS_ADDR``, field 15) passes the status stage at once.

The memory master takes LLR write commands into a four-entry queue and holds
one status write at a time. It takes a status write whenever it holds none,
whatever the LLR queue holds, and issues it ahead of every LLR burst that is
not yet issued, so it waits only for room in the AW queue and the response
tracker. A job's status write follows every LLR burst of the job, because the
status stage takes a job only once all of its LLR commands are reported done.

The memory master cuts an LLR write command into bursts of up to 16 beats
that never cross a 4 KB page, and issues a burst only once all of its beats
are buffered. The length of a job's last burst therefore follows the address
of its LLRs. That burst is held one cycle for every beat it has less than 16,
so its last beat leaves at the same time after the job's last LLR beat
whatever its length. With a fixed memory latency a job then ends a fixed time
after its last token.

Issuing a burst pushes its address into a two-entry AW queue, and its length
into the W queue and the response tracker, in the same cycle. The W engine
loads the next burst from its queue as soon as the previous one has left,
without waiting for the AW handshake, because a slave can hold ``aw_ready``
low until it sees ``w_valid``. Both queues keep issue order, so the data
follows the addresses. The tracker has 8 entries and frees one only when the
response of its burst has been taken, which bounds the bursts on the bus. A
burst of a poisoned job takes a tracker entry but no address, and the W
engine pops its beats without sending them. Such an entry expects no
response. It leaves the tracker when it reaches the head and the W engine
has popped its beats, and its command then counts as done, while responses
are matched in order to the entries that sent an address. A burst already
issued when its job is poisoned keeps its address, and each of its beats
goes out with zero strobes unless it was presented before the error. The
bytes that a failing job writes are therefore those of the beats presented
before its error response was taken.

The head job ends when its status write has been reported done, or as soon
as it has passed the status stage when it writes no record. ``job_end_valid_o``
then carries its ``jseq``, tag, code, field, failing address and whether the
record was written. When the status write was reported with an error, a
second report follows in the next cycle with the same ``jseq`` and tag, code
STATUS_ERR, field 0 and ``STATUS_ADDR`` as the failing address. It is an
error report of the same job and not a second job end. A malformed job
enters the FIFO complete, so it ends in order and never delays the prep of
the next job.

The first read or LLR write error reported for a job sets its code to
READ_ERR or WRITE_ERR with the reported address, and later errors of the
same job are ignored. An error never changes the schedule. The job still
issues every command and token, and the memory master drops its data.
``job_start_valid_o`` marks the cycle in which ``vol_seq`` takes a job, and
``busy_o`` is high while any job holds an entry of the job-end FIFO.

Notation
--------

Formats are written ``Sa.b`` (signed) and ``Ua.b`` (unsigned) with ``a``
integer bits, including the sign, and ``b`` fraction bits. Every value in the
rules below is an integer holding the stated format. Products and sums are
exact unless a rule rounds or saturates them, and the RTL sizes its
intermediate words so that they never wrap.

.. list-table:: Operators
   :header-rows: 1

   * - Operator
     - Meaning
   * - ``rnd(x, k)``
     - For ``k > 0``, ``(x + 2^(k-1)) >> k`` with an arithmetic (floor) shift, so halves round up. For ``k <= 0``, ``x << -k``.
   * - ``sat(x, W)``
     - Clamp to the signed range ``[-2^(W-1), 2^(W-1) - 1]``.
   * - ``usat(x, W)``
     - Clamp to ``[0, 2^W - 1]``.
   * - ``msb(x)``
     - Position of the leading one of ``x > 0`` (``floor(log2 x)``).
   * - ``x >>> k``
     - Arithmetic (floor) shift right.

A complex value is a pair (I, Q). The complex product ``x*y`` has real part
``xI*yI - xQ*yQ`` and imaginary part ``xI*yQ + xQ*yI``. The product
``conj(x)*y`` has real part ``xI*yI + xQ*yQ`` and imaginary part
``xI*yQ - xQ*yI``. Where a complex product is rounded, each part is summed
exactly and rounded once.

Depths count from 1 in every section, from ``pi_1`` to ``pi_NT`` of an
ordering, and so do the row and column indices of the factor (``l_21`` is the
entry of depth 2 in column 1). The ``depth`` field of the step table in
``vol_trellis_pkg`` and the RTL signals of that name hold the depth less one,
so the RTL's depth 0 is depth 1 here.

Symbols and labels
------------------

A symbol of modulation order ``M`` carries ``q = log2 M`` bits ``b0 .. b(q-1)``
in the order of TS 38.211, section 5.1. Its label is the integer whose bit
``q-1`` is ``b0``, so label ``k`` has ``b_i = (k >> (q-1-i)) & 1``. The I axis
carries ``b0, b2, b4, b6`` and the Q axis ``b1, b3, b5, b7``. Each axis is a
PAM of ``L = sqrt(M)`` levels. Level index ``j`` (0 to ``L-1``) stands for the
odd amplitude ``a_j = 2j - (L-1)``, and the bits of an axis map to its level by
the TS 38.211 formula (``axis_level`` in ``vol_pkg``). The unit-energy symbol is
``c_q * (aI + i aQ)`` with ``c_q = 1/sqrt(2(M-1)/3)``.

.. list-table:: Constellation constants
   :header-rows: 1

   * - Modulation
     - ``L``
     - ``CQ = round(c_q * 2^16)``
     - ``CQ2 = round(c_q^2 * 2^16)``
     - ``CQINV = 1/c_q^2``
   * - QPSK
     - 2
     - 46341
     - 32768
     - 2
   * - 16-QAM
     - 4
     - 20724
     - 6554
     - 10
   * - 64-QAM
     - 8
     - 10112
     - 1560
     - 42
   * - 256-QAM
     - 16
     - 5026
     - 386
     - 170

Metric
------

Write ``H`` for the channel, ``y`` for the received vector and ``N0`` for the
noise level. With ``Hq = c_q H`` the symbols sit on the odd-integer grid, and
the loaded Gram matrix is ``G = Hq^H Hq + N0 c_q^2 I``. For ordering ``t``
with permutation ``P_t``, ``P_t^T G P_t = L_t^H L_t`` with ``L_t`` lower
triangular and a positive real diagonal, and the targets are
``c_t = L_t^-H P_t^T Hq^H y``. The metric of a symbol vector ``s`` (listed by
depth) is::

    D_t(s) = sum_i |sum_{j<=i} l_ij s_j - c_i|^2 / N0
             + sum_layers beta(s_l) + sum_bits A_k

with the bias ``beta(s) = c_q^2 ((L-1)^2 - aI^2 + (L-1)^2 - aQ^2)`` that removes
the MMSE bias of the loading, and ``A_k = |L_A,k|`` when bit ``k`` disagrees
with the sign of its a priori LLR and 0 otherwise. Up to a constant, ``D_t``
equals the max-log metric ``|y - Hq s|^2 / N0 - x^T L_A / 2``. Depth 1 is the
most projected layer and the last depth the least projected one.

The metric is brought to LLR units without a divider. With ``N0 = m 4^e``
(``1 <= m < 4``), the channel is scaled by ``2^-e`` and the matched filter by
``4^-e``, so the lanes compute ``m D``. Costs enter multiplied by ``m``
(bias) and ``K_in = m / LLR_SCALE`` (a priori), and ``vol_llr`` multiplies each
metric difference by ``K_out = LLR_SCALE / m``.

Fixed-point formats
-------------------

.. list-table:: Shared formats
   :header-rows: 1

   * - Quantity
     - Format
     - ``vol_pkg`` width
   * - Sample, channel and covariance mantissas
     - S16.0 (diagonal of the covariance U16.0)
     - ``SampleW``
   * - Scaled channel ``Hs``
     - S11.10
     - ``HsW``
   * - Loaded Gram entry ``g``, pivot ``d``
     - S24.10
     - ``GW``
   * - Factor entry ``l``
     - S14.10
     - ``LW``
   * - Matched filter ``b``
     - S24.10
     - ``BW``
   * - Target ``c``
     - S18.10
     - ``CW``
   * - Unconstrained estimate, symbol grid
     - S6.10
     - ``ShatW``
   * - Decision-feedback target ``z0``
     - S16.10
     - ``ZW``
   * - Decision-feedback slope ``dfe``
     - S12.10
     - ``DfeW``
   * - Decision-feedback gain ``kappa``
     - U5.11
     - ``KappaW``
   * - Factor times level, partial sum
     - S19.10
     - ``ProdW``
   * - Lane residual
     - S9.6
     - ``ResW``
   * - Metric and cost
     - U16.4, saturating at ``2^20 - 1``
     - ``MetricW``
   * - Lane and final metric
     - U18.4, ``2^22 - 1`` for an idle lane
     - ``FinalW``
   * - Inverse square root mantissa
     - U1.16 with a signed power-of-two exponent
     - ``IsqW``, ``IsqExpW``
   * - Noise level mantissa ``m`` and exponent ``e``
     - U2.14, signed
     - ``N0MantW``, ``N0ExpW``
   * - ``mcq2 = m c_q^2``
     - U2.16
     - ``Mcq2W``
   * - ``K_in``
     - U6.12
     - ``KinW``
   * - ``K_out``
     - U4.14
     - ``KoutW``
   * - Layer pivot
     - U16.8
     - ``PivotW``
   * - LLRs
     - S8.0, symmetric range -127 to 127
     - ``LlrW``

Inverse square root
-------------------

Every square root, reciprocal and division of the datapath is built from one
function. For an integer ``X > 0`` holding ``X 2^-F``, ``tofloat(X, F)``
returns the mantissa ``mant`` (U2.14, ``2^14 <= mant < 2^16``) and exponent
``k`` with ``X 2^-F`` approximately ``mant 2^-14 4^k``::

    k    = floor((msb(X) - F) / 2)
    s    = 14 - F - 2k
    mant = X << s              when s >= 0
    mant = X >> -s             when s < 0 (truncating)

``isq(X, F)`` returns ``(y, k)`` with ``1/sqrt(X 2^-F)`` approximately
``y 2^(-16-k)``, where ``(mant, k) = tofloat(X, F)`` and ``y = ISQ(mant)``::

    i = mant >> 7              (128 to 511)
    f = mant & 127
    y = T[i] + (((T[i+1] - T[i]) * f) >>> 7)

The table ``T`` has 385 entries, ``T[i] = round(2^16 sqrt(128 / i))`` for
``i = 128 .. 512``, so ``T[128] = 65536`` and ``T[512] = 32768``. The
interpolation error is below 6e-6 of the result, under the rounding of the
U1.16 output. It is a
generated constant (``rtl/vol_isq_table.svh``, generator
``scripts/gen_isq_table.py``). A reciprocal is the square of ``y``: with
``(y, k) = isq(X, F)``, ``r = rnd(y * y, 16)`` is U1.16 and
``1/(X 2^-F)`` is approximately ``r 2^(-16-2k)``.

Ingest
------

Per group, the channel exponent ``e_h``, covariance exponent ``e_R`` and symbol
exponents ``e_y[s]`` come from the group record. Samples are aligned to the
channel exponent. With ``d = e_y[s] - e_h``, each sample component ``v``
becomes ``sat(v << d, 16)`` when ``d >= 0`` and ``v >>> -d`` when ``d < 0``.
An RE is clipped when any component of an active antenna (``r < NR``) has
``|v| >= CLIP_LEVEL`` as read, or saturates in the alignment.

The noise level is the mean of the covariance diagonal in units of the squared
channel mantissa::

    t = R00 + ... + R(NR-1)(NR-1)                  (U18.0)
    p = t * RCP[NR]   RCP[2] = 32768, RCP[3] = 21845, RCP[4] = 16384
    (m_n, e_n) = tofloat(p, 16 + 2 e_h - e_R)
    (m_f, e_f) = tofloat(N0_FLOOR, 8)

When ``p = 0`` or ``(e_n, m_n) < (e_f, m_f)`` in lexicographic order, the
noise level is clamped to ``(m, e) = (m_f, e_f)`` and the group is flagged and
counted. Otherwise ``(m, e) = (m_n, e_n)``. Because ``N0_FLOOR`` is at least
1024 squared LSBs and the covariance fits 16 bits, ``e`` stays within 5 to 16.

Noise whitening
~~~~~~~~~~~~~~~

Per group, the covariance is normalized by the noise level and factored with
a diagonal loading, and its inverse factor whitens the channel during prep
and the samples of every RE. With ``(ym, km) = isq(m, 14)`` and
``rm = rnd(ym * ym, 16)``, every entry of ``R`` (the diagonal ``R_rr`` and
the off-diagonal ``R_rs``, ``r < s < NR``, per part) is brought to S4.14::

    rho_rs = sat(rnd(R_rs * rm, 2 + 2 e_h + 2 e - e_R), 18)

When the N0 clamp acted, every diagonal entry is raised by the shortfall of
the mean, so that a zero covariance gives the identity::

    a      = 16384 - rnd((rho_00 + ... + rho_(NR-1)(NR-1)) * RCP[NR], 16)
    rho_rr = sat(rho_rr + max(a, 0), 18)

The loaded matrix ``A = rho + rnd(DELTA, 2) I``, whose upper entries are the
record's ``R_rs`` (``r < s``) and whose lower entries are their conjugates
(``A_sr = conj(rho_rs)``), is factored as ``A = L L^H`` with ``L`` lower triangular,
from the first antenna on, and each pivot is floored at the loading::

    for j = 0 .. NR-1:
        d_j        = A_jj - sum_{k<j} rnd(|L_jk|^2, 14)
        d_j        = max(d_j, rnd(DELTA, 2))          flag the group when d_j < rnd(DELTA, 2)
        (y_j, k_j) = isq(d_j, 14)
        L_jj       = rnd(d_j * y_j, 16 + k_j)
        L_ij       = sat(rnd((A_ij - sum_{k<j} rnd(L_ik * conj(L_jk), 14)) * y_j,
                             16 + k_j), 26)          i > j, per part

The inverse factor ``V = L^-1`` is lower triangular, and the whitening matrix
is ``W = sqrt(1 + delta) V``, all in S16.14::

    V_jj = rnd(y_j, 2 + k_j)
    V_ij = sat(rnd(-(sum_{k=j}^{i-1} rnd(L_ik * V_kj, 14)) * y_i, 16 + k_i), 30)   i > j
    (yd, kd) = isq(65536 + DELTA, 16),  cd = rnd((65536 + DELTA) * yd, 16 + kd)
    W_ij = sat(rnd(V_ij * cd, 16), 30)                                              j <= i

White noise gives ``rho = I``, ``L = sqrt(1 + delta) I`` and ``W = I`` up to
one LSB. A group with a floored pivot is counted once in ``WHITEN``.

``W`` replaces the channel entries and the samples before every later rule of
this document. Each channel entry and each aligned sample vector becomes::

    hw(r, l) = sat(rnd(sum_{s<=r} W_rs * h(s, l), 14), 24)     per part
    yw(r)    = sat(rnd(sum_{s<=r} W_rs * y(s), 14), 24)        per part

and ``hw``, ``yw`` take the place of ``h`` and ``y`` in Gram and matched
filter. Clip detection uses the samples as read, before whitening. Because
the whitening gain reaches ``sqrt(1 + 1/delta)``, a whitened channel can
saturate ``Hs``, so the claim of Gram and matched filter that ``Hs`` never
saturates holds for white noise only.

Gram and matched filter
-----------------------

Once per group, ``vol_gram`` and ``vol_chol`` form::

    mcq2 = rnd(m * CQ2, 14)                        (U2.16)
    load = rnd(mcq2, 6)                            (S24.10)

Per estimate, for ``r < NR`` and ``k, l < NT`` (the entries of ``Hs`` and
``G`` for other antennas and layers are zero, the loading included)::

    Hs(r,l) = sat(rnd(h(r,l) * CQ, 6 + e), 21)     per component, S11.10
    g_kk = sat(rnd(sum_r |Hs(r,k)|^2, 10) + load, 34)
    g_kl = sat(rnd(sum_r conj(Hs(r,k)) * Hs(r,l), 10), 34)    k < l, per part

``Hs`` never saturates, because the hardware minimum of ``N0_FLOOR`` (1024
squared LSBs) keeps ``e >= 5`` and ``|h| c_q 2^-e`` below 1024 for every
16-bit mantissa.

Per RE, with the aligned samples ``y(r)``::

    b_l = sat(rnd(sum_r conj(Hs(r,l)) * y(r), e), 34)       per part, S24.10

The partial products of both pipelines (``opb_low_q`` and ``opb_high_q`` of
the Gram matrix, ``mul_low_q`` and ``mul_high_q`` of the matched filter) load
in every cycle and are used only in cycles in which the valid bit beside them
is set. Their enables would otherwise be nets of more than 2,000 pins.

Factors
-------

The orderings are fixed per mode and ``NT``. Each layer is the reference of
exactly one ordering, and its LLRs come only from that ordering.

.. list-table:: Orderings (depth 1 first)
   :header-rows: 1

   * - Mode, ``NT``
     - Orderings
     - Reference layer
   * - exact, 1
     - \(0)
     - depth 1
   * - exact, 2
     - (0,1), (1,0)
     - depth 1, the other layer is sliced at depth 2
   * - trellis, 1
     - \(0)
     - depth 1
   * - trellis, 2
     - (0,1), (1,0)
     - last depth
   * - trellis, 3
     - (0,1,2), (0,2,1), (1,2,0)
     - last depth
   * - trellis, 4
     - (0,1,2,3), (0,1,3,2), (2,3,0,1), (2,3,1,0)
     - last depth

For ordering ``t`` with layers ``pi_1 .. pi_n`` (``n = NT``), the working matrix
``A`` starts as ``A_ij = G[pi_i][pi_j]`` (with ``G[k][l] = conj(g_lk)`` for
``k > l``). The factor is built from the last depth up::

    for j = n down to 1:
        d_j          = max(A_jj, load)
        (y_j, ie_j)  = isq(d_j, 10)
        im_j         = y_j - 3
        l_jj         = sat(rnd(d_j * im_j, 16 + ie_j), 24)
        l_ji         = sat(rnd(A_ji * im_j, 16 + ie_j), 24)   for i < j, per part
        A_ab         = sat(A_ab - rnd(conj(l_ja) * l_jb, 10), 34)   for b <= a < j

The inverse pivot is the interpolated one lowered by 3. Counting the
truncation of the mantissa in ``tofloat``, the interpolated value exceeds
``2^(16+ie_j)/sqrt(d_j 2^-10)`` by at most 2.421, so ``im_j 2^(-16-ie_j)`` is
always below ``1/sqrt(d_j 2^-10)``, by at most 1.33e-4 of it. Each Schur
update is therefore that of a pivot slightly above ``d_j``, and the part of
the error of a later pivot that comes from the inverse square root is upward.
This matters for nearly collinear layers at high SNR, whose later pivot is a
Schur complement many orders of magnitude below the entries it is formed from.
An error of either sign in the inverse square root could push such a pivot
below ``load``, and the floor would then divide the row above it by the square
root of ``load`` instead of the true pivot, so that the factor no longer
reproduces the Gram matrix. The rounding of the row to 10 fraction bits can
still move a later pivot either way, and where the rows are short it can
outweigh the upward part. At a load of 6 with ``A_11 = A_22 = 265,038`` and
``A_21 = 265,032``, ``l_21`` rounds up and the depth-1 pivot comes out as 6
where the exact one is 12. With the lowered inverse pivot, every entry of
``L^H L`` differs from the permuted Gram matrix by at most 2.7e-4 of its
largest entry, plus the rounding of the factor entries, for which the factor
unit test allows ``NT (2^-8 sqrt(max|A|) + 2^-9)`` in units of the Gram
matrix.

The floor at ``load`` keeps every pivot positive when rounding would push a
Schur complement below the loading, which the exact arithmetic never does.
``(im_j, ie_j)`` is stored as the inverse pivot of depth ``j``. Orderings that
share depths 1 and 2 (the pairs at ``NT = 4``) or depth 1 (the first two at
``NT = 3``) take the shared rows and their inverse pivots from the first
ordering of the pair.

Exact mode at ``NT = 2`` adds, per ordering, the gain that undoes the MMSE
shrink of the sliced layer. With ``w = d_2 - load`` (``d_2`` is the first
pivot computed)::

    kappa = 32768                                   when 16 w <= d_2
    kappa = min(max(rnd(d_2 * rw, 15 + 2 kw), 2048), 32768)   otherwise
            where (yw, kw) = isq(w, 10) and rw = rnd(yw * yw, 16)
    v     = rnd(l_21 * im_2, 16 + ie_2)             per part
    dfe   = sat(rnd(v * kappa, 11), 22)             per part

It also keeps the reciprocal of the sliced layer's weight for the slice
thresholds::

    wc           = max(w, d_2 >> 4, 1)
    (yc, kc)     = isq(wc, 10)
    winv         = (rnd(yc * yc, 16), kc)           stored as winv_m, winv_e

The pivot of layer ``k`` is ``pi_k = 1/(mcq2 [G^-1]_kk)``, which is one plus
the post-MMSE SINR. For ``NT <= 2`` the layer is at depth 1 of its own
ordering, so ``pi_k = d_1 / mcq2`` with ``d_1`` the last pivot of that
ordering::

    (ym, km) = isq(m, 14),  rm = rnd(ym * ym, 16)
    pi_k = usat(rnd(d_1 * rm * CQINV, 18), 24)      (U16.8)

At ``NT`` of 3 and 4 some layers are never at depth 1, and each of them is
taken at depth 2 of an ordering, where
``[G^-1]_kk = (d_1 + |l_21|^2) / (d_1 d_2)``. With ``d_1``, ``d_2`` and
``l_21`` of that ordering (the shared ``d_1`` comes from the first ordering
of the pair)::

    s     = min(d_1 + rnd(|l_21|^2, 10), 2^34 - 1)
    (yf, kf) = isq(s, 10),  rf = rnd(yf * yf, 16)
    f     = min(rnd(d_1 * rf, 10 + 2 kf), 65536)    (U1.16)
    d_eff = rnd(d_2 * f, 16)
    pi_k  = usat(rnd(d_eff * rm * CQINV, 18), 24)

.. list-table:: Source of each layer pivot
   :header-rows: 1

   * - ``NT``
     - Layer at depth 1 of ordering
     - Layer at depth 2 of ordering
   * - 1, 2
     - layer ``k`` of ordering ``k``
     -
   * - 3
     - 0 of ordering 0, 1 of ordering 2
     - 2 of ordering 1
   * - 4
     - 0 of ordering 0, 2 of ordering 2
     - 1 of ordering 0, 3 of ordering 2

A layer is erased when ``pi_k < PIVOT_FLOOR``. The estimate reports the
number of erased layers and its least pivot to ``vol_mon``.

The group constants are formed once per group::

    (ys, ks) = isq(LLR_SCALE, 4),  rs = rnd(ys * ys, 16)
    K_in  = usat(rnd(m * rs, 18 + 2 ks), 18)        (U6.12)
    K_out = usat(rnd(LLR_SCALE * rm, 6), 18)        (U4.14)

Substitution
------------

Per RE and ordering, with ``b'_i = b[pi_i]``, the targets are found from the
last depth up and the unconstrained estimate from depth 1 down::

    c_n  = sat(rnd(b'_n * im_n, 16 + ie_n), 28)
    c_i  = sat(rnd(t_i * im_i, 16 + ie_i), 28)
           t_i = sat(rnd(b'_i 2^10 - sum_{k>i} conj(l_ki) * c_k, 10), 34)

    sh_1 = sat(rnd(c_1 * im_1, 16 + ie_1), 16)
    sh_i = sat(rnd(u_i * im_i, 16 + ie_i), 16)
           u_i = sat(rnd(c_i 2^10 - sum_{k<i} l_ik * sh_k, 10), 34)

The nearest level of ``sh`` per axis is ``a = 2 (sh >>> 11) + 1`` clamped to
``[-(L-1), L-1]``. In exact mode at ``NT = 2`` the decision-feedback target
is::

    u  = sat(rnd(c_2 * im_2, 16 + ie_2), 26)        per part
    z0 = sat(rnd(u * kappa, 11), 26)                per part

``vol_mf`` issues one ordering per cycle into eight steps of four stages, the
targets from the last depth up and then the estimates from depth 1 down. A
step registers only what later steps and the threshold part read. The target
steps carry their factor entries from issue, and the estimate steps and the
threshold part read theirs from two stores (``vol_ram_1r1w``) that every
substituted ordering writes at issue under a tag of its own.

.. list-table:: Factor stores of ``vol_mf``
   :header-rows: 1

   * - Store
     - Words
     - Contents
     - Read
   * - ``u_steps.u_row_store``
     - 32
     - Off-diagonal entries ``l``
     - 20 cycles after the write, for the depth-2 estimate and the steps after it
   * - ``u_thr_store``
     - 64
     - Off-diagonal and diagonal entries
     - 33 cycles after the write, for the threshold part

Both reads are issued a cycle before the stage that uses the entries. The tag
counts the substituted orderings, so a word is overwritten no earlier than
32 or 64 cycles after its write, which is after its read.

Results
~~~~~~~

Every accepted RE takes the next of the 14 result slots (``MfSlots``) in
order, and keeps it until it is delivered. The results of an RE are stored
one ordering per row in ``vol_mf_result``, at the address formed by the slot
and the ordering, so no register collects the orderings of an RE. The label
stage writes the targets, labels and decision-feedback target of an ordering
(``vol_order_sol_t``, 308 bits) in its row at once. The threshold part
reaches the join seven cycles later and is written at the same address in a
small store of its own, and the linear estimate and weights of a linear RE
are written by slot. The unconstrained estimate ``sh`` is not stored, because
only the linear gains read it, on the way to the join.

.. list-table:: Result stores of ``vol_mf``
   :header-rows: 1

   * - Store
     - Words x bits
     - Written
     - Read
     - Kept in
   * - ``u_row_ram``
     - 56 x 308
     - at the label stage, one row per ordering
     - one row per cycle into the output register
     - 5 ``fakeregfile_64x64``
   * - ``u_quad_ram``
     - 56 x 20
     - at the join, one row per ordering
     - beside ``u_row_ram``
     - registers
   * - ``u_lin_ram``
     - 14 x 224
     - at the join of a linear RE
     - with the first row of the RE
     - registers

When the join of an RE's last ordering has passed and the output register is
free or being taken, the rows of the RE are read one per cycle, ordering 0
first, each into its own section of the output register. The register is
valid two cycles after the last row is read, so an RE with ``n`` orderings
can leave ``n + 1`` cycles after the one before it at the earliest. That is
within the four-cycle RE slot of every shape with one or two orderings and
the twelve-cycle slot of four orderings. Orderings that the RE does not have
are driven as zero, and so are the linear fields of an RE that is not linear.
Each section loads on a register of its own, so no enable spans the whole
output.

The factors of an RE are held in two registers until the RE has issued its
orderings. The response of ``vol_chbuf`` is loaded in five parts (the four
orderings and the shared fields), each on its own copy of the slot decode,
which is registered a cycle ahead from the read pipeline of ``vol_mf``. The
copies keep the synthesis attribute ``keep``, so they are not merged.

Cost tables
-----------

Per RE, layer ``l < NT``, axis and level ``j < L``, ``vol_llr`` builds::

    bias  = rnd(mcq2 * ((L-1)^2 - a_j^2), 12)
    w_b   = rnd(|la_b| * K_in, 8)                   per bit of the layer
    prior = sum over the axis bits b of w_b where (la_b > 0 and bit b of
            level j is 1) or (la_b < 0 and bit b of level j is 0)
    cost  = usat(bias + prior, 20)

``la_b`` is the a priori byte of the bit (``|-128| = 128``). When
``APRIORI_EN = 0`` every ``w_b`` is 0. Costs of levels ``j >= L`` are 0.

With ``K_in < 64``, every ``w_b`` is at most ``2^17``, so ``prior`` is at
most ``2^19`` (four bits on an axis) and ``bias`` is below ``2^7``: the
saturation never cuts a cost, and every cost holds the whole ``w_b`` of each
bit that its level disfavours.

Lanes
-----

A lane evaluates one extended path per cycle. The pass broadcasts the target
``c`` of its depth, the table ``ltab[j] = l_dd * a_j`` (exact, S19.10) of the
depth's diagonal entry and the cost tables of the depth's layer. Each lane has
a parent metric, a partial sum ``part`` (S19.10, complex) and the level pair
``(jI, jQ)`` of the symbol it tries::

    rI     = ltab[jI] + partI - cI
    rQ     = ltab[jQ] + partQ - cQ
    eI, eQ = sat(rnd(rI, 4), 15), sat(rnd(rQ, 4), 15)
    dist   = usat(rnd(eI^2 + eQ^2, 8), 20)
    cost   = cost_I[jI] + cost_Q[jQ]
    metric = usat(parent + dist, 20) + cost        keep_parent = 0
    metric = parent + usat(dist + cost, 20)        keep_parent = 1

The pass flag ``keep_parent`` is 1 for the depth-2 pass of exact mode only,
whose parent already holds the reference layer's cost (Exact mode). In both
forms the ceiling can cut the distances and the costs of the other layers,
but never the costs of the reference layer, which gives the LLRs, so a final
metric holds the whole cost of each of its reference layer's bits. A metric is below ``2^22 - 1``:
with ``keep_parent = 0`` it is at most ``2^20 - 1 + 2 (2^20 - 1)``, and with
``keep_parent = 1`` its parent is such a metric and the rest is below
``2^20``. An idle lane
gives ``2^22 - 1``, above every metric of a present path. Where a lane metric
becomes the parent of a later depth (trellis mode), it is saturated at
``2^20 - 1`` first, which gives ``usat(parent + dist + cost, 20)``.

The lane forms both cases as one sum with a ceiling that depends on the
case::

    metric = min(parent + cost + dist, 2^20 - 1 + (keep_parent ? parent : cost))

which adds no adder to the third stage: its compare takes a register in
place of a constant. The sum needs 23 bits, because a saturated distance of
``2^21`` on a parent at the ceiling with the largest costs exceeds
``2^22 - 1`` before the compare cuts it.

A lane takes three cycles (``LaneLatency``). The first registers the lane
input beside the pass tables, the second forms the saturated residuals, the
parent plus costs and the ceiling, and the third squares, sums, rounds and
takes the ceiling where the sum exceeds it. The
sweep and the trellis drive present a pass, its tables and the lane inputs
from logic, and the lane owner (sweep or search) selects between them in
front of the lanes. The lane input register behind that select is the only
register of the lane inputs, so a pass returns its metrics three cycles after
it leaves its unit. The tables ``c``, ``ltab`` and the costs are registered
once for every 64 lanes, the pass flag ``keep_parent`` once for every 16
lanes, because it selects every bit of a lane's ceiling, and every lane has
its own register of the lane owner, so that no table bit or flag drives more
than about a thousand pins. The selection tree, the last-depth folds and the partial sum update
copy their step fields and valid flags the same way.

The trellis drive prepares a pass in four stages: the step choice, the reads
of the context memories, the level table with the survivor slots and lane
positions, and the slot select of every lane, which goes to the lanes from
logic. The buffers of the memory words load in every cycle, because the next
stage reads them only in the cycle after a first pass. That stage registers
its load enable in four copies (level table and target, costs, and each half
of the slots) and the placement of the pass (pass index, last depth,
modulation, ``u`` and the slot count) once for every 16 lanes, so that none
of these bits drives more than about a thousand pins.

The lanes change owner only while the unit that holds them is empty. The
search hands them to the sweep when an exact RE waits and the drive has no
live context. A context is released by the last final pass of its RE as that
pass leaves ``vol_trellis_out``, so every final pass of the search has gone
to ``vol_llr`` by then. The sweep hands them to the search when a trellis RE
waits and every ordering that the sweep has taken has delivered its last
final pass (``exact_open_q``, which counts ``NT`` orderings per RE). The
owner flag and all its copies are loaded together, in the cycle that the
change is decided, and the waiting RE is offered to the new owner in that
same cycle. An empty unit issues no pass in the cycle in which it is offered
an RE, so the copies always hold the new owner before its first pass. A change
of owner therefore costs no cycle, and a lone job takes the same time
whatever mode the job before it had. The final passes reach ``vol_llr`` in RE
order across a change of mode too.

Exact mode
----------

The lanes enumerate every level pair of the reference layer of an ordering.
Lane results are indexed on a grid: grid index ``g = 16 jI + jQ``, and pass
``p`` of a depth carries grid indices ``p*LANES`` to ``(p+1)*LANES - 1`` with
``LANES`` the lane count of the build. With 256 lanes every modulation takes
one pass per depth. Grid entries with ``jI >= L`` or ``jQ >= L`` are unused,
their lanes are idle and their results read as ``2^22 - 1``. At
``NT = 1`` the metric of a level pair is one lane evaluation at depth 1 with a
zero parent and zero partial sum. At ``NT = 2`` a second pass evaluates depth 2
with the other layer sliced by decision feedback. For the level pair ``(jI, jQ)`` with amplitudes
``(aI, aQ)`` and ``s = aI + i aQ``::

    m1   = lane(parent 0, part 0, (jI, jQ), depth 1)      keep_parent = 0
    z    = z0 - dfe * s                               (exact, complex)
    j2   = per part, the count of thresholds T_j (j = 1 .. L-1) with T_j <= z
    part = l_21 * s                                   (exact, complex)
    m2   = lane(parent m1, part, (j2I, j2Q), depth 2)     keep_parent = 1

The final metric of the level pair is ``m2``, which is
``usat(dist_1, 20) + cost_ref + usat(dist_2 + cost_2, 20)``: the reference
layer's cost ``cost_ref`` of depth 1 passes the depth-2 ceiling whole.

The depth-2 cost of the sliced layer on one axis is ``w (a - z)^2 + P(a)``
plus a constant, where ``w`` is the layer's weight after the bias cost and
``P`` its prior cost. The slice takes the level at the bottom of the lower
envelope of these parabolas, so it is the exact minimum over the sliced layer
also with a priori input. The thresholds are formed once per RE, ordering and
axis by ``vol_llr`` from the prior part ``P_j`` of the sliced layer's cost
table (the ``prior`` term of the cost rule, 0 when ``APRIORI_EN = 0``) and
``winv`` of the ordering::

    Q_j      = rnd(P_j * winv_m, 12 + 2 winv_e)                 j < L
    th(i, j) = (a_j + a_i) 512 + rnd((Q_j - Q_i) * RK[j - i], 16)   i < j < L
    E_j      = max over i < j of th(i, j)                       j = 1 .. L-1
    T_j      = sat(min over k = j .. L-1 of E_k, 26)

with ``RK[k] = round(65536 / k)`` for ``k = 1 .. 15``. Without a priori input
every ``T_j`` is the midpoint ``(a_j - 1) 1024``, so the slice rounds ``z`` to
the nearest level and clamps it. A tie (``T_j = z``) takes the higher level.

Sweep schedule
~~~~~~~~~~~~~~

``vol_sweep`` keeps the table lines and the slice items of its eight store
slots in two RAMs of 16 words, one word per store slot and ordering (780 bits
each). It holds two REs in lane slots, each with a header and, per ordering,
the level tables, the costs of the layer of the same index and the slice
tables. A waiting record's store slot is read one ordering per cycle. The
first ordering's words are built into the free lane slot as they come out,
and the record is accepted with the second ordering's words. The first
ordering may go into the lane slot whose last pass leaves in the same cycle,
because that pass reads the slot before the write. A lane slot is written in
banks of 512 bits, and each bank has its own registered copy of the write
select.

In every cycle the sweep issues one pass. A depth-1 result of a two-layer RE
returns three cycles after its pass and starts the depth-2 pass of the same
ordering at once. Any other cycle takes the next depth-1 pass of the oldest
slot that still has one. The sweep follows its own depth-1 passes of
two-layer REs and registers the depth-2 choice one cycle ahead, in one copy
for each table read and one for every 16 lanes, so that no copy drives more
than about a thousand pins. The slot and ordering of the slice tables are
copied the same way. The slice tables and the sliced levels load in every
cycle without an enable, because the depth-2 pass reads them in the cycle
after they are formed.

At 256-QAM with two layers the sweep issues a pass in every cycle, which is
4 cycles per RE at 256 lanes. The REs retire in a pattern that repeats every
three REs, so a rate measured over a window of REs should span a multiple of
three. An RE takes at least three cycles from the store, so single-layer REs
run at 3 cycles per RE at 256 lanes (``tb_lanes``), inside the RE slot of 4.

Trellis search
--------------

Trellis mode searches every ordering of its ``NT`` (see Factors) depth by
depth, from depth 1 to depth ``NT``, with ``U`` states, ``V = M/U``
sub-nodes per state and at most ``P`` survivors per state. The reference
layer of an ordering is the layer at its last depth, and a layer's LLRs come
only from its own reference ordering.

States and sub-nodes
~~~~~~~~~~~~~~~~~~~~

With ``u = log2 U``, the state of a symbol is the top ``u`` bits of its label
(``label >> (q - u)``, so ``b0`` is the top state bit and ``U = 4`` splits the
constellation by quadrant), and its sub-node is the rest of the label
(``label & (V - 1)``). A symbol enters the lanes as its level pair, taken from
its label with the mapping of Symbols and labels.

Search steps
~~~~~~~~~~~~

Orderings that share their first depths (the first two orderings at
``NT = 3``, and the pairs at ``NT = 4``, as listed in Factors) search those
depths once, as one step per depth. At a shared depth the step takes the row,
the target ``c`` and the inverse pivot of the first ordering of the pair. A
depth that is not shared is a step of one ordering. The number of steps at
depth ``i`` is ``N_i`` of the RE slot table.

The steps of an RE are numbered depth by depth and, within a depth, by
ordering, as the table gives. Steps ``2k`` and ``2k + 1`` form pair ``k``,
whose pivots and factors arrive in table line ``k`` and whose targets share
one word of the drive's target store. The lane part is the part of the
parent's survivors that the step's paths read (see Partial sum update).

.. list-table:: Steps of an RE
   :header-rows: 1
   :widths: 10 10 10 20 10 15 25

   * - ``NT``
     - Step
     - Pair
     - Orderings
     - Depth
     - Parent
     - Lane part
   * - 1
     - 0
     - 0
     - 0
     - 1
     - root
     - none
   * - 2
     - 0
     - 0
     - 0
     - 1
     - root
     - none
   * - 2
     - 1
     - 0
     - 1
     - 1
     - root
     - none
   * - 2
     - 2
     - 1
     - 0
     - 2
     - 0
     - 0
   * - 2
     - 3
     - 1
     - 1
     - 2
     - 1
     - 0
   * - 3
     - 0
     - 0
     - 0 and 1
     - 1
     - root
     - none
   * - 3
     - 1
     - 0
     - 2
     - 1
     - root
     - none
   * - 3
     - 2
     - 1
     - 0
     - 2
     - 0
     - 0
   * - 3
     - 3
     - 1
     - 1
     - 2
     - 0
     - 2
   * - 3
     - 4
     - 2
     - 2
     - 2
     - 1
     - 0
   * - 3
     - 5
     - 2
     - 0
     - 3
     - 2
     - 0
   * - 3
     - 6
     - 3
     - 1
     - 3
     - 3
     - 0
   * - 3
     - 7
     - 3
     - 2
     - 3
     - 4
     - 0
   * - 4
     - 0
     - 0
     - 0 and 1
     - 1
     - root
     - none
   * - 4
     - 1
     - 0
     - 2 and 3
     - 1
     - root
     - none
   * - 4
     - 2
     - 1
     - 0 and 1
     - 2
     - 0
     - 0
   * - 4
     - 3
     - 1
     - 2 and 3
     - 2
     - 1
     - 0
   * - 4
     - 4
     - 2
     - 0
     - 3
     - 2
     - 0
   * - 4
     - 5
     - 2
     - 1
     - 3
     - 2
     - 2
   * - 4
     - 6
     - 3
     - 2
     - 3
     - 3
     - 0
   * - 4
     - 7
     - 3
     - 3
     - 3
     - 3
     - 2
   * - 4
     - 8
     - 4
     - 0
     - 4
     - 4
     - 0
   * - 4
     - 9
     - 4
     - 1
     - 4
     - 5
     - 0
   * - 4
     - 10
     - 5
     - 2
     - 4
     - 6
     - 0
   * - 4
     - 11
     - 5
     - 3
     - 4
     - 7
     - 0

A step starts from the survivor slots of its parent (for depth 1, one
root slot of metric 0 and no symbols). After a shared depth, each ordering of
the pair continues from the same slots. A slot holds a metric, the symbols of
the depths so far and a present flag. With ``S`` slots before the step, the
step has ``S * M`` extended paths, one per slot and symbol. The extended path
of slot ``k`` (``0 <= k < S``) with symbol ``x`` at depth ``d`` of ordering
``t`` is evaluated by the lane rule with::

    parent = metric of slot k
    part   = sat(sum_{j<d} l_dj * s_j, 29)     per part, exact products and sum
    keep_parent = 0
    c      = c_d,   ltab[j] = l_dd * a_j,   costs of layer pi_d

where ``s_j`` are the slot's symbols and ``l``, ``c`` are taken as the step
takes them. An extended path is present when its slot is present.

Survivor selection
~~~~~~~~~~~~~~~~~~

At every depth but the last, each state keeps ``Pd = min(P, S * V)``
survivors, so the step leaves ``U * Pd`` slots, which is ``S_i`` of the RE
slot formula. The extended paths of a state are its ``S * V`` paths whose
symbol lies in the state. They are ranked by the key

  (absent, metric, ``k``, sub-node)

in ascending order, where absent is 0 for a present path and 1 otherwise,
and metric is the lane metric saturated at ``2^20 - 1`` (Lanes), so a present
path always ranks before an absent one and ties of metric resolve to the lower
slot and then the lower sub-node. The state's ``Pd`` best paths in
this order become slots ``s * Pd`` to ``s * Pd + Pd - 1`` of the next depth
in rank order, where ``s`` is the state. A slot is present when its path was
present and it is not purged.

Purge
~~~~~

With ``PURGE_EN = 1``, a survivor of rank 1 or higher in its state whose
metric exceeds the step's threshold is purged, and its slot is absent. The
survivor of rank 0 is never purged, so every state keeps a present slot and
every later step has a present path in every state. Because survivors are
ranked by metric, the purged survivors of a state are the last ones of its
list. Purged paths still take their lanes, so the number of passes does not
change.

The threshold of ordering ``t`` is the metric ``D_t(x^d)`` of the vector
``x^d`` of nearest symbols, where ``x^d`` takes at each depth ``d`` the
nearest level pair of ``sh_d`` of ordering ``t`` (see Substitution). It is
evaluated with ordering ``t``'s own rows and targets at every depth, shared
or not, in two parts. ``vol_mf`` forms the quadratic part per ordering::

    part_d = sat(sum_{j<d} l_dj * x_j, 29)                  per part
    rI, rQ = l_dd * xI_d + partI_d - cI_d,  l_dd * xQ_d + partQ_d - cQ_d
    eI, eQ = sat(rnd(rI, 4), 15), sat(rnd(rQ, 4), 15)
    quad_t = usat(sum_d usat(rnd(eI^2 + eQ^2, 8), 20), 20)

where ``xI_d`` and ``xQ_d`` are the amplitudes of ``x_d``. The cost stage of
``vol_llr`` adds the costs, one layer per table line, and the record carries
the result::

    T_t = usat(quad_t + sum_d (costI_(pi_d)[x_d] + costQ_(pi_d)[x_d]), 20)

A step of one ordering takes its ``T_t``, and a shared step the larger
``T_t`` of the pair. With ``PURGE_EN = 0`` nothing is purged.

Last depth
~~~~~~~~~~

At the last depth of ordering ``t`` every one of the ``M`` symbols keeps the
least lane metric of its present extended paths, whether purged or not. A
grid entry without a symbol (``jI >= L`` or ``jQ >= L``) reads ``2^22 - 1``. Every
symbol has at least one present path, so every bit of the reference layer
sees both hypotheses. These ``M`` metrics are the ordering's final metrics,
indexed on the grid of Exact mode and reduced to LLRs as in LLR output.

With ``PURGE_EN = 1``, a symbol whose least metric, saturated at
``2^20 - 1``, exceeds ``T_t`` counts as one recovery, except the best symbol
of each state (least metric, ties to the lower sub-node), whose path is never
purged. The count does not depend on the
tie rule, because it is, per state, the number of its symbols above ``T_t``
less one when all of them are. The recoveries of every ordering of an RE are
added and reported to ``vol_mon``.

At ``NT = 1`` the only depth is the last, so the final metrics are the lane
metrics of the ``M`` symbols, as in exact mode at ``NT = 1``.

The last-depth unit (``vol_trellis_last``) folds the lanes of each pass to
one least metric per symbol and keeps the least over the passes in a grid of
256 metrics. An absent path enters the folds with ``2^22 - 1``, above every
metric of a present path, so a key needs no absent bit, and every symbol has
a present path. The final
passes (``vol_trellis_out``) send the first lane-wide part of the grid in the
cycle that the grid is complete and keep only the rest for the passes that
follow. At 256 lanes a grid takes one pass and nothing is kept. The drive
holds last-depth steps apart by the final passes of the one before, so a grid
never arrives while the last one is still being sent.

Exhaustive reference
~~~~~~~~~~~~~~~~~~~~

The fixed-point metric of ordering ``t`` is the chain of lane evaluations that
the search makes along a full path, with the rows and targets of the steps
(the first ordering's at shared depths). With ``PURGE_EN = 0`` and
``U * P >= M^(NT-1)`` every state keeps all of its paths at every depth but
the last, so the final metric of every symbol is the least metric over all
``M^(NT-1)`` vectors of the other layers, and the trellis LLRs equal those of
the exhaustive search over all ``M^NT`` vectors of each reference ordering.

Lane order
~~~~~~~~~~

The order in which extended paths occupy the lanes sets the passes but no
result, because the rules above fix every survivor and every final metric.
The slots of a step are padded to ``S' = pow2(S)`` with absent slots. At a
depth other than the last, the extended path of state ``s``, slot ``k`` and
sub-node ``v`` has the index ``(s * S' + k) * V + v``, so that the paths of
every state fill an aligned block of ``S' * V`` indices. At the last depth
the index is ``k * M + jI * L + jQ`` for the symbol of level pair
``(jI, jQ)``. Pass
``p`` of a step carries indices ``p * lanes`` to ``(p + 1) * lanes - 1``.

Partial sum update
~~~~~~~~~~~~~~~~~~

The update (``vol_trellis_mac``) takes the 16 survivor slots of every step
that has children and forms, per slot, the lane parts of the next depth:
part 0 for the step's ordering and, where a shared depth is followed by two
orderings, part 2 for the second one. Each part is computed whole from the
symbols of the slot's path::

    part = sat(sum_{j<=d} l_rj * s_j, 29)     r = d + 1, per part

so no partial sum is stored between depths. Only the path symbols are kept.
The symbol store holds four sets per context. Every step below 4 that has
children writes the symbols of its slots (its own symbol and, at depth 2, the
parent's depth-1 symbol) into word ``4 * context + step``, whether or not a
later update reads them. The update of a step at depth 2 or 3 reads the set
of its parent at ``4 * context + parent``. Steps 4 to 7 never write, so no set
reaches a word of another context. Those of them with children (step 4 at
``NT = 3`` and steps 4 to 7 at ``NT = 4``) have them at the last depth, which
has no update, so nothing would read their sets. The drive keeps the metrics
and parts that the lanes read in its own survivor store.

.. list-table:: Symbol sets of the partial sum update
   :header-rows: 1
   :widths: 10 30 60

   * - ``NT``
     - Steps that write a set
     - Sets read, by the updates of steps
   * - 1
     - none
     - none
   * - 2
     - 0, 1
     - none
   * - 3
     - 0 to 3
     - set 0 by steps 2 and 3, set 1 by step 4
   * - 4
     - 0 to 3
     - set 0 by step 2, set 1 by step 3, set 2 by steps 4 and 5, set 3 by
       steps 6 and 7

The factors ``l_rj`` of a step come from the table lines of up to three step
pairs (its own, its parent's and its grandparent's). The update keeps the
first three lines of an RE in registers and, as each line arrives, writes one
word per context and step pair with every factor that the pair's two steps
read at any layer count. The lines of an RE arrive back to back with rising
index, so the buffered lines always belong to the RE being written. The
positions of the word and the four factor slots that a step reads from it are
constant tables built from the step table. Factor slots 0 to 2 are columns 1
to 3 of part 0, and at depths 1 and 2 slots 2 and 3 are columns 1 and 2 of
part 2. A slot whose column lies above the step's depth ``d`` reads no factor
and its term is zero, so at depth 1 only slots 0 and 2 contribute
(``l_21 s_1`` for each part) and at depth 3 slot 3 is unused. Lines of pairs
4 and 5 hold last-depth steps only and are not stored.

.. list-table:: Stages of the partial sum update
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - 0
     - The select result arrives. The factor word of the step's pair and the
       symbol set of its parent are read.
   * - 1
     - Each slot's symbol and parent slot are decoded from its state and
       index, and the word position of each factor slot is looked up. The
       memory words are registered.
   * - 2
     - The parent's symbols are picked per slot and the set's symbols are
       written. Each of the step's four factors is multiplied by the
       amplitude of every level into a table of 16 products per part, and
       the levels of the symbols that the factor slots take are registered.
   * - 3
     - Each factor slot gives one complex term per survivor slot, from two
       table entries per part and their sum.
   * - 4
     - Terms 0, 1 and (at depth 3) 2 form part 0, terms 2 and 3 form part 2.
       Both are saturated to 29 bits.
   * - 5
     - The set goes to the drive with its present flags and metrics.

A set's symbols are written in stage 2, three cycles before the drive learns
that the set exists, so no child can read them earlier. The memories are
read only through registers. With the drive's store write, a set is ready six
cycles after its select result (``TrMacLatency``).

.. list-table:: Stores of the trellis search units over 2,048 bits
   :header-rows: 1
   :widths: 18 14 12 32 24

   * - Store
     - Unit
     - Words x bits
     - Access
     - Kind
   * - ``u_set_ram``
     - ``vol_trellis_drive_store``
     - 128 x 1,264
     - One write per stored set, one read per step past depth 1 at its
       first pass
     - register file macros with one read and one write port
   * - ``u_part2_ram``
     - ``vol_trellis_drive_store``
     - 32 x 928
     - Single port: one write per set of a split step (one buffer), one read
       per step that takes part 2, reads at least three cycles apart
     - single-port SRAM macros
   * - ``u_target_ram``
     - ``vol_trellis_drive_store``
     - 128 x 112
     - One write per step pair in the cycles after the start, one read per
       step at its first pass
     - register file macros with one read and one write port
   * - ``u_cost_ram``
     - ``vol_trellis_drive_store``
     - 64 x 640
     - One write per table line of a layer, one read per step at its first
       pass
     - register file macros with one read and one write port
   * - ``u_head_ram``
     - ``vol_trellis_drive_store``
     - 128 x 48
     - One write per table line, one read per step at its first pass
     - register file macros with one read and one write port
   * - ``u_fac_ram``
     - ``vol_trellis_mac``
     - 64 x 432
     - One write per table line of pairs 0 to 3, one read per step in
       stage 0
     - register file macros with one read and one write port
   * - ``u_sym_ram``
     - ``vol_trellis_mac``
     - 64 x 256
     - One write per step 0 to 3 with children in stage 2, one read per
       step past depth 1 in stage 0
     - register file macros with one read and one write port
   * - ``grid_q``
     - ``vol_trellis_last``
     - 256 x 22
     - Every pass of a last-depth step
     - registers

Step issue
~~~~~~~~~~

The drive moves every pass through four stages (A to D) of one cycle each,
and the first pass of a step reads the step's memory words in stage A. The
table gives the cycles of one step, counted from the cycle ``t`` of the search
that finds it.

.. list-table:: Cycles of a step in the drive
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Work
   * - ``t``
     - The search picks one of the eligible steps (its parent's set stored
       or, at depth 1, its context set up, not taken yet and not held back by
       the rules below) in the order given in RE slot and registers it. It
       reads only registers and the take of cycle ``t``, whose step it
       leaves out.
   * - ``t + 1``
     - The pick is taken if stage A is empty or holds the last pass of its
       step, and a last-depth pick only when the spacing of the final passes
       allows it (see Last depth). Otherwise the pick is dropped, and the
       pick of cycle ``t + 1`` takes its place.
   * - ``t + 2``
     - The first pass is in stage A. The pivot, target and cost words of the
       step are read, and past depth 1 also the parent's survivor set and,
       for a step that takes part 2, the part 2 word.
   * - ``t + 3``
     - Stage B registers the words.
   * - ``t + 4``
     - Stage C multiplies the diagonal entry by every amplitude, picks the
       parts of the slots and places every lane.
   * - ``t + 5``
     - Stage D presents the pass at the drive's outputs, where the lanes,
       the selection and the last-depth unit register it.

The later passes of the step follow in stage A in consecutive cycles, and
the next step is taken in the cycle in which the last of them is in stage A.
A step at depth 1 becomes eligible in the second cycle after its RE starts,
once the context's search shape is registered, so it is taken three cycles
after the start at the earliest and reads its words one cycle later. A step
past depth 1 becomes eligible in the cycle after its parent's set arrives
from ``vol_trellis_mac``, because the search does not see a set in its
arrival cycle, so it is taken two cycles after that set at the earliest.

Stores of the drive
~~~~~~~~~~~~~~~~~~~

The drive keeps per context only what a later pass reads. The first pass of a
step reads one word of each store, and a step can be taken in every cycle, so
each store must deliver a step's whole word in one read. The cost store
(64 x 640) is read this way at every step and fills its 64-deep macros.

The depths of the stores follow the most layers of the build
(``MaxLayers``). The two orderings of a pair share all but their last two
depths, so ``NT`` orderings take ``NT^2/2 + NT`` steps, of which all but the
``NT`` last-depth steps leave survivor sets. ``vol_trellis_pkg`` derives the
step count, the set count and the widths of their addresses from
``MaxLayers`` (12 steps and 8 sets at four layers), and the set, target and
head stores take their depths from these counts and the cost store from
``MaxLayers``.

The target store keeps the target ``c`` of each step's own ordering and
depth (56 bits), the two steps of a pair in one word at ``8 * context +
pair``, the address of the pivots. At the start the drive picks the step
targets from the record into a hold register of six pairs. It writes them one
pair per cycle from the next cycle on, pair 0 first. Pair 0 holds the depth-1
steps, which are the only ones that can be taken before a set is stored, and
the first read of an RE comes four cycles after its start at the earliest.
Pairs 1 to 5 hold steps that wait for their parent's set. An RE starts only
while at most the last pair of the RE before is left to write. Two starts are
therefore at least as many cycles apart as the first RE has step pairs, which
equals its number of table lines (six at ``NT = 4``).

A survivor set keeps the present flag, the metric and part 0 of each slot
(1,264 bits) at ``8 * context + step``. Part 2 is read only by the second
ordering after a shared depth (step 3 at ``NT = 3``, steps 5 and 7 at
``NT = 4``). Only the parents of these steps (``step_splits``) keep it, in a
single-port store at ``2 * context + step[0]`` (928 bits). A step that takes
part 2 reads both stores in the same cycle. The port of the part 2 store reads
for such a step and otherwise writes, first a waiting set and then an
arriving one. A set that arrives during a read waits in one buffer.

The search of cycle ``t`` leaves out every step that takes part 2 while a set
waits in the buffer in that cycle, the part 2 store is read in it, or the
take of the cycle is such a step. Because the part 2 read of a step falls in
cycle ``t + 2`` with its other reads, two part 2 reads are at least three
cycles apart, no set waits in the cycle of a read, and a set that arrives in
the cycle of a read is written from the buffer in the next cycle. The buffer
can load in every cycle, and a set that arrives while the buffer is written
takes its place. The arriving sets stay out of the search because they come
from ``vol_trellis_mac`` late in the cycle. A held-back step gives its cycle
to another eligible step. Assertions in the drive check every rule of this
section.

Linear mode
-----------

Linear mode detects each layer from its own unconstrained estimate, without
the lanes. ``vol_chol`` forms the factors of every ordering of trellis mode
for the job's ``NT``, so that every layer gets its pivot ``pi_k`` by the rules
of Factors, and ``vol_mf`` substitutes with the first ordering only. That
ordering is the natural one (0 to ``NT-1``), so the estimate ``sh`` of depth
``k + 1`` is that of layer ``k``, written ``sh_k`` below.

Per RE and layer ``k``, the estimate is unbiased and weighted by its
post-detection SINR ``gamma_k = pi_k - 1``::

    g        = max(pi_k - 256, 1)                      (U16.8, gamma_k)
    (yg, kg) = isq(g, 8),  rg = rnd(yg * yg, 16)
    q        = rnd(pi_k * rg, 8 + 2 kg)                (U9.16, pi_k / gamma_k)
    xt       = sat(rnd(sh_k * q, 16), 16)              per part, S6.10
    w        = usat(rnd(mcq2 * g, 12), 24)             (U12.12, m c_q^2 gamma_k)

For each axis and level ``j`` of the layer, with the amplitude ``a_j``::

    d      = xt - 1024 a_j
    lin[j] = usat(rnd(w * d^2, 28), 20)
    min[j] = lin[j] + prior[j]

where ``prior[j]`` is the a priori part of the cost table (the bias term is
not used in linear mode, because ``xt`` is already unbiased). As in the
lanes, the ceiling cuts the distance only, so ``min[j]`` holds the whole
prior and stays below ``2^20 + 2^19``. The LLRs of the
layer's bits on that axis follow LLR output with these per-PAM minima, since
the terms of the other axis cancel in every difference. Erasure, clip
scale-down, extrinsic output and saturation are those of the other modes.

``vol_llr_lin`` forms ``prior[j]`` itself, by the rule of Cost tables, from
the a priori bytes of the layer and ``K_in``, which the record carries. It
picks the layer's bytes in stage 1, weighs them in stage 3 and adds the
weights of every level in stage 4, beside the metric terms. A byte of zero
has zero weight, so the sign bit of a byte alone decides whether its weight
enters. Stage 3 also decodes the amplitude of every level, so that the
modulation does not reach the adders of stage 4. Stages 2 to 4 load in every
cycle, because their valid travels beside them.

LLR output
----------

For the reference layer ``l`` of an ordering, ``vol_llr`` keeps per-PAM
minima over the final metrics ``D(jI, jQ)``: ``minI[j]`` is the least metric
with ``jI = j`` and ``minQ[j]`` the least with ``jQ = j``, merged over passes.
For each bit ``b`` of the layer, on axis I (``b`` even) or Q (``b`` odd)::

    delta = min over levels j whose bit b is 1 of min[j]
            - min over levels j whose bit b is 0 of min[j]
    x     = rnd(delta * K_out, 18)
    x     = x - la_b                                  when APRIORI_EN = 1
    x     = sign(x) (|x| >> CLIP_SHIFT)               when the RE is clipped
    llr   = 0 when layer l is erased, else min(max(x, -127), 127)

The minima are ``FinalW`` wide and taken over the levels ``j < L`` of the
other axis, and a level with no metric (``j >= L``) reads ``2^22 - 1``.
``delta`` takes 23 bits, the product ``delta * K_out`` 41 bits and ``x`` 23
bits, so nothing saturates before the clamp to -127 .. 127. Every candidate whose bit ``b`` has the value that
``la_b`` disfavours carries the bit's own prior cost ``w_b`` whole in its
final metric (Cost tables, Lanes, Exact mode, Linear mode), and no other
candidate carries it, so ``delta`` holds ``w_b`` exactly with the sign of
``la_b``, and in max-log it cancels against ``la_b``. Apart from the
rounding of ``w_b``, ``K_in`` and ``K_out``, every output is therefore
independent of the bit's own a priori LLR in all three modes. The one
exception is the purge of trellis mode (``PURGE_EN = 1``). Its threshold
``T_t`` is the metric of the nearest-symbol vector and holds the prior cost
of every layer, and a shared step takes the larger threshold of its pair, so
a bit's own prior can change which paths are purged and, through them, its
output at ``NT >= 2``, and the ``RECOVERIES`` count at every ``NT``.

The sweep and the trellis search deliver the final passes of one RE before
any final pass of the next RE, in the order in which the REs left the cost
stage, and the passes of one ordering in ascending pass order. This holds
across a change of mode, because the lanes change owner only when the
previous owner has delivered its last final pass (see Lanes). The trellis
search delivers the final metrics of an ordering as final passes on the grid
of Exact mode. The orderings of one RE may arrive in
any order.

A positive LLR favours 0. An RE yields ``NT q`` bytes, layer 0 first, each
layer in bit order ``b0 .. b(q-1)``. The per-PAM minima give the same value as
the minimum over every symbol whose bit ``b`` has the given value.

Output queue
~~~~~~~~~~~~

The output stage writes the bytes of each layer, as the layer leaves the
saturation, into the layer store (``u_layer_ram``, 64 bits per word) at the
word of the RE's queue slot and the layer. The layers of an RE may arrive in
any order. Once the last layer of an RE is written, its words are read one
per cycle, layer 0 first, registered, and placed at byte ``l q`` of an
assembly register. A complete RE moves to the output register that the packer
reads. At most two REs are between their first read and the packer, one in
the assembly and one in the output register, so a word never reaches a full
assembly. An RE reaches the packer ``NT + 4`` cycles after its last layer
leaves the saturation, where it took one cycle when the queue held whole REs
in registers. The reads of the next RE overlap with the wait for the packer.

The queue has ``LaneReInFlight + 5`` slots (21). An RE takes its place when
its first final pass or linear layer reaches the output stage and gives it up
when the packer takes the RE. The output stage counts these REs
(``reserved_q``) and asserts the grant (``re_credit_o``) while the count plus
``LaneReInFlight + 1`` fits in the slots, that is, while at most four REs hold
a place. The sweep, the trellis search and ``vol_llr_lin`` start an RE only
under the grant, and each has at most ``LaneReInFlight`` started REs that have
not yet reached the output stage. ``vol_llr_lin`` counts its REs against this
limit (``re_flight_q``) as the lanes count theirs. Lane REs and linear REs are
never under way together, because a linear RE starts only once the lanes are
empty and a lane RE is sent only once ``vol_llr_lin`` is empty. The sweep and
the trellis search take turns in the same way. When the write channel holds
off the packer, the grant falls and the REs already started still find free
slots, so a slot is written again only after every layer it holds has been
read. Assertions at the end of ``vol_llr_out`` check the count, that no slot
is written while it holds unread layers, and that no more REs hold layers than
there are slots.

Stores and wide controls
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: Stores of ``vol_llr`` over 2,048 bits
   :header-rows: 1
   :widths: 24 14 38 24

   * - Store
     - Words x bits
     - Ports and access
     - Kind
   * - Input registers (``in_q``)
     - 2 x 1,175
     - Written when ``vol_mf`` hands over an RE, read by the cost stage until
       its response is joined
     - Registers
   * - Records (``u_cost.rec_q``, ``rec_thr_q``)
     - 6 x 993, 6 x 80
     - Written at the join and the thresholds after the last line, read by
       the lanes or the linear unit in take order
     - Registers
   * - A priori FIFO (``g_prior_col[*].u_prior_ram``)
     - 16 x 256, in two columns of 128
     - One write at the join and one read of the head per RE, the head read
       again in every cycle
     - Registers (4,096 bits)
   * - Layer store (``u_out.u_layer_ram``)
     - 84 x 64
     - One write per layer as it leaves the saturation, one read per layer
       in RE order
     - One ``fakeregfile_128x64``

The a priori FIFO stays in registers at the wrapper's limit. A single-port
macro cannot serve it, because a linear RE of one layer can open in every
cycle after the lanes drain, and a register file with one read and one write
port would take four 64-bit instances, each a quarter full. The records stay
in registers because a record is written whole at the join and read whole
when the lanes take it. A macro would have to be as wide as the record (four
256-bit or sixteen 64-bit instances, each six rows deep).

A control register that loads or selects more than about 1,500 register bits
is copied, one copy per group of bits, and each copy carries a keep attribute
so that synthesis does not merge the copies again. The copies are the tail
pointer of the input registers (one per half of an entry), the pointers of
the a priori FIFO (one per column), the modulation of the a priori stages of
``vol_llr_lin``, and in the cost stage the join controls. The cost stage
forms the join of the next cycle from its read pipeline and registers it as
the select of a late join (three copies), the load of the hold registers
(three) and weights (two), and the write of every record slot (two each).
Assertions check that the copies equal the signals they stand for.

Rules for corner cases
----------------------

* The second ordering of a pair that shares depths also takes the floored
  pivots ``d`` of the shared depths from the first ordering.
* A malformed job reports ``WORST_PIVOT = 0xFFFFFF``.
* In exact mode with a priori input, the depth-2 lane adds the cost of the
  sliced layer (bias and prior) under the ceiling, and the slice thresholds
  take the prior part of the same cost table.
* ``FLOORS`` counts an erased layer once per estimate, and ``ERASURES`` once
  per RE that uses the estimate.
* The layer pivot uses the exact ``CQINV`` while the loading uses the rounded
  ``CQ2``, which biases the pivot by at most 0.13% (256-QAM).

Synthesis
---------

You can synthesize each unit alone at the slow corner with ``make
synth-units`` (``SYNTH_UNITS`` picks the units). For every unit it prints the
registers of each instance, the 25 largest register groups, the macros by kind
and the widest nets traced back to their source, and it ends with one line per
unit. The worst slack is given twice: by the synthesis tool's layout estimate,
which counts buffers on wide nets, and with ideal clocks and unbuffered wires
before repair. ``tools/README.rst`` describes the reports behind the figures.

.. list-table:: Full design and units synthesized alone at 3,125 ps (``make synth``, ``make synth-units``)
   :header-rows: 1

   * - Top
     - Cells
     - Registers
     - Macros
     - Area (um2)
     - Slack, layout estimate (ps)
     - Slack, ideal clocks (ps)
   * - ``vol_top`` (``make synth``)
     - 2,729,731
     - 334,225
     - 159
     - 456,915
     - +47
     - -370
   * - ``vol_csr``
     - 8,461
     - 2,315
     - 8
     - 3,104
     - +102
     - +100
   * - ``vol_mon``
     - 17,701
     - 3,776
     - 0
     - 2,511
     - +6
     - -146
   * - ``vol_seq``
     - 27,302
     - 7,344
     - 0
     - 4,365
     - +31
     - -117
   * - ``vol_dma``
     - 48,791
     - 11,232
     - 9
     - 9,361
     - +424
     - +333
   * - ``vol_ingest``
     - 166,154
     - 29,175
     - 0
     - 24,517
     - +11
     - -177
   * - ``vol_gram``
     - 103,157
     - 20,728
     - 0
     - 15,221
     - +4
     - -244
   * - ``vol_chol``
     - 147,996
     - 30,923
     - 25
     - 28,017
     - +2
     - -342
   * - ``vol_chbuf``
     - 10,749
     - 1,374
     - 26
     - 40,856
     - +802
     - +728
   * - ``vol_mf``
     - 200,402
     - 42,850
     - 16
     - 33,509
     - +7
     - -212
   * - ``vol_llr``
     - 262,784
     - 44,864
     - 1
     - 37,381
     - +8
     - -242
   * - ``vol_sweep``
     - 422,862
     - 22,584
     - 26
     - 59,404
     - +11
     - -297
   * - ``vol_trellis``
     - 1,262,148
     - 112,639
     - 48
     - 192,141
     - +4
     - -365

The units are from ``make synth-units`` on the version before the reads past
array ends were padded and the large files split, which was not run again,
and add up to 329,804 registers and 159 macros, the macro count of the full
design. The full design of this version meets the register budget of 350,000
and the macro budget of 160. Apart from the reset synchronizer's output, no
net of the full design drives more than 1,905 pins before buffering, counted
through buffers and inverters. Replicated controls carry the ``keep``
attribute, so that synthesis does not merge the copies. With ideal clocks the
latest path of the full design runs through the slice sums of the cost stage
of ``vol_llr``, from ``u_slice.select1_q`` to ``u_slice.sum_q``.

The issue of the factor ring starts from the registered copy of the next
slot, which keeps the select of the Gram slots off the paths from the ring
pointer. By the layout estimate the latest path of ``vol_chol`` runs
from the inverse pivot to the pivot products of ``vol_chol_post``
(``cqinv_q`` to ``piv_prod_q``). With ideal clocks it is in the depth-2
pivots, from ``ie2_q`` to ``v_q``. The latest path of ``vol_sweep`` alone
with ideal clocks runs from the pass results at its input (``res_pass_i``)
to the lane outputs (``lane_o``), so it is measured against the input and
output delays of the unit run. The latest path of ``vol_trellis`` with ideal clocks
runs from the modulation in ``c_q`` of the drive through the pivot products
into ``ltab_q``, and by the layout estimate from the step of
``vol_trellis_mac`` into its tables (``step_q`` to ``tab_q``).

``vol_trellis`` has two parts, which the layout takes as blocks of their own.
``vol_trellis_search`` holds the drive and the MAC array.
``vol_trellis_array`` holds the lanes, the selection, the last depth, the
final passes, the side pipeline and the copies of the lane owner. The top
level keeps the mode flags, the routing of the table lines and the inputs that
it passes on to the sweep. The registers divide as follows, on the version
of the unit table above. The 22-bit lane metrics have since added, per lane,
two bits of lane input, a 22-bit ceiling, one bit of base metric and two bits
of metric, two bits per grid entry and fold key, and the copies of the keep
flag.

.. list-table:: Registers of ``vol_trellis`` by instance (``make synth-units``)
   :header-rows: 1

   * - Instance
     - Registers
     - Largest groups
   * - ``u_array.u_lanes``
     - 45,930
     - lane inputs ``lane_q`` (22,272, the only copy), errors (7,680), base
       metrics (5,632), metrics (5,120), pass tables ``tab_q`` (4,640)
   * - ``u_array.u_select``
     - 21,109
     - merge tree data (18,704)
   * - ``u_array.u_last``
     - 16,686
     - grid (5,120) and the keys of the two fold stages (5,120 each)
   * - ``u_search.u_mac``
     - 13,173
     - terms (3,840), product tables (3,712), parts (1,856)
   * - ``u_search.u_drive``
     - 14,482
     - pass placement ``pos_q`` (3,123), set and part 2 buffers (1,264 and
       928), waiting part 2 set (928), target hold (672)
   * - ``u_array.u_out``
     - 24
     - pass count, header and recovery count
   * - ``u_array`` and top level
     - 1,235
     - side pipeline, copies of the lane owner and of the modulation
       (``u_array``), mode flags (top level)

Stores
~~~~~~

Every store of more than 2,048 bits is listed below with its organization in
the full design (``make synth``). A store in registers is an addressed array
of flip-flops, and a macro store sits behind ``vol_ram_1r1w`` (register file
macros with one read and one write port) or ``vol_ram_sp`` (single-port
SRAM macros). Rows used counts the words of a macro column that the store
can address.

A store of up to 4,096 bits stays in flip-flops. A larger one is tiled from
one macro shape, in columns across its width and rows across its depth. The
wrapper takes the shape of least cost, where each instance costs its
footprint with a 2 um halo on every side plus a fixed 600 um^2 for its power
straps and pin access, and the first shape of its list wins a tie. The
register file shapes are ``fakeregfile_32x46``, ``64x64`` and ``128x64``, and
the single-port shapes ``fakeram7_64x256``, ``256x256``, ``128x64``,
``256x32`` and ``2048x39``.

.. list-table:: Stores over 2,048 bits at 256 lanes (``make synth``)
   :header-rows: 1
   :widths: 10 20 10 30 14 6 10

   * - Unit
     - Store
     - Words x bits
     - Ports and access schedule
     - Kind
     - Macros
     - Rows used
   * - ``vol_csr``
     - ``u_queue_ram``
     - 16 x 449
     - 1R1W, one write per accepted push, one read per dequeue
     - ``fakeregfile_64x64``
     - 8
     - 16 of 64
   * - ``vol_seq``
     - ``u_end.entry_q``
     - 16 x 146
     - Written at job start and by the counters, read at job end
     - registers
     - 0
     - -
   * - ``vol_dma``
     - ``u_rd.u_buffer``
     - 128 x 256
     - 1R1W, one beat written per R handshake, one read per record beat
     - ``fakeregfile_128x64``
     - 4
     - 128 of 128
   * - ``vol_dma``
     - ``u_rd`` stream windows ``window_q``
     - 4 x 1,024
     - Every record beat, per stream
     - registers
     - 0
     - -
   * - ``vol_dma``
     - ``u_wr.u_beat_ram``
     - 20 x 289
     - 1R1W, one write per LLR or status beat, one read per W handshake
     - ``fakeregfile_64x64``
     - 5
     - 20 of 64
   * - ``vol_ingest``
     - ``u_apply_est.slot_data_q``
     - 4 x 768
     - Written per result lane, read once per estimate
     - registers
     - 0
     - -
   * - ``vol_ingest``
     - ``u_ctx_fifo``
     - 4 x 675
     - One push per group record, one pop per group
     - registers
     - 0
     - -
   * - ``vol_gram``
     - ``u_prep.out_mem_q``
     - 8 x 1,225
     - Channel written at the last pair, Gram matrix four cycles later,
       read by ``vol_chol`` as it takes the estimate
     - registers
     - 0
     - -
   * - ``vol_gram``
     - ``u_mf.hs_q``
     - 4 x 678
     - Loaded from the channel response, read per layer
     - registers
     - 0
     - -
   * - ``vol_chol``
     - ``u_hs_ram``
     - 32 x 672
     - 1R1W, written when the estimate enters the ring, read for the head
       of the output queue
     - ``fakeregfile_64x64``
     - 11
     - 32 of 64
   * - ``vol_chol``
     - ``g_row[r].u_row_ram``, ``r = 0 .. 3``
     - 128 x (47 + 48 r)
     - 1R1W, one row written per cycle as it is computed, the head reads
       one ordering per cycle
     - ``fakeregfile_128x64``
     - 9
     - 128 of 128
   * - ``vol_chol``
     - ``u_ring.u_work_ram``
     - 16 x 315
     - 1R1W, written at issue, read at stage 9 of the step
     - ``fakeregfile_64x64``
     - 5
     - 16 of 64
   * - ``vol_chol``
     - ``u_ring.gram_q``
     - 13 x 544
     - Written at load, copied one cycle before each visit
     - registers
     - 0
     - -
   * - ``vol_chbuf``
     - channel banks
     - 48 x 256, 3 banks per half
     - Single port, written by ``vol_chol``, read by port 0
     - ``fakeram7_64x256``
     - 6
     - 48 of 64
   * - ``vol_chbuf``
     - factor banks
     - 48 x 256, 10 banks per half
     - Single port, written by ``vol_chol``, read by ports 1 and 2
     - ``fakeram7_64x256``
     - 20
     - 48 of 64
   * - ``vol_mf``
     - ``u_result.u_row_ram``
     - 56 x 308
     - 1R1W, one ordering row written per cycle at the label stage, one
       read per cycle after the RE's last join
     - ``fakeregfile_64x64``
     - 5
     - 56 of 64
   * - ``vol_mf``
     - ``u_result.u_lin_ram``
     - 14 x 224
     - Written at a linear RE's join, read when its delivery starts
     - registers
     - 0
     - -
   * - ``vol_mf``
     - ``u_steps.u_row_store``
     - 32 x 288
     - 1R1W, written at issue, read 20 cycles later
     - ``fakeregfile_64x64``
     - 5
     - 32 of 64
   * - ``vol_mf``
     - ``u_thr_store``
     - 64 x 384
     - 1R1W, written at issue, read 33 cycles later
     - ``fakeregfile_64x64``
     - 6
     - 64 of 64
   * - ``vol_mf``
     - ``u_lin.u_lin_ram``
     - 14 x 196
     - Gains written at issue, read once for the unbiased estimate
     - registers
     - 0
     - -
   * - ``vol_mf``
     - ``u_hold.hold_fac_q``
     - 2 x 2,086
     - Loaded from the factor response in five parts, read at issue
     - registers
     - 0
     - -
   * - ``vol_llr``
     - ``in_q``
     - 2 x 1,175
     - Written when ``vol_mf`` hands over an RE, read by the cost stage
       until its join
     - registers
     - 0
     - -
   * - ``vol_llr``
     - ``u_cost.rec_q`` with ``rec_thr_q``
     - 6 x 1,073
     - Written at the join, thresholds after the last line, read when the
       lanes or ``vol_llr_lin`` take the record
     - registers
     - 0
     - -
   * - ``vol_llr``
     - ``g_prior_col[*].u_prior_ram``
     - 16 x 256
     - One write per RE at the join, head read every cycle, popped once per
       RE
     - registers
     - 0
     - -
   * - ``vol_llr``
     - ``u_out.u_layer_ram``
     - 84 x 64
     - 1R1W, one write per layer as it leaves saturation, one read per
       layer in RE order
     - ``fakeregfile_128x64``
     - 1
     - 84 of 128
   * - ``vol_sweep``
     - ``u_line_ram``
     - 16 x 780
     - 1R1W, a line written in any cycle, a waiting record read ordering 0
       then ordering 1
     - ``fakeregfile_64x64``
     - 13
     - 16 of 64
   * - ``vol_sweep``
     - ``u_slice_ram``
     - 16 x 780
     - As ``u_line_ram``, for the slice items
     - ``fakeregfile_64x64``
     - 13
     - 16 of 64
   * - ``vol_sweep``
     - ``part_q``
     - 4 x 4,668
     - Part 0 written on the first read, part 1 at accept, read every pass
     - registers
     - 0
     - -
   * - ``vol_trellis``
     - ``u_search.u_drive.u_store.u_set_ram``
     - 128 x 1,264
     - 1R1W, written per stored set (present flags, metrics, part 0), read
       at each step start past depth 1
     - ``fakeregfile_128x64``
     - 20
     - 128 of 128
   * - ``vol_trellis``
     - ``u_search.u_drive.u_store.u_part2_ram``
     - 32 x 928
     - Single port, part 2 of the sets of split steps: written in the cycle
       a set arrives or, past a read, in the next one (one buffer), read at
       the start of a step that takes part 2, reads three cycles apart
     - ``fakeram7_64x256``
     - 4
     - 32 of 64
   * - ``vol_trellis``
     - ``u_search.u_drive.u_store.u_target_ram``
     - 128 x 112
     - 1R1W, the targets of a step pair, one pair written per cycle after
       RE start, read at a step's first pass
     - ``fakeregfile_128x64``
     - 2
     - 96 of 128
   * - ``vol_trellis``
     - ``u_search.u_drive.u_store.u_head_ram``
     - 128 x 48
     - 1R1W, written per table line, read at a step's first pass
     - ``fakeregfile_128x64``
     - 1
     - 96 of 128
   * - ``vol_trellis``
     - ``u_search.u_drive.u_store.u_cost_ram``
     - 64 x 640
     - 1R1W, written per table line, read at a first pass
     - ``fakeregfile_64x64``
     - 10
     - 64 of 64
   * - ``vol_trellis``
     - ``u_search.u_mac.u_fac_ram``
     - 64 x 432
     - 1R1W, one write per table line of pairs 0 to 3, one read per step
     - ``fakeregfile_64x64``
     - 7
     - 64 of 64
   * - ``vol_trellis``
     - ``u_search.u_mac.u_sym_ram``
     - 64 x 256
     - 1R1W, one write per step 0 to 3 with children, one read per step
       past depth 1
     - ``fakeregfile_64x64``
     - 4
     - 64 of 64
   * - ``vol_trellis``
     - ``u_array.u_last.grid_q``
     - 256 x 22
     - Every pass of a last-depth step, read by the final passes
     - registers
     - 0
     - -
   * - ``vol_trellis``
     - ``u_array.u_lanes`` lane inputs ``lane_q`` and pass tables ``tab_q``
     - 256 x 89 and 4 x 1,160
     - Loaded every cycle
     - registers
     - 0
     - -

The full design takes 159 macros against the budget of 160 (``make
synth``): 92 ``fakeregfile_64x64``, 37 ``fakeregfile_128x64`` and 30
``fakeram7_64x256``. The units of ``make synth-units`` add up to the same
count. The sweep's two table stores at a quarter of their depth (26) are the
next candidate, because they could share one instance at two address ranges
if their reads were split over two cycles. The drive's cost store (10) is
read at every step and fills its macros, so it can only shrink with a second
read port.

Layout
~~~~~~

``make pnr`` places and routes each unit as its own block in the
configuration of the 64-lane layout build, and ``make pnr-equivalence``
compares each routed netlist with the RTL of its unit in that configuration.
The README gives the scope. ``vol_trellis`` is laid out in two blocks and a
top, as described below. Setup is timed at the slow corner (WC) and hold at
the fast corner (BC) after routing, at 3,125 ps. Cells excludes fill and tap
cells, and area and utilization include the macros and, for the trellis top,
the blocks. Run time is the sum of the flow's steps without synthesis, on two
cores each, with up to four layouts and other jobs sharing the machine.
Unrouted nets counts the signal nets of two or more pins that have no wire in
the final layout.

.. list-table:: Units and blocks after routing (``make pnr``, ``make pnr-equivalence``)
   :header-rows: 1

   * - Unit or block
     - Cells
     - Macros
     - Area (um2)
     - Utilization (%)
     - Setup (ps)
     - Hold (ps)
     - Router violations
     - Unrouted nets
     - Antenna violations
     - Run time (min)
     - Equivalence
   * - ``vol_csr``
     - 10,539
     - 8
     - 3,339
     - 43
     - +1,071.8
     - +11.4
     - 0
     - 0
     - 0
     - 0.7
     - proved
   * - ``vol_mon``
     - 19,196
     - 0
     - 2,678
     - 43
     - +263.5
     - +16.6
     - 0
     - 0
     - 0
     - 1.2
     - proved
   * - ``vol_seq``
     - 30,642
     - 0
     - 4,641
     - 44
     - +499.1
     - +7.4
     - 0
     - 0
     - 0
     - 1.1
     - proved
   * - ``vol_dma``
     - 55,748
     - 9
     - 10,109
     - 38
     - +557.5
     - +5.4
     - 0
     - 0
     - 0
     - 1.4
     - proved
   * - ``vol_ingest``
     - 177,837
     - 0
     - 25,603
     - 42
     - +367.4
     - +9.0
     - 0
     - 0
     - 0
     - 6.6
     - proved
   * - ``vol_gram``
     - 116,381
     - 0
     - 16,382
     - 43
     - +283.0
     - +5.4
     - 0
     - 0
     - 0
     - 3.2
     - proved
   * - ``vol_chol``
     - 170,738
     - 25
     - 30,138
     - 43
     - +273.4
     - +12.6
     - 0
     - 0
     - 0
     - 4.2
     - proved
   * - ``vol_chbuf``
     - 29,600
     - 26
     - 43,692
     - 42
     - +1,145.5
     - +2.9
     - 0
     - 0
     - 0
     - 1.7
     - proved
   * - ``vol_mf``
     - 220,430
     - 16
     - 35,461
     - 42
     - +287.8
     - +4.2
     - 0
     - 0
     - 0
     - 4.5
     - proved
   * - ``vol_llr``
     - 274,179
     - 1
     - 37,815
     - 43
     - +245.7
     - +13.1
     - 0
     - 0
     - 0
     - 5.8
     - proved
   * - ``vol_sweep``
     - 199,901
     - 26
     - 31,656
     - 34
     - +250.7
     - +1.9
     - 0
     - 0
     - 0
     - 6.0
     - proved
   * - ``vol_trellis_search`` block
     - 270,726
     - 48
     - 53,545
     - 31
     - +455.9
     - +8.1
     - 0
     - 0
     - 0
     - 14.4
     - proved
   * - ``vol_trellis_array`` block
     - 364,033
     - 0
     - 45,972
     - 38
     - +365.4
     - +1.9
     - 0
     - 0
     - 0
     - 19.1
     - proved
   * - ``vol_trellis`` top
     - 29,098
     - 2
     - 302,373
     - 89
     - +463.6
     - +14.2
     - 0
     - 0
     - 0
     - 3.5
     - proved

A unit or block is proved where the equivalence checker ends with exit 0
within its budget, with the registers of the two netlists free and
the unknown values of the reference held free, so that the netlist must agree
whatever they hold. The macros, and the blocks in the proof of the trellis
top, are compared at their pins. Every unit and block was proved, each on
two threads with a budget of 3,600 s. The longest proofs took about 15
minutes (``vol_ingest``), 11 minutes (``vol_llr``) and 7 minutes
(``vol_mf``). The trellis top, with both blocks as boxes, took seconds.

Every unit shares the floorplan of ``syn/config.mk``: 40% core utilization,
a placement density of 0.60 and a 2 um macro halo, which is the halo that
the RAM wrappers count in their shape cost. The settings of single units are
keyed on the unit name in the same file:

* ``vol_chol`` places its macros in columns (``syn/layout_macros.tcl``), one
  at each core edge and the others back to back in pairs, each macro turned
  so that its pins face the cells. The macros of the platform have every
  signal pin on one edge. Where the macro placer set a pin edge a few um from
  the back of a neighbour, the router left violations along that edge. A
  column whose pins face left is moved left until its pins lie halfway
  between two M5 tracks. With a track on the pins, the router drops its vias
  onto them and pads the M4 ends into the power straps 24 nm behind them,
  which left 1,217 violations at one column of ``vol_chol``.
* ``vol_dma`` places its five write buffer macros in a column at the left
  core edge and its four read buffer macros on a diagonal across the rest of
  the core, each in a band of its own, with the nearest pair of M5 power
  stripes inside the halo in front of its pins. Stacked in a column, the read
  buffer macros shared one strip in front of their pins with the via stacks
  of a stripe pair over the rows and with the nets of the ports behind them,
  which left 26 violations there. Its ports keep off the left edge, and it
  takes 35% utilization, so that the core is high enough for the write buffer
  column.
* ``vol_sweep`` takes 30% utilization, because its 12,584 ports need a
  longer die edge than 40% gives.

``vol_trellis`` holds 48 macros and, at 64 lanes, about 501,000 cells. Laid
out as one block it did not route (design review R6-1), so it is laid out in
parts. ``vol_trellis_search`` (the drive and the MAC array with all their
stores) and ``vol_trellis_array`` (the lanes, the selection, the last depth
and the final passes) are laid out as blocks of their own, each with an
abstract of its pins and obstructions and a timing model at each corner. The
top, synthesized with the two blocks as black boxes, places them side by side
and routes every net between them. The floorplan of the three is fixed in
``syn/config.mk`` and the scripts it names:

.. list-table:: Partitioned layout of ``vol_trellis``
   :header-rows: 1
   :widths: 22 78

   * - Part
     - Floorplan
   * - Search block
     - 288.00 x 604.80 um. The macros stand in six columns in the left
       200 um, back to back in pairs, each column in two stacks from the
       bottom and the top so that a band across the middle stays free of
       macros, with a 5 um halo in front of the pins, the pins of every column
       that faces left off the M5 tracks, and a placement density of 0.50.
       Routes up to M7.
   * - Array block
     - 207.36 x 604.80 um, no macros. Routes up to M6.
   * - Top
     - 541.44 x 639.36 um. The blocks sit on a 17.28 um margin, the search
       block on the left, with a channel of 11.52 um between them. Routes up
       to M7 in the margin and the channel around the blocks.

Every pin of a block or the top stands on a slot of its edge, every second
track of the edge's layers clear of the supply straps, and the blocks and the
top build their slots from the same list (``syn/layout_pins.tcl``). A pin of
one block therefore meets the pin that it connects to across the channel,
and each port of the top meets the pin of the block beside it. Every origin
and size is a multiple of 5.76 um, the pitch of the supply straps and a
multiple of every track pitch up to M7. The blocks and the top share the
rails and the straps on M5 and M6 (``syn/layout_grid.tcl``), a block that
routes on M7 has straps there too, and the top adds straps on M7 and M8 that
take the supply pins of each block on the layer above its top layer. After
the grid step the top checks that its grid reaches every block and cell
(``syn/layout_grid_check.tcl``). The top skips the IR-drop analysis of the
final report, because M8 has no resistance in the platform's technology
file. Each block takes the port delays of ``syn/layout.sdc`` like a unit, and
the top times the paths between the blocks through their timing models.

The port delays of ``syn/layout.sdc`` count from the clock at one register
of the unit, because in the 64-lane top the registers on the other side of
each port hang on the same balanced clock tree. Counted from the clock port,
every input would need hold buffers for the whole insertion delay of the
unit's own clock tree. The minimum delays of the two sides meet: an input may
change at the clock and an output holds for 25 ps after it, so a path between
two units meets hold with up to 25 ps of skew between their registers.

Departures from the plan
------------------------

The design follows the plan of the block with these changes, each made to
close a case that the plan left open:

* The job fields travel with every RE from its token, and the group
  constants are read from ``vol_chbuf`` with the entry, by a port that follows
  the group it is in. In the plan, ``vol_llr`` read the group context by half
  index alone, and a context could be overwritten by the next-but-one group
  while the last REs of its previous owner were still in the pipeline.
* A half of ``vol_chbuf`` can take the prep of its next group during the last
  symbol of its current group, entry by entry. In the plan, groups of 48 and
  12 subcarriers alternating at one symbol made detection wait.
* Lane results are indexed by the level pair of the reference layer rather
  than by the symbol label, so that the per-PAM minima need no crossbar.
* The a priori cost is rounded per bit before it is summed per level, so that
  a table takes one multiply per bit instead of one per level.
* ``CYCLES`` of the status record ends at the job's last LLR beat, so that
  write latency and dropped writes after a bus error do not change it.
