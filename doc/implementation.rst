Implementation on ASAP7
=======================

This note explains the figures of the unit timing, stitch, gate-level and
layout tables in the README (Measured results), how the constraints were
chosen and how each figure changed from one release to the next. Each
figure names the commit and the make target that measured it.

Unit timing
-----------

Synthesis and static timing of single units on ASAP7 before placement
(``make synth UNIT=<unit>`` then ``make sta UNIT=<unit>``, 600 MHz, the reset left
out until it is buffered at placement). The constraints in
``syn/constraints.sdc`` split every path between two units at the ports: the
driving unit may spend 450 ps after the clock edge, the wire 50 ps and the
receiving unit the rest of the period less the uncertainty, so a unit that
closes on its own also closes the paths into and out of it. An input that the
driving unit takes straight from a flop (the scheduler's backlog, eligible,
fence, queue status, charge and queue settings inputs, the walker's grant
queue and abort flags) arrives 170 ps after the edge. Port delays count from the clock at one of the block's own flops,
which before placement is the ideal clock edge, so these setup figures compare
with those of earlier releases. Every row was synthesized whole and timed at
the commit it names, which holds the unit's present RTL (``make synth
UNIT=<unit> JOBS=1`` then ``make sta UNIT=<unit> JOBS=1``), two units at a
time beside layouts and other builds. The setup column names the end of the
worst path. Against their rows of earlier commits, every unit kept its setup
slack within 22 ps except two. itb_walk had fallen from +128 ps (0221a16) to
+90 ps at the front end's near edge, whose path started at the queue select
``o_queue``, a flop that drives 45 loads (194 fF, 415 ps to its output) in the
walk contexts, and then subtracted the reversal flag from the selected walk
position. The position is now registered as read and the near pixel formed a
cycle later (887f324). ``make synth UNIT=itb_walk JOBS=1`` and ``make sta
UNIT=itb_walk JOBS=1`` at 887f324 give 202,003 cells, +144 ps at the slow
corner and +44 ps with the placement margin, at the mapping pipe's span
extents ``ext_v_lo_r`` and ``ext_h_hi_r``. The front end's registered position
keeps +643 ps, its near pixel +916 ps and the sums of the last-column rule
(``lim_x_r``, ``even_r``) +465 ps or more. itb_unpack went from +151 ps
(0221a16) to -39 ps (93aec6b) on the CSC's shared ``M * P`` products
``bias2_r``, a 16 x 16 multiply in one stage whose matrix register ``m1_r``
also drove the multipliers of all eight lanes, a fanout of 57 to 65. With
``M * P`` taken in halves over three stages and a lane copy of the matrix
(d3fd2f8), itb_unpack keeps +128 ps (+28 ps with the margin). Its 40 worst
endpoints in ``make sta`` are now all bits of the window's beat slot
``o_first`` of itb_unpack_slots, on paths from ``i_px_ready``, and no CSC
register is among them. The two blocks that the chroma
holding of ec296bb touched most were also synthesized alone on the tree
before and after it, with their default parameters and the
unit port budgets (``make synth`` and ``make sta`` with ``UNIT=itb_walk_chroma`` and
``UNIT=itb_unpack_chroma``). Their worst setup slack at the slow corner moved
from -709 to -684 ps and from -365 to -350 ps. Both worst paths end at output
ports, which inside the units feed registers through little logic, so only the
comparison counts: the tracker's last output arrives 1,184 ps after the clock
edge against 1,193 ps before, and its new near and far ages at 1,117 ps.

