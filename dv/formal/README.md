# Formal proofs

Each proof is a wrapper module (`itb_<unit>_props.sv`) that instantiates the unit, shapes
free inputs into legal stimulus and checks the properties with immediate assertions, which
is the form SymbiYosys takes from `read_slang`. The same properties are repeated as
concurrent SVA under `ifdef VERILATOR`, and `tb_formal_sva.sv` drives every wrapper with
random stimulus so those copies run in Verilator with `--assert`.

`dv/formal/run.sh` runs the proofs and the Verilator bench side by side, as many at a time
as there are cores (`JOBS`), longest first, and prints one PASS or FAIL line each, with its
time, then a count. Work directories go to `build/formal`. Every sby file sets a time box
(`timeout` under `[options]`): 300 s for the FIFO and skid proofs and 1,800 s for the
others. A proof that errors, reaches its time box or is left undecided counts as FAIL.

## Proofs

Times are wall-clock seconds from one `dv/formal/run.sh` run, which runs one proof at a
time, on the shared machine under load. The k-induction runs use two processes, one for
the base case and one for the induction step. The whole run took 485 s, of which 107 s
were the Verilator bench (build and 100,000 cycles). The three itb_sched rows come from
separate sby runs after the bank change, beside other builds at a load of about 20 on 8
cores, and the failing bound of 7 was not tried again then. The three rows were
run again after the best-effort hold, beside layouts and simulations at a load
of 12 to 16, with the times given.

