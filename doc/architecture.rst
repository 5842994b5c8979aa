========================
Itabuna-G2D architecture
========================

Itabuna-G2D is one clock domain built around a tile pipeline. The scheduler
picks a queue for every tile, the walker cuts that queue's current job into
its next tile, and the tile flows through two source pipes, the compositor and
the packer to the write port. Every tile stands alone, so consecutive tiles
can belong to different queues and nothing drains at a queue switch. Each unit
gets a command per tile from the walker and carries the tile's job tag with
its data, so no unit ever looks up another queue's state. What software and
the buses see is specified in the Itabuna-G2D external interface document.
This document explains how we build it.

Dataflow
========

::

                 +-----------+      +-----------+
   AXI4-Lite --->| itb_regs  |<---->| itb_desc  |<---- descriptors, tables (ARID 0)
                 +-----------+      +-----------+
                       |  queue config    |  ready jobs
                 +-----------+      +-----------+  read segments  +-----------+
                 | itb_sched |----->| itb_walk  |---------------->| itb_rdma  |<===> AXI4 read
                 +-----------+grant +-----------+                 +-----------+
                                      | tile commands                  | stream buffers
      +-------------------------------+--------------------------------+
      |                                                                |
      |  pipe 1: itb_unpack --> itb_scale --> itb_rot --+              |
      |  pipe 2: itb_unpack --> itb_scale --> itb_rot --+--> itb_comp --> itb_pack --> itb_wdma ===> AXI4 write
      |  mask:   itb_unpack_mask -----------------------+                                |
      +----------------------------------------------------------------------------------+
                                        retire, write errors back to itb_desc

The walker sends each unit its own command stream in dispatch order: read
segments to itb_rdma, row commands to the two unpacks and the mask expander,
scale and rotate commands to each pipe, and compositor and packer commands.
The pixel streams between units are plain valid/ready channels of 8 pixels
(unpack to scale) or 4 pixels (everything after), with end-of-row and
end-of-tile flags.

Units
=====

================  ============================================================================  =====================================
Unit              Job                                                                           Rate
================  ============================================================================  =====================================
itb_regs          Queue pages, secure page, doorbells, fault registers, byte counters, IRQs     One AXI4-Lite access at a time
itb_desc          Job lifecycle per queue, ring prefetch, validation, table loads, fence        One descriptor fetch in flight per queue
itb_sched         Class priority, token buckets, DWRR in bytes                                  One queue decision per tile
itb_qos           Byte buckets of bandwidth regulation, QoS values, cap flags                   Every charge of every queue each cycle
itb_walk          Walk contexts, slices and tiles, scan order, clips, source mapping, sizing    One tile header per 16 cycles, one row segment per cycle
itb_rdma          Stream buffers with reservation, 96-entry tracker, burst split, caps, errors  One AR per cycle, R always accepted
itb_unpack        Byte and bit extraction, decode, color expansion, CLUT, chroma, CSC           8 pixels per clock (4 for CLUT8)
itb_unpack_mask   A1 and A8 extraction                                                          4 pixels per clock
itb_scale         Horizontal then vertical scaler, area or polyphase per axis                   Area 8 in and 4 out, polyphase 2 out per clock
itb_rot           32x32 tile buffer, or pass-through in slice mode                              4 pixels per clock in and out
itb_comp          Porter-Duff, ROP2 and ROP3 with brush, fill, global and mask alpha            4 pixels per clock
itb_pack          RGB to YUV, chroma downsampling, dither, packing, clip strobes                4 pixels per clock, 256-bit beats
itb_wdma          Write bursts, 32-entry tracker, completion fence, records, write faults       One AW and one W beat per clock
================  ============================================================================  =====================================

Shared types, FIFOs, skid buffers and the RAM wrappers live in ``rtl/common``.
Every RAM is reached through ``itb_ram_1p`` or ``itb_ram_1r1w``, which map
arrays above 4,096 bits onto the ASAP7 fakeram (one port, no write mask) and
fakeregfile (1R1W) macros and smaller ones onto flops. A 1R1W buffer built on
one-port macros uses double width and alternates read and write cycles.

Jobs and the job tag
====================

itb_desc owns the lifecycle of every queue. It fetches the descriptor at HEAD,
validates it without touching any surface, latches the queue's stream ID and
AxPROT as the job enters LOAD, waits for the fence and loads the tables the job
asks for into that queue's slot of the table store. Only then is the job
handed to the walker as one ``itb_job_t``. A real-time queue's fetches go ahead of best-effort ones,
and the next descriptor of a queue is fetched and validated while its current
job runs.

The job tag is the queue number plus one parity bit that toggles for every job
of the queue. Two jobs of one queue can therefore be in flight, the finishing
one and a fence-waived younger one, and every unit keeps them apart by tag.
``o_aborted`` from itb_desc is a level per tag, set from the cycle a job faults
or is aborted until it retires. The walker stops issuing that job's tiles and
itb_wdma drops its write beats, but both still pass the job's end-of-job
marker.

When the fence is waived we do not hold the younger job's writes. Both jobs
write with AWID equal to the queue number, so the interconnect completes the
younger writes after the older ones, and only the younger job's record waits
for the older job's record. If the older job faults, the younger one runs to
completion and is skipped by RESUME. Holding the younger writes instead would
block the shared output path behind one queue.

itb_desc itself holds the per-tag state machine and has seven submodules.
itb_desc_fetch issues descriptor and table bursts, itb_desc_read pulls a slot
out of the descriptor store either for the check or for the job handed to the
walker, itb_desc_check (inside the reader) validates a slot,
itb_desc_decode (also inside the reader) turns a slot into the job, itb_desc_tables loads and serves the
table store, itb_desc_fault takes the first fault of every job and sends the
fault report, and itb_desc_ring holds HEAD, the next index to fetch and which
tag holds the older job of each queue. Fetch requests, load requests and the
class bits are registered, so the queue configuration never reaches a start
decision in the same cycle. This costs one cycle per fetch and per load. The
fault flag of a job reaches the fetch request a cycle after the fault, so the
request register drops a queue's request in any cycle in which a job of that
queue faults or fails its check. No fetch starts once the halt is decided,
and the start path carries no fault or state decode.

A queue halts only when it has nothing left on the bus. Once the older job is
in HALT, the fault report and the halt wait while the younger job is in FETCH,
and while the walker holds a younger job that has faulted or been aborted too,
until that job retires. STATUS shows DRAIN meanwhile. A younger job the walker
never took is dropped at the halt and fetched again after RESUME. For example,
an ABORT that lands just after a younger descriptor's two bursts were accepted
at a 200-cycle read latency holds the halt for about 200 cycles, until the
second burst's last beat. Beats of a fetch are therefore never thrown away,
and RESUME never has a fetch to wait for.

The check computes every rule in the cycle it starts. The overlap flag needs
the first and last byte of every plane, and these come out one product per
cycle through one span unit and one shared multiplier, the destination planes
first. Each read plane is compared with the two kept destination spans as its
addresses pass, so no other address is stored, and a slot takes 21 cycles
to check.

Only one fault syndrome and address per queue is kept. The older job's fault
always overwrites it, and a younger job's fault is written only while the
older job has none, because a younger job's fault is reported only when the
older job retires without one. In every other case the younger job is dropped
or runs again after RESUME.

Tables are tagged by load, not by job. Every table load takes a new 4-bit load
number, and the pipes keep two local banks tagged with queue and load number,
copied from the table store at tile start when the tag differs. Because the
load number wraps after 16 loads, a table reload of a queue also clears the
match-valid bit of that queue's banks in both pipes. A tile that is already
running keeps its bank until it ends.

Table store
===========

The table store in itb_desc_tables holds one slot per queue with the table
block as it sits in memory, one 256-bit word per 32 bytes from 0x000 to 0xA1F:
the CLUT in words 0 to 31, the horizontal taps in 32 to 63, the vertical taps
in 64 to 79 and the CSC block in word 80. A slot is 128 words, so the word
address is the queue number above the block offset and no adder is needed.
The store is one ``itb_ram_1p`` of 2,048 x 256 bits, which maps onto seven
2048x39 fakeram macros. Packing the taps to 10 bits would shrink the data to
about 32 KB, but that still takes the same seven macros, so we keep the
block's own layout and the clients get exactly the bytes software wrote.

A job with LOAD_CLUT or LOAD_COEF loads in LOAD once it is the oldest job of
its queue, so every tile of the previous job has retired and no copy can see
the slot change under it. A fence-waived job with loads therefore waits for
the older job's record. The load engine takes one queue at a time, real-time
queues first, pulses ``o_tinval_valid`` for the queue and takes the next load
number. It then issues the block's bursts into the descriptor fetch, which
interleaves them with descriptor bursts on ARID 0 and again lets real-time
traffic go first.

====================  =================  ======  ======================
Load                  Block bytes        Bursts  Store words
====================  =================  ======  ======================
LOAD_CLUT             0x000 to 0x3FF     8       0 to 31
LOAD_COEF             0x400 to 0xA1F     13      32 to 80
====================  =================  ======  ======================

The last COEF burst is one beat long. Returning beats carry their queue and
word offset in the fetch's FIFO of outstanding bursts and are written
straight into the store, where they always win the port. A read error ends
the job as a read fault with the burst's address, and the job leaves LOAD
for HALT only after every burst of its load has returned. A fault or an abort
stops the load at the next burst boundary. A burst already offered to the
fetch is still issued, because the fetch may have committed to it.

Such a load counts as no load, which needs no extra state. The load number
is taken and ``o_tinval_valid`` pulses when the load starts, so every pipe bank
of the queue is already invalid and no bank can carry the new number yet.
The next job of the queue copies the slot again. A kind the failed job asked
for then holds whatever part of the block arrived, which the specification
leaves undefined, and a kind it did not ask for was never written, so its
copy equals the last clean load.

The load engine and the tags of its bursts find the job through the queue's
oldest tag, which the halt hands to the younger job. A faulted job therefore
also waits in LOAD while its load request is still registered. If that
request starts the engine, the engine sees the fault at once, issues no burst
and stops, and only then does the job halt.

The server gives the five clients one copy each in flight. Copies are
interleaved one word per cycle, round robin over the busy clients, and each
word reaches its client two cycles after the store read with its kind, index
and last flag. A CLUT copy takes 32 cycles when it runs alone and at most 160
when all five clients copy at once. Assertions check the handshake, the
index order of every client's beats and that no load writes a queue's slot
while a copy of that queue runs.

Scheduling
==========

itb_sched sees per queue whether the walker has tiles left (``backlog``),
whether the pipes that the next tile needs have room (``eligible``) and whether
a serialized job waits at a tile fence (``fence_wait``), together with the
class, weight, token bucket and TAIL from the registers and HEAD, the job
state and whether the ring holds a job the walker has not finished
(``unwalked``) from itb_desc. Real-time queues
with a non-negative bucket win by strict priority and share among themselves
by DWRR. Best-effort queues, and real-time queues whose bucket is negative,
share by DWRR. The deficit is in bytes, each round grants WEIGHT x 1 KB, and a
tile's bytes (read beats x 32 plus the destination pixels it writes x
destination bytes per pixel) are charged at dispatch. When no backlogged queue
of a class has a positive deficit, all of them are refilled in the same cycle,
so there is no search loop.

Every grant the walker takes is charged, a fence or end-of-job marker with
zero bytes, and a queue is granted again only after its charge has arrived.
The walker takes a grant only for a queue that is still eligible, so no grant
goes uncharged. A backlogged queue is refilled only when its deficit is spent,
so it never gains more than one quantum while it has tiles. Any larger credit
comes from refills it kept while it had none (see below).

A queue that goes idle keeps its deficit. This matters for a queue with a
stream of jobs, which goes idle between every two of them, from its
end-of-job marker until the walker takes its next job, while that job waits
for the previous job's writes and its descriptor and tables load. It leaves
with credit, because the marker needs a positive deficit like any grant.
Present, that credit would hold back the class refill until the queue had
spent it, but away it holds back nothing, so the refills tend to fall due
exactly while it is gone. Software still sees such a queue as backlogged,
because its ring holds further descriptors. A best-effort queue whose ring
holds work (TAIL differs from HEAD, ENABLE is set and the queue is not halted)
therefore takes every refill of its class while it has no tile. One gap can
span many refills when the queues left are deep in debt, because a 16 KB tile
puts a weight-1 queue sixteen refills behind. With a bank of four quanta,
rings of jobs of 2 to 6 tiles with gaps of 150 to 450 cycles gave the weight-8
queue about a tenth less than its share in the scheduler unit bench.
Forgiving a returning queue's last overdraw instead would give the small
weights more than their share.

A returning queue can hold many quanta, and so can the other queues of a ring
of short jobs. If every queue with credit took one tile per turn, the weights
would stop mattering until the banks ran out, and with short jobs they never
do. The best-effort class therefore keeps the turn on the granted queue while
its deficit is positive, as in the classic form of DRR, and moves on only
once that queue is spent, idle or still waiting for its charge. Every refill
still waits until no backlogged queue of the class is positive, so a bank
delays the other queues by at most its own size. The bank stops at 256 KB, a
ceiling that only a queue stalled with work in its ring reaches, so the
deficit cannot overflow.

