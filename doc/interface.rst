=========================
Dandiya-OFE specification
=========================

Dandiya-OFE computes dense optical flow for one triple of luma frames
(t-1, t, t+1) per job. It reads the frames, an optional prior flow and an
optional validity mask from memory through an AXI4 manager, solves a
three-level Horn-Schunck problem tile by tile, and writes one 64-bit record
per pixel of frame t. Software programs it through a 32-bit AXI4-Lite
subordinate and is told of completions and errors through one interrupt.

The algorithm is the one of "A Design for the 178-MHz WXGA 30-fps Optical
Flow Processor Based on the HOE Algorithm" (Sections II and III): the data
term with the luminance-change variable xi, the four-diagonal local average
that makes the Gauss-Seidel update pipelineable, over-relaxation, the
previous frame's flow as the initial value, motion compensation between
pyramid levels, and tiles with overlapping halos. This document fixes every
width, rounding and saturation, so a model written from it matches the
hardware on every bit. Where this document and the architecture plan
differ, this document applies.

.. contents::
   :local:
   :depth: 1

Ports
=====

The block has one clock and one synchronous active-low reset. Every port is
sampled on the rising edge of ``clk``.

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 400 MHz target
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``m_axi_arvalid``, ``m_axi_arready``
     - out, in
     - 1
     - Read address handshake
   * - ``m_axi_arid``
     - out
     - 4
     - Always 0
   * - ``m_axi_araddr``
     - out
     - 40
     - Byte address, always 16-byte aligned
   * - ``m_axi_arlen``
     - out
     - 8
     - Beats minus one, at most 15
   * - ``m_axi_arsize``
     - out
     - 3
     - Always 4 (16 bytes)
   * - ``m_axi_arburst``
     - out
     - 2
     - Always 1 (INCR)
   * - ``m_axi_arcache``, ``m_axi_arprot``
     - out
     - 4, 3
     - Always 4'b0011 and 3'b000
   * - ``m_axi_rvalid``, ``m_axi_rready``
     - in, out
     - 1
     - Read data handshake
   * - ``m_axi_rid``, ``m_axi_rdata``, ``m_axi_rresp``, ``m_axi_rlast``
     - in
     - 4, 128, 2, 1
     - Read data; ``rid`` is ignored
   * - ``m_axi_awvalid``, ``m_axi_awready``
     - out, in
     - 1
     - Write address handshake
   * - ``m_axi_awid``, ``m_axi_awaddr``, ``m_axi_awlen``, ``m_axi_awsize``, ``m_axi_awburst``, ``m_axi_awcache``, ``m_axi_awprot``
     - out
     - 4, 40, 8, 3, 2, 4, 3
     - As for reads
   * - ``m_axi_wvalid``, ``m_axi_wready``
     - out, in
     - 1
     - Write data handshake
   * - ``m_axi_wdata``, ``m_axi_wstrb``, ``m_axi_wlast``
     - out
     - 128, 16, 1
     - Write data
   * - ``m_axi_bvalid``, ``m_axi_bready``
     - in, out
     - 1
     - Write response handshake
   * - ``m_axi_bid``, ``m_axi_bresp``
     - in
     - 4, 2
     - Write response; ``bid`` is ignored
   * - ``s_axil_awvalid``, ``s_axil_awready``, ``s_axil_awaddr``, ``s_axil_awprot``
     - in, out, in, in
     - 1, 1, 12, 3
     - Register write address
   * - ``s_axil_wvalid``, ``s_axil_wready``, ``s_axil_wdata``, ``s_axil_wstrb``
     - in, out, in, in
     - 1, 1, 32, 4
     - Register write data
   * - ``s_axil_bvalid``, ``s_axil_bready``, ``s_axil_bresp``
     - out, in, out
     - 1, 1, 2
     - Register write response
   * - ``s_axil_arvalid``, ``s_axil_arready``, ``s_axil_araddr``, ``s_axil_arprot``
     - in, out, in, in
     - 1, 1, 12, 3
     - Register read address
   * - ``s_axil_rvalid``, ``s_axil_rready``, ``s_axil_rdata``, ``s_axil_rresp``
     - out, in, out, out
     - 1, 1, 32, 2
     - Register read data
   * - ``irq``
     - out
     - 1
     - Level interrupt, high in every cycle in which an enabled ``IRQ_STATUS`` bit is set

AXI4 manager rules
------------------

Every burst is INCR with 16-byte beats, at most 16 beats long, and never
crosses a 4 KB boundary. Reads use one ID and writes use one ID, so
responses return in order. At most 16 read bursts and at most 16 write
bursts are outstanding. Read data space is reserved before a read address is
issued, so ``m_axi_rready`` is high whenever a read burst is outstanding and
the block is out of reset. A write address is issued only when the whole
burst's data is buffered. Write data of a burst is never sent before its
address has been issued, and ``m_axi_wlast`` marks the last beat.
``m_axi_bready`` is high whenever a write burst is outstanding. A response of
SLVERR or DECERR is an error; EXOKAY is treated as OKAY.

AXI4-Lite rules
---------------

The write address and write data channels are independent and may arrive in
either order or together. The subordinate takes one write and one read at a
time: it accepts the next write only after the previous write response has
been accepted, and likewise for reads. A write is applied in the cycle after
the later of its AW and W handshakes, and a read returns the registers as
they are in the cycle after its AR handshake. Writes are applied in the
order they are accepted. A read and a write accepted in the same cycle are
independent; if they name the same register, the read returns the value
from before the write. The low two address bits are ignored. A write to an unmapped address
or a refused write returns SLVERR and changes nothing. A read of an unmapped
address returns SLVERR and zero data. Reads of write-only registers return
zero with OKAY, and writes to read-only registers return OKAY and change
nothing. Byte strobes apply to read-write fields and to the write-one-to-clear
bits of ``IRQ_STATUS``, so a clear with ``wstrb[0]`` low clears nothing. A
write to an action register (push, abort, flush, log pop, context
invalidation) acts on any strobe pattern.

Reset
=====

The block has a single clock domain and a single reset. While ``rst_n`` is
low every valid and ready output (``m_axi_arvalid``, ``m_axi_rready``,
``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_bready``, ``s_axil_awready``,
``s_axil_wready``, ``s_axil_bvalid``, ``s_axil_arready``, ``s_axil_rvalid``)
is low and ``irq`` is low, so no port accepts or offers a transfer.
``s_axil_bresp`` and ``s_axil_rresp`` are OKAY from the first rising edge of
``clk`` at which ``rst_n`` is low. Before that edge their value is
undefined, but ``s_axil_bvalid`` and ``s_axil_rvalid`` are already low, so
no response is offered with it. Reset returns every register to the value
in the register map, empties the job queue and the error log, and abandons
every outstanding AXI transaction. The interconnect and memory must
therefore be reset together with the block. The first cycle after ``rst_n``
rises is a normal cycle: a register access presented in it is accepted, and
a job pushed by it starts.

Memory formats
==============

Luma planes
-----------

The three frames share one geometry, one bit depth and one row stride.
Frame t-1, t and t+1 each have their own base address. Any byte base and any
byte stride are allowed, provided the stride is at least the row length in
bytes.

