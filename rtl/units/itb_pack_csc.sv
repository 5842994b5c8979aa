// Destination color conversion of four pixels per clock. Every destination format goes
// through the same 3x3 matrix with input and output offsets: RGB formats use the identity,
// MONO8 the BT.601 luma row and YUV formats their CSCD selection. Alpha passes unchanged. The
// pipeline has a fixed latency and never stalls, so the packer issues against credits. We
// multiply the 8-bit components and subtract M * P, which comes with the matrix, once per
// row. That is exact and halves the lane multipliers.
module itb_pack_csc
  import itb_pkg::*;
(
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_valid,
    input  itb_pack_ctl_t                             i_ctl,
    // The input offsets are already in the bias
    // verilator lint_off UNUSEDSIGNAL
    input  itb_csc_mat_t                              i_mat,
    // verilator lint_on UNUSEDSIGNAL
    input  itb_pack_bias_t                            i_bias,
    input  logic           [PACK_LANES-1:0][PX_W-1:0] i_px,
    output logic                                      o_valid,
    output itb_pack_ctl_t                             o_ctl,
    output logic           [PACK_LANES-1:0][PX_W-1:0] o_px
);

  localparam int unsigned STAGES = 5;
  localparam int unsigned COMPS = 3;
  localparam int unsigned NIBBLE_W = CHAN_W / 2;
  localparam int unsigned PROD_W = CSC_COEF_W + NIBBLE_W + 1;
  localparam int unsigned SUM_W = PACK_BIAS_W;
  localparam int unsigned MAT_FRAC = PACK_MAT_FRAC_W;
  localparam int unsigned SHIFTED_W = SUM_W - MAT_FRAC;
  localparam int unsigned OUT_W = SHIFTED_W + 1;

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [SHIFTED_W-1:0] shifted_t;
  typedef logic signed [OUT_W-1:0] out_t;
  typedef logic [CHAN_W-1:0] chan_t;

  // Control and alpha pipeline
  logic          [STAGES:1]                 valid_r;
  itb_pack_ctl_t [STAGES:1]                 ctl_r;
  chan_t         [STAGES:1][PACK_LANES-1:0] alpha_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= {valid_r[STAGES-1:1], i_valid};
  end

  always_ff @(posedge i_clk) begin
    ctl_r[1] <= i_ctl;
    for (int unsigned lane = 0; lane < PACK_LANES; lane++) begin
      alpha_r[1][lane] <= i_px[lane][PX_W-1-:CHAN_W];
    end
    for (int unsigned stage = 2; stage <= STAGES; stage++) begin
      ctl_r[stage]   <= ctl_r[stage-1];
      alpha_r[stage] <= alpha_r[stage-1];
    end
  end

  // Stage 1: components; the matrix, bias and output offsets move along
  chan_t [PACK_LANES-1:0][COMPS-1:0] in1_r;
  sum_t [COMPS-1:0] bias1_r;
  logic [2:0][2:0][CSC_COEF_W-1:0] mat1_r;
  logic [STAGES-1:1][2:0][CSC_COEF_W-1:0] qoff_r;

  always_ff @(posedge i_clk) begin
    for (int unsigned lane = 0; lane < PACK_LANES; lane++) begin
      for (int unsigned comp = 0; comp < COMPS; comp++) begin
        in1_r[lane][comp] <= i_px[lane][(2-comp)*CHAN_W+:CHAN_W];
      end
    end
    bias1_r   <= i_bias;
    mat1_r    <= i_mat.m;
    qoff_r[1] <= i_mat.q;
    for (int unsigned stage = 2; stage < STAGES; stage++) qoff_r[stage] <= qoff_r[stage-1];
  end

  // Stage 2: each matrix entry times the low and the high half of its component. A
  // 16 x 8 product in one stage missed the clock, and the halves join the adder tree.
  prod_t [PACK_LANES-1:0][COMPS-1:0][COMPS-1:0] low2_r;
  prod_t [PACK_LANES-1:0][COMPS-1:0][COMPS-1:0] high2_r;
  sum_t [COMPS-1:0] bias2_r;

  always_ff @(posedge i_clk) begin
    for (int unsigned lane = 0; lane < PACK_LANES; lane++) begin
      for (int unsigned row = 0; row < COMPS; row++) begin
        for (int unsigned col = 0; col < COMPS; col++) begin
          low2_r[lane][row][col] <= prod_t'(signed'(mat1_r[row][col])) *
              prod_t'(signed'({1'b0, in1_r[lane][col][NIBBLE_W-1:0]}));
          high2_r[lane][row][col] <= prod_t'(signed'(mat1_r[row][col])) *
              prod_t'(signed'({1'b0, in1_r[lane][col][CHAN_W-1:NIBBLE_W]}));
        end
      end
    end
    bias2_r <= bias1_r;
  end

  function automatic sum_t entry(prod_t low, prod_t high);
    return sum_t'(low) + (sum_t'(high) <<< NIBBLE_W);
  endfunction

  // Stages 3 and 4: adder tree split in two, then the rounding shift
  sum_t     [PACK_LANES-1:0][COMPS-1:0] pair3_r;
  sum_t     [PACK_LANES-1:0][COMPS-1:0] single3_r;
  shifted_t [PACK_LANES-1:0][COMPS-1:0] shifted4_r;

  always_ff @(posedge i_clk) begin
    for (int unsigned lane = 0; lane < PACK_LANES; lane++) begin
      for (int unsigned row = 0; row < COMPS; row++) begin
        pair3_r[lane][row] <= entry(
            low2_r[lane][row][0], high2_r[lane][row][0]
        ) + entry(
            low2_r[lane][row][1], high2_r[lane][row][1]
        );
        single3_r[lane][row] <= entry(low2_r[lane][row][2], high2_r[lane][row][2]) + bias2_r[row];
        shifted4_r[lane][row] <= shifted_t'((pair3_r[lane][row] + single3_r[lane][row]) >>>
                                            MAT_FRAC);
      end
    end
  end

  // Stage 5: output offsets and clamp
  chan_t [PACK_LANES-1:0][COMPS-1:0] out5_r;

  always_ff @(posedge i_clk) begin
    for (int unsigned lane = 0; lane < PACK_LANES; lane++) begin
      for (int unsigned row = 0; row < COMPS; row++) begin
        out_t value;
        value = out_t'(shifted4_r[lane][row]) + out_t'(signed'(qoff_r[4][row]));
        if (value < 0) out5_r[lane][row] <= '0;
        else if (value > out_t'(255)) out5_r[lane][row] <= 8'hFF;
        else out5_r[lane][row] <= chan_t'(value);
      end
    end
  end

  assign o_valid = valid_r[STAGES];
  assign o_ctl   = ctl_r[STAGES];

  always_comb begin
    for (int unsigned lane = 0; lane < PACK_LANES; lane++) begin
      o_px[lane] = {alpha_r[STAGES][lane], out5_r[lane][0], out5_r[lane][1], out5_r[lane][2]};
    end
  end

`ifndef SYNTHESIS
  a_ctl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_ctl.n));
`endif

endmodule