| Proof | Unit and size | Engine | Result kind | Time (s) | Properties |
| --- | --- | --- | --- | --- | --- |
| `itb_fifo.sby depth2/3/4` | itb_fifo, DEPTH 2, 3, 4, 2-bit data | abc pdr | unbounded | 2, 2, 3 | marked entries read once and in order, count equals a reference count and never exceeds DEPTH, valid and ready agree with the count |
| `itb_head_fifo.sby depth2/4/8` | itb_head_fifo, DEPTH 2, 4, 8, 2-bit data, pushes only with room | abc pdr | unbounded | 1, 2, 50 (separate sby runs at a load of about 15 on 8 cores) | as for itb_fifo, counting the head register |
| `itb_skid.sby` | itb_skid, 2-bit data | abc pdr | unbounded | 1 | as for the FIFO, with a capacity of two |
| `itb_rdma_track.sby` | itb_rdma_track, 4 entries, 2 IDs | abc bmc3 | bounded, depth 12 | 25 | no entry allocated while owned, every release frees an owned entry, free count plus outstanding bursts equals the entry count, a watched burst releases its own entry and queue one cycle after its last beat and no earlier |
| `itb_rdma.sby` | itb_rdma, real size | abc pdr | unbounded | 12 | a pipe burst is granted only with more than four free entries, a descriptor burst only with one, at most one grant per cycle, every issue is under its queue's cap, no ready or valid in reset |
| `itb_rdma_route.sby route` | itb_rdma, real size | abc pdr | unbounded | 5 | every accepted R beat reaches, one cycle later, itb_desc for ID 0 and exactly the ring of stream n for ID n, with its own data and error bit |
| `itb_rdma_route.sby fields` | itb_rdma, real size, segments below 4 KB and up to 256 bytes | smtbmc bitwuzla | bounded, depth 10 | 42 | every AR of a watched segment carries its stream ID (ARID), AxPROT, stream ID on ARUSER and line address in order, and its tag reaches the tracker, and no AR is issued on a stream without a segment's burst left |
| `itb_wdma_track.sby` | itb_wdma_track, real size (32 entries) | smtbmc bitwuzla | bounded, depth 7 | 86 | ownership as for the read tracker, per-queue counts match, a B response returns the tag, address, kind and response of the burst it belongs to |
| `itb_wdma.sby counts` | itb_wdma, real size | abc bmc3 | bounded, depth 9 | 68 | a response or a skip never takes a tag's burst count below zero, a retirement only with the count at zero, a fence answer only for an open fence with the count at zero, every accepted B has a tracked burst |
| `itb_wdma.sby jobs` | itb_wdma, real size, jobs of two queues, tracker by its contract | abc bmc3 | bounded, depth 7 | 55 | no AW of a job is new later than one cycle after its abort level rose, every W beat belongs to an accepted AW of its own job, a record only with none of the job's data bursts in flight or waiting for AW, no data burst of a job after its record, a clean retirement only after a record, a record burst only after a notice that met the abort level low, and no drop of a job after such a notice |
| `itb_sched.sby legal` | itb_sched, real size, any queue capped or not | abc pdr | unbounded | 13 at 895673f (8 before the cap) | a granted queue is eligible and backlogged, has no charge outstanding and a positive deficit, the positive flags match the deficits, a queue capped without a marker next is not granted in the next cycle, nor in the cycle after its charge in mode CAP, and takes no quantum in the next cycle. That its deficit does not rise two cycles later is checked in the Verilator copy only, because PDR left that comparison undecided at the 1,800 s time box |
| `itb_sched.sby cap` | itb_sched, real size | abc pdr | unbounded | 97 at 895673f (127 before the cap) | one cycle after a WEIGHT write, or with the ring empty for two cycles, every deficit is below five quanta of the weight of the cycle before |
| `itb_sched.sby progress` | itb_sched, real size with a best-effort hold of 2 cycles (1,536 in the engine) | smtbmc yices | unbounded (k-induction, 14 steps) | 201 and 231 CPU s alone at 196d095 (622 with bitwuzla), 976 at 895673f with bitwuzla beside builds at a load of 12 to 20 | one backlogged queue that stays eligible with ready high is granted within 12 cycles of its last grant or of reset (8 before the hold, when 7 failed at step 12, and a bound of 11 is undecided, its base case passing 14 steps and its induction step failing), while any other queue may sit at a fence or idle with credit and work in its ring, and every other queue, at a fence or idle, keeps a deficit from zero to five quanta once its ring has been empty for a cycle, and to the 256 KB bank ceiling plus a quantum otherwise |
| `itb_rot.sby` | itb_rot, real 32x32 buffer, tiles of 1 to 4 pixels a side | abc bmc3 | bounded, depth 10 | 14 | a slot is written only when empty or read in the same cycle, and read only when written |
| `itb_qos.sby` | itb_qos, real size (16 queues), one watched queue | smtbmc bitwuzla | unbounded (k-induction, 3 steps) | 75 at 4606c5c and 224 at 1dd69cb, separate sby runs beside builds and syntheses | the watched bucket equals a model that adds every top-up and takes every charge of the cycle before (so no charge is lost when several land in one cycle), never falls below the floor, never passes the depth it was last filled or topped up against (nor BW_DEPTH_MAX), and is at most the present depth after a top-up with the depth and the mode on steady through its three cycles. The capped flag and the QoS value follow the mode, sign and QoS fields of the cycle before |

## How the checks work

The FIFO and skid proofs use two marked symbols. The first marked write carries A, the
second B and every other write a third value, and the wrapper keeps the number of entries
ahead of each symbol. Because the buffers never look at their data, a read of the wrong
symbol, a second read of one symbol or B before A shows up for some pair of writes.

The trackers get a shadow ownership bit per entry, set on allocation and cleared on release,
and one watched burst picked by a free input. The wrapper counts the bursts ahead of the
watched one in its ID (or queue) and checks that its release comes on its own last beat or
B response and carries its own fields.

The itb_rot proof follows one slot (bank and address) picked freely at the start, which
stands for every slot, while the Verilator copy keeps a shadow bit for all 1,024 slots.

