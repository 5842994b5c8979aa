# Read data routing of itb_rdma (route, abc pdr, unbounded) and AR fields of one watched
# segment (fields, smtbmc bitwuzla, bounded at depth 10). The tracker's count and
# releases and the ring data are cut to free values, and for fields the ring room and
# the queue cap test as well.
[tasks]
route
fields

[options]
timeout 1800
route: mode prove
fields: mode bmc
fields: depth 10

[engines]
route: abc pdr
fields: smtbmc bitwuzla

[script]
route: read_slang -D FORMAL -D SYNTHESIS -G CHECK=1 --top itb_rdma_props itb_pkg.sv itb_fifo.sv itb_head_fifo.sv itb_skid.sv itb_ram_1r1w.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv itb_rdma_stream.sv itb_rdma_track.sv itb_rdma.sv itb_rdma_props.sv
fields: read_slang -D FORMAL -D SYNTHESIS -G CHECK=2 --top itb_rdma_props itb_pkg.sv itb_fifo.sv itb_head_fifo.sv itb_skid.sv itb_ram_1r1w.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv itb_rdma_stream.sv itb_rdma_track.sv itb_rdma.sv itb_rdma_props.sv
cutpoint w:u_rdma.free_count w:u_rdma.release_valid w:u_rdma.release_queue
cutpoint w:u_rdma.g_buffer*.u_stream.ram_data w:u_rdma.g_buffer*.u_stream.ram_err
fields: cutpoint w:u_rdma.burst_room w:u_rdma.under_cap_r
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
