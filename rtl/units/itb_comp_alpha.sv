// Operand stages of the compositor. Straight operands are premultiplied by their own alpha and
// widened to 8 fraction bits, ROP3 replaces the source for ROP tiles, and then global alpha and
// mask alpha scale every source channel, each multiply followed by its divide in the next stage.
// Control comes from the compositor's pipeline at the stage that uses it.
module itb_comp_alpha
  import itb_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  itb_comp_beat_t                       i_src,
    input  itb_comp_beat_t                       i_dst,
    input  itb_comp_beat_t                       i_brush,
    input  itb_chan_t           [COMP_LANES-1:0] i_mask,
    input  logic                                 i_src_straight,
    input  logic                                 i_dst_straight,
    input  logic                [           7:0] i_rop3,
    input  logic                                 i_rop1,
    input  itb_chan_t                            i_galpha2,
    input  logic                                 i_valid6,
    output itb_comp_wide_beat_t                  o_src6,
    output itb_comp_wide_beat_t                  o_dst6
);

  localparam int unsigned LANES = COMP_LANES;
  localparam int unsigned CHANS = COMP_CHANS;
  localparam int unsigned ALPHA = COMP_ALPHA;
  localparam int unsigned FRAC_BITS = COMP_FRAC_W;
  localparam int unsigned PROD_W = 2 * CHAN_W;
  localparam int unsigned ALPHA_PROD_W = COMP_WIDE_W + CHAN_W;

  typedef logic [PROD_W-1:0] prod_t;
  typedef logic [ALPHA_PROD_W-1:0] alpha_prod_t;
  typedef prod_t [CHANS-1:0] pixel_prod_t;
  typedef alpha_prod_t [CHANS-1:0] alpha_prod_pixel_t;

  function automatic alpha_prod_pixel_t scale_wide(itb_comp_wide_px_t value, itb_chan_t factor);
    alpha_prod_pixel_t result;
    for (int unsigned chan = 0; chan < CHANS; chan++) result[chan] = value[chan] * factor;
    return result;
  endfunction

  function automatic itb_comp_wide_px_t div255_wide(alpha_prod_pixel_t value);
    itb_comp_wide_px_t result;
    for (int unsigned chan = 0; chan < CHANS; chan++) result[chan] = itb_comp_div255(value[chan]);
    return result;
  endfunction

  function automatic pixel_prod_t scale_pixel(itb_comp_px_t value, itb_comp_px_t factor);
    pixel_prod_t result;
    for (int unsigned chan = 0; chan < CHANS; chan++) result[chan] = value[chan] * factor[chan];
    return result;
  endfunction

  // Operand to wide form: straight colors divide their product with alpha, the rest shift
  function automatic itb_comp_wide_px_t widen(pixel_prod_t value, logic straight);
    itb_comp_wide_px_t result;
    for (int unsigned chan = 0; chan < CHANS; chan++) begin
      if (straight && chan != ALPHA) result[chan] = itb_comp_div255({value[chan], FRAC_BITS'(0)});
      else result[chan] = {value[chan][CHAN_W-1:0], FRAC_BITS'(0)};
    end
    return result;
  endfunction

  // Premultiply factor: own alpha on the colors of a straight pixel, else the unit
  function automatic itb_comp_px_t premult_factor(itb_comp_px_t value, logic straight);
    itb_comp_px_t result;
    for (int unsigned chan = 0; chan < CHANS; chan++) begin
      result[chan] = (straight && chan != ALPHA) ? value[ALPHA] : itb_chan_t'(1);
    end
    return result;
  endfunction

  // Stage 0: operands
  itb_comp_beat_t             src0_r;
  itb_comp_beat_t             dst0_r;
  itb_comp_beat_t             brush0_r;
  itb_chan_t      [LANES-1:0] mask0_r;
  logic                       src_straight0_r;
  logic                       dst_straight0_r;
  logic           [      7:0] rop3_0_r;

  always_ff @(posedge i_clk) begin
    src0_r          <= i_src;
    dst0_r          <= i_dst;
    brush0_r        <= i_brush;
    mask0_r         <= i_mask;
    src_straight0_r <= i_src_straight;
    dst_straight0_r <= i_dst_straight;
    rop3_0_r        <= i_rop3;
  end

  // Stages 1 and 2: premultiply straight operands, ROP3 beside it
  pixel_prod_t         [LANES-1:0] src_prod1_r;
  pixel_prod_t         [LANES-1:0] dst_prod1_r;
  logic                            src_straight1_r;
  logic                            dst_straight1_r;
  itb_comp_beat_t                  rop1_r;
  itb_chan_t           [LANES-1:0] mask1_r;
  itb_comp_wide_beat_t             src2_r;
  itb_comp_wide_beat_t             dst2_r;
  itb_chan_t           [LANES-1:0] mask2_r;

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
      if (i_rop1) begin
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
  alpha_prod_pixel_t   [LANES-1:0] src_prod3_r;
  itb_comp_wide_beat_t             dst3_r;
  itb_chan_t           [LANES-1:0] mask3_r;
  itb_comp_wide_beat_t             src4_r;
  itb_comp_wide_beat_t             dst4_r;
  itb_chan_t           [LANES-1:0] mask4_r;

  always_ff @(posedge i_clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      src_prod3_r[lane] <= scale_wide(src2_r[lane], i_galpha2);
      src4_r[lane]      <= div255_wide(src_prod3_r[lane]);
    end
    dst3_r  <= dst2_r;
    mask3_r <= mask2_r;
    dst4_r  <= dst3_r;
    mask4_r <= mask3_r;
  end

  // Stages 5 and 6: mask alpha on every source channel
  alpha_prod_pixel_t   [LANES-1:0] src_prod5_r;
  itb_comp_wide_beat_t             dst5_r;
  itb_comp_wide_beat_t             src6_r;
  itb_comp_wide_beat_t             dst6_r;

  always_ff @(posedge i_clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      src_prod5_r[lane] <= scale_wide(src4_r[lane], mask4_r[lane]);
      src6_r[lane]      <= div255_wide(src_prod5_r[lane]);
    end
    dst5_r <= dst4_r;
    dst6_r <= dst5_r;
  end

  assign o_src6 = src6_r;
  assign o_dst6 = dst6_r;

`ifndef SYNTHESIS
  // The Porter-Duff factors take 1.0 minus an alpha, so no component may exceed 1.0
  logic [LANES-1:0][CHANS-1:0] in_range;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned chan = 0; chan < CHANS; chan++) begin
        in_range[lane][chan] = src6_r[lane][chan] <= COMP_WIDE_ONE &&
            dst6_r[lane][chan] <= COMP_WIDE_ONE;
      end
    end
  end

  a_wide_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid6 |-> &in_range);
`endif

endmodule
