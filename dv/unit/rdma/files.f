rtl/common/itb_pkg.sv
rtl/common/itb_fifo.sv
rtl/common/itb_head_fifo.sv
rtl/common/itb_skid.sv
rtl/common/itb_ram_1r1w.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/units/itb_rdma_stream.sv
rtl/units/itb_rdma_track.sv
rtl/units/itb_rdma.sv
dv/unit/rdma/tb_itb_rdma.sv