In `itb_rdma.sby` the tracker outputs and the stream buffers are cut to free values with
`cutpoint`, so the arbitration checks hold for any free count, release and buffer state at
the real 96 entries and 16 queues. Together with the tracker's free-count balance this
gives the descriptor reserve. A pipe burst is only issued with at least four entries left
after it, so pipe bursts never hold more than 92 entries. `itb_rdma_route.sby` reads the
same wrapper with `CHECK` set to 1 or 2. The route proof cuts the tracker and the ring
data. The field proof keeps the stream buffers and cuts the tracker, the ring room and
the queue cap test, so bursts may be granted in any order the arbiter allows. A segment
starting at byte offset `a` within its 128-byte line with `n` bytes is cut into
`(a / 32 + ceil((a mod 32 + n) / 32) + 3) / 4` bursts, one per line, which the wrapper
counts per stream to find the watched segment's bursts among the ARs of its ID.

`itb_wdma.sby jobs` cuts the tracker's outputs and replaces them with its contract: room
while fewer than 32 bursts are tracked, and a response only for a tag and kind (data or
record) with a burst in flight. The contract allows responses in any order, which covers
the per-queue order the tracker proof shows, and the Verilator copy checks it against the
real tracker. The buffer data and the byte-count wait of itb_wdma_eoj are cut as well, so
the checks hold for any data and any timing of the byte counts. The abort check counts
the cycles the abort level of each tag has been high. The unit takes the abort on a
registered copy, so a burst loaded in the cycle the level rises still shows its AW a
cycle later, and no AW of the job may be new after that. A W beat must belong to an AW
of its own job that was accepted and is not yet closed by its last beat, so once the
abort is taken the job's W beats only finish bursts whose AW went out before.

The write wrappers also carry the invariants that an inductive proof needs, which the
Verilator copies check in every cycle. For the write tracker these are each entry's
queue and place in its queue's list: the free ring holds distinct entries that are not
owned, and each list runs from head to tail through owned entries of its queue at places
0, 1, 2 and so on. For itb_wdma they tie the wrapper's counts to the unit: per tag, the
burst count equals the data bursts in flight plus those waiting for AW, the open AWs
equal the sent slots plus the last beats in the read stage, the W head register and the
three entries queued behind it, the registered abort copy equals the wrapper's view of
the level a cycle earlier, and a selected, recorded or retiring job is closed with no
bursts left. The W queue is walked in order from its head register, which holds a beat
whenever an entry waits behind it, and the free-slot flag must match the slot pointers.

The itb_qos wrapper watches one queue, picked by a free input that stays constant, which
stands for every queue because a bucket only sees its own queue's charges and registers. The
model repeats the specification's top-up from its own bucket (headroom two cycles before the
add, the rate of the cycle before, nothing when MODE was OFF in either cycle before the add),
so it does not read the unit's pipeline. The ceiling is the depth that the bucket was last
filled or topped up against: BW_DEPTH of the last cycle in mode OFF, or the depth of the
headroom step of the last top-up with the mode on through its three cycles. The bucket must
never pass it, so it never passes its depth, and a lowered depth holds from the next top-up.
The induction needs the unit's charge sum, tick and top-up registers to match the model's,
the headroom and top-up to leave room for the bucket below the depth they were taken
against, and both to be zero after OFF, and the wrapper asserts these too.

## Stimulus rules

Every wrapper asserts reset in the first cycle. The read tracker sees a burst of ID n with
n + 1 beats and beats only for joined bursts. The read DMA sees descriptor requests inside
one 128-byte line, nonempty segments of the five pipe streams and R beats of IDs 0 to 5.
The write DMA sees bursts inside one 128-byte line, end-of-job markers only between bursts,
no beat of a job between its marker and its retirement, aborts that stay set until
retirement, and B responses only after the burst's AW and last W beat. The job checks
take jobs of queues 0 and 1 only, which keeps the bounded run short. The rotation buffer
is offered the beats of its accepted commands in order, each with the shape of its place
in the tile, as the scaler sends them. The wrapper keeps the shapes of up to four
commands, because the unit's input skid buffer takes beats ahead of its write side. The itb_qos wrapper takes any queue
configuration with a depth of at most BW_DEPTH_MAX and MODE 0 to 2, as the registers store
them, and any charges, and the Verilator bench sends charges to four queues, so that all
three kinds land on one queue in some cycles, and drops the watched queue to OFF for a cycle
just before some of its top-ups. The progress run holds the configuration constant with a nonzero weight and
charges every grant within four cycles with at most one quantum, because the walker
charges a tile at dispatch.

