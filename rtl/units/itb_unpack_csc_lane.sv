// One lane of the source color conversion, from the caller's stage 1 pixel and matrix to
// the clamped pixel. The caller forms the shared constant (rounding less M * P) and delays
// the output offsets and the pass-through pixel. Each lane keeps its own copy of the
// matrix, so the caller's m1_r drives eight flops per bit rather than eight lanes'
// multipliers.
module itb_unpack_csc_lane
  import itb_pkg::*;
#(
    localparam int unsigned COEF_W = 16,
    localparam int unsigned COMPS = 3,
    localparam int unsigned SUM_W = 2 * COEF_W + 6,
    localparam int unsigned EIGHTH_W = CHAN_W + UV_FRAC_W
) (
    input  logic                                 i_clk,
    input  logic                                 i_en,
    // Stage 1 registers of the caller
    input  logic      [       8:0][  COEF_W-1:0] i_m,
    input  logic      [CHAN_W-1:0]               i_luma,
    input  logic      [       1:0][EIGHTH_W-1:0] i_chroma,
    // Stage 4 constant, one per output component
    input  logic      [ COMPS-1:0][   SUM_W-1:0] i_bias,
    // Stage 5 output offsets, conversion flag and pixel
    input  logic      [ COMPS-1:0][  COEF_W-1:0] i_q,
    input  logic                                 i_yuv,
    input  itb_argb_t                            i_pass,
    // Stage 6 converted pixel
    output itb_argb_t                            o_px,
    output itb_qoff_t                            o_qoff
);

  localparam int unsigned LUMA_PROD_W = COEF_W + CHAN_W + 1;
  localparam int unsigned PROD_W = COEF_W + EIGHTH_W + 1;
  localparam int unsigned SUM_FRAC_W = 13 + UV_FRAC_W;
  localparam int unsigned OUT_W = SUM_W - SUM_FRAC_W + 1;

  // Quarter value less four times the output, before the clamps, from the top three
  // fraction bits of the rounded sum. The quarter rounds at 1/8 and the output at 1/2,
  // so the two differ by at most two quarters.
  function automatic logic [QOFF_W-1:0] quarter_offset(logic [2:0] top);
    case (top)
      3'd0: return -3'sd2;
      3'd1, 3'd2: return -3'sd1;
      3'd5, 3'd6: return 3'sd1;
      3'd7: return 3'sd2;
      default: return 3'sd0;
    endcase
  endfunction

  // Stage 2: lane copy
  logic [8:0][COEF_W-1:0] m2_r;
  logic [CHAN_W-1:0] luma2_r;
  logic [1:0][EIGHTH_W-1:0] chroma2_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      m2_r      <= i_m;
      luma2_r   <= i_luma;
      chroma2_r <= i_chroma;
    end
  end

  // Stage 3: products, row i of the matrix on (Y, U, V). The luma product is the
  // narrow one and is lined up with the chroma fraction afterwards.
  logic [COMPS-1:0][LUMA_PROD_W-1:0] luma3_r;
  logic [COMPS-1:0][1:0][PROD_W-1:0] chroma3_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int unsigned row = 0; row < COMPS; row++) begin
        luma3_r[row] <= $signed(m2_r[3*row]) * $signed({1'b0, luma2_r});
        chroma3_r[row][1] <= $signed(m2_r[3*row+1]) * $signed({1'b0, chroma2_r[1]});
        chroma3_r[row][0] <= $signed(m2_r[3*row+2]) * $signed({1'b0, chroma2_r[0]});
      end
    end
  end

  // Stages 4 and 5: lane sums, then the constant
  logic [COMPS-1:0][SUM_W-1:0] part4_r;
  logic [COMPS-1:0][SUM_W-1:0] sum5_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int unsigned row = 0; row < COMPS; row++) begin
        part4_r[row] <= (SUM_W'($signed(
            luma3_r[row]
        )) <<< UV_FRAC_W) + SUM_W'($signed(
            chroma3_r[row][1]
        )) + SUM_W'($signed(
            chroma3_r[row][0]
        ));
        sum5_r[row] <= part4_r[row] + i_bias[row];
      end
    end
  end

  // Stage 6: output offset and clamp
  itb_argb_t result;
  itb_qoff_t result_qoff;

  always_comb begin
    result = i_pass;
    result_qoff = '0;
    for (int unsigned row = 0; row < COMPS; row++) begin
      logic signed [ OUT_W-1:0] value;
      logic signed [QOFF_W-1:0] offset;
      value  = OUT_W'($signed(sum5_r[row]) >>> SUM_FRAC_W) + OUT_W'($signed(i_q[row]));
      offset = quarter_offset(sum5_r[row][SUM_FRAC_W-1-:3]);
      if (value == 0 && offset < 0) offset = '0;
      if (value == 255 && offset > 0) offset = '0;
      if (value < 0 || value > 255) offset = '0;
      if (i_yuv) begin
        result[CHAN_W*(2-row)+:CHAN_W] = (value < 0) ? '0 : (value > 255) ? 8'hFF : value[CHAN_W-1:0];
        result_qoff[2-row] = offset;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      o_px   <= result;
      o_qoff <= result_qoff;
    end
  end

endmodule