"With placement margin" is the worst setup slack that ``make sta`` reports
with the placement margin added to the setup uncertainty (100 ps in a block
with RAM macros, 50 ps in one without, see Placement margin). Hold is timed
with 20 ps of hold uncertainty and the -10 ps minimum input delay (see Hold
between blocks), without hold buffers. Every negative worst hold path starts
at an input or runs from a flop straight into a RAM macro's address or data
pin (50 ps of library hold time), and clock-tree synthesis repairs both with
hold buffers. The quarter values widen the vertical line buffers of itb_scale from
128 to 160 bits, which takes it from 18 to 22 macros. At 6f9e139 it had
241,920 cells and +10 ps. The wider vertical samples then took it to -40 ps
from the row select into the vertical multiplier bank, and a register stage
between them (72bd803) brought it back to +10 ps, with its worst path now at
``o_px`` out of the vertical output queue. Timed again under the present
constraints, that RTL gave +10 ps and -90 ps with the placement margin, with
``o_px`` at 440 ps of its 450 ps budget and the horizontal multiplier bank at
+60 ps from the coefficient RAM read. The output queues now leave from a head
register, the horizontal coefficients are read a clock ahead and registered
beside the taps, and the boundary generator's group FIFO ends in a head
register too. Those three changes gave +68 ps (-32 ps with the margin), with
``o_px_ready`` the worst path, because the horizontal engines' skid ready flop
also enables the skid's data flops. Each horizontal engine now drives that port
from a copy of the flop, and the output queue counts claimed places and queued
beats in one counter. At b9c2cb7 the block had +104 ps (+4 ps with the
margin), ``o_px`` +132 ps and ``o_px_ready`` above +200 ps, and 0221a16 gives the
same slack and ``o_px`` figure. Its worst path runs
from the horizontal dispatch's engine select through the operand multiplexer
into the horizontal multiplier bank, and no path out of the generator is
among the 60 worst endpoints.

The vertical line buffers now hold one tile row of 32 pixels (8 words of
160 bits) and are flops, so the twelve fakeregfile_128x64 macros of the
buffers are gone and itb_scale keeps the 10 macros of its coefficient store
(itb_scale_coef). At 8aa137a the block had 295,772 cells, and its worst path
moved to ``o_px`` at +99 ps (-1 ps with the placement margin). That path runs
from the vertical dispatch's engine select through four buffer levels to the
133 output multiplexers, and the horizontal multiplier bank kept +104 ps from
the same select in the horizontal dispatch. Both selects also drive the
operand multiplexers of their multiplier bank, several hundred loads in all.
Each dispatch now keeps eight copies of the select flop and each multiplexer
takes one of them. A copy reloads from its neighbour rather than from itself,
because Yosys merges flops whose inputs are the same, and ``a_sel_copies``
checks that every copy equals the select. The block then has 298,436 cells
and +148 ps (+48 ps with the margin), still at the horizontal multiplier bank,
with ``o_px`` at +193 ps (``make synth UNIT=itb_scale JOBS=1`` then ``make sta
UNIT=itb_scale JOBS=1`` at 42253f4).
Its largest module with logic, the horizontal area engine itb_scale_h, timed
alone (``UNIT=itb_scale_h``, same commit) has 79,591 cells and -64 ps, from
the multiplier products ``i_mul_prod`` into the accumulators ``s3_acc_r``. The
unit constraints let the driver of that input take 450 ps, while inside
itb_scale the products come straight from the multiplier bank's registers, and
there the path is not among the 40 worst endpoints. The module figure is
therefore not a miss of the unit.

At f4207bc itb_wdma had +47 ps (-53 ps with the margin), and its worst paths
were ``o_wr_wdata`` out of the W queue's read mux and ``o_beat_ready`` through
the slot pointer compare. A first W head
register (ca67ab9) was taken back because the invariants of the write DMA
proof read the 4-entry queue. In 50c7639 the head register is back, with the
invariants walking it and the three entries behind it, and ``o_beat_ready``
comes from a free-slot flag worked out a cycle ahead. That gives +244 ps
(+144 ps with the margin), with ``o_beat_ready`` (206 ps after the edge) still
the worst path and the tracker's payload read from ``i_wr_bid`` next (+304 ps).
At 41e4951 the W queue is the common itb_head_fifo block, which eqy shows
equivalent to the hand-written queue of 0221a16. The block has +240 ps (+140 ps
with the margin) on the same two paths, ``o_beat_ready`` at 210 ps after the
edge and ``i_wr_bid`` at +311 ps.

