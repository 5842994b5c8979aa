// Compositor with a fixed pipeline of multiply and divide-by-255 stages: premultiply, global
// alpha, mask alpha, Porter-Duff factors, rounded saturating sum and a reciprocal multiply for
// straight destinations. Components are carried with 8 fraction bits until the sum, so only the
// sum rounds to 8 bits. FILL and ROP3 run through the same stages with unit factors and the SRC
// rule, so every operation has one latency. A beat is popped from every enabled input together and
// only against a free output queue entry, so the pipeline itself never stalls.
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

  localparam int unsigned LANES = 4;
  localparam int unsigned CHANS = 4;
  localparam int unsigned ALPHA = 3;
  localparam int unsigned PROD_W = 2 * CHAN_W;
  localparam int unsigned FRAC_BITS = CHAN_W;
  localparam int unsigned WIDE_W = CHAN_W + FRAC_BITS;
  localparam int unsigned ALPHA_PROD_W = WIDE_W + CHAN_W;
  localparam int unsigned PD_PROD_W = 2 * WIDE_W;
  localparam int unsigned DIV_IN_W = WIDE_W + CHAN_W;
  localparam int unsigned SUM_W = WIDE_W + 1;
  localparam int unsigned RECIP_W = 24;
  localparam int unsigned RECIP_PROD_W = CHAN_W + RECIP_W;
  localparam int unsigned RECIP_SHIFT = 16;
  localparam int unsigned STAGES = 12;
  localparam int unsigned OUT_DEPTH = 16;
  localparam int unsigned CREDIT_W = $clog2(OUT_DEPTH + 1);
  localparam logic [CHAN_W-1:0] OPAQUE = 8'hFF;
  localparam logic [DIV_IN_W+CHAN_W:0] DIV_ROUND = 256;
  localparam logic [SUM_W-1:0] SUM_ROUND = 1 << (FRAC_BITS - 1);
  localparam logic [WIDE_W-1:0] WIDE_ONE = {OPAQUE, FRAC_BITS'(0)};
  localparam logic [RECIP_PROD_W-1:0] RECIP_ROUND = 1 << (RECIP_SHIFT - 1);

  typedef logic [CHAN_W-1:0] chan_t;
  typedef logic [PROD_W-1:0] prod_t;
  typedef logic [WIDE_W-1:0] wide_t;
  typedef logic [ALPHA_PROD_W-1:0] alpha_prod_t;
  typedef logic [PD_PROD_W-1:0] pd_prod_t;
  typedef chan_t [CHANS-1:0] pixel_t;
  typedef prod_t [CHANS-1:0] pixel_prod_t;
  typedef wide_t [CHANS-1:0] wide_pixel_t;
  typedef alpha_prod_t [CHANS-1:0] alpha_prod_pixel_t;
  typedef pd_prod_t [CHANS-1:0] pd_prod_pixel_t;
  typedef logic [RECIP_W-1:0] recip_t;
  localparam int unsigned RECIP_BANKS = 4;
  localparam int unsigned RECIP_BANK_DEPTH = 64;
  typedef logic [RECIP_BANKS-1:0][RECIP_BANK_DEPTH-1:0][RECIP_W-1:0] recip_table_t;

  // Per-beat control that travels with the data
  typedef struct packed {
    logic       rop;
    logic       straight_out;
    itb_pd_e    rule;
    chan_t      galpha;
    logic [2:0] n;
    logic       eol;
    logic       eot;
  } ctl_t;

  // Reciprocals for un-premultiplying, computed at elaboration. The table is
  // split into four 64-entry banks so no single ROM exceeds the flow's
  // 4,096-bit limit for memories that are not macros.
  function automatic recip_table_t make_recip();
    recip_table_t table_value;
    table_value[0][0] = '0;
    for (int unsigned alpha = 1; alpha < 256; alpha++) begin
      table_value[alpha/RECIP_BANK_DEPTH][alpha%RECIP_BANK_DEPTH] =
          RECIP_W'((255 * 65536 + alpha / 2) / alpha);
    end
    return table_value;
  endfunction

  localparam recip_table_t RECIP = make_recip();

  function automatic recip_t recip_lookup(chan_t alpha);
    recip_t [RECIP_BANKS-1:0] bank_value;
    for (int unsigned bank = 0; bank < RECIP_BANKS; bank++) begin
      bank_value[bank] = RECIP[bank][alpha[5:0]];
    end
    return bank_value[alpha[7:6]];
  endfunction

  // The 1/255 estimate on inputs below 2**24
  function automatic wide_t div255(logic [DIV_IN_W-1:0] value);
    logic [DIV_IN_W+CHAN_W:0] sum;
    sum = ({1'b0, value, CHAN_W'(0)}) + (DIV_IN_W + CHAN_W + 1)'(value) + DIV_ROUND;
    return WIDE_W'(sum >> (2 * CHAN_W));
  endfunction

  function automatic alpha_prod_pixel_t scale_wide(wide_pixel_t value, chan_t factor);
    alpha_prod_pixel_t result;
    for (int unsigned chan = 0; chan < CHANS; chan++) result[chan] = value[chan] * factor;
    return result;
  endfunction

  function automatic wide_pixel_t div255_wide(alpha_prod_pixel_t value);
    wide_pixel_t result;
    for (int unsigned chan = 0; chan < CHANS; chan++) result[chan] = div255(value[chan]);
    return result;
  endfunction

  function automatic pd_prod_pixel_t scale_pd(wide_pixel_t value, wide_t factor);
    pd_prod_pixel_t result;
    for (int unsigned chan = 0; chan < CHANS; chan++) result[chan] = value[chan] * factor;
    return result;
  endfunction

  // Drop the factor's fraction bits before the divide
  function automatic wide_pixel_t div255_pd(pd_prod_pixel_t value);
    wide_pixel_t result;
    for (int unsigned chan = 0; chan < CHANS; chan++) begin
      result[chan] = div255(DIV_IN_W'(value[chan] >> FRAC_BITS));
    end
    return result;
  endfunction

  function automatic pixel_prod_t scale_pixel(pixel_t value, pixel_t factor);
    pixel_prod_t result;
    for (int unsigned chan = 0; chan < CHANS; chan++) result[chan] = value[chan] * factor[chan];
    return result;
  endfunction

  // Operand to wide form: straight colors divide their product with alpha, the rest shift
  function automatic wide_pixel_t widen(pixel_prod_t value, logic straight);
    wide_pixel_t result;
    for (int unsigned chan = 0; chan < CHANS; chan++) begin
      if (straight && chan != ALPHA) result[chan] = div255({value[chan], FRAC_BITS'(0)});
      else result[chan] = {value[chan][CHAN_W-1:0], FRAC_BITS'(0)};
    end
    return result;
  endfunction

  // Premultiply factor: own alpha on the colors of a straight pixel, else the unit
  function automatic pixel_t premult_factor(pixel_t value, logic straight);
    pixel_t result;
    for (int unsigned chan = 0; chan < CHANS; chan++) begin
      result[chan] = (straight && chan != ALPHA) ? value[ALPHA] : chan_t'(1);
    end
    return result;
  endfunction

  // Porter-Duff factors of source and destination
  function automatic logic [2*WIDE_W-1:0] pd_factors(itb_pd_e rule, wide_t src_alpha,
                                                     wide_t dst_alpha);
    wide_t src_factor;
    wide_t dst_factor;
    case (rule)
      PD_SRC: begin
        src_factor = WIDE_ONE;
        dst_factor = '0;
      end
      PD_DST: begin
        src_factor = '0;
        dst_factor = WIDE_ONE;
      end
      PD_SRC_OVER: begin
        src_factor = WIDE_ONE;
        dst_factor = WIDE_ONE - src_alpha;
      end
      PD_DST_OVER: begin
        src_factor = WIDE_ONE - dst_alpha;
        dst_factor = WIDE_ONE;
      end
      PD_SRC_IN: begin
        src_factor = dst_alpha;
        dst_factor = '0;
      end
      PD_DST_IN: begin
        src_factor = '0;
        dst_factor = src_alpha;
      end
      PD_SRC_OUT: begin
        src_factor = WIDE_ONE - dst_alpha;
        dst_factor = '0;
      end
      PD_DST_OUT: begin
        src_factor = '0;
        dst_factor = WIDE_ONE - src_alpha;
      end
      PD_SRC_ATOP: begin
        src_factor = dst_alpha;
        dst_factor = WIDE_ONE - src_alpha;
      end
      PD_DST_ATOP: begin
        src_factor = WIDE_ONE - dst_alpha;
        dst_factor = src_alpha;
      end
      PD_XOR: begin
        src_factor = WIDE_ONE - dst_alpha;
        dst_factor = WIDE_ONE - src_alpha;
      end
      PD_PLUS: begin
        src_factor = WIDE_ONE;
        dst_factor = WIDE_ONE;
      end
      default: begin
        src_factor = '0;
        dst_factor = '0;
      end
    endcase
    return {dst_factor, src_factor};
  endfunction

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
  assign issue = active_r && (credit_r < CREDIT_W'(OUT_DEPTH)) && (!need_p1 || i_p1_valid) &&
      (!need_p2 || i_p2_valid) && (!need_mask || i_mask_valid);
  assign o_p1_ready = issue && need_p1;
  assign o_p2_ready = issue && need_p2;
  assign o_mask_ready = issue && need_mask;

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
  pixel_t [LANES-1:0] issue_src;
  pixel_t [LANES-1:0] issue_dst;
  pixel_t [LANES-1:0] issue_brush;
  chan_t  [LANES-1:0] issue_mask;
  ctl_t               issue_ctl;

  always_comb begin
    logic [2:0] brush_row;
    logic [2:0] brush_col;
    brush_row = tile_r.brush_y + 3'(y_r);
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      brush_col = tile_r.brush_x + 3'(x_r) + 3'(lane);
      issue_brush[lane] = pixel_t'(tile_r.brush[{brush_row, brush_col}] ?
                                   tile_r.brush_fg : tile_r.brush_bg);
      if (tile_r.opkind == OP_FILL) issue_src[lane] = pixel_t'(tile_r.fill);
      else if (!tile_r.s_en) issue_src[lane] = '0;
      else if (tile_r.s_pipe) issue_src[lane] = pixel_t'(i_p2.px[lane]);
      else issue_src[lane] = pixel_t'(i_p1.px[lane]);
      if (tile_r.d_en) issue_dst[lane] = pixel_t'(i_p2.px[lane]);
      else issue_dst[lane] = '0;
      issue_mask[lane] = (tile_r.m_en && tile_r.opkind == OP_BLEND) ?
          i_mask.px[lane][PX_W-1-:CHAN_W] : OPAQUE;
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

  // Stage 0: operands
  pixel_t [LANES-1:0] src0_r;
  pixel_t [LANES-1:0] dst0_r;
  pixel_t [LANES-1:0] brush0_r;
  chan_t  [LANES-1:0] mask0_r;
  logic               src_straight0_r;
  logic               dst_straight0_r;
  logic   [      7:0] rop3_0_r;

  always_ff @(posedge i_clk) begin
    src0_r          <= issue_src;
    dst0_r          <= issue_dst;
    brush0_r        <= issue_brush;
    mask0_r         <= issue_mask;
    src_straight0_r <= (tile_r.opkind == OP_BLEND) && !tile_r.s_premult;
    dst_straight0_r <= (tile_r.opkind == OP_BLEND) && !tile_r.d_premult;
    rop3_0_r        <= tile_r.rop3;
  end

  // Stages 1 and 2: premultiply straight operands, ROP3 beside it
  pixel_prod_t [LANES-1:0] src_prod1_r;
  pixel_prod_t [LANES-1:0] dst_prod1_r;
  logic                    src_straight1_r;
  logic                    dst_straight1_r;
  pixel_t      [LANES-1:0] rop1_r;
  chan_t       [LANES-1:0] mask1_r;
  wide_pixel_t [LANES-1:0] src2_r;
  wide_pixel_t [LANES-1:0] dst2_r;
  chan_t       [LANES-1:0] mask2_r;

  always_ff @(posedge i_clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      src_prod1_r[lane] <= scale_pixel(src0_r[lane], premult_factor(src0_r[lane], src_straight0_r));
      dst_prod1_r[lane] <= scale_pixel(dst0_r[lane], premult_factor(dst0_r[lane], dst_straight0_r));
      for (int unsigned bit_index = 0; bit_index < PX_W; bit_index++) begin
        rop1_r[lane][bit_index/CHAN_W][bit_index%CHAN_W] <= rop3_0_r[{
          brush0_r[lane][bit_index/CHAN_W][bit_index%CHAN_W],
          src0_r[lane][bit_index/CHAN_W][bit_index%CHAN_W],
          dst0_r[lane][bit_index/CHAN_W][bit_index%CHAN_W]
        }];
      end
    end
    src_straight1_r <= src_straight0_r;
    dst_straight1_r <= dst_straight0_r;
    mask1_r <= mask0_r;

    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (ctl_r[1].rop) begin
        for (int unsigned chan = 0; chan < CHANS; chan++) begin
          src2_r[lane][chan] <= {rop1_r[lane][chan], FRAC_BITS'(0)};
        end
      end else begin
        src2_r[lane] <= widen(src_prod1_r[lane], src_straight1_r);
      end
      dst2_r[lane] <= widen(dst_prod1_r[lane], dst_straight1_r);
    end
    mask2_r <= mask1_r;
  end

  // Stages 3 and 4: global alpha on every source channel
  alpha_prod_pixel_t [LANES-1:0] src_prod3_r;
  wide_pixel_t       [LANES-1:0] dst3_r;
  chan_t             [LANES-1:0] mask3_r;
  wide_pixel_t       [LANES-1:0] src4_r;
  wide_pixel_t       [LANES-1:0] dst4_r;
  chan_t             [LANES-1:0] mask4_r;

  always_ff @(posedge i_clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      src_prod3_r[lane] <= scale_wide(src2_r[lane], ctl_r[2].galpha);
      src4_r[lane]      <= div255_wide(src_prod3_r[lane]);
    end
    dst3_r  <= dst2_r;
    mask3_r <= mask2_r;
    dst4_r  <= dst3_r;
    mask4_r <= mask3_r;
  end

  // Stages 5 and 6: mask alpha on every source channel
  alpha_prod_pixel_t [LANES-1:0] src_prod5_r;
  wide_pixel_t       [LANES-1:0] dst5_r;
  wide_pixel_t       [LANES-1:0] src6_r;
  wide_pixel_t       [LANES-1:0] dst6_r;

  always_ff @(posedge i_clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      src_prod5_r[lane] <= scale_wide(src4_r[lane], mask4_r[lane]);
      src6_r[lane]      <= div255_wide(src_prod5_r[lane]);
    end
    dst5_r <= dst4_r;
    dst6_r <= dst5_r;
  end

  // Stage 7: Porter-Duff factors from the modulated alphas
  wide_pixel_t [LANES-1:0] src7_r;
  wide_pixel_t [LANES-1:0] dst7_r;
  wide_t       [LANES-1:0] src_factor7_r;
  wide_t       [LANES-1:0] dst_factor7_r;

  always_ff @(posedge i_clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      {dst_factor7_r[lane], src_factor7_r[lane]} <=
          pd_factors(ctl_r[6].rule, src6_r[lane][ALPHA], dst6_r[lane][ALPHA]);
    end
    src7_r <= src6_r;
    dst7_r <= dst6_r;
  end

  // Stages 8, 9 and 10: weighted operands and their rounded saturating sum
  pd_prod_pixel_t [LANES-1:0] src_prod8_r;
  pd_prod_pixel_t [LANES-1:0] dst_prod8_r;
  wide_pixel_t    [LANES-1:0] src9_r;
  wide_pixel_t    [LANES-1:0] dst9_r;
  pixel_t         [LANES-1:0] sum10_r;

  always_ff @(posedge i_clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      src_prod8_r[lane] <= scale_pd(src7_r[lane], src_factor7_r[lane]);
      dst_prod8_r[lane] <= scale_pd(dst7_r[lane], dst_factor7_r[lane]);
      src9_r[lane]      <= div255_pd(src_prod8_r[lane]);
      dst9_r[lane]      <= div255_pd(dst_prod8_r[lane]);
      for (int unsigned chan = 0; chan < CHANS; chan++) begin
        logic [SUM_W-FRAC_BITS-1:0] rounded;
        rounded = (SUM_W - FRAC_BITS)'(({1'b0, src9_r[lane][chan]} + {1'b0, dst9_r[lane][chan]} +
                                        SUM_ROUND) >> FRAC_BITS);
        sum10_r[lane][chan] <= rounded[CHAN_W] ? OPAQUE : rounded[CHAN_W-1:0];
      end
    end
  end

  // Stages 11 and 12: un-premultiply for a straight destination, rounding inside the multiply
  pixel_t [LANES-1:0] sum11_r;
  recip_t [LANES-1:0] recip11_r;
  pixel_t [LANES-1:0] sum12_r;
  logic [LANES-1:0][CHANS-1:0][RECIP_PROD_W-1:0] recip_prod12_r;
  itb_px4_t out_px;

  always_ff @(posedge i_clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      recip11_r[lane] <= recip_lookup(sum10_r[lane][ALPHA]);
      for (int unsigned chan = 0; chan < CHANS; chan++) begin
        recip_prod12_r[lane][chan] <=
            RECIP_PROD_W'(sum11_r[lane][chan]) * RECIP_PROD_W'(recip11_r[lane]) + RECIP_ROUND;
      end
    end
    sum11_r <= sum10_r;
    sum12_r <= sum11_r;
  end

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned chan = 0; chan < CHANS; chan++) begin
        logic [RECIP_PROD_W-RECIP_SHIFT-1:0] quotient;
        quotient = (RECIP_PROD_W - RECIP_SHIFT)'(recip_prod12_r[lane][chan] >> RECIP_SHIFT);
        if (!ctl_r[12].straight_out || chan == ALPHA) begin
          out_px.px[lane][chan*CHAN_W+:CHAN_W] = sum12_r[lane][chan];
        end else if (sum12_r[lane][ALPHA] == '0) begin
          out_px.px[lane][chan*CHAN_W+:CHAN_W] = '0;
        end else if (quotient > (RECIP_PROD_W - RECIP_SHIFT)'(OPAQUE)) begin
          out_px.px[lane][chan*CHAN_W+:CHAN_W] = OPAQUE;
        end else begin
          out_px.px[lane][chan*CHAN_W+:CHAN_W] = quotient[CHAN_W-1:0];
        end
      end
    end
    out_px.n   = ctl_r[12].n;
    out_px.eol = ctl_r[12].eol;
    out_px.eot = ctl_r[12].eot;
  end

  // Output queue sized to the credits
  logic out_ready;

  itb_fifo #(
      .T    (itb_px4_t),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid_r[12]),
      .o_ready(out_ready),
      .i_data (out_px),
      .o_valid(o_px_valid),
      .i_ready(i_px_ready),
      .o_data (o_px),
      .o_count(out_count)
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

  always_comb begin
    in_flight = '0;
    for (int unsigned stage = 0; stage <= STAGES; stage++) in_flight += CREDIT_W'(valid_r[stage]);
  end

  a_credits_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_r == out_count + in_flight);
  a_out_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[12] |-> out_ready);
  a_pop_together_p1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_p1_ready |-> i_p1_valid && (!need_p2 || i_p2_valid) && (!need_mask || i_mask_valid));
  a_pop_together_p2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_p2_ready |-> i_p2_valid && (!need_p1 || i_p1_valid) && (!need_mask || i_mask_valid));
  a_pop_together_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mask_ready |-> i_mask_valid && (!need_p1 || i_p1_valid) && (!need_p2 || i_p2_valid));
  a_p1_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_p1_ready |-> i_p1.n == issue_ctl.n && i_p1.eol == issue_ctl.eol && i_p1.eot == issue_ctl.eot);
  a_p2_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_p2_ready |-> i_p2.n == issue_ctl.n && i_p2.eol == issue_ctl.eol && i_p2.eot == issue_ctl.eot);
  a_mask_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mask_ready |-> i_mask.n == issue_ctl.n && i_mask.eol == issue_ctl.eol &&
      i_mask.eot == issue_ctl.eot);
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
