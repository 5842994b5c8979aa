# Itabuna-G2D

Release 1.0.

Itabuna-G2D is a 16-queue 2D composition engine for a cockpit SoC whose virtual
machines share it. It takes two sources and an alpha mask, scales them 1/16x to
16x, rotates them in 90-degree steps with mirror, converts their color,
composites them with the 13 Porter-Duff rules or a ROP3, and writes one
destination at four pixels per clock. Each
queue has its own 4 KB register page, so a hypervisor can hand one page to each
guest, and the jobs of one queue never see, corrupt, stall or starve another's.

The RTL is hand-written SystemVerilog in one clock domain (600 MHz target on
ASAP7). What software and the buses see is specified in
[doc/interface.rst](doc/interface.rst); the microarchitecture is explained in
[doc/architecture.rst](doc/architecture.rst).

## Block diagram

```
                 +-----------+      +-----------+
   AXI4-Lite --->| itb_regs  |<---->| itb_desc  |<---- descriptors, tables (ARID 0)
                 +-----------+      +-----------+
          queue config |  HEAD, state |     |  ready jobs
                       |   +----------+     |
                       v   v                v
  +---------+    +-----------+      +-----------+  read segments  +-----------+
  | itb_qos |--->| itb_sched |----->| itb_walk  |---------------->| itb_rdma  |<===> AXI4 read, 256 bit
  +---------+cap +-----------+grant +-----------+                 +-----------+
                                      | tile commands                  | stream buffers
      +-------------------------------+--------------------------------+
      |  pipe 1: itb_unpack --> itb_scale --> itb_rot --+
      |  pipe 2: itb_unpack --> itb_scale --> itb_rot --+--> itb_comp --> itb_pack --> itb_wdma ===> AXI4 write, 256 bit
      |  mask:   itb_unpack_mask -----------------------+                                  |
      +------------------------------------------------------------------------------------+
                                 retire, faults and interrupts back to itb_desc and itb_regs
```


## Features

Built and exercised by the top-level tests:

- 16 queues with their own register pages, descriptor rings, doorbells,
  weights, real-time or best-effort class, level interrupts, fault syndromes
  and 64-bit byte counters; a secure-only page with the per-queue stream ID,
  AxPROT, token bucket, read cap and bandwidth contract.
- Strict priority for real-time queues under a token-bucket cap, deficit
  weighted round robin in bytes within each class, a queue switch at any tile.
  A best-effort queue with work in its ring keeps its refills between jobs,
  and holds back the class refill for at most 1,536 cycles until its next
  tile, so backlogged rings of short fenced jobs get their weighted share.
  Such a bank is cut to four quanta once the ring empties or WEIGHT is
  written, and real-time queues bank nothing.
- Slice mode (up to 512 pixels wide) for unrotated, unscaled jobs and 32x32
  tile mode through a four-bank skewed rotation buffer for the eight rotate
  and mirror modes and for scaled sources, with paired pipes for
  single-source jobs.
- Every source format of the specification: ARGB8888 in any component order,
  RGB888, RGB565, ARGB1555, ARGB4444, A8, MONO1/2/4/8 with color expansion,
  CLUT8, YUV444, YUV422 and two-plane YUV420_2P, at any byte or bit offset,
  with chroma upsampling and a 3x4 CSC (BT.601, BT.709 and BT.2020 in full and
  limited range, or a custom matrix). A1 as a source too, and A1 and A8 masks.
- Every destination format except the sub-byte and CLUT ones, with RGB-to-YUV
  conversion, 4:2:2 and 4:2:0 chroma downsampling, the 4x4 ordered dither and
  exact byte strobes on both planes.
- Area scaling from 1/16x to 16x with the 1.24 inverse scale factor and 5.24
  fragment phase, and 64-phase polyphase filtering with 8 horizontal and 4
  vertical taps up to step 2.0. The polyphase filter takes quarter values (2
  fraction bits) from the CSC and from the horizontal pass, so sharpened taps
  do not amplify 8-bit roundings. Filter support and chroma are over-fetched
  so every tile stands alone.
- CLUT, filter coefficients and the custom CSC loaded per job into a per-queue
  table store, copied into pipe banks tagged with queue and load number.
- Source pattern repeat for every mode, every source format and scaled
  sources. A rect of up to 64 pixels whose rows wrap inside a tile row is read
  once per tile row and replayed by the unpack (or as the two pieces a row
  uses where it wraps once and they read fewer beats), and a wrapping row of a
  YUV420_2P rect is split into pieces (rects wider than 1,024 pixels in
  slices, wider than 128 in rotation and serialized tiles). The unpack keeps
  the chroma rows of both pieces of a split row, and all chroma rows of a
  rect of at most three, so these are not read again.
- Tiles sized so that no tile plans more than 16 KB of reads over all its
  streams and planes, which a simulation check in the walker sums on every
  tile of every test.
- Overlapped same-surface jobs, chroma planes included: translations in the
  scan order the overlap needs at full speed, every other overlapped job (and
  every read back of a YUV422 or YUV420_2P destination) serialized tile by
  tile behind a write fence, beside other queues that keep running.
- Porter-Duff (13 rules) on premultiplied or straight operands with global and
  mask alpha, held to 1 LSB of double precision, ROP3 with an 8x8 brush, and
  fill.
- Up to four clip rectangles, whose tiles are charged to the scheduler and
  the byte buckets only for the pixels the rectangles let through,
  completion records written only after every write response of the job,
  and an ABORT that meets a record decided by a fixed cycle rule.
- Read port with 96 outstanding 128-byte bursts and buffer space reserved
  before every request; write port with 32 outstanding bursts.
- Read and write bus errors, illegal descriptors and software abort end only
  the queue's own job.
- Bandwidth regulation in the AXI QoS fields (`o_rd_arqos`, `o_wr_awqos`).
  Each queue has a byte bucket in itb_qos, topped up by BW_RATE every 256
  cycles up to BW_DEPTH and charged with its tile reads and writes and its
  descriptor, table and record bursts. In MARK a queue's bursts carry
  QOS_OVER while its bucket is below zero and QOS_IN otherwise, raised to the
  highest value of the queues whose work waits behind them on the same read
  ID or the write channel. In CAP the scheduler also gives the queue no tile
  while its bucket is below zero. WR_CAP caps a queue's outstanding write
  bursts as RD_CAP caps its reads. At their reset values (mode OFF, QoS 0,
  WR_CAP 28) every burst carries QoS 0 and nothing is held back except by
  WR_CAP, which costs the fairness tests some of their bytes moved (Known
  issues).

## Repository

| Path | Contents |
| --- | --- |
| `rtl/` | RTL: `itb_top.sv`, units in `rtl/units`, shared package, FIFOs and RAM wrappers in `rtl/common`, simulation models of the ASAP7 RAM macros in `rtl/macros`; file lists `rtl/itb.f` and `rtl/itb_macros.f` |
| `include/itb_regs.h` | Register and descriptor header for software |
| `dv/` | Top-level testbench (`dv/tb`), unit testbenches (`dv/unit`), formal proofs (`dv/formal`), mutants (`dv/mutants`), coverage (`dv/coverage`), NumPy and ffmpeg checks (`dv/model`) |
| `doc/` | Interface specification, architecture, design review, verification plan, implementation on ASAP7 |
| `syn/` | OpenROAD flow configuration, constraints and the elaboration check |


## Running

The test command is `make test`. It builds the unit testbenches and the
top-level testbench once, with assertions and Verilator line and user
coverage, runs every unit bench and every test of `dv/tests.list`, the longest
first, prints one line per test and ends with `N passed, N failed`. The tests
named in `dv/model/dumped.list` dump their jobs at the seed the line names or
else at their first seed, and the NumPy and ffmpeg checks judge the dumps
after the last test. `make coverage`
reads the coverage data of the last full `make test` of the same tree and runs
`make test` first otherwise. The instrumented build runs the top-level tests
about 1.2 times slower than a plain one, so one build serves both.