itb_comp had +74 ps at 7738be6, on a path inside the blend. After 599c199,
which takes its inputs through skid buffers, the unit has +154 ps at 0221a16,
again inside the blend, from the factor register ``src_factor7_r`` into the
source product ``src_prod8_r``, and its worst output is ``o_mask_ready``
(+174 ps). itb_sched was timed at f2a295b with ``HOLD_CYCLES``
2048 at +9 ps on ``o_grant_valid``. At 0221a16, with its default ``HOLD_CYCLES``
of 1,536, it misses by 40 ps on the charge input ``i_charge_valid`` into 21 bits
of the token bucket ``bucket_r`` and one bit of the deficit ``deficit_r`` (22
endpoints, total -271.5 ps), and ``o_grant_valid`` has +20 ps. The walker
drives that input from a flop, and the stitched engine gives the path +349.5 ps
(Paths between units). Both that input and the queue settings from
itb_regs come straight from flops, so the constraints of b1781fe budget them
at 170 ps like the other registered inputs. With them the block has +20 ps
(-30 ps with the margin), and its worst path is ``o_grant_valid`` from the
deficit registers.

The units of bandwidth regulation were synthesized and timed again with
``JOBS=2`` beside other builds: itb_regs at 3bac8dc, itb_qos at 1dd69cb and
itb_sched at 895673f. itb_qos receives the descriptor and record charges 750 ps
after the edge, because they follow ARREADY and AWREADY from the SoC through
itb_rdma and itb_wdma, and the constraints give that feed-through 200 ps of
its own. With all three charges in one adder the unit had +100 ps at 4606c5c,
exactly the placement margin. At 1dd69cb the two late charges go through a
9-bit adder of their own and meet the tile charge in the bucket update, which
gives +172 ps. itb_sched had +47 ps on ``o_grant_valid`` at 3bac8dc, after the
cap (-3 ps with the margin). At 895673f the one-hot pick is registered already
masked with the pending and positive flags, so the grant output keeps only the
eligible bits and has +176 ps, and the worst path is the grant-ready input
into that mask (+151 ps).

Five outputs that missed the driver's budget now leave from flops or from
registered state. itb_rot takes its input beats through a two-entry skid
buffer, so ``o_px_ready`` depends on the skid's fill alone. itb_wdma holds a
completion record for one cycle and drops it if the abort of its job rises in
that cycle, so the record notice is a flop (architecture, Record and abort).
itb_rdma takes the walker's read segments through a skid buffer, which took
``o_rdseg_ready`` from -457 ps to +144 ps. itb_comp's output FIFO drains into a
skid buffer, which took ``o_px`` from -25 ps to +351 ps, with the comp bench at
4.0 px/clk. The walker's grant ready is a flop set a cycle ahead from the
front end's idle and room terms, because the scheduler offers only queues
whose registered eligible bit is set (asserted), and its chroma trackers
register each row's chroma rows with the row. That took ``o_grant_ready`` from
-61 ps to +343 ps and the 20 internal endpoints that missed by up to 37 ps to
positive slack. ``perf_rotate_420``, ``perf_src_over`` and ``perf_alternate_420``
gave the same figures cycle for cycle before and after.

itb_rot and itb_rdma were timed again at fa637ef, because a placement margin
of 110 ps (see Placement margin) would leave them at 0 ps or below. We aim
for +140 ps before the margin in both. itb_rot had +106 ps at ``o_px_ready``,
whose skid ready flop also enables the skid's 133 data flops, the path the
horizontal scaler engines had before their port copy. itb_rot now drives the
port from a copy of its own (e75bfc7), and the unit bench compares the two
in every cycle. That gives +266 ps (+166 ps with the margin), with
``o_cmd_ready`` the worst path. itb_rdma had +110 ps at ``o_rbeat``, out of the
read mux of each stream's three-entry prefetch queue. The queue is now an
itb_head_fifo (e75bfc7), whose ready and count follow the same cycles, and
the unit has +144 ps (+44 ps with the margin). Its worst paths are now
``o_rdseg_ready`` and ``o_dreq_ready`` (+178 ps), both from a skid's ready
flop, and ``o_rbeat`` is not among the 40 worst endpoints, which end at
+242 ps. The rot and rdma benches print the same results before and after.

