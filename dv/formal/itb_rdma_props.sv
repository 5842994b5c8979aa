// Arbitration and routing checks of itb_rdma
module itb_rdma_props
  import itb_pkg::*;
#(
    parameter int unsigned CHECK = 0
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input itb_qcfg_t  [  QUEUES-1:0] i_qcfg,
    input itb_qos_t   [  QUEUES-1:0] i_qos_value,
    input logic       [  QUEUES-1:0] i_id0_wait,
    input logic                      i_dreq_valid,
    input itb_dreq_t                 i_dreq,
    input logic                      i_rdseg_valid,
    input itb_rdseg_t                i_rdseg,
    input logic       [         4:0] i_rbeat_ready,
    input logic                      i_rd_arready,
    input logic                      i_rd_rvalid,
    input logic       [AXI_ID_W-1:0] i_rd_rid,
    input logic       [  BEAT_W-1:0] i_rd_rdata,
    input logic       [         1:0] i_rd_rresp,
    input logic                      i_rd_rlast,
    input logic                      i_watch
);

  localparam int unsigned COUNT_W = $clog2(RD_ENTRIES + 1);
  localparam int unsigned STREAMS = 6;
  localparam int unsigned BURSTS_W = 10;

  // Proof selection: arbitration, read data routing, or AR fields
  localparam int unsigned CHECK_ARBITER = 0;
  localparam int unsigned CHECK_ROUTE = 1;
  localparam int unsigned CHECK_FIELDS = 2;

  logic                           dreq_ready;
  logic                           rdseg_ready;
  logic                           arvalid;
  logic            [AXI_ID_W-1:0] arid;
  itb_prot_t                      arprot;
  logic            [        15:0] aruser;
  logic            [         7:0] arlen;
  logic            [   QOS_W-1:0] arqos;
  logic                           desc_charge_valid;
  itb_bus_charge_t                desc_charge;
  logic                           rready;
  logic                           dbeat_valid;
  itb_dbeat_t                     dbeat;
  logic                           rvalid;
  itb_dreq_t                      dreq;
  itb_rdseg_t                     rdseg;

  // Legal stimulus: in-line descriptor requests, nonempty pipe segments, known read IDs
  always_comb begin
    dreq           = i_dreq;
    dreq.addr[4:0] = '0;
    dreq.len       = i_dreq.len & ~i_dreq.addr[6:5];
    rdseg          = i_rdseg;
    if ((rdseg.stream == STR_DESC) || (32'(rdseg.stream) > 5)) rdseg.stream = STR_P1_Y;
    if (rdseg.bytes == '0) rdseg.bytes = ROWBYTES_W'(1);

    // The field proof keeps segments below 4 KB and 256 bytes long, which leaves
    // up to three bursts each and keeps the bounded run short.
    if (CHECK == CHECK_FIELDS) begin
      rdseg.addr[ADDR_W-1:12] = '0;
      rdseg.bytes[ROWBYTES_W-1:8] = '0;
      if (rdseg.bytes == '0) rdseg.bytes = ROWBYTES_W'(1);
    end
  end

  assign rvalid = i_rd_rvalid && (32'(i_rd_rid) < 6);

  itb_rdma u_rdma (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_qcfg             (i_qcfg),
      .i_qos_value        (i_qos_value),
      .i_id0_wait         (i_id0_wait),
      .i_dreq_valid       (i_dreq_valid),
      .o_dreq_ready       (dreq_ready),
      .i_dreq             (dreq),
      .o_dbeat_valid      (dbeat_valid),
      .o_dbeat            (dbeat),
      .i_rdseg_valid      (i_rdseg_valid),
      .o_rdseg_ready      (rdseg_ready),
      .i_rdseg            (rdseg),
      .o_rbeat_valid      (),
      .i_rbeat_ready      (i_rbeat_ready),
      .o_rbeat            (),
      .o_rd_err_valid     (),
      .o_rd_err           (),
      .o_rd_bytes_valid   (),
      .o_rd_bytes         (),
      .o_desc_charge_valid(desc_charge_valid),
      .o_desc_charge      (desc_charge),
      .o_rd_arvalid       (arvalid),
      .i_rd_arready       (i_rd_arready),
      .o_rd_arid          (arid),
      .o_rd_araddr        (),
      .o_rd_arlen         (arlen),
      .o_rd_arsize        (),
      .o_rd_arburst       (),
      .o_rd_arprot        (arprot),
      .o_rd_arcache       (),
      .o_rd_aruser        (aruser),
      .o_rd_arqos         (arqos),
      .i_rd_rvalid        (rvalid),
      .o_rd_rready        (rready),
      .i_rd_rid           (i_rd_rid),
      .i_rd_rdata         (i_rd_rdata),
      .i_rd_rresp         (i_rd_rresp),
      .i_rd_rlast         (i_rd_rlast)
  );

  // Issue decisions inside the unit
  logic                     grant_desc;
  logic       [        4:0] grant_pipe;
  logic                     issue_valid;
  itb_queue_t               issue_queue;
  logic       [COUNT_W-1:0] free_count;
  logic       [COUNT_W-1:0] issue_queue_count;
  logic       [RDCAP_W-1:0] cap_r             [QUEUES];

  logic       [        5:0] grants;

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

  // ARQOS held under back-pressure, and one descriptor charge for every ID 0
  // handshake with the burst's bytes
  logic             ar_wait_r;
  logic [QOS_W-1:0] arqos_r;
  logic             arqos_held;
  logic             charge_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ar_wait_r <= 1'b0;
    else ar_wait_r <= arvalid && !i_rd_arready;
    arqos_r <= arqos;
  end

  assign arqos_held = !ar_wait_r || (arqos == arqos_r);
  assign charge_ok = (desc_charge_valid == (arvalid && i_rd_arready && (arid == '0))) &&
      (!desc_charge_valid || (desc_charge.bytes == 8'((32'(arlen) + 1) * 32)));

  // Read data routing: each accepted R beat, a cycle later, goes to itb_desc for ID 0
  // and to exactly the ring of stream n for ID n, with its data and error bit
  logic                prior_valid_r;
  logic [AXI_ID_W-1:0] prior_id_r;
  logic [  BEAT_W-1:0] prior_data_r;
  logic                prior_err_r;
  logic [         4:0] fill_valid;
  logic [         4:0] fill_routed;
  logic [         4:0] fill_intact;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) prior_valid_r <= 1'b0;
    else prior_valid_r <= rvalid && rready;
  end

  always_ff @(posedge i_clk) begin
    if (rvalid) begin
      prior_id_r   <= i_rd_rid;
      prior_data_r <= i_rd_rdata;
      prior_err_r  <= i_rd_rresp[1];
    end
  end

  for (genvar stream = 1; stream < STREAMS; stream++) begin : g_route
    assign fill_valid[stream-1] = u_rdma.g_buffer[stream-1].u_stream.i_fill_valid;
    assign fill_routed[stream-1] = fill_valid[stream-1]
        == (prior_valid_r && (prior_id_r == AXI_ID_W'(stream)));
    assign fill_intact[stream-1] = !fill_valid[stream-1]
        || ((u_rdma.g_buffer[stream-1].u_stream.i_fill_data == prior_data_r)
        && (u_rdma.g_buffer[stream-1].u_stream.i_fill_err == prior_err_r));
  end

  logic desc_routed;
  logic desc_intact;

  assign desc_routed = dbeat_valid == (prior_valid_r && (prior_id_r == '0));
  assign desc_intact = !dbeat_valid
      || ((dbeat.data == prior_data_r) && (dbeat.resp[1] == prior_err_r));

  // AR fields: one watched segment and the bursts of its stream ahead of it. A
  // segment is cut at 128-byte lines, so its burst count follows from its first
  // beat in the line and its beat count.
  logic                    seg_fire;
  logic     [         2:0] seg_stream;
  logic     [         1:0] seg_first;
  logic     [ROWBYTES_W:0] seg_beats;
  logic     [BURSTS_W-1:0] seg_bursts;
  logic                    ar_fire;
  logic     [BURSTS_W-1:0] ar_pending_r   [STREAMS];
  logic     [BURSTS_W-1:0] issue_pending_r[STREAMS];
  logic                    issue_valid_w;
  logic     [AXI_ID_W-1:0] issue_id;
  itb_tag_t                issue_tag;

  assign seg_fire = i_rdseg_valid && rdseg_ready;
  assign seg_stream = 3'(rdseg.stream);
  assign seg_first = rdseg.addr[6:5];
  assign seg_beats  = (ROWBYTES_W + 1)'(((ROWBYTES_W + 1)'(rdseg.addr[4:0]) + (ROWBYTES_W + 1)'(rdseg.bytes)
      + (ROWBYTES_W + 1)'(31)) >> 5);
  assign seg_bursts = BURSTS_W'(((BURSTS_W + 4)'(seg_first) + (BURSTS_W + 4)'(seg_beats) + 3) >> 2);
  assign ar_fire = arvalid && i_rd_arready;
  assign issue_valid_w = u_rdma.issue_valid;
  assign issue_id = AXI_ID_W'(u_rdma.issue_id);
  assign issue_tag = u_rdma.issue_tag;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        ar_pending_r[stream]    <= '0;
        issue_pending_r[stream] <= '0;
      end
    end else begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        ar_pending_r[stream] <= ar_pending_r[stream]
            + ((seg_fire && (seg_stream == 3'(stream))) ? seg_bursts : '0)
            - BURSTS_W'(ar_fire && (arid == AXI_ID_W'(stream)) && (stream != 0));
        issue_pending_r[stream] <= issue_pending_r[stream]
            + ((seg_fire && (seg_stream == 3'(stream))) ? seg_bursts : '0)
            - BURSTS_W'(issue_valid_w && (issue_id == AXI_ID_W'(stream)) && (stream != 0));
      end
    end
  end

  logic                     watch_armed_r;
  logic      [         2:0] watch_stream_r;
  itb_tag_t                 watch_tag_r;
  itb_sid_t                 watch_sid_r;
  itb_prot_t                watch_prot_r;
  logic      [  ADDR_W-1:7] watch_line_r;
  logic      [         1:0] watch_first_r;
  logic                     watch_started_r;
  logic      [BURSTS_W-1:0] watch_ar_ahead_r;
  logic      [BURSTS_W-1:0] watch_ar_left_r;
  logic      [BURSTS_W-1:0] watch_issue_ahead_r;
  logic      [BURSTS_W-1:0] watch_issue_left_r;
  logic                     watch_ar;
  logic                     watch_issue;

  assign watch_ar = ar_fire && watch_armed_r && (arid == AXI_ID_W'(watch_stream_r))
      && (watch_ar_ahead_r == '0) && (watch_ar_left_r != '0);
  assign watch_issue = issue_valid_w && watch_armed_r && (issue_id == AXI_ID_W'(watch_stream_r))
      && (watch_issue_ahead_r == '0) && (watch_issue_left_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_armed_r       <= 1'b0;
      watch_stream_r      <= '0;
      watch_tag_r         <= '0;
      watch_sid_r         <= '0;
      watch_prot_r        <= '0;
      watch_line_r        <= '0;
      watch_first_r       <= '0;
      watch_started_r     <= 1'b0;
      watch_ar_ahead_r    <= '0;
      watch_ar_left_r     <= '0;
      watch_issue_ahead_r <= '0;
      watch_issue_left_r  <= '0;
    end else if (seg_fire && i_watch && !watch_armed_r) begin
      watch_armed_r <= 1'b1;
      watch_stream_r <= seg_stream;
      watch_tag_r <= rdseg.tag;
      watch_sid_r <= rdseg.sid;
      watch_prot_r <= rdseg.prot;
      watch_line_r <= rdseg.addr[ADDR_W-1:7];
      watch_first_r <= seg_first;
      watch_ar_ahead_r    <= ar_pending_r[seg_stream]
          - BURSTS_W'(ar_fire && (arid == AXI_ID_W'(seg_stream)));
      watch_ar_left_r <= seg_bursts;
      watch_issue_ahead_r <= issue_pending_r[seg_stream]
          - BURSTS_W'(issue_valid_w && (issue_id == AXI_ID_W'(seg_stream)));
      watch_issue_left_r <= seg_bursts;
    end else if (watch_armed_r) begin
      if (ar_fire && (arid == AXI_ID_W'(watch_stream_r))) begin
        if (watch_ar_ahead_r != '0) begin
          watch_ar_ahead_r <= watch_ar_ahead_r - 1'b1;
        end else if (watch_ar_left_r != '0) begin
          watch_ar_left_r <= watch_ar_left_r - 1'b1;
          watch_line_r    <= watch_line_r + 1'b1;
          watch_started_r <= 1'b1;
        end
      end
      if (issue_valid_w && (issue_id == AXI_ID_W'(watch_stream_r))) begin
        if (watch_issue_ahead_r != '0) watch_issue_ahead_r <= watch_issue_ahead_r - 1'b1;
        else if (watch_issue_left_r != '0) watch_issue_left_r <= watch_issue_left_r - 1'b1;
      end
    end
  end

  logic ar_fields_ok;
  logic ar_known;

  assign ar_fields_ok = !watch_ar || ((arprot == watch_prot_r) && (aruser == watch_sid_r[15:0])
      && (u_rdma.o_rd_araddr[ADDR_W-1:7] == watch_line_r)
      && (u_rdma.o_rd_araddr[6:5] == (watch_started_r ? 2'd0 : watch_first_r)));
  assign ar_known = !ar_fire || (arid == '0) || (32'(arid) < STREAMS && ar_pending_r[arid] != '0);

`ifdef FORMAL
  // Reset in the first cycle
  logic init_r;

  initial init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  always_comb begin
    if (i_rst_n && (CHECK == CHECK_ROUTE)) begin
      assert (fill_routed == '1);
      assert (fill_intact == '1);
      assert (desc_routed);
      assert (desc_intact);
    end
  end

  always_comb begin
    if (i_rst_n && (CHECK == CHECK_FIELDS)) begin
      assert (ar_fields_ok);
      assert (ar_known);
      if (watch_issue) assert (issue_tag == watch_tag_r);
    end
  end

  always_comb begin
    if (CHECK != CHECK_ARBITER) begin
    end else if (i_rst_n) begin
      if (grant_pipe != '0) assert (free_count > COUNT_W'(RD_ENTRIES_DESC));
      if (grant_desc) assert (free_count != '0);
      assert ((grants & (grants - 1'b1)) == '0);
      if (issue_valid) assert (issue_queue_count < COUNT_W'(cap_r[issue_queue]));
      assert (arqos_held);
      assert (charge_ok);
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
  p_beat_routed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_routed == '1 && desc_routed);
  p_beat_intact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_intact == '1 && desc_intact);
  p_ar_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_fields_ok);
  p_ar_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_known);
  p_issue_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) watch_issue |-> issue_tag == watch_tag_r);
  p_arqos_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) arqos_held);
  p_desc_charge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) charge_ok);
  p_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !arvalid && !dreq_ready && !rdseg_ready);
`endif

endmodule
