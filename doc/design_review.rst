=========================
Itabuna-G2D design review
=========================

The plan was reviewed before design work by working concrete cases through
it: operations meeting on the same state, full queues, errors and resets in
mid-operation, and the budgets recomputed. Rows R1 to R12 come from that
review and rows S1 to S6 from a second reading of the fixed plan, and all of
them have been fixed in the architecture. Rows T1 to T6 come from a reading of
the changed plan (read path, narrow pattern repeat, serialized jobs on
subsampled destinations, the RAMs that replaced flops and the timing budgets
between units), each worked through the architecture and interface documents,
and they stay open until the fix in their row is made. Rows U1 to U7 come from
a reading of three later changes: the refills an idle queue keeps between
jobs, the split reads of once-wrapping narrow REPEAT rows, and the output
registers of itb_scale, itb_rot, itb_wdma and the descriptor fetch. They were
worked from the architecture and interface documents alone, and nothing was
built or run for them. The fixes of U1, U3 and U4 were built afterwards. Row
U8 comes from the change that fixed U6, worked through the RTL and then run on
the benches and tests it names. Row U9 comes from a failing top-level test and
its fix was built and run. Row U10 comes from a missed performance target, and
its cause was found with a trace of the hold after two narrower holds had
been built and run. Its fix was then built and run. Rows Q1 to Q6 come from a
reading of the bandwidth regulation plan against the requirements, the
external interface and the scheduler, and the plan was fixed for each of them.
The last column names the test that covers the finding.
Top-level tests are in ``dv/tb/tb_itb_tests_pkg.sv`` and the files it
includes.

