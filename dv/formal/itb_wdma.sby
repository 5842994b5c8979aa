# Bounded proofs of itb_wdma at its real size. counts (abc bmc3, depth 9) runs the real
# tracker. jobs (abc bmc3, depth 7) cuts the tracker's outputs, binds them by the
# contract in the wrapper, cuts the buffer data and the byte count wait to free values
# and lets jobs of two queues in. The wrapper's invariants (-G INDUCT=1) are meant for
# k-induction of jobs, which did not finish within 15 minutes.
[tasks]
counts
jobs

[options]
timeout 1800
mode bmc
counts: depth 9
jobs: depth 7

[engines]
abc bmc3

[script]
counts: read_slang -D FORMAL -D SYNTHESIS --top itb_wdma_props itb_pkg.sv itb_fifo.sv itb_head_fifo.sv itb_ram_1r1w.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv itb_wdma_track.sv itb_wdma_eoj.sv itb_wdma.sv itb_wdma_props.sv
jobs: read_slang -D FORMAL -D SYNTHESIS -G JOBS=1 -G STIM_QUEUES=2 --top itb_wdma_props itb_pkg.sv itb_fifo.sv itb_head_fifo.sv itb_ram_1r1w.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv itb_wdma_track.sv itb_wdma_eoj.sv itb_wdma.sv itb_wdma_props.sv
jobs: cutpoint w:u_wdma.track_ready w:u_wdma.resp_valid w:u_wdma.resp_tag w:u_wdma.resp_resp w:u_wdma.resp_addr w:u_wdma.resp_record
jobs: cutpoint w:u_wdma.buf_rdata w:u_wdma.u_eoj.counting
prep -top itb_wdma_props

[files]
../../rtl/common/itb_pkg.sv
../../rtl/common/itb_fifo.sv
../../rtl/common/itb_head_fifo.sv
../../rtl/common/itb_ram_1r1w.sv
../../rtl/macros/fakeregfile_128x64.sv
../../rtl/macros/fakeregfile_64x64.sv
../../rtl/macros/fakeregfile_32x46.sv
../../rtl/units/itb_wdma_track.sv
../../rtl/units/itb_wdma_eoj.sv
../../rtl/units/itb_wdma.sv
itb_wdma_props.sv
