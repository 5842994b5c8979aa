// Products and sums of the source color conversion for a group of lanes. The matrix and
// the shared constant, rounding less M * P, come from the caller, which runs two of these
// side by side so that each half of the eight lanes can be built as a unit of its own.
module itb_unpack_csc_lanes
  import itb_pkg::*;
#(
    parameter  int unsigned LANES  = 4,
    localparam int unsigned COEF_W = 16,
    localparam int unsigned COMPS  = 3,
    localparam int unsigned SUM_W  = 2 * COEF_W + 3
) (
    input  logic                                     i_clk,
    input  logic                                     i_en,
    // Stage 1 registers of the caller
    input  logic [      8:0][COEF_W-1:0]             i_m,
    input  logic [LANES-1:0][ COMPS-1:0][CHAN_W-1:0] i_in,
    // Stage 3 constant, one per output component
    input  logic [COMPS-1:0][ SUM_W-1:0]             i_bias,
    // Stage 4 sums
    output logic [LANES-1:0][ COMPS-1:0][ SUM_W-1:0] o_sum
);

  localparam int unsigned PROD_W = COEF_W + CHAN_W + 1;

  // Stage 2: products, row i of the matrix on (Y, U, V)
  logic [LANES-1:0][COMPS-1:0][COMPS-1:0][PROD_W-1:0] prod2_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        for (int unsigned row = 0; row < COMPS; row++) begin
          for (int unsigned col = 0; col < COMPS; col++) begin
            prod2_r[lane][row][col] <= $signed(i_m[3*row+col]) * $signed({1'b0, i_in[lane][col]});
          end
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
          part3_r[lane][row] <= SUM_W'($signed(
              prod2_r[lane][row][0]
          )) + SUM_W'($signed(
              prod2_r[lane][row][1]
          )) + SUM_W'($signed(
              prod2_r[lane][row][2]
          ));
          o_sum[lane][row] <= part3_r[lane][row] + i_bias[row];
        end
      end
    end
  end

endmodule