.. list-table::
   :header-rows: 1
   :widths: 5 32 10 30 23

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Three CLUT8 jobs with different palettes on one queue get tags 3/0,
       3/1, 3/0, so the third finds a pipe bank tagged 3/0 and uses the first
       job's palette. Scaler coefficients fail the same way.
     - Data corruption
     - Pipe banks are tagged with queue and a 4-bit load number that moves on
       every table load, never with the job tag.
     - Top-level test ``src_tables_seq`` (back-to-back CLUT8 and polyphase
       jobs on one queue with distinct tables, alone and interleaved with
       another queue) and the table-bank checks of the unpack and scaler
       unit benches
   * - R2
     - Pipe 1 takes queue A's 90-degree tile and then queue B's mirror tile.
       A buffer that simply alternates its order reads B transposed or
       overwrites A's pixels before they are read.
     - Data corruption
     - itb_rot keeps its current address map as one of the eight maps. The
       next tile is written through the previous read map and read through
       that map combined with its own mode, and a slot is written only after
       it was read.
     - ``dv/unit/rot/tb_itb_rot.sv`` (every ordered pair of modes back to
       back, full and partial tiles) and top-level test ``modes_interleave``
       (two queues with different modes)
   * - R3
     - A real-time doorbell lands while other queues run 1/16 downscales of
       CLUT8 or mono sources. A 16 KB tile of CLUT8 is 4,096 unpack cycles,
       so the first read comes after about 4,600 cycles.
     - Missed target
     - A tile also reads at most 4,096 source pixels per stream, about 1,024
       unpack cycles, and real-time fetches go first.
     - Top-level tests ``perf_rt_latency`` (fifteen queues on 1/16
       ARGB8888 downscales, worst of 16 doorbells) and ``perf_rt_latency_src``
       (the background on CLUT8, mono-1, A8 and ARGB8888 sources)
   * - R4
     - A 4:2:0 video queue and an ARGB8888 queue alternate. A pipe ring
       split into two halves only for 4:2:0 drains the pipe at every switch
       and loses a full read latency.
     - Missed target
     - Fixed 16 KB plane-0 and 8 KB plane-1 rings per pipe, with segment
       intake per stream, so no ring is split at a switch. A slice with fewer
       than half the job's slice rows counts as half a tile in the
       two-tiles-per-pipe rule, because the short last slice of a wide job
       could not cover the read latency of the tile behind it.
     - Top-level test ``queue_switch`` (``make test``) measures the write
       gap at every switch between two queues running ARGB8888 copies (126
       cycles worst inside jobs, below the 200-cycle read latency).
       ``perf_alternate_420`` (``make test``) alternates a 4:2:0 queue with
       an ARGB8888 queue on 256x64 jobs (longest write gap 144 cycles when
       fixed, 141 before the best-effort hold of U9, 564 with it and 144
       again after the fix of U10), and ``alternate_420_wide`` (``make
       test``) on 1280x22 jobs, whose slice columns end in slices of one and
       six rows (longest write gap 156 cycles at 6c543b8, 211 with the
       short slice counted as a whole tile)
   * - R5
     - A 1280x720 copy clipped to its left half skips slice 2 entirely. The
       last tile sent was never marked last, so no record is written and the
       queue hangs. A job clipped away completely hangs too.
     - Hang
     - The walker ends every job with an end-of-job marker that flows
       through itb_comp and itb_pack to itb_wdma.
     - Top-level tests ``clip_empty`` (clips that remove trailing slices,
       leading and trailing slices, or every tile) and ``zero_area``
       (destination rects of width 0 and height 0, wholly outside the
       surface, and clips that remove every pixel, alone and between other
       jobs of the queue, each writing only its record)
   * - R6
     - Fence waived with jobs A and B of one queue in flight: B's read fails,
       then A's write fails. One syndrome slot, HEAD and resume disagree, and
       a discarded B that already blended would blend twice.
     - Data corruption, lost error
     - Faults, records and HEAD follow ring order. The younger job runs to
       completion when the older faults and RESUME skips it. Software waives
       the fence only for jobs that do not read what the older job writes.
       See S6 for the write path.
     - Top-level test ``fence_waive`` (older job faulting with the younger
       job in flight, records, HEAD and syndrome checked)
   * - R7
     - A 64x64 region rotated 90 degrees onto itself one pixel to the right:
       a later tile's reads can pass an earlier tile's writes, so the result
       depends on memory latency. A vertical flip or a scaled copy onto an
       overlapping region fails alike.
     - Data corruption
     - VALIDATE flags overlap. Unscaled mode-0 translations use the scan
       order of the flowchart. Every other flagged job is serialized with
       each tile's reads waiting for all earlier writes, and its result is
       defined as the tiles run one after another.
     - Top-level tests ``overlap`` (one-pixel offsets in all eight
       directions, with rotation, flips and scaling, three seeds),
       ``overlap_dirs``, ``overlap_dirs_fixed``, ``overlap_flip_inplace`` and
       ``overlap_beside_copy``, and the NumPy check ``model_overlap``
   * - R8
     - A 4:2:0 destination with an odd y0: a tile boundary splits a chroma
       row pair and another queue's tile overwrites the kept chroma row. A
       4:2:2 slice edge at an odd x writes a YUYV pair twice.
     - Isolation breach, data corruption
     - Tiles and slices of subsampled destinations cut at even coordinates,
       itb_pack keeps no state across tiles, and VALIDATE rejects odd edges.
     - Top-level tests ``dst_yuv`` (4:2:2 and 4:2:0 destinations beside
       another queue on the same surface, slice edges at 512) and
       ``dst_odd_edge`` (odd-edge descriptors), and the packer bench's jobs
       side by side on one surface
   * - R9
     - A 32 Kbit rotation buffer in one 1R1W macro gives one pixel per clock
       in column order, so rotation runs at 1 to 1.6 pixels per clock.
     - Missed target
     - Four banks of 256 x 32 b, skewed so four pixels of a row or a column
       hit four banks.
     - ``dv/unit/rot/tb_itb_rot.sv`` (rate of every mode, 4 pixels per
       clock in and out) and top-level test ``perf_rotate``
   * - R10
     - Vertical line buffers of 512 x 32 b and one H coefficient RAM give one
       pixel or phase per clock. A 512 x 16 b chroma row and a single CLUT
       bank give one pair or one lookup per clock.
     - Missed target
     - Line buffers hold four pixels per word, H coefficients are duplicated
       or in flops, the chroma row holds four pairs per word, and each CLUT
       bank has four copies.
     - ``dv/unit/scale/tb_itb_scale.sv`` (area and polyphase rates; the
       polyphase shortfalls are listed in the README),
       ``dv/unit/unpack/tb_itb_unpack.sv`` (CLUT8 at four lookups per clock,
       4:2:0 chroma rows) and the top-level test ``perf_rotate_420``
   * - R11
     - Rotation by 90 with 2:1 down from 4:2:0 needs 97 to 130 bursts per
       tile, so a cap of 64 gives 2.4 pixels per clock. Unaligned destination
       tiles split every 128-byte row into two write bursts.
     - Missed target
     - Per-queue read cap 88 of 96 (four reserved for descriptors),
       destination tile grid on the 128-byte grid, budget counted in bursts.
     - Top-level tests ``perf_rotate_420`` and
       ``perf_rotate_420_unaligned`` (two-plane 4:2:0 source, 3.72 and 2.90
       px/clk against 2.8, the unaligned case with 3% to spare as the README
       notes), and ``perf_rotate`` and ``perf_rotate_unaligned`` on an
       ARGB8888 source
   * - R12
     - The secure page's stream ID is read at issue time, so a hypervisor
       write during a job sends the rest of the job under another stream ID.
     - Isolation breach
     - Stream ID and AxPROT are latched per job at LOAD.
     - Top-level test ``stream_id_change`` (stream ID changed while the first
       job runs)
   * - S1
     - The 4-bit load number wraps after 16 loads, so a pipe bank tagged
       with queue and load number can match a stale bank of the same queue.
     - Data corruption
     - A table reload of a queue clears the match-valid bit of that queue's
       banks in both pipes. A running tile keeps its bank until it ends.
     - Top-level test ``src_tables_wrap`` (20 loads on one queue while
       another queue's CLUT stays resident) and the seventeen-load phase of
       the scaler unit bench
   * - S2
     - An overlapped vertical flip in slice mode overwrites rows that its own
       tile has not read yet.
     - Data corruption
     - Every overlapped job that needs serialization runs in tile mode with
       the whole tile buffered.
     - Top-level test ``overlap_flip_inplace`` (in-place vertical flip of a
       512x4 surface, and in-place rotations)
   * - S3
     - A job whose tiles are almost all clipped away keeps the walker busy
       on empty tiles and starves other queues.
     - Missed target
     - The walker walks only grid tiles that meet the destination rect
       intersected with the surface and the bounding box of the clips.
     - Top-level test ``clip_sparse`` (a rotated 8192x8192 job clipped to
       one pixel beside a queue running copies, gap between its completions
       measured)
   * - S4
     - A serialized overlapped job waits for write responses between its
       tiles while holding its grant, which stalls every other queue.
     - Missed target
     - The next tile is dispatched only after the earlier write responses
       return, and until then the queue is neither eligible nor backlogged.
     - Top-level test ``overlap_beside_copy`` (copy rate beside a
       serialized job checked against half its rate alone) and the
       serialized-queue phase of the scheduler unit bench
   * - S5
     - Pattern repeat of a narrow source turns each row into many wrapped
       segments and breaks the 16 KB tile cap.
     - Missed target
     - For repeat jobs the tile shape is also limited by the source width,
       counting every wrapped segment in whole 32-byte beats.
     - Top-level test ``repeat_narrow`` (1, 3 and 9 pixel wide sources,
       read bytes per 32x32 destination block reported) and the walker
       unit bench, which checks the 16 KB and 4,096-pixel bounds per tile,
       because tile shapes do not show at the ports
   * - S6
     - Holding the first write of a fence-waived younger job until the older
       job's responses return blocks the shared output path for all queues.
     - Missed target
     - The younger job's writes are not held, because one AWID per queue
       keeps them in order. Only its record waits. If the older job faults,
       the younger job completes and is not run again.
     - Top-level tests ``fence_waive``, ``perf_fairness`` (fence-waived
       jobs on four queues) and ``fence_waive_slow`` (a fence-waived copy
       behind a 1/16 downscale beside a real-time queue: the copy writes
       before the older job's last write response, and the real-time job
       reads within 2,500 cycles)
   * - T1
     - A 4:2:0 source scaled by area at step 3.9 on both axes and read alone
       (read load 2, no REPEAT). The step exponent of the Scaling section is
       1, so the general rule gives 16-pixel tiles, and the 4:2:0 rule halves
       once less and keeps 32 output pixels a side. Such a tile covers about
       125 luma pixels a side, so it reads about 15,600 luma pixels and 24 to
       30 KB with its chroma rows, and holds the unpack for about 2,000
       cycles. A 1/15.9 downscale does the same at exponent 3. The side of 64
       source pixels holds only at steps that are powers of two.
     - Missed target (16 KB and 4,096-pixel tile bounds, and about 2,760
       cycles to a real-time queue's first read beside such a job)
     - The walker already took the exponent from the step rounded up to a
       power of two, so a tile at step 3.9 is 16 output pixels (at most 64
       source pixels) a side. A step less than 1/64 below a power of two
       still broke the 4,096-pixel bound. At 15.99 a 4-pixel tile covers
       63.96 source pixels, which a fractional start spreads over 65, so
       4,225 luma pixels. The 4:2:0 exception now skips an axis whose step
       lies there, and the axis keeps the general rule.
     - Top-level test ``tile_bound`` (steps 3.9, 7.5 and 15.99 from
       YUV420_2P, YUV422, RGB888 and unaligned ARGB8888, modes 0 and 1, alone
       and under a second source and an A8 mask, worst tile 10,624 bytes) and
       the walker bench jobs ``420 step 3.9 rot90`` and ``420 step 15.99``,
       whose 4,096-pixel check failed before the change
   * - T2
     - SRC_OVER of two 64x64 ARGB8888 REPEAT sources rotated by 90 degrees,
       unit steps, rects starting 16 bytes into a beat. The read load is 8,
       so the tiles stay 32x32. In a tile whose source columns start at
       index 40 and wrap after 24 pixels, every 32-pixel row is looped and
       reads the whole rect row, nine beats (288 bytes). The tile reads
       2 x 32 x 288 = 18,432 bytes, where the same tile without REPEAT reads
       at most 10,240.
     - Missed target (16 KB tile bound)
     - Rows stay looped. In rotation tiles a rect of at most 64 pixels counts
       its bytes per pixel twice in the tile load, and REPEAT tiles shrink
       their source rows first (the tile width under a 90 or 270 degree
       rotation). This job has a tile load of 16 and runs 16x32 tiles of
       9,216 bytes. In slices a YUV420_2P rect wider than 512 pixels adds 7
       instead of 5, because the chroma rows of its wrapped rows cover the
       whole rect. Rotation and serialized tiles split the wrapped rows of a
       YUV420_2P rect wider than 128 pixels, each piece taking the chroma of
       its own pairs, because up to 28 whole chroma rows of such a rect fill
       more than 16 KB, and such a rect adds 7 in rotation tiles. Serialized
       jobs keep square tiles of the side TS of the Overlapping surfaces
       section, which is now halved for REPEAT, so the same job rotated onto
       a window of its own surface runs 16x16 tiles (8,704 bytes worst, 3,584 once
       narrow wrapped rows are read as their two pieces)
       instead of 32x32 ones of 17,408 bytes. Above a step of 8 the halving
       takes TS to 1, except on YUV422 and YUV420_2P destinations, where TS
       stays at 2. Two repeated YUV420_2P sources there exceeded the bound
       in a serialized job until the held chroma rows of U8.
     - Top-level test ``tile_bound`` (64-pixel rects 16 bytes into a beat
       repeated in mode 1, one source, two sources and two sources under an
       A8 mask) and the walker bench jobs ``argb repeat 64 wide rot90 mask``,
       ``420 repeat 1000 wide rot90 wrapping`` and ``420 repeat 600 wide 2:1
       wrapping``, and ``tile_bound_serial`` for the serialized case.
       ``tile_bound_repeat_split`` and ``tile_bound_repeat_wide`` (rotated
       SRC_OVER of two repeated YUV420_2P rects of 128 to 1,279 pixels,
       worst tiles 4,736 and 9,152 bytes at 1c0dcc8), ``tile_bound_serial_wide``
       (two such rects of 520 to 1,100 pixels serialized, 17,856 bytes before
       the split and 5,184 at 1c0dcc8), ``tile_bound_serial_steep`` (17,472
       bytes at TS = 2, 9,824 at TS = 1, 5,632 and 5,952 at 1c0dcc8) and
       ``tile_bound_serial_steep_yuv`` (up to 19,520 bytes before U8, 12,736
       at 1c0dcc8). ``perf_repeat_narrow`` keeps its 32x32 tiles in mode 1
   * - T3
     - BLEND of an ARGB8888 source onto the read back of a 256x64 YUV420_2P
       destination, in slices of 4 rows (read load 6, rounded down to even).
       Slice A writes chroma rows 0 and 1. Slice B starts at luma row 4, whose
       far chroma row is row 1. When two 1/16 downscale tiles of another queue
       take the pipes between A and B, B waits for a pipe until the first of
       them has left unpack, about 1,000 cycles after A, when A's writes have
       their responses. B's read back then gets A's new chroma row 1 instead
       of the value before the job. Nothing orders B's read of that row before
       A's write of it.
     - Data corruption
     - A job that reads back a YUV422 or YUV420_2P destination runs
       serialized, so every tile reads after the writes of the tiles before it
       have their responses, and the result is defined as the tiles executed
       one after another (interface, Overlapping surfaces). The same race
       showed at the top level between tiles of one row, where a tile's extra
       chroma column was read back after the tile to its left had written it.
     - ``read_back_yuv`` (seeds 1 to 3, latency 5 to 600 cycles)
   * - T4
     - In cycle c itb_wdma has every write response of a job and its
       end-of-job marker, sees ``o_aborted`` low and puts the record into its
       buffer. In the same cycle an ABORT reaches itb_desc, which still sees
       the job in DRAIN, because ``o_record_valid`` now leaves only in c + 1.
       itb_desc aborts the job and raises ``o_aborted`` from c + 1 (a flop,
       under the new port budgets). The queue halts with syndrome ABORT, yet
       the record is written, which the interface forbids for an aborted
       job.
     - Wrong completion (record of an aborted job)
     - itb_wdma holds the record in its buffer slot for one cycle. The notice
       leaves from a flop in c + 1, and in that cycle itb_wdma drops the
       record if the job's abort level is high, while itb_desc ignores a
       notice that meets its own abort level. Both units judge the same
       level in the same cycle, so an ABORT in c or earlier ends the job with
       ABORT and no record, and one in c + 1 or later leaves it to its record
       (architecture, Record and abort).
     - ``abort_record_race`` (an ABORT in each cycle from 4 before to 4
       after the record enters the write buffer), ``cov_abort_states`` and
       the itb_wdma proof (``jobs``, a record only after a notice with the
       abort level low, and no drop after such a notice)
   * - T5
     - BLEND onto the read back with source 1 on the same YUV422 surface one
       pair to the right, scaled 2:1, so the job is serialized in 16x16 tiles
       from right to left. The read back of pixel 15 averages pairs 7 and 8,
       and pair 8 was rewritten by the tile at x = 16, whose responses
       returned before these reads. The Geometry section asks for the pixel
       as it was before the job, and the Overlapping surfaces section for
       memory as the earlier tiles left it. The documents do not say which
       rule wins.
     - Undefined result
     - The Overlapping surfaces section now says that a serialized read
       back, chroma neighbours included, reads memory as the earlier tiles
       left it, which is what the tile order of the plan gives.
     - ``overlap_yuv`` (its blend onto the read back)
   * - T6
     - A YUV420_2P window 2 to 8 pixels wide, or a serialized job on such a
       destination with TS of 8 or less. Each row is at most two beats, so
       row 2j writes its chroma word in cycle c and row 2j + 1 needs that
       word in cycle c + 1. The pack chroma row is now a 1R1W macro with a
       registered read, so that read has to be issued in cycle c, while the
       word is being written. The plan does not say how the read gets the new
       word.
     - None, because the bypass was already built (data corruption
       without it)
     - None needed in the plan. itb_pack_fmt already forwards the word
       written in the cycle of the read (a registered write-to-read bypass in
       front of the RAM's output), and the packer section of the
       architecture now says so.
     - Pack unit bench (every destination format) and top-level test
       ``yuv420_narrow`` (windows 2 to 8 pixels wide at x = 0 and 2 modulo 4
       and cut by the surface edge, and serialized jobs onto the read back
       and onto their own surface on tiles of 8, 4 and 2 pixels, at 50 to 400
       cycles of latency)
   * - U1
     - Real-time queue A (weight 16, TOK_DEPTH 16 KB) is idle while real-time
       queue B (weight 1) runs 1/16 downscales. One 16 KB tile puts B 15
       refills behind, and A takes the first four of them, so it holds 64 to
       80 KB. A's next job spends its bucket in two tiles and then competes
       as best-effort with 32 to 48 KB left. Best-effort queue C (weight 16)
       gets one 16 KB tile and then waits, because no best-effort refill
       comes while A is positive. Credit earned in real-time refills is spent
       in the best-effort class, at every job of A, where equal weights would
       alternate A and C.
     - Unfair share between classes (bounded at four quanta of A per job)
     - Fixed. Real-time queues bank nothing, so an idle real-time queue
       keeps the deficit it left with and enters the best-effort class with
       at most one quantum, as before the bank.
     - Idle real-time phase of the scheduler unit bench: real-time queue 0
       (weight 16, TOK_DEPTH 16 KB) runs jobs of 2 to 4 tiles with gaps of
       1,000 to 3,000 cycles and work left in its ring, beside real-time
       queue 1 (weight 1) in debt after 16 KB tiles and best-effort queue 2
       (weight 16). The bench fails if the deficit of a real-time queue idle
       for two cycles ever rises, in this phase and every other.
   * - U2
     - Fairness budget recomputed for a window that starts and ends at the
       worst deficits. A tile is charged up to about 20 KB (16 KB of reads
       and 4 KB of ARGB8888 writes), so the weight-1 queue's error is up to
       25 KB, and the other three queues' banks and overdraws move the total
       by up to 130 KB. Holding the weight-1 share within 5% then needs about
       32 B per clock moved (28 with 16 KB tiles), not the 21 of the Budgets
       table. The runs then moved 29.2 to 31.3 B per clock.
     - Budget understated (the target is still measured directly)
     - Fixed in the Budgets table of the architecture, whose row now counts a
       tile's writes and the other queues' deficits and names about 32 B per
       clock. Banks of rings of short jobs move the total further (up to
       about 190 KB for the weight-8 queue in the scheduler bench), so the
       shares are judged directly. The 21 B per clock floor of
       ``perf_fairness`` stays a sanity check and not the bound.
     - ``perf_fairness`` seeds 1 to 4 (shares checked, not the bound, 30.5
       to 31.4 B per clock at f2a295b)
   * - U3
     - A ring of jobs of 2 to 6 tiles on the weight-8 queue, with the other
       queues in debt after 16 KB tiles. Each job gap spans more refills than
       the four-quanta bank holds, so the refills past it are lost. A copy of
       the scheduler unit bench with gaps of 150 to 450 cycles gave the
       weight-8 queue 9.7 to 10.9% less than its share and the weight-1 queue
       32 to 34% more. The plan states this limit, but such a ring is still
       backlogged as software sees it.
     - Missed target (shares) for rings of short jobs
     - Fixed. A best-effort queue whose ring holds work keeps every refill of
       its gap up to 256 KB, and the cap of four quanta holds only once its
       ring is empty. Keeping the refills alone left the weight-8 queue 5.7%
       short on seed 1 of the bench phase below, because every queue of such
       rings then held a bank and took one tile per turn. The best-effort
       class therefore also keeps the turn on a queue while its deficit is
       positive.
     - Short-job phase of the scheduler unit bench (jobs of 2 to 6 tiles,
       gaps of 150 to 450 cycles, rings never empty, fails outside 5%).
       ``perf_fairness_short`` at the top level (fenced jobs of one to six
       tiles) missed every share until the fix of U9.
   * - U4
     - An idle weight-16 queue holds 79 KB when software rewrites WEIGHT to 1.
       It then holds 79 quanta, where the architecture says an idle queue
       holds less than five, and its next job moves up to 79 KB before its
       class refills again. The progress proof holds the configuration fixed,
       so it does not see this. Also worked without a fault: a queue that
       returns with five quanta (it shares round robin with the positive
       queues and delays the next refill by at most its bank), the real-time
       doorbell (a queue always leaves a job with a positive deficit, so it
       is granted at the next decision, and best-effort banks do not matter
       under strict priority), an abort or error of an idle banked queue (its
       bank stays its own) and reset (every queue starts at zero and takes a
       quantum at the first refill of its class).
     - Low (statement inexact, one bounded burst of a queue whose own
       software chose both weights)
     - Fixed. A WEIGHT write cuts a bank of four quanta or more to four quanta
       of the new weight, and an empty ring cuts it the same way, so the
       interface gives the bound in quanta of the present weight.
     - Weight phase of the scheduler unit bench (WEIGHT from 16 to 1 with a
       bank of 256 KB and work in the ring, and with 64 KB after the ring
       emptied, 4,096 bytes after the write in both), and the cap proof of
       ``itb_sched.sby`` (below five quanta of the previous weight one cycle
       after a WEIGHT write or an empty ring).
   * - U5
     - Split reads of once-wrapping rows of rects of at most 64 pixels. Each
       piece counted at its worst offset, ``(bytes + 62) / 32``, against the
       rect row at its best never picks pieces that touch more beats than the
       looped row, so no earlier bound can grow. Recomputed on TS = 2 tiles
       at steps up to 16 (33 source pixels and 33 rows): ARGB8888 rows are at
       most 7 beats for any rect width, and rows of rects of at most 64
       pixels at most 7 in RGB888, 6 in YUV422 and 3 in one-byte and sub-byte
       formats. Two 64-pixel
       ARGB8888 sources under an A8 mask plan 2 x 33 x 7 x 32 + 128 = 14,912
       bytes, as the plan states. Pieces are chosen only where the rect row
       exceeds 32 bytes, so sub-byte rows split only when both pieces are one
       byte. The lead takes its own bit offset and ``odd`` flag and ends at
       the rect's last pair with ``c_rep_r``, and the tail starts at the left
       edge, as pieces of wider rects already do. No fault found.
     - None
     - None
     - ``tile_bound_serial_steep`` and ``tile_bound_serial_steep_yuv`` (the
       64-pixel blends, from a build whose check prints every tile)
   * - U6
     - Two REPEAT YUV420_2P sources 127 pixels wide at rx = 2 and 4 rows high
       at an odd y, stride a multiple of 32 with luma base on a beat and
       chroma base 28 bytes into one, blended at step 16 onto their own
       YUV420_2P surface (serialized, TS = 2). In a tile whose first source
       column is 125, each of the 33 rows is a 2-pixel lead and a 31-pixel
       tail of 2 beats each. The rect wraps every four rows and takes three
       chroma rows in every four, 26 in the tile, each of 64 pairs starting
       30 bytes into a beat, so 5 beats. One source reads 33 x 4 + 26 x 5 =
       262 beats, and the two read 16,768 bytes. Rects from about 98 pixels
       up break the bound too, not only those above 128.
     - Missed target (16 KB tile bound)
     - Fixed (row U8). The unpack now holds all three chroma rows of a rect
       of at most three chroma rows, and the walker takes each of them once
       per tile. By the same count one source then reads 33 x 4 + 3 x 5 =
       147 beats, and the two 9,408 bytes.
     - ``tile_bound_u6`` seeds 1 and 2 (the 127-pixel case as given here and
       rects of 98, 112 and 128 pixels, against the reference model at random
       latency) plan at most 7,104 bytes in a tile, where the same test
       planned 13,824 on the RTL of 207624b, before the fix.
   * - U7
     - Output registers of itb_scale, itb_rot and the itb_wdma W queue, and
       the registered read request of the descriptor fetch. The record rule
       of T4 still holds, because the plan sends W after AW, so the record's
       beats reach the head register only after its AW, which is issued after
       the commit in c + 1. The descriptor request adds one cycle to the real-time path
       (728 cycles worst measured against 2,500), and a best-effort burst
       held in the register delays a real-time fetch by one burst, as the
       valid/ready rule already did. A head register loaded while it drains
       keeps one beat per clock. No fault found. The plan did not say
       whether the head register of itb_scale_out holds one of its 8 credited
       places. It does, with seven entries behind it, and the architecture
       now says so.
     - None
     - None
     - ``abort_record_race`` for T4. With the itb_wdma W head register alone
       (50c7639), ``perf_copy``, ``perf_fill``, ``perf_src_over`` and
       ``queue_switch`` gave the same figures (3.86, 3.99 and 3.88 px/clk, a
       122-cycle gap), and ``abort_record_race`` seeds 1 to 3 and
       ``abort_record_younger`` seeds 1 to 3 passed. The throughput rows of
       the README at cff5c37 and ``queue_switch`` (126 cycles) were measured
       with all of these registers in place.
   * - U8
     - Chroma rows held for both pieces of a split 4:2:0 row and for rects of
       at most three chroma rows (the fix of U6 and of the known failure of
       ``tile_bound_serial_steep_yuv``). The tail of a split row takes its
       lead's rows again for its own pairs, and the unpack writes them into
       the lead's slots from pair ``c_skip`` on. With ``c_skip`` at the lead's
       pair count rounded up to a multiple of 8, a lead of 8 pairs ends its
       last group on words 1 and 2, and the tail's pairs start at word 2. The
       lead's last group was let out by a hold decided in the cycle before the
       tail's fill started, so it read word 2 while the fill was about to
       write it. The pair it read lies past ``c_pairs`` and is replaced by
       the last pair, so the result was right, but the unpack bench stopped
       on ``a_read_written_words`` at seed 1. A rect of four chroma rows (six
       rows at an odd y) still takes two rows again after every wrap, 4 in
       every 6 luma rows. In the geometry of U6 that is 33 x 4 + 22 x 5 = 242
       beats per source by count, 15,488 bytes for two.
     - None for the result (a stalled group and a failed assertion). The
       four-row rects stay within the bound with 896 bytes to spare by count.
     - ``c_skip`` of the tail is the lead's pair count plus 8, rounded up
       to a multiple of 8, so the lead never reads a word that a fill writes.
       None for the four-row rects. A fourth chroma slot would hold them
       whole if a later change takes the margin.
     - Unpack bench (split rows with fills and wrapped rects of up to three
       chroma rows, seeds 1 to 3), walker bench (127x4 and split 700x4 and
       700x6 rects, and a check that no short rect takes a row twice),
       ``tile_bound_serial_steep_yuv`` seeds 1 to 3, ``tile_bound_u6`` and
       ``tile_bound_six_rows`` (the four-row rects, 13,184 bytes worst).
   * - U9
     - Four best-effort queues weighted 8:4:2:1 on fenced jobs of one to six
       tiles at a 200-cycle latency (``perf_fairness_short`` seed 1). Between
       two jobs the weight-8 queue has credit but no tile, while its next job
       waits for the previous job's writes, its descriptor and its first
       read. The class refills fall due in that gap, the other queues take
       the engine, and the bank of the weight-8 queue grows without being
       spent. Seed 1 moved 35.30 / 31.57 / 21.69 / 11.43 % of the bytes, and
       seeds 2 to 4 gave the weight-8 queue 31 to 36 %.
     - Missed target (shares) for rings of short fenced jobs
     - Fixed. The best-effort refill waits while a best-effort queue with
       work in its ring has a positive deficit and no tile, for at most
       ``HOLD_CYCLES`` (1,536) cycles in a row. When a hold runs out, no
       queue may hold again until its next charge, so a queue whose writes
       never return costs the others one hold. A real-time queue never holds
       and the real-time refill never waits. The engine idles during a hold,
       so the test now moves 22.0 to 23.6 B per clock against 27.6. The
       progress proof bounds a grant with the hold shortened to 2 cycles.
     - ``perf_fairness_short`` seeds 1 to 4, ``perf_fairness`` seeds 1 to 4,
       the stalled-queue phase of the scheduler unit bench (a best-effort
       queue with work in its ring whose next job never starts) and the
       progress task of ``itb_sched.sby``
   * - U10
     - The hold of U9 on two queues that take turns with fence-waived jobs
       (``perf_alternate_420``, a 4:2:0 queue and an ARGB8888 queue at a
       200-cycle latency, each ringing seven jobs and then three). HEAD moves
       only when a job's record is written, so the last job of a batch still
       counts as work in the ring from its end-of-job marker until its writes
       are answered. Its queue holds the class refill for all of that time,
       with no job behind it, and the other queue, its deficit spent, gets no
       tile. A trace of the hold at 0221a16 saw three kinds of hold while both
       queues had work. Between two jobs of a batch a queue kept a due refill
       back for about 57 cycles while its next job was handed over and planned,
       after the doorbell of its second batch for up to 276 cycles, and at the
       last job of a batch (HEAD one behind TAIL, the job in RUN) for 862 to
       1,242 cycles. The last kind sets the longest gap. The longest write gap
       while both queues have work is 564 cycles at 3.64 px/clk, and 144 cycles
       at 3.71 px/clk with the hold switched off in a copy of the same commit
       (``perf_alternate_420`` seed 1). A queue doorbelled while idle also
       holds until its first tile, which took the timing conditions of
       ``abort_record_younger`` and ``cov_reset_drain`` away until their
       stimulus changed.
     - Missed target (write gap below one read latency at a queue switch)
     - Fixed. itb_desc reports per queue, from a flop, whether its ring holds
       a descriptor not fetched yet or a job in FETCH to RUN
       (``o_unwalked``), and a queue holds the refill only while that flag is
       set. A job leaves RUN once its end-of-job marker is issued, so the last
       job of a batch no longer holds. A queue whose next job is being handed
       over and planned still holds, and so does a queue doorbelled while
       idle, until its first tile. ``perf_alternate_420`` seed 1 gave a
       longest write gap of 144 cycles at 3.72 px/clk, at 1e08f9d and again at
       c1c6096, which registers the positive deficit flags for timing.
       ``perf_fairness_short`` seeds 1 to 4, ``perf_fairness`` seeds 1 to 4
       and ``perf_rt_latency`` gave the same figures as before the fix at both
       commits, every share within 1.6 % of its target at 22.0 to 23.6 and
       30.5 to 31.4 B/clk, and 544 cycles. ``abort_record_younger`` seeds 1 to
       3, ``cov_reset_drain`` and the scheduler unit bench passed at both. Each
       test was the binary of ``make test`` run alone, not a whole ``make
       test``. The legal and cap tasks of ``itb_sched.sby`` passed at both
       commits. The progress task passed at c1c6096 in 1,191 s, run from a copy of
       the file whose time box was raised to 4,000 s. At 1e08f9d it reached
       its 1,800 s box in the last step of its base case on a machine at a
       load of about 20 on 8 cores. Two narrower holds built earlier on 0221a16,
       which skipped a queue whose younger job waived the fence and then also a
       queue doorbelled while idle, left the gap at 564 cycles, because neither
       touched the last job of a ring.
     - ``perf_alternate_420`` (prints a miss and does not fail on it) and the
       walked-ring phase of the scheduler unit bench (a best-effort queue
       whose ring holds only a job past its end-of-job marker must hold no
       refill)
   * - Q1
     - Queue 5 in CAP at BW_RATE 0 overdraws by a 32 KB tile and is then
       aborted or takes a read error. If its end-of-job marker needed a grant,
       the cap would refuse it, so the job would never retire and no interrupt
       would rise. A clean job's DONE would also wait until the debt was
       repaid.
     - Hang
     - End-of-job, abort and fence markers are exempt from the cap. BW_RATE 0
       in CAP pauses the queue once its bucket is spent, and ABORT still ends
       its job.
     - ``qos_rate0_abort`` seeds 1 (ABORT of a paused copy) and 2 (read error
       with the bucket below zero): syndrome, FAULT_INDEX and interrupt
       arrive, a one-tile fill that overdraws its bucket writes its record and
       raises DONE, and the job after it stays paused
   * - Q2
     - CAP at 1 B/clk and a 4 KB depth with 512x8 copy slices of 32 KB. If the
       bucket were charged only at the bus handshakes, one or two tiles would
       be granted before it saw the first, and the queue would run 11 to 21 %
       over its allowance over 300,000 cycles.
     - Missed target
     - The bucket is charged with the walker's tile charge at dispatch, and a
       queue in CAP sits out the grant cycle after its charge. The bound is
       stated as ``BW_RATE * N / 256 + BW_DEPTH + T`` with ``T`` the largest
       tile charge.
     - ``qos_cap_fairness`` seeds 1 to 4 (every window of the 300,000 cycles
       between two samples 1,024 cycles apart stays below the bound, the
       closest at 86.8 to 97.2 % of it in ``make test``)
   * - Q3
     - MARK at 4 B/clk while the queue moves 20 B/clk for 100 ms. A bucket of
       22 to 24 bits without a floor wraps to a large positive value, so the
       queue is marked in budget while five times over. Debt run up in OFF
       also carries into MARK or CAP.
     - Isolation breach
     - The bucket is 22 bits, signed, and saturates at -0x100000. It is held
       at BW_DEPTH in OFF, so it leaves OFF full.
     - ``qos_overdraw_floor`` (2.5 MB in MARK at 1 byte per 256 cycles with
       every burst's value checked, the way back to QOS_IN, and OFF to CAP at
       BW_RATE 0 after 2 MB in OFF spending more than the full 256 KB bucket
       and less than it plus one tile)
   * - Q4
     - Queue 6 is marked QoS 1 and the interconnect starves low values.
       Queue 0's real-time tile waits behind queue 6's reads on the same read
       ID and pipe, queue 6's table loads sit ahead of queue 0's descriptor
       fetch on ID 0, and queue 6's slow writes fill all 32 write entries.
     - Isolation breach
     - A burst carries the highest value of its own queue and the queues whose
       work is queued behind it on the same in-order path (priority
       inheritance). WR_CAP limits the write entries a queue can hold, 28 by
       default. The memory model arbitrates by QoS and can starve low values.
       The fix covers the bursts chosen after the real-time work is queued
       behind them, not the low bursts already presented, which a starving
       memory holds while another queue's higher bursts wait, so the
       real-time tile waits behind them on the shared pipe. The remedy for
       those is left open. Because write bursts leave the buffer in order, a
       head burst of a queue at its WR_CAP holds every queue's AW, which
       lowers the bytes moved in ``perf_fairness`` from 31.4 to 28.1 B/clk
       on seed 1 at the default of 28 (README, Known issues).
     - ``qos_mark_check_starve`` seeds 1 and 2 (every value under a starving
       memory) and ``qos_wr_cap``. The first-read and job-rate checks of
       ``qos_rt_starve`` fail and are listed in ``dv/known_failures.list``:
       at seed 1 the real-time queue waited up to
       4,709 cycles for its first surface read and ran 0.137 jobs per 1,000
       cycles against 0.406 without the low queue (4410373)
   * - Q5
     - A capped queue between two short jobs has no tile, a positive deficit
       and an unfinished job, so the best-effort hold keeps the class refill
       back for up to 1,536 cycles while the engine idles.
     - Missed target
     - A capped queue takes no part in the refill, hold or bank rules of its
       class, and keeps its deficit.
     - ``qos_cap_fairness_short`` seed 1 in ``make test`` and seeds 2 to 4 in
       ``make perf`` (shares within 5 % of 8:4:2, at least 90 % of the bytes
       per cycle of the three queues alone, and no stretch of 400 cycles
       without traffic). Every share came within 0.5 % of its target, and
       the longest stretch without traffic was 217 to 287 cycles
   * - Q6
     - Queue 3's read waits ten cycles for ARREADY while its write takes the
       bucket below zero. A rule tied to the handshake would change ARQOS
       while ARVALID is high.
     - Protocol violation
     - The value is chosen in the cycle before AxVALID rises and held until
       the handshake.
     - The testbench assertions ``ar_qos_stable`` and ``aw_qos_stable``, run
       in every top-level test, with random AR and AW back-pressure in
       ``qos_mark_check`` seed 1