The QoS marking added the per-ID waiting counts, the inherited values and the
ARQOS flop to itb_rdma, and the write channel's waiting counts, AWQOS and the
per-queue WR_CAP flags to itb_wdma. At 5f9cfbc (three runs one after another
with ``JOBS=2``, 2 to 6 minutes each at a load of about 18 on 8 cores) the
worst path of each is its charge pulse to itb_qos, which follows ARREADY or
AWREADY through one gate against the 200 ps feed-through budget of the
constraints: +166 ps at ``o_desc_charge_valid`` and +165 ps at
``o_rec_charge_valid``. Inside the units the inherited values are not among
the worst endpoints. itb_rdma's next port is ``o_dreq_ready`` (+201 ps), and
itb_wdma's worst flop is a waiting count (``waiting_r``, +238 ps), reached from
the packer's strobes. itb_desc keeps ``o_id0_wait`` in a flop.

The walker's worst path then lay in the row stage of the fetch chroma
tracker, where a slot select, a compare and an increment shared one cycle
(+66 ps). Each tracker now works a row out for both source slots from the
slots' own current rows and selects at the end, and takes the neighbours
and orders from the near row plus a constant and one subtraction. A first
run of ``make synth UNIT=itb_walk`` and ``make sta UNIT=itb_walk`` with that
change alone gave +110 ps (+10 ps with the placement margin), with the
mapping pipe's edge chroma row (an add in front of its multiply) as the
worst path. With that add moved a stage earlier the block keeps +128 ps and
+28 ps, the tracker's row stage +719 ps, and the worst path is the front
end's near edge (the granted queue's walk position less one on a reversed
axis). ``perf_copy``, ``perf_src_over``, ``perf_rotate``, ``perf_rotate_420``,
``perf_rotate_420_unaligned``, ``perf_alternate_420``, ``repeat_yuv_1k``,
``tile_bound_repeat_split`` and ``read_back_yuv``, run one by one on a plain
build of the testbench, gave the same cycle counts before and after.

``make synth UNIT=itb_walk_emit`` used not to finish because every field that
the mapping pipe writes into a tile plan went through two dynamic indices
(``plan_r[i_map_entry].field[i_map_slot]``). Yosys turned each of these 44
writes into a demultiplexer and a bitwise multiplexer over the whole
3,284-bit plan entry, about 660,000 wire bits after ``proc`` against 33,000 now.
The plan is now written under one enable per entry and slot with constant
indices, and ``make synth UNIT=itb_walk`` finishes in about 12 minutes.

Paths between units
-------------------

``make stitch`` links the synthesized netlists of the thirteen units under a
netlist of itb_top and times them together at the slow corner. The units'
parameters are dropped from the top netlist, so both scaler instances take
the default table client. Only the port budgets of itb_top apply there, and
the budgets that ``syn/constraints.sdc`` gives a single unit (the registered
inputs, the 200 ps feed-through of the descriptor and record charges) are
replaced by the netlists on both sides. The run also reports by name the
paths of bandwidth regulation: ARREADY and AWREADY through the charge pulses
of itb_rdma and itb_wdma into the charge sums of itb_qos, its QoS values into
both DMAs, which drive ARQOS and AWQOS, and its cap flags into itb_sched. It
fails where one of them is missing.

The whole engine has not been stitched at the present RTL. At 0221a16 the run
took 8.2 GB of memory, and beside the layouts the machine had less than that
free, so a run started at f06e9d3 was stopped at 8.1 GB while it was still
linking. Three runs at f06e9d3 each took part of the netlists instead, by
pointing ``make stitch BUILD=<folder>`` at a folder that holds only those
netlists. The other units stay black boxes, and the run ends with ``stitch
incomplete`` and a failing status, as it must. The control run took itb_regs,
itb_desc, itb_sched, itb_qos, itb_walk, itb_rdma and itb_wdma (162 s, 2.4 GB),
the pixel run itb_rdma, itb_unpack_mask, both itb_rot, itb_comp, itb_pack and
itb_wdma (123 s, 2.1 GB), and the third itb_walk, itb_comp and itb_pack
(110 s, 2.3 GB). None has a failing endpoint.

