=====================
Itabuna-G2D test plan
=====================

We verify the engine at the top level against a transaction-level reference
model written from the Itabuna-G2D external interface document, by people who
do not read the RTL. Where the model and the RTL disagree, that document
decides which one is fixed. Only the hardest units get a bench of their own:
itb_scale, itb_rot, itb_comp, itb_rdma, itb_sched, itb_walk, itb_unpack and
its mask expander, itb_pack and itb_desc.

Environment
===========

The top-level testbench (``dv/tb``) instantiates ``itb_top`` with these
models:

=====================  ===============================================================
Model                  Behaviour
=====================  ===============================================================
AXI memory             Serves both manager ports, reorders across IDs, latency 50 to 400 cycles or fixed 200, a fixed write latency of its own if set, random ready back-pressure, SLVERR or DECERR injected by address range, an address-derived pattern for bytes never written, optional arbitration by QoS and a slow write range (see `Bandwidth regulation`_)
Host models            One per virtual machine, owning its queues' pages and rings. It writes descriptors, rings the doorbell and collects records, faults and interrupts
Hypervisor model       Writes the secure page (stream ID, AxPROT, token bucket, read cap) with secure accesses
Reference model        Computes every job's expected destination bytes bit-exactly from the descriptor and the memory image before the job
Scoreboard             Compares memory after each completion record, including every byte outside the window and the clip, and checks every transaction's ID, AxUSER, AxPROT, burst shape and strobes
=====================  ===============================================================

Assertions in the RTL stay on in every run. Every test runs on fixed seeds and
from random initial state of the flops (Verilator ``--x-initial unique``).
Python with NumPy recomputes composition (within 1 LSB), CSC and scaling
(within 2 LSB) in double precision from dumped jobs, and ffmpeg checks
rotation and flips exactly and YUV conversion within 2 codes.

Tests
=====

================================  =====================================================================  ============================================================================
Feature                           Tests                                                                  Cover points
================================  =====================================================================  ============================================================================
Registers                         Reset values, byte strobes, clamps, W1C, ignored writes, SLVERR,       Every register read and written, every strobe pattern on TAIL and CTRL, access in the first cycle after reset
                                  DECERR, access in the first cycle after reset
Reset                             Reset alone, in mid-traffic on both ports, then an access at once      Reset during FETCH, RUN and DRAIN, with reads and writes outstanding
Fill and copy                     ARGB8888 fill and copy, aligned and unaligned, one pixel to 1280x720   Rect x modulo 8, widths 1, 31, 32, 33, 512 and 513, window cut by the surface
Clipping                          One to four clips, clips removing slices or every tile                 Each clip enable pattern, an empty clip, a zero-byte job
Modes                             All eight modes, with and without scaling                              Each mode with tile widths 1 and 32 and partial edge tiles
Overlap                           Same-surface copies offset by one pixel in eight directions,           Translation in each direction, a serialized job for each tile side TS
                                  with rotation, flips and scaling, several latency seeds
Scaling                           Area and polyphase, 16x and 1/16x, one-pixel and one-line surfaces     Steps at both limits, phases on tile and slice edges and REPEAT with narrow sources
Formats                           Every source and destination format, swizzles, premultiplied flags     Each format as source and destination, sub-byte bit offsets and odd 4:2:0 offsets across a slice
Color                             CSC presets both ways, custom matrix, chroma filters, dither           Each preset, dither on each reduced format and edge replication of chroma
Composition                       The 13 Porter-Duff rules, global and mask alpha, straight output,      Each rule with alpha 0, 255 and between, and each ROP3 source dependence
                                  ROP2, ROP3 with brush origin, fill
Tables                            CLUT and coefficient loads on one and several queues, a fill that      More than 16 loads on a queue and two queues with different tables interleaved
                                  loads a custom destination matrix (``fill_table_load``)
Jobs                              Ring wrap, full ring, fence and waiver, IRQ enable, ENABLE cleared     Each job state seen in STATUS, a waived fence with either job faulting
Faults                            Read and write errors on each stream, descriptor and record faults,    Each syndrome code, abort in each state and resume with ENABLE 0 and 1
                                  every validation code, abort, resume, abort in each cycle around
                                  the record's entry into the write buffer, alone and with a
                                  fence-waived younger job of the queue writing, abort in each cycle
                                  through VALIDATE and LOAD of a job with table loads, and a halt by
                                  abort or VALIDATE around the start of the next descriptor fetch
Isolation                         Stream ID changed mid-job, a fault on one queue while others run       Every transaction's stream ID and AxPROT, no stall of other queues
Performance                       Copy, fill, SRC_OVER, rotation from 4:2:0, 8:4:2:1 shares on long      Each target of the specification, reported with the bytes moved
                                  waived jobs and on fenced jobs of one to six tiles, real-time
                                  latency under 1/16 downscales. In ``make perf`` only, the shares
                                  on 1280x720 jobs of every operation and format
                                  (``perf_fairness_slow``), and the same with the weight-1 ring
                                  holding CLUT8 blends under a mask, whose tiles carry the largest
                                  charges (``perf_fairness_slow_tile``)
================================  =====================================================================  ============================================================================

The unit benches in ``dv/unit`` cover itb_rot (every ordered pair of modes
back to back and the rate of every mode), itb_rdma (burst split, reordering,
reservation and caps against a reordering memory), itb_sched (priority,
token buckets and DWRR shares against a rule model, including rings of jobs of
2 to 6 tiles with gaps of 150 to 450 cycles, a WEIGHT write while banked,
an idle real-time queue beside one in debt, a best-effort queue stalled
with work in its ring, which holds the refill once, and one whose ring holds
only a job past its end-of-job marker, which holds nothing) and itb_walk. The walker
bench runs directed jobs through the walker alone and rebuilds, from every
read segment and unpack row command, the source columns and rows each tile
delivers. It compares them with the clamping, wrapping, area and polyphase
rules of the Sampling and Scaling sections, checks the byte counts of every
format, the 4:2:0 chroma rows taken and their near and far roles, and the
16 KB and 4,096-pixel tile limits. On subsampled destinations it checks the
extra chroma column of every tile, including serialized tiles that a clip
cuts off their grid line. It also raises an abort in each of the first 120
cycles of a rotated job and checks that every context read after the abort
gives the end-of-job marker. The unpack and mask benches decode every
source format and the 4:2:0 chroma rows against their own model of the
Decoding and Chroma subsampling sections, with table copies, invalidation and
resets in mid-traffic. The packer bench packs every destination format into a
byte model of the Destination packing and Dither sections, with jobs side by
side on one surface so a stray byte shows under its neighbour's tag. The desc
bench checks the bytes each table load reads and every beat the table server
sends. It then aborts a job with LOAD_CLUT, LOAD_COEF or both in each cycle
from 4 before to 8 after its entry into LOAD, one run from reset per cycle,
and checks that exactly one ABORT report comes, with no burst of the job
outstanding and no table read once STATUS shows HALT. A last sweep aborts a
job waiting in READY in each cycle from 3 before to 3 after a TAIL write that
lets its queue fetch the next job, and RESUME must then move the queue on to
that job.

Two top-level tests repeat these sweeps at the ports, one run from reset per
cycle with reads answered after a fixed 100 cycles. ``abort_load_sweep``
aborts a job with LOAD_CLUT (seed 1), LOAD_COEF (seed 2) or both (seed 3) in
each cycle from the last beat of its descriptor to 64 cycles later, which
spans VALIDATE, the entry into LOAD and the first table bursts. No read of the
job may be outstanding at the end of the cycle in which the FAULT interrupt
rises, no burst into its table block may follow that cycle, and the fault
registers must give ABORT and the job's index. After RESUME a job that loads
a second block and one that uses it without a load must match the reference
model. ``halt_fetch_sweep`` seed 2 gives the first job of the ring an illegal
format and rings two copies behind it in each cycle from 32 before to 8 after
its halt, so the next descriptor's first burst comes in each cycle from 26
before to 3 after the FAULT interrupt, and for later rings only after RESUME.
Seed 1 holds that fetch behind a real-time table load of another queue and
writes the ABORT in each cycle from 25 to 65 after the first descriptor's last
beat. RESUME is written once STATUS and HEAD have been read in HALT and must
move HEAD past the failed job within 1,000 cycles, and the rest of the ring
must match the model.

