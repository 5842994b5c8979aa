// The compositor applies global and mask alpha, a Porter-Duff rule, ROP3 with the brush or a fill
// to four pixels per clock. This module issues beats and carries their control down a fixed
// 12-stage pipeline, while itb_comp_alpha, itb_comp_blend and itb_comp_recip hold the datapath.
// FILL and ROP3 run through the same stages with unit factors and the SRC rule, so every operation
// has one latency. A beat is popped from every enabled input together and only against a free
// output queue entry, so the pipeline itself never stalls.
module itb_comp
  import itb_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_cmd_valid,
    output logic         o_cmd_ready,
    input  itb_compcmd_t i_cmd,
    input  logic         i_p1_valid,
    output logic         o_p1_ready,
    input  itb_px4_t     i_p1,
    input  logic         i_p2_valid,
    output logic         o_p2_ready,
    input  itb_px4_t     i_p2,
    input  logic         i_mask_valid,
    output logic         o_mask_ready,
    input  itb_px4_t     i_mask,
    output logic         o_px_valid,
    input  logic         i_px_ready,
    output itb_px4_t     o_px
);

  localparam int unsigned LANES = COMP_LANES;
  localparam int unsigned STAGES = 12;
  localparam int unsigned OUT_DEPTH = 16;
  localparam int unsigned CREDIT_W = $clog2(OUT_DEPTH + 1);
  localparam logic [CHAN_W-1:0] OPAQUE = 8'hFF;

  // Per-beat control that travels with the data
  typedef struct packed {
    logic       rop;
    logic       straight_out;
    itb_pd_e    rule;
    itb_chan_t  galpha;
    logic [2:0] n;
    logic       eol;
    logic       eot;
  } ctl_t;

  // Command queue and the tile in progress
  // verilator lint_off UNUSEDSIGNAL
  // The command queue depth is not needed.
  logic         [          1:0] cmd_count;
  // verilator lint_on UNUSEDSIGNAL
  logic                         cmd_valid;
  logic                         cmd_take;
  itb_compcmd_t                 cmd;
  // verilator lint_off UNUSEDSIGNAL
  // The tag and the end-of-job flag are used from the queue head only.
  itb_compcmd_t                 tile_r;
  // verilator lint_on UNUSEDSIGNAL
  logic                         active_r;
  logic         [TILEDIM_W-1:0] x_r;
  logic         [TILEDIM_W-1:0] y_r;

  itb_fifo #(
      .T    (itb_compcmd_t),
      .DEPTH(2)
  ) u_cmd_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_cmd_valid),
      .o_ready(o_cmd_ready),
      .i_data (i_cmd),
      .o_valid(cmd_valid),
      .i_ready(cmd_take),
      .o_data (cmd),
      .o_count(cmd_count)
  );

  // Input registers. The inputs are joined only behind a skid buffer each,
  // because a ready that waited for the valids of the other inputs would run
  // from input to output within the cycle.
  localparam int unsigned INPUTS = 3;
  localparam int unsigned IN_P1 = 0;
  localparam int unsigned IN_P2 = 1;
  localparam int unsigned IN_MASK = 2;

  logic     [INPUTS-1:0] in_valid;
  logic     [INPUTS-1:0] in_ready;
  itb_px4_t [INPUTS-1:0] in_data;
  logic     [INPUTS-1:0] skid_valid;
  logic     [INPUTS-1:0] skid_take;
  itb_px4_t [INPUTS-1:0] skid_data;

  logic                  p1_valid;
  logic                  p1_take;
  itb_px4_t              p1;
  logic                  p2_valid;
  logic                  p2_take;
  itb_px4_t              p2;
  logic                  mask_valid;
  logic                  mask_take;
  itb_px4_t              mask;

  assign in_valid = {i_mask_valid, i_p2_valid, i_p1_valid};
  assign in_data = {i_mask, i_p2, i_p1};
  assign {o_mask_ready, o_p2_ready, o_p1_ready} = in_ready;

  for (genvar input_index = 0; input_index < INPUTS; input_index++) begin : g_skid
    itb_skid #(
        .T(itb_px4_t)
    ) u_skid (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(in_valid[input_index]),
        .o_ready(in_ready[input_index]),
        .i_data (in_data[input_index]),
        .o_valid(skid_valid[input_index]),
        .i_ready(skid_take[input_index]),
        .o_data (skid_data[input_index])
    );
  end

  assign p1_valid = skid_valid[IN_P1];
  assign p1 = skid_data[IN_P1];
  assign p2_valid = skid_valid[IN_P2];
  assign p2 = skid_data[IN_P2];
  assign mask_valid = skid_valid[IN_MASK];
  assign mask = skid_data[IN_MASK];
  assign skid_take = {mask_take, p2_take, p1_take};

  // Beat issue: every enabled input together, and only against a free output entry
  logic [ CREDIT_W-1:0] credit_r;
  logic [ CREDIT_W-1:0] out_count;
  logic                 out_fire;
  logic                 need_p1;
  logic                 need_p2;
  logic                 need_mask;
  logic                 issue;
  logic [TILEDIM_W-1:0] left;
  logic                 row_end;
  logic                 tile_end;

  assign need_p1 = tile_r.s_en && !tile_r.s_pipe;
  assign need_p2 = (tile_r.s_en && tile_r.s_pipe) || tile_r.d_en;
  assign need_mask = tile_r.m_en;
  assign issue = active_r && (credit_r < CREDIT_W'(OUT_DEPTH)) && (!need_p1 || p1_valid) &&
      (!need_p2 || p2_valid) && (!need_mask || mask_valid);
  assign p1_take = issue && need_p1;
  assign p2_take = issue && need_p2;
  assign mask_take = issue && need_mask;

  assign left = tile_r.w - x_r;
  assign row_end = left <= TILEDIM_W'(LANES);
  assign tile_end = row_end && (y_r == tile_r.h - 1'b1);
  assign cmd_take = cmd_valid && (!active_r || (issue && tile_end));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      x_r      <= '0;
      y_r      <= '0;
    end else begin
      if (cmd_take) begin
        active_r <= !(cmd.eoj || cmd.fence);
        x_r      <= '0;
        y_r      <= '0;
      end else if (issue) begin
        if (tile_end) begin
          active_r <= 1'b0;
        end else if (row_end) begin
          x_r <= '0;
          y_r <= y_r + 1'b1;
        end else begin
          x_r <= x_r + TILEDIM_W'(LANES);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (cmd_take) tile_r <= cmd;
  end

  // Operands of the beat
  itb_comp_px_t [LANES-1:0] issue_src;
  itb_comp_px_t [LANES-1:0] issue_dst;
  itb_comp_px_t [LANES-1:0] issue_brush;
  itb_chan_t    [LANES-1:0] issue_mask;
  ctl_t                     issue_ctl;

  always_comb begin
    logic [2:0] brush_row;
    logic [2:0] brush_col;
    brush_row = tile_r.brush_y + 3'(y_r);
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      brush_col = tile_r.brush_x + 3'(x_r) + 3'(lane);
      issue_brush[lane] = itb_comp_px_t'(tile_r.brush[{brush_row, brush_col}] ?
                                   tile_r.brush_fg : tile_r.brush_bg);
      if (tile_r.opkind == OP_FILL) issue_src[lane] = itb_comp_px_t'(tile_r.fill);
      else if (!tile_r.s_en) issue_src[lane] = '0;
      else if (tile_r.s_pipe) issue_src[lane] = itb_comp_px_t'(p2.px[lane]);
      else issue_src[lane] = itb_comp_px_t'(p1.px[lane]);
      if (tile_r.d_en) issue_dst[lane] = itb_comp_px_t'(p2.px[lane]);
      else issue_dst[lane] = '0;
      issue_mask[lane] = (tile_r.m_en && tile_r.opkind == OP_BLEND) ?
          mask.px[lane][PX_W-1-:CHAN_W] : OPAQUE;
    end
    issue_ctl.rop = tile_r.opkind == OP_ROP;
    issue_ctl.straight_out = (tile_r.opkind == OP_BLEND) && !tile_r.o_premult;
    issue_ctl.rule = (tile_r.opkind == OP_BLEND) ? tile_r.pd : PD_SRC;
    issue_ctl.galpha = (tile_r.opkind == OP_BLEND) ? tile_r.galpha : OPAQUE;
    issue_ctl.n = row_end ? 3'(left) : 3'(LANES);
    issue_ctl.eol = row_end;
    issue_ctl.eot = tile_end;
  end

  // Control pipeline
  logic [STAGES:0] valid_r;
  ctl_t [STAGES:0] ctl_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-1:0], issue};
    end
  end

  always_ff @(posedge i_clk) begin
    ctl_r[0] <= issue_ctl;
    for (int unsigned stage = 1; stage <= STAGES; stage++) ctl_r[stage] <= ctl_r[stage-1];
  end

  // Datapath stages
  itb_comp_wide_beat_t src6;
  itb_comp_wide_beat_t dst6;
  itb_comp_beat_t      sum10;
  itb_comp_beat_t      px12;
  itb_px4_t            out_px;
  logic                src_straight;
  logic                dst_straight;

  assign src_straight = (tile_r.opkind == OP_BLEND) && !tile_r.s_premult;
  assign dst_straight = (tile_r.opkind == OP_BLEND) && !tile_r.d_premult;

  itb_comp_alpha u_alpha (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_src         (issue_src),
      .i_dst         (issue_dst),
      .i_brush       (issue_brush),
      .i_mask        (issue_mask),
      .i_src_straight(src_straight),
      .i_dst_straight(dst_straight),
      .i_rop3        (tile_r.rop3),
      .i_rop1        (ctl_r[1].rop),
      .i_galpha2     (ctl_r[2].galpha),
      .i_valid6      (valid_r[6]),
      .o_src6        (src6),
      .o_dst6        (dst6)
  );

  itb_comp_blend u_blend (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid6(valid_r[6]),
      .i_src6  (src6),
      .i_dst6  (dst6),
      .i_rule6 (ctl_r[6].rule),
      .o_sum10 (sum10)
  );

  itb_comp_recip u_recip (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid10   (valid_r[10]),
      .i_sum10     (sum10),
      .i_straight12(ctl_r[12].straight_out),
      .o_px12      (px12)
  );

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) out_px.px[lane] = itb_argb_t'(px12[lane]);
    out_px.n   = ctl_r[12].n;
    out_px.eol = ctl_r[12].eol;
    out_px.eot = ctl_r[12].eot;
  end

  // Output queue sized to the credits, then the output register
  // The skid keeps the queue's read mux off the output port. Its two entries
  // lie outside the credits, which count a beat until it leaves the unit.
  logic     out_ready;
  logic     out_valid;
  logic     out_pop;
  itb_px4_t out_head;

  itb_fifo #(
      .T    (itb_px4_t),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid_r[12]),
      .o_ready(out_ready),
      .i_data (out_px),
      .o_valid(out_valid),
      .i_ready(out_pop),
      .o_data (out_head),
      .o_count(out_count)
  );

  itb_skid #(
      .T(itb_px4_t)
  ) u_out_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(out_valid),
      .o_ready(out_pop),
      .i_data (out_head),
      .o_valid(o_px_valid),
      .i_ready(i_px_ready),
      .o_data (o_px)
  );

  assign out_fire = o_px_valid && i_px_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= '0;
    end else begin
      credit_r <= credit_r + CREDIT_W'(issue) - CREDIT_W'(out_fire);
    end
  end

