// YUV to RGB conversion of eight pixels per clock. Every selection, NONE and the presets
// included, is a 3x3 s2.13 matrix with input and output offsets, so one datapath of six
// stages serves them all, and pixels of other formats ride along unchanged. We multiply the
// components and subtract M * P once per group, which is exact and keeps the lane
// multipliers narrow. This module keeps the matrix choice, M * P and the delays beside
// eight itb_unpack_csc_lane blocks, which hold the products, the sums and the clamp.
module itb_unpack_csc
  import itb_pkg::*;
#(
    localparam int unsigned LANES = 8
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_en,
    // Custom blocks of both banks
    input  itb_cscm_t   [      1:0] i_custom,
    // Decoded pixels
    input  logic                    i_valid,
    input  itb_argb_t   [LANES-1:0] i_px,
    input  itb_uvfrac_t [LANES-1:0] i_uv_frac,
    input  logic        [      3:0] i_n,
    input  logic                    i_eol,
    input  logic                    i_yuv,
    input  itb_fmt_e                i_fmt,
    input  itb_csc_e                i_csc,
    input  logic                    i_bank,
    // Converted pixels
    output logic                    o_valid,
    output itb_argb_t   [LANES-1:0] o_px,
    output itb_qoff_t   [LANES-1:0] o_qoff,
    output logic        [      3:0] o_n,
    output logic                    o_eol,
    output itb_fmt_e                o_fmt
);

  localparam int unsigned STAGES = 6;
  localparam int unsigned COEF_W = 16;
  localparam int unsigned HALF_W = COEF_W / 2;
  localparam int unsigned HALF_PROD_W = COEF_W + HALF_W + 1;
  localparam int unsigned HALF_SUM_W = HALF_PROD_W + 2;
  localparam int unsigned SUM_W = COEF_W + COEF_W + 6;
  localparam int unsigned SUM_FRAC_W = 13 + UV_FRAC_W;
  localparam int unsigned COMPS = 3;
  localparam int unsigned EIGHTH_W = CHAN_W + UV_FRAC_W;
  localparam logic signed [SUM_W-1:0] ROUND = SUM_W'(1 << (SUM_FRAC_W - 1));

  typedef logic [1:0][EIGHTH_W-1:0] chroma_t;

  // Conversion of one selection: the presets of the table, NONE as a permutation
  function automatic itb_cscm_t preset(itb_csc_e csc, itb_cscm_t loaded);
    itb_cscm_t matrix;
    matrix.q = '0;
    matrix.p = {16'sd128, 16'sd128, 16'sd0};
    case (csc)
      CSC_BT601_FULL:
      matrix.m = {
        16'sd0,
        16'sd14516,
        16'sd8192,
        -16'sd5850,
        -16'sd2819,
        16'sd8192,
        16'sd11485,
        16'sd0,
        16'sd8192
      };
      CSC_BT601_LIMIT:
      matrix.m = {
        16'sd0,
        16'sd16525,
        16'sd9539,
        -16'sd6660,
        -16'sd3209,
        16'sd9539,
        16'sd13075,
        16'sd0,
        16'sd9539
      };
      CSC_BT709_FULL:
      matrix.m = {
        16'sd0,
        16'sd15201,
        16'sd8192,
        -16'sd3835,
        -16'sd1535,
        16'sd8192,
        16'sd12901,
        16'sd0,
        16'sd8192
      };
      CSC_BT709_LIMIT:
      matrix.m = {
        16'sd0,
        16'sd17305,
        16'sd9539,
        -16'sd4366,
        -16'sd1747,
        16'sd9539,
        16'sd14686,
        16'sd0,
        16'sd9539
      };
      CSC_BT2020_FULL:
      matrix.m = {
        16'sd0,
        16'sd15412,
        16'sd8192,
        -16'sd4681,
        -16'sd1348,
        16'sd8192,
        16'sd12080,
        16'sd0,
        16'sd8192
      };
      CSC_BT2020_LIMIT:
      matrix.m = {
        16'sd0,
        16'sd17545,
        16'sd9539,
        -16'sd5328,
        -16'sd1535,
        16'sd9539,
        16'sd13752,
        16'sd0,
        16'sd9539
      };
      default: begin
        matrix.m = {
          16'sd0, 16'sd8192, 16'sd0, 16'sd0, 16'sd0, 16'sd8192, 16'sd8192, 16'sd0, 16'sd0
        };
        matrix.p = '0;
      end
    endcase
    if (csc == CSC_BT601_LIMIT || csc == CSC_BT709_LIMIT || csc == CSC_BT2020_LIMIT) begin
      matrix.p[0] = 16'sd16;
    end
    if (csc == CSC_CUSTOM) matrix = loaded;
    return matrix;
  endfunction

  // Stage control, shared by all six stages
  logic      [STAGES-1:0]            valid_r;
  logic      [STAGES-1:0][      3:0] n_r;
  logic      [STAGES-1:0]            eol_r;
  logic      [STAGES-1:0]            yuv_r;
  itb_fmt_e  [STAGES-1:0]            fmt_r;
  itb_argb_t [STAGES-1:0][LANES-1:0] pass_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (i_en) begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      n_r    <= {n_r[STAGES-2:0], i_n};
      eol_r  <= {eol_r[STAGES-2:0], i_eol};
      yuv_r  <= {yuv_r[STAGES-2:0], i_yuv};
      fmt_r  <= {fmt_r[STAGES-2:0], i_fmt};
      pass_r <= {pass_r[STAGES-2:0], i_px};
    end
  end

  // Stage 1: matrix choice
  itb_cscm_t                           matrix_in;
  logic signed [      8:0][COEF_W-1:0] m1_r;
  logic signed [      2:0][COEF_W-1:0] p1_r;
  logic signed [      2:0][COEF_W-1:0] q1_r;
  logic        [LANES-1:0][CHAN_W-1:0] luma1_r;
  chroma_t     [LANES-1:0]             chroma1_r;

  assign matrix_in = preset(i_csc, i_custom[i_bank]);

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      m1_r <= matrix_in.m;
      p1_r <= matrix_in.p;
      q1_r <= matrix_in.q;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        luma1_r[lane] <= i_px[lane][2*CHAN_W+:CHAN_W];
        for (int unsigned comp = 0; comp < 2; comp++) begin
          chroma1_r[lane][comp] <= {i_px[lane][CHAN_W*comp+:CHAN_W], i_uv_frac[lane][comp]};
        end
      end
    end
  end

  // Stage 2: M * P in halves of P, shared by the lanes. A 16 x 16 product from m1_r did not
  // fit the clock, so the low and the high byte of P take a product each, and the halves
  // meet again in stage 4.
  logic [COMPS-1:0][ COMPS-1:0][HALF_PROD_W-1:0] bias_low2_r;
  logic [COMPS-1:0][ COMPS-1:0][HALF_PROD_W-1:0] bias_high2_r;
  logic [COMPS-1:0][COEF_W-1:0]                  q_r          [4];

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int unsigned row = 0; row < COMPS; row++) begin
        for (int unsigned col = 0; col < COMPS; col++) begin
          bias_low2_r[row][col] <= $signed(
              m1_r[3*row+col]
          ) * $signed(
              {1'b0, p1_r[col][HALF_W-1:0]}
          );
          bias_high2_r[row][col] <= $signed(m1_r[3*row+col]) * $signed(p1_r[col][COEF_W-1:HALF_W]);
        end
      end
      q_r[0] <= q1_r;
      q_r[1] <= q_r[0];
      q_r[2] <= q_r[1];
      q_r[3] <= q_r[2];
    end
  end

  // Stage 3: row sums of each half
  logic [COMPS-1:0][HALF_SUM_W-1:0] bias_low3_r;
  logic [COMPS-1:0][HALF_SUM_W-1:0] bias_high3_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int unsigned row = 0; row < COMPS; row++) begin
        bias_low3_r[row] <= HALF_SUM_W'($signed(
            bias_low2_r[row][0]
        )) + HALF_SUM_W'($signed(
            bias_low2_r[row][1]
        )) + HALF_SUM_W'($signed(
            bias_low2_r[row][2]
        ));
        bias_high3_r[row] <= HALF_SUM_W'($signed(
            bias_high2_r[row][0]
        )) + HALF_SUM_W'($signed(
            bias_high2_r[row][1]
        )) + HALF_SUM_W'($signed(
            bias_high2_r[row][2]
        ));
      end
    end
  end

  // Stage 4: the rounding constant less M * P, on the scale of the chroma fraction
  logic [COMPS-1:0][SUM_W-1:0] bias4_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int unsigned row = 0; row < COMPS; row++) begin
        bias4_r[row] <= ROUND - (SUM_W'($signed(bias_high3_r[row])) <<< (HALF_W + UV_FRAC_W)) -
            (SUM_W'($signed(bias_low3_r[row])) <<< UV_FRAC_W);
      end
    end
  end

  // Stages 2 to 6 of the lanes
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    itb_unpack_csc_lane u_lane (
        .i_clk   (i_clk),
        .i_en    (i_en),
        .i_m     (m1_r),
        .i_luma  (luma1_r[lane]),
        .i_chroma(chroma1_r[lane]),
        .i_bias  (bias4_r),
        .i_q     (q_r[3]),
        .i_yuv   (yuv_r[STAGES-2]),
        .i_pass  (pass_r[STAGES-2][lane]),
        .o_px    (o_px[lane]),
        .o_qoff  (o_qoff[lane])
    );
  end

  always_comb begin
    o_valid = valid_r[STAGES-1];
    o_n     = n_r[STAGES-1];
    o_eol   = eol_r[STAGES-1];
    o_fmt   = fmt_r[STAGES-1];
  end

`ifndef SYNTHESIS
  a_group_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> o_n != '0 && o_n <= 4'(LANES));
`endif

endmodule