.. list-table::
   :header-rows: 1

   * - Depth
     - Pixel (x, y) at byte address
     - 12-bit sample
   * - 8-bit
     - ``base + y*stride + x``
     - byte shifted left by 4
   * - 12-bit
     - ``base + y*stride + 2*x`` (little-endian 16-bit container)
     - low 12 bits of the container; the upper four bits are ignored

Validity mask
-------------

The mask is one bit per pixel, applied to the same positions in all three
frames, with its own byte base and stride. Pixel (x, y) is bit ``x mod 8``
(bit 0 is the least significant) of the byte at ``base + y*stride + x/8``.
A one means valid. When the job's mask enable is clear, every pixel is
valid.

Flow record
-----------

Every output pixel is one little-endian 64-bit record at
``out_base + y*flow_stride + 8*x``. The output base and the flow stride must
be multiples of 16 bytes.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Format
   * - 15:0
     - u
     - horizontal flow in pixels, two's complement, 5 fractional bits
   * - 31:16
     - v
     - vertical flow in pixels, two's complement, 5 fractional bits
   * - 47:32
     - xi
     - luminance change, two's complement, 12-bit sample units with 2 fractional bits
   * - 55:48
     - conf
     - confidence, 0 to 255
   * - 63:56
     - flags
     - see the flag table below

.. list-table:: Record flags
   :header-rows: 1

   * - Bit
     - Name
     - Scope
     - Set when
   * - 0
     - ``WZERO``
     - pixel
     - the pixel's data weight was zero in the final pass
   * - 1
     - ``WARP_INVALID``
     - pixel
     - a used tap of the pixel's own compensated t-1 or t+1 sample at L0 lay outside the window, the padded tile or the frame (never set when L0 is the coarsest level, whose warp is the identity)
   * - 2
     - ``INPUT_BAD``
     - pixel
     - the pixel is masked, or saturated in any of the three frames
   * - 3
     - ``FLOW_SAT``
     - pixel
     - u, v or xi saturated in the last iteration
   * - 4
     - ``READ_ERR``
     - tile
     - a read of the tile returned an error
   * - 5
     - ``UNSETTLED``
     - tile
     - the divergence guard fired for the tile, or early stop was enabled and some level ran all its passes without meeting the stop test
   * - 6
     - ``PRIOR_REJ``
     - tile
     - the prior was rejected for the tile
   * - 7
     - ``OCCLUDED``
     - pixel
     - the forward-backward check found the pixel occluded (never set in a job without the check)

``READ_ERR`` is also set on a single pixel whose forward-backward check used
prior data from a failed read (Forward-backward check).

Prior
-----

The prior is a flow buffer in the record format with the job's geometry and
flow stride, normally the previous job's output. Its base must be a multiple
of 16 bytes, and a job's prior and output buffers must not overlap. Only u,
v and xi are used. A record with conf equal to 0 contributes zero u, v and
xi.

Statistics record
-----------------

When the job's statistics enable is set, one 128-byte record of 32
little-endian 32-bit words is written at the statistics base (a multiple of
16 bytes) after the last flow record. The sums cover every output pixel of
the job.

.. list-table::
   :header-rows: 1

   * - Word
     - Content
   * - 0 to 15
     - magnitude histogram, bin ``min(15, (|u| + |v|) >> STATS.shift)`` with u and v in record units; saturating counts
   * - 16
     - number of output pixels with conf 0
   * - 17, 18
     - low and high words of the residual sum, the sum of ``res >> 8`` over output pixels with conf other than 0
   * - 19
     - bits 15:0 the job tag, bits 23:16 the number of tiles with a read error of the loader's reads (saturating at 255); a read error of the check stream does not count here
   * - 20
     - number of tiles whose divergence guard fired
   * - 21
     - number of tiles whose prior was rejected
   * - 22
     - number of output pixels with ``OCCLUDED`` set
   * - 23
     - number of output pixels that the forward-backward check left unchecked or gave its read-error outcome
   * - 24
     - number of tiles that reached the pass limit (early stop enabled and some level ran all its passes without meeting the stop test)
   * - 25
     - bits 1:0 the job's camera; bits 5:4 the resolved prior source (0 none, 1 address, 2 context); bit 8 set when the job asked for a context prior and resolved to none; bits 31:16 the tag in ``CTX_STATE`` of the context the prior came from (zero unless the resolved source is context)
   * - 26 to 31
     - zero

The counts of words 16 and 20 to 24 start from zero for every job and cannot
overflow, because a legal job has at most 16,777,216 output pixels and 494
tiles. Words 22 and 23 are zero in a job without the forward-backward check.
A tile whose guard fired and that also reached the pass limit counts in both
word 20 and word 24.

The residual sum covers the pixels whose conf from record forming is not 0,
in tiles without a read error of their own. The forward-backward check does
not change it, although it can lower a pixel's conf. Word 16 and the
histogram count the records as written, after the check.

Register map
============

Registers are 32 bits wide at 4-byte offsets in a 4 KB space. Unlisted bits
read as zero and ignore writes. Access types are RO (read-only), RW
(read-write), W1C (write one to clear) and WO (write-only action).

Global registers
----------------

.. list-table::
   :header-rows: 1
   :widths: 10 16 8 10 56

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x444F4602
     - block identifier and version
   * - 0x004
     - ``STATUS``
     - RO
     - 0
     - 0 busy (a job is running); 1 aborting; 2 error log not empty; 8:4 queue level (0 to 16); 31:16 tag of the running job, zero while no job runs
   * - 0x008
     - ``PROGRESS``
     - RO
     - 0
     - 4:0 tile column; 12:8 tile row; 17:16 level; 23:20 pass (0 while the prior is measured), of the tile the solver works on. While the solver works on no tile the value is free.
   * - 0x00C
     - ``DONE_COUNT``
     - RO
     - 0
     - jobs completed since reset, wrapping
   * - 0x010
     - ``LAST_STATUS``
     - RO
     - 0
     - of the last completed job: 0 done (set on every completion); 1 read error in some tile; 2 write error; 3 write timeout; 4 aborted; 5 illegal parameters; 6 no prior (the job asked for a context prior and resolved to none); 31:16 tag
   * - 0x014
     - ``LAST_CYCLES``
     - RO
     - 0
     - cycles from the job's start to its completion, saturating
   * - 0x018
     - ``IRQ_STATUS``
     - W1C
     - 0
     - 0 job done; 1 job error (completed with any of ``LAST_STATUS`` bits 1, 2, 3, 5); 2 job aborted; 3 error logged; 4 write timeout; 5 abort ignored; 6 error log overflow
   * - 0x01C
     - ``IRQ_ENABLE``
     - RW
     - 0
     - one enable per ``IRQ_STATUS`` bit
   * - 0x020
     - ``ERRLOG_COUNT``
     - RO
     - 0
     - 4:0 entries held (0 to 16); 31:16 entries lost to overflow, saturating
   * - 0x024
     - ``ERRLOG_HEAD``
     - RO
     - 0
     - oldest entry, zero when empty: 3:0 code; 8:4 tile column; 13:9 tile row; 31:16 tag
   * - 0x028
     - ``ERRLOG_POP``
     - WO
     - 0
     - any write removes the oldest entry (no effect when empty)
   * - 0x02C
     - ``ABORT``
     - WO
     - 0
     - 15:0 tag; aborts the running job if its tag matches, otherwise the abort is ignored
   * - 0x030
     - ``QUEUE_FLUSH``
     - WO
     - 0
     - a write with bit 0 set removes every queued job that has not started
   * - 0x034
     - ``CTX_INVALIDATE``
     - WO
     - 0
     - 3:0 one bit per camera; a write clears the valid bit of every context whose bit is set

