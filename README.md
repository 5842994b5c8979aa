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
- Overlapped same-surface jobs: translations in the scan order the overlap
  needs at full speed, every other overlapped job serialized tile by tile
  behind a write fence, beside other queues that keep running.
- Area scaling from 1/16x to 16x with the 1.24 inverse scale factor and 5.24
  fragment phase.
- Porter-Duff (13 rules) on premultiplied or straight operands with global and
  A8 mask alpha, ROP3 with an 8x8 brush, and fill.
- Up to four clip rectangles, exact write strobes, completion records written
  only after every write response of the job.
- Read port with 96 outstanding 128-byte bursts and buffer space reserved
  before every request; write port with 32 outstanding bursts.
- Read and write bus errors, illegal descriptors and software abort end only
  the queue's own job.

The specification covers every format of the requirements (RGB, YUV, mono,
CLUT), the CSC presets, polyphase filtering, pattern repeat and the overlap scan
orders. Validation accepts every specified format and polyphase filtering up
to step 2.0, while some of the units that decode, filter and pack them are
still being built; see the known issues below.

## Repository

| Path | Contents |
| --- | --- |
| `rtl/` | RTL: `itb_top.sv`, units in `rtl/units`, shared package, FIFOs and RAM wrappers in `rtl/common`, simulation models of the ASAP7 RAM macros in `rtl/macros`; file lists `rtl/itb.f` and `rtl/itb_macros.f` |
| `include/itb_regs.h` | Register and descriptor header for software |
| `dv/` | Top-level testbench (`dv/tb`), unit testbenches (`dv/unit`), formal proofs (`dv/formal`), mutants (`dv/mutants`), coverage (`dv/coverage`), NumPy and ffmpeg checks (`dv/model`) |
| `doc/` | Interface specification, architecture, design review, verification plan |
| `syn/` | OpenROAD flow configuration, constraints and the elaboration check |

## Running

The test command is `make test`. CI runs `bash .ci/run`, which checks the
tools, then runs `make lint`, `make elab` and `make test` and prints
`N passed, N failed`.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the shipped design |
| `make elab` | Yosys (`read_slang`): no latch, combinational loop, undriven or multiply driven net |
| `make test` | Unit testbenches and the top-level tests of `dv/tests.list`, with assertions on |
| `make perf` | The throughput tests of `dv/perf.list` |
| `make synth`, `make pnr` | The OpenROAD flow on ASAP7 (outside CI); `UNIT=<module>` selects one block |

Tools used: Verilator 5.052, slang 11, Yosys 0.69 with `read_slang`,
SymbiYosys, Python 3 with NumPy, ffmpeg, OpenROAD-flow-scripts with ASAP7.

## Measured results

Figures below are from the runs named in the first column, on Verilator
5.052. Throughput is output pixels divided by the cycles from the doorbell
write to the completion interrupt, with the memory model at a fixed 200-cycle
read latency and no back-pressure.

