// Maps one stream of a tile back into its source and forms the first row address.
// We take the tile's first intermediate pixel and size on each axis, multiply them
// by the steps, clamp the columns and rows to the source rectangle and add up the
// row address. One stream enters per cycle and leaves eleven cycles later in order.
module itb_walk_map
  import itb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                       i_valid,
    input logic       [          1:0] i_slot,
    input logic                       i_entry,
    input itb_coord_t                 i_u0,
    input itb_coord_t                 i_v0,
    input logic       [TILEDIM_W-1:0] i_iw,
    input logic       [TILEDIM_W-1:0] i_ih,
    input logic       [   STEP_W-1:0] i_step_h,
    input logic       [   STEP_W-1:0] i_step_v,
    input itb_coord_t                 i_rect_x,
    input itb_coord_t                 i_rect_y,
    input itb_coord_t                 i_rect_w,
    input itb_coord_t                 i_rect_h,
    input itb_addr_t                  i_base,
    input logic       [ STRIDE_W-1:0] i_stride,
    input logic       [          2:0] i_bpp,
    input logic                       i_down,

    output logic                       o_valid,
    output logic      [           1:0] o_slot,
    output logic                       o_entry,
    output itb_addr_t                  o_addr,
    output logic      [ROWBYTES_W-1:0] o_bytes,
    output logic      [   ROWPX_W-1:0] o_px,
    output logic      [   ROWPX_W-1:0] o_rep_r,
    output logic      [ TILEDIM_W-1:0] o_in_w,
    output logic      [ TILEDIM_W-1:0] o_in_h,
    output logic      [    FRAC_W-1:0] o_h_phase,
    output logic      [    FRAC_W-1:0] o_v_phase,
    output logic      [ TILEDIM_W-1:0] o_hold,
    output logic      [ TILEDIM_W-1:0] o_adv
);

  localparam int unsigned STAGES = 11;
  localparam int unsigned STEP_LO_W = 14;
  localparam int unsigned STEP_HI_W = STEP_W - STEP_LO_W;
  localparam int unsigned POS_W = COORD_W + STEP_W;
  localparam int unsigned EXT_W = TILEDIM_W + STEP_W;
  localparam int unsigned SRC_INDEX_W = POS_W - FRAC_W;
  localparam int unsigned ROWOFF_W = COORD_W + 1 + STRIDE_W;
  localparam int unsigned ADDR_LO_W = 24;
  localparam int unsigned ADDR_HI_W = ADDR_W - ADDR_LO_W;

  // Fields carried down the pipe
  typedef struct packed {
    logic [1:0]          slot;
    logic                entry;
    itb_coord_t          rect_x;
    itb_coord_t          rect_y;
    itb_coord_t          rect_w;
    itb_coord_t          rect_h;
    itb_addr_t           base;
    logic [STRIDE_W-1:0] stride;
    logic [2:0]          bpp;
    logic                down;
  } carry_t;

  // Per-axis working values
  typedef struct packed {
    logic [SRC_INDEX_W-1:0] first;
    logic [FRAC_W-1:0]      phase;
    logic [TILEDIM_W-1:0]   count;
    itb_coord_t             first_c;
    logic [SRC_INDEX_W-1:0] end_c;
    logic [TILEDIM_W-1:0]   fetched;
  } axis_t;

  logic   [STAGES-1:0] valid_r;
  carry_t              carry_r [STAGES];

  // Valid chain
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    carry_r[0] <= '{
        slot: i_slot,
        entry: i_entry,
        rect_x: i_rect_x,
        rect_y: i_rect_y,
        rect_w: i_rect_w,
        rect_h: i_rect_h,
        base: i_base,
        stride: i_stride,
        bpp: i_bpp,
        down: i_down
    };
    for (int unsigned stage = 1; stage < STAGES; stage++) begin
      carry_r[stage] <= carry_r[stage-1];
    end
  end

  // Partial products of start and extent
  logic [  COORD_W+STEP_HI_W-1:0] pos_h_hi_r;
  logic [  COORD_W+STEP_LO_W-1:0] pos_h_lo_r;
  logic [  COORD_W+STEP_HI_W-1:0] pos_v_hi_r;
  logic [  COORD_W+STEP_LO_W-1:0] pos_v_lo_r;
  logic [TILEDIM_W+STEP_HI_W-1:0] ext_h_hi_r;
  logic [TILEDIM_W+STEP_LO_W-1:0] ext_h_lo_r;
  logic [TILEDIM_W+STEP_HI_W-1:0] ext_v_hi_r;
  logic [TILEDIM_W+STEP_LO_W-1:0] ext_v_lo_r;

  always_ff @(posedge i_clk) begin
    pos_h_hi_r <= (COORD_W + STEP_HI_W)'(i_u0) * (COORD_W + STEP_HI_W)'(i_step_h[STEP_W-1:STEP_LO_W]);
    pos_h_lo_r <= (COORD_W + STEP_LO_W)'(i_u0) * (COORD_W + STEP_LO_W)'(i_step_h[STEP_LO_W-1:0]);
    pos_v_hi_r <= (COORD_W + STEP_HI_W)'(i_v0) * (COORD_W + STEP_HI_W)'(i_step_v[STEP_W-1:STEP_LO_W]);
    pos_v_lo_r <= (COORD_W + STEP_LO_W)'(i_v0) * (COORD_W + STEP_LO_W)'(i_step_v[STEP_LO_W-1:0]);
    ext_h_hi_r <= (TILEDIM_W + STEP_HI_W)'(i_iw) * (TILEDIM_W + STEP_HI_W)'(i_step_h[STEP_W-1:STEP_LO_W]);
    ext_h_lo_r <= (TILEDIM_W + STEP_LO_W)'(i_iw) * (TILEDIM_W + STEP_LO_W)'(i_step_h[STEP_LO_W-1:0]);
    ext_v_hi_r <= (TILEDIM_W + STEP_HI_W)'(i_ih) * (TILEDIM_W + STEP_HI_W)'(i_step_v[STEP_W-1:STEP_LO_W]);
    ext_v_lo_r <= (TILEDIM_W + STEP_LO_W)'(i_ih) * (TILEDIM_W + STEP_LO_W)'(i_step_v[STEP_LO_W-1:0]);
  end

  // Sum of the partial products
  logic [POS_W-1:0] pos_h_r;
  logic [POS_W-1:0] pos_v_r;
  logic [EXT_W-1:0] ext_h_r;
  logic [EXT_W-1:0] ext_v_r;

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
  end

  // Index and phase, fraction sum
  axis_t                    h3_r;
  axis_t                    v3_r;
  logic  [        FRAC_W:0] frac_h_r;
  logic  [        FRAC_W:0] frac_v_r;
  logic  [EXT_W-FRAC_W-1:0] ext_h_int_r;
  logic  [EXT_W-FRAC_W-1:0] ext_v_int_r;

  always_ff @(posedge i_clk) begin
    h3_r        <= '0;
    v3_r        <= '0;
    h3_r.first  <= pos_h_r[POS_W-1:FRAC_W];
    h3_r.phase  <= pos_h_r[FRAC_W-1:0];
    v3_r.first  <= pos_v_r[POS_W-1:FRAC_W];
    v3_r.phase  <= pos_v_r[FRAC_W-1:0];
    frac_h_r    <= {1'b0, pos_h_r[FRAC_W-1:0]} + {1'b0, ext_h_r[FRAC_W-1:0]};
    frac_v_r    <= {1'b0, pos_v_r[FRAC_W-1:0]} + {1'b0, ext_v_r[FRAC_W-1:0]};
    ext_h_int_r <= ext_h_r[EXT_W-1:FRAC_W];
    ext_v_int_r <= ext_v_r[EXT_W-1:FRAC_W];
  end

  // Input count and clamped first index
  axis_t h4_r;
  axis_t v4_r;

  function automatic itb_coord_t clamp_first(logic [SRC_INDEX_W-1:0] first, itb_coord_t limit);
    if (first >= SRC_INDEX_W'(limit)) return limit - 1'b1;
    return COORD_W'(first);
  endfunction

  always_ff @(posedge i_clk) begin
    h4_r <= h3_r;
    v4_r <= v3_r;
    h4_r.count   <= TILEDIM_W'(ext_h_int_r + (EXT_W - FRAC_W)'(frac_h_r[FRAC_W]) +
                               (EXT_W - FRAC_W)'(frac_h_r[FRAC_W-1:0] != '0));
    v4_r.count   <= TILEDIM_W'(ext_v_int_r + (EXT_W - FRAC_W)'(frac_v_r[FRAC_W]) +
                               (EXT_W - FRAC_W)'(frac_v_r[FRAC_W-1:0] != '0));
    h4_r.first_c <= clamp_first(h3_r.first, carry_r[2].rect_w);
    v4_r.first_c <= clamp_first(v3_r.first, carry_r[2].rect_h);
  end

  // End of the fetched span
  axis_t h5_r;
  axis_t v5_r;

  function automatic logic [SRC_INDEX_W-1:0] clamp_end(
      logic [SRC_INDEX_W-1:0] first, logic [TILEDIM_W-1:0] count, itb_coord_t limit);
    logic [SRC_INDEX_W-1:0] span_end;
    span_end = first + SRC_INDEX_W'(count);
    if (span_end > SRC_INDEX_W'(limit)) return SRC_INDEX_W'(limit);
    return span_end;
  endfunction

  always_ff @(posedge i_clk) begin
    h5_r       <= h4_r;
    v5_r       <= v4_r;
    h5_r.end_c <= clamp_end(h4_r.first, h4_r.count, carry_r[3].rect_w);
    v5_r.end_c <= clamp_end(v4_r.first, v4_r.count, carry_r[3].rect_h);
  end

  // Fetched pixels and rows
  axis_t h6_r;
  axis_t v6_r;

  always_ff @(posedge i_clk) begin
    h6_r         <= h5_r;
    v6_r         <= v5_r;
    h6_r.fetched <= TILEDIM_W'(h5_r.end_c - SRC_INDEX_W'(h5_r.first_c));
    v6_r.fetched <= TILEDIM_W'(v5_r.end_c - SRC_INDEX_W'(v5_r.first_c));
  end

  // Replication and first row and column
  axis_t                 h7_r;
  axis_t                 v7_r;
  logic  [  ROWPX_W-1:0] rep_r_r;
  logic  [TILEDIM_W-1:0] hold_r;
  logic  [TILEDIM_W-1:0] adv_r;
  logic  [    COORD_W:0] row_r;
  logic  [    COORD_W:0] col_r;

  always_ff @(posedge i_clk) begin
    h7_r <= h6_r;
    v7_r <= v6_r;
    rep_r_r <= ROWPX_W'(h6_r.count - h6_r.fetched);
    hold_r <= carry_r[5].down ? v6_r.count - v6_r.fetched : '0;
    adv_r <= v6_r.fetched - 1'b1;
    row_r   <= {1'b0, carry_r[5].rect_y} + {1'b0, v6_r.first_c} +
        (carry_r[5].down ? (COORD_W + 1)'(v6_r.fetched - 1'b1) : '0);
    col_r <= {1'b0, carry_r[5].rect_x} + {1'b0, h6_r.first_c};
  end

  // Row and column byte offsets
  axis_t                  h8_r;
  axis_t                  v8_r;
  logic  [   ROWPX_W-1:0] rep_r8_r;
  logic  [ TILEDIM_W-1:0] hold8_r;
  logic  [ TILEDIM_W-1:0] adv8_r;
  logic  [  ROWOFF_W-1:0] rowoff_r;
  logic  [   COORD_W+2:0] coloff_r;
  logic  [ROWBYTES_W-1:0] bytes8_r;

  function automatic logic [COORD_W+2:0] times_bpp(logic [COORD_W:0] value, logic [2:0] bpp);
    case (bpp)
      3'd2: return (COORD_W + 3)'(value) << 1;
      3'd3: return ((COORD_W + 3)'(value) << 1) + (COORD_W + 3)'(value);
      3'd4: return (COORD_W + 3)'(value) << 2;
      default: return (COORD_W + 3)'(value);
    endcase
  endfunction

  always_ff @(posedge i_clk) begin
    h8_r     <= h7_r;
    v8_r     <= v7_r;
    rep_r8_r <= rep_r_r;
    hold8_r  <= hold_r;
    adv8_r   <= adv_r;
    rowoff_r <= ROWOFF_W'(row_r) * ROWOFF_W'(carry_r[6].stride);
    coloff_r <= times_bpp(col_r, carry_r[6].bpp);
    bytes8_r <= ROWBYTES_W'(times_bpp((COORD_W + 1)'(h7_r.fetched), carry_r[6].bpp));
  end

  // Surface offset
  axis_t                  h9_r;
  axis_t                  v9_r;
  logic  [   ROWPX_W-1:0] rep_r9_r;
  logic  [ TILEDIM_W-1:0] hold9_r;
  logic  [ TILEDIM_W-1:0] adv9_r;
  logic  [    ROWOFF_W:0] offset_r;
  logic  [ROWBYTES_W-1:0] bytes9_r;

  always_ff @(posedge i_clk) begin
    h9_r     <= h8_r;
    v9_r     <= v8_r;
    rep_r9_r <= rep_r8_r;
    hold9_r  <= hold8_r;
    adv9_r   <= adv8_r;
    bytes9_r <= bytes8_r;
    offset_r <= {1'b0, rowoff_r} + (ROWOFF_W + 1)'(coloff_r);
  end

  // Base plus offset, low half then high half
  axis_t                            h10_r;
  axis_t                            v10_r;
  logic      [         ROWPX_W-1:0] rep_r10_r;
  logic      [       TILEDIM_W-1:0] hold10_r;
  logic      [       TILEDIM_W-1:0] adv10_r;
  logic      [      ROWBYTES_W-1:0] bytes10_r;
  logic      [         ADDR_LO_W:0] addr_lo_r;
  logic      [ROWOFF_W-ADDR_LO_W:0] offset_hi_r;
  // verilator lint_off UNUSEDSIGNAL
  // The last stage keeps whole axis records. Only counts, phases and widths leave.
  axis_t                            h11_r;
  axis_t                            v11_r;
  // verilator lint_on UNUSEDSIGNAL
  logic      [         ROWPX_W-1:0] rep_r11_r;
  logic      [       TILEDIM_W-1:0] hold11_r;
  logic      [       TILEDIM_W-1:0] adv11_r;
  logic      [      ROWBYTES_W-1:0] bytes11_r;
  itb_addr_t                        addr11_r;

  always_ff @(posedge i_clk) begin
    h10_r <= h9_r;
    v10_r <= v9_r;
    rep_r10_r <= rep_r9_r;
    hold10_r <= hold9_r;
    adv10_r <= adv9_r;
    bytes10_r <= bytes9_r;
    addr_lo_r <= {1'b0, carry_r[8].base[ADDR_LO_W-1:0]} + {1'b0, offset_r[ADDR_LO_W-1:0]};
    offset_hi_r <= offset_r[ROWOFF_W:ADDR_LO_W];

    h11_r <= h10_r;
    v11_r <= v10_r;
    rep_r11_r <= rep_r10_r;
    hold11_r <= hold10_r;
    adv11_r <= adv10_r;
    bytes11_r <= bytes10_r;
    addr11_r <= {
      carry_r[9].base[ADDR_W-1:ADDR_LO_W] + ADDR_HI_W'(offset_hi_r) + ADDR_HI_W'(addr_lo_r[ADDR_LO_W]),
      addr_lo_r[ADDR_LO_W-1:0]
    };
  end

  // Outputs
  assign o_valid   = valid_r[STAGES-1];
  assign o_slot    = carry_r[STAGES-1].slot;
  assign o_entry   = carry_r[STAGES-1].entry;
  assign o_addr    = addr11_r;
  assign o_bytes   = bytes11_r;
  assign o_px      = ROWPX_W'(h11_r.fetched);
  assign o_rep_r   = rep_r11_r;
  assign o_in_w    = h11_r.count;
  assign o_in_h    = v11_r.count;
  assign o_h_phase = h11_r.phase;
  assign o_v_phase = v11_r.phase;
  assign o_hold    = hold11_r;
  assign o_adv     = adv11_r;

`ifndef SYNTHESIS
  a_fetch_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[5] |-> h6_r.fetched <= h6_r.count && v6_r.fetched <= v6_r.count);
  a_fetch_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[5] && carry_r[5].rect_w != '0 && h6_r.count != '0 |-> h6_r.fetched != '0);
`endif

endmodule