CI runs `bash .ci/run`. It installs what the checks use and starts `make
formal` with half as many jobs as there are cores at normal priority, because
the proof time boxes are wall-clock, `make test` with as many jobs as there
are cores a step below it, and `make lint` and `make elab` at low priority.
`make mutants` starts when `make test` is done, with the rows judged by a
proof first, so that their wall-clock limits hold, and `make coverage` follows
`make test` and reads its data, so no test runs twice. The log shows
each suite's output with its wall and CPU time and the total, and ends with
`N passed, N failed`. Verilator builds go through `dv/build.sh`, which
recompiles only the generated files that changed, so a mutant copy rebuilds
from the objects of the test build.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the shipped design |
| `make elab` | Yosys (`read_slang`): no latch, combinational loop, undriven or multiply driven net |
| `make test` | Unit testbenches and the top-level tests of `dv/tests.list`, with assertions and coverage on, and the NumPy and ffmpeg checks of the dumped jobs |
| `make perf` | The throughput tests of `dv/perf.list` |
| `make formal` | SymbiYosys proofs side by side, each with a time box in its sby file, and the Verilator run of their concurrent copies |
| `make coverage` | Line, branch and test-plan cover-point coverage of the last full `make test` (run first when that run is missing or stale) |
| `make mutants` | The deliberate test bugs of `dv/mutants/mutants.tsv`, each applied to a copy |
| `make synth`, `make sta`, `make pnr` | The OpenROAD flow on ASAP7 (outside CI); `UNIT=<module>` selects one block, `make sta` times a synthesized block at both corners before placement |
| `make stitch` | The synthesized units linked under `itb_top` and timed in OpenSTA at the slow corner, for the paths between units (outside CI) |
| `make layout-table` | The README row of a laid-out block read from the flow's reports (fails on a missing figure) |
| `make gl` | Gate-level runs of one unit's netlist (outside CI): the Icarus reset check from X (control outputs known after reset and while idle, and a register write and read on itb_top), then the jobs of `dv/gl/tests.list` on itb_top with the netlist in place of the unit's RTL |
| `make equiv-csc` | eqy between the six-stage itb_unpack_csc with its lane blocks and the CSC of 6392423 behind one input stage, read from git (outside CI; fails, Known issues) |

Tools used: Verilator 5.052, slang 11, Yosys 0.69 with `read_slang`,
SymbiYosys, Python 3 with NumPy, ffmpeg, OpenROAD-flow-scripts with ASAP7.

## Measured results

Figures below are from the runs named in the first column, on Verilator
5.052. Throughput is output pixels divided by the cycles from the doorbell
write to the completion interrupt, with the memory model at a fixed 200-cycle
read latency and no back-pressure.