All five paths of bandwidth regulation lie in the control run. ARREADY
arrives at the SoC's 500 ps, passes one AND4 in itb_rdma (51 ps of the
200 ps feed-through budget) and reaches the descriptor charge sum
``bus_sum_r`` of itb_qos at 832 ps, which leaves +777.2 ps. AWREADY through
itb_wdma's record charge has +744.6 ps. The QoS values leave their flops in
itb_qos and have +771.4 ps into the ARQOS register of itb_rdma and
+922.2 ps into the inherited value of itb_wdma, and the cap flags +612.4 ps
into the scheduler's armed grant mask. The other registered input of
itb_rdma, the ID 0 wait flags of itb_desc, has +1,033.1 ps, so both inputs
that the constraints give 170 ps keep far more than that between the
netlists.

The worst stitched path, +90.1 ps in the control run and the third, is
itb_walk's own, from the front end's queue register ``o_queue`` into the top
bit of the near edge ``fe_near_x_r``. ``make sta UNIT=itb_walk`` at 796755c,
with the same walker RTL, gives the same +90 ps on the top bits of both near
edges, and -10 ps with the placement margin, where it gave +128 ps at 0221a16.
The pixel run's worst path, +154.1 ps, is itb_comp's own in the blend, as in
its unit timing.

The least slack between two units is +362.4 ps, from the walker's charge flop
(``o_charge``) into the scheduler's token buckets. That is the path on which
itb_sched misses by 40 ps alone, where the unit constraints let the driver
take 450 ps, while in the engine the walker drives it straight from a flop.
The path from the queue settings of itb_regs into the same buckets follows
at +421.1 ps. At the engine's ports, with the same split against the SoC,
the least slack is +131.0 ps from itb_regs to ``o_axil_wready``, +277.6 ps
from itb_rdma to ``o_rd_arvalid``, +300.3 ps from ``i_wr_awready`` into the
write tracker of itb_wdma and +312.7 ps from itb_wdma to ``o_wr_wstrb``. No
path runs from an input port to an output port without a flop.

The last whole run linked the twelve synthesized netlists of 0221a16, before
itb_qos, in 24 minutes. No endpoint failed. Its worst path, +104.2 ps in each
scaler, was the unit's own from the horizontal dispatch's engine select into
the horizontal multiplier bank, and the least slack of a pair that the runs of
f06e9d3 leave out was +438.4 ps, from itb_scale to itb_unpack.

Gate-level runs
---------------

``make gl UNIT=<unit>`` runs the reset check from X in Icarus Verilog 13 and
then the jobs ``gl_copy``, ``gl_mask`` and ``gl_rotate_420`` on itb_top with
the unit's netlist in place of its RTL, built by Verilator. The test plan
(section Gate-level runs) gives the outputs checked for each unit and how the
netlist is read. Every row of the gate-level table (README, Measured results)
is the synthesized netlist of ``make synth UNIT=<unit> JOBS=1``, run by ``make
gl UNIT=<unit> JOBS=2`` at the commit of its third column, where the unit's
RTL is the one the netlist was synthesized from. The rows of 77da85d, 20fdf99,
b066df3, 796755c and f06e9d3 differ only in the RTL of itb_rdma, itb_walk and
itb_desc around the netlist, and their jobs took 2,016, 2,269 and 2,864 cycles
with 49 and 48, 84 and 33, and 64 and 95 read and write bursts, as the RTL of
b066df3 and f06e9d3 did (the top-level testbench built by ``dv/build.sh`` as
``dv/run_tests.sh`` builds it). The rows of 0221a16 took 2,105, 2,269 and
2,895 cycles, as the RTL of f4207bc did, and the RTL alone was not run again
at that commit.

