Interface
=========

Volery-MIMO is controlled over an APB4 slave, moves all of its data over a
256-bit AXI4 master and signals the end of jobs on one interrupt. You describe
a detection job in a set of shadow registers and push it into a 16-entry job
queue. The block then reads the job's channel estimates, group records,
received samples and optional a priori LLRs from memory, writes one signed
byte per bit of every resource element (RE) to the job's LLR area, and writes
a 32-byte status record. Jobs end in the order in which they were pushed.

This document specifies version 1.0 of the block, which the ``ID`` register
reports as major version 1 and minor version 0. It describes what is seen at
the ports, in the registers and in memory. The values of the LLRs and of the
per-job counters are defined by the fixed-point rules of the Architecture
document.

Ports
-----

``vol_top`` has one clock and one reset. The bus ports are packed structs of
``vol_pkg`` that are passed as type parameters (``apb_req_t``, ``apb_rsp_t``,
``axi_req_t`` and ``axi_rsp_t``), and the default build uses the types listed
below.

.. list-table:: Ports of vol_top
   :header-rows: 1
   :widths: 15 8 20 57

   * - Port
     - Direction
     - Type
     - Description
   * - ``clk_i``
     - input
     - ``logic``
     - Clock, 320 MHz target. Every port is sampled and driven on its rising edge.
   * - ``rst_ni``
     - input
     - ``logic``
     - Active-low reset, asserted asynchronously. Its release is synchronized inside the block.
   * - ``apb_req_i``
     - input
     - ``vol_apb_req_t``
     - APB4 request from the system bus.
   * - ``apb_rsp_o``
     - output
     - ``vol_apb_rsp_t``
     - APB4 response.
   * - ``axi_req_o``
     - output
     - ``vol_axi_req_t``
     - AXI4 master request channels (AW, W, AR) and the B and R ready signals.
   * - ``axi_rsp_i``
     - input
     - ``vol_axi_rsp_t``
     - AXI4 slave response channels (B, R) and the AW, W and AR ready signals.
   * - ``irq_o``
     - output
     - ``logic``
     - Level interrupt, active high.

.. list-table:: Parameters of vol_top
   :header-rows: 1
   :widths: 15 20 65

   * - Parameter
     - Default
     - Use
   * - ``Cfg``
     - ``VolCfgDefault``
     - Build sizes of ``vol_cfg_t``. The default has 256 metric lanes. The layout build (``vol_top_layout``) uses ``VolCfgLayout``, which has 64 lanes and gives the same results, with longer RE times in trellis shapes and in exact mode at 64-QAM and 256-QAM. The other fields must keep their default values.
   * - ``apb_req_t``, ``apb_rsp_t``
     - ``vol_apb_req_t``, ``vol_apb_rsp_t``
     - APB4 structs. Another type must have fields of the same names and widths.
   * - ``axi_req_t``, ``axi_rsp_t``
     - ``vol_axi_req_t``, ``vol_axi_rsp_t``
     - AXI4 structs, as for APB.

.. list-table:: APB request fields (vol_apb_req_t)
   :header-rows: 1
   :widths: 15 8 77

   * - Field
     - Width
     - Use
   * - ``paddr``
     - 12
     - Byte offset of the register. Bits 1:0 are ignored.
   * - ``psel``
     - 1
     - Select.
   * - ``penable``
     - 1
     - Access phase.
   * - ``pwrite``
     - 1
     - 1 for a write.
   * - ``pwdata``
     - 32
     - Write data.
   * - ``pstrb``
     - 4
     - Write byte strobes. A byte lane whose strobe is 0 is not written.
   * - ``pprot``
     - 3
     - Ignored.

.. list-table:: APB response fields (vol_apb_rsp_t)
   :header-rows: 1
   :widths: 15 8 77

   * - Field
     - Width
     - Use
   * - ``prdata``
     - 32
     - Read data, valid in the cycle that completes a read.
   * - ``pready``
     - 1
     - Completes the access phase. It is 1 in the first access cycle except while the block is held in reset.
   * - ``pslverr``
     - 1
     - Error response, valid with ``pready``.

The AXI4 request struct carries the three master channels and the two ready
signals of the response channels. It has no ``AxLOCK``, ``AxQOS``,
``AxREGION`` or user signals, so you tie these to 0 at the interconnect, which
makes every transfer a normal access.

.. list-table:: AXI4 request fields (vol_axi_req_t)
   :header-rows: 1
   :widths: 15 8 77

   * - Field
     - Width
     - Value driven by the block
   * - ``aw_valid``
     - 1
     - Write address valid.
   * - ``aw_id``
     - 4
     - Always 0.
   * - ``aw_addr``
     - 64
     - Burst address, 32-byte aligned.
   * - ``aw_len``
     - 8
     - Beats minus one, 0 to 15.
   * - ``aw_size``
     - 3
     - Always 5 (32 bytes).
   * - ``aw_burst``
     - 2
     - Always INCR (1).
   * - ``aw_cache``
     - 4
     - Always 0.
   * - ``aw_prot``
     - 3
     - Always 0.
   * - ``w_valid``
     - 1
     - Write data valid.
   * - ``w_data``
     - 256
     - Write data, byte ``i`` of the beat in bits ``8i+7:8i``.
   * - ``w_strb``
     - 32
     - Byte strobes.
   * - ``w_last``
     - 1
     - Last beat of the burst.
   * - ``b_ready``
     - 1
     - Write response ready.
   * - ``ar_valid``
     - 1
     - Read address valid.
   * - ``ar_id``
     - 4
     - Always 0.
   * - ``ar_addr``
     - 64
     - Burst address, 32-byte aligned.
   * - ``ar_len``
     - 8
     - Beats minus one, 0 to 15.
   * - ``ar_size``
     - 3
     - Always 5.
   * - ``ar_burst``
     - 2
     - Always INCR (1).
   * - ``ar_cache``
     - 4
     - Always 0.
   * - ``ar_prot``
     - 3
     - Always 0.
   * - ``r_ready``
     - 1
     - Read data ready.