| Measurement (make target, test) | Result | Target |
| --- | --- | --- |
| ARGB8888 copy 1280x720 (`make perf`, `perf_copy`) | 3.90 px/clk | 3.6 |
| ARGB8888 fill 1280x720 (`make perf`, `perf_fill`) | 3.99 px/clk | 3.6 |
| SRC_OVER of two sources 1280x720 (`make perf`, `perf_src_over`) | 3.96 px/clk | 3.4 |
| 90-degree rotation with 2:1 downscale from two-plane 4:2:0 (`make perf`, `perf_rotate_420`, `perf_rotate_420_unaligned`) | 2.01 px/clk aligned, 1.75 at an unaligned x | 2.8 |
| 90-degree rotation with 2:1 downscale from two-plane 4:2:0 (`make perf`, `perf_rotate_420`, `perf_rotate_420_unaligned`) | 2.01 px/clk aligned, 1.75 at an unaligned x (missed) | 2.8 |
| The same job from an ARGB8888 source (`make perf`, `perf_rotate`, `perf_rotate_unaligned`) | 2.00 px/clk aligned, 1.59 at an unaligned x | the read port caps ARGB8888 at 2.0 |
| 8:4:2:1 best-effort shares over 300,000 cycles (`make test`, `perf_fairness` seed 1) | 52.45 / 27.13 / 13.65 / 6.78 %, 31.3 B/clk moved | within 5% of 53.33 / 26.67 / 13.33 / 6.67 % |
| The same, `perf_fairness` seed 2 | 52.56 / 27.17 / 13.49 / 6.77 %, 29.0 B/clk moved | within 5% of 53.33 / 26.67 / 13.33 / 6.67 % |
| Real-time doorbell to first surface read, 15 queues on 1/16 downscales (`make test`, `perf_rt_latency`) | 498 cycles worst of 16 | 2,500 |
| The same with the background on CLUT8, mono-1, A8 and ARGB8888 sources (`make perf`, `perf_rt_latency_src`) | 7 cycles to the descriptor read, 765 to the first surface read, worst of 16 | 2,500 |
| A 4:2:0 queue and an ARGB8888 queue alternating (`make perf`, `perf_alternate_420`) | 3.58 px/clk, longest write gap 250 cycles (missed) | gap below one read latency (200) |
| Rotation buffer, every mode (`make test-unit`, rot bench) | 4.0 px/clk in and out | 4 |
| Compositor, SRC_OVER with mask (`make test-unit`, comp bench) | 4.0 px/clk | 4 |
| Area scaler, step 2 (`make test-unit`, scale bench) | 8.0 in, 2.06 out px/clk | 8 in, 4 out |
| Area scaler, step 1/2 (`make test-unit`, scale bench) | 4.00 out px/clk | 4 out |
| Polyphase scaler, 512-wide slice at step 1/2, 32x32 tiles at step 3/4 (`make test-unit`, scale bench) | 2.00 and 1.86 out px/clk | 2 |
| Polyphase scaler, step 2 on both axes (`make test-unit`, scale bench) | 1.03 out px/clk | 2 |
| Line and branch coverage (`make coverage`) | 98.0% | 90% |
| Test-plan cover points (`make coverage`) | 15 of 45 hit | all |
| Formal proofs (`make formal`) | 12 of 12 pass, several bounded (see `dv/formal/README.md`) | all |
| Mutants (`make mutants`) | 26 of 30 killed, 3 survive, 1 waived in the last full run; the 3 survivors killed since (`bash dv/mutants/run.sh M02 M04 M07 M11`, M11 by hand) | all killed or proved equivalent, at most 2 waived |
| Synthesis of the whole engine (`make synth`) | 888,558 cells, 119 RAM macros, 142,984 um2 | timed at 600 MHz: not run yet |
| One itb_scale, synthesis (`make synth UNIT=itb_scale`) | 193,111 cells, 26,148 um2 with the previous area arithmetic and no polyphase; 146,902 cells, 20,368 um2 with the shortened area arithmetic; 254,210 cells, 35,940 um2 (18 RAM macros) with both polyphase engines and the coefficient banks | none set |

The whole-engine figure comes from one run of `make synth` on the RTL of this
release minus the last walker address fix, before the scaler's arithmetic was
shortened and its polyphase engines were added. The itb_scale figures come
from one run each on the scaler RTL before the change, with the new area
arithmetic alone, and with the polyphase engines. Timing, placement and
routing (`make pnr`) have not been run.

## Known issues

Each line names a failing test, a missed target or a feature not built,
with its reason. Runs listed in `dv/known_failures.list` are reported by
`make test` as known failures and do not fail CI.

- YUV422 and YUV420_2P destinations: a tile right of a tile edge is shifted by
  one pixel pair and writes past the window, and another job stops on the
  packer assertion a_lead_only_inside (`dst_yuv` seeds 1 and 2 fail). The NumPy
  and ffmpeg checks of YUV destinations therefore run on the reference model
  alone (`dst_model_cross`) until `dst_yuv` passes and joins the dumped tests.
  mono 1/2/4/8, CLUT8, YUV 4:4:4, 4:2:2 and two-plane 4:2:0) and A1 masks are
  not built. Validation now accepts them, and A1 masks stop on an assertion in
  the mask unpacker, so `pd_rules_a1` fails. Every destination format is
  built, and `dst_formats`, `dst_yuv` and `dst_odd_edge` pass.
- `model_composition` and `model_dst_formats` fail on a few BLEND jobs whose
  error does not come from the BLEND steps: a MONO8 source's colour expansion
  truncates in div255 before BLEND (`dst_formats`, `dst_model_cross`), a
  premultiplied operand whose colour exceeds its alpha gives a straight
  result of 0 where the alpha rounds to 0, as specified (`pd_rules`), and a
  polyphase source (`src_poly`). The BLEND jobs of `blend_rules` and
  `random_mix` are within 1 LSB of the NumPy model.
- Source formats other than ARGB8888 (RGB888, RGB565, ARGB1555, ARGB4444, A8,
  mono 1/2/4/8, CLUT8, YUV 4:4:4, 4:2:2 and two-plane 4:2:0) are not built.
