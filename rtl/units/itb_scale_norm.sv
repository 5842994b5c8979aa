// Per-tile scale of the area filter. The step's octave sets a downscale shift and an
// upscale gain, and the inverse step is rounded to a 12-bit normalization factor with
// 10 fraction bits on that scale. Outputs hold from one load to the next.
module itb_scale_norm
  import itb_pkg::*;
#(
    localparam int unsigned DOWN_W   = 3,
    localparam int unsigned GAIN_W   = 2,
    localparam int unsigned FACTOR_W = 12
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_load,
    input  logic [  STEP_W-1:0] i_step,
    input  logic [   INV_W-1:0] i_inv,
    output logic [  DOWN_W-1:0] o_down,
    output logic [  GAIN_W-1:0] o_gain,
    output logic [FACTOR_W-1:0] o_factor
);

  localparam int unsigned WIDE_W = INV_W + 5;
  localparam int unsigned FACTOR_FRAC_W = 10;

  // Octave of the step, from its leading one between 2**20 and 2**28
  logic [DOWN_W-1:0] down;
  logic [GAIN_W-1:0] gain;

  always_comb begin
    down = '0;
    gain = '0;
    if (i_step[FRAC_W+4]) down = 3'd4;
    else if (i_step[FRAC_W+3]) down = 3'd3;
    else if (i_step[FRAC_W+2]) down = 3'd2;
    else if (i_step[FRAC_W+1]) down = 3'd1;
    else if (i_step[FRAC_W] || i_step[FRAC_W-1]) down = 3'd0;
    else if (i_step[FRAC_W-2]) gain = 2'd1;
    else if (i_step[FRAC_W-3]) gain = 2'd2;
    else gain = 2'd3;
  end

  // Factor: (v * 2**d + 2**(13 + g)) >> (14 + g), at most 4095
  logic [  WIDE_W-1:0] scaled;
  logic [  WIDE_W-1:0] halves;
  logic [  WIDE_W-1:0] rounded;
  logic [FACTOR_W-1:0] factor;

  always_comb begin
    scaled  = WIDE_W'(i_inv) << down;
    halves  = scaled >> (FRAC_W - FACTOR_FRAC_W - 1 + 32'(gain));
    rounded = (halves + 1'b1) >> 1;
    factor  = (rounded > WIDE_W'({FACTOR_W{1'b1}})) ? '1 : rounded[FACTOR_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_down   <= '0;
      o_gain   <= '0;
      o_factor <= '0;
    end else if (i_load) begin
      o_down   <= down;
      o_gain   <= gain;
      o_factor <= factor;
    end
  end

`ifndef SYNTHESIS
`endif

endmodule