| Measurement (make target, test) | Result | Target |
| --- | --- | --- |
| ARGB8888 copy 1280x720, seeds 1 to 5: destination base page aligned, at 0x7EC and 0xEF0 into a page, and at two random 4-byte offsets with the rect at x 340 and x 4 of a wider surface (`make perf`, `perf_copy`, each seed run alone at bf3c4a2) | 3.97, 3.95, 3.97, 3.94 and 3.93 px/clk | 3.6 |
| ARGB8888 fill 1280x720, seeds 1 to 5 as above (`make perf`, `perf_fill`, at bf3c4a2) | 3.99, 3.97, 3.99, 3.95 and 3.94 px/clk | 3.6 |
| SRC_OVER of two sources 1280x720, seeds 1 to 5 as above, seed 3 with the sources at 0x874 and 0xFEC (`make perf`, `perf_src_over`, at bf3c4a2) | 3.80, 3.81, 3.80, 3.79 and 3.78 px/clk | 3.4 |
| 90-degree rotation with 2:1 downscale from two-plane 4:2:0 (`make perf`, `perf_rotate_420`, `perf_rotate_420_unaligned`, at cff5c37, and the two tests run alone at 42253f4 and bf3c4a2) | 3.72 px/clk aligned, 2.90 at an unaligned x | 2.8 |
| The same job from an ARGB8888 source (`make perf`, `perf_rotate`, `perf_rotate_unaligned`, at cff5c37) | 1.99 px/clk aligned, 1.59 at an unaligned x | none, the read port caps ARGB8888 at 2.0 |
| 8:4:2:1 best-effort shares over 300,000 cycles on a mix of ARGB8888 copies, fills, SRC_OVER, rotations and downscales that moves at least 21 B/clk, the rate below which the test fails (`make test`, `perf_fairness` seed 1, at f2a295b) | 53.44 / 26.63 / 13.26 / 6.67 %, 31.4 B/clk moved | within 5% of 53.33 / 26.67 / 13.33 / 6.67 % |
| The same, `perf_fairness` seed 2 (`make test` at 0221a16, `make perf` after it) | 53.35 / 26.66 / 13.30 / 6.69 %, 30.7 B/clk moved | within 5% of 53.33 / 26.67 / 13.33 / 6.67 % |
| The same, `perf_fairness` seed 3 (`make test` at 0221a16, `make perf` after it) | 53.31 / 26.68 / 13.36 / 6.66 %, 31.0 B/clk moved | within 5% of 53.33 / 26.67 / 13.33 / 6.67 % |
| The same, `perf_fairness` seed 4 (`make test` at 0221a16, `make perf` after it) | 53.34 / 26.72 / 13.34 / 6.59 %, 30.5 B/clk moved | within 5% of 53.33 / 26.67 / 13.33 / 6.67 % |
| The same on fenced jobs of one to six tiles, a mix moving at least 21 B/clk (`make test`, `perf_fairness_short` seed 1, at f2a295b) | 53.25 / 26.63 / 13.35 / 6.77 %, 23.6 B/clk moved (27.6 before the best-effort hold) | within 5% of 53.33 / 26.67 / 13.33 / 6.67 % |
| The same, `perf_fairness_short` seeds 2, 3 and 4 (`make test` at 0221a16, `make perf` after it) | 53.44 / 26.61 / 13.31 / 6.64 %, 53.28 / 26.67 / 13.41 / 6.64 % and 53.24 / 26.66 / 13.37 / 6.73 %, 22.0, 22.9 and 22.7 B/clk moved | within 5% of 53.33 / 26.67 / 13.33 / 6.67 % |
| The same on 1280x720 jobs drawn from every operation, source and destination format, some scaled or rotated, with no bytes-per-clock floor (`make perf`, `perf_fairness_slow` seeds 1 to 8, at cc31dc2) | every share within 5% on every seed, weight-1 6.43 to 6.69 %, 8.4 to 18.3 B/clk moved, weight-1 tiles of 2.9 to 20.8 KB | within 5% of 53.33 / 26.67 / 13.33 / 6.67 % |
| The same with the weight-1 ring holding only blends of two CLUT8 sources under an A8 mask onto ARGB8888, 29,440-byte tiles (`make perf`, `perf_fairness_slow_tile` seeds 1 to 6, at cc31dc2) | weight-1 6.65, 6.88 and 6.44 % at 11.8, 9.1 and 18.3 B/clk on seeds 1 to 3; 6.16, 6.21 and 6.29 % at 15.9, 17.3 and 18.7 B/clk on seeds 4 to 6; missed, see known issues | within 5% of 6.67 % (6.33 %) |
| Real-time doorbell to first surface read, 15 queues on 1/16 ARGB8888 downscales (`make test`, `perf_rt_latency`, in `bash .ci/run` at 20da7dc; 544 at f2a295b and cff5c37) | 583 cycles worst of 16 | 2,500 |
| The same with the background on CLUT8, mono-1, A8 and ARGB8888 sources (`make test`, `perf_rt_latency_src`, in `bash .ci/run` at 20da7dc; 564 at f2a295b and cff5c37) | 652 cycles worst of 16 | 2,500 |
| Two best-effort queues of weight 4 on 1280x720 ARGB8888 copies, one queue's copies clipped to their left and right 160 columns, 300,000 cycles from cycle 10,000 (`make test`, `charge_clip_share` seeds 1 and 2, in `bash .ci/run` at 20da7dc) | 49.88 / 50.12 % on both seeds, 23.6 B/clk moved (37.34 and 36.99 % for the clipped queue when every pixel of the clip box was charged, at 5eb3ea8) | within 5% of 50 % |
| A best-effort queue in CAP beside three backlogged queues weighted 8:4:2, 300,000 cycles (`make test`, `qos_cap_fairness` seeds 1 to 4, at b6b9cda) | the three within 0.9% of their 8:4:2 shares; the capped queue's bytes reach at most 86.8 to 97.2% of BW_RATE x cycles / 256 + BW_DEPTH + its largest tile charge; 30.2 to 31.4 B/clk moved, longest stretch without traffic 227 to 358 cycles | shares within 5%, capped bytes within the bound, engine busy |
| The same with the capped queue on short fenced jobs (`make test`, `qos_cap_fairness_short` seeds 1 to 4, at b6b9cda) | shares within 0.5%, capped bytes at most 94.9 to 97.6% of the bound, longest stretch without traffic 217 to 287 cycles | as above |
| Real-time doorbell to first surface read beside a queue marked QoS 1 and a QoS 6 queue, memory starving values below 2 (`make test`, `qos_rt_starve` seed 1, at 0f3c8d6) | 3,607 cycles worst of 8 (706 without the marked queue), 0.191 jobs per 1,000 cycles (0.373 without it); missed, see known issues | 2,500 cycles |
| Write bandwidth of a queue beside a queue whose writes go to a slow address range at WR_CAP 8 (`make test`, `qos_wr_cap` seed 1, at b6b9cda) | 3.73 B/clk written (6.49 with the slow queue at WR_CAP 28, 10.61 alone) | keeps writing |
| AR and AW QoS values against the checker's model of the buckets and the inheritance rule, four queues in MARK and CAP (`make test`, `qos_mark_check` seeds 1 to 4 under QoS priority, `qos_mark_check_starve` seeds 1 and 2, `qos_mark_id0` seeds 1 and 2, at 5ebe74c) | every burst exact, 2,400 to 4,300 bursts a seed | exact |
| Real-time first read beside a slow job with a fence-waived younger job (`make test`, `fence_waive_slow`, at f2a295b and cff5c37) | 583 cycles | 2,500 |
| Queue switch between two queues running copies (`make test`, `queue_switch`, at f2a295b and cff5c37) | longest write gap 126 cycles over 82 switches inside jobs | below one read latency (200) |
| The same with four fence-waived 512x24 ARGB8888 copies a queue onto destinations off a 128-byte line (`make test`, `queue_switch_unaligned` seeds 1 to 4, at 887f324, seed 1 again at 0f3c8d6) | longest gap between W beats while both queues have work 8 cycles on every seed (240, 198, 233 and 213 with the columns of b908d73) | below one read latency (200) |
| Lone 16-row copies at every 4-byte offset in a 128-byte line, widths 500 to 1,100, and right-to-left translations (`make test`, `column_align` seeds 1 to 3, at 0f3c8d6) | longest W gap inside a job 14 (ARGB8888), 15 (RGB888), 21 (RGB565), 41 (A8), 126 (YUV422) and 146 cycles (YUV420_2P), right to left 17 cycles in slices and 176 in rotation tiles (198 to 235 cycles on RGB888, RGB565, A8 and YUV with the columns of b908d73) | below one read latency (200) |
| A 4:2:0 queue and an ARGB8888 queue alternating (`perf_alternate_420` seed 1 alone, from the `make test` build, at 1e08f9d and c1c6096) | 3.72 px/clk, longest write gap 144 cycles (564 at 0221a16, before design review U10) | below one read latency (200) |
| The same on 1280x22 jobs, whose slice columns end in a one-row slice (`make test`, `alternate_420_wide`, at 6c543b8) | 3.88 px/clk, longest write gap 156 cycles | below one read latency (200) |
| Copy beside a serialized overlapped job (`make test`, `overlap_beside_copy`, at f2a295b and 6c543b8) | 2.82 px/clk, 3.21 alone | half the rate alone |
| Narrow ARGB8888 patterns repeated across 1280x720, widths 1, 3, 9 and 64 (`make perf`, `perf_repeat_narrow` seeds 1 to 4, run alone at 3e4f1c9) | 3.76, 3.97, 3.96 and 3.85 px/clk in mode 0, 2.77 in mode 1 at every width | 2 px/clk in mode 0 |
| The same at 256x64, width 1 (`make test`, `repeat_narrow_short`, at cff5c37) | 2.78 px/clk mode 0, 2.22 rotated | 2 px/clk in mode 0 |
| Source bytes read per 32x32 destination block of a REPEAT job (`make test`, `repeat_narrow` seeds 1 and 2, at 6c543b8) | 2,021 bytes worst, slowest job 1.01 and 0.99 px/clk | 16,384 |
| Worst planned tile read bytes, summed over every stream and plane by the walker's tile read check: steps 3.9, 7.5 and 15.99 from four formats, two sources under an A8 mask, 64-pixel patterns rotated (`make test`, `tile_bound` seed 1, the same on seed 2 at 0221a16) | 10,624 bytes | 16,384 |
| The same for a serialized REPEAT job on its own surface (`make test`, `tile_bound_serial`) | 3,584 bytes | 16,384 |
| The same for rotated SRC_OVER of two repeated YUV420_2P rects of 1,025 to 1,279 pixels at an odd x, modes 1 and 3, unscaled and 2:1, with and without an A8 mask (`make test`, `tile_bound_repeat_split` seed 1, at 1c0dcc8 and 0221a16) | 4,736 bytes (8,608 while each piece of a split row took its chroma rows again) | 16,384 |
| The same for rects of 128 to 1,024 pixels, also upscaled through the polyphase filters and from four-row rects (`make test`, `tile_bound_repeat_wide`, at 1c0dcc8) | 9,152 bytes (12,128 while four-row rects took their chroma rows again at every wrap) | 16,384 |
| The same for two such rects of 520 to 1,100 pixels in a serialized job under an A8 mask (`make test`, `tile_bound_serial_wide`, at 1c0dcc8) | 5,184 bytes | 16,384 |
| Two ARGB8888 sources upscaled through the polyphase filters under an A8 mask, without REPEAT (`make test`, `tile_bound_poly` seeds 1 and 2) | 14,944 bytes | 16,384 |
| Serialized REPEAT blends of two sources at a step of 15.99, on one-pixel tiles (`make test`, `tile_bound_serial_steep` seed 1, at 1c0dcc8 and 0221a16) | 5,632 bytes, and 5,952 on seed 2 at 0221a16 | 16,384 |
| The same onto a YUV420_2P destination, whose tiles keep TS = 2 (`make test`, `tile_bound_serial_steep_yuv` seeds 1 to 3, at 1c0dcc8) | 12,608, 12,736 and 12,032 bytes, in the blends of 64-pixel ARGB8888 rects; the blends of two 700-pixel YUV420_2P rects plan 10,080, 10,208 and 10,080 (`+TILE_JOBS`), where they planned up to 19,520 while each piece of a split row took its chroma rows again | 16,384 |
| The same for two repeated YUV420_2P rects of 127, 98, 112 and 128 pixels, four rows high at an odd y, at step 16 onto their own YUV420_2P surface (`make test`, `tile_bound_u6` seeds 1 and 2, at 1c0dcc8, seed 1 only after 0221a16) | 7,104 bytes (127 pixels), 6,912, 5,056 and 4,480 | 16,384 |
| The same jobs on rects six rows high, whose four chroma rows are taken again after each wrap (`make test`, `tile_bound_six_rows` seeds 1 and 2, at 1c0dcc8, seed 1 only after 0221a16) | 13,184 bytes (127 pixels), 11,776, 11,136 and 6,912 | 16,384 |
| A 1,100-pixel YUV420_2P pattern repeated across 1920x8 at rect x 7 and 1920x10 at x 6, 200-cycle latency (`make test`, `repeat_yuv_1k` seed 1, at 1c0dcc8) | 2.81 (odd x) and 3.05 px/clk, 16,864 luma and 17,152 chroma bytes read at the odd x (2.71 and 3.01 px/clk and 20,224 chroma bytes before the tail of a split row kept its chroma rows beside the lead's, in a row that named neither the rect x nor the second height, which the run draws at random) | none |
| An ABORT landing in each cycle from 4 before to 4 after the record enters the write buffer (`make test`, `abort_record_race` seeds 1 to 3) | ABORT syndrome and no record up to the cycle of entry, record and no syndrome from the next cycle on | exactly one of the two |
| Rotation buffer, every mode (`make test-unit`, rot bench) | 4.0 px/clk in and out | 4 |
| Compositor, SRC_OVER with mask (`make test-unit`, comp bench) | 4.0 px/clk | 4 |
| Packer, slice rows and 32x32 tiles of every destination format, aligned and unaligned (`make test-unit`, pack bench) | 4.00 px/clk, 3.66 on YUV422 and YUV420_2P tiles that carry the extra chroma column | 4 |
| Area scaler on the tiles the walker cuts: step 2 on 32x32 and 16x16 tiles, step 1/2 on 32x32 tiles, unscaled 512x8 slices (`make test-unit`, scale bench, at 42253f4) | 7.95 and 7.79 in, 2.00 and 1.95 out, 4.00 out, 4.00 in and 3.99 out px/clk | 8 in, 4 out |
| Polyphase scaler, step 1/2 horizontal and on both axes and step 3/4 on 32x32 tiles, step 2 on both axes on 16x16 tiles (`make test-unit`, scale bench, at 42253f4) | 1.88, 1.88, 1.86 and 0.84 out px/clk | 2 |
| BLEND against double precision (`make test`, `model_composition`) | within 1 LSB on every dumped job, with the allowances under known issues | 1 LSB |
| CSC and scaling against double precision (`make test`, `model_csc`, `model_scaling`, `model_polyphase`) | within 2 LSB on every dumped job, `poly_sweep` seeds 1 to 3 (384 polyphase jobs with every CSC selection and sharpened taps) within 1 LSB | 2 LSB |
| Serialized jobs onto every destination format and YUV read backs against double precision (`make test`, `model_dst_serialized`) | every dumped job within its limit | as above |
| Rotation and flips against ffmpeg (`make test`, `model_ffmpeg`) | exact on every dumped job | exact |
| YUV conversion against ffmpeg at the specified chroma siting (`make test`, `model_yuv_source`, `model_yuv_destination`) | within 1 code on 36 source and 32 destination jobs of YUV444, YUV422 and YUV420_2P | 2 codes |
| Line and branch coverage (`make coverage`, in `bash .ci/run` at 20da7dc) | 95.8% (3,417 of 3,669 lines, 5,510 of 5,646 branches) | 90% |
| Test-plan cover points (`make coverage`, at 20da7dc) | 46 of 46 hit | all |
| Formal proofs (`make formal`, in `bash .ci/run` at 20da7dc) | 20 of 20 pass (19 proofs and the Verilator run of their copies; bounded ones in `dv/formal/README.md`), the longest `itb_sched.sby progress` at 220 s on yices (1,444 s on bitwuzla at f96d0f4 beside two layouts) | all |
| Mutants (`make mutants`, in `bash .ci/run` at 20da7dc) | 57 rows: 49 killed (M61 to M63 of itb_qos by its proof), 4 proved equivalent (M60 by eqy, M31, M46 and M50 by SymbiYosys miters), M22 waived with its reason (`dv/mutants/mutants.rst`), and M32, M45 and M55 gone, because their lines left the walker and unpack chroma trackers with the held-row change of ec296bb | all killed or proved equivalent, at most 2 waived |
| `bash .ci/run` on a clean clone of 20da7dc, `env -i PATH="$PATH" CI=true bash .ci/run` on eight cores, alone on the machine | 1,496 s (25 minutes), 9,263 CPU s: test 1,090 s, formal 220 s, elab 246 s, lint 134 s, then mutants 405 s and coverage 21 s; 319 passed, 0 failed, two known failures (`qos_rt_starve_s1.first_read` and `.job_rate`). At f96d0f4, beside two layouts for its first 30 minutes, it took 3,061 s and 14,114 CPU s | 30 minutes on eight cores |
| The same on two cores, `env -i PATH="$PATH" CI=true taskset -c 0,1 bash .ci/run` on a clean clone of 2192b7b, alone on the machine (not run at 20da7dc) | 7,640 s (127 minutes), 14,878 CPU s: test 6,466 s, formal 2,251 s, elab 582 s, lint 193 s, then mutants 1,174 s and coverage 34 s; 312 passed, 0 failed, the two known failures. At f2e7e0b it took 4,392 s and 8,634 CPU s; missed, see known issues | 90 minutes on two cores |

### Implementation on ASAP7

Every unit is synthesized whole and timed at both corners before placement
(`make synth UNIT=<unit>` then `make sta UNIT=<unit>`, 600 MHz). The
constraints in `syn/constraints.sdc` split every path between two units at
the ports, so a unit that closes on its own also closes the paths into and
out of it, and `make stitch` times the paths between the units of the whole
engine. "With placement margin" adds 100 ps to the setup uncertainty of a
unit with RAM macros and 50 ps to one without. Hold is timed without hold
buffers and with the minimum input delay of -10 ps, and every negative hold
path starts at an input or ends at a RAM macro pin, which clock-tree
synthesis repairs. Every row was synthesized and timed at the commit it names
(`make synth` and `make sta`, each with `JOBS=1`, and `JOBS=2` for
itb_walk), which holds the unit's present RTL. After 196d095 itb_walk_area
gained only a reset input for its assertions, which synthesis does not read. The constraints, the margin and the history of
each figure are explained in [doc/implementation.rst](doc/implementation.rst).

| Unit | Cells | Area (um2) | RAM macros | Worst setup slack, slow corner | With placement margin | Worst hold slack, fast corner | RTL |
| --- | --- | --- | --- | --- | --- | --- | --- |
| itb_regs | 44,427 | 5,842 | 0 | +131 ps at `o_axil_wready` | +81 ps | -38 ps | 93aec6b |
| itb_desc | 68,092 | 35,515 | 8 | +269 ps at the abort flags `aborted_r`, from the ring's oldest-job register `o_old` | +169 ps | -80 ps | 52380c4 |
| itb_sched | 21,211 | 2,446 | 0 | +151 ps at the armed grant mask `armed_r` | +101 ps | -28 ps | 93aec6b |
| itb_qos | 12,764 | 1,546 | 0 | +172 ps at the descriptor and record charge sums `bus_sum_r` | +122 ps | -29 ps | 93aec6b |
| itb_walk | 222,811 | 35,759 | 38 | +144 ps at the mapping span's vertical extent `ext_v_lo_r`, from the plan's `o_feed_ih`; the clip area count of the charge (itb_walk_area, 21,578 cells) keeps +385 ps | +44 ps | -80 ps | 196d095 |
| itb_rdma | 79,051 | 25,197 | 53 | +166 ps at the descriptor charge `o_desc_charge_valid` | +66 ps | -33 ps | 9c2580a |
| itb_unpack | 273,846 | 39,987 | 27 | +128 ps at the window's beat slot `o_first` of itb_unpack_slots, from `i_px_ready` | +28 ps | -80 ps | d3fd2f8 |
| itb_unpack_mask | 27,058 | 3,512 | 0 | +168 ps at `o_row_ready` | +118 ps | -20 ps | 93aec6b |
| itb_scale | 298,436 | 40,328 | 10 | +148 ps at the horizontal multiplier bank `u_h_mul` | +48 ps | -25 ps | 93aec6b |
| itb_rot | 10,632 | 3,788 | 8 | +266 ps at `o_cmd_ready` | +166 ps | -19 ps | 93aec6b |
| itb_comp | 126,659 | 16,615 | 0 | +154 ps at the blend's source product `src_prod8_r` | +104 ps | -17 ps | 93aec6b |
| itb_pack | 119,829 | 16,779 | 8 | +126 ps at `o_treq` | +26 ps | -28 ps | 93aec6b |
| itb_wdma | 47,963 | 7,178 | 7 | +165 ps at the record charge `o_rec_charge_valid` | +65 ps | -62 ps | 93aec6b |

`make stitch` links the netlists of all thirteen units, itb_qos among them,
under itb_top and names the paths of bandwidth regulation in its report. It
has not been run whole at the present RTL (Known issues). Three runs at
f06e9d3 each took the synthesized netlists of part of the units and kept the
rest as black boxes (`make stitch BUILD=<folder>`, with only those netlists in
the folder). The first took the control units (itb_regs, itb_desc, itb_sched,
itb_qos, itb_walk, itb_rdma and itb_wdma), the second the pixel path without
itb_unpack and itb_scale (itb_rdma, itb_unpack_mask, both itb_rot, itb_comp,
itb_pack and itb_wdma), and the third itb_walk with itb_comp and itb_pack. No
endpoint fails in any of them. The worst path, +90.1 ps, is inside itb_walk,
from the front end's queue register into its near edge `fe_near_x_r`.

| Path of bandwidth regulation | Least slack | Endpoint |
| --- | --- | --- |
| `i_rd_arready` through itb_rdma's descriptor charge into itb_qos | +777.2 ps | charge sum `bus_sum_r` |
| `i_wr_awready` through itb_wdma's record charge into itb_qos | +744.6 ps | charge sum `bus_sum_r` |
| QoS values of itb_qos into itb_rdma | +771.4 ps | ARQOS register `o_rd_arqos` |
| QoS values of itb_qos into itb_wdma | +922.2 ps | inherited value `inherit_r` |
| Cap flags of itb_qos into itb_sched | +612.4 ps | armed grant mask `armed_r` |

The least slack between two units is below. Units that no run took
together were not timed against each other: itb_unpack and itb_scale with
any unit, itb_walk with itb_rot and itb_unpack_mask, and itb_desc with
itb_pack. At 0221a16 the least of those pairs was +438.4 ps, from itb_scale
to itb_unpack.

| Driver | Receiver | Least slack |
| --- | --- | --- |
| itb_walk | itb_sched | +362.4 ps |
| itb_regs | itb_sched | +421.1 ps |
| itb_qos | itb_sched | +612.4 ps |
| itb_rdma | itb_desc | +619.5 ps |
| itb_pack | itb_wdma | +664.9 ps |
| itb_comp | itb_pack | +705.6 ps |
| itb_comp | itb_unpack_mask | +729.6 ps |
| itb_wdma | itb_desc | +736.4 ps |
| itb_regs | itb_qos | +740.6 ps |
| itb_walk | itb_rdma | +761.0 ps |
| itb_desc | itb_walk | +792.6 ps |
| itb_desc | itb_wdma | +848.4 ps |
| every other timed pair | | +898.5 ps or more |

At the ports the least slack is +131.0 ps, from itb_regs to `o_axil_wready`,
then +277.6 ps from itb_rdma to `o_rd_arvalid` and +300.3 ps from
`i_wr_awready` into itb_wdma.

`make gl UNIT=<unit>` runs the reset check of the unit's synthesized netlist
from X in Icarus Verilog, then the jobs `gl_copy`, `gl_mask` and
`gl_rotate_420` on itb_top with the netlist in place of the unit's RTL. Every
run passed, in the same cycles and bursts as the RTL of its commit. The runs
of 77da85d to f06e9d3 took 2,016, 2,269 and 2,864 cycles, as did the RTL of
b066df3 and f06e9d3 and the itb_scale run of 42253f4, and those of 0221a16
took 2,105, 2,269 and 2,895 cycles. The three jobs leave bandwidth regulation
in mode OFF. On the testbench that `make gl UNIT=itb_qos` built, the tests
`qos_overdraw_floor`, `qos_cap_fairness_short`, `qos_mark_check` and
`qos_wr_cap` (seed 1) were also run by hand, and each passed in the same
cycles and bursts as the RTL. The netlist of the whole of itb_top has not been
run.

| Unit | Cells | Netlist RTL | Reset check from X | gl_copy | gl_mask | gl_rotate_420 | Testbench build |
| --- | --- | --- | --- | --- | --- | --- | --- |
| itb_regs | 44,427 | b066df3 | pass | pass | pass | pass | 117 s |
| itb_desc | 68,092 | 52380c4 | pass | pass | pass | pass | 184 s |
| itb_sched | 21,211 | b066df3 | pass | pass | pass | pass | 101 s |
| itb_qos | 12,764 | 796755c | pass | pass | pass | pass | 82 s |
| itb_walk | 222,811 | 196d095 | pass | pass | pass | pass | 445 s |
| itb_rdma | 79,051 | b066df3 | pass | pass | pass | pass | 205 s |
| itb_unpack | 273,846 | d3fd2f8 | pass | pass | pass | pass | 880 s |
| itb_unpack_mask | 27,058 | 0221a16 | pass | pass | pass | pass | 145 s |
| itb_scale | 298,436 | 42253f4 | pass | pass | pass | pass | 609 s |
| itb_rot | 10,632 | 20fdf99 | pass | pass | pass | pass | 145 s |
| itb_comp | 126,659 | 0221a16 | pass | pass | pass | pass | 444 s |
| itb_pack | 119,829 | 0221a16 | pass | pass | pass | pass | 289 s |
| itb_wdma | 47,963 | 20fdf99 | pass | pass | pass | pass | 134 s |

itb_unpack_csc is split into eight itb_unpack_csc_lane blocks, so that no
block is above the 60,000 cells the flow lays out in one run. The lane row comes from `make synth` and `make
sta` with `UNIT=itb_unpack_csc_lane`, and the CSC row from
`UNIT=itb_unpack_csc`, where synthesis keeps the lanes as modules of their
own and the block is timed whole. Of its 133,056 cells, 26,358 are the
parent's own (each lane instance counted as one), with 3,433 um2. The
negative hold of both rows is an input into a flop under the minimum input
delay of -10 ps.

| Block | Cells | Area (um2) | RAM macros | Worst setup slack, slow corner | With placement margin | Worst hold slack, fast corner | RTL |
| --- | --- | --- | --- | --- | --- | --- | --- |
| itb_unpack_csc_lane | 13,301 | 1,632 | 0 | +305 ps at the lane sums `sum5_r` | +255 ps | -23 ps | d3fd2f8 |
| itb_unpack_csc | 133,056 | 16,515 | 0 | +255 ps at the low halves of `M * P` `bias_low2_r` | +205 ps | -14 ps | d3fd2f8 |

`make pnr UNIT=<block>` lays out one block with the flow's default
utilization (40%) and detailed routing capped at ten iterations, and `make
layout-table` reads its row. "Change" is the setup slack lost or gained from
`make sta` to the routed block. "Input hold" times the block's inputs against
a driver clocked at the least insertion of the blocks in this table (that of
itb_qos) plus 20 ps (`syn/layout.tcl`). Every row was laid out at the commit
it names, whose RTL of that block is the present one (for itb_walk_front up to
the reset input of itb_walk_area's assertions, which synthesis does not
read), under the minimum input delay of -10 ps, and the rows of 887f324,
d2fe20d, 52380c4 and 196d095 with the hold repair allowed up to 40% of the block's instances in buffers
(`syn/repair.tcl`). Blocks whose ports do not fit around a die of 40% ran at a
lower utilization (`CORE_UTILIZATION`): itb_qos at 20%, itb_desc_fault at 25%,
itb_walk_front and itb_walk_intake at 30%. Every block but itb_rdma_stream
routes every net with no DRC violation and no negative setup or hold between
its own flops at either corner. itb_walk_intake, itb_unpack_csc_lane and
itb_desc_fault close in full, the others do not (Known issues).

| Block | RTL | Cells | Area (um2) | RAM macros | Setup WC before placement | Setup WC | Change | Hold WC | Setup BC | Hold BC | DRC | Clock insertion WC | Clock insertion BC | Input hold WC | Input hold BC |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| itb_qos | 93aec6b | 14,781 | 1,670 | 0 | +172 ps | +104.1 ps | -68 ps | +38.8 ps | +356.9 ps | +5.2 ps | 0 | 133 to 161 ps | 77 to 96 ps | +54.2 ps | +23.9 ps |
| itb_rot | 93aec6b | 12,750 | 3,926 | 8 | +266 ps | +243.0 ps | -23 ps | +44.9 ps | +356.0 ps | +4.2 ps | 0 | 173 to 226 ps | 105 to 134 ps | +12.4 ps | -2.9 ps |
| itb_walk_cmds | 93aec6b | 35,479 | 5,410 | 0 | +116 ps | +36.6 ps | -79 ps | +36.7 ps | +270.5 ps | +1.8 ps | 0 | 207 to 244 ps | 121 to 147 ps | -20.9 ps | -22.6 ps |
| itb_unpack_mask | 93aec6b | 26,950 | 3,529 | 0 | +168 ps | +122.5 ps | -46 ps | +47.9 ps | +300.4 ps | +5.6 ps | 0 | 174 to 208 ps | 103 to 126 ps | +23.9 ps | -0.5 ps |
| itb_walk_front | 196d095 | 31,976 | 3,940 | 0 | +129 ps | +56.9 ps | -72 ps | +24.9 ps | +262.8 ps | +0.9 ps | 0 | 195 to 238 ps | 115 to 145 ps | -7.3 ps | -7.6 ps |
| itb_walk_intake | 887f324 | 8,095 | 945 | 0 | +168 ps | +197.9 ps | +30 ps | +41.6 ps | +340.0 ps | +3.5 ps | 0 | 116 to 140 ps | 63 to 81 ps | +83.9 ps | +42.3 ps |
| itb_unpack_csc_lane | d2fe20d | 14,435 | 1,705 | 0 | +305 ps | +171.6 ps | -133 ps | +43.1 ps | +381.4 ps | +5.4 ps | 0 | 118 to 143 ps | 66 to 85 ps | +81.6 ps | +39.8 ps |
| itb_desc_fault | 52380c4 | 14,537 | 1,538 | 0 | +325 ps | +18.9 ps | -306 ps | +46.4 ps | +369.3 ps | +7.5 ps | 0 | 117 to 141 ps | 64 to 79 ps | +89.4 ps | +47.7 ps |
| itb_rdma_stream | 93aec6b | 18,233 | 6,455 | 16 | +156 ps | -380.6 ps | -537 ps | +62.9 ps | +278.8 ps | -51.0 ps | 650 | 174 to 583 ps | 108 to 517 ps | -1.3 ps | -69.5 ps |

## Known issues

Each line names a failing check, a missed target or a limit of this release,
with its figure and cause, and says what was decided. Checks listed in
`dv/known_failures.list` are reported by CI as known failures and do not fail
it. The list names single checks, never a whole run or kind of check. A check
of one run is listed as `<run>.<check>` (for example
`qos_rt_starve_s1.first_read`). The test runner gives each `CHECK-PASS` or
`CHECK-FAIL` line of the testbench a result of that name, and any other
failure of the run still fails it. A dumped job is listed by its kind and job.

- `qos_rt_starve` (seed 1, listed in `dv/known_failures.list`) misses the
  real-time latency beside a queue marked low (`make test`). Under a memory
  model that starves QoS values below 2 while a queue at QoS 6 streams,
  real-time queue 0 waited up to 3,607 cycles from its doorbell to its first
  surface read, against 2,500, and 706 without the low queue (`make test` at
  0f3c8d6). Eight of its copies rung together ran at 0.191 jobs per 1,000
  cycles, against 0.373 without it and the 80% of that which the test asks.
  The figures move with the tile shapes of the other queues (4,709 cycles
  while the slice columns could end a few pixels wide, 4,453 at b6b9cda). Its descriptor data came back 216 cycles after each doorbell,
  and each of its read segments was accepted by the read DMA in the cycle it
  was offered, so the time is lost before its tile is walked. The likely cause
  is that the tile waits for a pipe behind the low queue's tiles, whose reads
  went out at QoS 1 before it arrived. The inheritance sets of the
  specification count only segments that the read DMA has accepted, and a
  burst already presented keeps its value, so nothing raises those reads.
  Every burst's value matched the QoS checker's model in that run. The
  specification is kept, so inheritance covers only bursts chosen after the
  real-time work is queued, and the remedy is left open (design review Q4).
- The QoS checker sees inheritance on some paths only rarely. In
  `qos_mark_check` seeds 1 to 4 (`make test`), 43 to 65 bursts of each seed
  carried a value inherited above their queue's own, most of them on the write
  channel and on ARID 1 and 3, none on ARID 2 and 4 and at most one on ARID 0.
  `qos_mark_id0`, which aims at ARID 0 with 32 jobs on each of eight queues,
  saw 4 there on seeds 1 and 2 (at 0f3c8d6).
  Every burst on those paths is still checked against the model, but a fault
  of their inheritance alone may go unseen. The write bursts of a queue after
  an ABORT or a bus error, up to the next end-of-job marker of each job
  parity, are checked against a range and not an exact value, because the
  cycle in which the write DMA takes the abort cannot be seen from outside.
- The 8:4:2:1 fairness target is met only where the engine moves enough bytes
  for one tile to be a small part of the weight-1 share. A queue's error over
  the window is up to one tile charge plus a quantum, and 5% of the weight-1
  share over 300,000 cycles is 1,000 bytes for every byte per clock moved, so
  the weight-1 queue can miss whenever the engine moves fewer than about
  (T + 1,024) / 1,000 B/clk, T being that queue's largest tile charge. For
  the 512x8 slices of a blend of two CLUT8 sources under an A8 mask onto
  ARGB8888 (29,440 bytes, 16 KB of them written) that is about 30 B/clk.
  `perf_fairness_slow_tile` (`make perf` at cc31dc2) gives the weight-1
  queue such blends beside a slow mix of every operation and format, and the
  weight-1 share was 6.16, 6.21 and 6.29 % at 15.9, 17.3 and 18.7 B/clk on
  seeds 4 to 6, against the 6.33 % that 5% of 6.67 % allows. Seeds 1 to 3 met
  it at 9.1 to 18.3 B/clk, and `perf_fairness_slow` seeds 1 to 8, whose
  weight-1 tiles were 2.9 to 20.8 KB, met every share at 8.4 to 18.3 B/clk.
  The shares of long runs hold. Meeting the target on slow mixes would need
  tiles well below the present 16 KB read and 16 KB write bounds, which costs
  the throughput targets their tiles, so the miss is listed and not mended.
- A job whose enabled clip rects are all empty still reads its sources over
  its whole window, because the walker cuts tiles by the window and the
  bounding box of the enabled rects, and an empty rect can still widen that
  box. In `charge_clip_exact` (`make test`) a read-back blend of this kind
  read 59,456 bytes and wrote none. The tiles are charged those reads and no
  destination bytes, as the specification says. Accepted, because nothing is
  written wrongly and no target applies.
- WR_CAP keeps write entries for other queues but does not keep their write
  bandwidth. In `qos_wr_cap` seed 1 (`make test`) a queue writing beside a
  queue whose writes go to a slow address range wrote 3.73 B/clk with the slow
  queue at WR_CAP 8, 6.49 at WR_CAP 28 and 10.61 alone, because write bursts
  leave the write buffer in the order the packer filled it. The specification
  allows this, and the fast queue keeps writing. A per-queue write buffer
  order is left for later.
- The best-effort refill waits up to 1,536 cycles for a queue with credit
  between two of its jobs, and the engine can stay idle for that time.
  `perf_fairness_short` meets its shares but moves 22.0 to 23.6 B/clk on seeds
  1 to 4, against 27.6 before the hold. A best-effort queue whose next job
  never starts delays the others by one hold, and the scheduler bench's
  stalled-queue phase saw a longest wait of 1,218 cycles for a grant there. A
  real-time queue whose bucket is negative waits for a held refill like any
  best-effort queue. A best-effort queue doorbelled while idle keeps part of
  its credit, so it holds the refill from the doorbell until its first tile
  (its descriptor and first read), and a busy queue that has spent its
  deficit waits for that time. With the hold, the younger fill of
  `abort_record_younger` first wrote 13 to 24 cycles after the older record
  and the copy of `cov_reset_drain` had no reads outstanding at the fill's
  first write, so both tests missed their own timing conditions. They now
  give the queue under test weight 16, and `abort_record_younger` runs at a
  150-cycle memory latency instead of 60. The limit was chosen from
  `perf_fairness_short` alone, on which 1,024 cycles left the weight-8 queue
  at 49.8 to 50.8 % on seeds 2 to 4. Accepted for this release, because the
  hold is what meets the shares of short fenced jobs and the specification
  sets no figure for the bytes moved. A queue holds only while its ring holds a
  job that the walker has not finished, so the last job of a ring, waiting for
  its writes and its record, holds nothing (design review U10).
- itb_sched has not been laid out again since its grant output was
  shortened. The grant was tested on the deficit registers and missed the 50
  ps placement margin by 19 ps at 1e08f9d and by 30 ps at b1781fe, kept 5 ps
  with the positive flags registered (c1c6096), and missed it by 3 ps at
  3bac8dc after the cap. At 895673f the pick is registered already masked with
  the pending and positive flags, and `o_grant_valid` keeps +126 ps with the
  margin (`make synth` then `make sta` with `UNIT=itb_sched`). The synthesized
  paths move by tens of picoseconds with small changes.
- A best-effort queue whose ring holds work banks every refill of its wait up
  to 256 KB and then keeps the turn until its deficit is spent, so it can hold
  the other best-effort queues back for as long as that bank takes to move
  (about 8,000 cycles at 32 B/clk), and refills past 256 KB are lost. The
  scheduler bench saw banks of up to 190 KB on the weight-8 queue with jobs of
  2 to 6 tiles and gaps of 150 to 450 cycles. Real-time queues bank nothing.
  Accepted, because without the bank rings of short jobs miss their shares
  (design review U3), and only a queue stalled with work in its ring reaches
  the ceiling.
- A REPEAT YUV420_2P rect of four or more chroma rows that wraps inside a
  tile still takes two chroma rows again after every wrap, because the unpack
  keeps all chroma rows only of rects of at most three. Rects of six rows at
  an odd y take four chroma rows in every six luma rows, and the blends of
  `tile_bound_six_rows` plan up to 13,184 bytes in a tile. Accepted, because
  that is within the 16 KB bound (design review U8). A fourth chroma slot
  would remove the extra rows if a later change needs the margin.
- At an unaligned x the 4:2:0 rotation is held by the queue's cap of 88
  outstanding read bursts (148 bursts per 1,024 output pixels, 86.4 in flight
  on average) and reaches 2.90 px/clk, only 3% above the 2.8 px/clk target
  (`perf_rotate_420_unaligned`). Accepted, because the target is met.
- The walker sends read segments through one output in dispatch order, so once
  a stream's 8-entry segment queue in itb_rdma is full, its next segment waits
  at the head of itb_rdma's segment skid buffer and holds back the other
  streams' segments (29% of cycles in `perf_rotate_420` with `+RDMA_STATS`,
  behind plane 0 bursts waiting for the queue cap). Accepted, because the
  throughput targets are met. Each plane 1 ring is built from eight 128x64
  register-file macros, not one 256x256 macro, because it is written and read
  in the same cycle. The area of the rings has not been measured, because no
  layout of a stream buffer has been run.