Built with the itb_desc of 56ba966~1, before the two fixes, every seed of
``abort_load_sweep`` fails at the ABORT whose response comes 35 cycles after
the descriptor's last beat, 5 cycles before the first table burst of a run
without ABORT, with 8, 13 and 21 table bursts after the interrupt.
``halt_fetch_sweep`` seed 2 fails with STATUS stuck at HALT and HEAD 0 when the
copies are rung 3 cycles before the halt. Seed 1 passes on that RTL, so it
does not reach the race. In its runs a fetch that had not started when the
ABORT acted waited for RESUME, and a job aborted 36 to 55 cycles after its
descriptor halted 124 cycles after it whatever the cycle of the ABORT. We
found no way to hold a job in READY from outside, which is the route of the
desc bench. STATUS went from READY to RUN about 10 cycles later beside a
real-time queue that wins every tile, and showed RUN without any read of the
job when the queue's byte bucket was spent in CAP.

Two more sweeps check that a halt waits for every read burst of its queue
while the engine fetches the next descriptor ahead. Queue 3 has an eight-slot
ring with two 8x2 fills, a 64x16 copy at index 2 and three small jobs behind
it. Queue 9 runs six random jobs beside it, and its host stays off the
register bus until the run is over, so that the swept write can land in any
cycle. The memory answers each read after 20 to 200 cycles, drawn per burst,
without back-pressure, and ``tb_stream_reads`` logs every read burst at the
port by ARID and stream ID with the cycle of its last beat. ``abort_fetch_drain``
(seeds 1 to 3) takes from a run without ABORT the cycles in which the
descriptor of index 3 is fetched in two bursts on ARID 0, and then places the
ABORT's write response in each cycle from 8 before the first of those AR
handshakes to 8 after the last beat, one run from reset per cycle.
``fault_fetch_drain`` (seeds 1 and 2) ends the copy with an error on the last
row of its source rect, and then on the last row of its destination, SLVERR on
seed 1 and DECERR on seed 2. An error on the whole source left up to 300
cycles of the copy to drain after the first error response, longer than any
descriptor fetch. It rings index 3 and the jobs behind it in each
cycle from 64 before to 8 after the first error response of a run that rings
them only after RESUME, and in each cycle from 16 before to 8 after that run's
halt. At least one run of each case must have had a descriptor burst of index
3 outstanding once the copy had its last response.

In every run the FAULT interrupt must rise after the last beat of every read
burst of the queue, and a read of STATUS, IRQ_STATUS or FAULT_SYN that shows
the halt must not have started while such a burst still had its last beat to
come. No read of the queue may leave from the interrupt's first cycle until
RESUME, where after a bus fault only descriptor reads count, because a younger
job may still run while STATUS shows HALT. The fault registers must name the
copy (or index 3 if the copy had its record), RESUME is written at once and
must move HEAD within 1,000 cycles, and index 3 and the rest of both rings
must then match the model.

Built with the itb_desc of b908d73, before the halt waited for the younger
fetch, every seed of ``abort_fetch_drain`` fails. With the ABORT from 5 cycles
before the first descriptor AR to 12 after it (38 after it on seed 3), the
FAULT interrupt rises while the first descriptor burst of index 3 is
outstanding, 16, 55 and up to 145 cycles before its last beat on seeds 2, 1
and 3. With the ABORT 6 cycles before that AR the queue halts 3 cycles after
the ABORT and the fetch of index 3 leaves 1 to 3 cycles after the interrupt.
``fault_fetch_drain`` passes on that RTL, whose halt after a bus fault came
600 to 1,300 cycles after the copy's last response, later than any fetch of
index 3 ended. With the itb_desc of 52380c4 every seed of both tests passes,
and the interrupt after an ABORT in the fetch comes 4 cycles after its last
beat.

Subsampled surfaces, table faults and empty windows
===================================================

The tests below check the rules of the external interface document for A1
sources, the chroma of a YUV destination read back, tables after a failed load,
chroma planes in the overlap rules and the per-tile subsampling of serialized
jobs. Every job is compared with the reference model byte for byte, and every
byte of the destination surface outside the clip is compared with its value
before the job. For a YUV420_2P destination the chroma plane is compared too.

The reference model compares every plane of a read source with every
destination plane, counting whole words (the YUV422 pair word and the byte of
a sub-byte format), and runs a flagged job as a translation or as serialized
tiles as the Overlapping surfaces section sets out. A job that reads back a
YUV422 or YUV420_2P destination is serialized in the same way even when no
source overlaps, and then runs left to right and top down. The model renders
each tile from memory as the earlier tiles left it, so the read back of a tile,
its chroma neighbours included, sees their writes. On a YUV422 or YUV420_2P
destination it packs each serialized tile on its own. Test ``ref_model`` checks
the worked example of that section, where the pair at the first column of a
16-pixel tile is filtered from that column and the next one only.

=====================  ======================================================================================
Test                   Jobs and checks
=====================  ======================================================================================
repeat_yuv_small       YUV422 and YUV420_2P sources of widths and heights 1, 2, 3 and 9 at odd and even rect
                       x and y under REPEAT across destinations up to 600 pixels wide, in every mode,
                       unscaled, 2:1 and 1:2 by area, 2:1 or 1:2 by polyphase, and 2:1 across with 1:2 down.
                       Seed 1 runs at a fixed 200-cycle latency and seed 2 at 50 to 400 cycles
repeat_yuv_wide        YUV422 and YUV420_2P sources 65, 80, 100 and 130 pixels wide and 3, 9 and 40 high at
                       odd and even rect x and y under REPEAT, in modes 0, 1, 2 and 5, unscaled and 2:1 and
                       1:2 by area. The pattern runs for at least three rect widths and three periods across
                       the destination (down it in mode 1), so it wraps inside 32-pixel tiles, and the
                       other modes' jobs of the 100 and 130 wide rects cross the 512-pixel slice edge. Half
                       the jobs have two clips. Seed 1 runs at a fixed 200-cycle latency and seed 2 at 50
                       to 400 cycles
repeat_yuv_1k          YUV420_2P sources 1,025, 1,100 and 1,279 pixels wide and 3 to 8 high at odd and even
                       rect x and y under REPEAT, in modes 0 and 1, unscaled and 2:1 by area, and one
                       mode 0 job at 1:2, across short destinations wider than the rect (tall and narrow
                       in mode 1), so some tile rows wrap from the rect's right edge to its left edge. Then the 1,100-pixel pattern across
                       1,920 destination pixels at an odd and an even rect x, one job at a time, with its
                       bytes read and rate printed. Seed 1 runs at a fixed 200-cycle latency and the
                       other seeds at 50 to 400 cycles
overlap_yuv            Same-surface copies onto YUV422 and YUV420_2P destinations at one-pixel and
                       one-pair offsets, rotated, flipped and scaled 2:1, a copy whose source shares only
                       the destination chroma plane, sources whose plane 0 meets the destination chroma
                       plane or whose chroma plane meets the destination plane 0, and a blend onto the read
                       back. The surfaces sit at fixed addresses with the memory's address pattern, so the
                       printed digest of the results must be the same for seed 1 (fixed latency) and seed
                       2 (random latency)
repeat_narrow_short    A 1-pixel-wide ARGB8888 pattern repeated across 256x64 in mode 0 and rotated by 90
                       degrees, with the rate reported
read_back_yuv          BLEND and ROP onto the read back of YUV422 and YUV420_2P destinations under every CSC
                       preset, with rects inside the surface, past its right and bottom edges, under clips,
                       and across the 512-pixel slice edge
read_back_yuv_unit     BLEND under five Porter-Duff rules and one ROP (S xor D) onto the read back of a
                       YUV422 and then a YUV420_2P window inside one 32x32 tile, in each of the eight modes,
                       with the window starting 0 to 3 pairs into the tile and a clip that cuts its first
                       pair, its last pair or nothing. Before the bytes are judged, the read back leaving
                       the pipe 2 unpack and the pixels entering itb_pack are compared with the model, so a
                       failure names the first stage that differs
yuv420_narrow          YUV420_2P windows 2 to 8 pixels wide at x = 0 and 2 modulo 4, copied, blended over a
                       second source or clipped, and cut that narrow by the surface edge, with an odd x and
                       an odd width rejected (ODD_EDGE). Then serialized jobs on tiles of 8, 4 and 2 pixels
                       (BLEND onto the read back under a 4:1, 8:1 or 12:1 source, some clipped inside a
                       tile) and a 3:1 copy from the destination surface onto itself, at 50 to 400 cycles
                       of latency (review row T6)
tables_fault           LOAD_CLUT, LOAD_COEF and both at once, each with SLVERR on its table read. The queue
                       halts with RD_SLVERR, and after RESUME a job that uses an undefined table must write
                       exactly its destination pixels (values not checked), the kind not asked for still
                       renders with its last clean load, and a job that loads again renders correctly
src_a1                 A1 sources at bit offsets 0 to 7 with strides that are not multiples of 32 bytes,
                       copied, blended as source 1 or source 2 and in a ROP onto ten destination formats,
                       scaled and repeated
