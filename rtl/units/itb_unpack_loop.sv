// Pattern replay of narrow REPEAT rows, between the window and the joiner. A looped
// row arrives as the whole source rect row of at most 64 pixels, which we keep in a
// short_row buffer, and then we send loop.px pixels from index loop.skip on, wrapping at
// the rect width, eight per clock. A row narrower than eight pixels is stored
// repeated to a period of eight or more, so an output group reads two buffer rows
// through a funnel and the wrapped lanes come from buffer row 0. Other rows pass
// through one register.
module itb_unpack_loop
  import itb_pkg::*;
#(
    localparam int unsigned LANES   = 8,
    localparam int unsigned COUNT_W = $clog2(LANES + 1)
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // Window groups
    input  logic                      i_valid,
    output logic                      o_ready,
    input  itb_qlane_t  [  LANES-1:0] i_lanes,
    input  logic        [COUNT_W-1:0] i_n,
    input  logic                      i_eol,
    input  logic                      i_eot,
    input  logic                      i_more,
    input  itb_uploop_t               i_loop,
    // Groups to the joiner
    output logic                      o_valid,
    input  logic                      i_ready,
    output itb_qlane_t  [  LANES-1:0] o_lanes,
    output logic        [COUNT_W-1:0] o_n,
    output logic                      o_eol,
    output logic                      o_eot,
    output logic                      o_more
);

  localparam int unsigned ROWS = LOOP_MAX_PX / LANES;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned POS_W = LOOP_SKIP_W;
  localparam int unsigned PERIOD_W = LOOP_SKIP_W + 1;
  localparam int unsigned SMALL_ENTRIES = 2 * LANES;

  itb_qlane_t [    ROWS-1:0][LANES-1:0] buf_r;
  logic       [   ROW_W-1:0]            cap_row_r;
  logic                                 replay_r;
  logic       [   POS_W-1:0]            pos_r;
  logic       [PERIOD_W-1:0]            period_r;
  logic       [ ROWPX_W-1:0]            left_r;
  logic                                 eot_r;

  logic                                 out_free;
  logic                                 pass_take;
  logic                                 cap_take;
  logic                                 replay_go;
  logic                                 replay_end;

  assign out_free   = !o_valid || i_ready;
  assign o_ready    = !replay_r && (i_loop.en || out_free);
  assign pass_take  = i_valid && o_ready && !i_loop.en;
  assign cap_take   = i_valid && o_ready && i_loop.en;
  assign replay_go  = replay_r && out_free;
  assign replay_end = replay_go && left_r <= ROWPX_W'(LANES);

  // Row width and the stored period, a multiple of the width of at least eight
  logic [PERIOD_W-1:0] width;
  logic [PERIOD_W-1:0] period;
  logic                short_row;

  assign width = PERIOD_W'({cap_row_r, LANE_W'(0)}) + PERIOD_W'(i_n);
  assign short_row = width < PERIOD_W'(LANES);

  always_comb begin
    case (width)
      PERIOD_W'(1), PERIOD_W'(2), PERIOD_W'(4): period = PERIOD_W'(8);
      PERIOD_W'(3): period = PERIOD_W'(9);
      PERIOD_W'(5): period = PERIOD_W'(10);
      PERIOD_W'(6): period = PERIOD_W'(12);
      PERIOD_W'(7): period = PERIOD_W'(14);
      default: period = width;
    endcase
  end

  // Capture: whole groups in row order, or one short row spread over two rows
  itb_qlane_t [SMALL_ENTRIES-1:0] spread;

  for (genvar entry = 0; entry < SMALL_ENTRIES; entry++) begin : g_spread
    always_comb begin
      case (i_n)
        COUNT_W'(1): spread[entry] = i_lanes[0];
        COUNT_W'(2): spread[entry] = i_lanes[entry%2];
        COUNT_W'(3): spread[entry] = i_lanes[entry%3];
        COUNT_W'(4): spread[entry] = i_lanes[entry%4];
        COUNT_W'(5): spread[entry] = i_lanes[entry%5];
        COUNT_W'(6): spread[entry] = i_lanes[entry%6];
        COUNT_W'(7): spread[entry] = i_lanes[entry%7];
        default: spread[entry] = i_lanes[entry%LANES];
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (cap_take) begin
      if (i_eol && short_row) begin
        buf_r[0] <= spread[LANES-1:0];
        buf_r[1] <= spread[SMALL_ENTRIES-1:LANES];
      end else begin
        buf_r[cap_row_r] <= i_lanes;
      end
    end
  end

  // Replay lanes: a funnel over two buffer rows, and row 0 past the wrap
  logic       [   ROW_W-1:0] row_lo;
  logic       [   ROW_W-1:0] row_hi;
  logic       [  LANE_W-1:0] shift;
  logic       [PERIOD_W-1:0] to_wrap;
  itb_qlane_t [ 2*LANES-1:0] pair;
  itb_qlane_t [   LANES-1:0] replay_lanes;

  assign row_lo  = pos_r[POS_W-1:LANE_W];
  assign row_hi  = row_lo + 1'b1;
  assign shift   = pos_r[LANE_W-1:0];
  assign to_wrap = period_r - PERIOD_W'(pos_r);
  assign pair    = {buf_r[row_hi], buf_r[row_lo]};

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic [LANE_W-1:0] wrapped;
      wrapped = LANE_W'(lane) - to_wrap[LANE_W-1:0];
      if (PERIOD_W'(lane) < to_wrap) begin
        replay_lanes[lane] = pair[(LANE_W+1)'(shift)+(LANE_W+1)'(lane)];
      end else begin
        replay_lanes[lane] = buf_r[0][wrapped];
      end
    end
  end

  // Next position, at most one period back
  logic [PERIOD_W:0] pos_step;

  assign pos_step = (PERIOD_W + 1)'(pos_r) + (PERIOD_W + 1)'(LANES);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      replay_r  <= 1'b0;
      cap_row_r <= '0;
    end else begin
      if (cap_take) cap_row_r <= i_eol ? '0 : cap_row_r + 1'b1;
      if (cap_take && i_eol) replay_r <= 1'b1;
      else if (replay_end) replay_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cap_take && i_eol) begin
      pos_r    <= i_loop.skip;
      period_r <= period;
      left_r   <= i_loop.px;
      eot_r    <= i_eot;
    end else if (replay_go) begin
      pos_r  <= (pos_step >= (PERIOD_W + 1)'(period_r)) ?
          POS_W'(pos_step - (PERIOD_W + 1)'(period_r)) : POS_W'(pos_step);
      left_r <= left_r - ROWPX_W'(LANES);
    end
  end

  // Output register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else if (replay_go || pass_take) begin
      o_valid <= 1'b1;
    end else if (i_ready) begin
      o_valid <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (replay_go) begin
      o_lanes <= replay_lanes;
      o_n     <= replay_end ? COUNT_W'(left_r) : COUNT_W'(LANES);
      o_eol   <= replay_end;
      o_eot   <= replay_end && eot_r;
      o_more  <= 1'b0;
    end else if (pass_take) begin
      o_lanes <= i_lanes;
      o_n     <= i_n;
      o_eol   <= i_eol;
      o_eot   <= i_eot;
      o_more  <= i_more;
    end
  end

`ifndef SYNTHESIS
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_lanes
  ) && $stable(
      o_n
  ) && $stable(
      o_eol
  ));
  a_loop_ends_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_loop.en |-> !i_more);
  a_loop_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cap_take && !i_eol |-> cap_row_r != ROW_W'(ROWS - 1));
  a_loop_full_groups :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cap_take && !i_eol |-> i_n == COUNT_W'(LANES));
  a_skip_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cap_take && i_eol |-> PERIOD_W'(i_loop.skip) < width && i_loop.px != '0);
  a_period_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      replay_r |-> period_r >= PERIOD_W'(LANES) && period_r <= PERIOD_W'(LOOP_MAX_PX) &&
          PERIOD_W'(pos_r) < period_r);
`endif

endmodule