- Serialized REPEAT jobs above a step of 8 on other destinations run one
  destination pixel per tile, and each tile's reads wait for the write
  response of the tile before it. The four jobs of `tile_bound_serial_steep`
  (534 pixels) take 455,207 cycles on seed 1. Accepted, because no target
  applies and the result is the one the specification defines.
- YUV422 and YUV420_2P tiles that carry the extra chroma column reach 3.66
  px/clk at the packer input instead of 4, because a 32-pixel row then takes
  nine beats (pack bench). Accepted, because the column keeps every tile
  independent of its neighbours.
- The polyphase scaler misses its own 2 px/clk in two cases. A vertical step
  above 1 needs that many horizontal rows per output row, and the horizontal
  pass makes 2 px/clk, so step 2 on both axes gives 0.84 px/clk on the 16x16
  tiles that the walker cuts for that step. The horizontal window refills at
  every tile row, which gives 1.86 to 1.88 px/clk on 32x32 tiles. Accepted,
  because the specification sets no polyphase rate.
- A fence-waived job with table loads waits for the older job of its queue to
  retire before loading, which gives up the overlap the waiver allows.
  Accepted, because the queue's table slot must not change while the older
  job's tiles still copy from it.
- `abort_record_race` runs one job per run on a queue of its own. Applied to a
  copy with the record notice a cycle late and the earlier itb_desc, the test
  still passes, because that itb_desc moved a job it had already aborted to
  RECORD on the late notice, so the ABORT was lost without trace. It fails
  (assertion `a_retire_ok_recorded`) on the pairing of a late notice with an
  itb_desc that ignores notices of aborted jobs.