Banking alone does not keep the shares when jobs are short. While the weight-8
queue waits for its next job, the other queues take the engine and the bank
of the weight-8 queue grows without being spent, so the ratio is set by how
fast the others spend. With jobs of one to six tiles that gave it about 35 %
of the bytes instead of 53 %. The best-effort refill therefore waits while a
best-effort queue whose next job is on its way to the walker holds a positive
deficit but has no tile, and the engine may stay idle for the rest of that
wait. The wait is
limited to ``HOLD_CYCLES`` (1,536) cycles in a row, because a queue whose
writes never return must not stall the others. When a hold runs out the
refill goes ahead and every queue loses the right to hold until its next
charge, so a stalled queue costs the others one hold. The limit has to cover
a write response, the next descriptor and its first read. On the fenced
short jobs of ``perf_fairness_short``, with the limit raised to 8,000 cycles,
the holds lasted about 960 cycles at the median and 1,750 at the 90th
percentile, because one hold can span the gaps of two queues, and a limit of
1,024 missed the shares on three seeds of four. The hold flag and its count
are registers set a cycle ahead from the waiting queues, so the hold adds no
gate to the path from the deficits to the grant, and a refill only moves by
a cycle. A real-time queue never holds, and the real-time refill never
waits.

A queue holds only for a job that the walker has not finished. itb_desc
keeps a flag per queue (``o_unwalked``) that is set while the ring holds a
descriptor not fetched yet or a job in FETCH to RUN, and clear while the queue
is disabled or halted. The job leaves RUN when its end-of-job marker has been
issued. TAIL against HEAD is not enough here, because HEAD moves only at a
job's record. It would count the last job of a ring as work from its marker
until its writes are answered, and a hold there waits for a tile that cannot
come while the other queues of the class, their deficits spent, get nothing.
That was the 564-cycle write gap of ``perf_alternate_420`` (design review
U10). A queue still holds while its next job is handed over and planned, and
after a doorbell on an empty ring until its first tile.

A queue in mode CAP whose byte bucket is below zero is capped by itb_qos
(``qos_capped``), and the scheduler then treats it as a queue with no tile at
all. It is no candidate, it does not count as a queue of its class with work
when the refill is decided, it takes no quantum and the best-effort hold does
not wait for it, so its deficit stays as it was until the cap lifts. Had it
counted, a capped queue with credit would hold back its class refill for as
long as it stays capped, and one between two jobs would hold back every
refill for up to 1,536 cycles. Markers pass the cap, because a capped job must
still be able to end. itb_walk_ctx registers a bit per queue (``marker``)
beside the eligible bits that is set when the next grant of the queue would
send a fence or end-of-job marker, and a capped queue with that bit set is
scheduled as if it were not capped. The fence marker is exempt too, because a
finished serialized job sends its last fence marker before its end-of-job
marker, and a marker moves no bytes anyway.

Both bits come from flops, and the scheduler uses them only in its pick, so
the grant output gained no gate and a queue is held from the cycle after it
is capped. The bucket sees a tile charge two cycles after the charge pulse,
though, while the scheduler could grant the same queue again in the second
cycle. A queue in mode CAP therefore sits out the cycle after each of its
charges, which keeps it to one tile past an empty bucket. A real-time queue
that sits out that cycle holds off the best-effort class as if its charge
were still outstanding. Queues in mode OFF or MARK are scheduled exactly as
before.

The scheduler compares TAIL with the HEAD of the queue status in a register of
its own, so the bank follows the ring a cycle late. Once the ring is empty, or
the queue is halted or disabled, a bank of four quanta or more is cut to
exactly four quanta, and the queue takes refills only while below four quanta,
so an idle queue with an empty ring holds less than five quanta. A WEIGHT
write that changes the weight cuts the bank the same way in quanta of the new
weight, so lowering the
weight of a banked queue cannot leave it with many of its new quanta. A
real-time queue banks nothing and takes its turns tile by tile. Its idle
credit would come from real-time refills, and once its token bucket ran dry
it would spend that credit as a best-effort queue and hold back the
best-effort refills, past the cap the bucket sets.

A queue at a tile fence is not eligible and does not count in the refill test,
so a serialized job waiting for its own write responses neither holds the
pipes nor stops the other queues of its class from being refilled. It keeps its
deficit, and a refill gives it a quantum only when that deficit is spent, so it
never holds more than one quantum.

A pipe takes a new tile while fewer than two tiles sit between dispatch and
the end of unpack. That is how tiles from two queues are in flight at once:
the next tile's reads are issued while the current tile computes, so a switch
costs nothing.

The count is in tiles, with one exception. A slice with fewer than half the
job's slice rows counts as half a tile once the front end knows its rows, so
a tile behind it is dispatched while the tile ahead of it is still in unpack.
The walker counts in half tiles, two per tile from the grant, and gives one
back at the tile's progress when it is short. It keeps a short flag per tile
in flight and pipe, oldest first, so the unpack's tile-done takes back the
right amount. A pipe then holds at most three tiles, a short slice between
two whole ones, or four when short slices follow each other. A scaler pass can
then take the commands of up to five tiles ahead of the end of their input
(``a_tile_count_range`` in itb_scale_dispatch), where whole tiles alone reach
three. Other tiles keep the count in whole tiles, because the tiles ahead of a
new queue's first tile set its wait (see the real-time latency budget). The
walker also avoids short slices where it can (see the slice rows below).

Walker, slices and tiles
========================