Job descriptor
--------------

Software writes the staging registers and then writes ``JOB_PUSH``, which
copies them into the queue. The staging registers keep their values after a
push. Each address is 40 bits, split into a low word and a high word whose
bits 7:0 hold address bits 39:32.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 10 54

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x040, 0x044
     - ``JOB_PREV_LO``, ``_HI``
     - RW
     - 0
     - frame t-1 base
   * - 0x048, 0x04C
     - ``JOB_CUR_LO``, ``_HI``
     - RW
     - 0
     - frame t base
   * - 0x050, 0x054
     - ``JOB_NEXT_LO``, ``_HI``
     - RW
     - 0
     - frame t+1 base
   * - 0x058, 0x05C
     - ``JOB_PRIOR_LO``, ``_HI``
     - RW
     - 0
     - prior base
   * - 0x060, 0x064
     - ``JOB_MASK_LO``, ``_HI``
     - RW
     - 0
     - mask base
   * - 0x068, 0x06C
     - ``JOB_OUT_LO``, ``_HI``
     - RW
     - 0
     - output base
   * - 0x070, 0x074
     - ``JOB_STATS_LO``, ``_HI``
     - RW
     - 0
     - statistics record base
   * - 0x078
     - ``JOB_CTRL``
     - RW
     - 0
     - 15:0 tag; 16 parameter set, bit 0; 17 prior enable (prior source address); 18 mask enable; 19 statistics enable; 20 forward-backward check enable; 21 parameter set, bit 1; 22 context prior (prior source context, bit 17 is then ignored); 23 context update; 25:24 camera
   * - 0x07C
     - ``JOB_PUSH``
     - WO
     - 0
     - any write pushes the staged job

Parameter sets
--------------

Four parameter sets hold the per-job settings. Set n starts at
``0x100 + 0x80*n`` (0x100, 0x180, 0x200 and 0x280), each with the same
layout. A job names its set with ``JOB_CTRL`` bits 21 and 16 (set number
``2*bit21 + bit16``), and the set is copied into shadow registers when the
job starts.

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 66

   * - Offset
     - Name
     - Reset
     - Fields
   * - 0x00
     - ``FRAME_SIZE``
     - 0
     - 12:0 width; 28:16 height (pixels)
   * - 0x04
     - ``FORMAT``
     - 0x30
     - 0 depth (0 8-bit, 1 12-bit); 5:4 levels (1 to 3)
   * - 0x08
     - ``FRAME_STRIDE``
     - 0
     - 23:0 luma row stride in bytes
   * - 0x0C
     - ``MASK_STRIDE``
     - 0
     - 23:0 mask row stride in bytes
   * - 0x10
     - ``FLOW_STRIDE``
     - 0
     - 23:0 prior and output row stride in bytes
   * - 0x14
     - ``PASSES``
     - 0x422
     - 3:0 passes at L0; 7:4 at L1; 11:8 at L2 (each pass is 8 iterations)
   * - 0x18
     - ``SOLVER``
     - 0x3
     - 1:0 omega (0 is 1, 1 is 1.25, 2 is 1.5, 3 is 1.75); 4 divergence guard enable
   * - 0x1C
     - ``ALPHA_SQ``
     - 0x10000
     - 23:0 alpha squared, unsigned, 4 fractional bits
   * - 0x20
     - ``LAMBDA_SQ``
     - 0x10000
     - 23:0 lambda squared, unsigned, 4 fractional bits
   * - 0x24
     - ``STOP_THRESH``
     - 0
     - 15:0 early-stop threshold per pixel (0 disables early stop)
   * - 0x28
     - ``DIV_THRESH``
     - 0
     - 15:0 divergence threshold per pixel
   * - 0x2C
     - ``REJECT_THRESH``
     - 0
     - 15:0 prior rejection threshold per pixel (0 disables the measurement and rejection)
   * - 0x30
     - ``GRAD``
     - 0x00330102
     - 7:0 centre coefficient k0 (signed); 15:8 side coefficient k1 (signed); 19:16 spatial shift; 23:20 temporal shift
   * - 0x34
     - ``SAT_CODE``
     - 0
     - 7:0 saturation code for 8-bit input; 27:16 saturation code for 12-bit input (0 disables)
   * - 0x38
     - ``CONF``
     - 0x0008
     - 3:0 gradient shift; 11:8 residual shift
   * - 0x3C
     - ``STATS``
     - 0x5
     - 3:0 histogram shift
   * - 0x40
     - ``WTIMEOUT``
     - 0
     - 31:0 write response timeout in cycles (0 disables)
   * - 0x44
     - ``FB_ALPHA``
     - 0x028F
     - 15:0 forward-backward relative tolerance, unsigned, 16 fractional bits (the reset value is 0.00999)
   * - 0x48
     - ``FB_BETA``
     - 0x0008
     - 15:0 forward-backward absolute tolerance in square pixels, unsigned, 4 fractional bits (the reset value is 0.5)
   * - 0x4C
     - ``FB_CONF_CAP``
     - 0
     - 7:0 highest conf of an occluded pixel

All parameter registers are RW. The reset values give the default schedule
of three levels with 32, 16 and 16 iterations from coarse to fine.

Camera contexts
---------------

Each of the four cameras has one context (Per-camera prior contexts).
Context c starts at ``0x080 + 0x20*c`` (0x080, 0x0A0, 0x0C0 and 0x0E0).
Every context register is RO, and offsets 0x18 and 0x1C of each context
are unmapped. Reset clears every field.

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 66

   * - Offset
     - Name
     - Reset
     - Fields
   * - 0x00
     - ``CTX_STATE``
     - 0
     - 0 valid; 31:16 tag of the job that last updated the context
   * - 0x04
     - ``CTX_UPDATES``
     - 0
     - 15:0 number of updates at job completion since reset, wrapping
   * - 0x08, 0x0C
     - ``CTX_BASE_LO``, ``_HI``
     - 0
     - output base of that job (``_HI`` bits 7:0 hold address bits 39:32)
   * - 0x10
     - ``CTX_SIZE``
     - 0
     - 12:0 width; 28:16 height of that job
   * - 0x14
     - ``CTX_STRIDE``
     - 0
     - 23:0 flow stride of that job

Jobs
====

Queue and start
---------------

The queue holds up to 16 jobs. A job starts by leaving the queue, and its
parameter set is then copied into the shadow registers. The head of the
queue starts in the cycle after the previous job completes, or, when the
block is idle, in the cycle after its push is applied. Jobs never overlap.
The job's cycle count starts in its start cycle.

Each push is checked in the cycle it is applied, in this order:

.. list-table::
   :header-rows: 1

   * - Condition
     - Outcome
   * - the queue holds 16 jobs (a job starting in the same cycle does not make room)
     - SLVERR, error log code 4, the job is not queued
   * - the tag equals the tag of a queued or running job
     - SLVERR, error log code 6, the job is not queued
   * - otherwise
     - OKAY, the job is queued