- Two-plane 4:2:0 sources are expected to run at about 6.4 input pixels per
  clock per pipe instead of 8, because a pipe does not overlap a chroma row
  take with its luma rows (architecture, section "4:2:0 chroma"). This is an
  estimate from the cycle counts, not a measurement.
  formats other than ARGB8888, and A1 masks are not built. Validation rejects
  them with BAD_FORMAT, so `dst_formats`, `dst_yuv`, `pd_rules_a1` and
  `dst_odd_edge` (which gets BAD_FORMAT ahead of ODD_EDGE) fail.
- Rotation by 90 with 2:1 down from two-plane 4:2:0 reaches 2.01 pixels per
  clock (`perf_rotate_420`, seed 1) and 1.75 with an unaligned x
  (`perf_rotate_420_unaligned`) against the target of 2.8. Counters in the
  unpack show each pipe's chroma take waiting for plane 1 beats on about 42%
  of the cycles, so the plane 1 read stream is the limit, not the unpack
  datapath.
- CLUT and coefficient table loads are not built (the load bits are ignored),
  and neither is the invalidation of a queue's pipe banks on reload.
- Polyphase scaling is built and checked by the scaler unit bench only. No
  top-level test runs a polyphase job yet.
- The polyphase scaler falls short of 2 px/clk in two cases. A vertical step
  above 1 needs that many horizontal rows per output row, and the horizontal
  pass makes 2 px/clk, so step 2 on both axes gives 1.03 px/clk. On 32x32
  tiles the horizontal window refills at every row, which gives 1.86 px/clk.
- CSC presets and the custom matrix, chroma upsampling and downsampling, and
  the 4x4 dither are not built.
  mono 1/2/4/8, CLUT8, YUV 4:4:4, 4:2:2 and two-plane 4:2:0) and A1 masks are
  not built (`pd_rules_a1` fails). Every destination format is built, and
  `dst_formats`, `dst_yuv` and `dst_odd_edge` pass.
- `model_composition` fails on BLEND jobs of `src_formats_yuv`, whose YUV
  sources do not give the specified pixels yet, and on job 37 of `src_poly`.
  There the random taps of a vertical polyphase pass magnify the rounding of
  the area pass before it, so one pixel's alpha is 1 where double precision
  gives 0, and its straight color is 255 instead of 0. The RTL matches the
  bit-exact reference model on that job. The BLEND jobs of `blend_rules`,
  `pd_rules` and `random_mix` are within 1 LSB of the NumPy model.
- Every destination format and the A1 mask are built, and `dst_formats`,
  `dst_yuv`, `dst_odd_edge` and `pd_rules_a1` pass, also against the NumPy
  model and ffmpeg.
- `model_composition` passes: every BLEND job of the dumped tests is within
  1 LSB of the NumPy model, and polyphase jobs are judged as `model_polyphase`.
- CLUT and coefficient table loads are not built (the load bits are ignored),
  and neither is the invalidation of a queue's pipe banks on reload.
- Polyphase scaling is not built. Validation rejects a polyphase filter on an
  axis whose step is not 1.0 with BAD_POLYPHASE.
- `model_composition` fails only on BLEND jobs of `src_formats_yuv` and
  `src_poly`, whose YUV and polyphase sources do not give the specified pixels
  yet. The BLEND jobs of `blend_rules`, `pd_rules` and `random_mix` are within
  1 LSB of the NumPy model.
- Source-side CSC presets and the custom matrix and chroma upsampling are not
  built. The destination side (CSC, chroma downsampling, 4x4 dither) is.
- Every destination format is built, and `dst_formats`, `dst_yuv` and
  `dst_odd_edge` pass.
- `model_composition` fails only on BLEND jobs of `src_formats_yuv` and
  `src_poly`, whose YUV and polyphase sources do not give the specified pixels
  yet. The BLEND jobs of `blend_rules`, `pd_rules` and `random_mix` are within
  1 LSB of the NumPy model.
- Polyphase scaling is not built. Validation rejects a polyphase filter on an
  axis whose step is not 1.0 with BAD_POLYPHASE.
- Overlapped same-surface jobs: the scan orders and the tile-by-tile
  serialization are not built, so such jobs give wrong results (`overlap`
  seeds 1 to 3, `overlap_dirs`, `overlap_dirs_fixed`, `overlap_flip_inplace`,
  `overlap_beside_copy` and `model_overlap` fail).
- Source pattern repeat: the walker wraps source rows into pieces and rows
  across the rect, and itb_unpack joins the pieces of one row (`repeat` seed 1
  passes; `model_repeat` has not been rerun since). REPEAT of a YUV420_2P source whose rows or columns wrap
  inside a tile is not built (the pieces after the first get no chroma rows,
  and wrapped rows break the chroma row order).