.. list-table:: AXI4 response fields (vol_axi_rsp_t)
   :header-rows: 1
   :widths: 15 8 77

   * - Field
     - Width
     - Use
   * - ``aw_ready``
     - 1
     - Write address ready.
   * - ``w_ready``
     - 1
     - Write data ready.
   * - ``b_valid``
     - 1
     - Write response valid.
   * - ``b_id``
     - 4
     - Ignored, because every transfer uses ID 0.
   * - ``b_resp``
     - 2
     - OKAY (0) is success. SLVERR (2) and DECERR (3) are bus errors. The block issues no exclusive access, so the slave must not return EXOKAY (1), which the block would take as OKAY.
   * - ``ar_ready``
     - 1
     - Read address ready.
   * - ``r_valid``
     - 1
     - Read data valid.
   * - ``r_id``
     - 4
     - Ignored.
   * - ``r_data``
     - 256
     - Read data, byte ``i`` of the beat in bits ``8i+7:8i``.
   * - ``r_resp``
     - 2
     - As ``b_resp``, per beat.
   * - ``r_last``
     - 1
     - Last beat of the burst.

Bus rules
~~~~~~~~~

Every burst is INCR with 32-byte beats, at most 16 beats long, and never
crosses a 4 KB boundary. All transfers use ID 0, so responses return in
request order. The block keeps up to 16 read bursts and up to 8 write bursts
outstanding. A valid signal stays asserted, with its payload unchanged, until
the handshake. The block takes read beats by count and checks ``r_last`` only
in its assertions, so the slave must assert ``r_last`` on the last beat.
Where the bursts of a stream begin and end within these rules is free.

The data of a write burst does not wait for the burst's address handshake.
The block queues a burst's address and data together, once every beat of the
burst is ready, and can present the first data beat before, with or after
the AW handshake. You can therefore connect a slave or interconnect that
waits for ``w_valid`` before it asserts ``aw_ready``. The block keeps the
following order between the two channels:

* The data of the bursts follows the order of their addresses on AW.
* A data beat of burst k is presented only when the addresses of every
  burst before k-1 have been accepted, so W is never more than two bursts
  ahead of the AW handshakes.
* A write burst counts against the limit of 8 from the cycle in which its
  address or its first data beat is presented until its response is
  accepted.

Reads always cover whole aligned beats. The block reads only beats that hold
at least one byte of a chunk it needs and ignores the other bytes of those
beats. Writes use byte strobes, and the block never writes a byte outside the
job's LLR area or its status record. A write beat with an all-zero strobe
(after a bus error) writes nothing.

Interrupt
~~~~~~~~~

``irq_o`` is the registered OR of ``IRQ_STATUS & IRQ_ENABLE``. It follows a
change of either register one clock later and stays asserted until software
clears the cause or its enable bit.

Reset
-----

``rst_ni`` is the reset of the whole block and also of both bus interfaces,
so the interconnect and the memory must be reset with the block, as the APB
and AXI protocols require. The block has one clock domain, so this is the
only reset to consider.

While ``rst_ni`` is low, every valid output of the AXI master, ``b_ready``,
``r_ready``, ``pready`` and ``irq_o`` are low. The release of ``rst_ni`` is
synchronized by two flops, so the block leaves reset two cycles after
``rst_ni`` rises. ``b_ready`` and ``r_ready`` stay low for one more cycle,
which no slave notices because no burst can be outstanding by then. An APB
access can start in the first cycle after ``rst_ni`` rises. It then sees
``pready`` low until the internal reset has ended, and completes normally
after that.

A reset returns every register to its reset value (the shadow registers and
the global registers included), empties the queue and the error log, clears
the counters and the interrupt status, and discards every job in flight.
Transfers in progress when ``rst_ni`` falls are lost, and no status record is
written for a discarded job.

APB access
----------

Registers are 32 bits wide at word-aligned byte offsets. Every access
completes in its first access cycle (no wait states) except while the block
is in reset. A read returns the register value at the start of its access
cycle, that is, before any update made by hardware in the same cycle.

``pslverr`` is asserted in two cases only:

* A write to ``JOB_PUSH`` while 16 jobs are waiting in the queue (the push is refused).
* An access to an offset that is not in the register map. Such a read returns 0 and such a write is ignored.

