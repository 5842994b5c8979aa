// Arbitration checks of itb_rdma: the descriptor reserve, queue caps and one grant
module itb_rdma_props
  import itb_pkg::*;
(
    input logic                       i_clk,
    input logic                       i_rst_n,
    input itb_qcfg_t   [ QUEUES-1:0]  i_qcfg,
    input logic                       i_dreq_valid,
    input itb_dreq_t                  i_dreq,
    input logic                       i_rdseg_valid,
    input itb_rdseg_t                 i_rdseg,
    input logic        [        4:0]  i_rbeat_ready,
    input logic                       i_rd_arready,
    input logic                       i_rd_rvalid,
    input logic        [AXI_ID_W-1:0] i_rd_rid,
    input logic        [  BEAT_W-1:0] i_rd_rdata,
    input logic        [         1:0] i_rd_rresp,
    input logic                       i_rd_rlast
);

  localparam int unsigned COUNT_W = $clog2(RD_ENTRIES + 1);

  logic                dreq_ready;
  logic                rdseg_ready;
  logic                arvalid;
  logic                rvalid;
  itb_dreq_t           dreq;
  itb_rdseg_t          rdseg;

  // Legal stimulus: in-line descriptor requests, nonempty pipe segments, known read IDs
  always_comb begin
    dreq            = i_dreq;
    dreq.addr[4:0]  = '0;
    dreq.len        = i_dreq.len & ~i_dreq.addr[6:5];
    rdseg           = i_rdseg;
    if ((rdseg.stream == STR_DESC) || (32'(rdseg.stream) > 5)) rdseg.stream = STR_P1_Y;
    if (rdseg.bytes == '0) rdseg.bytes = ROWBYTES_W'(1);
  end

  assign rvalid = i_rd_rvalid && (32'(i_rd_rid) < 6);

  itb_rdma u_rdma (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_qcfg          (i_qcfg),
      .i_dreq_valid    (i_dreq_valid),
      .o_dreq_ready    (dreq_ready),
      .i_dreq          (dreq),
      .o_dbeat_valid   (),
      .o_dbeat         (),
      .i_rdseg_valid   (i_rdseg_valid),
      .o_rdseg_ready   (rdseg_ready),
      .i_rdseg         (rdseg),
      .o_rbeat_valid   (),
      .i_rbeat_ready   (i_rbeat_ready),
      .o_rbeat         (),
      .o_rd_err_valid  (),
      .o_rd_err        (),
      .o_rd_bytes_valid(),
      .o_rd_bytes      (),
      .o_rd_arvalid    (arvalid),
      .i_rd_arready    (i_rd_arready),
      .o_rd_arid       (),
      .o_rd_araddr     (),
      .o_rd_arlen      (),
      .o_rd_arsize     (),
      .o_rd_arburst    (),
      .o_rd_arprot     (),
      .o_rd_arcache    (),
      .o_rd_aruser     (),
      .i_rd_rvalid     (rvalid),
      .o_rd_rready     (),
      .i_rd_rid        (i_rd_rid),
      .i_rd_rdata      (i_rd_rdata),
      .i_rd_rresp      (i_rd_rresp),
      .i_rd_rlast      (i_rd_rlast)
  );

  // Issue decisions inside the unit
  logic               grant_desc;
  logic [        4:0] grant_pipe;
  logic               issue_valid;
  itb_queue_t         issue_queue;
  logic [COUNT_W-1:0] free_count;
  logic [COUNT_W-1:0] issue_queue_count;
  logic [RDCAP_W-1:0] cap_r               [QUEUES];

  logic [        5:0] grants;

  assign grant_desc        = u_rdma.grant_desc;
  assign grant_pipe        = u_rdma.grant_pipe;
  assign issue_valid       = u_rdma.issue_valid;
  assign issue_queue       = u_rdma.issue_tag.queue;
  assign free_count        = u_rdma.free_count;
  assign issue_queue_count = u_rdma.queue_count_r[issue_queue];
  assign grants            = {grant_desc, grant_pipe};

  // Cap of the last cycle, seen by the registered cap test
  always_ff @(posedge i_clk) begin
    for (int q = 0; q < QUEUES; q++) begin
      cap_r[q] <= (i_qcfg[q].rd_cap == '0) ? RDCAP_W'(1) : i_qcfg[q].rd_cap;
    end
  end

`ifdef FORMAL
  // Reset in the first cycle
  logic init_r;

  initial init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  always_comb begin
    if (i_rst_n) begin
      if (grant_pipe != '0) assert (free_count > COUNT_W'(RD_ENTRIES_DESC));
      if (grant_desc) assert (free_count != '0);
      assert ((grants & (grants - 1'b1)) == '0);
      if (issue_valid) assert (issue_queue_count < COUNT_W'(cap_r[issue_queue]));
    end else begin
      assert (!arvalid && !dreq_ready && !rdseg_ready);
    end
  end
`endif

`ifdef VERILATOR
  // Concurrent copies
  p_pipe_leaves_reserve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant_pipe != '0 |-> free_count > COUNT_W'(RD_ENTRIES_DESC));
  p_desc_has_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_desc |-> free_count != '0);
  p_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grants));
  p_under_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_valid |-> issue_queue_count < COUNT_W'(cap_r[issue_queue]));
  p_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !arvalid && !dreq_ready && !rdseg_ready);
`endif

endmodule
