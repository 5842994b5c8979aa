// Itabuna-G2D top level. One clock and one synchronous active-low reset; every
// unit is connected here by name, and the only state at this level is none.
module itb_top
  import itb_pkg::*;
#(
    parameter int unsigned SID_W = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Lite subordinate
    input  logic                   i_axil_awvalid,
    output logic                   o_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] i_axil_awaddr,
    input  logic [     PROT_W-1:0] i_axil_awprot,
    input  logic                   i_axil_wvalid,
    output logic                   o_axil_wready,
    input  logic [AXIL_DATA_W-1:0] i_axil_wdata,
    input  logic [            3:0] i_axil_wstrb,
    output logic                   o_axil_bvalid,
    input  logic                   i_axil_bready,
    output logic [            1:0] o_axil_bresp,
    input  logic                   i_axil_arvalid,
    output logic                   o_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] i_axil_araddr,
    input  logic [     PROT_W-1:0] i_axil_arprot,
    output logic                   o_axil_rvalid,
    input  logic                   i_axil_rready,
    output logic [AXIL_DATA_W-1:0] o_axil_rdata,
    output logic [            1:0] o_axil_rresp,

    // AXI4 read manager
    output logic                o_rd_arvalid,
    input  logic                i_rd_arready,
    output logic [AXI_ID_W-1:0] o_rd_arid,
    output logic [  ADDR_W-1:0] o_rd_araddr,
    output logic [         7:0] o_rd_arlen,
    output logic [         2:0] o_rd_arsize,
    output logic [         1:0] o_rd_arburst,
    output logic [  PROT_W-1:0] o_rd_arprot,
    output logic [         3:0] o_rd_arcache,
    output logic [   SID_W-1:0] o_rd_aruser,
    output logic [         3:0] o_rd_arqos,
    input  logic                i_rd_rvalid,
    output logic                o_rd_rready,
    input  logic [AXI_ID_W-1:0] i_rd_rid,
    input  logic [  BEAT_W-1:0] i_rd_rdata,
    input  logic [         1:0] i_rd_rresp,
    input  logic                i_rd_rlast,

    // AXI4 write manager
    output logic                  o_wr_awvalid,
    input  logic                  i_wr_awready,
    output logic [  AXI_ID_W-1:0] o_wr_awid,
    output logic [    ADDR_W-1:0] o_wr_awaddr,
    output logic [           7:0] o_wr_awlen,
    output logic [           2:0] o_wr_awsize,
    output logic [           1:0] o_wr_awburst,
    output logic [    PROT_W-1:0] o_wr_awprot,
    output logic [           3:0] o_wr_awcache,
    output logic [     SID_W-1:0] o_wr_awuser,
    output logic [     QOS_W-1:0] o_wr_awqos,
    output logic                  o_wr_wvalid,
    input  logic                  i_wr_wready,
    output logic [    BEAT_W-1:0] o_wr_wdata,
    output logic [BEAT_BYTES-1:0] o_wr_wstrb,
    output logic                  o_wr_wlast,
    input  logic                  i_wr_bvalid,
    output logic                  o_wr_bready,
    input  logic [  AXI_ID_W-1:0] i_wr_bid,
    input  logic [           1:0] i_wr_bresp,

    // Interrupts
    output logic [QUEUES-1:0] o_irq
);

  // Queue configuration and status
  itb_qcfg_t    [     QUEUES-1:0] qcfg;
  itb_qstat_t   [     QUEUES-1:0] qstat;
  logic         [     QUEUES-1:0] unwalked;
  logic         [     QUEUES-1:0] sw_abort;
  logic         [     QUEUES-1:0] sw_resume;
  logic         [     QUEUES-1:0] job_done;
  logic                           fault_valid;
  itb_fault_t                     fault;
  logic                           rd_bytes_valid;
  itb_bytes_t                     rd_bytes;
  logic                           wr_bytes_valid;
  itb_bytes_t                     wr_bytes;

  // Descriptor and table reads
  logic                           dreq_valid;
  logic                           dreq_ready;
  itb_dreq_t                      dreq;
  logic                           dbeat_valid;
  itb_dbeat_t                     dbeat;
  logic         [     QUEUES-1:0] id0_wait;

  // Table store clients
  logic         [TBL_CLIENTS-1:0] treq_valid;
  logic         [TBL_CLIENTS-1:0] treq_ready;
  itb_treq_t    [TBL_CLIENTS-1:0] treq;
  logic         [TBL_CLIENTS-1:0] tbeat_valid;
  itb_tbeat_t                     tbeat;
  logic                           tinval_valid;
  itb_queue_t                     tinval_queue;

  // Jobs, aborts and retirement
  logic                           job_valid;
  logic                           job_ready;
  itb_job_t                       job;
  logic                           walk_done_valid;
  itb_tag_t                       walk_done_tag;
  logic         [       TAGS-1:0] aborted;
  logic                           rd_err_valid;
  itb_buserr_t                    rd_err;
  logic                           wr_err_valid;
  itb_buserr_t                    wr_err;
  logic                           retire_valid;
  itb_retire_t                    retire;
  logic                           record_valid;
  itb_tag_t                       record_tag;

  // Scheduling
  logic         [     QUEUES-1:0] backlog;
  logic         [     QUEUES-1:0] eligible;
  logic         [     QUEUES-1:0] fence_wait;
  logic         [     QUEUES-1:0] marker;
  logic                           fence_valid;
  itb_tag_t                       fence_tag;
  logic                           grant_valid;
  logic                           grant_ready;
  itb_queue_t                     grant_queue;
  logic                           charge_valid;
  itb_charge_t                    charge;
  logic         [      PIPES-1:0] tile_done;

  // Walker commands
  logic                           rdseg_valid;
  logic                           rdseg_ready;
  itb_rdseg_t                     rdseg;
  logic         [      PIPES-1:0] uprow_valid;
  logic         [      PIPES-1:0] uprow_ready;
  itb_uprow_t   [      PIPES-1:0] uprow;
  logic         [            1:0] sccmd_valid;
  logic         [            1:0] sccmd_ready;
  itb_sccmd_t   [            1:0] sccmd;
  logic         [            1:0] rotcmd_valid;
  logic         [            1:0] rotcmd_ready;
  itb_rotcmd_t  [            1:0] rotcmd;
  logic                           compcmd_valid;
  logic                           compcmd_ready;
  itb_compcmd_t                   compcmd;
  logic                           packcmd_valid;
  logic                           packcmd_ready;
  itb_packcmd_t                   packcmd;

  // Read buffers to the pipes; index is stream number minus one
  logic         [            4:0] rbeat_valid;
  logic         [            4:0] rbeat_ready;
  itb_rbeat_t   [            4:0] rbeat;

  // Pixel streams
  logic         [            1:0] up_valid;
  logic         [            1:0] up_ready;
  itb_px8_t     [            1:0] up_px;
  logic         [            1:0] sc_valid;
  logic         [            1:0] sc_ready;
  itb_px4_t     [            1:0] sc_px;
  logic         [            1:0] rot_valid;
  logic         [            1:0] rot_ready;
  itb_px4_t     [            1:0] rot_px;
  logic                           mask_valid;
  logic                           mask_ready;
  itb_px4_t                       mask_px;
  logic                           comp_valid;
  logic                           comp_ready;
  itb_px4_t                       comp_px;
  logic                           wbeat_valid;
  logic                           wbeat_ready;
  itb_wbeat_t                     wbeat;

  // Registers
  itb_regs u_regs (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_axil_awvalid  (i_axil_awvalid),
      .o_axil_awready  (o_axil_awready),
      .i_axil_awaddr   (i_axil_awaddr),
      .i_axil_awprot   (i_axil_awprot),
      .i_axil_wvalid   (i_axil_wvalid),
      .o_axil_wready   (o_axil_wready),
      .i_axil_wdata    (i_axil_wdata),
      .i_axil_wstrb    (i_axil_wstrb),
      .o_axil_bvalid   (o_axil_bvalid),
      .i_axil_bready   (i_axil_bready),
      .o_axil_bresp    (o_axil_bresp),
      .i_axil_arvalid  (i_axil_arvalid),
      .o_axil_arready  (o_axil_arready),
      .i_axil_araddr   (i_axil_araddr),
      .i_axil_arprot   (i_axil_arprot),
      .o_axil_rvalid   (o_axil_rvalid),
      .i_axil_rready   (i_axil_rready),
      .o_axil_rdata    (o_axil_rdata),
      .o_axil_rresp    (o_axil_rresp),
      .o_qcfg          (qcfg),
      .o_abort         (sw_abort),
      .o_resume        (sw_resume),
      .i_qstat         (qstat),
      .i_done          (job_done),
      .i_fault_valid   (fault_valid),
      .i_fault         (fault),
      .i_rd_bytes_valid(rd_bytes_valid),
      .i_rd_bytes      (rd_bytes),
      .i_wr_bytes_valid(wr_bytes_valid),
      .i_wr_bytes      (wr_bytes),
      .o_irq           (o_irq)
  );

  // Job lifecycle
  itb_desc u_desc (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_qcfg           (qcfg),
      .i_abort          (sw_abort),
      .i_resume         (sw_resume),
      .o_qstat          (qstat),
      .o_unwalked       (unwalked),
      .o_done           (job_done),
      .o_fault_valid    (fault_valid),
      .o_fault          (fault),
      .o_dreq_valid     (dreq_valid),
      .i_dreq_ready     (dreq_ready),
      .o_dreq           (dreq),
      .o_id0_wait       (id0_wait),
      .i_dbeat_valid    (dbeat_valid),
      .i_dbeat          (dbeat),
      .o_job_valid      (job_valid),
      .i_job_ready      (job_ready),
      .o_job            (job),
      .i_walk_done_valid(walk_done_valid),
      .i_walk_done_tag  (walk_done_tag),
      .o_aborted        (aborted),
      .i_rd_err_valid   (rd_err_valid),
      .i_rd_err         (rd_err),
      .i_wr_err_valid   (wr_err_valid),
      .i_wr_err         (wr_err),
      .i_retire_valid   (retire_valid),
      .i_retire         (retire),
      .i_record_valid   (record_valid),
      .i_record_tag     (record_tag),
      .i_treq_valid     (treq_valid),
      .o_treq_ready     (treq_ready),
      .i_treq           (treq),
      .o_tbeat_valid    (tbeat_valid),
      .o_tbeat          (tbeat),
      .o_tinval_valid   (tinval_valid),
      .o_tinval_queue   (tinval_queue)
  );

  // Byte buckets and QoS values. The descriptor and record charges come from
  // the read and write DMA.
  itb_qos_t        [QUEUES-1:0] qos_value;
  logic            [QUEUES-1:0] qos_capped;
  logic                         desc_charge_valid;
  itb_bus_charge_t              desc_charge;
  logic                         rec_charge_valid;
  itb_bus_charge_t              rec_charge;

  itb_qos u_qos (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_qcfg             (qcfg),
      .i_charge_valid     (charge_valid),
      .i_charge           (charge),
      .i_desc_charge_valid(desc_charge_valid),
      .i_desc_charge      (desc_charge),
      .i_rec_charge_valid (rec_charge_valid),
      .i_rec_charge       (rec_charge),
      .o_value            (qos_value),
      .o_capped           (qos_capped)
  );

  // Queue scheduler
  itb_sched u_sched (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_qcfg        (qcfg),
      .i_backlog     (backlog),
      .i_eligible    (eligible),
      .i_fence_wait  (fence_wait),
      .i_qstat       (qstat),
      .i_unwalked    (unwalked),
      .i_capped      (qos_capped),
      .i_marker      (marker),
      .o_grant_valid (grant_valid),
      .i_grant_ready (grant_ready),
      .o_grant_queue (grant_queue),
      .i_charge_valid(charge_valid),
      .i_charge      (charge)
  );

  // Tile walker
  itb_walk u_walk (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_job_valid      (job_valid),
      .o_job_ready      (job_ready),
      .i_job            (job),
      .o_walk_done_valid(walk_done_valid),
      .o_walk_done_tag  (walk_done_tag),
      .i_aborted        (aborted),
      .o_backlog        (backlog),
      .o_eligible       (eligible),
      .i_grant_valid    (grant_valid),
      .o_grant_ready    (grant_ready),
      .i_grant_queue    (grant_queue),
      .o_charge_valid   (charge_valid),
      .o_charge         (charge),
      .o_fence_wait     (fence_wait),
      .o_marker         (marker),
      .i_tile_done      (tile_done),
      .i_fence_valid    (fence_valid),
      .i_fence_tag      (fence_tag),
      .o_rdseg_valid    (rdseg_valid),
      .i_rdseg_ready    (rdseg_ready),
      .o_rdseg          (rdseg),
      .o_uprow_valid    (uprow_valid),
      .i_uprow_ready    (uprow_ready),
      .o_uprow          (uprow),
      .o_sccmd_valid    (sccmd_valid),
      .i_sccmd_ready    (sccmd_ready),
      .o_sccmd          (sccmd),
      .o_rotcmd_valid   (rotcmd_valid),
      .i_rotcmd_ready   (rotcmd_ready),
      .o_rotcmd         (rotcmd),
      .o_compcmd_valid  (compcmd_valid),
      .i_compcmd_ready  (compcmd_ready),
      .o_compcmd        (compcmd),
      .o_packcmd_valid  (packcmd_valid),
      .i_packcmd_ready  (packcmd_ready),
      .o_packcmd        (packcmd)
  );

  // Read DMA
  itb_rdma #(
      .SID_W(SID_W)
  ) u_rdma (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_qcfg             (qcfg),
      .i_qos_value        (qos_value),
      .i_id0_wait         (id0_wait),
      .i_dreq_valid       (dreq_valid),
      .o_dreq_ready       (dreq_ready),
      .i_dreq             (dreq),
      .o_dbeat_valid      (dbeat_valid),
      .o_dbeat            (dbeat),
      .i_rdseg_valid      (rdseg_valid),
      .o_rdseg_ready      (rdseg_ready),
      .i_rdseg            (rdseg),
      .o_rbeat_valid      (rbeat_valid),
      .i_rbeat_ready      (rbeat_ready),
      .o_rbeat            (rbeat),
      .o_rd_err_valid     (rd_err_valid),
      .o_rd_err           (rd_err),
      .o_rd_bytes_valid   (rd_bytes_valid),
      .o_rd_bytes         (rd_bytes),
      .o_desc_charge_valid(desc_charge_valid),
      .o_desc_charge      (desc_charge),
      .o_rd_arvalid       (o_rd_arvalid),
      .i_rd_arready       (i_rd_arready),
      .o_rd_arid          (o_rd_arid),
      .o_rd_araddr        (o_rd_araddr),
      .o_rd_arlen         (o_rd_arlen),
      .o_rd_arsize        (o_rd_arsize),
      .o_rd_arburst       (o_rd_arburst),
      .o_rd_arprot        (o_rd_arprot),
      .o_rd_arcache       (o_rd_arcache),
      .o_rd_aruser        (o_rd_aruser),
      .o_rd_arqos         (o_rd_arqos),
      .i_rd_rvalid        (i_rd_rvalid),
      .o_rd_rready        (o_rd_rready),
      .i_rd_rid           (i_rd_rid),
      .i_rd_rdata         (i_rd_rdata),
      .i_rd_rresp         (i_rd_rresp),
      .i_rd_rlast         (i_rd_rlast)
  );

  // Source pipes
  for (genvar pipe = 0; pipe < 2; pipe++) begin : g_pipe
    itb_unpack u_unpack (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_row_valid   (uprow_valid[pipe]),
        .o_row_ready   (uprow_ready[pipe]),
        .i_row         (uprow[pipe]),
        .i_beat_valid  (rbeat_valid[2*pipe+:2]),
        .o_beat_ready  (rbeat_ready[2*pipe+:2]),
        .i_beat        (rbeat[2*pipe+:2]),
        .o_treq_valid  (treq_valid[TBL_CLIENT_UNPACK1+pipe]),
        .i_treq_ready  (treq_ready[TBL_CLIENT_UNPACK1+pipe]),
        .o_treq        (treq[TBL_CLIENT_UNPACK1+pipe]),
        .i_tbeat_valid (tbeat_valid[TBL_CLIENT_UNPACK1+pipe]),
        .i_tbeat       (tbeat),
        .i_tinval_valid(tinval_valid),
        .i_tinval_queue(tinval_queue),
        .o_px_valid    (up_valid[pipe]),
        .i_px_ready    (up_ready[pipe]),
        .o_px          (up_px[pipe]),
        .o_tile_done   (tile_done[pipe])
    );

    itb_scale #(
        .TBL_CLIENT(TBL_CLIENT_SCALE1 + pipe)
    ) u_scale (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_cmd_valid   (sccmd_valid[pipe]),
        .o_cmd_ready   (sccmd_ready[pipe]),
        .i_cmd         (sccmd[pipe]),
        .i_px_valid    (up_valid[pipe]),
        .o_px_ready    (up_ready[pipe]),
        .i_px          (up_px[pipe]),
        .o_px_valid    (sc_valid[pipe]),
        .i_px_ready    (sc_ready[pipe]),
        .o_px          (sc_px[pipe]),
        .o_treq_valid  (treq_valid[TBL_CLIENT_SCALE1+pipe]),
        .i_treq_ready  (treq_ready[TBL_CLIENT_SCALE1+pipe]),
        .o_treq        (treq[TBL_CLIENT_SCALE1+pipe]),
        .i_tbeat_valid (tbeat_valid[TBL_CLIENT_SCALE1+pipe]),
        .i_tbeat       (tbeat),
        .i_tinval_valid(tinval_valid),
        .i_tinval_queue(tinval_queue)
    );

    itb_rot u_rot (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_cmd_valid(rotcmd_valid[pipe]),
        .o_cmd_ready(rotcmd_ready[pipe]),
        .i_cmd      (rotcmd[pipe]),
        .i_px_valid (sc_valid[pipe]),
        .o_px_ready (sc_ready[pipe]),
        .i_px       (sc_px[pipe]),
        .o_px_valid (rot_valid[pipe]),
        .i_px_ready (rot_ready[pipe]),
        .o_px       (rot_px[pipe])
    );
  end

  // Mask expander
  itb_unpack_mask u_unpack_mask (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_row_valid (uprow_valid[2]),
      .o_row_ready (uprow_ready[2]),
      .i_row       (uprow[2]),
      .i_beat_valid(rbeat_valid[4]),
      .o_beat_ready(rbeat_ready[4]),
      .i_beat      (rbeat[4]),
      .o_px_valid  (mask_valid),
      .i_px_ready  (mask_ready),
      .o_px        (mask_px),
      .o_tile_done (tile_done[2])
  );

  // Compositor
  itb_comp u_comp (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cmd_valid (compcmd_valid),
      .o_cmd_ready (compcmd_ready),
      .i_cmd       (compcmd),
      .i_p1_valid  (rot_valid[0]),
      .o_p1_ready  (rot_ready[0]),
      .i_p1        (rot_px[0]),
      .i_p2_valid  (rot_valid[1]),
      .o_p2_ready  (rot_ready[1]),
      .i_p2        (rot_px[1]),
      .i_mask_valid(mask_valid),
      .o_mask_ready(mask_ready),
      .i_mask      (mask_px),
      .o_px_valid  (comp_valid),
      .i_px_ready  (comp_ready),
      .o_px        (comp_px)
  );

  // Packer
  itb_pack u_pack (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cmd_valid   (packcmd_valid),
      .o_cmd_ready   (packcmd_ready),
      .i_cmd         (packcmd),
      .i_px_valid    (comp_valid),
      .o_px_ready    (comp_ready),
      .i_px          (comp_px),
      .o_treq_valid  (treq_valid[TBL_CLIENT_PACK]),
      .i_treq_ready  (treq_ready[TBL_CLIENT_PACK]),
      .o_treq        (treq[TBL_CLIENT_PACK]),
      .i_tbeat_valid (tbeat_valid[TBL_CLIENT_PACK]),
      .i_tbeat       (tbeat),
      .i_tinval_valid(tinval_valid),
      .i_tinval_queue(tinval_queue),
      .o_beat_valid  (wbeat_valid),
      .i_beat_ready  (wbeat_ready),
      .o_beat        (wbeat)
  );

  // Write DMA
  itb_wdma #(
      .SID_W(SID_W)
  ) u_wdma (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_beat_valid      (wbeat_valid),
      .o_beat_ready      (wbeat_ready),
      .i_beat            (wbeat),
      .i_aborted         (aborted),
      .i_qcfg            (qcfg),
      .i_qos_value       (qos_value),
      .o_rec_charge_valid(rec_charge_valid),
      .o_rec_charge      (rec_charge),
      .o_fence_valid     (fence_valid),
      .o_fence_tag       (fence_tag),
      .o_retire_valid    (retire_valid),
      .o_retire          (retire),
      .o_record_valid    (record_valid),
      .o_record_tag      (record_tag),
      .o_wr_err_valid    (wr_err_valid),
      .o_wr_err          (wr_err),
      .o_wr_bytes_valid  (wr_bytes_valid),
      .o_wr_bytes        (wr_bytes),
      .o_wr_awvalid      (o_wr_awvalid),
      .i_wr_awready      (i_wr_awready),
      .o_wr_awid         (o_wr_awid),
      .o_wr_awaddr       (o_wr_awaddr),
      .o_wr_awlen        (o_wr_awlen),
      .o_wr_awsize       (o_wr_awsize),
      .o_wr_awburst      (o_wr_awburst),
      .o_wr_awprot       (o_wr_awprot),
      .o_wr_awcache      (o_wr_awcache),
      .o_wr_awuser       (o_wr_awuser),
      .o_wr_awqos        (o_wr_awqos),
      .o_wr_wvalid       (o_wr_wvalid),
      .i_wr_wready       (i_wr_wready),
      .o_wr_wdata        (o_wr_wdata),
      .o_wr_wstrb        (o_wr_wstrb),
      .o_wr_wlast        (o_wr_wlast),
      .i_wr_bvalid       (i_wr_bvalid),
      .o_wr_bready       (o_wr_bready),
      .i_wr_bid          (i_wr_bid),
      .i_wr_bresp        (i_wr_bresp)
  );

`ifndef SYNTHESIS
  a_sid_width :
  assert property (@(posedge i_clk) SID_W <= SID_MAX_W);
  a_tbeat_one_client :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(tbeat_valid));
  a_tbeat_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (tbeat_valid != '0) |-> !$isunknown(
      tbeat
  ));
  a_treq_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> treq_ready == '0);
  a_tinval_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tinval_valid |-> !$isunknown(
      tinval_queue
  ));

  // QoS held until the handshake
  logic     ar_stall_r;
  logic     aw_stall_r;
  itb_qos_t arqos_r;
  itb_qos_t awqos_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_stall_r <= 1'b0;
      aw_stall_r <= 1'b0;
      arqos_r    <= '0;
      awqos_r    <= '0;
    end else begin
      ar_stall_r <= o_rd_arvalid && !i_rd_arready;
      aw_stall_r <= o_wr_awvalid && !i_wr_awready;
      arqos_r    <= o_rd_arqos;
      awqos_r    <= o_wr_awqos;
    end
  end

  a_arqos_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_stall_r |->
      o_rd_arvalid && (o_rd_arqos == arqos_r));
  a_awqos_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_stall_r |->
      o_wr_awvalid && (o_wr_awqos == awqos_r));
`endif

endmodule
