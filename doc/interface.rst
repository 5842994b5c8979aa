==============================
Itabuna-G2D external interface
==============================

Itabuna-G2D takes jobs from 16 descriptor rings in memory, one per queue, and
composes up to two source surfaces and an alpha mask into one destination
surface. Software talks to it through an AXI4-Lite register port. The engine
reads on one AXI4 manager port and writes on another, both 256 bits wide, and
raises one level interrupt per queue. Everything below is what can be seen at
those ports, so a testbench and a reference model can be written from this
document alone.

Conventions
===========

All numbers are unsigned unless stated. Hexadecimal is written ``0x1F`` and bit
ranges ``[hi:lo]``. Memory is little-endian. ``div255(x)`` is the 1/255
estimate of the 2D Composition Engine slides (section "Porter-Duff Compositing
Engine"), used wherever this document divides by 255::

    div255(x) = ((x << 8) + x + 256) >> 16

``clamp(v)`` limits ``v`` to 0..255 and ``clamp(v, lo, hi)`` to lo..hi.
Right shifts of signed values are arithmetic, so they round toward minus
infinity.

Ports
=====

The engine has one clock and one synchronous active-low reset. The stream ID
width ``SID_W`` is a parameter of ``itb_top`` (default 16, at most 16).

=================  ====  =========  ===============================================
Port               Dir   Width      Description
=================  ====  =========  ===============================================
i_clk              in    1          Clock for the whole engine and all three bus ports
i_rst_n            in    1          Synchronous reset, active low
i_axil_awvalid     in    1          AXI4-Lite write address valid
o_axil_awready     out   1          AXI4-Lite write address ready
i_axil_awaddr      in    17         Byte address
i_axil_awprot      in    3          AWPROT (bit 1 set means non-secure)
i_axil_wvalid      in    1          Write data valid
o_axil_wready      out   1          Write data ready
i_axil_wdata       in    32         Write data
i_axil_wstrb       in    4          Byte strobes
o_axil_bvalid      out   1          Write response valid
i_axil_bready      in    1          Write response ready
o_axil_bresp       out   2          OKAY, SLVERR or DECERR
i_axil_arvalid     in    1          Read address valid
o_axil_arready     out   1          Read address ready
i_axil_araddr      in    17         Byte address
i_axil_arprot      in    3          ARPROT
o_axil_rvalid      out   1          Read data valid
i_axil_rready      in    1          Read data ready
o_axil_rdata       out   32         Read data
o_axil_rresp       out   2          OKAY, SLVERR or DECERR
o_rd_arvalid       out   1          AXI4 read address valid
i_rd_arready       in    1          Read address ready
o_rd_arid          out   4          Read stream (see `Read port`_)
o_rd_araddr        out   40         Byte address, 32-byte aligned
o_rd_arlen         out   8          Beats minus one, 0 to 3
o_rd_arsize        out   3          Always 5 (32 bytes)
o_rd_arburst       out   2          Always INCR (1)
o_rd_arprot        out   3          AxPROT of the queue
o_rd_arcache       out   4          Always 0b0011
o_rd_aruser        out   SID_W      Stream ID of the queue
o_rd_arqos         out   4          QoS value of the burst (see `Bandwidth regulation`_)
i_rd_rvalid        in    1          Read data valid
o_rd_rready        out   1          Read data ready, high outside reset
i_rd_rid           in    4          Read ID
i_rd_rdata         in    256        Read data
i_rd_rresp         in    2          Read response
i_rd_rlast         in    1          Last beat of a burst
o_wr_awvalid       out   1          AXI4 write address valid
i_wr_awready       in    1          Write address ready
o_wr_awid          out   4          Queue number
o_wr_awaddr        out   40         Byte address, 32-byte aligned
o_wr_awlen         out   8          Beats minus one, 0 to 3
o_wr_awsize        out   3          Always 5 (32 bytes)
o_wr_awburst       out   2          Always INCR (1)
o_wr_awprot        out   3          AxPROT of the queue
o_wr_awcache       out   4          Always 0b0011
o_wr_awuser        out   SID_W      Stream ID of the queue
o_wr_awqos         out   4          QoS value of the burst (see `Bandwidth regulation`_)
o_wr_wvalid        out   1          Write data valid
i_wr_wready        in    1          Write data ready
o_wr_wdata         out   256        Write data
o_wr_wstrb         out   32         Byte strobes
o_wr_wlast         out   1          Last beat of a burst
i_wr_bvalid        in    1          Write response valid
o_wr_bready        out   1          Write response ready, high outside reset
i_wr_bid           in    4          Write response ID
i_wr_bresp         in    2          Write response
o_irq              out   16         Level interrupt, one bit per queue
=================  ====  =========  ===============================================

Reset
=====

While ``i_rst_n`` is low, every valid and ready output is low
(``o_axil_awready``, ``o_axil_wready``, ``o_axil_bvalid``, ``o_axil_arready``,
``o_axil_rvalid``, ``o_rd_arvalid``, ``o_rd_rready``, ``o_wr_awvalid``,
``o_wr_wvalid``, ``o_wr_bready``) and ``o_irq`` is zero, so no port accepts or
starts a transfer. Every register takes its reset value from the table in
`Register map`_.

In the first cycle after ``i_rst_n`` rises, every port works normally. An
AXI4-Lite access presented in that cycle is accepted and answered as at any
later time, and ``o_rd_rready`` and ``o_wr_bready`` are high from that cycle on.

The engine is one clock and reset domain, so no part of it is ever reset
alone. In particular the register pages, the queues and both AXI4 manager
ports always leave reset together.

A reset in the middle of traffic abandons every outstanding AXI transaction.
The engine does not wait for responses, and a response that arrives after the
reset is not expected, so the interconnect and the memory must be reset
together with the engine. A reset also abandons every job. No completion record
or interrupt is produced for it, and a destination may be left partly written.

Read port
=========

Every read is an INCR burst of one to four 32-byte beats (``ARSIZE`` = 5,
``ARLEN`` 0 to 3). ``ARADDR`` is 32-byte aligned and a burst never crosses a
128-byte line, so it never crosses a 4 KB page either. ``ARCACHE`` is
``0b0011`` (normal, non-cacheable, bufferable).

ARID names the read stream, not the queue. A stream is a plane of one of the
two source pipes, or the mask. Reads of one stream come from any queue in turn.

====  ===============================================================
ARID  Stream
====  ===============================================================
0     Descriptors and table blocks (CLUT, filter coefficients, CSC)
1     Pipe 1, plane 0
2     Pipe 1, plane 1 (chroma of two-plane 4:2:0)
3     Pipe 2, plane 0
4     Pipe 2, plane 1
5     Mask
====  ===============================================================

Source 1 is normally read through pipe 1 and source 2 (or the destination
read back) through pipe 2. A job with one source that runs in tile mode uses
both pipes for that source, tile by tile, so source 1 is then read on IDs 1
and 3 (and 2 and 4 for its chroma). Which tiles go to which pipe is free.

The memory must return the data of one ID in request order. Data of
different IDs may be interleaved and reordered freely. ``RREADY`` is high in
every cycle outside reset because space for every burst is reserved inside the
engine before its address is issued. At most 96 read bursts are outstanding,
of which at most 92 carry surface data (IDs 1 to 5). A queue has at most
``RD_CAP`` bursts of surface data outstanding (see `Secure page`_).

``ARUSER`` carries the queue's stream ID and ``ARPROT`` its AxPROT. For
surface and table reads they are the values latched when the job entered
LOAD. A descriptor read carries the values that STREAM_ID and PROT held when
the engine started the fetch of its slot. No descriptor field can change
either of them.

The engine reads a byte only if its 32-byte beat also holds a byte of one of
these: the descriptor slot being fetched, the table block of a job that loads
tables, or a pixel inside the surface (width by height, at the given stride) of
a source, mask or destination read back that the job uses.

An SLVERR or DECERR on any beat ends the job that issued the burst (see
`Faults`_). Every beat is still accepted.

Write port
==========

Every write is an INCR burst of one to four 32-byte beats (``AWSIZE`` = 5,
``AWLEN`` 0 to 3) whose ``AWADDR`` is 32-byte aligned and which never crosses
a 128-byte line. ``AWCACHE`` is ``0b0011``. ``AWID`` is the queue number, so
the writes of a queue complete in order. ``AWUSER`` and ``AWPROT`` are the
values latched when the job entered LOAD.

The data of a burst is complete inside the engine before its AW is issued.
W beats follow the order of their AW transfers and never lead them, and the
engine may issue further AW transfers before the W beats of earlier ones. Every
W beat has at least one strobe bit set, and ``WSTRB`` marks exactly the bytes
written. At most 32 write bursts are outstanding. ``BREADY`` is high in every
cycle outside reset.

The only writes are destination pixels and 32-byte completion records.

Interrupts
==========

``o_irq[q]`` is the OR of ``IRQ_STATUS & IRQ_ENABLE`` of queue ``q``. It is a
level and stays asserted until software clears the status bit or the enable.

Register map
============

The register port decodes a 17-bit byte address into 18 pages of 4 KB.

==================  ======================  ==================================
Address             Page                    Access
==================  ======================  ==================================
0x00000 + q*0x1000  Queue page of queue q   Secure and non-secure
0x10000             Secure page             Secure only
0x11000             Info page               Secure and non-secure, read-only
0x12000 to 0x1FFFF  None                    DECERR, no effect
==================  ======================  ==================================

Every register is 32 bits wide. Address bits [1:0] are ignored. The access
rules are these:

* An address inside a page but not listed below reads 0 and ignores writes,
  with OKAY.
* A write to a read-only register is ignored with OKAY.
* Writes are byte-granular: only bytes whose WSTRB bit is set are written, and
  a clamp is applied to the merged value. The clamp applies to the whole
  merged register value, so bits above a field count, except for WR_CAP, which
  is clamped from bits [21:16] alone. TAIL, CTRL and IRQ_STATUS are the
  exception. They are written only when all four strobe bits are set, and a
  write with any other strobe is ignored with OKAY.
* Any access to the secure page with AxPROT[1] = 1 answers SLVERR and has no
  effect. A read returns 0.
* Any access at 0x12000 or above answers DECERR and has no effect. A read
  returns 0.

Write address and write data may arrive in either order or together, and the
response is given once both have arrived. A read issued after the B handshake
of a write returns the written value. When a read and a write are pending at
the same time, the order in which they are performed is free.

Queue page
----------

Offsets are relative to the page base ``q * 0x1000``.

======  =============  ======  ========  ===========================================================
Offset  Name           Access  Reset     Fields
======  =============  ======  ========  ===========================================================
0x000   RING_BASE_LO   RW      0         [31:8] ring base address bits [31:8], [7:0] read 0
0x004   RING_BASE_HI   RW      0         [7:0] ring base address bits [39:32]
0x008   RING_SIZE      RW      0         [3:0] log2 of the slot count, writes above 12 store 12
0x00C   HEAD           RO      0         [11:0] index of the oldest descriptor not yet completed
0x010   TAIL           RW      0         [11:0] doorbell, stored masked to the ring size
0x014   WEIGHT         RW      1         [4:0] DWRR weight 1 to 16, 0 stores 1, above 16 stores 16
0x018   CLASS          RW      0         [0] 1 real-time, 0 best-effort
0x01C   CTRL           RW      0         [0] ENABLE, [1] ABORT (write 1, reads 0), [2] RESUME (write 1, reads 0)
0x020   STATUS         RO      0         [3:0] job state, [8] HALTED, [9] BUSY
0x024   IRQ_STATUS     W1C     0         [0] DONE, [1] FAULT
0x028   IRQ_ENABLE     RW      0         [1:0] enables for DONE and FAULT
0x02C   FAULT_SYN      RO      0         [7:0] syndrome of the last fault
0x030   FAULT_ADDR_LO  RO      0         [31:0] failing bus address bits [31:0]
0x034   FAULT_ADDR_HI  RO      0         [7:0] failing bus address bits [39:32]
0x038   FAULT_INDEX    RO      0         [11:0] ring index of the failing descriptor
0x040   RD_BYTES_LO    RO      0         [31:0] bytes read for the queue, bits [31:0]
0x044   RD_BYTES_HI    RO      0         [31:0] bytes read for the queue, bits [63:32]
0x048   WR_BYTES_LO    RO      0         [31:0] bytes written for the queue, bits [31:0]
0x04C   WR_BYTES_HI    RO      0         [31:0] bytes written for the queue, bits [63:32]
======  =============  ======  ========  ===========================================================

Unlisted bits read 0. Notes on individual registers:

RING_BASE_LO, RING_BASE_HI, RING_SIZE
    The ring holds ``2**RING_SIZE`` slots of 256 bytes at ``RING_BASE + index *
    256``. A write to any of the three is ignored (with OKAY) while
    CTRL.ENABLE is 1. RING_SIZE 0 gives a one-slot ring, which can never hold a
    job because a full ring holds ``2**RING_SIZE - 1`` jobs.

HEAD
    Advances by one, modulo the ring size, when a job's completion record has
    its write response, and moves past failed and completed jobs on RESUME.
    HEAD is never written by software and keeps its value when the ring
    registers change. It always reads masked to the current ring size.

TAIL
    Software queues the jobs in slots HEAD to TAIL - 1 (modulo the ring size)
    by writing TAIL. HEAD equal to TAIL means the ring is empty. Software must
    only move TAIL forward and must not change a slot between HEAD and TAIL,
    because the engine may fetch the descriptor after HEAD while the job at
    HEAD runs.

CTRL
    While ENABLE is 1 the queue fetches and runs jobs. Writing ENABLE to 0
    stops it taking new jobs, and the jobs already past FETCH finish. A write
    with ABORT set aborts the queue's jobs in flight (see `Abort`_). A write with
    RESUME set restarts a halted queue (see `Resume`_). ABORT and RESUME act only
    on a write with all four strobes and are judged against the state before
    the write.

STATUS
    The job state is that of the oldest job of the queue in flight: IDLE 0,
    FETCH 1, VALIDATE 2, LOAD 3, READY 4, RUN 5, DRAIN 6, RECORD 7, HALT 8.
    HALTED is 1 in HALT. BUSY is 1 in any state other than IDLE and HALT.

IRQ_STATUS
    DONE is set when a job with the interrupt-on-completion bit completes.
    FAULT is set when the queue halts. Writing 1 to a bit clears it, with all
    four strobes. If hardware sets a bit in the cycle software clears it, the
    bit stays set.

FAULT_SYN, FAULT_ADDR, FAULT_INDEX
    Written at every fault (see `Faults`_). FAULT_ADDR is the AXI address of
    the failing burst and 0 for validation faults and aborts. They keep their
    values until the next fault.

RD_BYTES, WR_BYTES
    64-bit counts that only grow and wrap at 2**64. RD_BYTES adds 32 for every
    read beat received for the queue, including descriptor and table beats and
    beats with an error response. WR_BYTES adds the number of strobe bits set
    in every W beat of the queue, completion records included. The halves are
    not latched together, so software reads HI, LO and HI again and repeats if
    HI changed.

Secure page
-----------

The secure page holds a 32-byte block per queue at ``0x10000 + q * 0x20``.
Addresses from ``0x10200`` to ``0x10FFF`` are unmapped.

======  =========  ======  ==========  =========================================================
Offset  Name       Access  Reset       Fields
======  =========  ======  ==========  =========================================================
0x00    STREAM_ID  RW      q           [15:0] stream ID, of which bits [SID_W-1:0] are driven on ARUSER and AWUSER
0x04    PROT       RW      0b010       [2:0] value driven on ARPROT and AWPROT for the queue
0x08    TOK_RATE   RW      0x2000      [31:0] bytes added to the token bucket every 256 cycles
0x0C    TOK_DEPTH  RW      0x100000    [31:0] bucket capacity in bytes
0x10    RD_CAP     RW      88          [6:0] outstanding read bursts of the queue (1 to 88), 0 stores 1, above 88 stores 88
0x14    QOS        RW      0x001C0000  [3:0] QOS_IN, [7:4] QOS_OVER, [9:8] MODE (0 OFF, 1 MARK, 2 CAP, 3 stores 2), [21:16] WR_CAP (1 to 28), 0 stores 1, above 28 stores 28
0x18    BW_RATE    RW      0x2000      [15:0] bytes added to the byte bucket every 256 cycles
0x1C    BW_DEPTH   RW      0x100000    [20:0] byte bucket depth in bytes, above 0x100000 stores 0x100000
======  =========  ======  ==========  =========================================================

STREAM_ID keeps all 16 bits whatever ``SID_W`` is, so a read returns the
value written. STREAM_ID and PROT are latched for a job when it enters LOAD,
so a write during a job takes effect from the next job. TOK_RATE, TOK_DEPTH
and RD_CAP take effect at once. A bucket above a lowered TOK_DEPTH is cut to
the new depth at the queue's next top-up, within 256 cycles. Lowering RD_CAP below the number of bursts outstanding
cancels nothing, but no further burst of the queue is issued until its count
drops below the new cap. The bucket starts full after reset.

QOS, BW_RATE and BW_DEPTH set the queue's bandwidth contract (see `Bandwidth
regulation`_) and take effect at once. WR_CAP limits the queue's write bursts
whose AW has been issued and whose B has not yet returned, completion records
included. Lowering it below the number outstanding cancels nothing, and no
further AW of the queue is issued until the count drops below the new cap.
The default of 28 leaves four of the 32 write entries to the other queues.

The write DMA issues AW in the order its bursts were completed in the write
buffer, which holds eight bursts, because W beats follow AW order and the
buffer frees its bursts in that order. A burst of a queue at its cap can
therefore not be passed. When it is the next burst to be issued, no AW of any
queue is issued until a B of the capped queue brings its count below the cap.
For example, with queue 6 at WR_CAP 2, two of its writes outstanding and its
next burst first in the buffer, the bursts of queue 0 behind it leave only
after queue 6's next B, and AWVALID stays low in between. The cap keeps
32 - WR_CAP entries free for the bursts of other queues that are ahead of the
capped queue's next burst, and those are issued without waiting.

Info page
---------

======  =======  ======  ==========  ====================================================
Offset  Name     Access  Value       Fields
======  =======  ======  ==========  ====================================================
0x000   ID       RO      0x47324442  the characters "G2DB", most significant byte first
0x004   VERSION  RO      0x00010000  [31:16] major 1, [15:0] minor 0
0x008   CONFIG   RO      0x60200010  [31:24] read entries 96, [23:16] write entries 32, [7:0] queues 16
======  =======  ======  ==========  ====================================================

Descriptor
==========

A descriptor is 256 bytes of little-endian 32-bit words in its ring slot at
``RING_BASE + index * 256``. The engine reads the whole slot in two bursts on
ARID 0 and never writes it, except for the completion record in its last 32
bytes. Reserved bits are ignored and should be written as 0.

======  =================  ===============================================================
Offset  Word               Contents
======  =================  ===============================================================
0x00    SRC1 block         Source 1 surface, 32 bytes (see `Surface block`_)
0x20    SRC2 block         Source 2 surface, 32 bytes
0x40    MASK block         Mask surface, 32 bytes
0x60    DST block          Destination surface, 32 bytes
0x80    CTRL               Operation and job flags (see `Control words`_)
0x84    FILL               Fill color, ARGB (A in [31:24], R [23:16], G [15:8], B [7:0])
0x88    PARAM              Global alpha, CSC selections, clip enables, filters, brush origin x
0x8C    BRUSH_FG           Brush and color-expansion foreground, ARGB
0x90    BRUSH_BG           Brush and color-expansion background, ARGB
0x94    BRUSH_LO           Brush bits 31 to 0
0x98    BRUSH_HI           Brush bits 63 to 32
0x9C    TABLES             [31:0] table block address bits [39:8] (256-byte aligned)
0xA0    CLIP0_TL           Clip rect 0: [13:0] x0, [29:16] y0
0xA4    CLIP0_BR           Clip rect 0: [13:0] x1, [29:16] y1, both exclusive
0xA8    CLIP1_TL           Clip rect 1, as rect 0
0xAC    CLIP1_BR           Clip rect 1, as rect 0
0xB0    CLIP2_TL           Clip rect 2, as rect 0
0xB4    CLIP2_BR           Clip rect 2, as rect 0
0xB8    CLIP3_TL           Clip rect 3, as rect 0
0xBC    CLIP3_BR           Clip rect 3, as rect 0
0xC0    S1_HSTEP           [28:0] source 1 horizontal step, 5.24
0xC4    S1_VSTEP           [28:0] source 1 vertical step, 5.24
0xC8    S2_HSTEP           [28:0] source 2 horizontal step, 5.24
0xCC    S2_VSTEP           [28:0] source 2 vertical step, 5.24
0xD0    S1_HINV            [31:0] source 1 horizontal inverse step, 8.24
0xD4    S1_VINV            [31:0] source 1 vertical inverse step, 8.24
0xD8    S2_HINV            [31:0] source 2 horizontal inverse step, 8.24
0xDC    S2_VINV            [31:0] source 2 vertical inverse step, 8.24
0xE0    RECORD             Completion record, 32 bytes, written by the engine
======  =================  ===============================================================

A step is the number of source pixels per destination pixel along one source
axis, so 0x1000000 (1.0) is an unscaled copy, 0x2000000 a 2:1 downscale and
0x100000 a 16x upscale. Software writes each inverse as ``round(2**48 /
step)``. The engine takes the inverse as written and never checks it against
the step. Clip coordinates are destination surface coordinates.

Surface block
-------------

======  ===========  ===============================================================
Offset  Bits         Contents
======  ===========  ===============================================================
+0x00   [31:0]       Plane 0 base address bits [31:0], or the solid color (ARGB) when SOLID is set
+0x04   [7:0]        Plane 0 base address bits [39:32]
+0x04   [12:8]       Format (see `Pixel formats`_)
+0x04   [13]         PREMULT: 1 premultiplied alpha, 0 straight alpha
+0x04   [14]         SOLID: the surface is the constant color in word +0x00 and is never read
+0x04   [23:16]      Swizzle (see `Pixel formats`_)
+0x08   [15:0]       Plane 0 stride in bytes
+0x08   [31:16]      Plane 1 stride in bytes
+0x0C   [13:0]       Surface width in pixels
+0x0C   [29:16]      Surface height in pixels
+0x10   [13:0]       Rect x
+0x10   [29:16]      Rect y
+0x14   [13:0]       Rect width
+0x14   [29:16]      Rect height
+0x18   [31:0]       Plane 1 base address bits [31:0]
+0x1C   [7:0]        Plane 1 base address bits [39:32]
======  ===========  ===============================================================

Pixel ``(x, y)`` of plane 0 starts at byte ``base + y * stride + x * bpp``
for byte formats and at bit ``8 * (base + y * stride) + x * N`` for N-bit
formats (see `Pixel formats`_). Plane 1 is used only by the two-plane 4:2:0
format. Of a solid surface only word +0x00 and PREMULT are used. A solid
source or mask fills any rect, so its geometry, format, swizzle and steps are
ignored, and a solid mask takes its alpha from bits [31:24] of the color.
SOLID is ignored on the destination.

Control words
-------------

CTRL at 0x80:

=======  ===========  ==============================================================
Bits     Name         Meaning
=======  ===========  ==============================================================
[1:0]    OPKIND       0 FILL, 1 BLEND, 2 ROP (3 is illegal)
[7:4]    PDRULE       Porter-Duff rule for BLEND, 0x0 to 0xC
[15:8]   ROP3         ROP3 code for ROP
[18:16]  MODE         Rotate and mirror mode 0 to 7
[19]     SRC2_IS_DST  Source 2 is the destination read back
[20]     SRC1_EN      Source 1 enable
[21]     SRC2_EN      Source 2 enable, also needed for the destination read back
[22]     MASK_EN      Mask enable
[23]     REPEAT       Source coordinates wrap instead of clamping
[24]     FENCE_WAIVE  The job need not wait for the previous job's writes
[25]     IRQ_DONE     Set IRQ_STATUS.DONE when the job completes
[26]     DITHER       Ordered dither when the destination has fewer than 8 bits per component
[27]     LOAD_CLUT    Load the CLUT from the table block
[28]     LOAD_COEF    Load the filter coefficients and the custom CSC from the table block
[31:29]  BRUSH_ORG_Y  Brush origin y
=======  ===========  ==============================================================

PARAM at 0x88:

=======  ===========  ==============================================================
Bits     Name         Meaning
=======  ===========  ==============================================================
[7:0]    GALPHA       Global alpha applied to source 1 in BLEND
[11:8]   CSC1         Color conversion of source 1 (see `Color space conversion`_)
[15:12]  CSC2         Color conversion of source 2 or of the read-back destination
[19:16]  CSCD         Color conversion of the destination
[23:20]  CLIP_EN      One enable per clip rect, bit 20 for rect 0
[24]     S1_HPOLY     Source 1 horizontal filter: 0 area, 1 polyphase
[25]     S1_VPOLY     Source 1 vertical filter
[26]     S2_HPOLY     Source 2 horizontal filter
[27]     S2_VPOLY     Source 2 vertical filter
[30:28]  BRUSH_ORG_X  Brush origin x
=======  ===========  ==============================================================

Completion record
-----------------

When a job completes, the engine writes one 32-byte beat with all strobes set
to ``slot + 0xE0`` on its queue's AWID.

======  =========================================================
Offset  Contents
======  =========================================================
+0x00   0x00000001 (DONE)
+0x04   Ring index of the descriptor
+0x08   Destination bytes written by the job (strobe bits set, the record not counted)
+0x0C   0
+0x10   0
+0x14   0
+0x18   0
+0x1C   0
======  =========================================================

A job that faults or is aborted writes no record.

Table block
-----------

A job with LOAD_CLUT or LOAD_COEF reads its tables from the table block at
the TABLES address on ARID 0 before its first surface read.

======  ======  ========  ==================================================================
Offset  Bytes   Loaded    Contents
======  ======  ========  ==================================================================
0x000   1024    CLUT      256 CLUT entries, entry i at 4*i, 32-bit ARGB (0xAARRGGBB)
0x400   1024    COEF      Horizontal filter: 64 phases x 8 taps, tap k of phase p at 0x400 + 16*p + 2*k
0x800   512     COEF      Vertical filter: 64 phases x 4 taps, tap k of phase p at 0x800 + 8*p + 2*k
0xA00   18      COEF      Custom CSC matrix: M00 M01 M02 M10 M11 M12 M20 M21 M22, 16-bit each
0xA12   6       COEF      Custom CSC input offsets P0 P1 P2, 16-bit signed integers
0xA18   6       COEF      Custom CSC output offsets Q0 Q1 Q2, 16-bit signed integers
======  ======  ========  ==================================================================

Filter taps are 16-bit little-endian halfwords of which bits [9:0] are a
two's-complement value with 8 fraction bits (256 is 1.0, range -2.0 to
1.996). Bits [15:10] are ignored. Matrix entries Mij are signed s2.13 (8192 is
1.0). With LOAD_CLUT the engine reads 0x000 to 0x3FF, and with LOAD_COEF it
reads 0x400 to 0xA1F.

Loaded tables belong to the queue and stay in force for its later jobs until
the next load. A job that uses the CLUT, polyphase filtering or CSC_CUSTOM
without any earlier load of that table by its queue since reset still writes
exactly its destination pixels, but their values are undefined.

A load that ends in a fault or an abort counts as no load. After such a job,
the tables of every kind it asked for (LOAD_CLUT, LOAD_COEF) are undefined
until the queue loads that kind again, and a job that uses them before then
writes exactly its destination pixels with undefined values. A kind the job
did not ask for keeps its contents. For example, a job with LOAD_CLUT whose
table read returns SLVERR halts the queue, and after RESUME a CLUT8 job
without LOAD_CLUT renders with an undefined palette while the queue's
polyphase coefficients are still those of its last clean LOAD_COEF.
A job rejected by VALIDATE loads nothing and leaves the tables as they were.

Pixel formats
=============

Inside the engine every pixel is ARGB with 8 bits per component, apart from
the quarter values that the polyphase filter takes (see `Scaling`_). The table
gives the format codes, the bytes per pixel (bpp, used for alignment and
addressing) and whether the format can be a destination.

====  ==============  =====  ===========  ==============================================
Code  Name            bpp    Destination  Memory layout
====  ==============  =====  ===========  ==============================================
0     ARGB8888        4      yes          32-bit word, component bytes placed by the swizzle
1     RGB888          3      yes          Bytes B, G, R at increasing addresses
2     RGB565          2      yes          16-bit word: R [15:11], G [10:5], B [4:0]
3     ARGB1555        2      yes          16-bit word: A [15], R [14:10], G [9:5], B [4:0]
4     ARGB4444        2      yes          16-bit word: A [15:12], R [11:8], G [7:4], B [3:0]
5     A8              1      yes          One alpha byte
6     A1              1/8    no           One alpha bit
7     MONO1           1/8    no           1-bit expansion weight
8     MONO2           1/4    no           2-bit expansion weight
9     MONO4           1/2    no           4-bit expansion weight
10    MONO8           1      yes          8-bit expansion weight (gray as a destination)
11    CLUT8           1      no           8-bit index into the CLUT
12    YUV444          4      yes          32-bit word, A, Y, U, V bytes placed by the swizzle
13    YUV422          2      yes          32-bit word per pixel pair, Y0, U, Y1, V bytes placed by the swizzle
14    YUV420_2P       1      yes          Plane 0 Y bytes, plane 1 interleaved U, V byte pairs
====  ==============  =====  ===========  ==============================================

Codes 15 to 31 are illegal. Sixteen-bit words are little-endian. The formats
below 8 bits per pixel are sub-byte formats.

Every code from 0 to 14 is legal for source 1 and source 2, A1 included,
which decodes to an alpha-only pixel (see `Decoding`_). A mask must be A1 or A8.

Swizzle
-------

The swizzle byte gives the byte position (0 to 3, 0 being the lowest address)
of four components in a little-endian 32-bit word. It must be a permutation of
0, 1, 2 and 3 on every surface of format ARGB8888, YUV444 or YUV422 that the
job uses, and it is ignored for other formats.

========  ===========  ===========  ===========
Bits      ARGB8888     YUV444       YUV422
========  ===========  ===========  ===========
[7:6]     A            A            Y0
[5:4]     R            Y            U
[3:2]     G            U            Y1
[1:0]     B            V            V
========  ===========  ===========  ===========

For example, swizzle 0xE4 places A in byte 3, R in byte 2, G in byte 1 and B in
byte 0 (the word 0xAARRGGBB), and 0xC6 places R, G, B, A at increasing
addresses. For YUV422 the common YUYV order (Y0, U, Y1, V at increasing
addresses) is 0x1B and UYVY is 0x4E. Y0 belongs to the even pixel of the pair.

Decoding
--------

A source pixel is decoded to ARGB as follows.

* Missing components: RGB888, RGB565, YUV422 and YUV420_2P have A = 255.
* Narrow components are widened by bit replication: a 5-bit value ``v``
  becomes ``(v << 3) | (v >> 2)``, a 6-bit value ``(v << 2) | (v >> 4)``, a
  4-bit value ``(v << 4) | v`` and a 1-bit alpha 0 or 255.
* A8 gives (A, R, G, B) = (v, 0, 0, 0) and A1 gives (0 or 255, 0, 0, 0).
* CLUT8 gives the CLUT entry of the index, as stored.
* MONOn (n = 1, 2, 4, 8) widens its value ``v`` to an 8-bit weight ``w`` by bit
  replication (``v * 255 / (2**n - 1)``, so 0 and 255 for MONO1) and mixes the
  brush colors per component, alpha included:
  ``c = div255(fg_c * w + bg_c * (255 - w))``. Value ``2**n - 1`` gives
  exactly the foreground color and 0 the background color.
* The YUV formats give Y, U and V, which the source's CSC selection converts to
  R, G, B (see `Color space conversion`_).

The PREMULT flag of the surface says whether the decoded R, G, B are already
multiplied by A. It is applied to the decoded pixel, so a CLUT8 or MONO source
is premultiplied exactly when its flag says so.

Sub-byte formats
----------------

In A1 and the MONO1, MONO2 and MONO4 formats the first pixel of a byte is in
its most significant bits. Pixel ``x`` of a row takes the n bits starting at
bit ``x * n`` counted from the most significant bit of the row's first byte,
so a rect whose x is not a multiple of ``8 / n`` starts inside a byte. For
MONO1, pixel 3 of a row whose first byte is 0b10110000 has value 1 and pixel 4
has value 0.

Chroma subsampling
------------------

YUV422 pixel ``x`` of row ``y`` lies in the 32-bit pair word at
``base + y * stride + 4 * (x >> 1)``. Chroma is co-sited with the even pixel
of each pair horizontally.

YUV420_2P keeps luma in plane 0, one byte per pixel, and chroma in plane 1.
Chroma row ``j`` at ``base1 + j * stride1`` serves luma rows ``2j`` and
``2j + 1`` and is centred between them vertically. Its pair ``k`` at byte
offset ``2k`` serves pixels ``2k`` and ``2k + 1`` and is co-sited with pixel
``2k``. Swizzle bit 0 clear means U is the first byte of the pair (NV12) and
set means V first (NV21). The other swizzle bits are ignored for this format.

Chroma is upsampled to 4:4:4 before the CSC, using only the chroma samples
that serve at least one pixel of the source rect. A neighbour beyond them is
replaced by the nearest of them (edge replication). The upsampled chroma is
exact. It is carried with 3 fraction bits (``8 * c``, 0 to 2040) into the
CSC and never rounded on the way. For 4:2:0 the vertical step comes first.
For luma row ``y`` the near chroma row is ``y >> 1`` and the far one is
``(y >> 1) - 1`` for even ``y`` and ``(y >> 1) + 1`` for odd ``y``::

    c4 = 3 * near + far                                     (4 * c)

For YUV422, which has no vertical step, ``c4`` is 4 times the sample. Then
each row is upsampled horizontally. An even pixel ``x`` takes
``c8 = 2 * c4[x >> 1]`` and an odd pixel takes
``c8 = c4[(x - 1) >> 1] + c4[(x + 1) >> 1]``.

For example, 4:2:0 U samples 100 (near) and 102 (far) give ``c4`` = 402, and
samples 101 and 103 of the next pair give 406, so the odd pixel between them
has ``c8`` = 808, exactly 101.0. Rounding each step to 8 bits would give 101
and 102 and then 102. Such an error is multiplied by a chroma gain of up to 2.1
in the CSC and again by the polyphase taps, and reaches several LSB.

Destination packing
-------------------

A computed ARGB pixel is packed into the destination format as follows.

* ARGB8888 and YUV444 place the components by the swizzle.
* RGB888 drops A. A8 keeps only A.
* RGB565, ARGB1555 and ARGB4444 drop low bits (after dithering when DITHER is
  set, see `Dither`_). Alpha is truncated and never dithered.
* MONO8 stores gray ``(2449 * R + 4809 * G + 934 * B + 4096) >> 13``.
* YUV destinations are converted by the CSCD selection and then subsampled.

Subsampling works on the window of the job (the destination rect intersected
with the surface, see `Destination writes`_), whose edges are even for these
formats. Horizontally, every even pixel ``x`` of a row gets the chroma of its
pair::

    c_pair = (c[x - 1] + 2 * c[x] + c[x + 1] + 2) >> 2

where ``c[x - 1]`` is replaced by ``c[x]`` at the left edge of the window.
Pixels outside the clip still count as neighbours, because every pixel of the
window is computed. For 4:2:0 the chroma of rows ``2j`` and ``2j + 1`` is then
averaged as ``(top + bottom + 1) >> 1``. The alpha of YUV422 and YUV420_2P
destinations is dropped.

Dither
------

With DITHER set and an RGB565, ARGB1555 or ARGB4444 destination, each R, G and
B value ``c`` that loses ``k`` low bits (k = 2, 3 or 4) is first raised by a
threshold from the 4x4 ordered matrix, indexed by destination surface
coordinates. The first index of ``D`` is the row::

    D = {  0,  8,  2, 10 }
        { 12,  4, 14,  6 }
        {  3, 11,  1,  9 }
        { 15,  7, 13,  5 }

    d      = D[y & 3][x & 3]
    c'     = min(255, c + (d >> (4 - k)))
    stored = c' >> k

DITHER has no effect on other formats.

Color space conversion
======================

The CSC fields select a conversion per source (CSC1, CSC2) and for the
destination (CSCD).

====  ============  =========================================
Code  Name          Conversion
====  ============  =========================================
0     NONE          Components pass unchanged
1     BT601_FULL    BT.601, full range
2     BT601_LIMIT   BT.601, limited range
3     BT709_FULL    BT.709, full range
4     BT709_LIMIT   BT.709, limited range
5     BT2020_FULL   BT.2020, full range
6     BT2020_LIMIT  BT.2020, limited range
7     CUSTOM        The matrix loaded from the table block
====  ============  =========================================

A source selection applies only to a source of a YUV format and converts Y,
U, V to R, G, B. The destination selection applies only to a YUV destination
and converts R, G, B to Y, U, V. For other formats the field is ignored, and
where it applies codes 8 to 15 are illegal. With NONE the components map directly (Y to G, U to B, V to
R, and back), which allows YUV-to-YUV copies. Alpha is never converted.

Every conversion, presets included, is a 3x3 matrix ``M`` of signed s2.13
values with an input offset ``P`` and an output offset ``Q``. The inputs
``in8`` carry 3 fraction bits. They are the upsampled ``c8`` for the chroma of
YUV422 and YUV420_2P (see `Chroma subsampling`_) and ``8 * in`` for every other
input. For output component ``i``::

    S_i   = M_i0 * (in8_0 - 8 * P_0) + M_i1 * (in8_1 - 8 * P_1) + M_i2 * (in8_2 - 8 * P_2)
    out_i = clamp(((S_i + 32768) >> 16) + Q_i)

When no input carries a fraction (``in8 = 8 * in``, as in every destination
conversion) this is exactly ``((M * (in - P) + 4096) >> 13) + Q``. The
output is rounded once.
NONE is the matrix that maps Y to G, U to B and V to R with 8192, so it rounds
an upsampled chroma value to ``(c8 + 4) >> 3``.

A source conversion also gives each converted component as a quarter value
with 2 fraction bits, which only the polyphase filter uses (see `Scaling`_)::

    q_i = clamp(((S_i + 8192) >> 14) + 4 * Q_i, 0, 1020)

Every other unit takes ``out_i``. Under NONE the quarter value of an upsampled
chroma sample is ``(c8 + 1) >> 1`` and that of luma is ``4 * Y``. Alpha, the
components of a source that goes through no CSC, and any other 8-bit value
``p`` have the quarter value ``4 * p``.

The inputs are (Y, U, V) and the outputs (R, G, B) for a source, and the other
way round for the destination. The presets below come from the standard Kr and
Kb constants (BT.601 0.299 and 0.114, BT.709 0.2126 and 0.0722, BT.2020 0.2627
and 0.0593), scaled by 8192 and rounded to nearest. Limited range scales luma
by 255/219 and chroma by 255/224 (or the inverse) and uses the offset 16 for Y
and 128 for U and V. Full range uses 0 for Y and 128 for U and V.

YUV to RGB (sources), ``P`` = (0, 128, 128) full or (16, 128, 128) limited,
``Q`` = (0, 0, 0):

============  =====  ======  =====  =====  ======  ======  =====  ======  =====
Preset        M00    M01     M02    M10    M11     M12     M20    M21     M22
============  =====  ======  =====  =====  ======  ======  =====  ======  =====
BT601_FULL    8192   0       11485  8192   -2819   -5850   8192   14516   0
BT601_LIMIT   9539   0       13075  9539   -3209   -6660   9539   16525   0
BT709_FULL    8192   0       12901  8192   -1535   -3835   8192   15201   0
BT709_LIMIT   9539   0       14686  9539   -1747   -4366   9539   17305   0
BT2020_FULL   8192   0       12080  8192   -1348   -4681   8192   15412   0
BT2020_LIMIT  9539   0       13752  9539   -1535   -5328   9539   17545   0
============  =====  ======  =====  =====  ======  ======  =====  ======  =====

RGB to YUV (destination), ``P`` = (0, 0, 0), ``Q`` = (0, 128, 128) full or
(16, 128, 128) limited:

============  =====  =====  ====  =====  =====  ====  ====  =====  ====
Preset        M00    M01    M02   M10    M11    M12   M20   M21    M22
============  =====  =====  ====  =====  =====  ====  ====  =====  ====
BT601_FULL    2449   4809   934   -1382  -2714  4096  4096  -3430  -666
BT601_LIMIT   2104   4130   802   -1214  -2384  3598  3598  -3013  -585
BT709_FULL    1742   5859   591   -939   -3157  4096  4096  -3720  -376
BT709_LIMIT   1496   5032   508   -824   -2774  3598  3598  -3268  -330
BT2020_FULL   2152   5554   486   -1144  -2952  4096  4096  -3767  -329
BT2020_LIMIT  1848   4770   417   -1005  -2593  3598  3598  -3309  -289
============  =====  =====  ====  =====  =====  ====  ====  =====  ====

CUSTOM uses ``M``, ``P`` and ``Q`` from the table block for whichever of the
three selections names it, in the direction of that selection.

Geometry
========

A job computes a ``W x H`` image, where W and H are the width and height of
the destination rect, and writes part of it to the destination (see
`Destination writes`_). Pixel ``(x, y)`` of the image goes to destination
surface pixel ``(dst.x + x, dst.y + y)``. Each source is processed in source
orientation first:

1. The source rect (``w x h`` pixels at ``rx, ry``) is decoded into a source
   image ``S(i, j)``, 0 <= i < w and 0 <= j < h.
2. The source image is scaled to an intermediate image of ``W' x H'`` pixels,
   where ``(W', H')`` is ``(W, H)`` for modes 0, 2, 4 and 5 and ``(H, W)`` for
   modes 1, 3, 6 and 7.
3. The mode maps the intermediate image to the ``W x H`` image.

Sampling
--------

The scalers read ``S`` at integer indexes that may fall outside the rect.
Without REPEAT an index is clamped into the rect (``0`` to ``w - 1``, edge
replication). With REPEAT it wraps (``i mod w``, always 0 to ``w - 1``), so a
small source rect tiles the destination as a pattern. The same holds for ``j``
and ``h``. The rect of a source therefore bounds what is read, and the steps,
not the rect size, set the scale. For example, a 16x16 source rect with REPEAT
and step 1.0 under a 100x50 destination rect gives the pattern repeated every
16 pixels, and without REPEAT its last column and row stretched to the right
and bottom.

Scaling
-------

The horizontal pass runs first and turns every row of ``S`` into ``W'``
pixels. The vertical pass then turns every column of that result into ``H'``
pixels. Each pass handles A, R, G and B alike. Every pass gives 8-bit
values, except that a horizontal area or polyphase pass ahead of a vertical
polyphase pass gives quarter values (see below). On an axis whose step is exactly 1.0 (0x1000000) the pass
is a plain copy (output ``u`` takes index ``u``) whatever the filter
selection. Otherwise the filter bit of the axis selects area or polyphase
filtering. In the formulas ``s`` is the step and ``v`` the inverse step of
the axis, and ``p_k`` is the sample at index ``k``.

The area filter follows the fragment-accumulating scaler of the 2D Composition
Engine slides (section "Scaler (Vertical Scaler)"), with a 5.24 fragment
phase. Positions are exact. Output pixel ``u`` covers the source interval from
``a = u * s`` to ``b = (u + 1) * s`` in units of 2**-24 pixel, and sample
``k`` contributes its part of that interval::

    frag_k = min(b, (k + 1) << 24) - max(a, k << 24)    for every k with frag_k > 0

The weights and the normalization are carried with about ten significant bits
on a scale set by the step, which keeps the multipliers narrow. The exponent
``e`` of the step (``2**e <= s / 2**24 < 2**(e + 1)``, -4 to 4) gives a
downscale shift ``d = max(e, 0)`` and an upscale gain ``g = max(-e - 1, 0)``.
Every value is a non-negative integer and a right shift drops the bits shifted
out::

    w_k = ((frag_k << g) + 2**13) >> 14                     0 to 1024
    c_k = (p_k * w_k) >> (3 + d)
    acc = sum of c_k                                        below 2**16
    n   = min(4095, (v * 2**d + 2**(13 + g)) >> (14 + g))
    out = min(255, (acc * n + 2**16) >> 17)

A whole sample has ``w_k`` = 1024 and adds exactly ``p_k << (7 - d)``, so
``acc`` holds the weighted sum with 7 fraction bits after division by ``2**d``.
``n`` is the inverse step times ``2**(d - g)`` with 10 fraction bits, and lies
between 512 and 2048 when ``v`` is the rounded inverse of ``s``.

For example, at step 2.0 (inverse 0x800000, ``d`` = 1) whole samples 10 and
13 give ``c`` = 640 and 832, ``acc`` = 1472, ``n`` = 1024 and ``out`` =
(1507328 + 65536) >> 17 = 12. At step 1.5 (0x1800000, inverse 0xAAAAAB,
``d`` = ``g`` = 0) output 1 covers 1.5 to 3.0. Sample 1 = 100 has ``frag`` =
0x800000, ``w`` = 512 and ``c`` = 6400, whole sample 2 = 200 gives ``c`` =
25600, so ``acc`` = 32000, ``n`` = 683 and ``out`` = (21856000 + 65536) >> 17
= 167. At step 3/16 (0x300000, inverse 0x5555555, ``e`` = -3, ``g`` = 2)
output 5 of a row with phase 0 covers 15/16 to 18/16. Sample 0 = 100 has
``frag`` = 0x100000 and ``w`` = 256, sample 1 = 200 has ``frag`` = 0x200000
and ``w`` = 512, so ``c`` = 3200 and 12800, ``acc`` = 16000, ``n`` = 1365 and
``out`` = (21840000 + 65536) >> 17 = 167.

The polyphase filter has 64 phases, 8 horizontal taps and 4 vertical taps
from the table block, and is legal for steps up to 2.0. It filters quarter
values (2 fraction bits, 0 to 1020) rather than 8-bit samples, because
sharpening taps can have a gain near 2 on each axis and would multiply a
rounding to 8 bits ahead of either pass. The centre of output pixel ``u``
lies at source position ``pos = u * s + (s >> 1) - 2**23`` (signed, 2**-24
units)::

    i     = pos >> 24
    phase = (pos >> 18) & 63
    sum   = sum over k of C[phase][k] * q_(i - T + k)

Horizontally ``k`` runs 0 to 7 with ``T = 3``, vertically 0 to 3 with
``T = 1``, so at step 1.0 tap 3 (or 1) would weigh sample ``u`` itself. The
taps ``C`` are the signed values of the table block and the shift of the
signed ``sum`` rounds towards minus infinity. A pass is polyphase when the
filter bit of its axis is set and its step is not exactly 1.0. Ahead of a
vertical polyphase pass the horizontal pass hands on quarter values ``hq``,
whether it is polyphase or area. The inputs and results are these:

====================  ============================================  ============================================
Pass                  Input                                         Result
====================  ============================================  ============================================
Horizontal polyphase  The quarter values ``q`` of the decoded       ``hq = clamp((sum + 128) >> 8, 0, 1020)``
                      source (see `Color space conversion`_)        when the vertical pass is polyphase, and
                                                                    ``clamp((sum + 512) >> 10)`` otherwise
Horizontal area       The 8-bit samples ``p_k`` of the decoded      ``hq = min(1020, (acc * n + 2**14) >> 15)``
                      source (``out_i`` of a CSC)                   when the vertical pass is polyphase, and
                                                                    ``out`` otherwise
Vertical polyphase    ``hq`` after a horizontal polyphase or area   ``clamp((sum + 512) >> 10)``
                      pass, and the quarter values ``q`` of the
                      decoded source after a horizontal copy
====================  ============================================  ============================================

The area ``hq`` takes the same ``acc`` and ``n`` as ``out`` and keeps 2 more
fraction bits. For example, the samples 10 and 13 at step 2.0 of the area
example above give ``hq`` = (1507328 + 16384) >> 15 = 46 (11.5), where
``out`` is 12. When every input of a polyphase pass is ``4 * p``, an 8-bit
result equals ``clamp((sum_p + 128) >> 8)`` of the same taps on the 8-bit
samples ``p``.

For example, take three rows of one column of a YUV420_2P source under
BT709_LIMIT, copied horizontally and filtered vertically with the taps (-64,
384, -64, 0) at the phase of an output row whose tap 0 falls on the first of
them. Tap 3 is 0, so the row after them does not matter. For R:

===========================  =============================================
Step                         Value (rows 0, 1, 2)
===========================  =============================================
Y, U ``c8``, V ``c8``        (100, 808, 1203), (102, 808, 1207), (98, 808, 1199)
``S_0``                      9039002, 9250370, 8827634
``out_0``                    138, 141, 135
``q_0``                      552, 565, 539
``sum``                      -64 * 552 + 384 * 565 - 64 * 539 = 147136
R                            (147136 + 512) >> 10 = 144
===========================  =============================================

In real numbers R is 143.57. The same taps on the 8-bit values 138, 141 and
135 would give (36672 + 128) >> 8 = 143.

Modes
-----

The mode maps the intermediate image ``I`` (``W' x H'``) to the image ``O``
(``W x H``).

====  ===============================  ===========================
Mode  Name                             O(x, y)
====  ===============================  ===========================
0     Identity                         I(x, y)
1     Rotate 90 clockwise              I(y, H' - 1 - x)
2     Rotate 180                       I(W' - 1 - x, H' - 1 - y)
3     Rotate 270 clockwise             I(W' - 1 - y, x)
4     Vertical flip                    I(x, H' - 1 - y)
5     Horizontal mirror                I(W' - 1 - x, y)
6     Rotate 90 and mirror x           I(W' - 1 - y, H' - 1 - x)
7     Rotate 90 and mirror y           I(y, x)
====  ===============================  ===========================

For example, a 3x2 intermediate image with rows ``a b c`` and ``d e f``
becomes, in mode 1, a 2x3 image with rows ``d a``, ``e b`` and ``f c``, and
in mode 7 rows ``a d``, ``b e`` and ``c f``.

Source 2 uses the same mode as source 1. The destination read back (source 2
with SRC2_IS_DST) is never scaled or rotated: its image pixel ``(x, y)`` is the
destination surface pixel ``(dst.x + x, dst.y + y)`` as it was before the job,
decoded with the destination format, swizzle and PREMULT and the CSC2
selection.

For a YUV422 or YUV420_2P destination the job runs serialized (see
`Overlapping surfaces`_), so the read back of each tile sees the destination
as the earlier tiles of the job left it, and it upsamples its chroma as a
source whose rect is the window (see `Destination writes`_). Only the pairs and
chroma rows that serve pixels of the window are used, and a neighbour beyond
them is replaced by the nearest of them. Because the window of these formats
has even edges, no chroma sample outside the window takes part, even when the
destination rect extends past the surface.

The mask is in destination coordinates and is never scaled or rotated. Its
value for image pixel ``(x, y)`` is the mask rect pixel ``(min(x, mw - 1),
min(y, mh - 1))``, which is A8 as is, A1 as 0 or 255, or for a solid mask the
alpha of its color. REPEAT does not apply to the mask.

Operations
==========

The operation produces an ARGB value ``out`` for every image pixel that is
written.

FILL
    ``out`` is the FILL color as is. No surface is read, whatever the enable
    bits say.

BLEND
    ``S`` is the source 1 pixel and ``D`` the source 2 pixel (or the read-back
    destination). The arithmetic keeps 8 fraction bits below every component
    until the Porter-Duff sum, so rounding errors do not pile up from one step
    to the next. A wide component ``W`` holds 256 times the 8-bit value (0 to
    0xFF00, so 0xFF00 stands for 1.0). The steps below run in order, all four
    components alike unless stated.

    1. Operands. A premultiplied operand (PREMULT 1 on its surface) is widened,
       ``W = c << 8``. A straight operand keeps ``W = a << 8`` for alpha and is
       premultiplied with ``W = div255((c * a) << 8)`` for R, G and B.
    2. Global alpha: ``S = div255(S * GALPHA)``.
    3. Mask: ``S = div255(S * m)``, with ``m`` the mask alpha, or 255 when
       MASK_EN is clear.
    4. Porter-Duff. The factors of the table below are taken in wide form, with
       ``AS`` and ``AD`` the wide alphas of ``S`` and ``D`` after steps 2 and 3,
       so 255 becomes 0xFF00, ``as`` becomes ``AS`` and ``255 - as`` becomes
       ``0xFF00 - AS``. Each component is then::

           T_S = div255((S * FS) >> 8)
           T_D = div255((D * FD) >> 8)
           out = min(255, (T_S + T_D + 128) >> 8)

    5. If the destination PREMULT is 0, ``out`` is un-premultiplied: with
       ``a = out.A``, each of R, G and B becomes 0 when ``a`` is 0 and
       otherwise ``min(255, (c * RECIP[a] + 2**15) >> 16)``, where
       ``RECIP[a] = (255 * 65536 + (a >> 1)) / a`` in integer division.

    Products reach 32 bits in step 4, and every ``div255`` input stays below
    2**24. A premultiplied operand with unit factors (SRC with GALPHA 255 and
    no mask) comes out unchanged, because each step loses at most one unit of
    the wide value and the final rounding restores the 8-bit value.

ROP
    ``out`` is computed bit by bit over the 32-bit ARGB words of the brush
    pixel ``P``, the source 1 pixel ``S`` and the source 2 (or read-back)
    pixel ``D``: bit ``n`` of ``out`` is bit ``(P_n << 2) | (S_n << 1) | D_n``
    of ROP3. ``S`` and ``D`` are the decoded pixels, never premultiplied,
    and GALPHA and the mask do not apply. A ROP2 code ``r`` on S and D is
    written as the ROP3 code ``(r << 4) | r``. For example 0xCC copies S, 0xAA
    keeps D, 0x66 is S xor D and 0xF0 copies the brush.

The brush is an 8x8 bit pattern anchored to destination surface coordinates.
At destination pixel ``(x, y)`` its bit is number
``((y + BRUSH_ORG_Y) & 7) * 8 + ((x + BRUSH_ORG_X) & 7)`` of the 64 bits in
BRUSH_HI:BRUSH_LO, and ``P`` is BRUSH_FG where the bit is 1 and BRUSH_BG where
it is 0.

Porter-Duff rules, with 255 standing for 1.0:

====  ==========  ==========  ==========
Code  Rule        Fs          Fd
====  ==========  ==========  ==========
0x0   CLEAR       0           0
0x1   SRC         255         0
0x2   DST         0           255
0x3   SRC_OVER    255         255 - as
0x4   DST_OVER    255 - ad    255
0x5   SRC_IN      ad          0
0x6   DST_IN      0           as
0x7   SRC_OUT     255 - ad    0
0x8   DST_OUT     0           255 - as
0x9   SRC_ATOP    ad          255 - as
0xA   DST_ATOP    255 - ad    as
0xB   XOR         255 - ad    255 - as
0xC   PLUS        255         255
====  ==========  ==========  ==========

For example, take SRC_OVER of a straight source (A, R, G, B) = (200, 180, 90,
30) with GALPHA 160 and mask alpha 200 onto a premultiplied destination (255,
40, 120, 220), written premultiplied. The wide values are:

==========================  =====================================
Step                        Value (A, R, G, B)
==========================  =====================================
1, S premultiplied          (51200, 36140, 18070, 6023)
1, D widened                (65280, 10240, 30720, 56320)
2, global alpha             (32125, 22675, 11337, 3779)
3, mask                     (25195, 17784, 8891, 2963)
4, FS and FD                0xFF00 and 0xFF00 - 25195 = 40085
4, ``T_S``                  (25194, 17783, 8890, 2962)
4, ``T_D``                  (40084, 6287, 18863, 34582)
4, ``out``                  (255, 94, 108, 147)
==========================  =====================================

In real numbers the result is (255, 94.04, 108.42, 146.66).

Sources used
------------

Source 1, source 2 and the mask are present when their enable bits are set.
The destination read back needs both SRC2_EN and SRC2_IS_DST. FILL reads
nothing. BLEND and ROP read every present surface that is not solid, even one
the rule does not need, and the mask has an effect only in BLEND.

The operation decides which surfaces must be present:

* BLEND needs source 1 for every rule, and source 2 (or the read back) for
  every rule except CLEAR and SRC.
* ROP needs source 1 when the result depends on S, that is when
  ``((ROP3 >> 2) & 0x33) != (ROP3 & 0x33)``, and source 2 (or the read back)
  when it depends on D, that is when ``((ROP3 >> 1) & 0x55) != (ROP3 & 0x55)``.
* FILL needs none.

A needed surface that is not present is an illegal descriptor (BAD_SOURCES).

Destination writes
==================

The window of a job is its destination rect intersected with the destination
surface: ``dst.x <= x < min(dst.x + dst.w, surf_w)`` and the same for y.
Destination pixel ``(x, y)`` is written exactly when it lies in the window and,
if any CLIP_EN bit is set, inside at least one enabled clip rect
(``x0 <= x < x1`` and ``y0 <= y < y1``). A clip rect with ``x0 >= x1`` or
``y0 >= y1`` contains nothing. Every such pixel is written exactly once and no
other byte is written. A job whose window or clip leaves nothing to write still
completes and writes its record, with 0 bytes.

For YUV422 a pair word is written when its pixels are, and for YUV420_2P a
chroma byte pair is written when its four luma pixels are. The even edges
required for these formats make the pixels of a pair or quad agree.

Jobs
====

Lifecycle
---------

Each queue runs its jobs in ring order. A job passes through these states,
which STATUS shows for the oldest job of the queue:

=======  ==========  ======================================================================
Value    State       Activity
=======  ==========  ======================================================================
0        IDLE        No job, waiting for ENABLE and TAIL != HEAD
1        FETCH       The 256-byte descriptor is read in two bursts on ARID 0
2        VALIDATE    The descriptor is checked without any memory access
3        LOAD        Fence wait, table loads, stream ID and AxPROT latched
4        READY       Waiting for the walker to take the job
5        RUN         Taken by the walker; its tiles are issued as the scheduler grants them
6        DRAIN       The last tile is issued, waiting for its reads and writes
7        RECORD      Every write has its response, the record is being written
8        HALT        Stopped after a fault, until RESUME
=======  ==========  ======================================================================

A job enters RECORD when its record is queued for writing, which can be some
cycles after its last write response, and an ABORT that acts before then
aborts it. An ABORT acts in the first cycle in which its write response is
offered.

When the record's write response returns, HEAD advances by one. A read whose
address is accepted three or more cycles after that response sees the new HEAD
and STATUS. If the
descriptor has IRQ_DONE set, IRQ_STATUS.DONE is set at the same time or one
cycle later, never before HEAD has moved. The
queue then takes the next job or goes back to IDLE. While a job runs, the
engine may fetch and validate the next descriptor of the queue.

Fence
-----

A job's first surface or table read waits until every write of the previous
job of its queue has its response. With FENCE_WAIVE set the job may read and
compute at once, and two jobs of the queue are then in flight. The younger
job's writes are not held back. They use the same AWID as the older job's, so
they complete after them. Its completion record is written after the older
job's record, so records, HEAD and DONE interrupts always follow ring order.
Software must waive the fence only when the younger job does not read what the
older one writes.

If the older job faults, the younger job still runs to completion, writes its
record and sets DONE if asked to, while STATUS already shows HALT. HEAD stays
at the older job's index until RESUME, which then moves HEAD past both. If the younger job faults too, only the older fault is
reported, and RESUME restarts the queue at the younger job, which runs again
from the start. If only the younger job faults, the older job completes
normally and the queue halts with the younger job's fault.

Faults
------

A fault ends one job of one queue and never affects another queue. The faults
are a read or write beat with SLVERR or DECERR, an illegal descriptor and a
software abort. For a bus fault the engine issues no further write bursts for
the job, counting from 16 cycles after the failing response, and a burst
whose AW was issued before then completes with its W beats. For a read error
on a descriptor fetch the syndrome is the read syndrome and FAULT_ADDR the
descriptor burst address. For a write error on the completion record the job
gets no record and HEAD does not move.

After the fault the engine waits until every read and write burst of the job
has its response. It also waits for the younger job of the queue, until the
last beat of its descriptor read when that job is in FETCH, and until every
burst of it has its response when that job has faulted or been aborted too. No
descriptor fetch of the queue starts later than the cycle in which the job
faults. STATUS shows DRAIN while the engine waits for the younger job. The
queue then enters HALT with no burst outstanding on either port, except those
of a younger job that runs to completion (see `Fence`_). FAULT_SYN, FAULT_ADDR and
FAULT_INDEX are written in the same cycle as IRQ_STATUS.FAULT is set, at most
one cycle away from STATUS showing HALT. The engine reports one halt per
cycle, lowest queue first, so when several queues halt within a few cycles
a queue's report can come one more cycle late for each queue of a lower
number that waits beside it. The first fault of a job is the one recorded.

=====  =================  =========================================================
Code   Syndrome           Cause
=====  =================  =========================================================
0x00   NONE               No fault since reset
0x01   RD_SLVERR          A read beat of the job returned SLVERR
0x02   RD_DECERR          A read beat of the job returned DECERR
0x03   WR_SLVERR          A write burst of the job returned SLVERR
0x04   WR_DECERR          A write burst of the job returned DECERR
0x05   ABORT              Software abort
0x06   PRIOR_FAULT        Reserved, never reported
0x10   BAD_FORMAT         Illegal format code on a checked surface, or a CSC code above 7 that applies
0x11   BAD_DST_FMT        Destination of a sub-byte format (A1, MONO1, MONO2, MONO4) or CLUT8
0x12   BAD_OP             OPKIND 3, or PDRULE above 0xC in BLEND
0x13   BAD_STEP           A step of a checked source below 0x100000 or above 0x10000000
0x14   BAD_POLYPHASE      Polyphase filtering on an axis of a checked source whose step is above 0x2000000
0x15   ODD_EDGE           Odd edge on a subsampled destination (see below)
0x16   BAD_GEOMETRY       Empty, misplaced or misaligned source or mask, misaligned destination (see below)
0x17   BAD_SWIZZLE        Swizzle not a permutation on a checked ARGB8888, YUV444 or YUV422 surface
0x18   BAD_SOURCES        A surface the operation needs is not present
0x19   BAD_MASK           A checked mask whose format is not A1 or A8
=====  =================  =========================================================

Validation
----------

VALIDATE checks the destination and every present surface that is not solid
(see `Sources used`_), whatever the operation, and ignores the fields of the
others. When several checks fail, the lowest code is reported. No table or
surface is read for a rejected job. With SRC2_IS_DST the source 2 block,
steps, inverses and filter bits are ignored.

ODD_EDGE applies to YUV422 and YUV420_2P destinations. The destination rect x
and width, the surface width and the x0 and x1 of every enabled clip rect must
be even. For YUV420_2P the rect y and height, the surface height and the y0 and
y1 of every enabled clip rect must be even too.

BAD_GEOMETRY covers these cases:

* A source or mask rect that is empty or not inside its surface. It must
  have ``w > 0``, ``h > 0``, ``x + w <= surf_w`` and ``y + h <= surf_h``.
* A plane base or stride of a checked surface or the destination that is not a
  multiple of the pixel size: 4 bytes for ARGB8888 and YUV444, 2 bytes for
  RGB565, ARGB1555, ARGB4444 and YUV422 and for the chroma plane of
  YUV420_2P.
* A mask whose bytes meet those of a destination plane (see
  `Overlapping surfaces`_).

The destination rect is not checked. It may be empty, or extend past the
surface or lie wholly outside it, and only its window is written. A job with an
empty window completes normally. A destination stride smaller than one row of
the surface makes rows share bytes, and the value of such bytes is then
undefined.

Abort
-----

A CTRL write with ABORT set (and all four strobes) aborts every job of the
queue between FETCH and DRAIN. A job already in RECORD completes. The
aborted jobs issue no write burst later than 16 cycles after the B handshake
of the CTRL write, their outstanding bursts drain, and the queue halts with
syndrome ABORT (0x05), FAULT_ADDR 0 and FAULT_INDEX of the oldest aborted job.
ABORT of a queue that is IDLE or in HALT has no effect. ABORT works whether or
not ENABLE is set.

Resume
------

A CTRL write with RESUME set (and all four strobes) while the queue is in
HALT moves HEAD past the failed job and past a younger job that completed
after it, clears HALTED and lets the queue continue if ENABLE is 1 and TAIL is
not HEAD. With ENABLE 0 the queue goes to IDLE. RESUME in any other state has
no effect. FAULT_SYN, FAULT_ADDR and FAULT_INDEX keep their values.

A RESUME written while a younger job still runs takes effect once that job has
ended, and STATUS shows HALT until then. A younger job that faults meanwhile
counts as faulting in HALT.

Overlapping surfaces
====================

VALIDATE flags a job when the bytes of a source plane (source 1 or source 2,
from the first byte of the rect's first row to the last byte of its last row)
meet the bytes of a destination plane (the same span over the window). A row's
bytes run from the first byte of the word that holds its first pixel to the
last byte of the word that holds its last pixel, where a YUV422 word is the
4-byte pair word. The chroma plane of YUV420_2P is a plane of its own, whose
rows are the chroma rows ``y >> 1`` to ``(y + h - 1) >> 1`` and whose row
bytes run from ``2 * (x >> 1)`` to ``2 * ((x + w - 1) >> 1) + 1`` past the
row start. Every pair of a source plane and a destination plane is compared,
so a luma plane that meets a chroma plane flags the job too. The
destination read back does not count as an overlap, and a mask that meets the
destination is rejected with BAD_GEOMETRY. A job that reads back a YUV422 or
YUV420_2P destination runs serialized all the same (see below), because the
chroma at a tile edge is filtered from pixels that the neighbouring tile
writes. How a flagged job runs follows the
scan-order decision of the 2D Composition Engine slides (section "Scan Order
Determination FlowChart").

A flagged job is a translation when exactly one source plane overlaps, that
plane is plane 0 of a source with mode 0, both steps 1.0 and REPEAT clear, it
has the same base, stride and bytes per pixel as the destination plane 0, it
meets no chroma plane of the destination, and the job reads back no YUV422 or
YUV420_2P destination. A job in which a chroma plane
overlaps is never a translation.
A translation runs right to left when ``dst.x > src.x`` and bottom up when
``dst.y > src.y``, and otherwise left to right and top down. Its result is the
same as if the whole source had been read before the first write.

Every other flagged job is serialized. Its window is cut into square tiles of
``TS x TS`` destination pixels on the grid of multiples of TS in destination
surface coordinates, where TS depends on the largest step ``S`` among the
steps of the read sources:

=====================  ====
S                      TS
=====================  ====
up to 1.0              32
above 1.0 up to 2.0    16
above 2.0 up to 4.0    8
above 4.0 up to 8.0    4
above 8.0              2
=====================  ====

With REPEAT set, TS is half the value in the table, because a wrapped source
row can read its whole rect row however short the tile row is. TS is then at
least 2 on a YUV422 or YUV420_2P destination, whose tiles must hold whole
pairs and 2x2 quads, and at least 1 on every other destination. For example, a
serialized REPEAT job whose largest step is above 8.0 runs one destination
pixel per tile onto an ARGB8888 destination and 2x2 tiles onto a YUV420_2P
destination.

The tiles are taken row of tiles by row of tiles. The directions follow the
translation rule when the overlapping plane has the same base and stride as
the destination plane it meets (comparing its rect origin with the
destination rect origin), and are left to right and top down otherwise,
which includes a serialized read back with no overlapping source. When planes of both
sources overlap, source 2 decides the directions. All reads of a tile
return before its first write is issued, and the reads of a tile are issued
only after every write of the earlier tiles has its response. The result is
therefore defined as the tiles executed one after another, each reading
memory as the earlier tiles left it. This holds for the destination read back
too, chroma neighbours included, so in a serialized job the read back of a
tile sees the pixels that earlier tiles wrote. For example, an unscaled 64x64 rotation
by 90 degrees from a rect at (31, 0) to a rect at (32, 0) of the same surface
runs as four 32x32 tiles, top row first and right tile before left tile within
a row.

On a YUV422 or YUV420_2P destination every tile of a serialized job is
subsampled on its own, as if the tile were the window (see `Destination
packing`_). The left neighbour of a tile's first column is that column itself,
as at the window's left edge, and the rows of a 4:2:0 chroma pair are averaged
within the tile. TS is even and the tile grid starts at multiples of TS, so
every pair and every 2x2 quad lies inside one tile. For example, a 64x32 copy
scaled 2:1 onto the same YUV422 surface one pair to the right runs as 16x16
tiles, and the chroma of the pair at destination x = 16 is filtered from
pixels 16 and 17 only, never from pixel 15.

The tile here is the grid square intersected with the window, and the clips
take no part in it. Pixels of the tile outside every clip are computed and
still serve as chroma neighbours, as in `Destination packing`_. For example,
in a 32x32 tile at x = 32 with a window starting at x = 32 and one clip
starting at x = 36, the pair at x = 36 is filtered from pixels 35, 36 and 37,
although pixel 35 is not written.

Scheduling
==========

Every tile is charged the bytes it moves: its read beats times 32 plus the
destination bytes it writes. The destination part counts only the pixels of
the tile that are written (see `Destination writes`_), times the destination
bytes per pixel, and a YUV420_2P destination adds 2 bytes for every 2x2 quad
written to plane 1. Pixels of the tile outside every enabled clip rect are
computed but not charged. For example, a 32x32 ARGB8888 tile whose two
enabled clip rects cover its left 8 and its right 8 columns is charged 2,048
destination bytes, not 4,096. A real-time queue
(CLASS 1) whose token bucket is not negative wins over best-effort queues. Its
bucket gains TOK_RATE bytes every 256 cycles, up to TOK_DEPTH, and is charged
every tile. A real-time queue whose bucket is negative competes as
best-effort. Within each class, queues with work share by deficit-weighted
round robin in bytes with a quantum of WEIGHT x 1024 bytes, so backlogged
queues of one class get bytes in proportion to their weights. A queue keeps
its deficit while it has no tile to schedule, for example between two of its
jobs. A best-effort queue (CLASS 0) in that state whose ring holds work (TAIL
differs from HEAD, ENABLE is 1 and the queue is not halted) still receives the
quantum at every refill of its class while its deficit is below 256 KB, so the time
the engine takes to start the next job of a queue costs that queue no share.
While such a queue holds a positive deficit and its ring holds a job of which
the engine has not yet dispatched every tile, the refill of the best-effort
class waits for it, and the engine may stay idle meanwhile. A job that only
waits for its write responses and its completion record does not count, so a
queue whose last job is past its final tile holds nothing. The refill waits at
most 1,536 cycles in a row. When a wait reaches that limit the refill goes
ahead, and no queue can hold a refill again until one of its own tiles has been
charged, so a queue whose next job never starts, for example because its
writes never respond, delays the others by 1,536 cycles once. A real-time
queue never holds a refill and the refill of the real-time class never waits.
A queue waiting at a tile fence within a serialized job holds nothing either.
A best-effort queue that is granted keeps the turn while its deficit stays
positive: the next best-effort grant goes to it again whenever it can take a
tile, and otherwise to the next queue in round-robin order. Once the
ring is empty, or the queue is halted or disabled, a deficit of four quanta or
more is cut to four quanta and the queue receives the quantum only while its
deficit is below four quanta, so from the second cycle after the ring empties
it holds less than five quanta. A real-time queue receives no refill while it
has no tile. The engine may switch queues at any tile boundary. A queue that
its byte bucket caps follows the rules of `Cap`_ instead.

A tile waits for the tiles ahead of it in its pipe and on the write path,
whatever their queue, so a queue whose memory answers slowly also delays the
tiles of other queues that follow its own.

Bandwidth regulation
====================

Each queue has a byte bucket that measures its use of memory bandwidth
against the contract in its secure-page block. In mode MARK the bucket only
decides the QoS value on the queue's bursts, and in mode CAP it also holds the
queue back. In mode OFF the bucket is held full and every burst of the queue
carries QOS_IN, so software can give each queue a static priority. With every
queue in mode OFF and QOS_IN 0, ``ARQOS`` and ``AWQOS`` are always 0.

Cycles below are counted from reset: cycle 0 is the first cycle with
``i_rst_n`` high, and ``tick(n) = n mod 256``. ``X(n)`` is the value that
register or signal ``X`` holds during cycle ``n``. A register field written by
an AXI4-Lite write holds its new value from the cycle after the write's B
handshake at the latest.

Bucket
------

The bucket ``B`` of queue ``q`` is a 22-bit signed count of bytes. It is
0x100000 in cycle 0 and follows these rules from cycle to cycle:

* While ``MODE(n)`` is OFF, ``B(n + 1) = BW_DEPTH(n)``. A queue therefore leaves
  mode OFF with a full bucket, and no debt run up while unregulated carries
  into MARK or CAP.
* Otherwise ``B(n + 1) = max(B(n) + A(n) - C(n), -0x100000)``. The floor of
  -0x100000 bytes (1 MB of debt) keeps a long overdraw from wrapping.

The top-up ``A(n)`` is 0 except in the cycle with ``tick(n) = 16 * q + 2``,
where it is ``min(BW_DEPTH(n - 2) - B(n - 2), BW_RATE(n - 1))``. This is the
same 16-cycle slot of the 256-cycle period in which the queue's token bucket
is topped up (see `Scheduling`_). The headroom is taken two cycles before it is
added, so charges in between only lower the bucket and it never passes its
depth. For the same reason ``A(n)`` is 0 when ``MODE(n - 2)`` or ``MODE(n - 1)``
is OFF, because the bucket was refilled to its depth after the headroom was
taken. A bucket above a lowered BW_DEPTH has a negative headroom and is cut to
the new depth, less those charges, at the queue's next top-up.

The charge ``C(n)`` is the sum of the bytes of the queue's events in cycle
``n - 1``, where several events of one queue can fall in one cycle:

* a tile granted to the queue, charged its bytes moved as defined in
  `Scheduling`_ (the same charge the scheduler takes, at dispatch);
* an AR handshake on ARID 0 (descriptor or table burst) for the queue,
  charged ``(ARLEN + 1) * 32``;
* an AW handshake of the queue's completion record, charged 32.

A queue's bucket changes only through its own events and its own registers.

QoS value
---------

The value of queue ``q`` and its capped flag are registered::

    over(n)   = MODE(n - 1) != OFF and B(n - 1) < 0
    V(n)      = QOS_OVER(n - 1) if over(n) else QOS_IN(n - 1)
    capped(n) = MODE(n - 1) == CAP and B(n - 1) < 0

Several queues share each in-order path of the engine: each read stream on
IDs 1 to 5 (a pipe takes its tiles in order), ARID 0, and the write channel
with its shared write entries. A burst with a low value ahead of another
queue's work would make that queue wait on how the interconnect treats a
stranger, so a burst inherits the highest value of the queues whose work is
queued behind it on its path. For each path ``P`` the engine keeps a
registered inherited value::

    I_P(n) = max of V_p(n - 1) over the queues p in S_P(n - 1), or 0 if S_P(n - 1) is empty

and the value of a burst of queue ``q`` on path ``P`` is
``max(V_q(n), I_P(n))``, where ``n`` is the cycle before the burst is first
presented on the port. That is the cycle before AxVALID rises, or the cycle of
the previous handshake when a burst follows another without a gap. The value
is held with the other address fields until the handshake.

The queue sets are these:

* Read stream ``s`` (ARID 1 to 5): ``S_s(n)`` holds every queue with a read
  segment of stream ``s`` and at least one byte that the read DMA accepted
  from the walker in a cycle before ``n`` and whose last burst was not yet
  chosen (in the sense above) in a cycle before ``n``.
* ARID 0: ``S_0(n)`` holds every queue with ``o_id0_wait`` of itb_desc set in
  cycle ``n``, and every queue with a descriptor or table request that the
  read DMA accepted from itb_desc in a cycle before ``n`` and whose burst was
  not yet chosen in a cycle before ``n``. ``o_id0_wait`` is a register. Its bit
  for queue ``q`` is set in cycle ``n`` when one of these held in cycle
  ``n - 1``:

  - A descriptor fetch of ``q`` was due. ENABLE is 1, the queue is not halted,
    the next ring index to fetch differs from TAIL, and the queue either holds
    no job or holds one job that is past FETCH and has not faulted.
  - The fetch engine had started a fetch for ``q`` and had not handed the
    second of its two bursts to the read DMA in a cycle before ``n - 1``.
  - A table load of the oldest job of ``q`` was due. The job is in LOAD, has
    not faulted, loads a CLUT or coefficients, and its load has not started.
  - The load engine was offering a table burst of ``q`` to the fetch engine.

  A queue whose fetch or load goes ahead thus stays in ``S_0`` from the
  second cycle after the work becomes due until its last burst is chosen, with
  no gap where itb_desc hands a burst to the read DMA.
* Write channel: ``S_W(n)`` holds every queue with a data beat that the write
  DMA accepted from the packer in a cycle before ``n``, with at least one
  strobe bit set, and whose burst's AW was not yet chosen in a cycle before
  ``n``. Completion records take part as bursts of their queue but do not add
  to ``S_W``. Beats of an aborted job leave ``S_W`` when the write DMA drops
  them. A beat that arrives once the write DMA has taken the abort is
  dropped on arrival together with the earlier beats of its burst, and a
  buffered burst is dropped when it comes up for its AW.

For example, queue 6 in mode MARK with QOS_IN 8, QOS_OVER 1 and a negative
bucket, sharing pipe 1 with real-time queue 0 at QOS_IN 12: while a segment of
queue 0 waits on ARID 1 behind queue 6's segments, every burst of queue 6 on
ARID 1 carries 12, and once queue 0's segments have all been issued queue 6's
bursts carry 1 again.

Cap
---

While ``capped(n)`` is set the queue takes no new tile grant in either class.
The markers of its jobs are exempt, so an aborted, faulted or finished job
always retires, writes its record where it has one and raises its interrupt.
Tiles already granted finish normally. While capped the queue counts as having
no tile for the rules of its class: it neither holds back nor receives a
refill, the best-effort hold does not wait for it, and it keeps its deficit.
BW_RATE 0 in CAP pauses the queue once its bucket is spent, and ABORT still
ends its job. A capped real-time queue loses its latency bound while it is
capped.

A marker is what the engine sends for a grant in place of a tile. It moves no
bytes and is charged 0. A queue's next grant sends a marker when its job has
no tile left, when the job was aborted or faulted, or when a serialized job
has just dispatched a tile and owes the fence marker that follows it (see
`Overlapping surfaces`_). Fence markers are exempt as well, because a
finished serialized job sends its last fence marker before its end-of-job
marker.

The scheduler takes the cap from the cycle before. Queue ``q`` is held in
cycle ``n`` when ``capped(n)`` is set and its next grant would not send a
marker. The exact rules are these:

* A queue held in cycle ``n`` is not granted in cycle ``n + 1``.
* A queue in mode CAP in cycle ``n`` whose tile charge arrived in cycle
  ``n - 1`` is not granted in cycle ``n + 1`` unless its next grant sends a
  marker. The bucket sees a charge only two cycles after it, so without this
  cycle a second tile could be granted on a bucket the first had emptied.
  Queues in mode OFF or MARK have no such cycle.
* A queue held in cycle ``n`` is left out of the refill decision of cycle
  ``n``, whatever its deficit. It does not count as a queue of its class with
  a tile, it receives no quantum, and the best-effort hold does not wait for
  it. Its deficit therefore does not rise from cycle ``n + 1`` to ``n + 2``.
  Charges of tiles granted before still lower it, and an empty ring or a
  WEIGHT write still cuts a bank of four quanta or more to four quanta, as in
  `Scheduling`_.
* A capped queue whose next grant sends a marker is scheduled as if it were
  not capped, so its marker waits for a positive deficit and for its turn
  like any other grant.
* A real-time queue that sits out the cycle after its charge holds off the
  best-effort class as if that charge were still outstanding.

For example, a best-effort queue in CAP with 3 KB of deficit whose bucket
goes negative after a tile keeps its 3 KB, less that tile's charge if it
arrives later, while the other queues of its class are refilled without it.
When its bucket is topped up above zero it takes its next tile with that
deficit, and it needs no refill first.

Over any window of ``N`` cycles the bytes charged to a capped queue for tiles
stay below ``BW_RATE * N / 256 + BW_DEPTH + T``, where ``T`` is its largest
tile charge. The cap does not hold back the queue's descriptor, table and
record bursts, so their bytes can come on top of this bound.

Concurrent requests
===================

The table lists every place where two requests can meet on one register or
resource, and the outcome.

========================================  ==================================================================
Case                                      Outcome
========================================  ==================================================================
TAIL write in the cycle HEAD advances     Both take effect in either order and no doorbell is lost
TAIL written while jobs run               New jobs are taken after the current ones
WEIGHT or CLASS written while running     Used from the next scheduling decision without cutting a tile. A WEIGHT write that changes the weight cuts a deficit of four quanta or more to four quanta of the new WEIGHT, and a CLASS write keeps the deficit
Ring registers written, ENABLE 1          Ignored with OKAY
Ring registers written, ENABLE 0, BUSY    Accepted, and the running job still writes its record to its own slot
ENABLE cleared while a job runs           The jobs past FETCH finish and no new job starts
STREAM_ID or PROT written mid-job         The job keeps its latched values and the next job to enter LOAD takes the new ones
TOK_RATE, TOK_DEPTH, RD_CAP written       Take effect at once, and a bucket above a lowered depth is cut to it at its next top-up
QOS, BW_RATE, BW_DEPTH written            Take effect at once by the rules of `Bandwidth regulation`_. A burst already presented keeps its QoS value until its handshake. A MODE write to OFF fills the bucket in the next cycle. A lowered WR_CAP cancels no write
Charges and a top-up in one cycle         All apply in that cycle, and no charge is lost
Capped queue with a marker to send        The marker is granted, since markers are exempt from the cap
IRQ_STATUS cleared as hardware sets       The bit stays set
ABORT while IDLE or HALT                  No effect
ABORT while the last job is in RECORD     That job completes normally
ABORT as the last job enters RECORD       Either the job is aborted (syndrome ABORT, no record) or it completes (record, no syndrome), never both. Which one is free
ABORT just after a doorbell to IDLE       The register port performs one access at a time, so the two writes never meet in one cycle. If the new job has entered FETCH when the ABORT acts, it is aborted, and otherwise the ABORT finds the queue IDLE and the job runs. Which one is free
ABORT and RESUME in one write             Judged against the state before the write, so at most one acts
RESUME while not halted                   No effect
Fault of a second queue while halted      Recorded in its own page only
Several queues halting at once            Each is recorded in its own page, one queue per cycle, lowest queue first (see `Faults`_)
Bus error and ABORT on one job            Exactly one syndrome is recorded, that of the first to reach the job. When they come close together, which one is free
Younger job faulting as its queue halts   The halt waits for its bursts, or the queue halts first and the younger job counts as faulting in HALT. Which one is free
AXI-Lite read and write pending           The order is free
Bursts of several queues                  The order of their reads and of their writes on the bus is free, and only the writes of one queue keep their order (one AWID per queue)
Descriptor fetches of several queues      Of the fetches waiting together, those of real-time queues are issued first. The order is otherwise free
Reset                                     Every job and outstanding transaction is abandoned. The engine has one reset domain (see `Reset`_)
========================================  ==================================================================