zero_area              Destination rects of width 0 and height 0, wholly outside the surface (RGB and YUV422
                       read back), and clips that remove every pixel (also on YUV420_2P). Each completes
                       with a record of 0 bytes and moves WR_BYTES by exactly the 32 record bytes, alone and
                       between other jobs of the same queue (review row R5)
fence_waive_slow       A 1/16 downscale with a fence-waived copy behind it on one queue, beside a real-time
                       queue at a fixed 200-cycle latency. The copy's first write must come before the last
                       write response of the older job, the records must keep ring order, and the
                       real-time job's first surface read must come within 2,500 cycles of its doorbell
                       (review row S6)
=====================  ======================================================================================

Test ``read_back_yuv_translation`` runs a BLEND DST_IN with SRC2_IS_DST onto
the window (14, 10) 40x20 of an 80x48 YUV422 surface with stride 194 and
swizzle 0x63, whose source 1 rect (1, 11) 40x20 lies on the same surface,
with CSC1, CSC2 and CSCD set to BT709_FULL. Source 1 overlaps the window,
but the job reads back a YUV422 destination, so it is no translation and runs
as serialized tiles, right tile first. The left tile's read back then
upsamples the chroma of pixel 31 from the pair that the right tile wrote.
Each seed runs sixteen such jobs on fresh random data, eight at a fixed
60-cycle latency and eight at 50 to 400 cycles, each compared byte for byte
with the reference model. Seeds 1 to 3.

``perf_repeat_narrow`` (``make perf``) repeats ARGB8888 sources 1, 3, 9 and 64
pixels wide across a 1280x720 destination in mode 0 and rotated by 90
degrees, one width per run, at a fixed 200-cycle latency. Every job is checked
against the reference model, and the rate from the doorbell write to the
completion interrupt is printed on a ``PERF`` line. The aim for mode 0 is
2 px/clk at every width, and a rate below it is marked ``MISS``.

Every top-level test and the walker bench also check the 16 KB tile read
bound on every planned tile, through the checker that is bound into the
walker's charge (architecture document, section "Tile read bound"). Ten tests
aim at the bound and one at the short slices of wide jobs:

===========================  ====================================================================================
Test                         Jobs and checks
===========================  ====================================================================================
tile_bound                   Area steps 3.9, 7.5 and 15.99 on both axes from YUV420_2P, YUV422, RGB888 and
                             ARGB8888 at an odd rect x, in modes 0 and 1, alone and as SRC_OVER onto a second
                             ARGB8888 source under an A8 mask. Then 64-pixel ARGB8888 rects starting 16 bytes
                             into a beat repeated in mode 1, alone, as SRC_OVER of two and under an A8 mask.
                             Every job is checked against the reference model, and the worst planned tile is
                             printed on a ``PERF`` line
tile_bound_serial            SRC_OVER of two 64-pixel ARGB8888 REPEAT rects rotated by 90 degrees onto a window
                             of their own surface, so the job is serialized on tiles of half the side TS, checked
                             against the reference model
tile_bound_repeat_split      SRC_OVER of two repeated YUV420_2P rects of 1,025, 1,100 and 1,279 pixels at an odd
                             x in modes 1 and 3, unscaled and 2:1, with and without an A8 mask. The destination
                             is longer than the period, so the tiles on the wrap split their source rows. A clip
                             keeps most jobs to the tiles around the wrap
tile_bound_repeat_wide       The same blends on rects of 128 to 1,024 pixels, also upscaled through polyphase
                             filters and from rects of four rows that wrap every four tile rows
tile_bound_serial_wide       SRC_OVER of two repeated YUV420_2P rects of 520 to 1,100 pixels under an A8 mask
                             onto an ARGB8888 destination that starts in the luma plane of one source, so the job
                             is serialized
tile_bound_serial_steep      The same serialized blend at a step of 15.99, where TS is 1, from 64-pixel
                             ARGB8888 rects and from YUV420_2P rects of 100 and 700 pixels, and one 64-pixel
                             ARGB8888 rect alone rotated by 90 degrees, whose one-pixel tiles take turns on
                             both pipes
tile_bound_serial_steep_yuv  The same jobs onto a YUV420_2P destination, where TS stays at 2, so the tiles that
                             cross the 700-pixel rect's edge split all 33 of their rows
tile_bound_u6                SRC_OVER at a step of 16 of two repeated YUV420_2P rects four rows high at an odd y
                             and x = 2, onto a 256x6 window of their own surface, so the job is serialized with
                             TS = 2 (review row U6). The luma base and stride lie on beats and the chroma base 28
                             bytes into one. A clip keeps the walk to the last 32 window columns, where the
                             127-pixel rect wraps inside a tile. Rects of 127, 98, 112 and 128 pixels, one job
                             each, checked against the reference model at 50 to 400 cycles of latency
tile_bound_six_rows          The jobs of ``tile_bound_u6`` on rects six rows high at an odd y, whose four chroma
                             rows are more than the unpack keeps for a short rect, so a tile takes two of them
                             again after every wrap (review row U8)
tile_bound_poly              SRC_OVER of two ARGB8888 sources at an odd x upscaled through the polyphase filters at
                             a step of 0.99, in modes 0 and 1, and a blend onto the read back, all under an A8
                             mask. Without REPEAT the rotation tiles stay 32x32, so each reads 35 rows of up to
                             39 pixels per source
alternate_420_wide           The 4:2:0 and ARGB8888 queues of ``perf_alternate_420`` on 1280x22 jobs at a fixed
                             200-cycle latency, whose slice columns end in a slice of one row (ARGB8888) and of
                             six rows (4:2:0). The longest write gap while both queues have work must stay below
                             200 cycles (review row R4)
===========================  ====================================================================================

Writes at the column grid
=========================

Slice and tile columns start where a pixel starts a 128-byte line of the
destination (architecture document, section "Walker, slices and tiles"), so a
window that does not start and end on a line has a short column somewhere.
Where that column is only a few pixels wide, each of its slices can wait for
its own reads, and the write port then stands still for a whole read latency
in the middle of a job. The two tests below watch every data beat on W at a
fixed 200-cycle latency for reads and write responses, without back-pressure,
and fail when the data stops for 200 cycles or more while a job is under way.
Completion records are not counted as data. Every job is still compared byte
for byte with the reference model.

======================  ==========================================================================================
Test                    Jobs and checks
======================  ==========================================================================================
queue_switch_unaligned  Two best-effort queues of weight 1, each with four fence-waived copies of a 512x24
                        ARGB8888 surface onto a 512x24 ARGB8888 destination of stride 2,048 bytes, both rings
                        rung together. Seed 1 places every destination 20 bytes into its line and every source
                        on a line, and seeds 2 to 4 draw a 4-byte offset for the destinations and the sources of
                        each queue. A gap counts while both queues have work, that is while each has a job that
                        has issued its first surface read and has data beats still to come. The longest such gap
                        is printed on a ``PERF`` line with the longest one at a change of queue
column_align            Lone 16-row copies from an ARGB8888 source onto destinations whose base lies 0 to 124
                        bytes into a line in 4-byte steps, 512, 513, 1,024, 1,030, 500, 520 and 1,100 pixels
                        wide (514 in place of 513 on YUV destinations), two widths for each offset. Seed 1 runs
                        ARGB8888 and RGB888 destinations, seed 2 RGB565 and A8, and seed 3 YUV422 and YUV420_2P
                        under BT.601 limited range. Each seed then runs same-surface ARGB8888 translations to the
                        right, which walk right to left, 512, 1,024, 520 and 1,030 pixels wide on every fourth
                        offset, shifted by (3, 0) on seed 1, (5, 8) on seed 2 and (2, -8) on seed 3. The gap of a
                        job is taken from its first data beat to its last. A ``NOTE`` line per format and width
                        gives the longest gap, the range of job times and the failing offsets, and a ``PERF`` line
                        per format the worst gap and the mean time from the doorbell to the completion record
======================  ==========================================================================================

Scheduler charge of clipped tiles
=================================

A tile is charged its read beats times 32 and the destination bytes it
writes, so the pixels of a tile that lie outside every enabled clip rect are
not charged (interface specification, section "Scheduling"). Two tests judge
the charge from outside. The QoS checker sees every tile charge, and the
testbench counts each job's surface reads (ARID 1 to 5) and works out the
bytes its clip rects let through from the specification.

==================  ==============================================================================================
Test                Jobs and checks
==================  ==============================================================================================
charge_clip_exact   78 jobs on queues 2, 7, 11 and 15, one at a time per queue. Twelve clip arrangements (none,
                    one rect, two disjoint, overlapping, nested, identical, four rects, rects past the window and
                    surface, empty rects beside a real one, empty rects only, rects disabled, two rects covering
                    the window) on ARGB8888, RGB888, RGB565, A8, YUV422 and YUV420_2P destinations, through copy,
                    fill, SRC_OVER with the destination read back and rotated copy, and six jobs about 1,100
                    pixels wide with rects in three slices. Each job's tile charges must equal its surface read
                    bytes plus its clipped destination bytes, and the sums per queue are printed