## Bounded proofs

`itb_rdma_track.sby` covers every sequence of 12 cycles from reset at 4 entries and 2 IDs.
PDR proved four of its checks in a five-minute run, but not those of the watched burst.
A strengthening would have to name the tracker's free list, recycle queue and links.

`itb_rdma_route.sby fields` covers 10 cycles from reset, in which a watched segment
reaches its second burst from step 7 on. PDR did not converge in a five-minute run, and
an inductive proof needs invariants over each stream's segment queue and splitter.

`itb_wdma_track.sby` covers 7 cycles, a handful of bursts in flight at 32 entries and
16 queues. With its invariants in the assertion (`-G INDUCT=1`), neither k-induction
(bitwuzla, yices) nor PDR decided in runs of three to seven minutes.

`itb_wdma.sby counts` covers 9 cycles with the real tracker. `itb_wdma.sby jobs` covers
7 cycles, in which a record can follow a data response of its job (from step 4), a
record burst reaches the tracker (from step 5) and W beats can drain after the job's
abort was taken (from step 6). With its invariants in
the assertion, k-induction of the job checks did not finish within 15 minutes, and PDR
did not converge in a five-minute run.

`itb_rot.sby` covers the first tiles after reset only (a write into a slot read in the
same cycle is reached from step 6), and its full tiles run only in the
Verilator bench. An inductive proof needs the set of full slots as a function of the write
and read frontiers, maps and tile sizes of up to three tiles, which was not written.

## CSC against its previous pipeline

`make equiv-csc` runs eqy between itb_unpack_csc as it is, with six stages, and the CSC
of 6392423, which had five (the parent and its eight itb_unpack_csc_lane blocks). The
gold sources are read from git and sit behind one input register stage
(`itb_unpack_csc_delay.sv`), so both sides take each group to the output in six cycles.
Both sides take the package of the tree and are flattened with the same ports.

The comparison is narrower than a full equivalence in two ways:
- `i_en` is tied high on both sides. Every register of either CSC loads only under
  `i_en`, so a stall holds both pipelines in step.
- The rounding constant less `M * P` (gold `bias3_r`, gate `bias4_r`) is cut into a
  shared input. SAT did not decide a 16 x 16 product against its two products by the
  bytes of one operand within 15 minutes (yosys `sat` and sby with bitwuzla on one
  product alone, and bitwuzla and z3 on the same identity written in SMT-LIB), so this
  part rests on the unit bench, which uses random custom matrices.

`itb_unpack_csc_gold.tcl` gives the gold registers the names of the gate registers one
stage later, because the lane registers have no reset and eqy must pair each with its
gold copy. eqy pairs one gold net with one gate net, while several gate registers hold
the same gold bit (the stage 1 pass-through pixel, luma and chroma, the eight lane copies
of the matrix). The scripts split those flops into bits on both sides, merge the bits
that hold the same value and keep one public name for each (`itb_unpack_csc_gate.tcl`).

The run at d2fe20d (`make equiv-csc JOBS=5`, 236 s) does not pass. eqy cut the design
into 940 partitions and proved 752 of them, among them the stage control, the matrix
choice and most lane products, sums and outputs. The other 188 end in a counterexample in
the base case: the lane copies of the stage 1 pixel and matrix (`luma2_r`, `chroma2_r`,
`m2_r`, 126 partitions), products that read them (`luma3_r`, `chroma3_r`, 60) and one
partition each of `pass_r` and `q_r`. In the partitions read so far, eqy has put a buffer
between two names of one merged net, so one side computes the copy from the merged flop,
which starts from a free value, while the other takes the cut point of the other name.
The unit bench and the top-level tests pass on this RTL. It is
not part of `make formal` or CI, because it needs the history.
