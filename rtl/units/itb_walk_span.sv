// Source span of one stream of a tile on each axis, the first half of the
// walker's mapping pipe. We multiply the tile's first intermediate pixel and size
// by the steps, add the polyphase centre offset and tap reach, and then either
// clamp the span to the source rect with replication counts or, for REPEAT,
// start it at the first index wrapped into the rect.
module itb_walk_span
  import itb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic           i_valid,
    input itb_walk_feed_t i_feed,

    output logic            o_valid,
    output itb_walk_carry_t o_carry,
    output itb_walk_axis_t  o_h,
    output itb_walk_axis_t  o_v
);

  localparam int unsigned STEP_LO_W = 14;
  localparam int unsigned STEP_HI_W = STEP_W - STEP_LO_W;
  localparam int unsigned POS_W = COORD_W + STEP_W;
  localparam int unsigned EXT_W = TILEDIM_W + STEP_W;
  localparam int unsigned INDEX_S_W = WALK_INDEX_W;
  localparam int unsigned WRAP_W = INDEX_S_W - 1;
  localparam int unsigned PREP = 6;
  localparam int unsigned CLAMP = PREP + WRAP_W + 1;
  localparam int unsigned STAGES = CLAMP + 1;
  localparam logic [POS_W:0] HALF_PIXEL = (POS_W + 1)'(1) << (FRAC_W - 1);

  typedef logic signed [INDEX_S_W-1:0] index_t;

  typedef itb_walk_carry_t carry_t;
  typedef itb_walk_axis_t axis_t;

  logic   [STAGES-1:0] valid_r;
  carry_t [STAGES-1:0] carry_r;

  // Valid chain
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    carry_r[0] <= i_feed.carry;
    for (int unsigned stage = 1; stage < STAGES; stage++) begin
      carry_r[stage] <= carry_r[stage-1];
    end
  end

  // Partial products of start and extent. A polyphase extent runs from the
  // first output centre to the last, so it spans one output fewer.
  logic [  COORD_W+STEP_HI_W-1:0] pos_h_hi_r;
  logic [  COORD_W+STEP_LO_W-1:0] pos_h_lo_r;
  logic [  COORD_W+STEP_HI_W-1:0] pos_v_hi_r;
  logic [  COORD_W+STEP_LO_W-1:0] pos_v_lo_r;
  logic [TILEDIM_W+STEP_HI_W-1:0] ext_h_hi_r;
  logic [TILEDIM_W+STEP_LO_W-1:0] ext_h_lo_r;
  logic [TILEDIM_W+STEP_HI_W-1:0] ext_v_hi_r;
  logic [TILEDIM_W+STEP_LO_W-1:0] ext_v_lo_r;
  logic [             STEP_W-1:0] centre_h_r;
  logic [             STEP_W-1:0] centre_v_r;

  always_ff @(posedge i_clk) begin
    logic [TILEDIM_W-1:0] span_h;
    logic [TILEDIM_W-1:0] span_v;
    span_h = i_feed.carry.poly_h ? i_feed.iw - 1'b1 : i_feed.iw;
    span_v = i_feed.carry.poly_v ? i_feed.ih - 1'b1 : i_feed.ih;
    pos_h_hi_r <= (COORD_W + STEP_HI_W)'(i_feed.u0) * (COORD_W + STEP_HI_W)'(i_feed.step_h[STEP_W-1:STEP_LO_W]);
    pos_h_lo_r <= (COORD_W + STEP_LO_W)'(i_feed.u0) * (COORD_W + STEP_LO_W)'(i_feed.step_h[STEP_LO_W-1:0]);
    pos_v_hi_r <= (COORD_W + STEP_HI_W)'(i_feed.v0) * (COORD_W + STEP_HI_W)'(i_feed.step_v[STEP_W-1:STEP_LO_W]);
    pos_v_lo_r <= (COORD_W + STEP_LO_W)'(i_feed.v0) * (COORD_W + STEP_LO_W)'(i_feed.step_v[STEP_LO_W-1:0]);
    ext_h_hi_r <= (TILEDIM_W + STEP_HI_W)'(span_h) * (TILEDIM_W + STEP_HI_W)'(i_feed.step_h[STEP_W-1:STEP_LO_W]);
    ext_h_lo_r <= (TILEDIM_W + STEP_LO_W)'(span_h) * (TILEDIM_W + STEP_LO_W)'(i_feed.step_h[STEP_LO_W-1:0]);
    ext_v_hi_r <= (TILEDIM_W + STEP_HI_W)'(span_v) * (TILEDIM_W + STEP_HI_W)'(i_feed.step_v[STEP_W-1:STEP_LO_W]);
    ext_v_lo_r <= (TILEDIM_W + STEP_LO_W)'(span_v) * (TILEDIM_W + STEP_LO_W)'(i_feed.step_v[STEP_LO_W-1:0]);
    centre_h_r <= i_feed.carry.poly_h ? i_feed.step_h >> 1 : '0;
    centre_v_r <= i_feed.carry.poly_v ? i_feed.step_v >> 1 : '0;
  end

  // Sum of the partial products
  logic [ POS_W-1:0] pos_h_r;
  logic [ POS_W-1:0] pos_v_r;
  logic [ EXT_W-1:0] ext_h_r;
  logic [ EXT_W-1:0] ext_v_r;
  logic [STEP_W-1:0] centre_h2_r;
  logic [STEP_W-1:0] centre_v2_r;

  always_ff @(posedge i_clk) begin
    pos_h_r <= {
      pos_h_hi_r + (COORD_W + STEP_HI_W)'(pos_h_lo_r[COORD_W+STEP_LO_W-1:STEP_LO_W]),
      pos_h_lo_r[STEP_LO_W-1:0]
    };
    pos_v_r <= {
      pos_v_hi_r + (COORD_W + STEP_HI_W)'(pos_v_lo_r[COORD_W+STEP_LO_W-1:STEP_LO_W]),
      pos_v_lo_r[STEP_LO_W-1:0]
    };
    ext_h_r <= {
      ext_h_hi_r + (TILEDIM_W + STEP_HI_W)'(ext_h_lo_r[TILEDIM_W+STEP_LO_W-1:STEP_LO_W]),
      ext_h_lo_r[STEP_LO_W-1:0]
    };
    ext_v_r <= {
      ext_v_hi_r + (TILEDIM_W + STEP_HI_W)'(ext_v_lo_r[TILEDIM_W+STEP_LO_W-1:STEP_LO_W]),
      ext_v_lo_r[STEP_LO_W-1:0]
    };
    centre_h2_r <= centre_h_r;
    centre_v2_r <= centre_v_r;
  end

  // Polyphase centre: pos = u * s + (s >> 1) - 0.5, which can be negative
  logic [  POS_W:0] cpos_h_r;
  logic [  POS_W:0] cpos_v_r;
  logic [EXT_W-1:0] ext_h3_r;
  logic [EXT_W-1:0] ext_v3_r;

  always_ff @(posedge i_clk) begin
    cpos_h_r <= {1'b0, pos_h_r} + (POS_W + 1)'(centre_h2_r) - (carry_r[1].poly_h ? HALF_PIXEL : '0);
    cpos_v_r <= {1'b0, pos_v_r} + (POS_W + 1)'(centre_v2_r) - (carry_r[1].poly_v ? HALF_PIXEL : '0);
    ext_h3_r <= ext_h_r;
    ext_v3_r <= ext_v_r;
  end

  // First index (tap reach taken off), phase, fraction sum
  axis_t                 h4_r;
  axis_t                 v4_r;
  logic  [     FRAC_W:0] frac_h_r;
  logic  [     FRAC_W:0] frac_v_r;
  logic  [TILEDIM_W-1:0] ext_h_int_r;
  logic  [TILEDIM_W-1:0] ext_v_int_r;

  always_ff @(posedge i_clk) begin
    index_t whole_h;
    index_t whole_v;
    whole_h = index_t'($signed(cpos_h_r[POS_W:FRAC_W]));
    whole_v = index_t'($signed(cpos_v_r[POS_W:FRAC_W]));
    h4_r        <= '0;
    v4_r        <= '0;
    h4_r.first  <= whole_h - (carry_r[2].poly_h ? index_t'(3) : index_t'(0));
    v4_r.first  <= whole_v - (carry_r[2].poly_v ? index_t'(1) : index_t'(0));
    h4_r.phase  <= cpos_h_r[FRAC_W-1:0];
    v4_r.phase  <= cpos_v_r[FRAC_W-1:0];
    frac_h_r    <= {1'b0, cpos_h_r[FRAC_W-1:0]} + {1'b0, ext_h3_r[FRAC_W-1:0]};
    frac_v_r    <= {1'b0, cpos_v_r[FRAC_W-1:0]} + {1'b0, ext_v3_r[FRAC_W-1:0]};
    ext_h_int_r <= TILEDIM_W'(ext_h3_r[EXT_W-1:FRAC_W]);
    ext_v_int_r <= TILEDIM_W'(ext_v3_r[EXT_W-1:FRAC_W]);
  end

  // Input count: area covers [a, b) and rounds up, polyphase adds the taps
  axis_t h5_r;
  axis_t v5_r;

  function automatic logic [TILEDIM_W-1:0] span_count(
      logic [TILEDIM_W-1:0] whole, logic [FRAC_W:0] frac, logic poly, logic [3:0] taps);
    logic [TILEDIM_W-1:0] extra;
    extra = poly ? TILEDIM_W'(taps) : TILEDIM_W'(frac[FRAC_W-1:0] != '0);
    return whole + TILEDIM_W'(frac[FRAC_W]) + extra;
  endfunction

  always_ff @(posedge i_clk) begin
    h5_r       <= h4_r;
    v5_r       <= v4_r;
    h5_r.count <= span_count(ext_h_int_r, frac_h_r, carry_r[3].poly_h, 4'd8);
    v5_r.count <= span_count(ext_v_int_r, frac_v_r, carry_r[3].poly_v, 4'd4);
  end

  // Wrap dividends. A polyphase reach left of index 0 is at most four, so
  // adding four rect sizes makes the index non-negative without changing it
  // modulo the size.
  logic [WRAP_W-1:0] start_h_r;
  logic [WRAP_W-1:0] end_h_r;
  logic [WRAP_W-1:0] start_v_r;

  function automatic logic [WRAP_W-1:0] wrap_dividend(index_t index, itb_coord_t size);
    return (index < 0) ? WRAP_W'(index + (index_t'(size) <<< 2)) : WRAP_W'(index);
  endfunction

  always_ff @(posedge i_clk) begin
    index_t last_h;
    index_t last_v;
    last_h = h5_r.first + index_t'(h5_r.count) - index_t'(1);
    last_v = v5_r.first + index_t'(v5_r.count) - index_t'(1);
    start_h_r <= wrap_dividend(h5_r.first, carry_r[PREP-2].rect_w);
    end_h_r   <= wrap_dividend(last_h, carry_r[PREP-2].rect_w);
    start_v_r <= wrap_dividend(carry_r[PREP-2].down ? last_v : v5_r.first, carry_r[PREP-2].rect_h);
  end

  // Remainders, with the spans delayed alongside
  itb_coord_t wrap_first_h;
  // A tail longer than a tile row is never used, so its top bit is not read
  // verilator lint_off UNUSEDSIGNAL
  itb_coord_t wrap_last_h;
  // verilator lint_on UNUSEDSIGNAL
  itb_coord_t wrap_first_v;
  axis_t [WRAP_W:0] h_delay_r;
  axis_t [WRAP_W:0] v_delay_r;

  itb_walk_wrap #(
      .DIVIDEND_W(WRAP_W),
      .DIVISOR_W (COORD_W)
  ) u_wrap_first_h (
      .i_clk      (i_clk),
      .i_dividend (start_h_r),
      .i_divisor  (carry_r[PREP-1].rect_w),
      .o_remainder(wrap_first_h)
  );

  itb_walk_wrap #(
      .DIVIDEND_W(WRAP_W),
      .DIVISOR_W (COORD_W)
  ) u_wrap_last_h (
      .i_clk      (i_clk),
      .i_dividend (end_h_r),
      .i_divisor  (carry_r[PREP-1].rect_w),
      .o_remainder(wrap_last_h)
  );

  itb_walk_wrap #(
      .DIVIDEND_W(WRAP_W),
      .DIVISOR_W (COORD_W)
  ) u_wrap_first_v (
      .i_clk      (i_clk),
      .i_dividend (start_v_r),
      .i_divisor  (carry_r[PREP-1].rect_h),
      .o_remainder(wrap_first_v)
  );

  always_ff @(posedge i_clk) begin
    h_delay_r[0] <= h5_r;
    v_delay_r[0] <= v5_r;
    for (int unsigned stage = 1; stage <= WRAP_W; stage++) begin
      h_delay_r[stage] <= h_delay_r[stage-1];
      v_delay_r[stage] <= v_delay_r[stage-1];
    end
  end

  // Clamp to the rect, or start at the wrapped index
  axis_t h6_r;
  axis_t v6_r;

  function automatic axis_t clamp_span(axis_t axis, itb_coord_t limit);
    axis_t  result;
    index_t span_end;
    result   = axis;
    span_end = axis.first + index_t'(axis.count);
    if (axis.first < 0) begin
      result.first_c = '0;
      result.lead    = TILEDIM_W'(-axis.first);
    end else if (axis.first >= index_t'(limit)) begin
      result.first_c = limit - 1'b1;
      result.lead    = '0;
    end else begin
      result.first_c = COORD_W'(axis.first);
      result.lead    = '0;
    end
    if (span_end <= 0) result.end_c = COORD_W'(1);
    else if (span_end > index_t'(limit)) result.end_c = limit;
    else result.end_c = COORD_W'(span_end);
    return result;
  endfunction

  function automatic axis_t wrap_span(axis_t axis, itb_coord_t limit, itb_coord_t first,
                                      logic [TILEDIM_W-1:0] last);
    axis_t               result;
    logic  [COORD_W+1:0] span_end;
    result         = axis;
    span_end       = (COORD_W + 2)'(first) + (COORD_W + 2)'(axis.count);
    result.first_c = first;
    result.end_c   = (span_end > (COORD_W + 2)'(limit)) ? limit : COORD_W'(span_end);
    result.lead    = '0;
    result.tail    = last + 1'b1;
    return result;
  endfunction

  always_ff @(posedge i_clk) begin
    if (carry_r[CLAMP-2].repeat_en) begin
      h6_r <= wrap_span(
          h_delay_r[WRAP_W], carry_r[CLAMP-2].rect_w, wrap_first_h, TILEDIM_W'(wrap_last_h)
      );
      v6_r <= wrap_span(v_delay_r[WRAP_W], carry_r[CLAMP-2].rect_h, wrap_first_v, '0);
    end else begin
      h6_r <= clamp_span(h_delay_r[WRAP_W], carry_r[CLAMP-2].rect_w);
      v6_r <= clamp_span(v_delay_r[WRAP_W], carry_r[CLAMP-2].rect_h);
    end
  end

  // Fetched pixels and rows, replication in front
  axis_t h7_r;
  axis_t v7_r;

  function automatic axis_t fetch_span(axis_t axis);
    axis_t result;
    result         = axis;
    result.fetched = TILEDIM_W'(axis.end_c - axis.first_c);
    result.rep_lo  = (axis.lead < axis.count) ? axis.lead : axis.count - 1'b1;
    return result;
  endfunction

  always_ff @(posedge i_clk) begin
    h7_r <= fetch_span(h6_r);
    v7_r <= fetch_span(v6_r);
  end

  assign o_valid = valid_r[CLAMP];
  assign o_carry = carry_r[CLAMP];
  assign o_h     = h7_r;
  assign o_v     = v7_r;

`ifndef SYNTHESIS
  a_fetch_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[CLAMP] |-> h7_r.fetched + h7_r.rep_lo <= h7_r.count &&
          v7_r.fetched + v7_r.rep_lo <= v7_r.count);
  a_fetch_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[CLAMP] && carry_r[CLAMP].rect_w != '0 && h7_r.count != '0 |-> h7_r.fetched != '0);
  a_rep_l_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[CLAMP] |-> h7_r.rep_lo < 16);
`endif

endmodule