The reset check of itb_qos drives every queue in mode CAP with a QoS value of
0 inside the budget and 15 over it, a rate of 64 bytes and a depth of 4,096
bytes, and no charge. Every bucket then stays at its depth, and its value and
cap outputs must be known from the end of reset on and low throughout. The
same check run on that netlist with the reset never asserted reports all 80
outputs unknown.

The three jobs leave every queue in mode OFF, so they hold each bucket at its
depth. With the itb_qos netlist, four tests of bandwidth regulation were run
by hand on the testbench that ``make gl UNIT=itb_qos`` built, with the
arguments of ``dv/tests.list`` and seed 1: ``qos_overdraw_floor`` (235,437
cycles), ``qos_cap_fairness_short`` (479,265), ``qos_mark_check`` (27,631)
and ``qos_wr_cap`` (78,673). Each passed with the cycles and bursts of the
RTL of b066df3, in 19 to 368 s against 4 to 77 s on the RTL. They are not in
``dv/gl/tests.list``, which every unit runs.

The testbench builds share one object folder, so a build recompiles only the
files that changed since the unit before it. The runs of 77da85d to f06e9d3
took the netlists of the README's gate-level table one after another in a new
object folder, itb_unpack first (766 s from an empty folder) and the others in
82 to 261 s, beside three to five layouts and other builds at a load of 10 to
20 on 8 cores. Their jobs took 1 to 5 seconds each. The rows of 0221a16 and
42253f4 were run the same way at their commits, and their jobs took 1 to 38
seconds each. With itb_wdma as a netlist the testbench loses its probe of the
completion record, which only the ABORT timing tests read.

At f4207bc the itb_walk netlist passed the reset check and ``gl_copy`` but
failed ``gl_mask`` and ``gl_rotate_420``. The failure was a mismatch between the RTL as Verilator runs it and
the netlist. ``itb_walk_emit`` wrote the first row of each stream into a plan
through ``sccmd[1'(slot)]``, with ``slot`` a signed ``int``. A size cast keeps the
signedness, so for slot 1 the index is -1, out of range, and the write has no
effect. Synthesis follows that rule and dropped the writes of ``in_w``, ``in_h``,
``h_phase`` and ``v_phase`` to the second pipe's scaler command, while Verilator
indexes by the bit and writes element 1. Both builds were run side by side
from zero initial state with the ports of every walker submodule compared
cycle by cycle. They agreed until the plan that ``itb_walk_emit`` hands to its
command queue, whose second scaler command carried ``in_w`` 0 and ``in_h`` 0 in
``gl_mask`` where the RTL's carried 32 and 6, and the scaler of pipe 1 then
failed its assertion ``a_bypass_in_equals_out`` at 935 ns. The plan is now
indexed by ``slot[0]`` (e70cab1). A one-loop module of the same form, read by
Yosys with ``read_slang``, writes the second element with that index and not
with the cast. The walker netlist of 1971bfb (``make synth UNIT=itb_walk``, then
``make gl UNIT=itb_walk JOBS=8``, the itb_walk row) passes the reset
check and all three jobs in the same cycles and bursts as the RTL.

Placement margin
----------------

Setup slack changes between ``make sta`` and the routed block. The first
layouts counted the port delays from an ideal clock while the block's flops
saw their own insertion, so every path through a port lost or gained the
whole tree: itb_rot's 384 ps loss and itb_wdma's -539 ps after global routing
(worst flop-to-flop path +6 ps) came mostly from that. The port delays now
count from the clock at one of the block's own flops (an SDC reference pin in
``syn/constraints.sdc``), which stands for a tree balanced across the units, so
every corner takes its own insertion at that pin. A first attempt with a
virtual clock carrying 400 ps of source latency took itb_wdma to -9.9 ps after
global routing, but one latency for both corners made the hold repair delay
outputs by the gap between the slow and the fast tree (ten buffers on
``o_wr_err``), and that layout was stopped.