A write to a read-only register is ignored without an error, and a read of a
write-only register returns 0. For registers with a write side effect
(``JOB_PUSH``, ``ELOG_POP`` and the counters), any write triggers the effect,
whatever ``pwdata`` and ``pstrb`` hold. For all other writable registers only
the byte lanes with their strobe set are written, and a hardware minimum is
applied to the value that results.

Registers
---------

.. list-table:: Register map
   :header-rows: 1
   :widths: 10 20 10 15 45

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ``ID``
     - RO
     - 0x564F4C10
     - Block code and version.
   * - 0x004
     - ``CTRL``
     - RW
     - 0
     - Bit 0 ``ENABLE``.
   * - 0x008
     - ``STATUS``
     - RO
     - 0
     - Queue and activity status.
   * - 0x00C
     - ``IRQ_STATUS``
     - RW1C
     - 0
     - Interrupt causes.
   * - 0x010
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Bits 3:0, one enable per cause.
   * - 0x014
     - ``PIVOT_FLOOR``
     - RW
     - 0
     - Bits 15:0, U8.8. A layer pivot below it erases the layer.
   * - 0x018
     - ``N0_FLOOR``
     - RW
     - 0x040000
     - Bits 23:0, U16.8, least noise level in squared channel LSBs. Minimum 0x040000 (1024).
   * - 0x01C
     - ``COV_LOAD``
     - RW
     - 0x0400
     - Bits 15:0, U0.16, covariance loading. Minimum 16.
   * - 0x020
     - ``CLIP_LEVEL``
     - RW
     - 0x7FFF
     - Bits 14:0, clip threshold of a sample component.
   * - 0x024
     - ``CLIP_SHIFT``
     - RW
     - 1
     - Bits 2:0, right shift of the LLRs of a clipped RE.
   * - 0x028
     - ``ELOG_STATUS``
     - RO, RW1C
     - 0
     - Bits 3:0 ``COUNT`` (RO, 0 to 8), bit 8 ``OVERFLOW`` (RW1C).
   * - 0x02C
     - ``ELOG_POP``
     - WO
     - 0
     - Any write removes the head entry of the error log.
   * - 0x030
     - ``ELOG_INFO``
     - RO
     - 0
     - Head entry. Bits 15:0 ``TAG``, 23:16 ``CODE``, 31:24 ``FIELD``.
   * - 0x034
     - ``ELOG_ADDR_LO``
     - RO
     - 0
     - Failing address of the head entry, bits 31:0.
   * - 0x038
     - ``ELOG_ADDR_HI``
     - RO
     - 0
     - Failing address of the head entry, bits 63:32.
   * - 0x040
     - ``CNT_JOBS``
     - RO, WC
     - 0
     - Jobs ended.
   * - 0x044
     - ``CNT_ERRORS``
     - RO, WC
     - 0
     - Jobs ended with an error.
   * - 0x048
     - ``CNT_CLIPS``
     - RO, WC
     - 0
     - REs with a clipped sample.
   * - 0x04C
     - ``CNT_CLAMPS``
     - RO, WC
     - 0
     - Groups whose noise level was clamped to ``N0_FLOOR``.
   * - 0x050
     - ``CNT_FLOORS``
     - RO, WC
     - 0
     - Layer pivots of estimates below ``PIVOT_FLOOR``.
   * - 0x054
     - ``CNT_ERASURES``
     - RO, WC
     - 0
     - Erased RE layers.
   * - 0x058
     - ``CNT_RECOVERIES``
     - RO, WC
     - 0
     - Recovered last-depth sub-nodes.
   * - 0x05C
     - ``CNT_WHITEN``
     - RO, WC
     - 0
     - Groups with a floored whitening pivot.
   * - 0x100
     - ``JOB_TAG``
     - RW
     - 0
     - Bits 15:0 ``TAG``.
   * - 0x104
     - ``JOB_SHAPE``
     - RW
     - 0
     - Layers, antennas, modulation, mode and options.
   * - 0x108
     - ``JOB_TRELLIS``
     - RW
     - 0
     - Bits 4:0 ``U``, bits 12:8 ``P``.
   * - 0x10C
     - ``JOB_SIZE``
     - RW
     - 0
     - Bits 11:0 ``NSC``, bits 19:16 ``NSYM``.
   * - 0x110
     - ``JOB_SCALE``
     - RW
     - 0
     - Bits 7:0 ``LLR_SCALE``, U4.4.
   * - 0x120, 0x124
     - ``CH_ADDR_LO``, ``_HI``
     - RW
     - 0
     - Base of the channel entries.
   * - 0x128, 0x12C
     - ``GRP_ADDR_LO``, ``_HI``
     - RW
     - 0
     - Base of the group records.
   * - 0x130, 0x134
     - ``Y_ADDR_LO``, ``_HI``
     - RW
     - 0
     - Base of the received samples.
   * - 0x138, 0x13C
     - ``LA_ADDR_LO``, ``_HI``
     - RW
     - 0
     - Base of the a priori LLRs.
   * - 0x140, 0x144
     - ``LLR_ADDR_LO``, ``_HI``
     - RW
     - 0
     - Base of the output LLRs.
   * - 0x148, 0x14C
     - ``STATUS_ADDR_LO``, ``_HI``
     - RW
     - 0
     - Address of the status record.
   * - 0x150
     - ``JOB_PUSH``
     - WO
     - 0
     - Any write pushes the shadow registers into the queue.

