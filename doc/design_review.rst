=========================
Itabuna-G2D design review
=========================

The plan was reviewed before design work by working concrete cases through
it: operations meeting on the same state, full queues, errors and resets in
mid-operation, and the budgets recomputed. Every finding below has been fixed
in the architecture. Rows R1 to R12 come from that review and rows S1 to S6
from a second reading of the fixed plan. The last column names the test that
covers the finding.
Top-level tests are in ``dv/tb/tb_itb_tests_pkg.sv``.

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
     - Fixed 16 KB plane-0 and 4 KB plane-1 rings per pipe.
     - Top-level test ``queue_switch`` (``make test``) measures the write
       gap at every switch between two queues running ARGB8888 copies (177
       cycles worst inside jobs, below the 200-cycle read latency).
       ``perf_alternate_420`` alternates a 4:2:0 queue with an ARGB8888
       queue; its longest write gap exceeds one read latency and is listed
       in the README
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
       ``perf_rotate_420_unaligned`` (two-plane 4:2:0 source; the target is
       missed and listed in the README), and ``perf_rotate`` and
       ``perf_rotate_unaligned`` on an ARGB8888 source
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