A write to a parameter set that a queued or running job names is refused
with SLVERR and logged with code 5 and the set number in the tile column
field. A queued job therefore always runs with the values it was pushed
against. A job that starts in the cycle a parameter write is applied was
queued before, so the write is refused. Writes to a set that no queued or
running job names are applied. Reads of every set are always allowed.

Legality
--------

A job is checked at its start. An illegal job moves no data, is logged with
code 7, and completes at once with ``LAST_STATUS`` bit 5. A job is illegal
when any of the following holds:

- width below 32 or above 4096, or height below 32 or above 4096;
- levels not 1, 2 or 3, or zero passes at a level the job uses;
- luma stride below the row length in bytes;
- mask enabled with a mask stride below ``ceil(width/8)``;
- flow stride not a multiple of 16 or below ``8*width``;
- output base, statistics base (with statistics enabled) or prior base (with prior enabled) not a multiple of 16;
- alpha squared equal to zero;
- spatial or temporal shift above 12;
- forward-backward check enabled with prior source none (``JOB_CTRL`` bits 17 and 22 both clear);
- the output region passes the top of the address space;
- the job resolved a prior (source address, or source context with a hit) whose region passes the top of the address space or overlaps the output region.

A region runs from its base up to, but not including, its end
``base + flow_stride*(height - 1) + 8*width``, with the job's flow stride
and height, formed without wrapping in 41 bits. A region passes the top of
the address space when its end is above 2^40. The prior region and the
output region overlap when each base is below the other region's end, so
regions that only touch are legal. A context miss is never illegal.

Completion
----------

A job completes when its last tile has been written, its statistics record
has been written (when enabled), every write response has arrived and every
unit has finished its work on the job. Then
``LAST_STATUS``, ``LAST_CYCLES`` and ``DONE_COUNT`` are updated together,
``IRQ_STATUS`` bit 0 is set, and bit 1 or bit 2 as the outcome says.

Timing of start and completion
------------------------------

A job's start cycle is the cycle it leaves the queue. The job counts as
running from the next cycle, the resolution cycle, in which its parameter
set is copied into the shadow registers and its prior is resolved
(Per-camera prior contexts). The legality check takes the following cycles
and decides ten cycles after the start cycle. An illegal job completes in
that cycle, the decision cycle. A legal job is passed to the units in the
cycle after it. ``LAST_CYCLES`` is the completion cycle minus the start
cycle, so an illegal job reads 10. A job that completes in cycle C no longer
counts as running for a register write applied in C, so in that cycle a
write to its parameter set is applied, a push with its tag is accepted and
an abort naming it is ignored.

Abort and flush
---------------

A write to ``ABORT`` acts only when a job is running and its tag equals the
written tag. Otherwise it is ignored, ``IRQ_STATUS`` bit 5 is set and the
abort is logged with code 8 and the written tag. Tags are unique among
queued and running jobs, so an abort that arrives after its job completed
can never act on the next job. When the abort acts, ``STATUS`` bit 1 rises
in the next cycle. No burst address is first presented after that cycle.
An address presented in or before it stays valid until it is accepted and
is then counted, and outstanding read data is received and discarded. Write bursts whose address
was issued are completed. A beat presented on the W channel in or before the
cycle in which ``STATUS`` bit 1 rises is sent unchanged, because AXI does not
allow it to change while ``m_axi_wvalid`` is high. Every later beat carries
``WSTRB`` zero. Once every unit is idle and every burst has retired, the job
completes with ``LAST_STATUS`` bit 4 and the next queued job may start.

An abort written in the cycle the matching job completes is ignored, because
the job is no longer running when the write is applied. An abort written in
the start cycle of the matching job is ignored as well, because the job does
not count as running until the next cycle. A flush in that cycle keeps the
job, because it has started, so in its start cycle a job can be neither
aborted nor flushed. The job then runs on, and software sees ``IRQ_STATUS``
bit 5 and the log entry and can write the abort again.

An abort applied in cycle k, from the resolution cycle to the cycle
before the decision cycle, completes the job as aborted in cycle k + 1,
without a legality decision, and the units never see the job.
``LAST_STATUS`` then holds bits 0 and 4 with the job's tag (and bit 6 when
the job resolved to no prior), ``LAST_CYCLES`` reads k + 1 minus the start
cycle (2 to 10), and ``IRQ_STATUS`` bits 0 and 2 are set. An abort applied
in the decision cycle meets an illegal job in the cycle it completes and is
ignored. On a legal job that abort acts, the job is passed to the units
with the abort already raised, and it completes as aborted once every unit
is idle.

An ignored abort returns OKAY, because it is reported through
``IRQ_STATUS`` bit 5 and the log.

``QUEUE_FLUSH`` removes every queued job that has not started. The running
job is not affected. A push and a flush are separate writes and are applied
in the order they were accepted.

Per-camera prior contexts
-------------------------

One engine can serve up to four cameras whose jobs interleave in the queue.
A job names its camera in ``JOB_CTRL`` bits 25:24 and its prior source:

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - ``JOB_CTRL`` bits 22, 17
     - Prior source
     - Prior used
   * - 0, 0
     - none
     - no prior
   * - 0, 1
     - address
     - the records at the job's prior base, as in a job without contexts
   * - 1, either
     - context
     - the output of the last job that updated the camera's context, when the context matches

For each camera the engine keeps a context: a valid bit, and the output
base, width, height, flow stride and tag of the job that last updated it,
with a count of its updates (Camera contexts). Software reads the contexts
and can clear valid bits through ``CTX_INVALIDATE``, but it cannot write
the other fields, so a valid context always names a buffer that a
completed job wrote whole.

Resolution. A job resolves its prior in its resolution cycle, the cycle
after its start cycle. A job with source context takes its camera's
context when the context is valid and its width, height and flow stride
equal those of the job's parameter set. The job then runs exactly as a job
with source address whose prior base is the context's base. Otherwise the
job has a context miss and runs without a prior, exactly as a job with
source none. A context miss is not an error and sets no tile flag. It sets
``LAST_STATUS`` bit 6 at the job's completion, whatever the outcome, and
the error log gets one entry with code 10, the job's tag and its camera.
The entry is logged in the resolution cycle, or in the next cycle when a
register write logs an entry in the resolution cycle, so a job aborted
before its legality decision still leaves it.
The legality check sees the resolved prior, and everywhere else in this
document a job with the prior enabled means a job that resolved a prior.

A job without a prior starts its coarsest level from zero flow and reads no
prior records. When it has the forward-backward check enabled (possible
only after a context miss), it reads no check rows, and every output pixel
has the unchecked outcome: the record is unchanged, ``OCCLUDED`` is clear,
and the pixel counts in statistics word 23.

Update. A job with ``JOB_CTRL`` bit 23 set updates its camera's context in
its completion cycle. The context takes the job's output base, width,
height, flow stride and tag, ``CTX_UPDATES`` rises by one, and the valid
bit is set when the job completed without write error, write timeout, abort
or illegal parameters (``LAST_STATUS`` bits 2 to 5 clear). A read error
does not clear it, because the job still wrote every record of its output.
Otherwise the valid bit is cleared, and the other fields still take the
job's values, those of an illegal job included. A job without bit 23
changes no context.
A stream restart is a job with source none, bit 23 set and the check off.

