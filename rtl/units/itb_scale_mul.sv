// Multiplier bank of one scaler axis, shared by its area and polyphase engines. Only one of
// them has work in flight at a time, so each product is a signed weight or coefficient times
// an unsigned sample (an 8-bit component or a quarter value), registered one clock after its
// operands.
module itb_scale_mul
  import itb_pkg::*;
#(
    parameter  int unsigned N        = 32,
    parameter  int unsigned COEF_W   = 12,
    parameter  int unsigned SAMPLE_W = QCHAN_W,
    localparam int unsigned PROD_W   = COEF_W + SAMPLE_W
) (
    input  logic                       i_clk,
    input  logic [N-1:0][  COEF_W-1:0] i_coef,
    input  logic [N-1:0][SAMPLE_W-1:0] i_sample,
    output logic [N-1:0][  PROD_W-1:0] o_prod
);

  always_ff @(posedge i_clk) begin
    for (int unsigned slot = 0; slot < N; slot++) begin
      o_prod[slot] <= PROD_W'($signed(i_coef[slot]) * $signed({1'b0, i_sample[slot]}));
    end
  end

endmodule
