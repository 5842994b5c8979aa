// Row joiner at the unpack output. A REPEAT row can arrive as several segments, each
// ending in a partial group, so the joiner packs the lanes of consecutive segments into
// full groups of eight and marks only the row's own end. Rows of one segment pass one
// group per clock; a row end that overflows the last group takes one extra cycle.
module itb_unpack_join
  import itb_pkg::*;
#(
    localparam int unsigned LANES   = 8,
    localparam int unsigned COUNT_W = $clog2(LANES + 1)
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // Segment groups
    input  logic                     i_valid,
    output logic                     o_ready,
    input  itb_qlane_t [  LANES-1:0] i_lanes,
    input  logic       [COUNT_W-1:0] i_n,
    input  logic                     i_eol,
    input  logic                     i_eot,
    input  logic                     i_more,
    // Row groups
    output logic                     o_valid,
    input  logic                     i_ready,
    output itb_px8_t                 o_px
);

  localparam int unsigned HOLD_W = $clog2(LANES);
  localparam int unsigned TOTAL_W = COUNT_W + 1;

  itb_qlane_t [  LANES-1:0] hold_r;
  logic       [ HOLD_W-1:0] hold_n_r;
  logic                     flush_r;
  logic                     flush_eot_r;

  logic                     out_free;
  logic                     take;
  logic                     row_end;
  logic       [TOTAL_W-1:0] total;
  itb_qlane_t [  LANES-1:0] joined;
  itb_qlane_t [  LANES-1:0] rest;

  assign out_free = !o_valid || i_ready;
  assign o_ready  = out_free && !flush_r;
  assign take     = i_valid && o_ready;
  assign row_end  = i_eol && !i_more;
  assign total    = TOTAL_W'(hold_n_r) + TOTAL_W'(i_n);

  // Lanes behind the held ones, and the input lanes left over past eight
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      joined[lane] = (lane < hold_n_r) ? hold_r[lane] : i_lanes[HOLD_W'(lane-hold_n_r)];
      rest[lane]   = i_lanes[HOLD_W'(lane+LANES-hold_n_r)];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid  <= 1'b0;
      hold_n_r <= '0;
      flush_r  <= 1'b0;
    end else if (flush_r) begin
      if (out_free) begin
        o_valid  <= 1'b1;
        hold_n_r <= '0;
        flush_r  <= 1'b0;
      end
    end else if (take) begin
      if (total >= TOTAL_W'(LANES)) begin
        o_valid  <= 1'b1;
        hold_n_r <= HOLD_W'(total - TOTAL_W'(LANES));
        flush_r  <= row_end && total != TOTAL_W'(LANES);
      end else begin
        o_valid  <= row_end;
        hold_n_r <= row_end ? '0 : HOLD_W'(total);
      end
    end else if (i_ready) begin
      o_valid <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (flush_r) begin
      if (out_free) begin
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          o_px.px[lane]   <= hold_r[lane].px;
          o_px.qoff[lane] <= hold_r[lane].qoff;
        end
        o_px.n   <= 4'(hold_n_r);
        o_px.eol <= 1'b1;
        o_px.eot <= flush_eot_r;
      end
    end else if (take) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        o_px.px[lane]   <= joined[lane].px;
        o_px.qoff[lane] <= joined[lane].qoff;
      end
      o_px.n      <= (total >= TOTAL_W'(LANES)) ? 4'(LANES) : 4'(total);
      o_px.eol    <= row_end && total <= TOTAL_W'(LANES);
      o_px.eot    <= i_eot && row_end && total <= TOTAL_W'(LANES);
      flush_eot_r <= i_eot;
      if (total >= TOTAL_W'(LANES)) begin
        hold_r <= rest;
      end else begin
        hold_r <= joined;
      end
    end
  end

`ifndef SYNTHESIS
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_px
  ));
  a_full_inside_segment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !i_eol |-> i_n == COUNT_W'(LANES));
  a_eot_ends_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_eot |-> row_end);
  a_single_segment_rate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take && hold_n_r == '0 |-> total <= TOTAL_W'(LANES));
`endif

endmodule
