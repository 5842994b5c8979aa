// Maps one stream of a tile back into its source and forms its first row segment.
// itb_walk_span finds the stream's source span on each axis, clamped to the
// source rect or wrapped into it. We then turn the first fetched pixel into a
// byte address, bit offset and byte count for the stream's pixel format, along
// with the counts of the wrapped pieces and the plane 1 address of 4:2:0 rows.
module itb_walk_map
  import itb_pkg::*;
#(
    parameter int unsigned SKIP_W   = COORD_W + 3,
    parameter int unsigned ROWOFF_W = COORD_W + 1 + STRIDE_W
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic           i_valid,
    input itb_walk_feed_t i_feed,

    output logic                        o_valid,
    output logic       [           1:0] o_slot,
    output logic                        o_entry,
    output itb_addr_t                   o_addr,
    output logic       [    SKIP_W-1:0] o_skip,
    output logic       [ROWBYTES_W-1:0] o_bytes,
    output logic       [   ROWPX_W-1:0] o_px,
    output logic       [           2:0] o_bitoff,
    output logic       [           3:0] o_rep_l,
    output logic       [   ROWPX_W-1:0] o_rep_r,
    output logic                        o_odd,
    output logic       [   ROWPX_W-1:0] o_pairs,
    output logic                        o_pair_rep,
    output logic       [ TILEDIM_W-1:0] o_in_w,
    output logic       [ TILEDIM_W-1:0] o_in_h,
    output logic       [    FRAC_W-1:0] o_h_phase,
    output logic       [    FRAC_W-1:0] o_v_phase,
    output logic       [ TILEDIM_W-1:0] o_hold,
    output logic       [ TILEDIM_W-1:0] o_adv,
    output logic       [   ROWPX_W-1:0] o_row_px,
    output itb_coord_t                  o_wrap_px,
    output logic       [ROWBYTES_W-1:0] o_full_bytes,
    output logic       [ROWBYTES_W-1:0] o_tail_bytes,
    output logic                        o_loop,
    output logic       [           2:0] o_left_bitoff,
    output logic                        o_left_odd,
    output logic                        o_wrap,
    output itb_coord_t                  o_to_wrap,
    output itb_coord_t                  o_wrap_rows,
    output logic       [  ROWOFF_W-1:0] o_wrap_delta,
    output itb_coord_t                  o_row_y,
    output itb_addr_t                   o_c_addr,
    output itb_addr_t                   o_c_edge,
    output itb_coord_t                  o_c_top,
    output itb_coord_t                  o_c_bottom,
    output logic       [  STRIDE_W-1:0] o_c_stride,
    output logic       [   ROWPX_W-1:0] o_full_pairs,
    output logic                        o_full_pair_rep,
    output logic       [   ROWPX_W-1:0] o_tail_pairs,
    output logic                        o_tail_pair_rep
);

  localparam int unsigned COLOFF_W = SKIP_W;
  localparam int unsigned STAGES = 5;
  localparam int unsigned ADDR_LO_W = 24;
  localparam int unsigned ADDR_HI_W = ADDR_W - ADDR_LO_W;

  typedef itb_walk_carry_t carry_t;
  typedef itb_walk_axis_t axis_t;

  // Source spans
  logic   span_valid;
  carry_t span_carry;
  axis_t  h7_r;
  axis_t  v7_r;

  itb_walk_span u_span (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_feed (i_feed),
      .o_valid(span_valid),
      .o_carry(span_carry),
      .o_h    (h7_r),
      .o_v    (v7_r)
  );

  // Fields carried down the rest of the pipe
  logic   [STAGES-1:0] valid_r;
  carry_t [STAGES-1:0] carry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], span_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    carry_r[0] <= span_carry;
    for (int unsigned stage = 1; stage < STAGES; stage++) begin
      carry_r[stage] <= carry_r[stage-1];
    end
  end

  // Replication behind, first row and column, rows to the wrap, the rect's
  // chroma rows
  axis_t                  h8_r;
  axis_t                  v8_r;
  logic       [COORD_W:0] row_r;
  logic       [COORD_W:0] col_r;
  logic       [COORD_W:0] last_col_r;
  itb_coord_t             to_wrap_r;
  itb_coord_t             wrap_rows_r;
  itb_coord_t             c_bottom8_r;
  itb_coord_t             c_edge8_r;

  always_ff @(posedge i_clk) begin
    // verilator lint_off UNUSEDSIGNAL
    carry_t carry;
    // verilator lint_on UNUSEDSIGNAL
    logic [COORD_W:0] rect_bottom;
    carry = span_carry;
    rect_bottom = {1'b0, carry.rect_y} + {1'b0, carry.rect_h} - 1'b1;
    h8_r <= h7_r;
    v8_r <= v7_r;
    h8_r.rep_hi <= carry.repeat_en ? '0 : h7_r.count - h7_r.rep_lo - h7_r.fetched;
    v8_r.rep_hi <= carry.repeat_en ? '0 : v7_r.count - v7_r.rep_lo - v7_r.fetched;
    row_r <= {1'b0, carry.rect_y} + {1'b0, v7_r.first_c} +
        ((carry.down && !carry.repeat_en) ? (COORD_W + 1)'(v7_r.fetched - 1'b1) : '0);
    col_r <= {1'b0, carry.rect_x} + {1'b0, h7_r.first_c};
    last_col_r <= {1'b0, carry.rect_x} + {1'b0, carry.rect_w} - 1'b1;
    to_wrap_r <= carry.down ? v7_r.first_c : carry.rect_h - 1'b1 - v7_r.first_c;
    wrap_rows_r <= carry.rect_h - 1'b1;
    c_bottom8_r <= COORD_W'(rect_bottom >> 1);
    c_edge8_r <= carry.down ? COORD_W'(rect_bottom >> 1) : carry.rect_y >> 1;
  end

  // Row offsets and column positions in the format
  axis_t                     h9_r;
  axis_t                     v9_r;
  logic       [ROWOFF_W-1:0] rowoff_r;
  logic       [ROWOFF_W-1:0] wrap_delta_r;
  logic       [COLOFF_W-1:0] coloff_r;
  logic       [COLOFF_W-1:0] left_coloff_r;
  logic       [         2:0] bitoff_r;
  logic       [         2:0] left_bitoff_r;
  logic       [ COORD_W+1:0] col_bits_r;
  logic       [ COORD_W+1:0] full_bits_r;
  logic       [ COORD_W+1:0] tail_bits_r;
  logic       [ COORD_W+1:0] seg_end_r;
  logic       [ COORD_W+1:0] full_end_r;
  logic       [ COORD_W+1:0] tail_end_r;
  itb_coord_t                left_pair_r;
  logic       [   COORD_W:0] first_pair_r;
  logic       [   COORD_W:0] last_pair_r;
  logic                      odd_r;
  logic                      left_odd_r;
  itb_coord_t                to_wrap9_r;
  itb_coord_t                wrap_rows9_r;

  // Bits per pixel of the sub-byte formats as a shift
  function automatic logic [1:0] bit_shift(itb_fmt_e fmt);
    case (fmt)
      FMT_MONO2: return 2'd1;
      FMT_MONO4: return 2'd2;
      default:   return 2'd0;
    endcase
  endfunction

  function automatic logic is_sub_byte(itb_fmt_e fmt);
    return fmt inside {FMT_A1, FMT_MONO1, FMT_MONO2, FMT_MONO4};
  endfunction

  function automatic logic [COLOFF_W-1:0] col_bytes(logic [COORD_W:0] col, itb_fmt_e fmt);
    logic [COORD_W+2:0] bits;
    bits = (COORD_W + 3)'(col) << bit_shift(fmt);
    case (fmt)
      FMT_ARGB8888, FMT_YUV444: return COLOFF_W'(col) << 2;
      FMT_RGB888: return (COLOFF_W'(col) << 1) + COLOFF_W'(col);
      FMT_RGB565, FMT_ARGB1555, FMT_ARGB4444: return COLOFF_W'(col) << 1;
      FMT_YUV422: return COLOFF_W'(col >> 1) << 2;
      FMT_A1, FMT_MONO1, FMT_MONO2, FMT_MONO4: return COLOFF_W'(bits >> 3);
      default: return COLOFF_W'(col);
    endcase
  endfunction

  function automatic logic [2:0] low_bits(logic [COORD_W:0] col, itb_fmt_e fmt);
    logic [2:0] bits;
    bits = 3'(col << bit_shift(fmt));
    return is_sub_byte(fmt) ? bits : 3'd0;
  endfunction

  always_ff @(posedge i_clk) begin
    // verilator lint_off UNUSEDSIGNAL
    carry_t carry;
    // verilator lint_on UNUSEDSIGNAL
    logic [2:0] bits;
    logic [2:0] left_bits;
    carry = carry_r[0];
    bits = low_bits(col_r, carry.fmt);
    left_bits = low_bits({1'b0, carry.rect_x}, carry.fmt);
    h9_r <= h8_r;
    v9_r <= v8_r;
    rowoff_r <= ROWOFF_W'(row_r) * ROWOFF_W'(carry.stride);
    wrap_delta_r <= ROWOFF_W'(wrap_rows_r) * ROWOFF_W'(carry.stride);
    coloff_r <= col_bytes(col_r, carry.fmt);
    left_coloff_r <= col_bytes({1'b0, carry.rect_x}, carry.fmt);
    bitoff_r <= bits;
    left_bitoff_r <= left_bits;
    col_bits_r <= (COORD_W + 2)'(bits) + ((COORD_W + 2)'(h8_r.fetched) << bit_shift(carry.fmt));
    full_bits_r <= (COORD_W + 2)'(left_bits) + ((COORD_W + 2)'(carry.rect_w) << bit_shift(
        carry.fmt
    ));
    tail_bits_r <= (COORD_W + 2)'(left_bits) + ((COORD_W + 2)'(h8_r.tail) << bit_shift(carry.fmt));
    seg_end_r <= (COORD_W + 2)'(col_r) + (COORD_W + 2)'(h8_r.fetched);
    full_end_r <= (COORD_W + 2)'(carry.rect_x) + (COORD_W + 2)'(carry.rect_w);
    tail_end_r <= (COORD_W + 2)'(carry.rect_x) + (COORD_W + 2)'(h8_r.tail);
    left_pair_r <= carry.rect_x >> 1;
    first_pair_r <= col_r >> 1;
    last_pair_r <= last_col_r >> 1;
    odd_r <= col_r[0];
    left_odd_r <= carry.rect_x[0];
    to_wrap9_r <= to_wrap_r;
    wrap_rows9_r <= wrap_rows_r;
  end

  // Row-left offset, skip to the first segment, byte counts of sub-byte rows, pairs
  axis_t                  h10_r;
  axis_t                  v10_r;
  logic  [    ROWOFF_W:0] offset_r;
  logic  [  COLOFF_W-1:0] skip_r;
  logic  [ROWBYTES_W-1:0] sub_bytes_r;
  logic  [ROWBYTES_W-1:0] sub_full_r;
  logic  [ROWBYTES_W-1:0] sub_tail_r;
  logic  [   ROWPX_W-1:0] pairs_r;
  logic                   pair_rep_r;
  logic  [   ROWPX_W-1:0] full_pairs_r;
  logic                   full_rep_r;
  logic  [   ROWPX_W-1:0] tail_pairs_r;
  logic                   tail_rep_r;

  // Pairs a piece ending before pixel end reads, and whether the pair after the
  // rect's last one is replicated
  function automatic logic [ROWPX_W:0] piece_pairs(
      logic [COORD_W+1:0] piece_end, logic [COORD_W:0] first_pair, logic [COORD_W:0] last_pair);
    logic [COORD_W:0] need_pair;
    logic [COORD_W:0] end_pair;
    need_pair = (COORD_W + 1)'(piece_end >> 1);
    end_pair  = (need_pair > last_pair) ? last_pair : need_pair;
    return {need_pair > last_pair, ROWPX_W'(end_pair - first_pair + 1'b1)};
  endfunction

  function automatic logic [ROWBYTES_W-1:0] bits_to_bytes(logic [COORD_W+1:0] bits);
    return ROWBYTES_W'((bits + (COORD_W + 2)'(7)) >> 3);
  endfunction

  always_ff @(posedge i_clk) begin
    h10_r                      <= h9_r;
    v10_r                      <= v9_r;
    offset_r                   <= {1'b0, rowoff_r} + (ROWOFF_W + 1)'(left_coloff_r);
    skip_r                     <= coloff_r - left_coloff_r;
    sub_bytes_r                <= bits_to_bytes(col_bits_r);
    sub_full_r                 <= bits_to_bytes(full_bits_r);
    sub_tail_r                 <= bits_to_bytes(tail_bits_r);
    {pair_rep_r, pairs_r}      <= piece_pairs(seg_end_r, first_pair_r, last_pair_r);
    {full_rep_r, full_pairs_r} <= piece_pairs(full_end_r, {1'b0, left_pair_r}, last_pair_r);
    {tail_rep_r, tail_pairs_r} <= piece_pairs(tail_end_r, {1'b0, left_pair_r}, last_pair_r);
  end

  // Base plus offset, low half; segment bytes
  axis_t                        h11_r;
  axis_t                        v11_r;
  logic  [         ADDR_LO_W:0] addr_lo_r;
  logic  [ROWOFF_W-ADDR_LO_W:0] offset_hi_r;
  logic  [      ROWBYTES_W-1:0] bytes11_r;
  logic  [      ROWBYTES_W-1:0] full11_r;
  logic  [      ROWBYTES_W-1:0] tail11_r;
  logic  [       2*ROWPX_W+1:0] pieces11_r;
  logic  [       2*ROWPX_W+1:0] pieces_out_r;

  function automatic logic [ROWBYTES_W-1:0] row_bytes(logic [TILEDIM_W-1:0] px,
                                                      logic [ROWBYTES_W-1:0] sub_bytes,
                                                      logic [ROWPX_W-1:0] pairs, itb_fmt_e fmt);
    case (fmt)
      FMT_A1, FMT_MONO1, FMT_MONO2, FMT_MONO4: return sub_bytes;
      FMT_YUV422: return ROWBYTES_W'(pairs) << 2;
      default: return ROWBYTES_W'(col_bytes((COORD_W + 1)'(px), fmt));
    endcase
  endfunction

  always_ff @(posedge i_clk) begin
    // verilator lint_off UNUSEDSIGNAL
    carry_t carry;
    // verilator lint_on UNUSEDSIGNAL
    carry = carry_r[2];
    h11_r        <= h10_r;
    v11_r        <= v10_r;
    addr_lo_r    <= {1'b0, carry.base[ADDR_LO_W-1:0]} + {1'b0, offset_r[ADDR_LO_W-1:0]};
    offset_hi_r  <= offset_r[ROWOFF_W:ADDR_LO_W];
    bytes11_r    <= row_bytes(h10_r.fetched, sub_bytes_r, pairs_r, carry.fmt);
    full11_r     <= row_bytes(TILEDIM_W'(carry.rect_w), sub_full_r, full_pairs_r, carry.fmt);
    tail11_r     <= row_bytes(h10_r.tail, sub_tail_r, tail_pairs_r, carry.fmt);
    pieces11_r   <= {full_rep_r, full_pairs_r, tail_rep_r, tail_pairs_r};
    pieces_out_r <= pieces11_r;
  end

  // High half of the address, rows held and advanced in scan order, replay
  // verilator lint_off UNUSEDSIGNAL
  // The output stage keeps whole axis records. Only counts, phases and spans leave.
  axis_t                     h12_r;
  axis_t                     v12_r;
  // verilator lint_on UNUSEDSIGNAL
  itb_addr_t                 addr12_r;
  logic      [TILEDIM_W-1:0] hold12_r;
  logic      [TILEDIM_W-1:0] adv12_r;
  logic                      loop12_r;

  // Byte counts of a rect row of up to LOOP_MAX_PX pixels of up to 4 bytes
  localparam int unsigned LOOP_BYTES_W = $clog2(LOOP_MAX_PX * 4) + 1;
  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int unsigned LOOP_BEATS_W = LOOP_BYTES_W - BEAT_SHIFT + 1;

  // Beats a segment touches at the worst and at the best offset in its first beat
  function automatic logic [LOOP_BEATS_W-1:0] most_beats(logic [LOOP_BYTES_W-1:0] bytes);
    return LOOP_BEATS_W'((bytes + LOOP_BYTES_W'(2 * BEAT_BYTES - 2)) >> BEAT_SHIFT);
  endfunction

  function automatic logic [LOOP_BEATS_W-1:0] least_beats(logic [LOOP_BYTES_W-1:0] bytes);
    return LOOP_BEATS_W'((bytes + LOOP_BYTES_W'(BEAT_BYTES - 1)) >> BEAT_SHIFT);
  endfunction

  // A narrow rect's wrapped row is read whole and replayed, unless it wraps
  // only once and its two pieces can touch no more beats than the whole rect
  // row touches at its best offset
  logic                    wraps11;
  logic                    once11;
  logic [LOOP_BEATS_W-1:0] lead_beats11;
  logic [LOOP_BEATS_W-1:0] tail_beats11;
  logic [LOOP_BEATS_W-1:0] full_beats11;
  logic                    pieces_fit11;

  assign wraps11 = carry_r[3].repeat_en && 32'(carry_r[3].rect_w) <= LOOP_MAX_PX &&
      h11_r.count > h11_r.fetched;
  assign once11 = 32'(h11_r.count) <= 32'(carry_r[3].rect_w);
  assign lead_beats11 = most_beats(bytes11_r[LOOP_BYTES_W-1:0]);
  assign tail_beats11 = most_beats(tail11_r[LOOP_BYTES_W-1:0]);
  assign full_beats11 = least_beats(full11_r[LOOP_BYTES_W-1:0]);
  assign pieces_fit11 = {1'b0, lead_beats11} + {1'b0, tail_beats11} <= {1'b0, full_beats11};

  always_ff @(posedge i_clk) begin
    // verilator lint_off UNUSEDSIGNAL
    carry_t carry;
    // verilator lint_on UNUSEDSIGNAL
    carry = carry_r[3];
    h12_r <= h11_r;
    v12_r <= v11_r;
    addr12_r <= {
      carry.base[ADDR_W-1:ADDR_LO_W] + ADDR_HI_W'(offset_hi_r) + ADDR_HI_W'(addr_lo_r[ADDR_LO_W]),
      addr_lo_r[ADDR_LO_W-1:0]
    };
    hold12_r <= carry.repeat_en ? '0 : carry.down ? v11_r.rep_hi : v11_r.rep_lo;
    adv12_r <= v11_r.fetched - 1'b1;
    loop12_r <= wraps11 && !(once11 && pieces_fit11);
  end

  // Plane 1 address of the first luma row's near chroma row, at the segment's
  // first pair, and the rect's chroma rows. Rows that wrap start again at the
  // edge row, the rect's top chroma row, or its bottom one when scanning up.
  logic       [        ROWOFF_W-1:0] c_rowoff_r;
  logic       [        COLOFF_W-1:0] c_col_r;
  logic       [          ROWOFF_W:0] c_offset_r;
  logic       [         ADDR_LO_W:0] c_lo_r;
  logic       [ROWOFF_W-ADDR_LO_W:0] c_offset_hi_r;
  itb_addr_t                         c_addr_r;
  logic       [        ROWOFF_W-1:0] c_edge_rowoff_r;
  logic       [          ROWOFF_W:0] c_edge_offset_r;
  logic       [         ADDR_LO_W:0] c_edge_lo_r;
  logic       [ROWOFF_W-ADDR_LO_W:0] c_edge_offset_hi_r;
  itb_addr_t                         c_edge_r;
  itb_coord_t [                 3:0] row_y_r;
  itb_coord_t [                 3:0] c_top_r;
  itb_coord_t [                 3:0] c_bottom_r;

  always_ff @(posedge i_clk) begin
    // verilator lint_off UNUSEDSIGNAL
    carry_t             carry9;
    carry_t             carry11;
    carry_t             carry12;
    // verilator lint_on UNUSEDSIGNAL
    logic               loop_row;
    logic   [COORD_W:0] chroma_col;
    carry9   = carry_r[0];
    carry11  = carry_r[2];
    carry12  = carry_r[3];

    // A row that wraps takes its chroma from the rect's left pair
    loop_row = carry9.repeat_en && h8_r.count > h8_r.fetched;
    c_rowoff_r <= ROWOFF_W'(row_r >> 1) * ROWOFF_W'(carry9.plane1.stride);
    c_edge_rowoff_r <= ROWOFF_W'(c_edge8_r) * ROWOFF_W'(carry9.plane1.stride);
    chroma_col = loop_row ? {1'b0, carry9.rect_x} : col_r;
    c_col_r <= COLOFF_W'(chroma_col >> 1) << 1;
    row_y_r[0] <= COORD_W'(row_r);
    c_top_r[0] <= carry9.rect_y >> 1;
    c_bottom_r[0] <= c_bottom8_r;

    c_offset_r <= {1'b0, c_rowoff_r} + (ROWOFF_W + 1)'(c_col_r);
    c_edge_offset_r <= {1'b0, c_edge_rowoff_r} + (ROWOFF_W + 1)'(c_col_r);

    c_lo_r <= {1'b0, carry11.plane1.base[ADDR_LO_W-1:0]} + {1'b0, c_offset_r[ADDR_LO_W-1:0]};
    c_offset_hi_r <= c_offset_r[ROWOFF_W:ADDR_LO_W];
    c_edge_lo_r <= {1'b0, carry11.plane1.base[ADDR_LO_W-1:0]} + {1'b0, c_edge_offset_r[ADDR_LO_W-1:0]};
    c_edge_offset_hi_r <= c_edge_offset_r[ROWOFF_W:ADDR_LO_W];

    c_addr_r <= {
      carry12.plane1.base[ADDR_W-1:ADDR_LO_W] + ADDR_HI_W'(c_offset_hi_r) + ADDR_HI_W'(c_lo_r[ADDR_LO_W]),
      c_lo_r[ADDR_LO_W-1:0]
    };
    c_edge_r <= {
      carry12.plane1.base[ADDR_W-1:ADDR_LO_W] + ADDR_HI_W'(c_edge_offset_hi_r) +
          ADDR_HI_W'(c_edge_lo_r[ADDR_LO_W]),
      c_edge_lo_r[ADDR_LO_W-1:0]
    };

    for (int unsigned stage = 1; stage < 4; stage++) begin
      row_y_r[stage]    <= row_y_r[stage-1];
      c_top_r[stage]    <= c_top_r[stage-1];
      c_bottom_r[stage] <= c_bottom_r[stage-1];
    end
  end

  // Values that left the pipe early wait for the address
  logic       [ROWBYTES_W-1:0] bytes_out_r;
  logic       [ROWBYTES_W-1:0] full_out_r;
  logic       [ROWBYTES_W-1:0] tail_out_r;
  logic       [  COLOFF_W-1:0] skip_out_r;
  logic       [           2:0] bitoff_out_r;
  logic       [           2:0] left_bitoff_out_r;
  logic       [   ROWPX_W-1:0] pairs_out_r;
  logic                        pair_rep_out_r;
  logic                        odd_out_r;
  logic                        left_odd_out_r;
  itb_coord_t                  to_wrap_out_r;
  itb_coord_t                  wrap_rows_out_r;
  logic       [  ROWOFF_W-1:0] wrap_delta_out_r;
  logic       [   ROWPX_W-1:0] pairs11_r;
  logic                        pair_rep11_r;
  logic       [  COLOFF_W-1:0] skip11_r;
  logic       [           2:0] bitoff10_r;
  logic       [           2:0] bitoff11_r;
  logic       [           2:0] left_bitoff10_r;
  logic       [           2:0] left_bitoff11_r;
  logic                        odd10_r;
  logic                        odd11_r;
  logic                        left_odd10_r;
  logic                        left_odd11_r;
  itb_coord_t                  to_wrap10_r;
  itb_coord_t                  to_wrap11_r;
  itb_coord_t                  wrap_rows10_r;
  itb_coord_t                  wrap_rows11_r;
  logic       [  ROWOFF_W-1:0] wrap_delta10_r;
  logic       [  ROWOFF_W-1:0] wrap_delta11_r;

  always_ff @(posedge i_clk) begin
    bitoff10_r        <= bitoff_r;
    left_bitoff10_r   <= left_bitoff_r;
    odd10_r           <= odd_r;
    left_odd10_r      <= left_odd_r;
    to_wrap10_r       <= to_wrap9_r;
    wrap_rows10_r     <= wrap_rows9_r;
    wrap_delta10_r    <= wrap_delta_r;

    pairs11_r         <= pairs_r;
    pair_rep11_r      <= pair_rep_r;
    skip11_r          <= skip_r;
    bitoff11_r        <= bitoff10_r;
    left_bitoff11_r   <= left_bitoff10_r;
    odd11_r           <= odd10_r;
    left_odd11_r      <= left_odd10_r;
    to_wrap11_r       <= to_wrap10_r;
    wrap_rows11_r     <= wrap_rows10_r;
    wrap_delta11_r    <= wrap_delta10_r;

    bytes_out_r       <= bytes11_r;
    full_out_r        <= full11_r;
    tail_out_r        <= tail11_r;
    skip_out_r        <= skip11_r;
    bitoff_out_r      <= bitoff11_r;
    left_bitoff_out_r <= left_bitoff11_r;
    pairs_out_r       <= pairs11_r;
    pair_rep_out_r    <= pair_rep11_r;
    odd_out_r         <= odd11_r;
    left_odd_out_r    <= left_odd11_r;
    to_wrap_out_r     <= to_wrap11_r;
    wrap_rows_out_r   <= wrap_rows11_r;
    wrap_delta_out_r  <= wrap_delta11_r;
  end

  // Outputs
  logic   pair_fmt;
  // verilator lint_off UNUSEDSIGNAL
  // The output stage reads only the slot, entry, format and rect of the carried fields.
  carry_t carry_out;
  // verilator lint_on UNUSEDSIGNAL

  assign carry_out = carry_r[STAGES-1];
  assign pair_fmt = carry_out.fmt inside {FMT_YUV422, FMT_YUV420_2P};

  assign o_valid = valid_r[STAGES-1];
  assign o_slot = carry_out.slot;
  assign o_entry = carry_out.entry;
  assign o_addr = addr12_r;
  assign o_skip = skip_out_r;
  assign o_bytes = bytes_out_r;
  assign o_px = ROWPX_W'(h12_r.fetched);
  assign o_bitoff = bitoff_out_r;
  assign o_rep_l = 4'(h12_r.rep_lo);
  assign o_rep_r = ROWPX_W'(h12_r.rep_hi);
  assign o_odd = pair_fmt && odd_out_r;
  assign o_pairs = pair_fmt ? pairs_out_r : '0;
  assign o_pair_rep = pair_fmt && pair_rep_out_r;
  assign o_in_w = h12_r.count;
  assign o_in_h = v12_r.count;
  assign o_h_phase = h12_r.phase;
  assign o_v_phase = v12_r.phase;
  assign o_hold = hold12_r;
  assign o_adv = adv12_r;
  assign o_row_px = carry_out.repeat_en ? ROWPX_W'(h12_r.count) : ROWPX_W'(h12_r.fetched);
  assign o_wrap_px = carry_out.rect_w;
  assign o_full_bytes = full_out_r;
  assign o_tail_bytes = tail_out_r;
  assign o_loop = loop12_r;
  assign o_left_bitoff = left_bitoff_out_r;
  assign o_left_odd = pair_fmt && left_odd_out_r;
  assign o_wrap = carry_out.repeat_en;
  assign o_to_wrap = to_wrap_out_r;
  assign o_wrap_rows = wrap_rows_out_r;
  assign o_wrap_delta = wrap_delta_out_r;
  assign o_row_y = row_y_r[3];
  assign o_c_addr = c_addr_r;
  assign o_c_edge = c_edge_r;
  assign o_c_top = c_top_r[3];
  assign o_c_bottom = c_bottom_r[3];
  assign o_c_stride = carry_out.plane1.stride;
  assign {o_full_pair_rep, o_full_pairs, o_tail_pair_rep, o_tail_pairs} = pair_fmt ? pieces_out_r : '0;

`ifndef SYNTHESIS
  a_row_pixels :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> 32'(o_row_px) <= ROW_MAX_PX && 32'(o_bytes) <= 4096);
  a_loop_narrow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && o_loop |-> o_wrap && 32'(o_wrap_px) <= LOOP_MAX_PX && o_row_px > o_px &&
          32'(o_full_bytes) < (32'd1 << LOOP_BYTES_W));
`endif

endmodule
