# Formal proofs

Each proof is a wrapper module (`itb_<unit>_props.sv`) that instantiates the unit, shapes
free inputs into legal stimulus and checks the properties with immediate assertions, which
is the form SymbiYosys takes from `read_slang`. The same properties are repeated as
concurrent SVA under `ifdef VERILATOR`, and `tb_formal_sva.sv` drives every wrapper with
random stimulus so those copies run in Verilator with `--assert`.

`dv/formal/run.sh` runs every proof and the Verilator bench and prints one PASS or FAIL
line each, then a count. The whole run takes about five minutes on two cores. Work
directories go to `build/formal`. A proof that errors, times out (600 s by default,
`PROOF_TIMEOUT`) or is left undecided counts as FAIL.

## Proofs

| Proof | Unit and size | Engine | Result kind | Properties |
| --- | --- | --- | --- | --- |
| `itb_fifo.sby depth2/3/4` | itb_fifo, DEPTH 2, 3, 4, 2-bit data | abc pdr | unbounded | marked entries read once and in order, count equals a reference count and never exceeds DEPTH, valid and ready agree with the count |
| `itb_skid.sby` | itb_skid, 2-bit data | abc pdr | unbounded | as for the FIFO, with a capacity of two |
| `itb_rdma_track.sby` | itb_rdma_track, 4 entries, 2 IDs | abc bmc3 | bounded, depth 12 | no entry allocated while owned, every release frees an owned entry, free count plus outstanding bursts equals the entry count, a watched burst releases its own entry and queue one cycle after its last beat and no earlier |
| `itb_rdma.sby` | itb_rdma, real size | abc pdr | unbounded | a pipe burst is granted only with more than four free entries, a descriptor burst only with one, at most one grant per cycle, every issue is under its queue's cap, no ready or valid in reset |
| `itb_wdma_track.sby` | itb_wdma_track, real size (32 entries) | smtbmc bitwuzla | bounded, depth 7 | ownership as for the read tracker, per-queue counts match, a B response returns the tag, address, kind and response of the burst it belongs to |
| `itb_wdma.sby` | itb_wdma, real size | abc bmc3 | bounded, depth 9 | a response or a skip never takes a tag's burst count below zero, a retirement only with the tag's count at zero, every accepted B has a tracked burst |
| `itb_sched.sby legal` | itb_sched, real size | abc pdr | unbounded | a granted queue is eligible and backlogged, has no charge outstanding and a positive deficit |
| `itb_sched.sby progress` | itb_sched, real size | abc bmc3 | bounded, depth 20 | one backlogged queue that stays eligible with ready high is granted within 8 cycles of its last grant or of reset (7 fails at step 12) |
| `itb_rot.sby` | itb_rot, real 32x32 buffer, tiles of 1 to 4 pixels a side | abc bmc3 | bounded, depth 10 | a slot is written only when empty or read in the same cycle, and read only when written |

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
after it, so pipe bursts never hold more than 92 entries.

## Stimulus rules

Every wrapper asserts reset in the first cycle. The read tracker sees a burst of ID n with
n + 1 beats and beats only for joined bursts. The write DMA sees bursts inside one 128-byte
line, end-of-job markers only between bursts, no beat of a job between its marker and its
retirement, aborts that stay set until retirement, and B responses only after the burst's
AW and last W beat. The rotation buffer is offered a new beat only while a tile is being
written, with the beat shape of that position. The progress run holds the configuration
constant with a nonzero weight and charges every grant within four cycles with at most one
quantum, because the walker charges a tile at dispatch.

## Not covered

The tracker, write DMA and itb_rot proofs are bounded because the bounded runs grow quickly
past these depths and PDR did not converge within a few minutes. The itb_rot depth covers
the first tiles after reset only, and its full tiles run only in the Verilator bench.
