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
rtl/units/itb_wdma_track.sv
rtl/units/itb_wdma_eoj.sv
rtl/units/itb_wdma.sv
rtl/units/itb_sched.sv
rtl/units/itb_rot.sv
rtl/units/itb_qos.sv
dv/formal/itb_order_check.sv
dv/formal/itb_fifo_props.sv
dv/formal/itb_skid_props.sv
dv/formal/itb_rdma_track_props.sv
dv/formal/itb_rdma_props.sv
dv/formal/itb_wdma_track_props.sv
dv/formal/itb_wdma_props.sv
dv/formal/itb_sched_props.sv
dv/formal/itb_rot_props.sv
dv/formal/itb_qos_props.sv
dv/formal/tb_formal_sva.sv
