# Unbounded proof (abc pdr) of itb_rdma arbitration at its real size. The tracker's
# outputs and the stream buffers are cut to free values, so the checks hold for any
# free count, release and buffer state.
[options]
timeout 1800
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS --top itb_rdma_props itb_pkg.sv itb_fifo.sv itb_head_fifo.sv itb_skid.sv itb_ram_1r1w.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv itb_rdma_stream.sv itb_rdma_track.sv itb_rdma.sv itb_rdma_props.sv
cutpoint w:u_rdma.free_count w:u_rdma.release_valid w:u_rdma.release_queue
cutpoint w:u_rdma.burst_valid w:u_rdma.burst_room w:u_rdma.burst_addr w:u_rdma.burst_len w:u_rdma.burst_tag w:u_rdma.burst_sid w:u_rdma.burst_prot w:u_rdma.burst_pos w:u_rdma.burst_last w:u_rdma.seg_ready_buf
prep -top itb_rdma_props

[files]
../../rtl/common/itb_pkg.sv
../../rtl/common/itb_fifo.sv
../../rtl/common/itb_head_fifo.sv
../../rtl/common/itb_skid.sv
../../rtl/common/itb_ram_1r1w.sv
../../rtl/macros/fakeregfile_128x64.sv
../../rtl/macros/fakeregfile_64x64.sv
../../rtl/macros/fakeregfile_32x46.sv
../../rtl/units/itb_rdma_stream.sv
../../rtl/units/itb_rdma_track.sv
../../rtl/units/itb_rdma.sv
itb_rdma_props.sv