The walker keeps one walk context per queue and resumes any queue at its next
tile. It runs a job in one of these ways, following the slice and tile modes
of the 2D Composition Engine slides (sections "Vslice Mode" and "Tile Mode
(Rotation Modes)"):

=========================================================  ==================================================  ========================
Job                                                        Mode                                                Pipes
=========================================================  ==================================================  ========================
Mode 0 or vertical flip, every source unscaled             Slice: up to 512 pixels wide, up to 8 rows          One pipe per source
Rotations, mirror, a scaled source, self-overlapping row   Tile: 32x32 destination tiles through itb_rot       One pipe per source
A single-source job in tile mode                           Tile, paired                                        Both pipes take turns
Fill                                                       Slice                                               None
Any serialized overlapped job                              Tile, each tile fully buffered in itb_rot           One pipe per source
=========================================================  ==================================================  ========================

For each tile the walker computes the destination rectangle and intersects it
with the window (destination rect and surface) and the bounding box of the
enabled clips. It walks only the grid tiles that meet that intersection, so a
job clipped down to a few tiles does not occupy the walker for the rest. It
maps the rectangle back into each source through the mode and the steps (one
multiply per stage), adds filter support and chroma over-fetch so the tile
stands alone (section "Chroma Expansion" of the slides), clamps to the source
rect and wraps it when REPEAT is set, and sizes the tile. A tile reads at most
16 KB in total and at most 4,096 source pixels per stream, so no tile holds a
pipe for more than about 1,024 unpack cycles. Tile shapes come from a per-job
table indexed by the step exponents and the read load, never from a divide.
The read load is the sum of the bytes per pixel of the streams the job reads.
Rotation tiles are 32 pixels on a side, halved once per step exponent on the
matching axis. The exponent is that of the step rounded up to a power of two
(2 for a step of 3.9, 3 for 7.5), so a tile side never covers more than 32
source pixels plus the filter support. An area-scaled 4:2:0 source that is
the only stream read (read load 2, no REPEAT) halves once less, so its tiles
keep up to 64 source pixels a side. Its 32-byte rows would otherwise cost one
read burst each, and the queue's outstanding-burst cap of 88 at a 200-cycle
latency would then carry only about 2.2 output pixels per clock. Such a tile
still reads at most 4,096 luma pixels, and with its chroma rows stays under
10 KB. An axis whose step lies less than 1/64 below a power of two (1.99 or
15.99, for example) keeps the general rule, because 64 >> e output pixels
would then cover more than 63 source pixels and a fractional start would
spread them over 65, past 4,096 pixels per tile. Polyphase jobs keep the
general rule, because their filter support would take the tile past 4,096
pixels. Slices are 512 pixels wide, and their height follows the load.
Every row of a stream may also start and end inside a beat, which adds up to
62 bytes per stream, so a full-width slice takes the most rows, up to eight,
for which ``rows * (512 * load + 186)`` stays within 16 KB:

=============  ===========  ==============
Read load      Slice rows   Slice width
=============  ===========  ==============
up to 3        8            512
4              7            512
5 or 6         5            512
7              4            512
8 to 10        3            512
11 to 15       2            512
16             1            512
17 to 32       1            256
33 to 64       1            128
65 to 128      1            64
above 128      1            32
=============  ===========  ==============

Subsampled destinations halve the width and round the rows down to an even
count, at least 2.

A destination rect at most 256 pixels wide never fills a slice row, so its
slices take the most rows, up to eight, for which ``rows * (256 * load + 186)``
stays within 16 KB. That gives 8 rows up to load 7, 7 rows at load 8, 6 at 9,
5 from 10 to 12, 4 from 13 to 15 and 3 at 16. Higher loads keep the table
above. itb_walk_intake holds both row counts in one table indexed by the
width class (full or at most 256 pixels) and the load. The reason is the last slice of a job. At 7 rows a 256x64 ARGB8888 copy
ends in a slice of one row (64 = 9 x 7 + 1), about 67 cycles of unpack. A pipe
takes a new tile only behind fewer than two tiles, so when the tile ahead of
that one-row slice left the unpack, the next tile had only those 67 cycles to
cover its 200-cycle read latency. ``perf_alternate_420`` alternates that copy
with a 4:2:0 copy of the same size and saw a write gap of 208 cycles. With 8
rows the copy runs eight full slices, and the gap was 144 cycles. (The
best-effort hold of the scheduler widened that gap to 564 cycles until it
was limited to jobs the walker has not finished, see design review U10.) A job wider
than 256 pixels whose height is not a multiple of its slice rows still ends
each slice column in a short slice. A 1280x22 ARGB8888 copy, for example,
takes slices of 7, 7, 7 and 1 rows, and ``alternate_420_wide`` saw a write gap
of 211 cycles while it took turns with a 4:2:0 queue. Counted as half a tile,
the one-row slice no longer holds back the tile behind it, and the gap is 149
cycles.

For REPEAT jobs the load of a wrapped source depends on its rect width. A rect
of at most 64 pixels (``LOOP_MAX_PX``) is read once per tile row and replayed
by the unpack (see "Pattern repeat" below). Under a 512-pixel slice row it
never reads more than the same source without REPEAT and adds nothing to the
load. A 32-pixel row of a rotation tile can read a whole rect row of 64
pixels, though, so in tile mode such a source counts its bytes per pixel
twice. A wider rect is read in pieces, and every piece can start and end
inside a 32-byte beat. A piece of 65 or more pixels wastes at most 64 bytes,
which is below one byte per pixel, and 4 more bytes per pixel cover the
partial pieces at the row ends, so such a source adds 5. In slices a
YUV420_2P rect wider than 512 pixels adds 7, because every chroma row of a
wrapping row covers the whole rect (see "Pattern repeat"). In rotation tiles
the rows of a YUV420_2P rect wider than 128 pixels (``TILE_SPLIT_PX``) are
split, and each piece reads its own part of every chroma row, so such a rect
adds 7 there as well.

A rotation tile of a REPEAT job halves its source rows and then its source row
length, in turn, once for each doubling of the tile load above 8. The source
rows run down the tile in modes 0, 2, 4 and 5 and across it under the 90 and
270 degree rotations, so a rotated tile gives up width first. Rows come first
because a looped row and the chroma rows of a wrapped 4:2:0 row cost the whole
rect row however short the tile row is. For example, SRC_OVER of two 64-pixel
ARGB8888 rects rotated by 90 degrees has a tile load of 16, so its tiles are
16 pixels wide and 32 high. Each tile reads 16 source rows of at most nine
beats per source, 9,216 bytes, where 32x32 tiles read 18,432. A one-pixel-wide
ARGB8888 pattern counts 4 bytes per pixel like a plain copy and runs slices of
512 pixels and 7 rows, which read 7 beats of the pattern and write 14 KB. In
tile mode it counts 8 and keeps 32x32 tiles.

Slice and tile columns start where a pixel starts a 128-byte line of the
destination, counted from its base, so with a stride that is a multiple of 128
bytes the interior rows of a column are whole write bursts. The grid is
anchored to the line that holds the window's first pixel, or to the end of the
line that holds its last pixel when a translation walks right to left, so the
first column of a job is short by less than one line (31 pixels of ARGB8888).
For example, a 1280-pixel ARGB8888 window whose first pixel lies 0x7EC bytes
into a 4 KB page starts 27 pixels into its line and runs columns of 485, 512
and 283 pixels. A grid fixed by the base alone would put a column edge 5
pixels into that window, and SRC_OVER of two ARGB8888 sources would cut the
5-pixel column into 240 slices of three rows, each bound by the read latency.
An RGB888 pixel starts a line only once every 128 pixels, at the x for which
``base + 3 * x`` is a multiple of 128. Because 3 x 43 = 129, that x is
``-43 * base`` modulo 128, and RGB888 columns start there. Serialized jobs keep
the grid of multiples of their tile side instead (see `Scan order and
overlap`_).

The far end of the window needs a rule of its own, because the anchor only
moves the short column there. A 512-pixel ARGB8888 window whose first pixel
lies 20 bytes into its line would end in a column of 5 pixels, and each of its
slices would wait out the read latency alone. When less than half a column of
the window lies beyond a tile's far grid line, the front end moves that tile's
far edge. If the rest of the window fits in one column, the tile runs to the
window edge. Otherwise the tile stops half a column short of the grid line,
provided that leaves it at least as wide as what lies beyond, and the next
tile takes the last half column together with the rest. The 512-pixel window
above is then one column, and the same window 1,024 pixels wide runs columns
of 507, 256 and 261 pixels, where the plain grid gave 507, 512 and 5. In a
window wider than one column every column is then wider than a quarter column
and wider than half a column less one line (at least 225 ARGB8888 pixels of a
512-pixel slice). The rule applies in both walk directions, and only where
half a column is a whole number of 128-byte lines, so the moved edge is still
a line start. That holds for 512-pixel slices in every format and for the
256-pixel slices of subsampled destinations. Rotation tiles are at most one
line wide and keep the plain grid, as do serialized tiles.

For YUV422 and YUV420_2P destinations tiles and slices start and end at even
coordinates, and every tile that starts right of the destination rect's left
edge carries one extra pixel column on its left. Its packer command then has
an odd ``x0`` and counts that column in its width, while ``addr`` (and
``addr1`` for the chroma plane) still address the first written pixel.
itb_pack uses that column only as the left neighbour of the chroma filter and
never writes it, so it keeps no state from one tile to the next. To leave room
for the column inside the 32-pixel rotation buffer, tiles and slices of these
destinations are half as wide, and the grid phase is rounded to even.
Serialized overlapped jobs are the exception (see `Scan order and overlap`_):
their tiles carry no extra column on a grid line and keep the full tile side.

After a job's last tile the walker always sends an end-of-job marker with no
pixels through itb_comp and itb_pack to itb_wdma. A job whose tiles were all
clipped away therefore still completes, and itb_wdma never needs to know which
tile was last. A zero-area window (destination width or height 0, a rect
wholly outside the surface, or a clip box that misses the window) is found at
intake, so such a job walks no tile at all and sends only the marker. A clip
set whose box meets the window but whose rectangles miss every pixel walks
its tiles, and itb_pack writes no byte of them.

The destination read back (source 2 flagged as the destination) is mapped onto
the window rather than onto the destination rect. Inside the window the two
are the same, but for a YUV422 or YUV420_2P destination whose rect extends
past the surface the rect would let a chroma neighbour come from the pair or
chroma row beyond the surface edge. With the window as the read-back rect the
last pair and the last chroma row of the window are repeated instead, which
is how the specification upsamples a read back (section "Geometry").

Tile read bound
---------------

The 16 KB bound counts the bytes a tile reads as the read DMA fetches them.
Every read segment of the tile is rounded out to whole 32-byte beats, from the
beat that holds its first byte to the beat that holds its last, and the beats
of all its segments are added and multiplied by 32. That covers plane 0 and
the plane 1 chroma rows of both sources, the mask and the destination read
back. A chroma row counts once, in the row that takes it. A looped REPEAT row
counts its whole rect row, and each wrapped piece counts as a segment of its
own. For example, a 32-pixel ARGB8888 row that starts 16 bytes into a beat
reads 5 beats (160 bytes). These are the read beats the scheduler charges for
a tile, and no tile may plan more than 16,384 bytes.

itb_walk_charge already walks every plan's rows as the read segments will, so
in simulation a checker bound into it (``dv/tb/tb_itb_tile_bound.sv``) adds up
the read bytes of each planned tile and stops the run with an error on a tile
above 16,384 bytes. Every top-level test and the walker bench therefore check
the bound on every tile. ``+TILE_STATS`` prints the number of tiles and the
worst one at the end, and ``+TILE_JOBS`` prints the worst tile of every job
when its end-of-job marker passes the charge.

Rotated SRC_OVER of two repeated YUV420_2P rects plans at most 4,736 bytes
in a tile for rects of 1,025 to 1,279 pixels (``tile_bound_repeat_split``)
and 9,152 for rects of 128 to 1,024 pixels, upscaled through the polyphase
filters or wrapping every four rows (``tile_bound_repeat_wide``). Whole
chroma rows planned 16,960 in that test before the rows of rects above 128
pixels were split, and 8,608 and 12,128 were planned while each piece of a
split row and each wrap of a four-row rect took its chroma rows again. Without
REPEAT the tile load does not shrink rotation tiles, and the largest tile is
SRC_OVER of two ARGB8888 sources upscaled through the polyphase filters under
an A8 mask. Each source reads 35 rows of up to 39 pixels, at most six beats
each, and the mask 32 rows of at most two beats, 15,488 bytes at worst. The
test ``tile_bound_poly`` planned up to 14,944 on its two seeds.

Serialized jobs keep square tiles of the side TS that the specification sets
(section "Overlapping surfaces"), so the REPEAT shrink above does not apply to
them. Instead TS is halved for REPEAT. SRC_OVER of two 64-pixel ARGB8888
patterns rotated onto a window of their own surface planned 17,408 bytes in a
32x32 tile. In its 16x16 tiles a wrapping row reads the two pieces it uses
rather than the whole rect row (see "Pattern repeat"), and the job plans at
most 3,584 bytes (``tile_bound_serial``). The wrapped rows of
a YUV420_2P rect wider than 128 pixels are split in serialized tiles as in
rotation tiles (see "Pattern repeat"). Two such sources of 520 to 1,100
pixels, both repeated, planned 17,856 bytes in a 16-row tile while the rows
of rects up to 1,024 pixels took nine whole chroma rows per source, and plan
at most 5,184 with split rows (``tile_bound_serial_wide``).

Above a step of 8 on the largest axis a side of 2 covers up to 33 source rows
of each source, and two looped 64-pixel ARGB8888 rows of nine beats each, or
two wrapped 4:2:0 rows, read more than 16 KB over 33 rows. SRC_OVER of two
64-pixel ARGB8888 patterns at a step of 15.99 planned 17,472 bytes in such a
tile. REPEAT therefore halves TS down to 1 there, and a one-pixel tile covers
at most 17 source rows of each source. The same jobs plan at most 5,632 bytes
(``make test``, ``tile_bound_serial_steep`` seed 1), and 5,952 on seed 2,
which is no longer in the suite.

A YUV422 or YUV420_2P destination keeps TS at 2, because its tiles must hold
whole pairs and 2x2 quads. A row of such a tile spans at most 33 source pixels,
so a wrapping row of a 64-pixel ARGB8888 rect is read as two pieces of at most
7 beats together, and two such sources under an A8 mask plan at most 14,912
bytes. Onto a YUV420_2P destination the blends of these rects in
``tile_bound_serial_steep_yuv`` plan at most 12,608, 12,736 and 12,032 bytes
on seeds 1 to 3, where whole rect rows planned up to 19,072.

Two YUV420_2P rects wider than 128 pixels split all 33 rows of a tile whose
columns cross the rect's right edge. While each piece took its two chroma rows
again, every luma row read six segments, and the blends of two 700-pixel rects
in the same test planned 18,272 to 19,520 bytes in the 3 of 114 tiles that
wrap. The held rows now keep the pairs of both pieces (see "Pattern repeat"),
so each piece reads a chroma row once, and these blends plan 10,080 to
10,208 bytes at worst on seeds 1 to 3 (``+TILE_JOBS``). The worst tiles of
the test, 12,032 to 12,736 bytes, are those of the 64-pixel ARGB8888 blends
above, and the blends of 100-pixel YUV420_2P rects plan 11,040 to 11,328.

Short rects wrap every few rows of such a tile. Two rects of 98 to 128 pixels
and four rows at an odd y, whose chroma rows all stay held, plan at most 7,104
bytes (``tile_bound_u6`` seed 1, the case of design review U6), where
each wrap used to take three chroma rows again. Rects of six rows at an odd y
have four chroma rows, take two of them again after every wrap and plan at
most 13,184 bytes (``tile_bound_six_rows`` seed 1).

The reads of a one-pixel tile wait for the write response of the tile before
it, so such a job takes a read and a write round trip per pixel. The four
jobs of ``tile_bound_serial_steep``, the three blends and one source alone
rotated by 90 degrees, write 534 pixels, and the run takes 455,207 cycles on
seed 1 (``make test``).

Source rows and chroma
----------------------

Each stream of a tile is mapped back into its source as a span of columns
and a span of rows, clamped to the source rect. Every row of the span becomes
one read segment and one unpack row command (``itb_uprow_t``). A segment
starts at the byte that holds its first pixel and covers whole bytes, so for
a sub-byte format the command also carries the bit offset of the first pixel
inside that byte, counted from the most significant bit. For example, MONO2
pixel 13 of a row lies at byte 3 of the row, bit offset 2, and a 10-pixel
segment from there reads 3 bytes. The read buffer delivers whole beats, and
the unpack skips the ``offset`` bytes in front of the segment in its first
beat. Where the span runs past the rect, the unpack replicates the first or
last decoded pixel ``rep_l`` or ``rep_r`` times instead of reading.

For YUV422 the segment reads whole 32-bit pair words. A row that starts on an
odd pixel sets ``odd``, and a row whose last pixel is odd reads one more pair
word for its right chroma neighbour, unless that pair lies past the rect's
last pair. In that case ``c_rep_r`` is set and the unpack repeats the last pair.

For YUV420_2P the luma row ``y`` needs the near chroma row ``n = y >> 1`` and
the far row ``n - 1`` (even ``y``) or ``n + 1`` (odd ``y``). The far row is
clamped to the chroma rows that serve the rect, ``ry >> 1`` to
``(ry + h - 1) >> 1``, and when the clamp lands on ``n`` itself the far row
is the near row. The walker takes chroma rows from plane 1 in the scan order
of the tile and only when the unpack does not already hold them, so without
REPEAT each one is read once per tile (see "Pattern repeat" for wrapped rows).
The unpack row command names the near and far rows by
their age among the held rows (``c_near`` and ``c_far``, 0 for the row taken
last). The plane 1 read segments go out just before the luma segment of the
row that first needs them, on ARID 2 for pipe 1 and ARID 4 for pipe 2. The table shows a tile covering luma rows 5 to 8 of a rect at
``ry = 3`` with ``h = 10``, scanned top down.

==========  ====  ===  ==============  ==========  ========  =======
Luma row    Near  Far  Rows taken      Held rows   c_near    c_far
==========  ====  ===  ==============  ==========  ========  =======
5           2     3    2, 3            2, 3        1         0
6           3     2    none            2, 3        0         1
7           3     4    4               3, 4        1         0
8           4     3    none            3, 4        0         1
==========  ====  ===  ==============  ==========  ========  =======

A rect that starts on an even row, for example ``ry = 2``, gives its first
luma row a far row below the rect's chroma, so that row takes only chroma row
1, and ``c_near`` and ``c_far`` both name it. The unpack holds the two rows
taken last, which is all that a top-down or bottom-up scan needs. A rect of at
most three chroma rows keeps all three instead (see "Pattern repeat"). A
vertical flip scans the rows bottom up, and the rows are taken bottom up as
well. The horizontal span of the chroma segment follows
the luma segment: pair ``xa >> 1`` to pair ``xb >> 1`` for luma pixels ``xa``
to ``xb - 1``, cut at the rect's last pair, with ``c_rep_r`` set when the cut
removed a pair. The exact consumer rule is in the ``itb_uprow_t`` comment of
``itb_pkg``. Because every tile takes its own chroma rows, a chroma pair that
serves pixels on both sides of a slice edge is simply read by both slices,
and the result does not depend on where the job was cut.

Pattern repeat
--------------

With REPEAT the source index wraps across the rect instead of being clamped,
so one tile row can cross the rect's right edge several times. The mapping
pipe finds the wrapped first column and row with a remainder by the rect size,
one dividend bit per stage, and everything after that needs only running
counts, so no divide is needed per row. Polyphase taps and area fragments wrap
like every other index, so a tap left of pixel 0 reads the rect's last column.

A rect of at most 64 pixels whose row wraps inside the tile row is read once
per tile row, as one segment from the rect's left edge to its right edge. Its
unpack row command sets ``loop`` with the first index (``loop.skip``) and the
length of the tile row (``loop.px``), and the unpack replays the decoded rect
row from that index, wrapping at its width. A one-pixel-wide pattern under a
512-pixel slice row is therefore one 4-byte read and 64 unpack cycles instead
of 512 one-beat reads. A wider rect is still cut into several read segments: a
lead piece from the wrapped first index to the rect's edge, then whole rect
rows, then a tail. Every piece gets its own unpack row command with ``more``
set on all but the last, so the unpack joins them into one row. For example, an
80-pixel-wide rect under a tile row of 200 pixels whose first index wraps to
13 is read as pieces of 67, 80 and 53 pixels.

A tile row shorter than a narrow rect can still wrap once, and then the whole
rect row costs more than the two pieces the row uses. Such a row is read as
its lead and tail pieces, like a row of a wider rect, whenever the two pieces
can touch no more beats than the rect row. The mapping pipe counts each piece
at its worst offset in the first beat, ``(bytes + 62) / 32`` beats, and the
rect row at its best, ``(bytes + 31) / 32``, both rounded down, so the pieces
never read more than the replayed row would. For example, a 33-pixel row of a
64-pixel ARGB8888 rect touches at most 7 beats as two pieces, where the rect
row takes 8 or 9. A row that wraps more than once always stays looped, and so
do most rows of one-byte formats: 33 pixels of a 64-pixel A8 rect can touch 4
beats as pieces and 2 or 3 as the rect row.

A looped row and every piece after the lead start at the rect's left edge, so
they take the left edge's bit offset, ``odd`` flag and pair count. The pair
count is cut at the rect's last pair, so the last pair of the rect is
replicated at every wrap and the chroma of a wrapped pattern never comes from
memory past the rect.

The chroma of a 4:2:0 row depends only on its source row, so all pieces of a
wrapped row read the same chroma rows. The mapping pipe moves ``c_addr`` to the
rect's left pair for every stream whose rows wrap inside the tile row. When a
rect of at most 1,024 pixels (``ROW_MAX_PX``) wraps, every chroma row taken
covers the rect's pairs from its left pair to its last pair. The lead piece takes
the chroma rows as any other row does and reads them from pair ``c_skip`` on,
the pair of its first pixel counted from the rect's left pair. The pieces
after it take nothing, read from pair 0, and carry the lead's ``c_near`` and
``c_far``. For example, an 80-pixel rect at ``rx = 3`` whose tile row
starts at index 13 holds 41 pairs per chroma row, and its lead piece sets
``c_skip = 7``. Edge replication then uses only the rect's pairs and rows at
every wrap, at odd and even rect corners alike. The take reads
``c_skip + c_pairs`` pairs, at most 513, which fits the unpack's chroma slots
(see "4:2:0 chroma").

Rows wrap by stepping the row address back across the rect when the last rect
row is passed. For 4:2:0 the luma row after a wrap needs chroma rows at the
other edge of the rect, which are neither held nor next to the newest held row.
The mapping pipe therefore also gives the plane 1 address of the edge row
(``c_edge``, the rect's top chroma row, or its bottom one for a bottom-up
scan), and the chroma tracker takes rows next to that edge row whenever the
rows it needs are not next to the newest one.

A rect of few rows wraps every few tile rows, and with two held rows it would
take most of its chroma rows again after every wrap. A rect of four rows at an
odd y, for example, needs three chroma rows and would take three in every four
luma rows. The walker therefore keeps every chroma row of a rect of at most
three chroma rows (``c_bottom - c_top < 3``) in the unpack's three slots and
takes each of them once per tile. The third row is the oldest, which the
unpack otherwise treats as its free slot, and a row command names it with age
2. For example, a rect at ``ry = 1`` with ``h = 4`` (chroma rows 0 to 2) whose
tile starts at luma row 3 takes rows 1 and 2, and after the wrap to luma row 1
it takes only row 0, next to the edge row. From then on every luma row finds
its rows held. A rect of four or more chroma rows keeps two held rows, because
its scan passes each row before it needs the next one, and takes at most two
rows again after a wrap.

A 4:2:0 rect more than 1,024 pixels wide does not fit a chroma slot. A tile's
source row is at most 1,024 pixels, so such a row wraps at most once and is
read as a lead piece and a tail piece. Its rows are split, and the held rows
keep the pairs of both pieces. The lead takes the chroma rows the unpack
lacks, as any row does, but only its own pairs, from the pair of its first
pixel on. The tail then takes the same rows again for its own pairs, from the
rect's left pair on. Its unpack row command sets ``c_fill``, so the unpack
writes these pairs into the slots the lead's takes just wrote, behind the
lead's pairs from pair ``c_skip`` on, and the tail reads them from there.
``c_skip`` is the lead's pair count plus 8, rounded up to a multiple of 8
(``CHROMA_FILL_ALIGN``), so the fill writes whole bank word pairs and the
lead's last group, which reads one word past the lead's pairs, never reads a
word that the fill writes. All
pieces of a tile start at the same columns, so the rows held for one luma row
serve both pieces of the next. The walker's trackers register the lead's
answer and give it again for the tail, which therefore takes nothing the lead
did not. For example, a 1,100-pixel rect at ``rx = 3`` under a 512-pixel slice
row whose first index is 900 is read as a lead of 200 pixels and a tail of
312. A luma row that lacks two chroma rows takes both with 101 pairs (surface
pairs 451 to 551) before the lead, and again with 157 pairs (pairs 1 to 157)
before the tail, and the tail's pairs are held from pair 112 on.

A split row thus takes each chroma row once per piece, about one chroma row
piece per luma row and piece, like an unsplit row. Only tiles whose rows cross
the rect's right edge pay the extra segments. Such a stream reads at most 3
bytes per source pixel plus the partial beats of six segments per row, within
the 5 extra bytes of load that a wrapped rect wider than 64 pixels counts for
rows of 512 pixels.

Rotation and serialized tiles split the rows of every YUV420_2P rect wider
than 128 pixels (``TILE_SPLIT_PX``), not only those above 1,024. Their source
rows are at most 40 pixels (32 output pixels and the polyphase taps), so a row
wraps at most once, and whole chroma rows would cost such a tile far more than
the pairs its pieces use. A tile of 35 source rows (32 output rows upscaled
through the 4-tap vertical filter) takes up to 19 chroma rows, and a rect of
six rows at an odd y, whose four chroma rows are more than the unpack keeps,
takes four in every six luma rows, up to 24 in a tile. Whole chroma rows of a
512-pixel rect would then cost 24 rows of 17 beats, about 13 KB for one
stream. A split row of up to 40 pixels reads at most five beats of luma, and
a chroma row costs it at most six beats over its two pieces whatever the rect
width. The tile load of 9 for such a rect keeps a one-source rotation tile at
16 output pixels across its source rows and halves a two-source one to 16x16. Rects of 65 to 128 pixels
keep whole chroma rows of at most 6 beats. Slices keep whole rows up to 1,024
pixels, because a slice row of 512 pixels can wrap a narrower rect more than
once, and a slice of at most eight rows takes only about five chroma rows.

Scan order and overlap
----------------------

Scan order follows the 2D Composition Engine slides (section "Scan Order
Determination FlowChart"). VALIDATE compares the byte span of every source
plane with the span of every destination plane, the YUV420_2P chroma plane
counting as a plane of its own, and reports per source (``itb_meets_t``)
whether any of its planes meets, whether a chroma plane takes part (its own
chroma plane meets, or its luma plane meets the destination chroma plane), and
whether a pair that meets has equal base and stride. The walker works out
the walk from these bits at job intake. The walk
position of a queue is the near edge of its next tile on each axis, the left
or top edge when walking forward and the right or bottom edge when walking
back, and the far edge is the next grid line cut by the window.

A translation (one overlapping plane, which is plane 0 and meets no chroma
plane, mode 0, unit steps, no repeat, same base, stride and pixel size as the
destination plane 0) runs its slices or tile columns right to left when the destination lies to the right and its rows bottom up when it
lies below. Reads of one stream return in order and a tile's writes follow its
own reads, so no earlier tile writes what a later tile reads. Rows inside a
slice tile still run top down, so a translation that runs bottom up cuts its
slice tiles to the vertical shift. A shift of one row gives one-row tiles,
which still fill the pipe because a 512-pixel row takes 128 cycles. A shift to
the right within the same rows goes through tile mode, where itb_rot holds the
whole tile before any of it is written.

Every other flagged job is serialized. It runs square tiles on the grid of the
tile side in surface coordinates, a row of tiles at a time, in the translation
directions when an overlapping plane shares base and stride with the
destination plane it meets (source 2 decides when both overlap). A chroma
overlap is never a translation, because one chroma pair holds two pixels and
the translation order only protects whole pixels. Nor is a job that reads back
a YUV422 or YUV420_2P destination, which is flagged even without an
overlapping source. The read back of a column upsamples its chroma from the
pair beside it, and a column walked right to left would find that pair already
rewritten by the column on its right. Every tile is fully buffered in itb_rot,
so a tile is completely read before its first write. After each tile the
walker sends a fence marker through itb_comp and itb_pack to itb_wdma, and the
queue's next step waits until itb_wdma answers that marker, which it does once
every earlier write burst of the tag has its response. The end-of-job marker
waits for the last fence too, so a job never retires with a fence open. The
tile side is 32 for steps up to 1 and halves with each doubling of the largest
step, so the whole source footprint of a tile fits the rotation buffer. REPEAT
halves it once more, because a looped row reads its whole rect row however
short the tile row is. Above a step of 8 that leaves a side of 1, so each tile
is a single destination pixel, except on YUV422 and YUV420_2P destinations.
Those keep a side of 2, because every pair and 2x2 quad must lie inside one
tile. itb_walk_intake shifts 32 right by the step exponent plus the REPEAT
bit and limits the shift to 5, or to 4 on those destinations.

For example, a 64x64 rotation by 90 degrees from (31, 0) to (32, 0) of one
surface walks the tiles at (64, 0), (32, 0), (64, 32) and (32, 32), and each
tile's reads leave only after the previous tile's fence is answered.

On a YUV422 or YUV420_2P destination a serialized tile is subsampled as if it
were the window. Its first column is its own left chroma neighbour, and 4:2:0
row pairs are averaged inside it, so the tile takes no extra column and stays
a full TS x TS square. The extra column would be wrong here in any case,
because the pixel in front of the tile may already have been overwritten by
an earlier tile. The tile side is even and the grid starts at multiples of it,
so every pair and 2x2 quad falls inside one tile. For example, a 64x32 copy
scaled 2:1 onto the same YUV422 surface one pair to the right runs as 16x16
tiles, and the pair at x = 16 is filtered from pixels 16 and 17 only. Tiles
halved to 16 pixels with an extra column, as for the other jobs, would give a
different result for rotated and scaled jobs. Because the tiles stay within
32 pixels, itb_rot needs no change for them.

The clip box never moves these filter edges. When it cuts a serialized tile
off its grid line, for example a clip from x = 36 inside the tile from 32 to
63, the walker starts the tile at 36 and adds the column at 35 as for the
other jobs. That column belongs to the same tile, so it has not been written
yet, and the pair at 36 is filtered from pixels 35 to 37 as the model does.
The tile is then at most TS - 1 pixels wide and still fits itb_rot.

Walker structure
----------------

The walker is a chain of small modules. itb_walk_intake works out the walk
constants of a new job, and itb_walk_ctx keeps them with the job in two
16-entry RAMs. It also holds every queue's walk position, pairing toggle,
fence state and end-of-job state in flops, so eligibility is known for all
queues at once. On a grant, itb_walk_front registers the queue, reads its
context in the next cycle and then works out the tile one step per cycle,
twelve cycles in all. Beside those steps, itb_walk_area counts the tile's
pixels inside the enabled clip rects for the charge. It takes the area of the
union of up to four rects by inclusion and exclusion: the 15 subsets of the
rects are intersected with the window while the last-column rule is applied,
cut by the tile in the step that forms its edges, multiplied out in the next,
and summed in two more, by subset size and then with the signs. The walk
position is registered as it is read and its near pixel is formed a cycle later, because the queue select drives the
multiplexers of every queue's position and leaves no time for a subtraction
behind them. The far grid line and the sums of the last-column rule are formed
in one step and compared in the next. itb_walk_plan turns the tile into unit commands and row
templates, and the mapping pipe maps each stream back into its source
(itb_walk_span finds the clamped or wrapped span, itb_walk_map the address and
byte counts). A stream enters the mapping pipe as one ``itb_walk_feed_t``, which
itb_walk_map hands to itb_walk_span unchanged, so the two port lists cannot
drift apart. The feed is the tile geometry and steps in front of one
``itb_walk_carry_t``, the stream fields that ride down the pipe beside the
span, so itb_walk_span takes the carry whole. itb_walk_emit holds two tile
plans, and three row sequencers (itb_walk_rows) work on them: itb_walk_fetch
issues the read segments, the emitter itself sends the unit commands and
unpack rows, and itb_walk_charge counts the read beats for the scheduler. The emitter writes the scale, rotate,
compositor and packer commands of a tile into the tile command store
(itb_walk_cmds).

The eligible bits are registered, and the scheduler offers a grant only for a
queue whose bit is set in that cycle, because it masks its pick with these
same flops. The grant ready therefore does not look at the queue. It is a flop
of itb_walk_front, set a cycle ahead when the front end will be idle and
itb_walk_emit will have room for a tile plan, so the grant port reaches only
flops in the walker. Assertion ``a_grant_offer_eligible`` in itb_walk_ctx
checks every offer against the eligible bits. Being a cycle late only delays a
grant, because only the front end's own context read and progress make a queue
ineligible, and both lie at least five cycles before its next grant. Whether a
granted queue gets a tile or its end-of-job marker is decided at the context
read from the abort level of that cycle, so an abort that rises in the cycle
before the grant or in the grant's own cycle still gives the marker. An abort
that rises after the context read lets that one tile go out, and itb_wdma
drops its writes like those of any tile in flight. The walker bench (``make
test-unit``) raises an abort in each of the first 120 cycles of a rotated job,
which places it one cycle before a grant of the job's queue three times and in
the grant's own cycle four times at seed 1, and checks that every context read
after the abort gives the marker (assertion ``a_abort_at_read`` in
itb_walk_ctx).

The chroma tracker (itb_walk_chroma) decides which plane 1 rows a 4:2:0 luma
row takes, and to meet 600 MHz it works on registered rows. It registers each
row beside its caller's own row register, together with what follows from the
row alone: the near and far chroma rows in scan order, their neighbours one
row up and down, and their order against the tile's near row and the edge row.
It works these out for both source slots at once, each from its own current
row in the row sequencer, and the slot of the row being registered picks one
of the two at the end. The far row is the near row or one next to it, so every
neighbour is the near row plus a constant from -2 to 2, and every order
follows from one subtraction (the near row minus the reference row) and a
small offset. No compare therefore waits for an increment or a slot select.
In the next cycle the take then only compares these with the rows the unpack
holds and picks the addresses. The compares with a third held row are made
only for a rect of at most three chroma rows, which the tracker marks at tile
load, and the tail of a split row takes the answer registered for its lead
without a compare. A read segment passes a one-segment register,
where a luma row of a two-plane source spends one extra cycle to get its
chroma rows, and an unpack row passes a register on its way into its queue.
The fetch tracker works out the addresses one stride above and below a held
row in the cycle after that row is set, which is safe because it is never
asked about one slot in two consecutive cycles. The charge adds up its rows
through a short pipe, which delays only the release of the plan.

The tile command store replaces the six two-deep command FIFOs of the
emitter, which took about 15,600 cells of flops and muxes. A tile's commands
(1,279 bits) are written as one word of a four-word ``itb_ram_1p``, which maps
onto five fakeram7_64x256 macros. Each of the six consumers (two scalers, two
rotation buffers, itb_comp and itb_pack) keeps its own read pointer and skips
the tiles it takes no part in, so a marker costs the scalers nothing. One read
per cycle is granted to a consumer whose output register is empty, the
scalers first because they need their command first. A tile therefore costs
one write and at most six reads of the one port, well inside the sixteen
cycles of a tile header. The first command reaches its unit three cycles
after the push instead of one, which the units hide because their pixels
arrive later still. The store holds four tiles against two before. The
unpack row FIFOs stay in flops, because they move one row per cycle on each
of three slots and each holds only two rows of 220 bits. The emitter is not split per pipe. Most
of its own logic holds the two plan entries, which all three row sequencers
read, so a split per pipe would copy them rather than divide them.

Read path
=========

itb_rdma owns the read buffers. Each source pipe has a fixed 16 KB ring for
plane 0 and a fixed 8 KB ring for plane 1, the mask has 4 KB, and descriptor
and table data go straight to itb_desc. A switch between one-plane and
two-plane tiles therefore needs no drain. A burst is issued only after its
bytes are reserved in the ring it lands in, so RREADY stays high. The unpack
frees space as it pops beats.

The plane 1 ring is sized for the chroma of a 4:2:0 tile at 2:1 down, which
is up to 33 rows of three beats (99 beats, about 3 KB). 8 KB holds about 2.6
such tiles, so the two tiles per pipe that the walker lets run ahead always
fit, where 4 KB held only about 1.3. In ``perf_rotate_420`` the plane 1 rings
peak at 87 beats, because the queue's cap on outstanding bursts, not ring
room, bounds how far the reads run ahead. The ring is built like the plane 0
ring, from 1R1W register-file macros behind itb_ram_1r1w, because it is
written and read in the same cycle.

Each stream has its own segment queue (eight entries for the pipe streams,
four for the mask). The walker's segments enter through a two-entry skid
buffer whose ready depends only on its own fill, and the segment at its head
goes to its stream's queue in the next cycle whenever that queue has room, so
a segment per cycle passes without a bubble. A stream whose ring is full
therefore stops only its own segments until its queue is full. The walker
still sends all segments in dispatch order, so from then on a segment of that
stream waits at the head of the skid buffer and holds back the segments
behind it.
In ``perf_rotate_420`` this happens only to the plane 0 streams, whose bursts
wait for the queue's cap, which the other streams of the queue would wait for
as well.

In simulation, ``+RDMA_STATS`` prints each stream's ring occupancy, segment
and burst waits and beats in flight, the intake waits per stream, the tracker
entries in use and the beat waits of every unpack fetch at the end of a test.

The read ID is the stream number, and data of one ID returns in order, so each
ring fills in order and the tracker is a set of per-stream FIFOs over 96
shared entries. Each entry keeps the queue, the job tag of a surface burst
and the burst address for error capture. Four entries are reserved for ID 0
and each queue is capped at its RD_CAP (88 by default), so other queues always
keep some entries.

An SLVERR or DECERR on a surface burst (IDs 1 to 5) marks the burst. The first
error of a job goes to itb_desc, which records the fault and raises
``o_aborted`` for the tag. The errored data and the rest of the job's tiles in
flight still flow through the pipes, so every buffer stays in step, and
itb_wdma drops all of that job's writes.

The tracker reports no error on ID 0, because an ID 0 entry names only its
queue. itb_desc takes a descriptor or table error from the beat itself and
charges it to the job in the fetch's FIFO of outstanding bursts. For a
descriptor fetched ahead, that job is not the one the walker runs, so the
running job completes and the queue halts at the prefetched index.

Byte buckets
------------

itb_qos keeps the 16 byte buckets of bandwidth regulation as 22-bit signed
registers. A cycle's charges are registered first, per queue: the tile charge
from the walker in one register, and the sum of the descriptor and record
charges in a 9-bit register of its own. The descriptor and record charges are
pulses in the cycle of their AR or AW handshake, so they arrive late, after
ARREADY or AWREADY from the SoC has passed through itb_rdma or itb_wdma, and
we keep their adder short. The bucket update in the next cycle subtracts both
registers and adds the top-up in one four-input add. The floor test then
needs only the top three bits of the 23-bit result, because the result always
lies between -2**22 and 2**21.

The top-up runs in the queue's 16-cycle slot of the 256-cycle period in three
steps, one per cycle: the headroom (BW_DEPTH less the bucket), the clamp to
BW_RATE and the add. There is one top-up pipeline for all queues. Charges
that land between the headroom step and the add only lower the bucket, so the
bucket never passes the depth it was topped up against. A queue in mode OFF
has its bucket loaded with BW_DEPTH every cycle, and a mode of OFF in the
headroom or clamp step zeroes the top-up, because the bucket was refilled
after its headroom was taken. Without that a queue leaving OFF just before its
slot would start a full rate above its depth.

The capped flag and the QoS value are registered from the bucket's sign bit
and the queue's fields, so itb_sched, itb_rdma, itb_wdma and itb_desc see
them straight from flops. ``dv/formal/itb_qos.sby`` proves the bucket of one
watched queue against a model of the specification's rules (see the test
plan).

QoS on the read port
--------------------

A burst takes its ARQOS as it enters the AR output register, which is the
cycle before it is first presented. The value is the higher of its queue's
value from itb_qos and the inherited value of its read ID, and it waits in a
flop of its own beside the other address fields, so ``o_rd_arqos`` leaves
straight from that flop. The AR skid buffer is written out in itb_rdma rather
than taken from itb_skid for this reason: a burst granted while the output
register is stalled waits in the skid entry and takes its value only when it
moves up.

For each read ID and queue, itb_rdma counts the segments (for ID 0 the
requests from itb_desc) it has taken and whose last burst has not yet entered
the output register. The splitter marks the last burst of each segment for
this. A count can reach 13: two segments in the intake skid, eight in the
segment queue, one in the splitter, the offered burst and the skid entry.
Assertions check that no count overflows or underflows. A queue with a nonzero
count waits on that ID, and for ID 0 so does every queue that itb_desc flags
on ``o_id0_wait`` (a fetch or table load still to hand a burst over). Each
cycle the highest value among the waiting queues of an ID is registered as its
inherited value. The maximum is formed level by level (is any waiting queue at
or above level v) and then encoded, which fits in one stage.

Each ID 0 handshake also sends itb_qos the burst's bytes (``o_desc_charge``)
in the same cycle, so that pulse follows ARREADY through one gate. itb_qos
takes it into its charge sums, and the constraints give the feed-through its
own 200 ps.

Pixel pipes
===========

Inside the pipes every pixel is ARGB with 8 bits per component. itb_unpack
extracts pixels from unaligned and sub-byte positions, decodes the format and
swizzle, expands mono through the brush colors, looks up the CLUT, upsamples
chroma from 4:2:0 to 4:2:2 to 4:4:4 and applies the 3x3 CSC with its offsets.
From the CSC to the vertical polyphase filter a pixel also carries quarter
values (2 fraction bits), which only the polyphase filter uses.

Source unpack
-------------

An unpack works on groups of eight pixels (four for CLUT8) and turns one group
into ARGB every clock. Row commands queue in 32 entries of a 1R1W RAM
(itb_unpack_rowq), which reads three rows ahead into flops, so the head row
is always in a register and a row can be admitted every clock. At its head, a
row is admitted once its tile's table is in a local bank and, for 4:2:0, once
the chroma rows it takes are written. The admitted row goes to the fetch and
to a small FIFO that the replication window reads later. From the fetch output
to the window input every stage moves on one enable, which is simply "the
window can take a group". Solid rows skip the fetch and are produced by the
window alone.

=================  ===============================================================
Stage              Work
=================  ===============================================================
Fetch              Beats in a four-slot queue, byte pointer and bit shift, one group of bytes
Decode 1           Lane extraction, widening, swizzle, YUV422 chroma average, CLUT read
Decode 2           CLUT entry select, mono weight times ``fg - bg``
Decode 3, 4        Mono sum with ``bg * 255``, then div255
4:2:0 chroma       Rows read beside decode 1, vertical step, horizontal step, merged at decode 3
CSC 1 to 6         Matrix choice, lane copy and ``M * P`` in halves, nine products, two sums, output offset, clamp and quarter offsets
Gather             Two CLUT8 groups of four become one group of eight
Window             ``rep_l`` and ``rep_r`` replication, groups of eight per row segment
Loop               Looped REPEAT rows stored and replayed, other rows passed through
Join               Segments of a REPEAT row packed into full groups
=================  ===============================================================

The fetch keeps a byte pointer into the first two beat slots. Every group
reads the bytes from the pointer on, shifted left by the row's bit offset for
sub-byte formats, and the pointer then advances by the bytes of one group (32
for ARGB8888, 24 for RGB888, 16 for the 16-bit formats and YUV422, 8 for the
byte formats, 4 for CLUT8 and MONO4, 2 for MONO2 and 1 for MONO1 and A1). The
bit offset therefore stays the same for the whole row. A group pops the first
slot when the pointer crosses into the second, and the last group of a row
pops whatever is left of the row, so each row uses exactly the beats its read
segment brought. A group needs the second slot only when its bytes reach into
it, one byte more for a bit offset and one pair word more for YUV422.

The fetch and the window are built the same way around two small modules.
itb_unpack_slots is the four-slot beat queue, which keeps the oldest beat in
slot 0 and pops up to two beats per clock. itb_unpack_rows holds a next and an
active row, so the setup of the next row is ready on the cycle the last group
of the active row leaves and rows follow each other without a gap.

The loop stage (itb_unpack_loop) sits between the window and the joiner. A
looped row comes out of the window as its rect row of at most 64 pixels, which
the stage writes into eight rows of eight pixels while it passes no output.
It then sends ``loop.px`` pixels, eight per clock, starting at ``loop.skip``
and wrapping at the rect width. An output group reads two buffer rows through
a funnel at the read position, and the lanes that lie past the wrap come from
buffer row 0. That works only when the period is at least eight pixels, so a
rect narrower than eight is stored repeated up to a period of 8 to 14 pixels
(a 3-pixel rect is stored as 9 pixels, for example). A row that is not looped
passes through the stage's output register, and the next looped row waits
until the replay before it has ended.

Mono expansion is computed as ``bg * 255 + (fg - bg) * w``, which equals the
specified ``fg * w + bg * (255 - w)`` with one multiply. Every YUV selection,
NONE included, runs through the same 3x3 datapath: NONE is the permutation
matrix that sends Y to G, U to B and V to R, and the presets are constants.
Pixels of other formats ride along unchanged. PREMULT is not applied here,
because the compositor premultiplies straight operands itself.

Upsampled chroma reaches the CSC with its 3 fraction bits. The pixel word
keeps the integer part of U and V, and the fractions travel beside it as 6
bits per lane (``o_uv_frac`` of the decode), set at decode 1 for YUV422 and
at decode 3 for 4:2:0 and zero for every other format. We carry them because
chroma rounded to 8 bits after each step is up to 0.75 LSB off. The CSC
multiplies that by up to 2.1, and sharp polyphase taps multiply it again by up
to 4, which put polyphase jobs on 4:2:0 sources several LSB from the exact
result.

Beside the 8-bit result ``out`` the CSC gives each converted component its
quarter value ``q``, which rounds the same sum at 1/8 instead of 1/2 (the
rule is in the interface specification, section Color space conversion). We
carry ``q`` as a 3-bit signed offset from ``4 * out``, 12 bits per pixel
rather than 40. Before the clamps the offset depends only on the three sum
bits below the output's LSB: a sum whose dropped fraction is 0.30 gives
``out`` rounded down and ``q`` one quarter up (offset +1), and a fraction of
0.55 gives ``out`` rounded up and offset -2. A clamped ``out`` keeps the part
of the offset that stays inside 0 to 1020 (``out`` 0 takes only positive
offsets, 255 only negative ones, and a value clamped from outside the range
has none). Alpha, every format that goes through no CSC, the gather's CLUT8
lanes and solid colors have offset 0. The offsets travel beside the pixel
through the gather, the window (whose lanes are 44 bits, so a replicated edge
pixel keeps its own), the loop buffer and the joiner, and leave in the
``qoff`` field of ``itb_px8_t``.

The conversion multiplies the components rather than ``in - P``, and the
three sums ``M_i0 * P_0 + M_i1 * P_1 + M_i2 * P_2`` are computed once per group
and subtracted together with the rounding constant. The result is the same,
and each lane multiplier shrinks from 16 x 20 to 16 x 9 bits for Y and
16 x 12 bits for U and V, whose 11-bit inputs hold the fraction. The Y product
is shifted up by 3 bits to line up with them, so a lane sum has 16 fraction
bits and the output drops exactly 16.

A 16 x 16 product does not fit one stage at 600 MHz, so ``M * P`` takes three.
In stage 2 every coefficient is multiplied by the low byte of its offset (as
an unsigned 8-bit value) and by the high byte (signed). Stage 3 adds up each
row's three low products and its three high products, and stage 4 subtracts
both row sums from the rounding constant, the high one shifted up by 8 bits.
For example, an offset of 128 gives a high byte of 0 and a low byte of 128,
and an offset of -16 gives a high byte of -1 and a low byte of 240.

Each lane sits in its own itb_unpack_csc_lane, which copies the pixel and the
matrix from stage 1 and holds the products, the two sums, the output offset
and clamp and the output register. The copy keeps the stage 1 matrix register
off the lane multipliers, which would otherwise load each of its bits about 60
times. itb_unpack_csc places eight lanes and keeps what they share: the stage
control, the matrix choice, ``M * P`` with the rounding constant, and the
delayed output offsets ``Q``, YUV flag and pass-through pixel. The split is by
lane because the whole CSC is about twice the 60,000 cells that the layout
flow places and routes in one block, while one lane and the parent are each
well below it (Implementation on ASAP7, section Layout).

The mask expander reuses the fetch with groups of eight alphas (8 bytes for
A8, 1 byte and the bit offset for A1) and a window that gives four lanes per
clock.

YUV422 and YUV420_2P share the horizontal step. A group of eight pixels needs
at most five chroma pairs, so the fetch also passes how many pairs of the row
are left from the group's first pair. A pair index at or past that count reads
the last pair, which is the edge replication of ``c_pairs``.

4:2:0 chroma
------------

The unpack holds the three chroma rows taken last, the newer, the older and
the oldest, in three slots. Each slot keeps four pairs per 64-bit word in an
even and an odd bank (65 words each, enough for a 1,024-pixel luma row), so a
group reads words ``g`` and ``g + 1`` of both rows in one clock. A take copies
one row from the plane 1 stream into the oldest slot, eight pairs per clock,
through its own fetch, and that slot becomes the newer one. The near and far
slots of a luma row are fixed at intake from their ages ``c_near`` and
``c_far``. Only a rect of at most three chroma rows reads the oldest row, and
its rows are never taken again in the tile, so for every other rect the oldest
slot is simply the free one.

A counter per slot holds the luma rows between intake and their chroma read. A
take waits until the oldest slot's counter is zero, which in a top-down or
bottom-up scan is already the case when the take is issued, because the rows
that read that slot came two takes earlier. The take (``W / 16`` cycles for
``W`` pixels) then runs beside the luma row before it (``W / 8`` cycles).
The luma row that needs the take is admitted as soon as its last take has
started, with the slots that take will leave. Its groups are held at the fetch
until the two words they read are written, and because a take writes two
words per clock and a group reads one new word per clock, the hold only
bites at the start of a row.

A row with ``c_skip`` set (the lead piece of a wrapped REPEAT row) starts its
reads at word ``c_skip / 4`` and shifts the eight pairs of its two words by
``c_skip mod 4``, so it still reads both banks once per group. The hold then
compares the word it reads, not the group count, with the words written.

The takes of the tail of a split row (``c_fill``) go into the slots that the
lead's takes just wrote, the first of two into the older slot and the last
into the newer one, from word ``c_skip / 4`` on, and move no slot. The lead's
take into a slot already waited for every earlier reader of it, and the lead
reads only the words below ``c_skip / 4``, so a fill waits for no counter. It
starts once the take before it has written its last word, like any take. For
example, a lead of 11 pairs and a tail of 9 hold their pairs at words 0 to 2
and 6 to 8 of both rows, and the tail reads from word 6.

Tables
------

Each unpack is a client of the table store in itb_desc (``TBL_CLIENT_UNPACK1``
for pipe 1, ``TBL_CLIENT_UNPACK2`` for pipe 2) for the CLUT and the custom CSC
block. It keeps two banks of each, tagged with queue and load number. When the
first row of a tile needs a table, intake looks for a valid bank with its tag.
On a miss it copies into the bank that the running tile does not use, after
the last row still reading that bank has passed its last read, and the row
waits for the copy. An invalidate from itb_desc clears the valid bit of every
bank of that queue, and a copy that an invalidate of its queue overlaps is not
marked valid. The CLUT is kept in four copies so that four lanes look up per
clock. Each copy holds both banks as 64 words of eight entries, written one
table beat per clock. The CSC banks are flops.

Scaler
------

itb_scale runs the horizontal pass first and the vertical pass second, so the
vertical line buffers hold one row of output pixels. Only unscaled sources run
in slices, so every row that the vertical pass filters belongs to a tile and
is at most 32 pixels wide (8 words of four pixels). The extra chroma column of
a subsampled destination fits in that width, because such tiles are 16 + 1
pixels wide on the tile grid, and a serialized tile takes the column only
where the clip box cuts it below its side. The scaler checks the width of
every command with a vertical pass against the buffers. A slice row of up to
512 unscaled pixels goes through the vertical area engine as a copy, without
touching the buffers, and ends on the row end that its last beat carries.
Each pass has an area engine, which also copies an axis whose step is 1.0,
and a polyphase engine. A pass hands its next tile to the other engine only once the engine it leaves is
idle. Pixels then stay in order without any tracking, and the two vertical
engines can share the line buffers. The same dispatch block (itb_scale_dispatch)
serves both passes. It counts the tiles whose input is still outstanding and
routes input beats to the engine of the oldest one.

Every engine ends in the same output queue (itb_scale_out), an 8-beat FIFO
with credits. An engine claims a place when it issues the work of a beat and
pushes the beat when it leaves the pipeline, so a full queue stalls the engine
at issue and never in the middle of its pipeline. The queue also assembles
beats that arrive two lanes at a time. Its head is a register, which a beat
enters straight when nothing waits behind it, so the pass output leaves from
flops without an added clock. The head is one of the eight credited places,
with a FIFO of seven behind it. The head register and the FIFO behind it form
a common block (itb_head_fifo), which also ends the boundary generator of the
horizontal engine and the W channel of the write DMA. One counter holds the
claimed places and the queued beats together, and the credit is a compare on
that counter.

Each pass has one multiplier bank (itb_scale_mul), which the area and the
polyphase engine of the pass share. Because only one of them has work in
flight, the bank takes the operands of the selected engine and registers
every product one clock later. A slot multiplies a 12-bit signed factor by a
10-bit sample, which covers a 10-bit signed coefficient on a quarter value as
well as a fragment weight of up to 1024 on an 8-bit component, whose product
is the low 20 bits. The horizontal bank has 64 slots, of which the area
engine uses 36 (two fragments for each of four boundaries and four channels,
and four for the row start). The vertical bank has 32 slots, and the area
engine uses all of them for the two fragments of every pixel of a column word.

Area mode is the fragment-accumulating scaler of the slides (section "Scaler
(Vertical Scaler)") with the 1.24 inverse factor and 5.24 fragment phase, so
sample positions are exact and only the products are shortened. Each fragment
becomes a weight with 10 fraction bits, scaled up by the step's octave when we
upscale, and the accumulator drops low bits by the octave when we downscale.
A 16-bit accumulator with 7 fraction bits and a 12-bit normalization factor
then cover every step from 1/16 to 16, with an 8 x 11 fragment multiply and a
16 x 12 normalization instead of 8 x 25 and 16 x 21. The horizontal engine
lays out four output boundaries per clock and takes the whole pixels between
two boundaries from running sums, so only the fragments at a boundary are
multiplied. The generator's queue of boundary groups also ends in a head
register, because the window select and the lane checks behind it take the
whole clock. The vertical engine keeps the open output row's accumulators in
line buffers 0 and 1 and replays an input row from buffer 2 when several
output rows end inside it. Both engines end in itb_scale_round, which
multiplies a beat of accumulators by the normalization factor in one stage and
rounds on the way out. When a vertical polyphase pass follows, the horizontal
engine rounds the same product to a quarter of a level instead, so the sharp
vertical taps do not amplify an 8-bit rounding step. The flag travels with
each output group like the factor, so tiles of both kinds can follow each other.

Polyphase mode uses 64 phases with 8 horizontal and 4 vertical taps and is
legal for steps up to 2. Sharp taps amplify rounding, so the polyphase filter
works on quarter values. The pass between the two engines carries four
10-bit quarter values per pixel (``itb_qpx4_t``), and the engines fill them as
follows.

==========================  ==============================================================
Horizontal engine           Quarter values sent to the vertical pass
==========================  ==============================================================
Polyphase, vertical poly    ``clamp((sum + 128) >> 8, 0, 1020)``
Polyphase, vertical other   ``4 * clamp((sum + 512) >> 10, 0, 255)``
Copy, vertical poly         ``4 * out`` plus the unpack's quarter offset
Copy, vertical other        ``4 * out``
Area, vertical poly         ``min(1020, (acc * n + 2**14) >> 15)``
Area, vertical other        ``4 * min(255, (acc * n + 2**16) >> 17)``
==========================  ==============================================================

The vertical area engine takes the top 8 bits of each value, which is the
8-bit component in every case it can see, and the vertical polyphase engine
rounds ``(sum + 512) >> 10`` to 8 bits. "Vertical poly" means the filter bit
is set and the step is not 1.0, the same test the dispatch makes. The
horizontal polyphase engine adds the unpack's offsets to ``4 * out`` as input
beats enter its window, so the window holds quarter values. Because the flag
and the rounding constant follow each output group through itb_scale_fir, a
tile can enter the engine while the previous one, of the other kind, still
drains. The horizontal engine issues two outputs per clock.
Their taps come from a window of four input beats, and each output reads its
phase from its own copy of the coefficient bank. The coefficients of a pair
are read a clock ahead, at the positions the pair will hold, and registered
beside its taps, so the multiplier bank starts from flops and not from the
RAM macro's output. The eight products of a
channel are summed over three stages, one adder level each. The arithmetic of
both polyphase engines is itb_scale_fir, a product stage followed by an adder
tree whose last level also scales and clamps. The vertical
engine writes input row ``i`` into line buffer ``i mod 4`` as quarter values,
four pixels of 40 bits per 160-bit word. The output row
whose last tap is row ``i`` is computed while that row streams in, from the
three buffers before it and the stream, and further output rows that end on
the same row replay all four buffers. It computes two pixels per clock, so an
emitting pass spends two clocks per column word and a row that only fills a
buffer spends one.

Coefficients are copied per tile from the table store of itb_desc over the
table bus. Each axis has two banks tagged with queue and load number. When the
tile waiting in the command queue needs a table that no valid bank holds, the
table is copied into the bank the running tile does not use, so the copy
overlaps the running tile and the waiting tile starts once it is complete. An
invalidate clears the valid bit of every bank of its queue, and a running tile
keeps its bank to the end. A RAM word holds one table beat, which is two
horizontal or four vertical phases. Table beats are registered before they are
written, so no input port drives a RAM pin directly, and a bank turns valid
one clock after its last beat arrives.

Rotation buffer
---------------

itb_rot serves back-to-back tiles from one 32x32 buffer, written and read in
alternating orders as in the slides (section "Rotation Engine"). It keeps the
buffer's current address map as one of the eight rotate and mirror maps. The
next tile is written through the map the previous tile was read with and read
through that map combined with its own mode, and a slot is written only after
it was read. The buffer has four banks skewed so that any four pixels of a row
or of a column fall in different banks.

Input beats pass a two-entry skid buffer (``itb_skid``) before the write side.
The write-slot check compares the write position with the read frontier of
the same cycle, which is too slow to drive ``o_px_ready`` within the output
budget, so the ready comes from the skid buffer's fill alone. The skid buffer
keeps one beat per clock, and the rot bench still measures 4.0 pixels per
clock in and out in every mode (``make test-unit``).

Compositor
----------

itb_comp takes S from pipe 1 (or pipe 2 in paired mode), D from pipe 2 and the
mask, and applies global and mask alpha, the 13 Porter-Duff rules with the
1/255 estimate of the slides (section "Porter-Duff Compositing Engine"), ROP2,
ROP3 with the brush, or fill. It is a fixed 12-stage pipeline: premultiply,
global alpha, mask alpha, factors, weighted operands, rounded sum and the
reciprocal multiply for straight output, each multiply followed by its divide
in the next stage. Each of the three inputs (pipe 1, pipe 2 and the mask)
passes a two-entry skid buffer of its own, built in one generate loop, so an
input's ready never waits for the valids of the other two. A beat is popped
from every enabled skid buffer together and only against a credit for the
16-entry output FIFO, so the pipeline never stalls.
The FIFO drains into a two-entry skid buffer, so ``o_px`` and ``o_px_valid``
come from flops. A credit returns when a beat leaves the skid buffer, and the
16 credits still cover the 15 cycles from issue to output.

The pipeline is split into three submodules along its stages, so that each
one stays below the size the flow places and routes as a block. itb_comp
itself keeps the command queue, the beat issue, the control pipeline and the
output FIFO, and hands every submodule the control fields of the stage that
uses them.

=================  =======  ====================================================  =======  ==========
Submodule          Stages   Contents                                              Cells    Setup (ps)
=================  =======  ====================================================  =======  ==========
itb_comp_alpha     0 to 6   Operands, premultiply, ROP3, global and mask alpha    38,482   +350
itb_comp_blend     7 to 10  Porter-Duff factors, weighted operands, rounded sum   50,755   +74
itb_comp_recip     11, 12   Reciprocal lookup and multiply for straight output    17,252   +326
=================  =======  ====================================================  =======  ==========

The cell counts come from ``make synth UNIT=itb_comp`` at 7738be6. The setup
slack is that of the worst path ending in each submodule, at the slow corner
before placement, and the blend's +74 ps was also the worst of the unit in
``make sta``. At 0221a16, with the input skid buffers, the unit has +154 ps,
still inside the blend. At 7738be6 the whole unit was 126,393 cells (126,659 at
0221a16), of which the two FIFOs took 13,256 and
the issue and control logic with the four skid buffers 6,648. Multipliers
dominate every submodule. Their widths are the ones the arithmetic needs
(16x16 for the factors, 16x8 for global and mask alpha, 8x24 for the
reciprocal), and we found no narrower width that keeps every result.

The chained 8-bit roundings of the slides' formulation fall up to 4 LSB below
the exact result, so we carry every component with 8 fraction bits (16 bits,
0xFF00 for 1.0) from the premultiply to the Porter-Duff sum and round only
there. That costs 16x8 multipliers for global and mask alpha and 16x16 for the
factors. FILL and ROP3 use the same stages with unit factors. Each unit factor
loses at most one unit of the wide value, which the final rounding removes, so
a fill or an unscaled premultiplied SRC copy comes out exact. The remaining
error is the one final rounding plus a few units of the wide value. Straight
results are divided by the rounded 8-bit alpha, so at small alphas they can
only be held to 1 LSB after multiplying back by alpha, which is how the NumPy
check of ``make test`` judges them.

Packer
------

itb_pack turns four composed pixels per clock into destination bytes. Every
format goes through one 3x3 color conversion of five stages (input register,
nine products, two adder stages, output offset and clamp), built like the
source conversion with 8-bit components. Each 16 x 8 product is taken as two
products by the low and the high half of the component, which join in the
adder tree, because one 16 x 8 product missed the clock. The rounding
constant less ``M * P`` is worked out once per matrix bank, in three stages
after its copy, so the conversion never multiplies by the input offsets. RGB formats load the
identity, MONO8 the BT.601 luma row and YUV formats their CSCD preset or the
custom block, which the packer copies from itb_desc's table store into one of
two local banks tagged with queue and load number. A tile that needs a bank it
does not hold waits at its start for the one-beat copy, and the copy for the
next command overlaps the running tile. The banks and the choice of matrix for
the command at the head of the queue sit in itb_pack_matrix, and the tile
latches that matrix when it starts.

The format stage after the conversion filters chroma horizontally, reduces
color with the 4x4 ordered dither and packs the bytes of both planes. The
first row of each 4:2:0 chroma pair stores its filtered pairs in the pack
chroma row RAM (64 x 64 b, two beats per word, one fakeregfile_64x64 macro)
and the second row averages them and emits the plane 1 bytes. In a window of
one or two beats the second row reads a word in the cycle the first row writes
it, and the RAM returns the old word then, so a registered copy of the write
data is forwarded in its place. For YUV422 and
YUV420_2P every tile that does not start at the window's left edge carries one
extra column on its left.
The row walk shifts such a row by one pixel so that beats start on a chroma
pair, sends the extra pixel first as a lead beat that only sets the filter's
left neighbour, and ends the row with one more beat when the shift leaves
pixels over. Because tiles of subsampled destinations start and end on whole
pairs, nothing passes from one tile to the next, which the packer asserts.

The conversion runs against credits for a 32-entry FIFO, so it never stalls.
One entry holds the bytes of both planes of one beat, 307 bits, with the
control fields kept once because the 4:2:0 chroma bytes share them with the
luma. The FIFO sits in a 1R1W RAM behind itb_ram_1r1w (seven
fakeregfile_32x46 macros), and its head entry is the RAM's own read register.
An entry is read as soon as the head is free or leaving, so the FIFO still
delivers one entry per clock. In flops, as a 12-entry FIFO with two full
copies of the control fields, it took about 29,900 cells, and the chroma row
another 21,400. Note that the RAM wrappers keep arrays in flops only below
4,096 bits, so the chroma row of exactly 4,096 bits is a macro as well. With
both RAMs on macros the packer synthesized to 103,976 cells and 14,816 um2,
down from 148,267 cells (``make synth UNIT=itb_pack``). With the split
products and the bank offsets of 25b808e it has 119,829 cells and 16,779 um2,
and its worst setup slack at the slow corner before placement is +126 ps
(``make sta UNIT=itb_pack``).

Each plane has its own beat assembler that places bytes at their offsets
inside a two-beat window and emits aligned 32-byte beats. When a row ends in
the beat after the one its last entry started in, that entry completes two
beats at once. Both enter the assembler's four-beat queue in the same clock,
and the assembler takes a new entry whenever the queue has room for two, so a
row that crosses into another beat costs no clock. The assembler used to send
the second beat one clock later and hold its input meanwhile, which lost a
clock on most rows at an unaligned x and kept whole tiles at 3.1 to 3.7 pixels
per clock. The burst stage merges the two planes, staying on one plane while
it has beats, and cuts a burst at row ends, 128-byte lines, plane changes and
beats without strobes. End-of-job and fence markers travel the whole pipeline
in order and leave as single beats without strobes, a marker only after plane
1 has drained. Every stage holds at most one multiply, and adder trees are
split across stages.

The packer bench measures the rate on slice rows (256 pixels wide) and on
32x32 tiles, with the window on and off a 32-byte boundary. It counts the
cycles from the first to the last pixel beat taken and fails a run in which
the packer refuses a beat (``make test-unit``, pack bench).

=============================================================  ================
Case                                                           Pixels per clock
=============================================================  ================
Every format, slice rows and 32x32 tiles, aligned or not       4.00
YUV422 and YUV420_2P, 32x32 tiles right of the window's edge   3.66
=============================================================  ================

The second row is the bound of the input itself. The extra chroma column
makes each 32-pixel row of such a tile 33 pixels, which take nine input beats.

Write path
==========

itb_wdma gathers beats into bursts of at most 128 bytes and issues AW only when
the burst's data is in its buffer, so W never waits. The 32-entry tracker keeps
the tag and address of every burst. On a job's end-of-job marker it waits
until every write of that tag has its response and then writes the record.
``o_record_valid`` tells itb_desc that the record has started, which moves the
job from DRAIN to RECORD, and on the record's response itb_wdma retires the
job to itb_desc, which advances HEAD and raises DONE. An aborted job retires
without a record once its responses are drained.

Bursts are dropped on a registered copy of ``o_aborted``, which keeps the level
off the AW and tracker logic at 600 MHz. A burst that reaches AW in the cycle
the abort rises is therefore still written, as any burst issued before the
abort would be. The record is different, because it decides how the job ends.

The W channel and the packer's ready both leave from flops, because through
the W queue's read mux and the slot pointer compare they were 53 ps short of
the placement margin. The W beats pass a head register with three entries
queued behind it, four in all, and a beat read from the buffer goes straight
into the head when nothing waits behind it, so it still reaches W two cycles
after its read. The packer's ready comes from a free-slot flag that is worked
out a cycle ahead from the same pointer steps.

Record and abort
----------------

A record and an ABORT can meet in one cycle, and itb_wdma and itb_desc must
then agree on whether the job completes. The notice has to be a flop to meet
the output budget, so we hold the record in its buffer slot for one cycle and
let the abort level at the end of that cycle decide for both units:

- In cycle c itb_wdma writes the record into a free slot, but only if the
  job's ``o_aborted`` is low. The packer is held off while a job is selected
  for its record.
- In cycle c + 1 ``o_record_valid`` is high. If the job's ``o_aborted`` is now
  high, itb_wdma drops the record and later retires the job without one.
  Otherwise it commits the slot and the record goes out.
- itb_desc moves the job from DRAIN to RECORD on a notice only while its own
  abort level for the tag is low, which is the level itb_wdma sees in the same
  cycle. An ABORT that arrives together with the notice finds the job
  recording and is ignored.

An ABORT reaches itb_desc from itb_regs as a one-cycle pulse, and the level
rises in the cycle after it. Counted from the cycle c in which the record
enters the buffer, the cases are:

=================  ==========================================  ==================================  ============================
ABORT in cycle     itb_desc                                    itb_wdma                            Result
=================  ==========================================  ==================================  ============================
c - 1 or earlier   Aborts the job, level high by c             Sees the level in c, no record      ABORT syndrome, no record
c                  Aborts the job, level high in c + 1,        Drops the record in c + 1           ABORT syndrome, no record
                   ignores the notice of c + 1
c + 1              Sees the notice, ignores the ABORT          Commits the record in c + 1         Record, no syndrome
c + 2 or later     Job in RECORD, the ABORT has no effect      Record on its way                   Record, no syndrome
=================  ==========================================  ==================================  ============================

Any other fault that raises the level in cycle c + 1 is treated like the ABORT.
A write error of the job itself cannot arrive then, because the record is
written only when none of the job's bursts is outstanding. The rule holds the
packer off for one more cycle per record. Top-level test ``abort_record_race``
places an ABORT in each cycle from c - 4 to c + 4, and the itb_wdma proof
checks that a record goes out only after a notice with the level low and that
such a job is never dropped.

QoS and write cap
-----------------

Every AW carries the higher of its own queue's value and the write channel's
inherited value, and both are taken in the cycle the burst is chosen for AW,
so AWQOS leaves from the same flops as the other AW fields. For the inherited
value we count, per queue, the strobed data beats that have been accepted
from the packer and whose burst has not yet been chosen. The count goes up on
each such beat and goes down by the beats of a burst when it is chosen or
skipped, or when its beats are dropped on arrival. Each burst slot keeps its
own beat count for that purpose. A queue is waiting while its count is not
zero. We then register the highest value among the waiting queues, as one
flag per QoS level followed by a pick of the top flag, which keeps the
16-queue maximum shallow.

WR_CAP is kept in the tracker, which already counts every queue's bursts from
the AW choice to the B. It registers a full flag per queue against the cap,
and the AW choice waits while the flag of the next burst's queue is set. A
burst counts from its choice, one cycle before its AW can be accepted, so the
bursts accepted and not answered never exceed the cap. Because AW follows the
buffer order, a capped queue's next burst holds back the bursts behind it (see
the WR_CAP note of the secure page in the interface specification).

Internal commands
=================

Every command and pixel channel is valid/ready: data moves when both are high,
valid never depends on ready, and valid and data hold until accepted.

=====================  ====================  ==================  ============================================================
From, to               Type                  Per                 Contents and rules
=====================  ====================  ==================  ============================================================
itb_desc, itb_rdma     itb_dreq_t            Burst               Queue, address, length, stream ID and AxPROT. Beats come back without back-pressure, so desc must have room for every beat it asks for
itb_desc, itb_rdma     id0_wait              Queue               A descriptor fetch or table load is due or has a burst still to hand over, from flops. rdma adds it to the queues waiting on ID 0 for QoS inheritance
itb_desc, itb_walk     itb_job_t             Job                 The validated descriptor with tag, ring index, record address, stream ID, AxPROT and load number
itb_walk, itb_desc     walk done             Job                 The last tile (or the stop after an abort) and the end-of-job marker are issued, and desc moves the job to DRAIN
itb_walk, itb_sched    backlog, eligible     Queue               Tiles or a marker left, and room for the next tile in every pipe it needs (fewer than two tiles in flight)
itb_walk, itb_sched    fence_wait            Queue               A serialized job waits for its fence answer. The queue is not eligible and holds back no refill
itb_walk, itb_sched    marker                Queue               The next grant of the queue would send a fence or end-of-job marker, registered with the eligible bits. A capped queue with this bit set is scheduled as if it were not capped
itb_desc, itb_sched    itb_qstat_t           Queue               HEAD and job state, from flops. The scheduler's ring register (TAIL differs from HEAD, ENABLE set, not halted) follows it a cycle late
itb_desc, itb_sched    unwalked              Queue               The ring holds a descriptor not fetched yet or a job before its end-of-job marker, from flops, and the queue is enabled and not halted. Only the best-effort hold reads it
itb_sched, itb_walk    grant                 Tile                A queue, which may change until accepted. It is offered only for a queue whose registered eligible bit is set, and the walker's ready does not depend on it
itb_walk, itb_sched    itb_charge_t          Tile or marker      Bytes moved by the dispatched tile, zero for a marker
itb_walk, itb_rdma     itb_rdseg_t           Source row          Stream, tag, byte address and 1 to 4,096 bytes. rdma delivers ceil((addr % 32 + bytes) / 32) beats, and the rows of a tile come interleaved across its streams
itb_rdma, pipes        itb_rbeat_t           Beat                Data and error flag in order per stream, with the space freed when the pipe pops the beat
itb_walk, unpacks      itb_uprow_t           Row segment         Format, offset, bit offset, fetched pixels, left and right replication counts, continuation, chroma rows and pairs, first and last of the tile
unpack, itb_scale      itb_px8_t             8 pixels            Quarter offsets, valid count, end of row, end of tile
itb_walk, itb_scale    itb_sccmd_t           Tile                Input and output sizes, steps, start phases, bypass per axis
itb_walk, itb_rot      itb_rotcmd_t          Tile                Mode, pass-through, input size
itb_walk, itb_comp     itb_compcmd_t         Tile or marker      Operation, operand sources, premultiplied flags, fill, alpha, brush, output size
itb_walk, itb_pack     itb_packcmd_t         Tile or marker      Format, swizzle, dither, CSC, address, stride, scan direction, window, clips
itb_pack, itb_wdma     itb_wbeat_t           Beat or marker      Address, data, strobes and last beat of a burst. An end-of-job marker carries the record address and index, a fence marker no strobes
itb_wdma, itb_walk     fence                 Fence marker        Tag of a fence marker whose earlier write bursts have all responded
itb_wdma, itb_desc     itb_retire_t          Job                 Job finished: ok with the record written, or aborted and drained
rdma, wdma to desc     itb_buserr_t          Error               Tag, response and burst address, from rdma for surface bursts only. The first error of a job sets its fault
=====================  ====================  ==================  ============================================================

The pipes report back only ``tile_done``, a pulse per pipe when the last row
of a tile has been consumed from its buffer, which the two-tile rule of the
walker counts.

Memories
========

=================  ======  =================================================  ====================================  =========
RAM                Unit    Size per instance                                  Ports                                 Instances
=================  ======  =================================================  ====================================  =========
Pipe read buffer   rdma    16 KB plane 0 and 8 KB plane 1                     1R1W, 256 b                           2
Mask read buffer   rdma    4 KB                                               1R1W, 256 b                           1
Descriptor store   desc    32 x 256 B                                         1 port                                1
Table store        desc    16 x 128 x 256 b (81 words used per queue)         1 port, 256 b                         1
CLUT copy          unpack  4 copies x 64 x 256 b, both banks in each copy     1R1W each, 4 lookups per clock        2
Chroma rows        unpack  3 slots x 2 banks x 65 x 64 b (4 pairs per word)   1R1W each, 2 words per row per clock  2
Coefficient copy   scale   2 banks x (H 32 x 160 b twice, V 16 x 160 b)       2 H phases and 1 V phase per clock    2
V line buffers     scale   4 x 8 x 160 b, or 8 x 256 b accumulators, flops    1R1W                                  2
Rotation buffer    rot     4 banks x 256 x 32 b, skewed                       1R1W per bank                         2
Pack chroma row    pack    64 x 64 b                                          1R1W                                  1
Pack conversion    pack    32 x 307 b                                         1R1W                                  1
Tile commands      walk    4 x 1,279 b (5 x fakeram7_64x256)                  1 port                                1
Write buffer       wdma    8 bursts x 128 B                                   1R1W                                  1
=================  ======  =================================================  ====================================  =========

A V line buffer word holds four pixels of quarter values (160 bits). A buffer
of 8 words holds 1,280 bits, below the 4,096 bits at which the wrapper moves to
a macro, so the line buffers are flops. The area engine uses the low 128 bits
of buffers 0 and 1 as one 256-bit accumulator word.

The per-tag job data of itb_desc (ring index, descriptor address, stream ID,
AxPROT, overlap flags and table address) stays in flops. It is 97 bits for
each of the 32 tags, 3,104 bits in all, which is below the 4,096 bits at which
the wrappers move to a macro, and several readers need it in the same cycle.

Budgets
=======

Read latency cover: 96 bursts of 128 bytes are 12 KB outstanding, which is 384
cycles at 32 bytes per clock, more than the 200-cycle latency of the
throughput tests. Each throughput figure below is output pixels divided by the
cycles from the doorbell write to the completion interrupt of a 1280x720 job.

==================================================  ============================================================  ==============================================================
Target                                              What limits it                                                Plan
==================================================  ============================================================  ==============================================================
ARGB8888 copy or fill, 3.6 pixels per clock         16 B per clock read and written, 4 pixels per clock pipe       Slice mode without bubbles at tile or row edges, 25 reads and 25 writes in flight at 200 cycles
SRC_OVER of two sources, 3.4 pixels per clock       27.2 B per clock of the 32 B read port                        Both pipes in slice mode, 43 reads in flight
Rotation by 90 with 2:1 down from 4:2:0, 2.8        Bursts in flight under the queue cap of 88. Tiles             Paired tile mode at 16 input pixels per clock, 4:2:0 tiles of 64 source pixels
                                                    of 64 source pixels a side read 117 bursts per 1,024          a side, 8 KB plane 1 rings, segment intake per stream, measured 3.72 aligned
                                                    output pixels (aligned) and 148 at an unaligned x, so         and 2.90 unaligned (`make perf`, `perf_rotate_420`, `perf_rotate_420_unaligned`)
                                                    64 to 81 in flight at 2.8 and 200 cycles
Real-time doorbell to first read, 2,500 cycles      Descriptor about 260, tables about 250, the tile in unpack    Real-time fetch priority, at most two tiles per pipe ahead, fixed plane rings, about 1,800 expected
                                                    at most about 1,024, first data of the queued tile about 250
Shares 8:4:2:1 within 5% over 300,000 cycles        A queue's error is the change of its deficit over the         Exact byte charge at dispatch, tiles near 16 KB moved,
                                                    window. The weight-1 queue's is up to one tile and a          every refill kept by a queue whose ring holds work, the
                                                    quantum: 33 KB for a slice that reads 16 KB and writes 16     turn kept while the deficit is positive, shares measured
                                                    KB, 25 KB for a tile of 16 KB read and 4 KB written. 5% of    directly. Met where the mix moves enough bytes, missed on
                                                    the weight-1 share is 1,000 bytes per B/clk moved, so the     slow mixes with large weight-1 tiles
                                                    mix must move 25 to 33 B per clock. Banks of rings of
                                                    short jobs move the total further
Pattern repeat of a narrow source, 2 pixels per     Reading every wrapped piece as a segment costs a beat per     Rects up to 64 pixels read once per tile row and replayed by
clock for ARGB8888 of any width                     output pixel for a 1-pixel source                             the unpack, wider rects in pieces of 65 or more pixels
==================================================  ============================================================  ==============================================================

Timing
======

The engine runs on one 600 MHz clock (1,667 ps, 50 ps uncertainty), and each
unit is synthesized and laid out as a block of its own from one
``syn/constraints.sdc``. A path from a flop in one unit to a flop in the next
is therefore cut at the unit ports, and the constraints split it so that the
two halves add up to one period less the uncertainty:

=====================================  ========  ===============================================================
Part of the path                       Budget    Constraint
=====================================  ========  ===============================================================
Driving unit, clock to its output      450 ps    output delay 1,167 ps (period less uncertainty less 450 ps)
Wire between the units                 50 ps     part of the input delay
Receiving unit, input to its flop      1,117 ps  input delay 500 ps
=====================================  ========  ===============================================================

A unit that closes its own setup at these delays closes every path it takes
part in. Note that a combinational path from an input straight to an output
cannot meet both budgets, so every such path is either registered or its
driver is known to be a flop. In the second case the input is listed in the
SDC with an input delay of 170 ps (120 ps of clock to output and the wire).
Today this holds for ``i_backlog``, ``i_eligible`` and ``i_fence_wait`` of
itb_sched, which are flops in itb_walk_ctx, because the scheduler masks its
grant with the live eligible bits, and for its ``i_qstat`` (``qstat_r`` of
itb_desc), which it compares with TAIL for its ring register. It also holds for ``i_grant_queue`` and
``i_aborted`` of itb_walk (``pick_queue_r`` of itb_sched and ``aborted_r`` of
itb_desc), although both now reach only flops in the walker. The reset takes
no part in these budgets. Several outputs are gated with ``i_rst_n`` so that
nothing is requested in reset, and the flops behind each gate are reset too,
so the output cannot change when reset is released. The SDC sets a false path
from ``i_rst_n`` to the outputs for that reason.

The engine's own ports follow the same split with the SoC. Six outputs of
itb_regs, itb_wdma, itb_sched, itb_desc and itb_rot missed the driver budget
when it was introduced (``make sta``) and were fixed in the RTL:

- The AXI4-Lite readies of itb_regs depended on the valids of the same cycle.
  The choice between a read and a write is now taken a cycle ahead, so an
  access is accepted a cycle after its valid rises.
- ``o_record_valid`` of itb_wdma went through the abort check. The record is
  now held for a cycle in its slot and the notice is a flop (see Record and
  abort).
- ``o_px_ready`` of itb_rot came from the output FIFO, the read frontier and
  the write-slot check. It now comes from a skid buffer at the input.
- The grant of itb_sched masks a one-hot copy of its pick instead of a mux on
  the queue number, and the positive deficit flags it masks with are
  registered beside the deficits instead of being tested on the deficit
  registers.
- ``o_qstat`` of itb_desc leaves from flops a cycle late. Software reads it
  through the queue page, and the scheduler compares its HEAD with TAIL into
  a register of its own, so both only see it later.
- The stream ID and AxPROT of a table load in ``o_dreq`` are latched when the
  load starts instead of being selected from the per-tag data on every burst.

Three more outputs missed it later. ``o_rdseg_ready`` of itb_rdma depended on
the stream field of the offered segment, and the segments now enter through a
skid buffer (see Read path). ``o_px`` of itb_comp left through the read mux of
its output FIFO, which now drains into a skid buffer. ``o_grant_ready`` of
itb_walk selected the granted queue's eligible bit, and is now a flop of the
front end (see Walker structure). With that change and the registered rows of
the chroma tracker, ``make sta UNIT=itb_walk`` had no negative setup slack at
either corner, 66 ps at the slow corner. Its worst path was still the row
stage of the fetch chroma tracker, a slot select, a compare and an increment
in one cycle. The tracker now works the row out for both slots and selects
at the end (see Walker structure), and the mapping pipe finds the rect's edge
chroma row a stage before it multiplies it by the stride. That takes the
block to 128 ps at the slow corner and 28 ps with the 100 ps placement
margin. The worst path is now the front end's near edge, the granted queue's
walk position less one on a reversed axis, and the fetch tracker's row stage
keeps 719 ps.

Port delays count from the clock at one of the block's own flops (an SDC
reference pin), not from the clock port. The engine's tree is balanced so that
every unit's flops see about the same insertion at each corner, so a
neighbouring unit launches and captures when that flop is clocked. Before
clock-tree synthesis this is the ideal clock edge. After it, every corner
takes its own insertion at that pin, which one SDC clock latency cannot do:
the slow tree is about twice the fast one.

For hold, the uncertainty is 20 ps, because a hold check sees no jitter and
after clock-tree synthesis the skew inside a block is timed. The skew between
two units' trees is counted once, in the minimum input delay of the receiving
unit: 20 ps of clock to output and wire less 30 ps of skew, -10 ps, because
a driver clocked 30 ps early changes its output before the receiving edge.

Setup slack moves between ``make sta`` and the routed block, most of all in
blocks with RAM macros, whose wires are not seen before placement. ``make
sta`` therefore also times each block with a placement margin added to the
setup uncertainty, 100 ps in a block with RAM macros and 50 ps in one
without, and a block should keep positive slack against it before it is laid
out. The margins come from itb_rot, which lost 80 ps of setup through layout
with the port delays counted as above, and itb_sched, which gained 19 ps
under earlier constraints.