``make sta`` times every block a second time with a placement margin added
to the setup uncertainty, 100 ps where the block holds RAM macros and 50 ps
where it does not. The margins were set from the first itb_rot layout under
reference-pin port delays (a loss of 80 ps) and from itb_sched (a gain of
19 ps under earlier constraints). In the layouts at 93aec6b the blocks
without macros lost 46 to 79 ps (itb_unpack_mask, itb_qos, itb_walk_cmds),
so 50 ps is too small for them, and itb_rot lost 23 ps. The one other block
with macros, itb_rdma_stream, did not close its layout and gives no figure
(see Layout). Every unit row in the README is timed against the margins as
they stand. No floorplan change (macro placement, halo or utilization) has
been tried.

Hold between blocks
-------------------

Hold keeps 20 ps of clock uncertainty. The minimum input delay is 20 ps of
clock to output and wire less 30 ps for the skew between two units' trees,
-10 ps from the reference pin, because a driver whose tree is 30 ps early
changes its output 10 ps before the receiving flop's edge. The flow's hold
repair works against that figure. In the five layouts at 93aec6b it inserted
737 hold buffers in itb_qos, 672 in itb_rot, 2,436 in itb_walk_cmds, 760 in
itb_unpack_mask and 1,493 in itb_rdma_stream, none of them at the buffer
limit. Every routed block but itb_rdma_stream keeps positive hold between
its own flops at both corners.

The flow stops hold repair once its buffers reach 20% of the block's
instances. itb_walk_intake takes the whole job word from its ports straight
into flops, and its layout at b908d73 stopped at clock-tree synthesis on that
limit, with 1,330 buffers inserted and 517 inputs still short of the hold
margin. ``syn/repair.tcl`` raises the limit to 40% at clock-tree synthesis
and global routing, and the block then closed its hold repair with 1,388
buffers. Blocks that stay below 20% are repaired as before, and the RTL of
887f324 needs 966.

``syn/layout.tcl`` then times the inputs of each routed block against a
driver clocked at the least insertion of every block in the README's layout
table (that of itb_qos, 133.18 ps at the slow corner and 76.69 ps at the
fast one) plus 20 ps. That check is stricter than the repair wherever the
block's own insertion lies more than 30 ps above the least one. itb_qos
(+54.2 and +23.9 ps) and itb_rot (+12.4 ps at the slow corner) pass it, and
itb_rot misses by 2.9 ps at the fast corner, where its flops see 105 to
134 ps. itb_unpack_mask (+23.9 ps at the slow corner) misses by 0.5 ps at the
fast one, and itb_walk_cmds, whose flops see 121 to 147 ps, misses by 20.9
and 22.6 ps. itb_rdma_stream misses by 1.3 and 69.5 ps, beside its failing
layout (see Layout). A repair that closes the check needs the minimum input delay of
each corner taken from the least insertion, which one SDC cannot give with a
reference pin, and has not been tried.

Layout
------

``make pnr UNIT=<block>`` lays out one block and ``syn/layout.tcl`` times it
against the constraints in the tree, and ``make layout-table`` reads its row.
``syn/layout.tcl`` also reports the worst setup and hold slack between the
block's own flops at each corner (``layout setup between flops`` in the
layout log). A block below a unit meets its unit's port budgets, which
assume a flop near every port, while the unit times the same paths whole.
Those figures tell a miss at the ports from one inside the block.

Five blocks were laid out at 93aec6b, whose RTL of these blocks is the
present one, with the minimum input delay of -10 ps, two to five at a time on
two threads each beside other builds: itb_qos (at 20% utilization, because
its 3,426 ports need a die perimeter of 329 um), itb_rot, itb_walk_cmds with
its four command words in flops, itb_unpack_mask and itb_rdma_stream (one
read stream buffer, 16 macros). The first detailed routing of itb_unpack_mask
was killed for memory beside three other routers and was run again from its
global route. itb_qos, itb_rot, itb_walk_cmds and itb_unpack_mask route with
no violation and close setup and hold between their own flops at both
corners. They lost 68, 23, 79 and 46 ps of setup from ``make sta``.

