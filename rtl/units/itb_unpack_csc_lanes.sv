// Products and sums of the source color conversion for a group of lanes. The matrix and
// the shared constant, rounding less M * P, come from the caller, which runs two of these
// side by side so that each half of the eight lanes can be built as a unit of its own.
module itb_unpack_csc_lanes
  import itb_pkg::*;
#(
    parameter int unsigned LANES = 4,
    localparam int unsigned COEF_W = 16,
    localparam int unsigned COMPS = 3,
    localparam int unsigned SUM_W = 2 * COEF_W + 6,
    localparam int unsigned EIGHTH_W = CHAN_W + UV_FRAC_W
) (
    input  logic                                       i_clk,
    input  logic                                       i_en,
    // Stage 1 registers of the caller
    input  logic [      8:0][COEF_W-1:0]               i_m,
    input  logic [LANES-1:0][CHAN_W-1:0]               i_luma,
    input  logic [LANES-1:0][       1:0][EIGHTH_W-1:0] i_chroma,
    // Stage 3 constant, one per output component
    input  logic [COMPS-1:0][ SUM_W-1:0]               i_bias,
    // Stage 4 sums
    output logic [LANES-1:0][ COMPS-1:0][   SUM_W-1:0] o_sum
);

  localparam int unsigned LUMA_PROD_W = COEF_W + CHAN_W + 1;
  localparam int unsigned PROD_W = COEF_W + EIGHTH_W + 1;

  // Stage 2: products, row i of the matrix on (Y, U, V). The luma product is the
  // narrow one and is lined up with the chroma fraction afterwards.
  logic [LANES-1:0][COMPS-1:0][LUMA_PROD_W-1:0] luma2_r;
  logic [LANES-1:0][COMPS-1:0][1:0][PROD_W-1:0] chroma2_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        for (int unsigned row = 0; row < COMPS; row++) begin
          luma2_r[lane][row] <= $signed(i_m[3*row]) * $signed({1'b0, i_luma[lane]});
          chroma2_r[lane][row][1] <= $signed(i_m[3*row+1]) * $signed({1'b0, i_chroma[lane][1]});
          chroma2_r[lane][row][0] <= $signed(i_m[3*row+2]) * $signed({1'b0, i_chroma[lane][0]});
        end
      end
    end
  end

  // Stages 3 and 4: lane sums, then the constant
  logic [LANES-1:0][COMPS-1:0][SUM_W-1:0] part3_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        for (int unsigned row = 0; row < COMPS; row++) begin
          part3_r[lane][row] <= (SUM_W'($signed(
              luma2_r[lane][row]
          )) <<< UV_FRAC_W) + SUM_W'($signed(
              chroma2_r[lane][row][1]
          )) + SUM_W'($signed(
              chroma2_r[lane][row][0]
          ));
          o_sum[lane][row] <= part3_r[lane][row] + i_bias[row];
        end
      end
    end
  end

endmodule
