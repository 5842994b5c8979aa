// Per-tag burst counts, retirement, tile fences and B matching of itb_wdma
module itb_wdma_props
  import itb_pkg::*;
(
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_beat_valid,
    input logic                     i_beat_eoj,
    input logic                     i_beat_fence,
    input logic                     i_beat_last,
    input itb_tag_t                 i_beat_tag,
    input logic      [ADDR_W-8:0]   i_beat_line,
    input logic      [  TAGS-1:0]   i_aborted,
    input logic                     i_wr_awready,
    input logic                     i_wr_wready,
    input logic                     i_wr_bvalid,
    input logic      [AXI_ID_W-1:0] i_wr_bid,
    input logic      [         1:0] i_wr_bresp
);

  localparam int unsigned BURSTS_W = $clog2(8 + WR_ENTRIES + 1);
  localparam int unsigned COUNT_W = $clog2(WR_ENTRIES + 1);

  logic        beat_ready;
  itb_wbeat_t  beat;
  logic        beat_fire;
  logic        retire_valid;
  itb_retire_t retire;
  logic        awvalid;
  logic [AXI_ID_W-1:0] awid;
  logic        bvalid;
  logic        wvalid;
  logic        wlast;

  // Legal beats: bursts of one tag in one 128-byte line, at most four beats,
  // end-of-job and fence markers only between bursts, no beat of a job after its
  // end-of-job marker until the job retires, and none after a fence marker until
  // the fence is answered. An abort stays set until the job retires.
  logic [1:0]  index_r;
  itb_tag_t    burst_tag_r;
  logic [ADDR_W-8:0] burst_line_r;
  logic        mid_burst;

  logic        beat_valid;
  logic [TAGS-1:0] closed_r;
  logic [TAGS-1:0] fenced_r;
  logic        fence_valid;
  itb_tag_t    fence_tag;
  logic [TAGS-1:0] aborted_r;

  assign mid_burst  = index_r != '0;
  assign beat_valid = i_beat_valid && !closed_r[tag_index(beat.tag)] &&
      !fenced_r[tag_index(beat.tag)];
  assign beat_fire  = beat_valid && beat_ready;

  always_comb begin
    beat       = '0;
    beat.eoj   = i_beat_eoj && !mid_burst;
    beat.fence = i_beat_fence && !i_beat_eoj && !mid_burst;
    beat.tag   = mid_burst ? burst_tag_r : i_beat_tag;
    beat.last  = !beat.eoj && !beat.fence && (i_beat_last || (index_r == 2'd3));
    beat.addr  = {mid_burst ? burst_line_r : i_beat_line, index_r, 5'd0};
    beat.strb  = beat.fence ? '0 : '1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      index_r      <= '0;
      burst_tag_r  <= '0;
      burst_line_r <= '0;
    end else if (beat_fire && !beat.eoj && !beat.fence) begin
      index_r <= beat.last ? 2'd0 : index_r + 2'd1;
      if (!mid_burst) begin
        burst_tag_r  <= i_beat_tag;
        burst_line_r <= i_beat_line;
      end
    end
  end

  // B only for a queue with a burst whose AW and last W beat have both been sent.
  // W follows AW order, so a list of AW IDs tells which queue each last beat closes.
  localparam int unsigned AW_LIST = 16;

  logic [COUNT_W-1:0]  open_r   [QUEUES];
  logic [AXI_ID_W-1:0] aw_ids_r [AW_LIST];
  logic [         3:0] aw_head_r;
  logic [         3:0] aw_tail_r;
  logic                wlast_fire;
  logic [AXI_ID_W-1:0] wlast_id;

  assign wlast_id = aw_ids_r[aw_head_r];
  assign bvalid   = i_wr_bvalid && (open_r[i_wr_bid] != '0);

  itb_wdma u_wdma (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_beat_valid    (beat_valid),
      .o_beat_ready    (beat_ready),
      .i_beat          (beat),
      .i_aborted       (aborted_r),
      .o_fence_valid   (fence_valid),
      .o_fence_tag     (fence_tag),
      .o_retire_valid  (retire_valid),
      .o_retire        (retire),
      .o_wr_err_valid  (),
      .o_wr_err        (),
      .o_wr_bytes_valid(),
      .o_wr_bytes      (),
      .o_wr_awvalid    (awvalid),
      .i_wr_awready    (i_wr_awready),
      .o_wr_awid       (awid),
      .o_wr_awaddr     (),
      .o_wr_awlen      (),
      .o_wr_awsize     (),
      .o_wr_awburst    (),
      .o_wr_awprot     (),
      .o_wr_awcache    (),
      .o_wr_awuser     (),
      .o_wr_wvalid     (wvalid),
      .i_wr_wready     (i_wr_wready),
      .o_wr_wdata      (),
      .o_wr_wstrb      (),
      .o_wr_wlast      (wlast),
      .i_wr_bvalid     (bvalid),
      .o_wr_bready     (),
      .i_wr_bid        (i_wr_bid),
      .i_wr_bresp      (i_wr_bresp)
  );

  assign wlast_fire = wvalid && i_wr_wready && wlast;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_head_r <= '0;
      aw_tail_r <= '0;
      for (int q = 0; q < QUEUES; q++) open_r[q] <= '0;
    end else begin
      if (awvalid && i_wr_awready) aw_tail_r <= aw_tail_r + 1'b1;
      if (wlast_fire) aw_head_r <= aw_head_r + 1'b1;
      for (int q = 0; q < QUEUES; q++) begin
        open_r[q] <= open_r[q] + COUNT_W'(wlast_fire && (wlast_id == AXI_ID_W'(q)))
            - COUNT_W'(bvalid && (i_wr_bid == AXI_ID_W'(q)));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (awvalid && i_wr_awready) aw_ids_r[aw_tail_r] <= awid;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fenced_r <= '0;
    end else begin
      if (fence_valid) fenced_r[tag_index(fence_tag)] <= 1'b0;
      if (beat_fire && beat.fence) fenced_r[tag_index(beat.tag)] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      closed_r  <= '0;
      aborted_r <= '0;
    end else begin
      for (int t = 0; t < TAGS; t++) begin
        if (retire_valid && (tag_index(retire.tag) == TAG_W'(t))) begin
          closed_r[t]  <= 1'b0;
          aborted_r[t] <= 1'b0;
        end else begin
          if (beat_fire && beat.eoj && (tag_index(beat.tag) == TAG_W'(t))) closed_r[t] <= 1'b1;
          if (i_aborted[t]) aborted_r[t] <= 1'b1;
        end
      end
    end
  end

  // Unit state
  logic                resp_valid;
  logic                resp_record;
  itb_tag_t            resp_tag;
  logic                aw_skip;
  itb_tag_t            skip_tag;
  logic [BURSTS_W-1:0] resp_bursts;
  logic [BURSTS_W-1:0] skip_bursts;
  logic [BURSTS_W-1:0] retire_bursts;
  logic [ COUNT_W-1:0] listed;
  logic [BURSTS_W-1:0] fence_bursts;

  assign resp_valid    = u_wdma.resp_valid;
  assign resp_record   = u_wdma.resp_record;
  assign resp_tag      = u_wdma.resp_tag;
  assign aw_skip       = u_wdma.aw_skip;
  assign skip_tag      = u_wdma.slot_tag_r[u_wdma.aw_slot];
  assign resp_bursts   = u_wdma.bursts_r[tag_index(resp_tag)];
  assign skip_bursts   = u_wdma.bursts_r[tag_index(skip_tag)];
  assign retire_bursts = u_wdma.bursts_r[tag_index(retire.tag)];
  assign listed        = u_wdma.u_track.count_r[i_wr_bid];
  assign fence_bursts  = u_wdma.bursts_r[tag_index(fence_tag)];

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
      if (resp_valid && !resp_record) assert (resp_bursts != '0);
      if (aw_skip) assert (skip_bursts != '0);
      if (retire_valid) assert (retire_bursts == '0);
      if (bvalid) assert (listed != '0);
      if (fence_valid) assert (fenced_r[tag_index(fence_tag)]);
      if (fence_valid) assert (fence_bursts == '0);
    end
  end
`endif

`ifdef VERILATOR
  // Concurrent copies
  p_resp_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      resp_valid && !resp_record |-> resp_bursts != '0);
  p_skip_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_skip |-> skip_bursts != '0);
  p_retire_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retire_valid |-> retire_bursts == '0);
  p_fence_answer_fenced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fence_valid |-> fenced_r[tag_index(fence_tag)]);
  p_fence_answer_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fence_valid |-> fence_bursts == '0);
  p_b_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bvalid |-> listed != '0);
`endif

endmodule