Bits not listed for a register read as 0 and ignore writes, except in the job
shadow registers, which are described below. RW1C bits are cleared by writing
1, and WC counters are cleared by any write.

The C header ``sw/vol_regs.h`` names each offset ``VOL_REG_`` and the register
name. The address registers are shorter there, from ``VOL_REG_JOB_CH_LO`` for
``CH_ADDR_LO`` to ``VOL_REG_JOB_STAT_HI`` for ``STATUS_ADDR_HI``. The
interrupt cause ``ELOG_OVERFLOW`` is ``VOL_IRQ_ELOG_OVF``, and the reset value
and minimum of ``COV_LOAD`` are ``VOL_DELTA_RESET`` and ``VOL_DELTA_MIN``.

Every field of the tables in this section has a shift and a mask in the
header, named ``VOL_``, the register, the field and ``_SHIFT`` or ``_MASK``
(``VOL_STATUS_QUEUE_COUNT_SHIFT`` and ``VOL_ELOG_INFO_CODE_MASK``, for
example). A register whose row gives bits but no field name leaves the field
out (``VOL_PIVOT_FLOOR_MASK``). The interrupt causes, which ``IRQ_STATUS`` and
``IRQ_ENABLE`` share, are named by the cause alone (``VOL_IRQ_JOB_DONE_MASK``).
The address registers and the counters hold one 32-bit value and have no field
macros.

Identifier
~~~~~~~~~~

``ID`` holds a fixed code that names the block and the version of this
document. A change of ``MAJOR`` marks a change that older software cannot
use, such as a moved register or field, and ``MINOR`` counts compatible
changes. The C header gives each field's value, shift and mask
(``VOL_ID_MAJOR_SHIFT``, for example).

.. list-table:: ID fields
   :header-rows: 1
   :widths: 15 15 15 55

   * - Bits
     - Name
     - Value
     - Meaning
   * - 31:8
     - ``CODE``
     - 0x564F4C
     - The ASCII characters "VOL".
   * - 7:4
     - ``MAJOR``
     - 1
     - Major version.
   * - 3:0
     - ``MINOR``
     - 0
     - Minor version.

Control and status
~~~~~~~~~~~~~~~~~~

Jobs leave the queue only while ``CTRL.ENABLE`` is 1. Clearing ``ENABLE`` does
not stop a job that has already left the queue.

.. list-table:: STATUS fields
   :header-rows: 1
   :widths: 15 15 70

   * - Bits
     - Name
     - Meaning
   * - 0
     - ``BUSY``
     - A job is waiting in the queue or in flight.
   * - 12:8
     - ``QUEUE_COUNT``
     - Jobs waiting in the queue, 0 to 16.
   * - 16
     - ``QUEUE_FULL``
     - 16 jobs are waiting, so a push is refused.

A job leaves the queue when the block takes it into its job register, which
happens while ``ENABLE`` is set and the register is free. The descriptor
passes two read stages on its way there, so a job pushed into an empty queue
leaves it in the third cycle after the access cycle of its push at the
earliest, and a ``STATUS`` read that directly follows the push still counts it
in ``QUEUE_COUNT``. ``QUEUE_COUNT`` leaves the job in the register out and
``BUSY`` counts it, so with ``ENABLE`` set up to 16 jobs can wait behind the
one held in the register.

The job starts when the sequencer takes it from the job register. A
malformed job is taken at once, and a well-formed job as soon as the previous
well-formed job has issued the preparation of its last group (see the
Architecture document, section Schedule). Neither is taken while 16 started
jobs have not ended.

``BUSY`` falls in the cycle in which the last job ends. ``IRQ_STATUS``, the
error log and the counters take the job's end one cycle later, so a read that
follows a read of ``BUSY`` = 0 sees them.

Global registers
~~~~~~~~~~~~~~~~

``PIVOT_FLOOR``, ``N0_FLOOR``, ``COV_LOAD``, ``CLIP_LEVEL`` and ``CLIP_SHIFT``
are sampled when a job leaves the queue, so a change applies to later jobs
only. ``N0_FLOOR`` and ``COV_LOAD`` have hardware minimums above zero, because
a zero noise level or loading leaves the noise normalization undefined. A
write that would store a value below the minimum stores the minimum instead
(0x040000 for ``N0_FLOOR``, 16 for ``COV_LOAD``, that is 1024 squared channel
LSBs and 2^-12). The minimum of ``N0_FLOOR`` keeps the scaled channel of the
Architecture document below its saturation for every channel mantissa, so you
should scale the channel estimates by their block exponent to use most of the
16-bit range. The floor then sits about 60 dB below a full-scale entry. A sample
component clips when its mantissa magnitude is at least ``CLIP_LEVEL``, and
-32768 always clips.

Counters
~~~~~~~~

The cumulative counters are 32 bits wide and saturate at 0xFFFFFFFF. Any write
to a counter clears it. ``CNT_JOBS`` counts every job that ends, malformed
jobs included. ``CNT_ERRORS`` counts, once per job, each job that ends with a
code other than OK or whose status write failed. The other counters add the
per-job counts of the same name as each job ends.