charge_clip_share   Two best-effort queues of weight 4, each ring kept holding two 1280x720 ARGB8888 copies of
                    stride 5,120, one queue's copies clipped to two rects, (0, 0)-(160, 720) and (1120, 0)-(1280,
                    720). Reads answer after a fixed 200 cycles without back-pressure. Bytes moved (RD_BYTES plus
                    WR_BYTES) are taken from cycle 10,000 for 300,000 cycles, and each queue must have 50% within
                    5%. Seed 2 clips the other queue
==================  ==============================================================================================

The job behind a running one
============================

While a job runs, the engine fetches and validates the next descriptor of its
queue, and a read error on that fetch ends the fetched job alone. Test
``prefetch_read_error`` checks this on fresh queues with eight-slot rings, the
memory answering reads after a fixed 150 cycles and writes after 30 without
back-pressure (``tb_mem_cfg::fixed_write_latency``). Slot 0 holds a 256x24
ARGB8888 copy with IRQ_DONE, slots 1 and 2 hold 16x4 copies, and one TAIL
write queues all three. Every beat of the second burst of slot 1 (slot +
0x80) answers SLVERR on seed 1 and DECERR on seed 2. The copy must complete
against the reference model, with its record, DONE and HEAD 1, before the
queue halts with the read syndrome, FAULT_INDEX 1 and FAULT_ADDR slot +
0x80. Slots 1 and 2 must write nothing before RESUME, which must move HEAD to
2, and slot 2 must then complete. The error must also come between the end of
the copy's own descriptor read and its last write response, or the round
fails. The case runs alone first and then on other fresh queues beside a
256x32 copy on queue 12, which must complete unharmed:

=====  =====  ===============================================================================
Round  Queue  Case
=====  =====  ===============================================================================
0      3      The case above, alone
1      6      The same beside queue 12
2      8      One 16x4 copy ahead of the others (the copy in slot 1, the failing job in slot
              2), so the running copy holds the job tag of parity 1 and the failing job that
              of parity 0
3      9      Slot 1 holds a fence-waived CLUT8 copy with LOAD_CLUT, and its third CLUT burst
              fails
4      10     Slot 1 holds a fence-waived copy with LOAD_COEF, and its first burst of vertical
              taps fails
=====  =====  ===============================================================================

The specification lets a fence-waived job load its tables at once, but this
engine starts a load only when its job is the oldest of its queue
(architecture document, section "Table store"). Rounds 3 and 4 therefore
check the outcome of a failed load behind a running job, while their error
arrives after the copy's last write response. ``+PREFETCH_ROUND=<n>`` runs
one round alone.

Bandwidth regulation
====================

The memory model answers read data and write responses one burst at a time,
choosing among the IDs whose oldest burst is due. Data of one ID always returns
in request order, so QoS can only change which ID goes next. A test picks the
arbitration with ``tb_mem_cfg::set_qos(mode, threshold)``, or a run with
``+MEM_QOS=none|priority|starve`` and ``+MEM_QOS_THRESHOLD=N``:

========  ================================================================================
Mode      Choice among the IDs whose oldest burst is due
========  ================================================================================
NONE      A random one. This is the default and repeats, cycle for cycle, the runs made
          before the QoS fields existed
PRIORITY  The highest ARQOS or AWQOS, and a random one among equals
STARVE    As PRIORITY, but a burst below the threshold (8 unless set) is not answered
          while the oldest burst of any ID at or above the threshold waits, due or not, so
          a steady stream of high values starves the low ones
========  ================================================================================

``tb_mem_cfg::slow_range(base, bytes, extra)`` adds ``extra`` cycles to the
write response of every burst that starts inside the range, so a test can keep
one queue's write entries busy for WR_CAP. ``no_slow_range()`` removes it.

The QoS checker (``tb_itb_qos_check``, instantiated in the testbench top) runs
in every test. It predicts the ARQOS and AWQOS of every burst from the
Bandwidth regulation section of the external interface document and fails the
test on the first difference, so with every queue in mode OFF at QOS_IN 0 it
expects 0 everywhere. It keeps the byte bucket and the value ``V`` of each
queue cycle by cycle, counting cycles from reset as the specification does,
and the queue sets ``S_P`` of the six read paths and the write channel. It
never looks at the design's own QoS values. It takes only the register values
and events that the specification names, from the ports and from these nets of
itb_top:

================================  ==================================================================
Observed                          Used for
================================  ==================================================================
``qcfg[q]`` in itb_top            QOS_IN, QOS_OVER, MODE, BW_RATE, BW_DEPTH and the ring of queue
                                  ``q``, as the registers hold them in each cycle
``charge_valid``, ``charge``      Tile charge at dispatch
``dreq_valid``, ``dreq_ready``    Descriptor and table requests accepted by the read DMA, one
and ``dreq``                      burst each, which join ``S_0`` until their burst
``id0_wait``                      The rest of ``S_0``, as itb_desc registers it
AR handshake on ARID 0            Descriptor or table charge, ``(ARLEN + 1) * 32``, for the queue
                                  of the oldest request
AW handshake of a record          Record charge of 32 bytes for the queue on AWID. A record is a
                                  one-beat burst to ring base + index * 256 + 224 that no waiting
                                  data beat of the queue explains
``rdseg_valid``, ``rdseg_ready``  Read segments accepted by the read DMA, which join ``S_s`` of
and ``rdseg``                     their stream until the burst that covers their last beat
``wbeat_valid``, ``wbeat_ready``  Data beats with a strobe bit set accepted by the write DMA, which
and ``wbeat``                     join ``S_W`` until the AW that covers them
================================  ==================================================================

A burst on ARID 1 to 5 belongs to the queue of the oldest open segment of its
stream, and a burst on ARID 0 to the queue of the oldest open request. The
checker fails the test if the burst does not start at the next beat of that
segment or request, or if an ID-0 burst does not cover its whole request. A
data burst on the write channel takes the oldest waiting beats of the queue on
AWID, up to the beat that the packer marked as the last of its burst, because
two bursts of a queue can write the same beat address. The checker also asserts that ARQOS and AWQOS stay stable while AxVALID
waits for AxREADY.

The cycle in which the write DMA takes an abort cannot be seen from outside,
so for the beats of an aborted job the checker tests a bound. After an ABORT
write to a queue's CTRL, or an error response on a burst of the queue, its
waiting beats are marked unsure, and so are its later beats of either job
parity up to that parity's next end-of-job marker. The aborted job may not
have sent a beat yet, so a job started just after the abort can fall under the
bound too. An AW of queue ``q`` is then accepted between ``max(V_q, I_W)`` over
the sure beats and ``max(V_q, I_W)`` over all beats, and ``qos_mark_check``
prints the number of bursts checked this way. Unsure beats leave the set when
a later AW of the queue skips them.

For the cap tests the checker adds every charge to ``tb_qos_stats``:
``open_window(cycle)`` clears the per-queue totals ``charged[q]`` (every
charge) and ``tile_charged[q]`` (tiles only, which the cap bounds) and the
largest tile charge ``largest_tile[q]``, and ``cap_bound(q, rate, depth,
cycle)`` gives ``BW_RATE * N / 256 + BW_DEPTH + T`` for the window so far. The
model's bucket of each queue and the number of bursts of each queue at each
value are there too.

======================  ==========================================================================================
Test                    Jobs and checks
======================  ==========================================================================================
qos_mark_check          Queues 0 (real-time), 4, 7 and 12 each run sixteen random jobs, half of them from the
                        mixed generator (scaling, rotation, masks, read back). Each queue starts in MARK or CAP
                        with random QOS_IN (8 to 15 on queue 0, which the others then often inherit) and QOS_OVER,
                        BW_RATE 256 to 2,048 and BW_DEPTH 512 to 4,096, so the buckets cross zero often, and a
                        hypervisor thread rewrites one queue's QOS word, and half the time its rate and depth,
                        every 500 to 4,000 cycles. The memory runs in PRIORITY at 20 to 250 cycles of latency with
                        random back-pressure. Every burst's value is checked, every job against the reference
                        model, and the test fails if fewer than 100 bursts carried a value other than QOS_IN of
                        their queue or fewer than 20 inherited a value above their queue's own. It prints the
                        inherited bursts of each path. Seeds 1 to 4