itb_rdma_stream ended detailed routing after its ten iterations with 650
violations (8,523 during the first, 993 after the ninth). It misses setup by
380.6 ps at the slow corner and hold by 51.0 ps at the fast corner. The clock
of its macros arrives up to 583 ps after the clock port at the slow corner,
against 244 ps at the reference flop, so the hold repair put chains of about
40 buffers between the fill data inputs and the macros' write-data pins
(1,493 hold buffers in all), and the same inputs then miss setup against
their 500 ps input budget. At 0221a16, under the +50 ps minimum input delay,
the block routed clean with +6.3 ps of setup and +8.4 ps of hold. The cause
of the late macro clock has not been examined.

itb_wdma at the RTL of 66840cc, before its W head register, was laid out at
30% utilization. After global routing the flow's own timing gave -0.9 ps of
setup at the slow corner, on ``o_wr_wdata`` from the W queue's read pointer
(the path that 50c7639 takes off), and no hold violation. Detailed routing
left 10,056 violations after its first iteration and was stopped during its
second, so the block has no row. The layouts of the scaler's coefficient
store, the unpack row queue and chroma slots, the descriptor table block and
itb_pack have not been run, and no routed netlist has been through ``make
gl``.

itb_wdma was laid out a second time at 0221a16, with the W head register, at
the default utilization. After global routing the
flow's timing gave +38.1 ps of setup at the slow corner, on the reset into the
tracker's head register, +78.9 ps between flops, and no hold violation. The
first iteration of detailed routing took about an hour and left 11,608
violations, and the run was stopped there, so the block still has no row.
Its global route was run again at 8cb3260 (``make pnr`` up to the flow's
``grt`` step, 40% utilization). No layer has any overflow, 13.8% of the
routing resources are used, and the most used layer is M2 at 31.5%. Global
congestion is therefore not what stops detailed routing. The suspects left
are the pin access of its seven fakeregfile_32x46 macros, which carry 153
pins on one 16.8 um edge at a 0.096 um pitch, and that of the cells next to
them. A detailed-routing run was started while the global-route step was
still repairing antennas in the same folder, and it stopped on that step's
missing log, so no violation report of detailed routing exists yet.

itb_unpack_csc had 125,647 cells, about twice what the flow places and routes
in one block, so each of its eight lanes is an itb_unpack_csc_lane of its own
(6392423). At d3fd2f8, where ``M * P`` takes three stages and every lane
copies the stage 1 matrix, ``make synth UNIT=itb_unpack_csc`` keeps the lanes
as modules and gives 133,056 cells: 13,301 in each of seven lanes, 13,591 in
the eighth and 26,358 in the parent, each lane instance counted as one.
``make synth UNIT=itb_unpack_csc_lane`` gives the same 13,301 cells for a lane
alone. Every input of a lane is a stage register of the parent, so the
constraints let those inputs arrive 170 ps after the edge, as for the other
inputs driven straight from a flop. ``make sta`` then gives the lane +305 ps
at the slow corner, on its sums ``sum5_r`` from the parent's constant
``bias4_r``, and +255 ps with the placement margin. The whole CSC keeps
+255 ps (+205 ps with the margin), on the low halves of ``M * P``
(``bias_low2_r``). At 6392423 the two blocks kept +210 ps and +93 ps. Hold
is -23 ps in the lane and -14 ps in the whole CSC at the fast corner, on paths
from an input straight into a flop under the minimum input delay of -10 ps,
which clock-tree synthesis repairs. Neither block has been laid out.

A layout of the parent alone needs the lanes as black boxes with abstracts.
The flow's synthesis takes them as black boxes
(``SYNTH_BLACKBOXES=itb_unpack_csc_lane``) only with ``SYNTH_HIERARCHICAL=0``,
because the hierarchy pass has no size for a black box, and then gives 23,698
cells, counted the same way. Its netlist keeps the lane parameters on each
instance, and OpenROAD stops on them when it reads the netlist, so the parent
has not been timed on its own.
