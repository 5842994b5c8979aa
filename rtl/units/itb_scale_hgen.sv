// Boundary generator of the horizontal scaler. Output pixel j of a row ends at
// phase + (j + 1) * step, and four of these ends are laid out per clock with the pixel each
// one falls in, its fragment and the weight it hands to the next output pixel. The first
// group of a row also carries the row start, the boundary at the phase itself.
module itb_scale_hgen
  import itb_pkg::*;
#(
    localparam int unsigned LANES = 4,
    localparam int unsigned POS_INT_W = TILEDIM_W + 2,
    localparam int unsigned FRAG_W = FRAC_W + 1
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    // Tile start
    input  logic                                i_start,
    input  logic [   STEP_W-1:0]                i_step,
    input  logic [   FRAC_W-1:0]                i_phase,
    input  logic [TILEDIM_W-1:0]                i_out_w,
    input  logic [TILEDIM_W-1:0]                i_in_h,
    // Boundary groups
    output logic                                o_valid,
    input  logic                                i_ready,
    output logic                                o_start,
    output logic                                o_start_pix,
    output logic [   FRAG_W-1:0]                o_start_wn,
    output logic [    LANES-1:0]                o_lane_valid,
    output logic [    LANES-1:0][POS_INT_W-1:0] o_k,
    output logic [    LANES-1:0][   FRAG_W-1:0] o_f,
    output logic [    LANES-1:0][   FRAG_W-1:0] o_wn,
    output logic [    LANES-1:0]                o_single,
    output logic [          2:0]                o_n,
    output logic                                o_row_end,
    output logic                                o_tile_end
);

  localparam int unsigned POS_W = POS_INT_W + FRAC_W;
  localparam int unsigned MULT_W = STEP_W + 2;
  localparam int unsigned GEN_DEPTH = 4;
  localparam logic [FRAG_W-1:0] FRAG_ONE = FRAG_W'(1) << FRAC_W;

  typedef logic signed [POS_INT_W-1:0] index_t;

  typedef struct packed {
    logic                            start;
    logic                            start_pix;
    logic [FRAG_W-1:0]               start_wn;
    logic [LANES-1:0]                valid;
    logic [LANES-1:0][POS_INT_W-1:0] k;
    logic [LANES-1:0][FRAG_W-1:0]    f;
    logic [LANES-1:0][FRAG_W-1:0]    wn;
    logic [LANES-1:0]                single;
    logic [2:0]                      n;
    logic                            row_end;
    logic                            tile_end;
  } group_t;

  logic [LANES:0][MULT_W-1:0] mult_r;

  // Step multiples one to five
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      mult_r[0] <= MULT_W'(i_step);
      mult_r[1] <= MULT_W'(i_step) << 1;
      mult_r[2] <= MULT_W'(i_step) + (MULT_W'(i_step) << 1);
      mult_r[3] <= MULT_W'(i_step) << 2;
      mult_r[4] <= MULT_W'(i_step) + (MULT_W'(i_step) << 2);
    end
  end

  // Positions of one group and its look-ahead
  logic                                   gen_active_r;
  logic signed [    POS_W-1:0]            gen_base_r;
  logic signed [  POS_INT_W:0]            gen_j_r;
  logic        [TILEDIM_W-1:0]            gen_row_r;
  logic                                   gen_fire;
  logic                                   gen_row_end;
  logic                                   gen_tile_end;
  logic signed [    POS_W-1:0]            row_base;

  logic                                   ga_valid_r;
  logic signed [      LANES:0][POS_W-1:0] ga_pos_r;
  logic signed [  POS_INT_W:0]            ga_j_r;
  logic                                   ga_row_end_r;
  logic                                   ga_tile_end_r;
  logic                                   ga_advance;

  logic                                   gen_fifo_ready;
  logic                                   gb_push;

  assign row_base     = $signed(POS_W'(i_phase));
  assign gen_row_end  = (gen_j_r >>> 2) == $signed((POS_INT_W + 1)'(i_out_w - 1'b1) >> 2);
  assign gen_tile_end = gen_row_end && (gen_row_r == i_in_h - 1'b1);
  assign ga_advance   = !ga_valid_r || gen_fifo_ready;
  assign gen_fire     = gen_active_r && ga_advance;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_active_r <= 1'b0;
      gen_base_r   <= '0;
      gen_j_r      <= '0;
      gen_row_r    <= '0;
    end else if (i_start) begin
      gen_active_r <= 1'b1;
      gen_base_r   <= row_base;
      gen_j_r      <= '0;
      gen_row_r    <= '0;
    end else if (gen_fire) begin
      if (gen_row_end) begin
        gen_active_r <= !gen_tile_end;
        gen_base_r   <= row_base;
        gen_j_r      <= '0;
        gen_row_r    <= gen_row_r + 1'b1;
      end else begin
        gen_base_r <= gen_base_r + $signed(POS_W'(mult_r[LANES-1]));
        gen_j_r    <= gen_j_r + (POS_INT_W + 1)'(LANES);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ga_valid_r <= 1'b0;
    end else if (ga_advance) begin
      ga_valid_r <= gen_fire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (gen_fire) begin
      for (int unsigned lane = 0; lane <= LANES; lane++) begin
        ga_pos_r[lane] <= gen_base_r + $signed(POS_W'(mult_r[lane]));
      end
      ga_j_r        <= gen_j_r;
      ga_row_end_r  <= gen_row_end;
      ga_tile_end_r <= gen_tile_end;
    end
  end

  // Pixel index and fragment of every boundary. A boundary at position B falls in pixel
  // ceil(B) - 1 with fragment B - that pixel, so a boundary on a pixel edge needs no pixel
  // beyond the row. The row start at a zero phase falls in pixel -1, which reads as zero.
  group_t                       gb_group;
  index_t [LANES:0]             gb_k;
  logic   [LANES:0][FRAG_W-1:0] gb_f;
  index_t                       prev_k_r;
  index_t                       start_k;
  index_t                       lane0_prev_k;

  always_comb begin
    gb_group = '0;
    for (int unsigned lane = 0; lane <= LANES; lane++) begin
      logic [FRAC_W-1:0] frac;
      index_t whole;
      frac = ga_pos_r[lane][FRAC_W-1:0];
      whole = ga_pos_r[lane][POS_W-1:FRAC_W];
      gb_k[lane] = (frac == '0) ? whole - index_t'(1) : whole;
      gb_f[lane] = (frac == '0) ? FRAG_ONE : FRAG_W'(frac);
    end
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic signed [POS_INT_W:0] j;
      logic nsingle;
      j = ga_j_r + (POS_INT_W + 1)'(lane);
      gb_group.valid[lane] = (j < $signed((POS_INT_W + 1)'(i_out_w)));
      gb_group.k[lane] = gb_k[lane];
      gb_group.f[lane] = gb_f[lane];
      nsingle = (gb_k[lane+1] == gb_k[lane]);
      gb_group.wn[lane] = nsingle ? FRAG_W'(i_step) : FRAG_ONE - gb_f[lane];
      gb_group.single[lane] = (lane == 0) ? (gb_k[0] == lane0_prev_k) : (gb_k[lane] == gb_k[lane-1]);
    end
    gb_group.start = (ga_j_r == '0);
    gb_group.start_pix = (i_phase != '0);
    gb_group.start_wn = (gb_k[0] == start_k) ? FRAG_W'(i_step) :
        i_phase == '0 ? '0 : FRAG_ONE - FRAG_W'(i_phase);
    gb_group.n = 3'($countones(gb_group.valid));
    gb_group.row_end = ga_row_end_r;
    gb_group.tile_end = ga_tile_end_r;
  end

  assign start_k = (i_phase == '0) ? -index_t'(1) : '0;
  assign lane0_prev_k = (ga_j_r == '0) ? start_k : prev_k_r;
  assign gb_push = ga_valid_r && gen_fifo_ready;

  always_ff @(posedge i_clk) begin
    if (gb_push) prev_k_r <= gb_k[LANES-1];
  end

  // Queue with its head in a register. The scaler decides from the head in the cycle it
  // leaves the flops, because its window select and lane checks take the whole clock.
  // A group enters the head straight when the queue behind it is empty.
  group_t                             group;
  // Occupancy is not needed; the ready output is enough.
  // verilator lint_off UNUSEDSIGNAL
  logic   [$clog2(GEN_DEPTH + 1)-1:0] queue_count;
  // verilator lint_on UNUSEDSIGNAL

  itb_head_fifo #(
      .T    (group_t),
      .DEPTH(GEN_DEPTH)
  ) u_gen_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(gb_push),
      .o_ready(gen_fifo_ready),
      .i_data (gb_group),
      .o_valid(o_valid),
      .i_ready(i_ready),
      .o_data (group),
      .o_count(queue_count)
  );

  assign o_start      = group.start;
  assign o_start_pix  = group.start_pix;
  assign o_start_wn   = group.start_wn;
  assign o_lane_valid = group.valid;
  assign o_k          = group.k;
  assign o_f          = group.f;
  assign o_wn         = group.wn;
  assign o_single     = group.single;
  assign o_n          = group.n;
  assign o_row_end    = group.row_end;
  assign o_tile_end   = group.tile_end;

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !gen_active_r && !o_valid);
  a_step_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> i_step >= STEP_W'(1 << (FRAC_W - 4)) && i_step <= STEP_W'(16 << FRAC_W));
`endif

endmodule