qos_mark_check_starve   As ``qos_mark_check`` with the memory in STARVE at threshold 8. Seeds 1 and 2
qos_mark_id0            As ``qos_mark_check`` with eight best-effort queues (1, 3, 5, 8, 10, 13, 14 and 15) of
                        24 jobs at most 8 pixels wide and high, so that descriptor fetches and table loads of
                        several queues wait together on ARID 0. BW_RATE is 32 to 256 and a contract is rewritten
                        every 50 to 400 cycles, so values change while a fetch waits. It also fails if no
                        burst on ARID 0 inherited a value above its queue's own. Seeds 1 and 2
qos_cap_fairness        Best-effort queues 1, 6 and 12 (weights 8, 4 and 2) are kept backlogged with mixed jobs at a
                        fixed 200-cycle latency and first run 100,000 cycles alone. Queue 14 (weight 8) then joins in
                        CAP with BW_RATE 128 to 1,024 and BW_DEPTH 4 KB to 64 KB drawn by the seed, and a window of
                        300,000 cycles is measured. The three shares of bytes moved must be within 5 % of 8:4:2.
                        The engine counts as busy when it moves at least 90 % of the bytes per cycle of the three
                        queues alone and never goes 400 cycles without a read request or a written byte. Queue
                        14's tile charges are sampled every 1,024 cycles, and every pair of samples must stay below
                        ``BW_RATE * N / 256 + BW_DEPTH + T``, with ``T`` its largest tile charge in the window.
                        Its RD_BYTES and WR_BYTES over the window, which also count descriptor and record bytes,
                        are printed beside the bound. Seeds 1 to 4
qos_cap_fairness_short  As ``qos_cap_fairness`` with queue 14 on short fenced jobs (one to six tiles) at BW_RATE 256
                        and BW_DEPTH 4 KB, so it is capped between jobs with credit left (review row Q5). Seed 1,
                        and seeds 2 to 4 in ``dv/perf.list``
qos_rt_starve           Real-time queue 0 (QOS_IN 12, mode OFF) beside best-effort queue 11 (QOS_IN 6, mode OFF)
                        under a STARVE memory at threshold 2. Eight single 64x32 copies at random gaps give the
                        worst doorbell to first surface read, and eight 128x32 copies rung together give the job
                        rate. The round is run again after queue 6 (MARK, QOS_IN 8, QOS_OVER 1, BW_RATE 16,
                        BW_DEPTH 4 KB) has overdrawn its bucket with mixed jobs, so its own bursts carry 1 and
                        starve. The first read must stay within 2,500 cycles and the job rate at 80 % or more of
                        the rate without queue 6 (review row Q4), and queue 6 must still be over budget at the end
qos_wr_cap              Queue 3 fills 64x16 rectangles in a range whose write responses come 1,500 cycles late,
                        first at WR_CAP 8, then 28, 3, 1 and 8 again, while queue 9 runs 256x32 copies. Every AW
                        of queue 3 is checked against its cap at that moment, the queue must reach exactly 8 bursts
                        outstanding under WR_CAP 8, and queue 9's write rate is printed beside each cap and alone
qos_rate0_abort         Queue 5 in CAP at BW_RATE 0 and BW_DEPTH 4 KB runs a 512x64 copy beside queue 9's random
                        jobs. Seed 1 waits until the copy has written nothing for 4,000 cycles with the model's
                        bucket below zero and writes ABORT, and seed 2 places a read error in the source, which the
                        copy takes with its bucket below zero. Either way the syndrome, FAULT_INDEX and interrupt
                        must arrive. After RESUME a one-tile fill overdraws a 300-byte bucket and must write its
                        record and raise DONE, and the next job must write nothing for 10,000 cycles (review row
                        Q1). Seeds 1 and 2
qos_overdraw_floor      Queue 7 in MARK at 1 byte per 256 cycles moves 2.5 MB of mixed jobs, so the bucket sits at
                        its floor, where a 22-bit bucket without one would wrap. BW_RATE 16 KB then refills it,
                        and a copy 1,000 cycles later must carry QOS_OVER and one 24,000 cycles later QOS_IN. After
                        2 MB more in mode OFF, a change to CAP at BW_RATE 0 and BW_DEPTH 256 KB must let the queue
                        spend a full bucket and no more than it plus one tile (review row Q3)
qos_regs_midtraffic     Sixty random writes with random strobes to QOS, BW_RATE and BW_DEPTH of queues 2, 7 and 13
                        while they run mixed jobs, including MODE 3, WR_CAP 0 and above 28, and BW_DEPTH above
                        0x100000. Every word must read back the specified value, and every other queue must keep
                        its reset contract
qos_regs_nonsecure      Non-secure reads and writes of the three words of every queue with each non-secure AxPROT
                        must answer SLVERR and change nothing, while queue 4 keeps running at QOS_IN 5
qos_reset_traffic       Queues 0 to 5 in MARK or CAP with low rates, distinct QoS values and WR_CAP 1 to 6 are reset
                        in mid-traffic, twice. An access in the first cycle after reset must take as long as a
                        later one, every queue must read its reset contract, and jobs afterwards must carry QoS 0
======================  ==========================================================================================

Running
=======

``make test`` builds and runs every unit bench and every top-level test listed
in ``dv/tests.list`` and prints one line per test and a count. ``make
test-unit`` and ``make test-top`` run one half, and ``make perf`` runs the
performance tests of ``dv/perf.list``. A test passes when it exits cleanly,
prints ``TEST PASSED`` and no ``TEST FAILED``. A throughput or latency test
fails below the requirements' target it measures. A check that a test names
(a ``CHECK-PASS`` or ``CHECK-FAIL`` line, for example ``first_read``) is also
a result of its own, ``<run>.<check>``, so ``dv/known_failures.list`` can name
one check of a run and leave every other check of that run in force. A named
check that fails does not by itself fail its run. A run still going after 1,800 s
of wall time fails. That limit only catches a hung binary, because the
testbench's cycle watchdog ends a stuck test, and it leaves room for the
longest test (``tile_bound_serial_wide``, 398 CPU seconds alone at 0221a16)
on two shared cores. Failing tests that are known
stay in the suite and are listed with a reason in the README.

The benches are built once, with assertions and with Verilator line and user
coverage, and every run leaves its coverage data under ``build/test``. The
same build therefore serves ``make test``, ``make coverage`` and the mutants.
The top-level tests start with the longest ones (performance, tile bound,
repeated YUV, random and cross-model tests), with the longest of all ahead of
them, so that no long test is left running alone at the end. The NumPy and
ffmpeg checks follow the last test.

Every Verilator build of the unit benches, the top-level testbench and the
mutants goes through ``dv/build.sh``. It writes one C++ file per generated
file and copies into the object folder only the files that changed since the
last build there, so a rebuild compiles just the modules that changed. The
top-level testbench comes to 92 C++ files, and two timed builds from scratch
took 680 and 750 CPU seconds to compile them, against 20 seconds to verilate.

CI (``.ci/run``) starts the tests, the proofs, lint and elab at once. ``make
test`` keeps as many jobs as there are cores, because the top-level build and
tests are the longest chain. The proofs keep half the cores (one on two
cores) at a higher priority than the tests, because their time boxes are
wall-clock, and the scheduler progress proof, the longest, starts first. With
the two at one priority on two cores, that proof got a third of a core and
reached its 1,800 s box.
Its base case, nearly all of its time, is one process. On bitwuzla it took
712 s and 733 CPU seconds alone at 0221a16, and it now runs on yices, which
took 201 to 231 CPU seconds alone and 220 s in the eight-core CI run at
20da7dc.
Lint and elab run at low priority in the gaps. The mutants start when ``make test`` is done and take its objects and
verdicts, with the rows judged by a proof first, because at low priority
beside the tests the M50 proof row reached its 600 s limit on six cores.
``make coverage`` reads the data that ``make test`` left, so no test runs
twice. The log shows each suite's output in a fixed order, its wall and CPU
time and the total. CI aims at half an hour on eight cores and must finish
within 90 minutes on two.

Seeds
-----

Every test keeps its first seed, and a test keeps a later seed only where that
seed adds coverage or has a role of its own. We ran the whole suite at 0221a16
and, from the coverage data of each run, dropped the costliest later seeds
whose every line, branch and cover-point bin is hit by a run that stays. The
27 seeds below went, 2,251 of the 8,364 seconds that the top-level tests took
in that run (three at a time at reduced priority on a loaded machine). These
later seeds stay although they add no coverage:

* the seeds that run a random latency where seed 1 runs a fixed one
  (``repeat_yuv_small``, ``repeat_yuv_wide``, ``repeat_yuv_1k`` and
  ``overlap_yuv`` seed 2),
* seeds that the README gives figures for in Measured results or Known issues
  (``tile_bound_serial_steep_yuv`` seeds 2 and 3, ``abort_record_younger``
  seeds 2 and 3, ``abort_record_race`` seeds 2 and 3, ``repeat_narrow`` seed 2),