- The NumPy check allows 1 extra LSB on BLEND of a color-expanded (MONO)
  source, because the specified div255 expansion truncates, and does not judge
  the color of a straight output whose true alpha is within tolerance of 0. A
  ROP of operands known only within 2 LSB onto a destination other than
  ARGB8888 is checked against the range of results, which for XOR rules is
  loose. ffmpeg checks YUV conversion on unscaled copies and fills through the
  six presets. CUSTOM and NONE, scaled YUV sources, YUV blends, ROPs and read
  backs, and serialized jobs onto YUV destinations are judged by the NumPy
  model alone, and ffmpeg does not judge colors outside the RGB gamut.
  Accepted, because every one of these jobs is also judged bit-exactly by
  the reference model.
- The NumPy and ffmpeg checks judge each test of `dv/model/dumped.list` at
  the seed its line names or else at its first seed only. `repeat_yuv_small`,
  `repeat_yuv_wide`, `repeat_yuv_1k`, `tile_bound`, `overlap_beside_copy`,
  `src_random`, `random_mix` seeds 2 to 4 and most cover tests are judged by
  the bit-exact reference model alone. Accepted for this release.
- Mutant M22 is waived. It is shown equivalent only by assertion
  `a_counted_lane_written`, which is checked in simulation, and it changes
  stale lanes that reach the module's ports, so neither eqy nor the
  generated miter can prove it. The M46 proof assumes the callers' side of
  `a_slot_given` (a step follows a row with a source slot), and the M50
  proof assumes that table beats come in index order during a copy, that a
  take finds its table and that vertical reads go to the bank taken last.
  The M50 proof took 168 to 304 s on a loaded machine, against the 600 s
  limit of a proof row. M60 brings back the fault of M11 on the line that now
  picks the slice-row class, where the fault is equivalent and eqy proves it,
  so the row tests nothing of the slice-row table. The rows of M04 and M11
  were once moved to other lines when their own went, instead of leaving the
  table (`dv/mutants/mutants.rst`, Rows rewritten, redrawn and brought
  back). Mutant M24 names the compositor's `mask_take` line, which replaced
  the `o_mask_ready` line it was drawn on. Accepted: one waiver is within the
  two allowed, and the rows keep their history.