Error log
~~~~~~~~~

The error log is an 8-entry FIFO. An entry is pushed for each job that ends
with a code other than OK, and for each failed status write. ``ELOG_INFO``,
``ELOG_ADDR_LO`` and ``ELOG_ADDR_HI`` show the head entry, and read 0 while
the log is empty. A write to ``ELOG_POP`` removes the head entry, and has no
effect on an empty log. When an entry arrives while the log holds 8 entries,
the new entry is dropped and both ``ELOG_STATUS.OVERFLOW`` and
``IRQ_STATUS.ELOG_OVERFLOW`` are set.

Each entry holds the job's tag, code, ``FIELD`` and failing address, as the
status code table (section Job end) gives them. A job can push two entries.
When a job that already has an error code also fails its status write, its
own entry is pushed first and the STATUS_ERR entry in the next cycle.

Interrupts
~~~~~~~~~~

.. list-table:: Interrupt causes (IRQ_STATUS and IRQ_ENABLE)
   :header-rows: 1
   :widths: 10 20 70

   * - Bit
     - Cause
     - Set when
   * - 0
     - ``JOB_DONE``
     - Any job ends, whatever its code.
   * - 1
     - ``JOB_ERROR``
     - A job ends with a code other than OK, or its status write fails.
   * - 2
     - ``ELOG_OVERFLOW``
     - An error-log entry is dropped because the log is full.
   * - 3
     - ``PUSH_REFUSED``
     - A write to ``JOB_PUSH`` is refused.

Causes are sticky and are cleared by writing 1 to their bit of
``IRQ_STATUS``.

Jobs
----

A job covers ``NSC`` subcarriers by ``NSYM`` OFDM symbols. RE ``n = s*NSC +
k`` is subcarrier ``k`` of symbol ``s``. The job uses one channel estimate per
1, 2 or 4 subcarriers (``DENSITY`` 0, 1 or 2), shared by all symbols, so
subcarrier ``k`` uses estimate ``e = k >> DENSITY`` and the job has ``NSC >>
DENSITY`` estimates. Subcarriers form groups of 48 (group ``g`` covers
subcarriers ``48g`` to ``48g+47``), and the last group can hold 12, 24 or 36.
Each group has one group record with a noise covariance and block exponents.

Descriptor
~~~~~~~~~~

You write the descriptor into the shadow registers and then write
``JOB_PUSH``, which copies them into the tail of the queue. The shadow
registers keep their values after a push, so you only need to rewrite the
fields that change for the next job.

.. list-table:: JOB_SHAPE fields
   :header-rows: 1
   :widths: 10 17 73

   * - Bits
     - Name
     - Values
   * - 2:0
     - ``NT``
     - Layers, 1 to 4.
   * - 6:4
     - ``NR``
     - Receive antennas, 2 to 4, at least ``NT``.
   * - 9:8
     - ``MOD``
     - 0 QPSK, 1 16-QAM, 2 64-QAM, 3 256-QAM. The job has ``q = 2*(MOD+1)`` bits per symbol and ``M = 2^q`` points.
   * - 13:12
     - ``MODE``
     - 0 exact (``NT`` at most 2), 1 trellis, 2 linear.
   * - 17:16
     - ``DENSITY``
     - 0 one estimate per subcarrier, 1 per 2, 2 per 4.
   * - 20
     - ``APRIORI_EN``
     - A priori LLRs are read and the output is extrinsic.
   * - 21
     - ``PURGE_EN``
     - Trellis threshold purge.

In trellis mode, ``U`` is the number of states, each with ``V = M/U``
sub-nodes, and ``P`` the number of survivors per state. The other modes ignore ``U``, ``P`` and ``PURGE_EN``,
and ``LA_ADDR`` is ignored while ``APRIORI_EN`` is 0. ``NSC`` is a multiple of
12 from 12 to 3276, and ``NSYM`` is 1 to 14. ``LLR_SCALE`` (U4.4) is the
output LLR units per unit of the max-log metric.

Every bit of ``JOB_TAG``, ``JOB_SHAPE``, ``JOB_TRELLIS``, ``JOB_SIZE`` and
``JOB_SCALE`` that no table lists is reserved and reads as 0. Each of these
five registers remembers whether its last write set a reserved bit in the byte
lanes that it wrote, and a job pushed while any of them does is malformed. A
later write without reserved bits clears the condition. The address registers
have no reserved bits, but an address whose low five bits are not zero is
malformed.

Descriptor check
~~~~~~~~~~~~~~~~

The descriptor is checked when the job leaves the queue. A job that fails a
check ends with code MALFORMED and the number of the failed check in
``FIELD``. When several checks fail, the lowest number is reported.