* ``overlap`` seeds 2 and 3, the latency seeds of the overlap feature,
* and every seed that took less than 15 seconds.

Two later seeds add coverage and stay, ``random_mix`` seed 4 and
``tile_bound_poly`` seed 2. The seeds named by a mutant row or by
``dv/model/dumped.list`` are all kept. The ``perf_fairness`` and
``perf_fairness_short`` seeds 2 to 4 are in ``dv/perf.list``, so ``make perf``
still runs them.

===========================  ==========  =======
Test                         Seeds cut   Seconds
===========================  ==========  =======
``perf_fairness``            2, 3 and 4      433
``perf_fairness_short``      2, 3 and 4      426
``overlap_dirs``             2 and 3         265
``tile_bound_repeat_split``  2               227
``tile_bound_serial_steep``  2               183
``tile_bound_six_rows``      2               109
``tile_bound_u6``            2                87
``overlap_dirs_fixed``       2                84
``repeat_yuv_1k``            3                57
``repeat_yuv422``            2 and 3          56
``tile_bound``               2                51
``overlap_yuv``              3                42
``dst_formats``              2                42
``read_back_yuv_unit``       2                34
``scale_extremes``           2                31
``dst_yuv``                  2                28
``multi_queue``              2                27
``read_back_yuv``            2                19
``pd_rules``                 2                17
``blend_rules``              2                17
``yuv420_narrow``            2                16
===========================  ==========  =======

Before the cut, the merged data of every run gave 3,213 of 3,469 lines
(95.5%), 5,185 of 5,328 branches and 46 of 46 cover points. The data of the
runs that stay, merged by the steps of ``dv/coverage/run.sh`` over a folder
of only their data files, gives the same
3,213 lines, 5,185 branches and 46 cover points. That is the data of the
same run with the cut seeds left out, not a new run of the cut suite.

The whole ``make test`` took 6,976 CPU seconds in that run. The builds were
not timed apart, and 1,399 CPU seconds had been spent when the top-level build
ended, with some unit benches built and run. Taking about 1,700 for the
builds, the unit benches and the model checks, the top-level tests ran at
about 0.63 CPU seconds per wall second, and the cut saves about 0.63 times
2,251, or 1,420 CPU seconds. Against the 10,546 CPU seconds of CI at
cff5c37 (test 6,940, mutants 2,027, formal 1,487, elab 53, lint 15, coverage
20) that leaves about 9,130. On two cores, the tests, proofs, lint and elab
come to 5,520 + 1,487 + 68 = 7,075 CPU seconds, or 3,540 s with both cores
busy. The mutants and coverage follow with 2,047 CPU seconds, or 1,024 s.
CI should therefore take about 4,564 s (76 minutes) on two idle cores, plus
the tail of the last mutant row. Measured on two cores (``env -i
PATH="$PATH" CI=true taskset -c 0,1 bash .ci/run`` on a clean clone of
f2e7e0b, beside runs on the other six cores), CI took 4,392 s (73 minutes) and
8,634 CPU seconds, with 261 checks passed and none failed. At d70b06e, whose
two-core order is the same, the cut suite gives 3,222 of 3,478 lines (95.5%),
5,203 of 5,346 branches and 46 of 46 cover points, counted with itb_head_fifo
in place of its four hand-written copies.

Coverage
========

``make coverage`` reads the coverage data of the last ``make test`` run when
that run was a full one of the same tree, and otherwise runs ``make test``
first. It merges the data and counts lines and branches of ``rtl/units`` and
``rtl/common``. The exclusions are in
``dv/coverage/exclusions.txt``, each with its reason, and the cover points of
the table above are mapped to cover properties in
``dv/coverage/cover_points.txt``. The check needs 90% of lines and branches
and every cover point hit.

Most cover points are reached by the feature tests. The tests below aim at
the points those tests left. Each one checks its jobs against the reference
model and the rules for records, STATUS, syndromes and HEAD, like every other
top-level test.

=================  ==========================================================================================
Test               Points and checks
=================  ==========================================================================================
cov_reset_fetch    Reset while one queue fetches its descriptor and another queue's copy has writes
                   outstanding, then HEAD, STATUS, CTRL, FAULT_SYN and ``o_irq`` after reset and normal jobs
cov_reset_drain    Reset as a one-tile fill's first write beat lands, so its queue is in DRAIN while another
                   queue's copy has reads and writes outstanding, then the registers after reset and normal
                   jobs
cov_widths         Fill and copy widths 1, 31, 32, 33, 512 and 513, every mode with one-pixel-wide rects,
                   edge tiles one pixel wide and 2:1 scaled one-pixel columns, and a vertical flip in full
                   32x32 tiles (serialized onto its own surface, and upscaled)
cov_regs_writes    Writes to every read-only queue register and every partial strobe pattern on TAIL and
                   CTRL, none of which may change a register
cov_serial_sides   Self-overlapping scaled copies whose largest step gives tile sides 8, 4 and 2 (steps from 3
                   to 16 on either axis, one rotation and one blend onto the read back)
cov_blend_alpha    The 13 Porter-Duff rules with global alpha 0, 255 and one value between, some with an A8
                   mask
cov_status         STATUS read back to back through single jobs, one read placed 0 to 7 cycles after the
                   descriptor's last beat, jobs beside a real-time queue that holds the scheduler, a table
                   load and a read fault. The states must come in lifecycle order, IDLE only after the
                   record, and HALTED and BUSY must match the state
cov_abort_states   ABORT in IDLE and in HALT (no effect, the first fault stays recorded), in FETCH, READY,
                   RUN and DRAIN and 0 to 7 cycles after the descriptor's last beat (halt with ABORT,
                   FAULT_ADDR 0 and the job's index, no write burst later than 16 cycles), and in RECORD
                   (the job completes)
cov_abort_load     ABORT while a job loads its tables (LOAD)
cov_waived_faults  A waived fence with the older job faulting (the younger completes and sets DONE while
                   STATUS shows HALT, HEAD waits at the older job and RESUME moves it past both), with the
                   younger faulting alone, and with both faulting (only the older fault is reported, and
                   the younger runs again after RESUME)
repeat_yuv422      YUV422 sources under REPEAT whose rows wrap inside slices and tiles, with rect x from 0
                   to 7 and widths 1 to 10, so the wrapped pieces start on even and odd pixels, in every
                   mode, unscaled, scaled by 0.5 and 2.0, with polyphase filters and as both sources of
                   a blend
=================  ==========================================================================================

PRIOR_FAULT (0x06) is reserved and never reported, so the syndrome point
covers the fifteen codes that can be reported, and assertion
``a_prior_fault_reserved`` in the cover module fails if 0x06 is ever
reported. The reads of STATUS and the ABORT writes that land in VALIDATE and
READY, which last only a few cycles when nothing else runs, are placed by
cycle after the descriptor's last beat, and READY is held open by a real-time
queue whose bucket never empties.

``make coverage`` in ``bash .ci/run`` at 6c543b8 and at cff5c37 found every
bench and test run and passed. Lines and branches of ``rtl/units`` and
``rtl/common`` reached 95.5% (3,213 of 3,469 lines and 5,185 of 5,328
branches), against the target of 90%, and all 46 cover points were hit at
6c543b8. The run before cov_reset_drain was written missed one point,
reset during DRAIN with reads and writes outstanding.

Formal
======

``make formal`` runs the SymbiYosys proofs in ``dv/formal``: ordering, loss
and count of the FIFOs and the skid buffer, exclusive ownership and release of
the read and write tracker entries, the read arbitration and its reserve for
descriptors, per-tag write counts, grant legality, bank caps and progress of the
scheduler, slot ownership in the rotation buffer, and the byte bucket of
itb_qos (never above the depth it was topped up against nor below its floor,
QoS value and capped flag from its sign, and no charge lost when several land
in one cycle). Each ``.sby`` file states
whether its proof is unbounded or bounded and at what depth. The same
properties are written as concurrent SVA and run in Verilator on random
stimulus.