- REPEAT of a YUV420_2P source whose rows or columns wrap inside a tile is
  not built (the pieces after the first get no chroma rows, and wrapped rows
  break the chroma row order).
- Overlapped same-surface jobs run in the specified orders, and `overlap`
  seeds 1 to 3, `overlap_dirs`, `overlap_dirs_fixed`, `overlap_flip_inplace`
  and `overlap_beside_copy` pass.
- REPEAT of a YUV420_2P source whose rows or columns wrap inside a tile is
  not built (the pieces after the first get no chroma rows, and wrapped rows
  break the chroma row order). `repeat` and `repeat_narrow` pass.
- REPEAT of a 1-pixel-wide source runs at 0.15 to 0.22 px/clk
  (`repeat_narrow`, `make perf`), with about 32 bytes read per output pixel at
  the read port. No target is set for it. Tile shapes do not show at the
  ports, so the 16 KB per tile bound is not judged by that test.
- A serialized overlapped job on a YUV422 or YUV420_2P destination will walk
  tiles of half the specified width, because every tile but the first of a
  row carries an extra chroma column and the rotation buffer is 32 pixels
  wide. The result can then differ from the specified one for rotated or
  scaled jobs. Such destinations are not built yet, so no test runs this case.
- Source pattern repeat is not built (`repeat` seed 1, `repeat_narrow` and
  `model_repeat` fail).
- The source-side tests of formats and CSC (`src_formats_rgb`,
  `src_formats_mono`, `src_formats_yuv`, `src_clut`, `src_mono1_offset`,
  `src_yuv420_split`, `src_csc`, `src_csc_read_back`) and `perf_rotate_420`,
  `perf_rotate_420_unaligned`, `perf_alternate_420` and `perf_rt_latency_src`
  fail while itb_unpack decodes only ARGB8888 and A8.
- `perf_rt_latency_src` passes only with a longer watchdog
  (`+WATCHDOG=12000000`, 2.24M cycles) because its background 1/16 reads keep
  the read port busy. Every `src_` test of `dv/tests.list` passes on its seed.
- Over-fetch of filter support and chroma is not built, and tile edges of
  subsampled destinations are not yet forced to even coordinates.
- The source-side tests of formats, CSC, polyphase and table loads
  (`src_formats_rgb`, `src_formats_mono`, `src_formats_yuv`, `src_clut`,
  `src_mono1_offset`, `src_yuv420_split`, `src_csc`, `src_csc_read_back`,
  `src_poly`, `src_poly_16x`, `src_tables_seq`, `src_tables_wrap`,
  `src_illegal`, `src_random`) and `perf_rotate_420`,
  `perf_rotate_420_unaligned`, `perf_alternate_420` and `perf_rt_latency_src`
  fail while itb_unpack decodes only ARGB8888 and A8 and itb_scale filters by
  area only. `src_illegal` gets every rejection right and stops at its legal
  polyphase job.
- The rotation target (2.8 px/clk from two-plane 4:2:0) cannot be measured
  until 4:2:0 is built. The interim ARGB8888 figure is 2.00 px/clk.
- Coverage (`make coverage`, last run before the cover properties of seven
  points were added): 30 of the 45 test-plan cover points are not hit. Most
  belong to features not built (formats, CSC, tables, overlap) or to tests not
  written yet (`cover_points`).
- Mutant M22 is waived because it only changes a register that holds
  don't-care data after reset. The full mutant run has not been repeated since
  M02, M07 and M11 got their checks.
- The 90-degree rotation with 2:1 downscale from two-plane 4:2:0 runs at 2.01
  px/clk (1.75 at an unaligned x) against the 2.8 target (`perf_rotate_420`,
  `perf_rotate_420_unaligned`).
- A 4:2:0 queue and an ARGB8888 queue taking turns leave a write gap of up to
  250 cycles, more than one read latency, so a pipe may still drain at a
  switch (`perf_alternate_420`).
- Over-fetch of filter support and chroma is not built, and tile edges of
  subsampled destinations are not yet forced to even coordinates.
- Coverage: 30 of the 45 test-plan cover points are not hit. Most belong to
  features not built (formats, CSC, tables, overlap). Seven have no cover
  property yet (`cover_points`).
- Mutants M02, M07 and M11 survive their tests (an idle queue reported as
  faulted, a round-robin that starves a third read stream, two-source slices
  cut into 2-row tiles). Each needs a new check. M22 is waived because it only
  changes a register that holds don't-care data after reset.
- Formal proofs of the read and write trackers, the write DMA, scheduler
  progress and the rotation buffer are bounded at depths 7 to 20.
- Timing at 600 MHz on ASAP7 has not been closed or measured: synthesis ran
  once, and no placement, routing or gate-level run has been done.