.. list-table:: Descriptor checks
   :header-rows: 1
   :widths: 10 90

   * - Field
     - The job is malformed when
   * - 1
     - ``NT`` is 0 or above 4.
   * - 2
     - ``NR`` is below 2 or above 4.
   * - 3
     - ``MODE`` is 3.
   * - 4
     - ``DENSITY`` is 3.
   * - 5
     - The mode is trellis and ``U`` is not a power of two or exceeds ``M``. ``U`` = 0 fails this check.
   * - 6
     - The mode is trellis and ``P`` is 0 or ``U*P`` exceeds 16.
   * - 7
     - ``NSC`` is 0, above 3276 or not a multiple of 12.
   * - 8
     - ``NSYM`` is 0 or above 14.
   * - 9
     - ``LLR_SCALE`` is 0.
   * - 10
     - ``CH_ADDR`` is not 32-byte aligned.
   * - 11
     - ``GRP_ADDR`` is not 32-byte aligned.
   * - 12
     - ``Y_ADDR`` is not 32-byte aligned.
   * - 13
     - ``APRIORI_EN`` is 1 and ``LA_ADDR`` is not 32-byte aligned.
   * - 14
     - ``LLR_ADDR`` is not 32-byte aligned.
   * - 15
     - ``STATUS_ADDR`` is not 32-byte aligned.
   * - 16
     - A reserved bit is set.
   * - 17
     - ``NT`` exceeds ``NR``.
   * - 18
     - The mode is exact and ``NT`` exceeds 2.

Field 19 is reserved for a later check and is never reported. A malformed job
makes no memory access except its status record, which is written when
``STATUS_ADDR`` is aligned. It ends in queue order and does not delay the
preparation of the next job.

Job end
~~~~~~~

Jobs end strictly in queue order. A job's status record is written as one
single-beat burst with every strobe set, after every LLR write of the job has
received its write response. The job ends when the status write receives its
response, in the fourth cycle after that handshake at the earliest, or later
while earlier reports of the memory master are still queued in the block. When
a job ends:

* ``CNT_JOBS`` is incremented and ``IRQ_STATUS.JOB_DONE`` is set.
* For a code other than OK, ``CNT_ERRORS`` is incremented, ``IRQ_STATUS.JOB_ERROR`` is set and an error-log entry with the tag, code, field and failing address is pushed.
* For an error response on the status write, you must take the record as not written. One cycle after the job's end, an error-log entry with code STATUS_ERR is pushed and ``JOB_DONE`` and ``JOB_ERROR`` are set again. ``CNT_JOBS`` and ``CNT_ERRORS`` count the job once.

An LLR write burst is issued only once all of its data beats are ready. A
status write is issued ahead of every LLR burst of a later job that has not
been issued yet, and it waits only for the LLR bursts already on the bus.

A job with a misaligned ``STATUS_ADDR`` is malformed (field 15, or a lower
field when an earlier check also fails) and ends in queue order without a
status record.

.. list-table:: Status codes
   :header-rows: 1
   :widths: 8 14 40 13 25

   * - Code
     - Name
     - Meaning
     - ``FIELD``
     - Failing address
   * - 0
     - OK
     - The job completed without error.
     - 0
     - none
   * - 1
     - MALFORMED
     - A descriptor check failed.
     - The check
     - 0
   * - 2
     - READ_ERR
     - A read of the job received SLVERR or DECERR on a beat.
     - 0
     - Start address of the read burst
   * - 3
     - WRITE_ERR
     - An LLR write of the job received SLVERR or DECERR.
     - 0
     - Start address of the write burst
   * - 4
     - STATUS_ERR
     - The status write received SLVERR or DECERR. This code appears only in the error log.
     - 0
     - ``STATUS_ADDR``

Only the first bus error of a job is reported, and it gives the code. A
malformed job keeps its code, because the only access it makes is its status
write.

Bus errors
~~~~~~~~~~

An SLVERR or DECERR on any read beat or write response of a job affects that
job alone, and the job keeps its normal schedule:

* A read error takes effect in the second cycle after the handshake of the failing beat. A write error takes effect in the second to the 17th cycle after the handshake of the failing response, as the table below gives.
* From then on the job issues no further bursts. A burst that was already queued still presents its address. The beats of such a write burst carry all-zero strobes, except a beat that is already presented on W when the error takes effect, which keeps its strobes until it is accepted.
* Its outstanding read data and write responses are collected and discarded.
* From then on every record of the job that the memory master hands on is zero, also one whose beats had already arrived, so the event counts of its status record depend on the read timing. Its REs are processed but their LLRs are not written. LLRs written before the error stay in memory.
* It ends at its normal time with READ_ERR or WRITE_ERR, and the status record is still written with that code and the poisoned event flag for a read error.

Any other job in flight continues unaffected.

The bounds below follow from the depths of the memory master's queues and
hold for any timing of the slave. The block tracks at most 8 write bursts.
When it takes a write response, the only bursts older than the response's
own are bursts of jobs that failed earlier, which send no address, and the
block counts the response once they have left. One leaves in each cycle in
which the block's queue of bus reports has room. That queue lacks room for at
most two cycles in a row and then has room for at least two.

.. list-table:: Bounds after an error
   :header-rows: 1
   :widths: 55 10 35

   * - Quantity
     - Bound
     - Reason
   * - Cycle after the handshake of the failing write response in which the
       error takes effect
     - 2 to 17
     - At most 7 older bursts and the failing one leave in cycles with room,
       and 8 such cycles span at most 16.
   * - LLR burst addresses that the failing job presents in or after the
       cycle of the failing write response's handshake
     - 7
     - Each is issued while the failing burst is still tracked, so at most 7
       fit behind it.
   * - LLR burst addresses that the failing job presents in or after the
       cycle in which a read or write error takes effect
     - 2
     - Depth of the address queue.
   * - Read burst addresses that the failing job presents in or after the
       cycle in which a read or write error takes effect
     - 2
     - Depth of the read address queue.