- The WR_CAP default of 28 moves the fair-share and real-time figures, though
  every target is still met. Run alone from the `make test` build,
  `perf_fairness` moves 28.1 and 29.4 B/clk on seeds 1 and 2 instead of 31.4
  and 30.7 (shares 53.40 / 26.56 / 13.33 / 6.71 % on seed 1, at 9dfe6f7 and
  e97e301), `perf_fairness_short` seed 1 moves 21.8 B/clk instead of 23.6
  with 52.87 / 26.95 / 13.58 / 6.60 %, and `perf_rt_latency` and
  `perf_rt_latency_src` take 555 and 583 cycles instead of 544 and 564 (at
  8aa137a). The cause is head-of-line blocking: write bursts leave the write
  buffer in order, so while the burst at its head belongs to a queue at its
  WR_CAP, no queue issues an AW, and the entries the cap keeps free stay idle.
  In `perf_fairness` the weight-8 queue is past 28 outstanding bursts for 35
  to 38% of its AW loads on seeds 1 and 2, and a copy without the cap check
  gives the figures of Measured results exactly. A default of 30 still moves
  28.1 B/clk. `perf_copy`, `perf_fill`, `perf_src_over` and both
  `perf_rotate_420` runs keep their figures. The default stays at 28 for this
  release, because it leaves four write entries to the other queues, as the
  bandwidth regulation asks, while 32 keeps every figure but leaves none. An
  AW choice that passes a capped head burst needs a write buffer that is not
  in order and is left for later. `perf_fairness` seeds 3 and 4 and
  `perf_fairness_short` seeds 2 to 4 have not been run with the cap.