Every change of a context takes effect at the end of the cycle in which it
is applied: an update in the job's completion cycle, an invalidation in
the cycle its ``CTX_INVALIDATE`` write is applied. When an update and an
invalidation of the same context meet in one cycle, the update's fields are
written and the valid bit ends clear. A job started in the cycle after a
completion resolves one cycle later still, so it sees that completion's
update. In general a job sees every update and invalidation applied in or
before its start cycle and none applied in its resolution cycle or later. A
started job keeps the prior it resolved. An invalidation while a job of the
camera runs is overwritten by that job's update at completion when the job
has bit 23 set.

Reset clears every context. ``QUEUE_FLUSH`` removes queued jobs and leaves
the contexts as they are. An abort completes its job as aborted, so a job
with bit 23 clears its camera's valid bit, and the camera's next job with
source context runs without a prior.

Error log
---------

The error log is a 16-entry FIFO. When it is full a new entry is dropped,
the overflow count rises and ``IRQ_STATUS`` bit 6 is set. Every stored
entry sets ``IRQ_STATUS`` bit 3. An error event that arrives while no job is
running is logged with the last job's tag and sets no outcome bit.

.. list-table::
   :header-rows: 1

   * - Code
     - Event
     - Tag and tile fields
   * - 1
     - read error in a tile (one entry per tile, once all its reads have completed)
     - job tag, tile
   * - 2
     - write response error (one entry per burst)
     - job tag, tile of the burst (column and row 31 for the statistics record)
   * - 3
     - write response timeout (one entry per burst)
     - job tag, tile of the burst (column and row 31 for the statistics record)
   * - 4
     - push refused, queue full
     - pushed tag, tile fields zero
   * - 5
     - parameter write refused, set in use
     - zero tag, set number in the tile column, tile row zero
   * - 6
     - push refused, duplicate tag
     - pushed tag, tile fields zero
   * - 7
     - illegal job
     - job tag, tile fields zero
   * - 8
     - abort ignored
     - written tag, tile fields zero
   * - 9
     - read error in the forward-backward check stream (one entry per tile, when the tile's drain ends)
     - job tag, drained tile
   * - 10
     - context miss: a job with source context resolved to no prior
     - job tag, camera in the tile column, tile row zero

Errors and timeouts
-------------------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Event
     - Outcome
   * - Read error (SLVERR or DECERR)
     - Each beat's response is taken on its own. The data of a failing beat is replaced by zero, and the other beats of its burst are kept. The tile that issued the burst is processed as usual, written with conf 0 and ``READ_ERR`` on every pixel, and logged. Every other tile is bit-identical to an error-free run. Each burst belongs to exactly one tile, so when two tiles read the same address (their halos overlap) and one read fails, only the tile whose burst failed is affected.
   * - Read error in the check stream
     - The data of the failing beat is replaced by zero and the two prior records it holds are marked failed. Only the pixels of the drained tile whose check uses a failed record are changed (Forward-backward check), the tile is logged with code 9, and the job completes with ``LAST_STATUS`` bit 1, also when no pixel uses the failed records. The tile's flow and every other tile are bit-identical to an error-free run.
   * - Write error
     - Logged with the tile of the burst. The job completes with ``LAST_STATUS`` bit 2.
   * - Write response timeout
     - When ``WTIMEOUT`` is not zero and a burst's response has not arrived by ``WTIMEOUT`` + 1 cycles after its last data beat was accepted, the burst is logged once and ``IRQ_STATUS`` bit 4 is set. The burst stays outstanding, so the job (or an abort) completes only when the response arrives. A response that never arrives needs a reset. The job completes with ``LAST_STATUS`` bit 3.
   * - Illegal job
     - See Legality.

Tiling
======

A frame of width W and height H is cut into ``ceil(W/224)`` by
``ceil(H/160)`` tiles, processed in raster order. Tile (tx, ty) has its core
at frame columns ``224*tx`` to ``224*tx+223`` and rows ``160*ty`` to
``160*ty+159``, clipped to the frame, and its padded window starts 16 pixels
up and left of the core origin. Every tile is processed at the full padded
size at each level.

.. list-table::
   :header-rows: 1

   * - Level
     - Padded tile
     - Halo
     - Core in padded coordinates
   * - L0
     - 256 x 192
     - 16
     - columns 16 to 239, rows 16 to 175
   * - L1
     - 128 x 96
     - 8
     - columns 8 to 119, rows 8 to 87
   * - L2
     - 64 x 48
     - 4
     - columns 4 to 59, rows 4 to 43

Padded pixel (r, c) of level l maps to level-l frame position
``(Y, X) = ((160*ty - 16)/2^l + r, (224*tx - 16)/2^l + c)``. The level-l
frame is ``ceil(W/2^l)`` by ``ceil(H/2^l)``. A padded pixel is in-frame when
its (Y, X) lies inside the level-l frame, and it is a core pixel when it
lies in the core columns and rows above. The in-frame core count ``n_l`` of
a tile is the number of in-frame core pixels at level l.

At L0, a padded pixel outside the frame takes the sample, the mask bit and
the prior record of the nearest in-frame pixel (coordinates clamped to the
frame), so every later step sees a complete tile. Coarse levels are built
from the L0 tile by the pyramid rules below, never from memory.

The loader reads exactly these rows for a tile, each as the 16-byte beats
that hold its bytes. For every padded L0 row r from 0 to 191 it reads frame
row Y of t-1, t and t+1, and of the mask when the mask is enabled, where Y
is ``160*ty - 16 + r`` clamped to 0 to H-1. The row is read from column
``X0 = max(0, 224*tx - 16)`` to ``X1 = min(W-1, 224*tx + 239)`` (for the
mask, the bytes that hold bits X0 to X1). A padded row above or below the
frame therefore reads its nearest in-frame row again, while padded columns
outside the frame are not read and are filled from the edge pixel. With the
prior enabled, the loader reads prior row Y over columns X0 to X1 for every
padded row r that is a multiple of 2^c, where c is the coarsest level of
the job.

Every neighbourhood operation clamps its coordinates to the padded tile of
its level, with the exceptions given for the Gauss-Seidel update.

Each tile carries a descriptor from loading to writeback: the job tag, tile
column and row, the in-frame bounds and ``n_l`` of every level, the
read-error status, and the tile flags the solver adds.

Fixed-point algorithm
=====================

Notation
--------

``a >> s`` is an arithmetic shift right (floor) and ``a << s`` a shift left,
on exact integers. ``rnd(a, s)`` is ``(a + 2^(s-1)) >> s`` for s > 0 and
``a`` for s = 0. ``satN(a)`` clamps a to the N-bit two's complement range
``[-2^(N-1), 2^(N-1)-1]``; ``usatN(a)`` clamps to ``[0, 2^N-1]``. ``|a|`` is
the absolute value. All intermediate values are exact unless clamped.

Solver state and its formats:

.. list-table::
   :header-rows: 1

   * - Quantity
     - Width
     - Scale
   * - U, V (flow)
     - 16 signed
     - pixels times 256 (8 fractional bits)
   * - X (xi)
     - 16 signed
     - 12-bit sample units times 4 (2 fractional bits)
   * - Ix, Iy, It, It'
     - 15 signed
     - 12-bit sample units per pixel (per frame) times 4
   * - samples
     - 12 unsigned
     - 12-bit sample units
   * - alpha squared A, lambda squared L
     - 24 unsigned
     - squared sample units times 16

Pyramid
-------

Each level l+1 sample is built from the level-l tile of the same frame with
the 5x5 kernel ``g = [1, 4, 6, 4, 1]`` at even positions:
taps ``(2r+i, 2c+j)`` for i and j from -2 to 2, clamped to the level-l padded
tile, with weight ``g[i+2]*g[j+2]`` (the weights sum to 256).

Each sample of frame f carries a flag ``bad_f``. At L0, ``bad_f`` is set when
the pixel is masked or its sample is saturated in frame f. Saturation is
decided on the input value: an 8-bit sample is saturated when its byte is at
least ``SAT_CODE[7:0]``, and a 12-bit sample when its 12-bit value is at
least ``SAT_CODE[27:16]``, in each case only when that code is not zero.

For the coarse sample, let ``s_all`` be the weighted sum of all 25 taps,
``s_ok`` the weighted sum of taps whose flag is clear and ``w_ok`` the sum of
their weights (0 to 256).

- When ``w_ok`` is at least 128 the coarse sample is
  ``(s_ok * RCP[w_ok] + 2^23) >> 24`` and its flag is clear, with
  ``RCP[w] = floor((2^24 + floor(w/2)) / w)`` a constant table for w from
  128 to 256. When every tap is clear this equals ``rnd(s_all, 8)``.
- Otherwise the coarse sample is ``rnd(s_all, 8)`` and its flag is set.

This fills defective pixels from their valid neighbours, so isolated masked
pixels do not spread to the coarse levels, and flags a coarse pixel only
when less than half of its kernel weight was valid.

Prior sampling
--------------

For the coarsest level c of a job, prior pixel (r, c') is the prior record
at padded L0 position ``(r*2^c, c'*2^c)`` of the tile, that is at frame
position ``(160*ty - 16 + r*2^c, 224*tx - 16 + c'*2^c)`` clamped to the frame.
With the record's fields u, v, xi and conf:

- ``U = sat16((u * 8) >> c)``, ``V = sat16((v * 8) >> c)``, ``X = xi``;
- when conf is 0, U, V and X are 0.

Upsampling
----------

The propagation flow of level l (Up, Vp, Xp) comes from the final flow of
level l+1 (U', V', X'). For padded pixel (r, c) of level l let
``a = r >> 1``, ``b = c >> 1``, and let ``a2 = min(a + (r & 1), H'-1)`` and
``b2 = min(b + (c & 1), W'-1)``, where W' and H' are the level l+1 padded
size. With ``S`` the sum of ``F[a][b]``, ``F[a][b2]``, ``F[a2][b]`` and
``F[a2][b2]`` for a field F:

- ``Up = sat16(rnd(2*S, 2))``, ``Vp = sat16(rnd(2*S_V, 2))`` (flow doubled);
- ``Xp = rnd(S_X, 2)`` (xi is not scaled).

Warp
----

At every level finer than the coarsest, frames t-1 and t+1 are compensated
by the propagation flow of their pixel. For padded pixel (r, c) with
propagation flow (Up, Vp):

- the t-1 sample is taken at ``py = 256*r - Vp``, ``px = 256*c - Up``;
- the t+1 sample is taken at ``py = 256*r + Vp``, ``px = 256*c + Up``.

With ``y0 = py >> 8``, ``fy = py & 255``, ``x0 = px >> 8``,
``fx = px & 255``, the four taps are ``(y0, x0)``, ``(y0, x0+1)``,
``(y0+1, x0)`` and ``(y0+1, x0+1)`` with weights ``(256-fy)*(256-fx)``,
``(256-fy)*fx``, ``fy*(256-fx)`` and ``fy*fx``. A tap is used when its
weight is not zero. The compensated sample is

``((P00*(256-fx) + P01*fx)*(256-fy) + (P10*(256-fx) + P11*fx)*fy + 2^15) >> 16``

with Pij the level's samples of that frame. The sample is invalid, and its
value is 0, when any used tap

- lies more than the window reach from (r, c) in either direction (16 at L0, 8 at L1),
- lies outside the padded tile,
- lies outside the level-l frame, or
- has its ``bad`` flag set in that frame.

At the coarsest level the frames are used as they are (identity warp): the
t-1 and t+1 samples at (r, c) are the level's own samples, invalid exactly
when their ``bad`` flag is set.

Gradient filter
---------------

The filter works on three sample planes P (compensated t-1), C (t) and N
(compensated t+1) of the padded tile, with the programmable signed
coefficients ``k0`` and ``k1`` and the shifts ``ss`` (spatial) and ``st``
(temporal) of the ``GRAD`` register. With ``s[-1] = s[1] = k1`` and
``s[0] = k0``, ``Asum = P + 2*C + N`` and coordinates clamped to the padded
tile:

- ``dx(r, c) = Asum(r, c+1) - Asum(r, c-1)``
- ``dy(r, c) = Asum(r+1, c) - Asum(r-1, c)``
- ``dt(r, c) = N(r, c) - P(r, c)``
- ``Ix = sat15(rnd(sum over i of s[i]*dx(r+i, c), ss))``
- ``Iy = sat15(rnd(sum over j of s[j]*dy(r, c+j), ss))``
- ``It = sat15(rnd(sum over i and j of s[i]*s[j]*dt(r+i, c+j), st))``

With the default coefficients (k0 = 2, k1 = 1, ss = st = 3) the gradients
are in 12-bit sample units times 4.

The temporal term is linearized about the propagation flow:
``It' = sat15(It - rnd(Ix*Up + Iy*Vp, 8))``. At the coarsest level, where
the propagation flow is zero, ``It' = It``.

The data weight w of a pixel is 0 when any of the 27 samples of its 3x3
footprint in P, C and N (clamped coordinates) is invalid, and 1 otherwise.
A sample of C is invalid when its ``bad`` flag is set.

The reciprocal of ``D = A + Ix^2 + Iy^2 + L`` (at least 1, below 2^30) is
formed in mantissa and exponent form:

- ``e = floor(log2(D))``;
- ``M = D << (15 - e)`` when e is at most 15, else ``D >> (e - 15)``, so M is in [2^15, 2^16);
- ``S0 = SEED[(M >> 9) & 63]`` with the constant table ``SEED[i] = floor((2^31 + floor(d/2)) / d)`` for ``d = 32768 + 512*i + 256``;
- ``T = (M * S0) >> 15``, ``E = 2^17 - T``;
- ``S1 = min(65535, (S0 * E) >> 16)``.

The gradient word of a pixel holds Ix, Iy, It', S1, e, w and its per-pixel
flags.

Prior measurement
-----------------

When the prior is enabled and ``REJECT_THRESH`` is not zero, a measurement
at the coarsest level precedes its passes. With the gradients of that level
and the sampled prior (U, V, X) of each pixel,
``res = |Ix*U + Iy*V + ((It + X) << 8)| >> 8`` is summed over the in-frame
core pixels with w equal to 1, saturating at 2^32-1. The prior is rejected
when the sum exceeds ``REJECT_THRESH * n_c``. A rejected prior is replaced
by zero flow and the tile gets ``PRIOR_REJ``.

SOR update
----------

One pass performs eight iterations over the whole padded tile of a level.
Iteration k turns the incoming state ``O`` (the previous iteration's
result) into the new state ``Z`` row by row, from row 0 to row H-1. For
pixel (r, c) the diagonal neighbours are taken at columns ``cl = max(c-1, 0)``
and ``cr = min(c+1, W-1)``:

- upper neighbours ``Z[r-1][cl]`` and ``Z[r-1][cr]`` (this iteration's values); on row 0 they are ``O[0][cl]`` and ``O[0][cr]``;
- lower neighbours ``O[r+1][cl]`` and ``O[r+1][cr]`` (the previous iteration's values); on the last row they are ``O[H-1][cl]`` and ``O[H-1][cr]``.

For each field F of U, V and X, ``Fa = (sum of the four neighbours + 2) >> 2``.
Then, with the pixel's gradient word and ``Fo = O[r][c]``:

- ``n = Ix*Ua + Iy*Va + ((It' + Xa) << 8)`` (exact, fits in 32 bits);
- ``q = sat24((n * S1 + 2^(e+1)) >> (e + 2))`` when w is 1, and ``q = 0`` when w is 0;
- ``Us = sat16(Ua - rnd(Ix*q, 14))``, ``Vs = sat16(Va - rnd(Iy*q, 14))``, ``Xs = sat16(Xa - rnd(L*q, 22))``;
- for each field, ``d = Fs - Fo`` and ``Fnew = sat16(Fo + d + ((d*m) >> 2))`` with m equal to 0, 1, 2 or 3 for omega 1, 1.25, 1.5 or 1.75;
- the pixel saturated when any of the three ``sat16`` clamps of Fnew changed its value (the clamps of Us, Vs and Xs do not count, so a pass at omega 1 never saturates).

``Z[r][c] = (Unew, Vnew, Xnew)``. No pixel of a row depends on another pixel
of the same row, so two pixels of a row are updated in the same cycle.

Iterations 4 and 8 of each pass (the outputs of stages 3 and 7) also
accumulate ``|Unew - Uo| + |Vnew - Vo|`` over the in-frame core pixels into
the update sums ``sum3`` and ``sum7``, saturating at 2^32-1. A pass also
notes whether any pixel of the padded tile saturated in any of its
iterations.

Level schedule
--------------

A job with ``levels`` equal to K processes each tile as follows, from the
coarsest level ``c = K-1`` down to L0. A level l runs at most
``PASSES[l]`` passes.

1. The pyramid of the three frames and their flags is built from the L0 tile.
2. At level c the initial state is the sampled prior when the prior is enabled and not rejected, and zero otherwise. The warp is the identity and ``It' = It``.
3. At every finer level l the propagation flow is the upsampled final state of level l+1, frames t-1 and t+1 are warped by it, and the initial state is the propagation flow.
4. Every pass of a level uses the same gradient words. Pass 1 starts from the level's initial state and each later pass from the previous pass's result.
5. After each pass the guard and the stop test below are evaluated, in that order. The level ends after its last pass or when the stop test passes.

The omega of a pass is the ``SOLVER`` omega, or 1 once the tile's guard has
fired. After a pass, with ``n_l`` the level's in-frame core count:

- Divergence guard. When ``SOLVER`` bit 4 is set and either ``sum7 > sum3`` and ``sum7 > DIV_THRESH * n_l``, or the pass saturated, the guard fires: every later pass of the tile, on this level and the finer ones, runs at omega 1, and the tile gets ``UNSETTLED``.
- Stop test. When ``STOP_THRESH`` is not zero and ``sum7 <= STOP_THRESH * n_l`` the level ends. When ``STOP_THRESH`` is not zero and the test fails after the level's last pass, the tile has reached the pass limit: it gets ``UNSETTLED`` and counts in statistics word 24.

Record forming
--------------

After the last L0 pass each pixel's record is formed from its final state
(U, V, X) and its L0 gradient word:

- ``res = |Ix*U + Iy*V + ((It' + X) << 8)|``;
- ``gs = min(255, (Ix^2 + Iy^2) >> CONF[3:0])``;
- ``rs = min(255, res >> (8 + CONF[11:8]))``;
- ``conf = (gs * (256 - rs)) >> 8`` when w is 1, else 0;
- u is ``rnd(U, 3)``, v is ``rnd(V, 3)`` and xi is X;
- flags as in the flag table.

A tile with a read error gets conf 0 on every pixel. Only the tile's
in-frame core pixels are written.

Forward-backward check
----------------------

A job with ``JOB_CTRL`` bit 20 set checks each output pixel's flow against
the prior and flags the pixels where the two disagree as occluded. The
prior is the previous frame's flow from t-1 to t, and the output flow w at
pixel y of frame t carries y back to ``p = y - w`` in frame t-1, so where y
was visible in t-1 the prior sampled at p should equal w. The check needs
the prior, so a job that enables it with prior source none is illegal. A
job with source context that resolves to no prior is legal and leaves
every pixel unchecked (Per-camera prior contexts). It works
on jobs of one, two and three levels, and it uses the prior whether or not
the prior was rejected as the initial flow.

The check is made on the record after record forming and after the tile's
read-error rule, for every output pixel. Let (X, Y) be the pixel's frame
position and u and v the record's u and v fields (pixels times 32). All
arithmetic is on exact integers:

- ``px = 32*X - u`` and ``py = 32*Y - v``;
- ``x0 = px >> 5``, ``fx = px & 31``, ``y0 = py >> 5``, ``fy = py & 31``;
- the four taps are the prior records at frame positions ``(x0, y0)``,
  ``(x0+1, y0)``, ``(x0, y0+1)`` and ``(x0+1, y0+1)``, with weights
  ``(32-fx)*(32-fy)``, ``fx*(32-fy)``, ``(32-fx)*fy`` and ``fx*fy``; a tap
  is used when its weight is not zero;
- ``Pu = rnd(sum of weight*u_tap, 10)`` and ``Pv = rnd(sum of weight*v_tap, 10)``
  over the four taps, with the u and v fields of the tap records;
- ``du = sat16(Pu - u)``, ``dv = sat16(Pv - v)``;
- ``D2 = du^2 + dv^2``, ``S = u^2 + v^2 + Pu^2 + Pv^2`` and
  ``T = (FB_ALPHA * S) >> 16``;
- the flows are inconsistent when ``D2 > T + 64*FB_BETA``, that is when
  ``|d|^2 > FB_ALPHA * (|w|^2 + |P|^2) + FB_BETA`` in pixels with
  ``d = P - w``.

The pixel's outcome is the first row of the next table that applies, tried
from the top. The flow is large when ``|u| > 512`` or ``|v| > 512`` (more
than 16 pixels), and p is outside the frame when ``px < 0``, ``py < 0``,
``px > 32*(W-1)`` or ``py > 32*(H-1)``. A pixel whose flow is large or
whose p is outside the frame uses no taps. A tap record is failed when the
AXI beat that holds it returned SLVERR or DECERR on the check stream. The
check reads a tap record's u of -32768 as -32767, because the check ring
keeps -32768 as the code of a failed or conf-0 tap.

.. list-table::
   :header-rows: 1
   :widths: 45 20 35

   * - Condition
     - Outcome
     - Record
   * - the tile's prior was rejected, or the job resolved to no prior
     - unchecked
     - unchanged, ``OCCLUDED`` clear
   * - a used tap record is failed
     - read error
     - conf 0, ``READ_ERR`` set, ``OCCLUDED`` clear
   * - the flow is large
     - unchecked
     - unchanged, ``OCCLUDED`` clear
   * - p is outside the frame
     - occluded
     - ``OCCLUDED`` set, conf becomes ``min(conf, FB_CONF_CAP)``
   * - a used tap record has conf 0
     - unchecked
     - unchanged, ``OCCLUDED`` clear
   * - the flows are inconsistent
     - occluded
     - ``OCCLUDED`` set, conf becomes ``min(conf, FB_CONF_CAP)``
   * - otherwise
     - consistent
     - unchanged, ``OCCLUDED`` clear

A pixel of a tile whose prior was rejected is unchecked whatever its taps'
reads returned, because the tile's flow used no prior data. A check-stream
read error under such a tile is still logged with code 9 and still sets
``LAST_STATUS`` bit 1.

A pixel with the read-error or unchecked outcome counts in statistics word
23, and an occluded pixel in word 22. When the flow is not large and p is
inside the frame, every used tap lies inside the tile's check window, the
padded L0 tile clipped to the frame (rows ``max(0, 160*ty - 16)`` to
``min(H-1, 160*ty + 175)`` and columns ``X0`` to ``X1`` of Tiling), so no
other outcome is needed for taps outside it.

Check stream
~~~~~~~~~~~~

For a job with the check, each tile's check window is read from the prior
buffer in a stream of its own, apart from the loader's reads. For every
window row Y, from top to bottom, the stream reads the 16-byte beats that
hold the prior records of columns ``X0`` to ``X1``. These are the same
beats as the loader's prior reads of that row, but the check stream reads
every window row of every tile, whatever the job's levels, and it reads them
again for each tile, so a tile's check never depends on another tile's
reads. A beat holds the records of an even column and the next column, so a
failed beat fails both. The drain ends a tile only after every check beat
of the tile has arrived.

A job with the check therefore reads, on top of the loader's bytes, the
beats of the check windows of all its tiles. The order of check bursts
against the loader's bursts is free within one bound. Once a check row is
ready to be read, no loader burst may be issued before the row's first
burst except the bursts left of the loader row being split at that time.
A loader row splits into at most nine bursts (an unaligned prior row of 256
records is 129 beats), and reads return in order, so a check row waits at
most for the read bursts already in flight and the rest of one loader row.
On abort, outstanding check bursts are received and discarded like every
other read, and they count among the at most 16 outstanding read bursts.

Throughput and budgets
======================

The solver moves two pixels per cycle. One pass over a padded L0 tile takes
at most 27,000 cycles, and a 1080p job with the default schedule of 32, 16
and 16 iterations completes in at most 6.0 million cycles under random AXI
latency up to 200 cycles with ready backpressure. The pass limit applies to
every L0 pass, whatever the number of levels of the job. For a job with the
forward-backward check both limits hold with every AXI channel ready at
least 70% of the time. Below that the frame time of such a job is measured
and reported, not held, because the check stream adds about 24,600 read
beats per tile.

The AXI port carries about 3.6 GB/s while the engine works, against its peak
of 6.4 GB/s at 400 MHz. This figure is a budget, and lower traffic is never
a fault. The span of a job runs from the cycle in which its first read or
write address is accepted to the cycle of its last response. For a 1080p job
without the forward-backward check, the bytes read and written in the span,
divided by the span at 400 MHz, must be at most 3.96 GB/s (the budget and
10%) and below the peak. For a job with the check the same average is
reported and must be below the peak. The bytes read must equal exactly those
of the loader's rows (Tiling) and of the check stream (Forward-backward
check), and the bytes written must equal exactly the 16-byte beats of the
in-frame core records of every tile and of the statistics record.

The tile memory (``dof_tmem``, both tile banks and the arrays beside them)
holds about 1.2 MB of SRAM macros, checked as below 1.25 MB (10,000,000
bits), so any size that rounds to 1.2 MB passes. Every macro
counts with its whole capacity, whether or not the design uses each of its
words and bits, and so does every array of the tile memory kept in flops.

Order of effects
================

The following outcomes are fixed where requests meet on one resource.
Anything not listed, such as the order in which different bursts or tiles
reach memory, is free.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests that meet
     - Outcome
   * - Push with a full queue
     - Refused with SLVERR and logged, even when a job starts in the same cycle
   * - Push with a tag in use
     - Refused with SLVERR and logged
   * - Parameter write to a set named by a queued or running job
     - Refused with SLVERR and logged
   * - Parameter write in the cycle a job starts
     - The starting job was queued, so a write to its set is refused; a write to a set that no queued or running job names is applied
   * - Abort during a push
     - Both are register writes, applied one at a time in the order accepted
   * - Abort in the cycle its job completes
     - The job completes normally and the abort is ignored and reported
   * - Abort or flush in the cycle a job starts
     - The job is not yet running, so an abort naming it is ignored and reported (``IRQ_STATUS`` bit 5, log code 8) and can be written again. A flush keeps the job, because it has started. The job runs on
   * - Abort naming a tag that is not running
     - Ignored and reported, the running job continues
   * - Abort with a read or write address presented but not accepted
     - The address stays valid until accepted; the burst is then counted and retired
   * - Two tiles reading the same address, one read failing
     - Only the tile whose burst failed is affected
   * - The loader and the check stream reading the same prior address, one read failing
     - Only the stream whose burst failed is affected: a failed loader read gives its tile ``READ_ERR`` on every pixel, a failed check read changes only the pixels whose check uses its records
   * - Register read and write of one register in the same cycle
     - The read returns the value before the write
   * - A check-stream read error (code 9) of one tile and a read error (code 1) of another tile
     - Both are logged, in either order
   * - Log pop and a new entry in the same cycle
     - Both take effect; the new entry is appended after the pop
   * - Error events of the loader (code 1), the check stream (code 9) and the write DMA (code 2 or 3) in the same cycle
     - Each is logged once, in the order code 1, code 9, then code 2 or 3
   * - ``IRQ_STATUS`` clear and a new event of the same bit in the same cycle
     - The bit stays set
   * - ``CTX_INVALIDATE`` and the completion of a job with the context update bit, same camera, same cycle
     - The update's fields are written and the context ends invalid
   * - ``CTX_INVALIDATE`` in the start cycle of a job of that camera
     - The job sees the context invalid
   * - ``CTX_INVALIDATE`` in the resolution cycle of a job of that camera, or later while it runs
     - The job keeps the prior it resolved; its own update at completion, if any, overwrites the invalidation
   * - ``CTX_INVALIDATE``, push and flush
     - Register writes, applied one at a time in the order accepted; a flush leaves the contexts as they are
   * - Context miss (code 10) and a log entry of a register write in the same cycle
     - The register write's entry is logged first
   * - Context miss (code 10) and the same job's illegal entry (code 7)
     - The code 10 entry is logged first
