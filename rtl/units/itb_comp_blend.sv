// Porter-Duff stages of the compositor. The factors of the rule come from the modulated alphas,
// each operand is weighted by its factor with the factor's fraction bits dropped before the
// divide, and the two weighted operands are summed with one rounding to 8 bits and saturated.
module itb_comp_blend
  import itb_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_valid6,
    input  itb_comp_wide_beat_t i_src6,
    input  itb_comp_wide_beat_t i_dst6,
    input  itb_pd_e             i_rule6,
    output itb_comp_beat_t      o_sum10
);

  localparam int unsigned LANES = COMP_LANES;
  localparam int unsigned CHANS = COMP_CHANS;
  localparam int unsigned ALPHA = COMP_ALPHA;
  localparam int unsigned FRAC_BITS = COMP_FRAC_W;
  localparam int unsigned WIDE_W = COMP_WIDE_W;
  localparam int unsigned PD_PROD_W = 2 * WIDE_W;
  localparam int unsigned SUM_W = WIDE_W + 1;
  localparam logic [CHAN_W-1:0] OPAQUE = 8'hFF;
  localparam logic [SUM_W-1:0] SUM_ROUND = 1 << (FRAC_BITS - 1);
  localparam itb_comp_wide_t WIDE_ONE = COMP_WIDE_ONE;

  typedef logic [PD_PROD_W-1:0] pd_prod_t;
  typedef pd_prod_t [CHANS-1:0] pd_prod_pixel_t;

  function automatic pd_prod_pixel_t scale_pd(itb_comp_wide_px_t value, itb_comp_wide_t factor);
    pd_prod_pixel_t result;
    for (int unsigned chan = 0; chan < CHANS; chan++) result[chan] = value[chan] * factor;
    return result;
  endfunction

  // Drop the factor's fraction bits before the divide
  function automatic itb_comp_wide_px_t div255_pd(pd_prod_pixel_t value);
    itb_comp_wide_px_t result;
    for (int unsigned chan = 0; chan < CHANS; chan++) begin
      result[chan] = itb_comp_div255(COMP_DIV_IN_W'(value[chan] >> FRAC_BITS));
    end
    return result;
  endfunction

  // Porter-Duff factors of source and destination
  function automatic logic [2*WIDE_W-1:0] pd_factors(itb_pd_e rule, itb_comp_wide_t src_alpha,
                                                     itb_comp_wide_t dst_alpha);
    itb_comp_wide_t src_factor;
    itb_comp_wide_t dst_factor;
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

  // Stage 7: factors from the modulated alphas
  itb_comp_wide_beat_t             src7_r;
  itb_comp_wide_beat_t             dst7_r;
  itb_comp_wide_t      [LANES-1:0] src_factor7_r;
  itb_comp_wide_t      [LANES-1:0] dst_factor7_r;

  always_ff @(posedge i_clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      {dst_factor7_r[lane], src_factor7_r[lane]} <=
          pd_factors(i_rule6, i_src6[lane][ALPHA], i_dst6[lane][ALPHA]);
    end
    src7_r <= i_src6;
    dst7_r <= i_dst6;
  end

  // Stages 8, 9 and 10: weighted operands and their rounded saturating sum
  pd_prod_pixel_t      [LANES-1:0] src_prod8_r;
  pd_prod_pixel_t      [LANES-1:0] dst_prod8_r;
  itb_comp_wide_beat_t             src9_r;
  itb_comp_wide_beat_t             dst9_r;
  itb_comp_beat_t                  sum10_r;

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

  assign o_sum10 = sum10_r;

`ifndef SYNTHESIS
  // A factor of 1.0 minus an alpha above 1.0 would wrap
  logic [LANES-1:0] alpha_in_range;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      alpha_in_range[lane] = i_src6[lane][ALPHA] <= WIDE_ONE && i_dst6[lane][ALPHA] <= WIDE_ONE;
    end
  end

  a_alpha_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid6 |-> &alpha_in_range);
`endif

endmodule