- Formal: the itb_rdma_track (depth 12), itb_wdma_track (7), itb_wdma counts
  (9) and jobs (7), itb_rdma_route fields (10) and itb_rot (10) proofs are
  bounded, because induction did not close within the run budget
  (`dv/formal/README.md`, Bounded proofs). The itb_wdma job checks, which now
  include the record and abort rule, feed jobs of queues 0 and 1 only, and the
  itb_rdma AR field proof takes segments below 4 KB of at most 256 bytes.
  Accepted at these depths and sizes for this release.
- Formal: `itb_sched.sby legal` proves that a capped queue takes no quantum
  in the cycle after it is held, but not that its deficit does not rise a
  cycle later. PDR left that comparison of 16 deficits undecided at the
  1,800 s time box (895673f), so it runs only in the Verilator copy
  (`dv/formal/README.md`). Accepted, because the deficit changes only by a
  quantum, a clamp down to four quanta or a charge.
- `bash .ci/run` took 127 minutes on two cores (7,640 s and 14,878 CPU s at
  2192b7b, alone on the machine), past the 120 minutes a two-core runner
  allows and the 90 minutes aimed at. It has not been run on two cores since.
  At 20da7dc it took 1,496 s and 9,263 CPU s on eight cores alone on the
  machine (the earlier eight-core figure, 3,061 s and 14,114 CPU s at f96d0f4,
  ran beside two layouts). Since 2192b7b the progress proof runs on yices
  (220 s in that run, against 1,444 s on bitwuzla), the mutants take the
  itb_qos proof of `make formal` instead of proving it again, and the
  top-level model is compiled at -O2, about a tenth faster per test. The
  two-core time should fall by about the CPU saved, but until a two-core run
  shows it inside 90 minutes this stays a miss. The longest runs are the drain
  sweeps `abort_fetch_drain` (three seeds) and `fault_fetch_drain` (two),
  about 1,000 s together in the eight-core run, each sweep point a run from
  reset, then `perf_rt_latency_src` (174 s), `tile_bound_serial_wide` (139 s)
  and `column_align` (about 340 s for three seeds). No cut of the sweeps that
  keeps their cases was found, because their windows are calibrated from
  random latencies and any change of the traffic changes the case set.
