// Gate-level reset check of a synthesized or routed netlist from X
`timescale 1ns / 1ps

module tb_gl;

  localparam int RESET_CYCLES = 8;
  localparam int IDLE_CYCLES = 400;
  localparam int WAIT_LIMIT = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   errors = 0;
  bit   checking = 1'b0;

  always #5 clk = ~clk;

  // AXI4-Lite subordinate
  logic axil_awvalid = 1'b0;
  logic axil_awready;
  logic [16:0] axil_awaddr = '0;
  logic [2:0] axil_awprot = '0;
  logic axil_wvalid = 1'b0;
  logic axil_wready;
  logic [31:0] axil_wdata = '0;
  logic [3:0] axil_wstrb = '0;
  logic axil_bvalid;
  logic axil_bready = 1'b1;
  logic [1:0] axil_bresp;
  logic axil_arvalid = 1'b0;
  logic axil_arready;
  logic [16:0] axil_araddr = '0;
  logic [2:0] axil_arprot = '0;
  logic axil_rvalid;
  logic axil_rready = 1'b1;
  logic [31:0] axil_rdata;
  logic [1:0] axil_rresp;

`ifdef GL_ITB_ROT
  logic cmd_ready;
  logic px_ready;
  logic px_valid;

  itb_rot u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_cmd_valid(1'b0),
      .o_cmd_ready(cmd_ready),
      .i_cmd      ('0),
      .i_px_valid (1'b0),
      .o_px_ready (px_ready),
      .i_px       ('0),
      .o_px_valid (px_valid),
      .i_px_ready (1'b1),
      .o_px       ()
  );

  // Control outputs. The unit's input FIFOs are ready in reset, which only the engine's ports must avoid.
  wire [2:0] controls = {cmd_ready, px_ready, px_valid};
  wire handshakes = px_valid;
  wire requests = px_valid;

`elsif GL_ITB_SCHED
  logic       grant_valid;
  logic [3:0] grant_queue;

  // Queues disabled and nothing backlogged
  itb_sched u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_qcfg        ('0),
      .i_backlog     (16'h0000),
      .i_eligible    (16'h0000),
      .i_fence_wait  (16'h0000),
      .i_qstat       ('0),
      .i_unwalked    (16'h0000),
      .i_capped      (16'h0000),
      .i_marker      (16'h0000),
      .o_grant_valid (grant_valid),
      .i_grant_ready (1'b1),
      .o_grant_queue (grant_queue),
      .i_charge_valid(1'b0),
      .i_charge      ('0)
  );

  // Control outputs
  wire [4:0] controls = {grant_valid, grant_queue};
  wire handshakes = grant_valid;
  wire requests = grant_valid;

`elsif GL_ITB_WDMA
  logic beat_ready;
  logic rec_charge_valid;
  logic fence_valid;
  logic retire_valid;
  logic record_valid;
  logic wr_err_valid;
  logic wr_bytes_valid;
  logic wr_awvalid;
  logic wr_wvalid;
  logic wr_bready;

  // No beats, no aborts and an idle write port
  itb_wdma u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_beat_valid      (1'b0),
      .o_beat_ready      (beat_ready),
      .i_beat            ('0),
      .i_aborted         ('0),
      .i_qcfg            ('0),
      .i_qos_value       ('0),
      .o_rec_charge_valid(rec_charge_valid),
      .o_rec_charge      (),
      .o_fence_valid     (fence_valid),
      .o_fence_tag       (),
      .o_retire_valid    (retire_valid),
      .o_retire          (),
      .o_record_valid    (record_valid),
      .o_record_tag      (),
      .o_wr_err_valid    (wr_err_valid),
      .o_wr_err          (),
      .o_wr_bytes_valid  (wr_bytes_valid),
      .o_wr_bytes        (),
      .o_wr_awvalid      (wr_awvalid),
      .i_wr_awready      (1'b1),
      .o_wr_awid         (),
      .o_wr_awqos        (),
      .o_wr_awaddr       (),
      .o_wr_awlen        (),
      .o_wr_awsize       (),
      .o_wr_awburst      (),
      .o_wr_awprot       (),
      .o_wr_awcache      (),
      .o_wr_awuser       (),
      .o_wr_wvalid       (wr_wvalid),
      .i_wr_wready       (1'b1),
      .o_wr_wdata        (),
      .o_wr_wstrb        (),
      .o_wr_wlast        (),
      .i_wr_bvalid       (1'b0),
      .o_wr_bready       (wr_bready),
      .i_wr_bid          ('0),
      .i_wr_bresp        ('0)
  );

  // Control outputs. Every ready and valid of the unit is held low in reset.
  wire [7:0] requests = {
    rec_charge_valid,
    fence_valid,
    retire_valid,
    record_valid,
    wr_err_valid,
    wr_bytes_valid,
    wr_awvalid,
    wr_wvalid
  };
  wire [9:0] handshakes = {beat_ready, wr_bready, requests};
  wire [9:0] controls = handshakes;

`elsif GL_ITB_DESC
  logic [255:0] qstat;
  logic [15:0] unwalked;
  logic [15:0] id0_wait;
  logic [15:0] done;
  logic fault_valid;
  logic dreq_valid;
  logic job_valid;
  logic [31:0] aborted;
  logic [4:0] treq_ready;
  logic [4:0] tbeat_valid;
  logic tinval_valid;

  // Queues disabled, no beats, no errors and no table requests
  itb_desc u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_qcfg           ('0),
      .i_abort          (16'h0000),
      .i_resume         (16'h0000),
      .o_qstat          (qstat),
      .o_unwalked       (unwalked),
      .o_done           (done),
      .o_fault_valid    (fault_valid),
      .o_fault          (),
      .o_dreq_valid     (dreq_valid),
      .i_dreq_ready     (1'b1),
      .o_dreq           (),
      .o_id0_wait       (id0_wait),
      .i_dbeat_valid    (1'b0),
      .i_dbeat          ('0),
      .o_job_valid      (job_valid),
      .i_job_ready      (1'b1),
      .o_job            (),
      .i_walk_done_valid(1'b0),
      .i_walk_done_tag  ('0),
      .o_aborted        (aborted),
      .i_rd_err_valid   (1'b0),
      .i_rd_err         ('0),
      .i_wr_err_valid   (1'b0),
      .i_wr_err         ('0),
      .i_retire_valid   (1'b0),
      .i_retire         ('0),
      .i_record_valid   (1'b0),
      .i_record_tag     ('0),
      .i_treq_valid     (5'b00000),
      .o_treq_ready     (treq_ready),
      .i_treq           ('0),
      .o_tbeat_valid    (tbeat_valid),
      .o_tbeat          (),
      .o_tinval_valid   (tinval_valid),
      .o_tinval_queue   ()
  );

  // Control outputs, with every queue's head, job state, unwalked flag and ID 0 wait
  wire [  8:0] valids = {fault_valid, dreq_valid, job_valid, tbeat_valid, tinval_valid};
  wire [ 72:0] requests = {done, aborted, id0_wait, valids};
  wire [ 72:0] handshakes = requests;
  wire [349:0] controls = {qstat, unwalked, requests, treq_ready};

`elsif GL_ITB_WALK
  logic job_ready;
  logic walk_done_valid;
  logic [15:0] backlog;
  logic [15:0] eligible;
  logic grant_ready;
  logic charge_valid;
  logic [15:0] fence_wait;
  logic [15:0] marker;
  logic rdseg_valid;
  logic [2:0] uprow_valid;
  logic [1:0] sccmd_valid;
  logic [1:0] rotcmd_valid;
  logic compcmd_valid;
  logic packcmd_valid;

  // No jobs, no grants and every command taken
  itb_walk u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_job_valid      (1'b0),
      .o_job_ready      (job_ready),
      .i_job            ('0),
      .o_walk_done_valid(walk_done_valid),
      .o_walk_done_tag  (),
      .i_aborted        ('0),
      .o_backlog        (backlog),
      .o_eligible       (eligible),
      .i_grant_valid    (1'b0),
      .o_grant_ready    (grant_ready),
      .i_grant_queue    ('0),
      .o_charge_valid   (charge_valid),
      .o_charge         (),
      .o_fence_wait     (fence_wait),
      .o_marker         (marker),
      .i_tile_done      (3'b000),
      .i_fence_valid    (1'b0),
      .i_fence_tag      ('0),
      .o_rdseg_valid    (rdseg_valid),
      .i_rdseg_ready    (1'b1),
      .o_rdseg          (),
      .o_uprow_valid    (uprow_valid),
      .i_uprow_ready    (3'b111),
      .o_uprow          (),
      .o_sccmd_valid    (sccmd_valid),
      .i_sccmd_ready    (2'b11),
      .o_sccmd          (),
      .o_rotcmd_valid   (rotcmd_valid),
      .i_rotcmd_ready   (2'b11),
      .o_rotcmd         (),
      .o_compcmd_valid  (compcmd_valid),
      .i_compcmd_ready  (1'b1),
      .o_compcmd        (),
      .o_packcmd_valid  (packcmd_valid),
      .i_packcmd_ready  (1'b1),
      .o_packcmd        ()
  );

  // Control outputs. With no job no queue is backlogged, waits on a fence or has a marker next.
  wire [12:0] valids = {
    walk_done_valid,
    charge_valid,
    rdseg_valid,
    uprow_valid,
    sccmd_valid,
    rotcmd_valid,
    compcmd_valid,
    packcmd_valid
  };
  wire [76:0] requests = {backlog, eligible, fence_wait, marker, valids};
  wire [76:0] handshakes = requests;
  wire [78:0] controls = {job_ready, grant_ready, requests};

`elsif GL_ITB_RDMA
  logic dreq_ready;
  logic dbeat_valid;
  logic rdseg_ready;
  logic [4:0] rbeat_valid;
  logic rd_err_valid;
  logic rd_bytes_valid;
  logic desc_charge_valid;
  logic rd_arvalid;
  logic rd_rready;

  // No requests and an idle read port
  itb_rdma u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_qcfg             ('0),
      .i_qos_value        ('0),
      .i_id0_wait         (16'h0000),
      .i_dreq_valid       (1'b0),
      .o_dreq_ready       (dreq_ready),
      .i_dreq             ('0),
      .o_dbeat_valid      (dbeat_valid),
      .o_dbeat            (),
      .i_rdseg_valid      (1'b0),
      .o_rdseg_ready      (rdseg_ready),
      .i_rdseg            ('0),
      .o_rbeat_valid      (rbeat_valid),
      .i_rbeat_ready      (5'b11111),
      .o_rbeat            (),
      .o_rd_err_valid     (rd_err_valid),
      .o_rd_err           (),
      .o_rd_bytes_valid   (rd_bytes_valid),
      .o_rd_bytes         (),
      .o_desc_charge_valid(desc_charge_valid),
      .o_desc_charge      (),
      .o_rd_arvalid       (rd_arvalid),
      .i_rd_arready       (1'b1),
      .o_rd_arid          (),
      .o_rd_araddr        (),
      .o_rd_arlen         (),
      .o_rd_arsize        (),
      .o_rd_arburst       (),
      .o_rd_arprot        (),
      .o_rd_arcache       (),
      .o_rd_aruser        (),
      .o_rd_arqos         (),
      .i_rd_rvalid        (1'b0),
      .o_rd_rready        (rd_rready),
      .i_rd_rid           (4'd0),
      .i_rd_rdata         (256'd0),
      .i_rd_rresp         (2'd0),
      .i_rd_rlast         (1'b0)
  );

  // Control outputs. The R channel is an engine port, so its ready stays low in reset.
  wire [9:0] requests = {
    dbeat_valid, rbeat_valid, rd_err_valid, rd_bytes_valid, desc_charge_valid, rd_arvalid
  };
  wire [10:0] handshakes = {rd_rready, requests};
  wire [12:0] controls = {dreq_ready, rdseg_ready, handshakes};

`elsif GL_ITB_UNPACK
  logic row_ready;
  logic [1:0] beat_ready;
  logic treq_valid;
  logic px_valid;
  logic tile_done;

  // No rows, beats or table traffic
  itb_unpack u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_row_valid   (1'b0),
      .o_row_ready   (row_ready),
      .i_row         ('0),
      .i_beat_valid  (2'b00),
      .o_beat_ready  (beat_ready),
      .i_beat        ('0),
      .o_treq_valid  (treq_valid),
      .i_treq_ready  (1'b1),
      .o_treq        (),
      .i_tbeat_valid (1'b0),
      .i_tbeat       ('0),
      .i_tinval_valid(1'b0),
      .i_tinval_queue('0),
      .o_px_valid    (px_valid),
      .i_px_ready    (1'b1),
      .o_px          (),
      .o_tile_done   (tile_done)
  );

  // Control outputs
  wire [2:0] requests = {treq_valid, px_valid, tile_done};
  wire [2:0] handshakes = requests;
  wire [5:0] controls = {row_ready, beat_ready, requests};

`elsif GL_ITB_UNPACK_MASK
  logic row_ready;
  logic beat_ready;
  logic px_valid;
  logic tile_done;

  // No rows or beats
  itb_unpack_mask u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_row_valid (1'b0),
      .o_row_ready (row_ready),
      .i_row       ('0),
      .i_beat_valid(1'b0),
      .o_beat_ready(beat_ready),
      .i_beat      ('0),
      .o_px_valid  (px_valid),
      .i_px_ready  (1'b1),
      .o_px        (),
      .o_tile_done (tile_done)
  );

  // Control outputs
  wire [1:0] requests = {px_valid, tile_done};
  wire [1:0] handshakes = requests;
  wire [3:0] controls = {row_ready, beat_ready, requests};

`elsif GL_ITB_SCALE
  logic cmd_ready;
  logic px_ready;
  logic px_valid;
  logic treq_valid;

  // No commands, pixels or table traffic
  itb_scale u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cmd_valid   (1'b0),
      .o_cmd_ready   (cmd_ready),
      .i_cmd         ('0),
      .i_px_valid    (1'b0),
      .o_px_ready    (px_ready),
      .i_px          ('0),
      .o_px_valid    (px_valid),
      .i_px_ready    (1'b1),
      .o_px          (),
      .o_treq_valid  (treq_valid),
      .i_treq_ready  (1'b1),
      .o_treq        (),
      .i_tbeat_valid (1'b0),
      .i_tbeat       ('0),
      .i_tinval_valid(1'b0),
      .i_tinval_queue('0)
  );

  // Control outputs
  wire [1:0] requests = {px_valid, treq_valid};
  wire [1:0] handshakes = requests;
  wire [3:0] controls = {cmd_ready, px_ready, requests};

`elsif GL_ITB_COMP
  logic cmd_ready;
  logic p1_ready;
  logic p2_ready;
  logic mask_ready;
  logic px_valid;

  // No commands or operands
  itb_comp u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_cmd_valid (1'b0),
      .o_cmd_ready (cmd_ready),
      .i_cmd       ('0),
      .i_p1_valid  (1'b0),
      .o_p1_ready  (p1_ready),
      .i_p1        ('0),
      .i_p2_valid  (1'b0),
      .o_p2_ready  (p2_ready),
      .i_p2        ('0),
      .i_mask_valid(1'b0),
      .o_mask_ready(mask_ready),
      .i_mask      ('0),
      .o_px_valid  (px_valid),
      .i_px_ready  (1'b1),
      .o_px        ()
  );

  // Control outputs
  wire requests = px_valid;
  wire handshakes = px_valid;
  wire [4:0] controls = {cmd_ready, p1_ready, p2_ready, mask_ready, px_valid};

`elsif GL_ITB_PACK
  logic cmd_ready;
  logic px_ready;
  logic treq_valid;
  logic beat_valid;

  // No commands, pixels or table traffic, and the write DMA always ready
  itb_pack u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cmd_valid   (1'b0),
      .o_cmd_ready   (cmd_ready),
      .i_cmd         ('0),
      .i_px_valid    (1'b0),
      .o_px_ready    (px_ready),
      .i_px          ('0),
      .o_treq_valid  (treq_valid),
      .i_treq_ready  (1'b1),
      .o_treq        (),
      .i_tbeat_valid (1'b0),
      .i_tbeat       ('0),
      .i_tinval_valid(1'b0),
      .i_tinval_queue('0),
      .o_beat_valid  (beat_valid),
      .i_beat_ready  (1'b1),
      .o_beat        ()
  );

  // Control outputs. With no command the packer takes no pixel.
  wire [2:0] requests = {px_ready, treq_valid, beat_valid};
  wire [2:0] handshakes = requests;
  wire [3:0] controls = {cmd_ready, requests};

`elsif GL_ITB_QOS
  itb_pkg::itb_qcfg_t queue;
  logic [15:0][3:0] qos_value;
  logic [15:0] qos_capped;

  // Every queue in mode CAP with QoS values 0 in and 15 over, so an unknown
  // bucket sign shows on both outputs. No charges, so each bucket stays full.
  always_comb begin
    queue = '0;
    queue.qos_in = 4'd0;
    queue.qos_over = 4'd15;
    queue.qos_mode = itb_pkg::QOS_CAP;
    queue.bw_rate = 16'd64;
    queue.bw_depth = 21'd4096;
  end

  itb_qos u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_qcfg             ({16{queue}}),
      .i_charge_valid     (1'b0),
      .i_charge           ('0),
      .i_desc_charge_valid(1'b0),
      .i_desc_charge      ('0),
      .i_rec_charge_valid (1'b0),
      .i_rec_charge       ('0),
      .o_value            (qos_value),
      .o_capped           (qos_capped)
  );

  // Control outputs
  wire [79:0] controls = {qos_value, qos_capped};
  wire [79:0] handshakes = controls;
  wire [79:0] requests = controls;

`elsif GL_ITB_REGS
`define GL_AXIL
  logic [15:0] abort;
  logic [15:0] resume;
  logic [15:0] irq;

  itb_regs u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_axil_awvalid  (axil_awvalid),
      .o_axil_awready  (axil_awready),
      .i_axil_awaddr   (axil_awaddr),
      .i_axil_awprot   (axil_awprot),
      .i_axil_wvalid   (axil_wvalid),
      .o_axil_wready   (axil_wready),
      .i_axil_wdata    (axil_wdata),
      .i_axil_wstrb    (axil_wstrb),
      .o_axil_bvalid   (axil_bvalid),
      .i_axil_bready   (axil_bready),
      .o_axil_bresp    (axil_bresp),
      .i_axil_arvalid  (axil_arvalid),
      .o_axil_arready  (axil_arready),
      .i_axil_araddr   (axil_araddr),
      .i_axil_arprot   (axil_arprot),
      .o_axil_rvalid   (axil_rvalid),
      .i_axil_rready   (axil_rready),
      .o_axil_rdata    (axil_rdata),
      .o_axil_rresp    (axil_rresp),
      .o_qcfg          (),
      .o_abort         (abort),
      .o_resume        (resume),
      .i_qstat         ('0),
      .i_done          ('0),
      .i_fault_valid   (1'b0),
      .i_fault         ('0),
      .i_rd_bytes_valid(1'b0),
      .i_rd_bytes      ('0),
      .i_wr_bytes_valid(1'b0),
      .i_wr_bytes      ('0),
      .o_irq           (irq)
  );

  // Control outputs
  wire [ 4:0] handshakes = {axil_awready, axil_wready, axil_bvalid, axil_arready, axil_rvalid};
  wire [52:0] controls = {handshakes, abort, resume, irq};

  // With idle inputs no response, command or interrupt is raised
  wire [49:0] requests = {axil_bvalid, axil_rvalid, abort, resume, irq};

`else
`define GL_AXIL
  // AXI4 read manager, idle memory
  logic rd_arvalid;
  logic [3:0] rd_arid;
  logic [39:0] rd_araddr;
  logic [7:0] rd_arlen;
  logic [2:0] rd_arsize;
  logic [1:0] rd_arburst;
  logic [2:0] rd_arprot;
  logic [3:0] rd_arcache;
  logic [15:0] rd_aruser;
  logic rd_rready;

  // AXI4 write manager, idle memory
  logic wr_awvalid;
  logic [3:0] wr_awid;
  logic [39:0] wr_awaddr;
  logic [7:0] wr_awlen;
  logic [2:0] wr_awsize;
  logic [1:0] wr_awburst;
  logic [2:0] wr_awprot;
  logic [3:0] wr_awcache;
  logic [15:0] wr_awuser;
  logic wr_wvalid;
  logic [255:0] wr_wdata;
  logic [31:0] wr_wstrb;
  logic wr_wlast;
  logic wr_bready;

  logic [15:0] irq;

  itb_top u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_axil_awvalid(axil_awvalid),
      .o_axil_awready(axil_awready),
      .i_axil_awaddr (axil_awaddr),
      .i_axil_awprot (axil_awprot),
      .i_axil_wvalid (axil_wvalid),
      .o_axil_wready (axil_wready),
      .i_axil_wdata  (axil_wdata),
      .i_axil_wstrb  (axil_wstrb),
      .o_axil_bvalid (axil_bvalid),
      .i_axil_bready (axil_bready),
      .o_axil_bresp  (axil_bresp),
      .i_axil_arvalid(axil_arvalid),
      .o_axil_arready(axil_arready),
      .i_axil_araddr (axil_araddr),
      .i_axil_arprot (axil_arprot),
      .o_axil_rvalid (axil_rvalid),
      .i_axil_rready (axil_rready),
      .o_axil_rdata  (axil_rdata),
      .o_axil_rresp  (axil_rresp),
      .o_rd_arvalid  (rd_arvalid),
      .i_rd_arready  (1'b1),
      .o_rd_arid     (rd_arid),
      .o_rd_araddr   (rd_araddr),
      .o_rd_arlen    (rd_arlen),
      .o_rd_arsize   (rd_arsize),
      .o_rd_arburst  (rd_arburst),
      .o_rd_arprot   (rd_arprot),
      .o_rd_arcache  (rd_arcache),
      .o_rd_aruser   (rd_aruser),
      .o_rd_arqos    (),
      .i_rd_rvalid   (1'b0),
      .o_rd_rready   (rd_rready),
      .i_rd_rid      (4'd0),
      .i_rd_rdata    (256'd0),
      .i_rd_rresp    (2'd0),
      .i_rd_rlast    (1'b0),
      .o_wr_awvalid  (wr_awvalid),
      .i_wr_awready  (1'b1),
      .o_wr_awid     (wr_awid),
      .o_wr_awaddr   (wr_awaddr),
      .o_wr_awlen    (wr_awlen),
      .o_wr_awsize   (wr_awsize),
      .o_wr_awburst  (wr_awburst),
      .o_wr_awprot   (wr_awprot),
      .o_wr_awcache  (wr_awcache),
      .o_wr_awuser   (wr_awuser),
      .o_wr_awqos    (),
      .o_wr_wvalid   (wr_wvalid),
      .i_wr_wready   (1'b1),
      .o_wr_wdata    (wr_wdata),
      .o_wr_wstrb    (wr_wstrb),
      .o_wr_wlast    (wr_wlast),
      .i_wr_bvalid   (1'b0),
      .o_wr_bready   (wr_bready),
      .i_wr_bid      (4'd0),
      .i_wr_bresp    (2'd0),
      .o_irq         (irq)
  );

  // Control outputs
  wire [9:0] handshakes = {
    axil_awready,
    axil_wready,
    axil_bvalid,
    axil_arready,
    axil_rvalid,
    rd_arvalid,
    rd_rready,
    wr_awvalid,
    wr_wvalid,
    wr_bready
  };
  wire [25:0] controls = {handshakes, irq};

  // A disabled engine with idle inputs issues nothing and raises no interrupt
  wire [20:0] requests = {axil_bvalid, axil_rvalid, rd_arvalid, wr_awvalid, wr_wvalid, irq};

`endif

  function automatic void fail(input string what);
    errors++;
    if (errors <= 20) $display("ERROR %0t %s", $time, what);
  endfunction

  always @(negedge clk) begin
    if (checking && ^controls === 1'bx) fail($sformatf("control output unknown %b", controls));
  end

  // Register access through the AXI4-Lite port, all on the falling edge
  task automatic axil_write(input logic [16:0] addr, input logic [31:0] data);
    int waited = 0;
    bit aw_fire;
    bit w_fire;
    @(negedge clk);
    axil_awvalid = 1'b1;
    axil_awaddr  = addr;
    axil_wvalid  = 1'b1;
    axil_wdata   = data;
    axil_wstrb   = 4'hf;
    while (axil_awvalid || axil_wvalid) begin
      aw_fire = axil_awvalid && axil_awready === 1'b1;
      w_fire  = axil_wvalid && axil_wready === 1'b1;
      @(negedge clk);
      if (aw_fire) axil_awvalid = 1'b0;
      if (w_fire) axil_wvalid = 1'b0;
      if (++waited > WAIT_LIMIT) begin
        fail($sformatf("write 0x%05h not accepted", addr));
        axil_awvalid = 1'b0;
        axil_wvalid  = 1'b0;
      end
    end
    waited = 0;
    while (axil_bvalid !== 1'b1 && waited++ < WAIT_LIMIT) @(negedge clk);
    if (axil_bvalid !== 1'b1) fail($sformatf("no write response for 0x%05h", addr));
    else if (axil_bresp !== 2'b00) fail($sformatf("write 0x%05h bresp %b", addr, axil_bresp));
    @(negedge clk);
  endtask

  task automatic axil_read(input logic [16:0] addr, input logic [31:0] expected);
    int waited = 0;
    @(negedge clk);
    axil_arvalid = 1'b1;
    axil_araddr  = addr;
    while (axil_arready !== 1'b1 && waited++ < WAIT_LIMIT) @(negedge clk);
    @(negedge clk);
    axil_arvalid = 1'b0;
    waited = 0;
    while (axil_rvalid !== 1'b1 && waited++ < WAIT_LIMIT) @(negedge clk);
    if (axil_rvalid !== 1'b1) fail($sformatf("no read response for 0x%05h", addr));
    else if (axil_rresp !== 2'b00 || axil_rdata !== expected)
      fail($sformatf(
           "read 0x%05h gave %h resp %b, expected %h", addr, axil_rdata, axil_rresp, expected));
    else $display("read 0x%05h = %h", addr, axil_rdata);
    @(negedge clk);
  endtask

  initial begin
    // Reset from X
    repeat (RESET_CYCLES) @(negedge clk);
    if (^controls === 1'bx) fail($sformatf("control output unknown in reset %b", controls));
    else if (handshakes !== '0) fail($sformatf("handshake asserted in reset %b", handshakes));
    rst_n = 1'b1;
    checking = 1'b1;

    // Idle
    repeat (IDLE_CYCLES) begin
      @(negedge clk);
      if (requests !== '0) fail($sformatf("request or interrupt while idle %b", requests));
    end
    $display("%0d idle cycles after reset, controls %b", IDLE_CYCLES, controls);

`ifdef GL_AXIL
    // One register written and read back, and one reset value (queue 3 RING_BASE_LO and WEIGHT)
    axil_read(17'h0_3014, 32'h0000_0001);
    axil_write(17'h0_3000, 32'ha5a5_5a5a);
    axil_read(17'h0_3000, 32'ha5a5_5a00);
`endif
    repeat (20) @(negedge clk);

    if (errors == 0) begin
      $display("GL PASS");
      $finish;
    end else begin
      $display("GL FAIL %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