`ifndef SYNTHESIS
  logic [CREDIT_W-1:0] in_flight;
  logic [         1:0] held_r;

  always_comb begin
    in_flight = '0;
    for (int unsigned stage = 0; stage <= STAGES; stage++) in_flight += CREDIT_W'(valid_r[stage]);
  end

  // Beats in the output register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) held_r <= '0;
    else held_r <= held_r + 2'(out_valid && out_pop) - 2'(out_fire);
  end

  a_credits_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      credit_r == out_count + in_flight + CREDIT_W'(held_r));
  a_out_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[12] |-> out_ready);
  a_pop_together_p1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p1_take |-> p1_valid && (!need_p2 || p2_valid) && (!need_mask || mask_valid));
  a_pop_together_p2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p2_take |-> p2_valid && (!need_p1 || p1_valid) && (!need_mask || mask_valid));
  a_pop_together_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mask_take |-> mask_valid && (!need_p1 || p1_valid) && (!need_p2 || p2_valid));
  a_p1_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p1_take |-> p1.n == issue_ctl.n && p1.eol == issue_ctl.eol && p1.eot == issue_ctl.eot);
  a_p2_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p2_take |-> p2.n == issue_ctl.n && p2.eol == issue_ctl.eol && p2.eot == issue_ctl.eot);
  a_mask_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mask_take |-> mask.n == issue_ctl.n && mask.eol == issue_ctl.eol &&
      mask.eot == issue_ctl.eot);
  a_tile_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_take && !cmd.eoj && !cmd.fence |-> cmd.w != '0 && cmd.h != '0);
  a_marker_no_pixels :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_take && (cmd.eoj || cmd.fence) |=> !active_r && !issue);
  a_marker_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_take && cmd.fence |-> !cmd.eoj);
  a_cmd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid && !o_cmd_ready |=> i_cmd_valid && $stable(
      i_cmd
  ));
  a_p1_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_p1_valid && !o_p1_ready |=> i_p1_valid && $stable(
      i_p1
  ));
  a_p2_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_p2_valid && !o_p2_ready |=> i_p2_valid && $stable(
      i_p2
  ));
  a_mask_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mask_valid && !o_mask_ready |=> i_mask_valid && $stable(
      i_mask
  ));
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_px_valid && !i_px_ready |=> o_px_valid && $stable(
      o_px
  ));
`endif

endmodule
