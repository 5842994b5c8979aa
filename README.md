# Itabuna-G2D

Itabuna-G2D is a 16-queue 2D composition engine for a cockpit SoC whose virtual
machines share it. It takes two sources and an alpha mask, scales them, rotates
them in 90-degree steps with mirror, composites them with the 13 Porter-Duff
rules or a ROP3, and writes one destination at four pixels per clock. Each
queue has its own 4 KB register page, so a hypervisor can hand one page to each
guest, and the jobs of one queue never see, corrupt, stall or starve another's.

The RTL is hand-written SystemVerilog in one clock domain (600 MHz target on
ASAP7). What software and the buses see is specified in
[doc/interface.rst](doc/interface.rst); the microarchitecture is explained in
[doc/architecture.rst](doc/architecture.rst).

## Block diagram

```
                 +-----------+      +-----------+
   AXI4-Lite --->| itb_regs  |<---->| itb_desc  |<---- descriptors (ARID 0)
                 +-----------+      +-----------+
                       |                  |  ready jobs
                 +-----------+      +-----------+  read segments  +-----------+
                 | itb_sched |----->| itb_walk  |---------------->| itb_rdma  |<===> AXI4 read, 256 bit
                 +-----------+grant +-----------+                 +-----------+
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
  AxPROT, token bucket and read cap.
- Strict priority for real-time queues under a token-bucket cap, deficit
  weighted round robin in bytes within each class, a queue switch at any tile.
- Slice mode (up to 512 pixels wide) for unrotated jobs and 32x32 tile mode
  through a four-bank skewed rotation buffer for the eight rotate and mirror
  modes, with paired pipes for single-source jobs.
- Every source format of the specification: ARGB8888 in any component order,
  RGB888, RGB565, ARGB1555, ARGB4444, A8, MONO1/2/4/8 with color expansion,
  CLUT8, YUV444, YUV422 and two-plane YUV420_2P, at any byte or bit offset,
  with chroma upsampling and a 3x4 CSC (BT.601, BT.709 and BT.2020 in full and
  limited range, or a custom matrix). A1 and A8 masks.
- Every destination format except the sub-byte and CLUT ones, with RGB-to-YUV
  conversion, 4:2:2 and 4:2:0 chroma downsampling, the 4x4 ordered dither and
  exact byte strobes on both planes.
- Area scaling from 1/16x to 16x with the 1.24 inverse scale factor and 5.24
  fragment phase, and 64-phase polyphase filtering with 8 horizontal and 4
  vertical taps up to step 2.0. Filter support and chroma are over-fetched so
  every tile stands alone.
- CLUT, filter coefficients and the custom CSC loaded per job into a per-queue
  table store, copied into pipe banks tagged with queue and load number.
- Source pattern repeat for every mode and for scaled sources.
- Overlapped same-surface jobs: translations in the scan order the overlap
  needs at full speed, every other overlapped job serialized tile by tile
  behind a write fence, beside other queues that keep running.
- Porter-Duff (13 rules) on premultiplied or straight operands with global and
  mask alpha, held to 1 LSB of double precision, ROP3 with an 8x8 brush, and
  fill.
- Up to four clip rectangles, completion records written only after every
  write response of the job.
- Read port with 96 outstanding 128-byte bursts and buffer space reserved
  before every request; write port with 32 outstanding bursts.
- Read and write bus errors, illegal descriptors and software abort end only
  the queue's own job.

## Repository

| Path | Contents |
| --- | --- |
| `rtl/` | RTL: `itb_top.sv`, units in `rtl/units`, shared package, FIFOs and RAM wrappers in `rtl/common`, simulation models of the ASAP7 RAM macros in `rtl/macros`; file lists `rtl/itb.f` and `rtl/itb_macros.f` |
| `include/itb_regs.h` | Register and descriptor header for software |
| `dv/` | Top-level testbench (`dv/tb`), unit testbenches (`dv/unit`), formal proofs (`dv/formal`), mutants (`dv/mutants`), coverage (`dv/coverage`), NumPy and ffmpeg checks (`dv/model`) |
| `doc/` | Interface specification, architecture, design review, verification plan |
| `syn/` | OpenROAD flow configuration, constraints and the elaboration check |


## Running

The test command is `make test`. CI runs `bash .ci/run`, which installs what
the checks use, runs `make lint`, `make elab` and `make formal` beside
`make test`, then `make coverage` and `make mutants` side by side, prints each
suite's output with its wall time and the total, and ends with
`N passed, N failed`. Verilator builds go through `dv/build.sh`, which
recompiles only the generated files that changed, so a mutant copy rebuilds
from the objects of the test build.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the shipped design |
| `make elab` | Yosys (`read_slang`): no latch, combinational loop, undriven or multiply driven net |
| `make test` | Unit testbenches and the top-level tests of `dv/tests.list`, with assertions on, and the NumPy and ffmpeg checks of the dumped jobs |
| `make perf` | The throughput tests of `dv/perf.list` |
| `make formal` | SymbiYosys proofs and the Verilator run of their concurrent copies |
| `make coverage` | Line, branch and test-plan cover-point coverage |
| `make mutants` | The deliberate test bugs of `dv/mutants/mutants.tsv`, each applied to a copy |
| `make synth`, `make sta`, `make pnr` | The OpenROAD flow on ASAP7 (outside CI); `UNIT=<module>` selects one block, `make sta` times a synthesized block at both corners before placement |
| `make stitch` | The synthesized units linked under `itb_top` and timed in OpenSTA at the slow corner, for the paths between units (outside CI) |
| `make layout-table` | The README row of a laid-out block read from the flow's reports (fails on a missing figure) |
| `make gl` | Icarus run of a synthesized netlist from X (outside CI): control outputs known after reset and while idle, and a register write and read on itb_top |

Tools used: Verilator 5.052, slang 11, Yosys 0.69 with `read_slang`,
SymbiYosys, Python 3 with NumPy, ffmpeg, OpenROAD-flow-scripts with ASAP7.

## Measured results

Figures below are from the runs named in the first column, on Verilator
5.052. Throughput is output pixels divided by the cycles from the doorbell
write to the completion interrupt, with the memory model at a fixed 200-cycle
read latency and no back-pressure.

| Measurement (make target, test) | Result | Target |
| --- | --- | --- |
| ARGB8888 copy 1280x720 (`make perf`, `perf_copy`) | 3.86 px/clk | 3.6 |
| ARGB8888 fill 1280x720 (`make perf`, `perf_fill`) | 3.99 px/clk | 3.6 |
| SRC_OVER of two sources 1280x720 (`make perf`, `perf_src_over`) | 3.88 px/clk | 3.4 |
| 90-degree rotation with 2:1 downscale from two-plane 4:2:0 (`make perf`, `perf_rotate_420`, `perf_rotate_420_unaligned`) | 2.01 px/clk aligned, 1.75 at an unaligned x (missed) | 2.8 |
| The same job from an ARGB8888 source (`make perf`, `perf_rotate`, `perf_rotate_unaligned`) | 1.99 px/clk aligned, 1.59 at an unaligned x | none, the read port caps ARGB8888 at 2.0 |
| 8:4:2:1 best-effort shares over 300,000 cycles (`make test`, `perf_fairness` seed 1) | 52.75 / 27.05 / 13.49 / 6.70 %, 31.7 B/clk moved | within 5% of 53.33 / 26.67 / 13.33 / 6.67 % |
| The same, `perf_fairness` seed 2 | 52.42 / 27.18 / 13.62 / 6.78 %, 30.5 B/clk moved | within 5% of 53.33 / 26.67 / 13.33 / 6.67 % |
| Real-time doorbell to first surface read, 15 queues on 1/16 ARGB8888 downscales (`make test`, `perf_rt_latency`) | 608 cycles worst of 16 | 2,500 |
| The same with the background on CLUT8, mono-1, A8 and ARGB8888 sources (`make perf`, `perf_rt_latency_src`) | 596 cycles worst of 16 | 2,500 |
| Queue switch between two queues running copies (`make test`, `queue_switch`) | longest write gap 179 cycles over 78 switches inside jobs | below one read latency (200) |
| A 4:2:0 queue and an ARGB8888 queue alternating (`make perf`, `perf_alternate_420`) | 3.78 px/clk, longest write gap 208 cycles (missed) | below one read latency (200) |
| Copy beside a serialized overlapped job (`make test`, `overlap_beside_copy`) | 2.50 px/clk, 3.18 alone | half the rate alone |
| Rotation buffer, every mode (`make test-unit`, rot bench) | 4.0 px/clk in and out | 4 |
| Compositor, SRC_OVER with mask (`make test-unit`, comp bench) | 4.0 px/clk | 4 |
| Packer, whole tiles at an unaligned x (`make test-unit`, pack bench) | 3.09 (YUV420_2P) to 3.65 (MONO8) px/clk | 4 |
| Area scaler, step 2 and step 1/2 (`make test-unit`, scale bench) | 8.0 in and 2.06 out, 4.00 out px/clk | 8 in, 4 out |
| Polyphase scaler, 512-wide slice at step 1/2, 32x32 tiles at step 3/4, step 2 on both axes (`make test-unit`, scale bench) | 2.00, 1.86 and 1.03 out px/clk | 2 |
| BLEND against double precision (`make test`, `model_composition`) | within 1 LSB on every dumped job, with the allowances under known issues | 1 LSB |
| CSC and scaling against double precision (`make test`, `model_csc`, `model_polyphase`) | within 2 LSB | 2 LSB |
| Line and branch coverage (`make coverage`) | 94.8% (2,815 of 3,069 lines, 4,516 of 4,666 branches) | 90% |
| Test-plan cover points (`make coverage`) | 46 of 46 hit | all |
| Formal proofs (`make formal`) | 12 of 12 pass, several bounded (see `dv/formal/README.md`) | all |
| Mutants (`make mutants`) | 28 of 30 killed, M22 and M31 waived (M31 is equivalent, see `dv/mutants/mutants.rst`) | all killed or proved equivalent, at most 2 waived |

Synthesis and static timing of single units on ASAP7 before placement
(`make synth UNIT=<unit>` then `make sta UNIT=<unit>`, slow corner, 600 MHz,
the project's constraints with inputs and outputs at 30% of the period, the
reset left out until it is buffered at placement). itb_regs, itb_rdma and
itb_rot were synthesized on the previous release's RTL, which this release
does not change.

| Unit | Cells | Area (um2) | RAM macros | Worst setup slack, slow corner |
| --- | --- | --- | --- | --- |
| itb_regs | 38,755 | 5,094 | 0 | +336 ps |
| itb_desc | 66,044 | 34,926 | 8 | +274 ps |
| itb_sched | 18,911 | 2,164 | 0 | +44 ps |
| itb_walk | 161,532 | 27,191 | 38 | +89 ps |
| itb_rdma | 63,516 | 21,063 | 45 | +432 ps |
| itb_unpack | 239,610 | 35,361 | 22 | +73 ps |
| itb_unpack_mask | 27,058 | 3,512 | 0 | +341 ps |
| itb_scale | 240,883 | 33,945 | 18 | +50 ps |
| itb_rot | 10,010 | 3,621 | 8 | +457 ps |
| itb_comp | 122,426 | 15,990 | 0 | +74 ps |
| itb_pack | 148,267 | 20,565 | 0 | +56 ps |
| itb_wdma | 45,431 | 6,863 | 7 | +228 ps |

Hold is judged after clock-tree synthesis. Before placement the fast corner
shows up to 46 ps of hold violation where a flop drives a RAM macro pin
(the macro's 50 ps hold time plus the 50 ps clock uncertainty on an ideal
clock), which the flow's hold repair is expected to take.

Units past about 60,000 cells are taken by the flow below the unit level.
Every module of these units is below 60,000 cells on its own:

| Unit | Largest parts (cells, with their children) | Change that brings the unit down |
| --- | --- | --- |
| itb_desc | own logic 18,618, itb_desc_read 15,914, itb_desc_fault 11,468 | per-tag job data into a RAM wrapper |
| itb_rdma | not broken down on this release | none, it is 6% over |
| itb_walk | itb_walk_emit 85,325 (own logic 44,214, unit command FIFOs 15,593), itb_walk_map 42,414 | command FIFOs behind the RAM wrappers, emit split per pipe |
| itb_unpack | two CSC lane halves of 40,593, decode 33,908, row FIFO 31,521 | row FIFO behind a RAM wrapper |
| itb_scale | horizontal area engine 77,847, its multiplier bank 42,643 | rounding block moved out of the horizontal engine (about 61,000) |
| itb_comp | itb_comp_blend 50,755, itb_comp_alpha 38,482, itb_comp_recip 17,209 | already split along its pipeline |
| itb_pack | CSC 56,074, conversion FIFO 29,911, chroma row 21,381 | chroma row (exactly 4,096 bits) onto fakeregfile_64x64, FIFO behind a RAM wrapper |

Layout (`make pnr UNIT=itb_rot`, the only block placed and routed so far):
every net routed with no DRC violation, worst setup slack +73.3 ps at the
slow corner and worst hold slack +2.6 ps at the fast corner, with 14,016
instances. It took three runs. With no hold margin the routed block missed
hold by 9.0 ps on 59 endpoints at the rotation buffer's macro pins, a 30 ps
margin stopped at the flow's limit on inserted buffers, and the 10 ps margin
now in `syn/config.mk` closes. The gate-level check (`make gl UNIT=itb_rot`) runs the synthesized
itb_rot netlist from X in Icarus with the ASAP7 cell models and passes: every
control output is known after reset and over 400 idle cycles. The whole
engine has not been synthesized on this release. A `make synth` of the
starting commit was still in technology mapping (module 153 of about 186)
after two hours and twelve minutes when it was stopped, so no whole-engine
timing, layout or gate-level run exists.

## Known issues

Each line names a failing check, a missed target or a limit of this release,
with its reason. Checks listed in `dv/known_failures.list` are reported by CI
as known failures and do not fail it.

- Rotation by 90 with 2:1 down from a two-plane 4:2:0 source runs at 2.01
  px/clk, and 1.75 at an unaligned x, against the 2.8 target
  (`perf_rotate_420`, `perf_rotate_420_unaligned`). Counters in the unpack
  show each pipe's chroma take waiting for plane 1 beats on about 42% of the
  cycles, so the plane 1 read stream is the limit, not the unpack datapath.
  The figure is listed as missed after one design pass of the 4:2:0 path.
- A 4:2:0 queue and an ARGB8888 queue taking turns leave a longest write gap
  of 208 cycles (`perf_alternate_420`), more than the 200 cycles of one read
  latency, which is the reading of review row R4 that the test applies.
- The polyphase scaler misses 2 px/clk in two cases. A vertical step above 1
  needs that many horizontal rows per output row, and the horizontal pass makes
  2 px/clk, so step 2 on both axes gives 1.03 px/clk. On 32x32 tiles the
  horizontal window refills at every row, which gives 1.86 px/clk.
- The packer reaches 3.09 to 3.65 px/clk on whole tiles at an unaligned x (pack
  bench) instead of 4, losing a cycle where a row's bytes cross into another
  beat. The top-level copy and SRC_OVER targets are still met.
- REPEAT of a 1-pixel-wide source runs at 0.15 to 0.22 px/clk
  (`repeat_narrow`), reading about 32 bytes per output pixel. No target is set
  for it. Tile shapes do not show at the ports, so the 16 KB per tile bound is
  checked by the walker bench only.
- REPEAT of a YUV420_2P source whose rows or columns wrap inside a tile is not
  built (the pieces after the first get no chroma rows, and wrapped rows break
  the chroma row order). No test runs it.
- A serialized overlapped job on a YUV422 or YUV420_2P destination walks
  tiles of half the specified width, because every tile but the first of a
  row carries an extra chroma column and the rotation buffer is 32 pixels
  wide. The result can then differ from the specified one for rotated or
  scaled jobs. The reference model does not model overlaps that involve a
  chroma plane, and no test runs this case.
- A BLEND or ROP onto the read back of a YUV422 or YUV420_2P destination
  differs from the reference model in some jobs of modes 1, 4 and 7
  (`read_back_yuv`). For YUV422 the first wrong byte lies in the second pair of
  the window, also in jobs of a single tile, and it is the same at a memory
  latency of 5, 600 and the default, so it is not the read back race that
  serialized tiles remove. The model reads the destination unrotated as it
  stood before the tile, as the Destination read back section sets out, so
  the design is taken to be at fault.
- The external interface document leaves open: which chroma samples serve the
  rect of a YUV422 or YUV420_2P destination read back, the queue's tables
  after a job whose table read faults, whether an A1 surface is a legal
  source, and how a chroma plane counts in the overlap rules.
- The NumPy check allows 1 extra LSB on BLEND of a color-expanded (MONO)
  source, because the specified div255 expansion truncates, and does not judge
  the color of a straight output whose true alpha is within tolerance of 0.
  ffmpeg checks source YUV conversion on YUV444 copies only, because its
  4:2:2 and 4:2:0 chroma siting differs from the specified one.
- A fence-waived job with table loads waits for the older job of its queue to
  retire before loading, which gives up the overlap the waiver allows.
- `bash .ci/run` takes about 57 minutes on this machine (8 cores), against
  the aim of half an hour. The mutant run alone takes 27 minutes, most of it
  in the 22 builds of the top-level testbench.
- Timing at 600 MHz is closed for setup on every unit before placement and
  after layout on itb_rot, the one block placed and routed (hold +2.6 ps).
  The other units have not been placed. itb_sched keeps only 44 ps of setup
  margin, on the path from its charge input through the bucket and deficit
  adders, which placement may take.
- The whole engine has not been synthesized or timed on this release, and no
  block but itb_rot has been placed and routed. The gate-level run covers the
  itb_rot netlist only, and no top-level test has run on a netlist.
- itb_desc, itb_rdma, itb_walk, itb_unpack, itb_scale, itb_comp and itb_pack
  are above the 60,000 cells that the flow here places and routes in one
  block. Each module inside them is below it, and the synthesis section lists
  the change planned for each.