Mutants
=======

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` to a copy of
the tree and runs the tests named in the row until one fails. The rows are
deliberate test bugs, drawn with ``shuf`` by ``dv/mutants/draw.py``, about
half in control logic. The table holds 54 rows: three draws, the third
taken by file from the walker, table load, polyphase, unpack, pack and
compositor files changed after the second, and M60, which brings back the
fault of a first-draw row whose line had gone before the script killed it. A row of a unit with its own bench runs the bench
first, and the top-level testbench is rebuilt only for a row that the bench
does not kill, from the objects of ``make test`` with the mutated module's
files recompiled. When ``make test`` ran on the same tree, its verdicts stand
for the tree without mutants. ``dv/mutants/mutants.rst`` explains the table and its
results. Tests written for survivors are in ``dv/tb/tb_itb_tests_mut.svh``.
So far that is copy_rate, which runs the 1280x720 ARGB8888 copy of
perf_copy and fails below 3.6 px/clk, because M38 slows the copy without
changing a byte.

Two bench phases were added for survivors. The desc bench drives a second
itb_desc_tables on its own with queues that ask for table loads together,
and every load must go to the first asking queue after the one served last,
real-time queues first. The unpack bench ends by reloading the table store
of a queue while a CLUT8 tile of that queue copies its CLUT. The tile must
copy again before it runs, and the tile after a reload with a new palette
must render with that palette. The walker bench checks the slice rows of
single-source jobs against the load rule of the architecture and runs two
jobs in a row on one queue, which kills M38 and M01 there.

A row whose fault changes no output is proved instead of tested. Its test
column names ``eqy``, ``miter`` or ``sby:<name>``. eqy compares the original
and mutated module with registers matched by name. ``miter`` runs
SymbiYosys on a miter that ``dv/mutants/miter.py`` writes from the module's
registers and ports, which asks that both copies keep every register and
output the same from a common state. ``sby:<name>`` runs a miter written for
one row in ``dv/mutants/proofs``, for a fault whose changed outputs are not
used, and states when the outputs must match and what it assumes of the
callers. M60, M31, M46 and M50 are proved this way. M22 is the one waiver.

Gate-level runs
===============

``make gl UNIT=<unit>`` checks one unit's netlist, the routed one where the
block has been laid out and the synthesized one otherwise. It runs a reset
check from X and then three top-level jobs, and the jobs run even when the
reset check fails.

The reset check (``dv/gl/tb_gl.sv``) runs in Icarus Verilog with the shipped
ASAP7 cell models and the RAM macro models of ``rtl/macros``, so every flop and
every macro output starts at X. The unit's inputs are idle, with every valid
low and every ready high. Reset is held for 8 cycles and then released for 400
idle cycles. The control outputs below must be 0 or 1 from the end of reset
on, the outputs of the second column must be low at the end of reset, and those
of the third column must stay low while idle. On itb_top the check also reads
the reset value of one register and writes and reads back another.

================  =============================================  ==============================  ==============================
Unit              Control outputs                                Low in reset                    Low while idle
================  =============================================  ==============================  ==============================
itb_top           Every valid and ready of the three ports,      Every valid and ready           Every valid of a request or
                  ``o_irq``                                                                      response, ``o_irq``
itb_regs          AXI4-Lite valids and readies, ``o_abort``,     AXI4-Lite valids and readies    AXI4-Lite responses,
                  ``o_resume``, ``o_irq``                                                        ``o_abort``, ``o_resume``,
                                                                                                 ``o_irq``
itb_desc          Every valid and ready, ``o_done``,             Every valid, ``o_done``,        As in reset
                  ``o_aborted``, ``o_qstat``, ``o_unwalked``,    ``o_aborted``, ``o_id0_wait``
                  ``o_id0_wait``
itb_sched         ``o_grant_valid``, ``o_grant_queue``           ``o_grant_valid``               ``o_grant_valid``
itb_qos           ``o_value``, ``o_capped``, with every queue
                  in CAP at rate 64 and depth 4,096
itb_walk          Every valid and ready, ``o_backlog``,          Every valid, ``o_backlog``,     As in reset
                  ``o_eligible``, ``o_fence_wait``               ``o_eligible``,
                                                                 ``o_fence_wait``
itb_rdma          Every valid and ready                          Every valid, ``o_rd_rready``    Every valid
itb_unpack        Every valid and ready, ``o_tile_done``         Every valid, ``o_tile_done``    As in reset
itb_unpack_mask   Every valid and ready, ``o_tile_done``         Every valid, ``o_tile_done``    As in reset
itb_scale         Every valid and ready                          Every valid                     Every valid
itb_rot           Every valid and ready                          ``o_px_valid``                  ``o_px_valid``
itb_comp          Every valid and ready                          ``o_px_valid``                  ``o_px_valid``
itb_pack          Every valid and ready                          Every valid, ``o_px_ready``     As in reset
itb_wdma          Every valid and ready                          Every valid and ready           Every valid
================  =============================================  ==============================  ==============================

A unit inside the engine may raise a ready in reset, because its sender holds
its valid low. Only the engine's own ports must refuse a transfer in reset,
which is why the AXI4 read data ready of itb_rdma and every handshake of
itb_wdma are checked in reset.

The jobs of ``dv/gl/tests.list`` then run on itb_top with the netlist in place
of every instance of the unit (``dv/gl/top.sh``): a 64x16 ARGB8888 copy
(gl_copy), SRC_OVER of two sources through an A8 mask (gl_mask) and one 32x32
tile of a two-plane 4:2:0 source rotated by 90 degrees (gl_rotate_420). Each
job is checked against the reference model from random initial state, with
the assertions of the RTL around the netlist on. The same jobs are in
``dv/tests.list``, so they also run on the RTL in CI. The netlist was
synthesized with the unit's default parameters, and the top level passes it
none. The testbench's ``SID_W`` of 16 is also the units' default, and the one
parameter that differs, the table client of the second scaler, is read only by
an assertion.

Verilator reads the netlist as ``dv/gl/netlist.py`` rewrites it. Every cell
becomes a continuous assignment of its function, taken from the gate
primitives of the shipped model, and every flop becomes a register of its own.
With one module per cell, Verilator took 477 seconds and 2.6 GB for the
testbench around the 126,393 cells of itb_comp, most of it in its inlining
pass (411 of 592 seconds in a run with ``--stats``). The rewritten netlist
took 130 seconds and 1.2 GB. The functions of the 169 combinational cells were
compared with the shipped models over every input combination in Icarus when
the script was written. Latches, clock gates, scan flops and the flop with
asynchronous set and reset have no rewrite, and a netlist that uses one stops
the run. The C++ is compiled at ``-O0``. One netlist file of itb_comp compiled
in 20 seconds at ``-O0`` and in 78 at ``-Os``, and the jobs still run in 1 to
26 seconds.

The top-level jobs run two-state, so an X that escapes reset is caught only by
the reset check. A netlist in the top level takes the testbench's random
initial state like the RTL does, so a netlist that relies on a register the
RTL happens to clear would show up only by chance.

Double-precision and ffmpeg checks
==================================

``make test`` runs each top-level test named in ``dv/model/dumped.list`` at
its first seed in ``dv/tests.list`` with ``+DUMP_DIR``, so that every completed
job leaves its descriptor, the source bytes as the job first read them, the
tables and the destination region before and after the job. After the last
test, ``dv/model/check.sh`` has ``dv/model/check_dumps.py`` judge every dumped
job with the NumPy model (``dv/model/itb_numpy_model.py``) and, where it
applies, with ffmpeg. Run alone (``make test-model``), the script builds the
testbench and runs those tests itself. Test ``model_jobs`` exists for these checks only. It runs
same-surface copies that serialize onto every destination format other than
ARGB8888 (rotated, and 2:1 scaled onto YUV422 and YUV420_2P), a blend onto the
read back beside an overlapping source on RGB565, unscaled YUV422 and
YUV420_2P copies in several modes under each of the six presets, and fills and
ARGB8888 copies onto YUV444, YUV422 and YUV420_2P under each preset. The
other tests of the list, among them ``read_back_yuv``, ``overlap_yuv``,
``cov_serial_sides``, ``src_a1`` and ``src_yuv420_split``, are feature tests
of the plan above.

The CSC and the polyphase taps multiply any error of an upsampled chroma value
or a converted sample, so the ``poly_sweep`` test runs polyphase jobs on both
axes of YUV422 and YUV420_2P sources through every CSC selection at steps 0.5,
0.75, 1.5 and 2.0, each with the windowed sinc and with sharpened taps of DC
gain 1.5 whose largest taps are near 2.0. ``poly_quarter`` takes the corners
of the quarter values of the Scaling section: a horizontal copy, area or
polyphase pass ahead of a vertical polyphase pass, a horizontal polyphase pass
ahead of a vertical copy or area pass, NONE and CUSTOM, the alpha of YUV444,
stripes of 0 and 255 that clamp inside the horizontal pass, and sharpened taps
on ARGB8888. It also runs the worked example of that section through the
reference model. The reference model checks every job of both tests
bit-exactly, and the NumPy model judges them like any other dumped job. The
NumPy model converts with the exact Kr and Kb constants and carries the
converted samples and the horizontal result unrounded, clamped to 0..255 where
the specification clamps. With ``+REF_ONLY`` both tests run their jobs through
the reference model alone and dump its images, so the NumPy model can judge
the reference model without the RTL.

NumPy model
-----------

The model recomputes each job in double precision from the external interface
document. Composition must come within 1 LSB, CSC and scaling within 2 LSB,
and unscaled copies and fills must be exact. It follows the Overlapping
surfaces section in full. Every plane of a read source (the 4:2:0 chroma plane
included, with YUV422 pair words) is compared with every destination plane, a
translation runs from the memory before the job, and every other flagged job
and every job that reads back a YUV422 or YUV420_2P destination runs as tiles
of side TS in the specified order. Each tile is computed from the region as the
earlier tiles left it and then packed into the region in the destination
format, rounded to the stored bytes, so a later tile reads what the model
wrote. A YUV422 or YUV420_2P tile is subsampled on its own, and the check of
the stored chroma repeats the first column of every tile as its left
neighbour. The read back decodes the window as a source rect with the CSC2
selection, so its chroma is upsampled from the pairs and rows of the window
only.

A ROP of operands that the model knows only within 2 LSB (scaled or CSC
operands, and the read back of a YUV destination) is judged against every
result that operands within 2 LSB can give. On ARGB8888 each stored component
must equal one of those results. On other formats it must lie within the range
of the results, which for XOR rules is often most of 0 to 255, so
such jobs are checked only loosely.

ffmpeg
------

ffmpeg (``scale`` and ``transpose`` filters) is the independent implementation
for rotation, flips and YUV conversion. Rotations and flips of ARGB8888 copies
must match exactly. YUV conversion must come within 2 codes. We run it on
unscaled copies of YUV444, YUV422 and YUV420_2P sources in any mode onto
ARGB8888, and on fills and unscaled ARGB8888 copies onto YUV444, YUV422 and
YUV420_2P destinations, whenever the CSC selection is one of the six presets.
Each step runs as its own scale stage, so the rounding falls where the
specification rounds it. Upsampled source chroma is carried unrounded into the
CSC, so the upsampling stages write 16-bit planes, and every subsampling stage
writes 8-bit planes:

=====================  ==================================================================================
Case                   Scale stages (all with ``accurate_rnd``, ``bitexact``, ``full_chroma_int`` and ``full_chroma_inp``)
=====================  ==================================================================================
YUV422 source          ``bilinear`` to yuv444p16le with every chroma position 0, then ``in_color_matrix``
                       and ``in_range`` to bgra
YUV420_2P source       ``bilinear`` to yuv422p16le with ``in_v_chr_pos=128``, ``bilinear`` to yuv444p16le,
                       then the matrix to bgra
YUV444 destination     ``out_color_matrix`` and ``out_range`` to yuv444p
YUV422 destination     The matrix to yuv444p, then ``area`` to yuv422p with every chroma position 0
YUV420_2P destination  The matrix to yuv444p, ``area`` to yuv422p, then ``area`` to yuv420p with
                       ``out_v_chr_pos=128``
=====================  ==================================================================================

The positions say that chroma is co-sited with the even pixel and, for 4:2:0,
centred between its two rows. With these positions swscale's bilinear filter
gives the specified upsampling weights (1/2 and 1/2 across, 3/4 and 1/4 down),
and its area filter gives the specified subsampling (1, 2, 1 across and the
mean of two rows down). On random planes from 2x1 to 64x64 pixels, the stages
above with 8-bit planes throughout and the padding below gave exactly the
results of the formulas in the Chroma subsampling and Destination packing
sections, as they stood when upsampled chroma was still rounded to 8 bits.
With 16-bit upsampling planes the dumped YUV source jobs come within 1 code
(50 of 56 within 0); the random planes were not run again. Three workarounds were
needed, each found on such planes:

* One stage from yuv420p to yuv444p gives chroma up to 1 code below the
  specified separable result. The two stages match it. Between them, and into
  the CSC, the planes are 16 bits wide, because 8-bit planes there round the
  chroma that the specification carries exactly, and the CSC gain then put
  YUV420_2P sources in limited range up to 3 codes away.
* swscale drops a filter tap that falls outside the image and spreads its
  weight over the others, where the specification repeats the edge sample. At
  the left edge of a destination that gives (2 * c0 + c1) / 3 instead of
  (3 * c0 + c1) / 4. We pad every image by edge replication, 2 pixels to the
  left and top and to at least 16 pixels a side, and crop after the
  conversion.
* On images only a few pixels wide or high, swscale placed chroma wrongly by tens
  of codes, and a yuv422p image of odd width takes its chroma samples as
  stretched over the whole width instead of sited on the even pixels. The
  padding above removes the first. For the second we hand ffmpeg the luma from
  the pair of the first pixel to the pair of the last, so the width is even.

The cases below are not checked by ffmpeg, and the NumPy model judges them
alone:

* CSC selection CUSTOM (7), because the scale filter takes only the standard
  matrices, and NONE (0), which converts nothing.
* Colors whose exact conversion falls outside 0 to 255. swscale wraps some of
  them instead of clipping, so only pixels whose exact conversion lies in
  range are judged.
* Scaled YUV sources, because the area filter and the loaded polyphase taps
  are not swscale's filters, and YUV jobs that blend, ROP or read back.
* Serialized jobs onto YUV destinations. Their later tiles read what the
  earlier tiles stored, so the RGB that ffmpeg would convert is not exact, and
  swscale cannot restart the subsampling at every tile.

Results
-------

A check of a dumped job is named after its kind and the job, for example
``model_polyphase:src_poly_s1_j39`` for test src_poly, seed 1, job 39, and
the list of known failures names single jobs this way. Every kind also has a
line of its own with the number of jobs it judged. That line fails when the
kind judged no job, when a YUV format has no job in one direction of the
ffmpeg check, or on a failure that belongs to no job (a missing tool or an
unreadable dump). A known failure that passes gets a PASS line of its own, so
the list shows when it has gone stale.

The counts below come from ``bash dv/model/check.sh``, the script of ``make
test-model``, given the testbench binary of ``make test`` through
``TB_BINARY``. It ran the 45 tests of ``dv/model/dumped.list`` at their first
seed, and every one of them passed against the reference model (1,354 dumped
jobs):

====================  =====  ==================================================================
Kind                  Jobs   Judged by
====================  =====  ==================================================================
fill                  45     NumPy, ARGB8888 fills
copy                  118    NumPy, unscaled ARGB8888 copies
scaling               43     NumPy, area scaling
polyphase             183    NumPy, polyphase filtering
composition           237    NumPy, BLEND
csc                   43     NumPy, YUV sources onto ARGB8888
formats               20     NumPy, other source formats
rop                   37     NumPy, ROP2 and ROP3
repeat                86     NumPy, REPEAT
overlap               86     NumPy, translations and serialized jobs onto ARGB8888
dst_formats           319    NumPy, every other destination format
dst_serialized        56     NumPy, serialized jobs onto other formats and YUV read backs
window                1,354  Bytes written inside the window and clip, none outside
ffmpeg                66     ffmpeg, rotations and flips
yuv_source            36     ffmpeg, YUV444, YUV422 and YUV420_2P sources (9, 13 and 14)
yuv_destination       32     ffmpeg, YUV444, YUV422 and YUV420_2P destinations (10, 10 and 12)
====================  =====  ==================================================================

The jobs of ``src_model_cross`` judge the reference model itself and have
kinds of their own with the suffix ``_reference`` (81 jobs, 20 of them also
through ffmpeg). Every ffmpeg YUV check came within 2 codes, 67 of the 88
within 0 and one at 2 (job 37 of ``dst_yuv``, a YUV420_2P destination under
BT601_FULL). No dumped job fails, so ``dv/known_failures.list`` names none.
With quarter values in the polyphase filter, every job of ``poly_sweep`` on
seeds 1 to 3 comes within 1 LSB of the NumPy model, and ``make test`` dumps
seeds 2 and 3 as well (``dv/model/dumped.list`` lines may name a seed).
Filtering 8-bit samples, as the specification did before, put 7 of those 384
jobs 2.5 to 4 LSB from the NumPy model of that time, which rounded where that
specification rounded, and 133 at exactly 2 LSB from the present, unrounded
one. A horizontal area pass ahead of a vertical polyphase pass now gives
quarter values as well. Through the reference model alone (``+REF_ONLY``) on
seeds 1 to 41 of ``poly_quarter`` and 1 to 3 of ``poly_sweep``, job 3 of
``poly_quarter`` (YUV420_2P, area at 2.0 ahead of polyphase at 0.5 with the
sharpened taps) comes at most 1.39 LSB from the real value, where 8-bit area
results put it 2.33 LSB away on seed 19 and above 2.0 LSB on 11 of the 41
seeds. No job of either test is more than 1.39 LSB from the real value, and
job 37 of ``src_poly`` seed 1 comes 1.57 LSB from it. These distances from the
unrounded value were measured with a short script on the dumps, outside
``check_dumps.py``, which compares with the real value rounded to an integer.