- `make equiv-csc` (outside CI) does not pass. It compares the six-stage
  CSC with the five-stage CSC of 6392423 behind one input stage, and at
  d2fe20d eqy proved 752 of its 940 partitions and ended the other 188 in a
  base-case counterexample. These are mostly the lane copies of the matrix and
  the pixel (`luma2_r`, `chroma2_r`, `m2_r`) and the products that read them,
  because eqy pairs one gold net with one gate net while several gate flops
  hold the same gold bit. The rounding constant less `M * P` is cut into a
  shared input on both sides, because no solver here decided a 16 x 16 product
  against its two byte-wise halves within 15 minutes, so the split of `M * P`
  is checked only by the unpack bench's random custom matrices and the CSC
  top-level tests (`dv/formal/README.md`). Not fixed in this release.
- The release sign-off of `make pnr` is not met (Implementation on ASAP7).
  Nine blocks have been laid out under the minimum input delay of -10 ps:
  itb_qos, itb_rot, itb_walk_cmds, itb_unpack_mask and itb_rdma_stream at
  93aec6b, itb_walk_intake at 887f324, itb_unpack_csc_lane at d2fe20d,
  itb_desc_fault at 52380c4 and itb_walk_front at 196d095. Of these only
  itb_walk_intake, itb_unpack_csc_lane and itb_desc_fault close in full.
  - itb_walk_front meets setup and hold between its own flops and at its
    outputs at both corners (`make pnr` at 196d095, +56.9 ps at the slow
    corner), but misses hold at its inputs by 7.3 ps at the slow corner and
    7.6 ps at the fast corner, on the clip fields of the job RAM into the
    window-cut rects `u_area/single_r`, which pass one compare and select
    before their flops. It lost 72 ps of setup from `make sta`. One layout
    at this RTL was run, so the input hold miss is listed and not yet
    repaired.
  - itb_unpack_csc_lane lost 133 ps of setup from `make sta` and
    itb_desc_fault 306 ps (on the buffering of `i_beat_tag` across a die of
    25%), both far more than the 50 ps placement margin of a block without
    macros. Both keep positive setup after routing (+171.6 and +18.9 ps).
  - The least clock insertion of the table is that of itb_walk_intake (116
    ps at the slow corner, 63 ps at the fast one), below the itb_qos figures
    (133.18 and 76.69 ps) that `syn/layout.tcl` uses for input hold. Every
    row's input hold was timed against the itb_qos figures. Against the least
    they would fall by about 17 and 14 ps, which keeps the rows of 887f324,
    d2fe20d and 52380c4 positive and widens the misses below. The blocks of 93aec6b have not been
    re-timed, because their routed databases are not kept.
  - itb_qos and itb_walk_cmds lost 68 and 79 ps of setup from `make sta`,
    more than the 50 ps placement margin of a block without macros (itb_unpack_mask
    lost 46 ps), so that margin would round up to 80 ps. Both keep positive
    setup after routing (+104.1 and +36.6 ps). The margin has not been set
    again and no unit has been re-timed against it.
  - Hold at the inputs, against a driver clocked at the least insertion of
    the laid-out blocks plus 20 ps (`syn/layout.tcl`), misses in itb_walk_cmds
    by 20.9 ps at the slow corner and 22.6 ps at the fast corner, in itb_rot
    by 2.9 ps and in itb_unpack_mask by 0.5 ps at the fast corner. The flow's
    hold repair meets the -10 ps minimum input delay counted from the
    block's own reference flop, which allows for 30 ps between trees, while
    these blocks' flops see up to 70 ps more insertion than itb_qos, the
    least. A minimum input delay taken from the least insertion at each
    corner has not been tried.
  - itb_rdma_stream (16 macros) ended detailed routing with 650 violations
    after its ten iterations, -380.6 ps of setup at the slow corner and
    -51.0 ps of hold at the fast corner. Its macros' write clock arrives up to
    583 ps after the clock port against 244 ps at the reference flop, and the
    hold repair put chains of about 40 buffers on the fill data inputs into
    the macros' write-data pins (1,493 hold buffers in all), so the same
    inputs then miss setup. At 0221a16, under the earlier +50 ps minimum input
    delay, the block routed clean with +6.3 ps of setup. The clock tree of
    its macros has not been examined further.
  - itb_wdma was stopped in detailed routing twice (10,056 and 11,608
    violations after the first iteration). Its global route at 8cb3260 and
    40% utilization has no overflow on any layer (13.8% of the routing
    resources used, M2 at 31.5%), so the violations arise in detailed
    routing, around its seven fakeregfile_32x46 macros, whose 153 pins sit on
    one 16.8 um edge at a 0.096 um pitch, or in the pin access of the cells.
    The types of those violations have not been read, and no fix has been
    tried.
  - Not laid out: the scaler's coefficient store (itb_scale_coef, the only
    macros left in itb_scale), the unpack row queue, chroma and table blocks,
    the descriptor table block, itb_pack's macro block, the walker's other
    macro blocks, the largest logic-only modules of itb_walk, itb_unpack,
    itb_scale, itb_comp and itb_pack, itb_sched, itb_regs, the itb_unpack_csc
    parent, the itb_desc parent (where the halt rule lives, whose own logic
    cannot be laid out apart from its modules), the walker's context block and
    itb_wdma. No routed netlist has been through `make
    gl`. To be run in a later release.
- itb_scale misses hold by 16 ps at the fast corner before placement on 480
  of the 568 write-data pins of its coefficient RAM macros (320 horizontal,
  160 vertical), which the coefficient write-data register drives straight.
  The same pins keep +1,439 ps of setup at the slow corner, so hold buffers at
  clock-tree synthesis are expected to repair them, but no layout of the
  block has been run to show it (`make sta UNIT=itb_scale` at 42253f4). To be
  confirmed by a layout.
- itb_desc (67,925 cells), itb_rdma, itb_walk, itb_unpack, itb_scale,
  itb_comp and itb_pack are above the 60,000 cells that the flow here places
  and routes in one block, so they are to be laid out module by module. Each
  module inside them is below it. itb_unpack_csc, 125,647 cells before its
  split, now has eight lane blocks of 13,301 cells and 26,358 cells of its
  own (Implementation on ASAP7). A layout of the parent takes the lanes as
  abstracts (LEF and Liberty views of a laid-out lane), which the flow
  configuration here does not build yet.
- `make gl` has run on the synthesized netlist of every unit at its present
  RTL, and all pass: itb_desc at 52380c4, itb_qos at 796755c, itb_regs,
  itb_walk at 887f324, itb_sched and itb_rdma at b066df3, itb_unpack at d3fd2f8, itb_rot
  and itb_wdma at 20fdf99, itb_scale at 42253f4 and itb_unpack_mask, itb_comp
  and itb_pack at 0221a16. The top-level jobs run with bandwidth regulation in
  mode OFF, and only the itb_qos netlist has also run tests of bandwidth
  regulation, by hand and outside `dv/gl/tests.list`. The reset check of the
  whole engine's netlist (the stitched units under itb_top) has not been run.
  To be run in a later release.
- `make stitch` has not been run whole at the present RTL. The three runs at
  f06e9d3 took the netlists of part of the units and kept the others as black
  boxes (Implementation on ASAP7), so itb_unpack and itb_scale, the largest
  units and each instantiated twice, have not been timed against their
  neighbours since 0221a16, nor itb_walk against itb_rot and itb_unpack_mask,
  nor itb_desc against itb_pack. A whole run needed 8.2 GB of memory at
  0221a16, and the one started at f06e9d3 was stopped at 8.1 GB before it had
  linked, when less than 1.5 GB was left free beside the layouts. The runs of
  part of the units take up to 2.4 GB. To be run whole in a later release.
