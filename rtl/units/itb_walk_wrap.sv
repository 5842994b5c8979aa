// Remainder of a non-negative index by a rect size, for REPEAT wrapping.
// A restoring division keeps only the remainder: each stage shifts in one
// dividend bit and takes the divisor off when it fits, so the result leaves
// DIVIDEND_W cycles later with one subtract per stage.
module itb_walk_wrap #(
    parameter int unsigned DIVIDEND_W = 20,
    parameter int unsigned DIVISOR_W  = 14
) (
    input logic i_clk,

    input  logic [DIVIDEND_W-1:0] i_dividend,
    input  logic [ DIVISOR_W-1:0] i_divisor,
    output logic [ DIVISOR_W-1:0] o_remainder
);

  // The last stage's shifted bits and divisor are not read
  // verilator lint_off UNUSEDSIGNAL
  logic [DIVIDEND_W-1:0][DIVIDEND_W-1:0] bits_r;
  logic [DIVIDEND_W-1:0][ DIVISOR_W-1:0] divisor_r;
  // verilator lint_on UNUSEDSIGNAL
  logic [DIVIDEND_W-1:0][ DIVISOR_W-1:0] rem_r;

  for (genvar stage = 0; stage < DIVIDEND_W; stage++) begin : g_stage
    logic [DIVIDEND_W-1:0] bits_in;
    logic [ DIVISOR_W-1:0] divisor_in;
    logic [ DIVISOR_W-1:0] rem_in;
    logic [   DIVISOR_W:0] trial;

    if (stage == 0) begin : g_first
      assign bits_in    = i_dividend;
      assign divisor_in = i_divisor;
      assign rem_in     = '0;
    end else begin : g_next
      assign bits_in    = bits_r[stage-1];
      assign divisor_in = divisor_r[stage-1];
      assign rem_in     = rem_r[stage-1];
    end

    assign trial = {rem_in, bits_in[DIVIDEND_W-1]};

    always_ff @(posedge i_clk) begin
      bits_r[stage] <= bits_in << 1;
      divisor_r[stage] <= divisor_in;
      rem_r[stage]     <= (trial >= {1'b0, divisor_in}) ?
          DIVISOR_W'(trial - {1'b0, divisor_in}) : DIVISOR_W'(trial);
    end
  end

  assign o_remainder = rem_r[DIVIDEND_W-1];

endmodule