The job's status write presents its address in every case, and it is not
counted in the table.

Memory layouts
--------------

Every base address is a 32-byte aligned byte address in a 64-bit space, and
all data is little endian. A complex value takes 32 bits with I in bits 15:0
and Q in bits 31:16, each a two's complement mantissa. A value is its
mantissa times ``2^exponent``, where the 4-bit unsigned block exponents come
from the group record. How the exponents and the covariance enter the noise
level is given in the Architecture document (section Ingest).

.. list-table:: Data areas
   :header-rows: 1
   :widths: 18 82

   * - Data
     - Byte address
   * - Sample of antenna ``r``
     - ``Y_ADDR + ((s*NSC + k)*NR + r)*4``
   * - Channel entry ``e``
     - ``CH_ADDR + e*32`` when ``NR*NT`` is at most 8, otherwise ``CH_ADDR + e*64``
   * - Channel ``h(r, l)`` in entry
     - entry base ``+ (l*NR + r)*4``
   * - Group record ``g``
     - ``GRP_ADDR + g*64``
   * - A priori LLR
     - ``LA_ADDR + (s*NSC + k)*NT*q + l*q + b``
   * - Output LLR
     - ``LLR_ADDR + (s*NSC + k)*NT*q + l*q + b``
   * - Status record
     - ``STATUS_ADDR``, 32 bytes

The channel entries and group records are shared by all symbols of the job.
The data of one group and one symbol (samples, a priori LLRs and output LLRs)
is contiguous but can start and end inside a beat.

.. list-table:: Group record
   :header-rows: 1
   :widths: 15 85

   * - Bytes
     - Content
   * - 0-7
     - Covariance diagonal, unsigned 16-bit. ``Rii`` is held in bytes ``2i`` and ``2i+1`` (``R00`` in bytes 0-1, ``R33`` in bytes 6-7).
   * - 8-31
     - Upper off-diagonal entries ``Rrs`` (``r < s``), complex, 4 bytes each: ``R01`` in bytes 8-11, ``R02`` 12-15, ``R03`` 16-19, ``R12`` 20-23, ``R13`` 24-27 and ``R23`` 28-31. The lower entries are their conjugates.
   * - 32
     - Bits 3:0 channel exponent, bits 7:4 covariance exponent.
   * - 33-39
     - Symbol exponents. Symbol ``2i`` in bits 3:0 and symbol ``2i+1`` in bits 7:4 of byte ``33+i``.
   * - 40-63
     - Ignored.

Entries that belong to antennas at or above ``NR`` are ignored, as are the
unused bytes of a channel entry.

LLRs
~~~~

An RE carries ``NT*q`` LLR bytes, layer-major: all bits of layer 0, then all
bits of layer 1, and so on. Within a layer, byte ``b`` holds bit ``b_b`` of
the symbol, numbered as in TS 38.211 section 5.1, whose symbol mapping the
block uses for every modulation. An LLR is a signed byte from -127 to 127,
and a positive value favours the bit being 0. A priori LLRs use the same
format, order and units. The value of each output LLR (max-log, extrinsic
when ``APRIORI_EN`` is 1, scaled by ``LLR_SCALE``, saturated, erased or
scaled down) is given in the Architecture document (section LLR output).

Status record
~~~~~~~~~~~~~

.. list-table:: Status record
   :header-rows: 1
   :widths: 15 20 65

   * - Bytes
     - Field
     - Content
   * - 0-1
     - ``TAG``
     - Tag of the job.
   * - 2
     - ``CODE``
     - Status code.
   * - 3
     - ``FIELD``
     - Failed descriptor check, 0 when the job is not malformed.
   * - 4-5
     - ``EVENTS``
     - Event flags, listed below.
   * - 6-7
     - ``CLIPS``
     - REs with a clipped sample.
   * - 8-9
     - ``CLAMPS``
     - Groups whose noise level was clamped.
   * - 10-11
     - ``FLOORS``
     - Estimate layers whose pivot was below ``PIVOT_FLOOR``.
   * - 12-13
     - ``WHITEN``
     - Groups with a floored whitening pivot.
   * - 14-15
     - reserved
     - Always 0.
   * - 16-19
     - ``ERASURES``
     - Erased RE layers.
   * - 20-23
     - ``WORST_PIVOT``
     - Least layer pivot over the job's estimates, U16.8 in bits 23:0, bits 31:24 zero. 0xFFFFFF when the job had no estimate.
   * - 24-27
     - ``CYCLES``
     - Job time in clock cycles.
   * - 28-31
     - ``RECOVERIES``
     - Recovered last-depth sub-nodes.

``CLIPS``, ``CLAMPS``, ``FLOORS`` and ``WHITEN`` are 16 bits wide and
saturate at 0xFFFF. ``ERASURES`` and ``RECOVERIES`` are 32 bits wide and
saturate at 0xFFFFFFFF. No legal job reaches any of these limits, because a
job has at most 45,864 REs (``NSC`` 3,276 by ``NSYM`` 14). The saturation
keeps a fault from wrapping a count. The C header ``sw/vol_regs.h`` gives the
byte offset and size of every field (``VOL_REC_CYCLES_OFFSET``, for example).

.. list-table:: Event flags (EVENTS)
   :header-rows: 1
   :widths: 10 15 75

   * - Bit
     - Name
     - Set when
   * - 0
     - clip
     - ``CLIPS`` is not 0.
   * - 1
     - clamp
     - ``CLAMPS`` is not 0.
   * - 2
     - floor
     - ``FLOORS`` is not 0.
   * - 3
     - erase
     - ``ERASURES`` is not 0.
   * - 4
     - recover
     - ``RECOVERIES`` is not 0.
   * - 5
     - poisoned
     - The code is READ_ERR.
   * - 6
     - whiten
     - ``WHITEN`` is not 0.
   * - 15:7
     - reserved
     - Always 0.

The C header gives the bit number of each flag (``VOL_EV_POISON``, for
example).

``CYCLES`` counts the clock cycles from the cycle in which the job starts to
the cycle in which its last LLR beat is handed to the memory master.
It is therefore independent of write-response latency and of dropped writes.
For a job that starts with the block idle it depends only on the job's shape
and the read timing, and a job with a bus error reports the same value as the
same job without one. In a stream it also counts the wait for earlier jobs.
A malformed job reports 0.

Memory access order
-------------------

The block reads four streams: group records (two beats per group), channel
entries, samples and, when ``APRIORI_EN`` is 1, a priori LLRs. Each stream is
read in job order and group by group, and the samples and a priori LLRs of a
group symbol by symbol. The order between the streams, and therefore between
the groups of consecutive jobs, is free. The status write of one
job can be outstanding together with reads of the next job, and their order
is free. An area that a job writes (its LLRs or status record) must not
overlap any area of the same job or of another job in the queue or in flight,
because the result is then undefined. Areas that are only read can be shared.
If a job must read what an earlier job wrote (its LLRs as a priori input, for
example), push it after the earlier job has ended.

The LLRs of one group and symbol are written as one chunk. Chunks are written
in job order, and within a job group by group and within a group symbol by
symbol. Because a chunk can start and end inside a beat, the last beat of one
chunk and the first beat of the next can have the same address. The two are
written by separate bursts with disjoint strobes, the earlier chunk first.

Concurrent requests
-------------------

The table gives the outcome wherever two requests meet on one register,
queue or memory resource in the same cycle. APB carries one access at a time,
so two software requests never meet.

.. list-table:: Requests in the same cycle
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - ``JOB_PUSH`` while 16 jobs are waiting, including the cycle in which a job leaves the queue
     - Refused. The occupancy is taken before the cycle's dequeue, so the push gets ``pslverr``, sets ``PUSH_REFUSED`` and leaves the queue unchanged.
   * - ``JOB_PUSH`` while fewer than 16 jobs are waiting, in the cycle in which a job leaves the queue
     - Both take effect, and ``QUEUE_COUNT`` is unchanged.
   * - Hardware sets an interrupt cause while software writes 1 to clear it
     - The cause stays set.
   * - Hardware sets ``ELOG_STATUS.OVERFLOW`` while software clears it
     - The flag stays set.
   * - A counter increments while software writes to clear it
     - The counter is cleared first and then incremented, so it holds the increment.
   * - An error-log push and an ``ELOG_POP`` write
     - Both take effect. The old head is removed and the new entry appended, also when the log was full. On an empty log the pop has no effect and the entry is appended.
   * - A read error and an LLR write error of one job, reported in the same cycle
     - The code is READ_ERR.
   * - A write to a global register in the cycle a job leaves the queue
     - The job takes the value held before the write.
   * - A write to ``CTRL`` clearing ``ENABLE`` in the cycle a job leaves the queue
     - The job leaves the queue and runs.
   * - A register read in a cycle in which hardware updates the register
     - The read returns the value before the update.
   * - The status write of one job and the first reads of the next job
     - Both can be outstanding, and their order is free.
   * - Read and write bursts in flight at once, of one job or of two
     - Their order is free, because no job reads an area that a job in flight writes. A bus error of one job leaves the other job unaffected.
   * - ``JOB_PUSH`` while jobs are running
     - The job is queued behind them. There is no start command that could meet a running job.
   * - A bus error of one job in the cycle in which another job ends
     - Each takes effect on its own job only.
   * - The STATUS_ERR report of one job and the end of the next job
     - They cannot meet. The next job ends one cycle after the report at the earliest, so the error log, ``IRQ_STATUS`` and the counters take one job end per cycle.
   * - A read or LLR write error of a job and the job's own end
     - They cannot meet. The status write waits for the response of every LLR write of the job and follows its last LLR beat, which needs every read of the job, so such an error always reaches the job's code and status record. An error on the status write itself is reported as STATUS_ERR (section Job end).
   * - ``rst_ni`` falls while transfers are in progress
     - Every transfer, queued job and job in flight is discarded, as described in section Reset.
   * - An APB access that starts in the first cycle after ``rst_ni`` rises
     - It completes normally, after wait states while the internal reset has not ended (section Reset).
