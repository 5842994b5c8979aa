// Last step of the area filter for a beat of accumulators: one stage multiplies each
// accumulator by the normalization factor, and the registered products are rounded and
// clamped to 8 bits on the way out.
module itb_scale_round
  import itb_pkg::*;
#(
    localparam int unsigned LANES    = 4,
    localparam int unsigned CHANS    = 4,
    localparam int unsigned ACC_W    = 16,
    localparam int unsigned FACTOR_W = 12
) (
    input  logic                                      i_clk,
    input  logic                                      i_load,
    input  logic [   LANES-1:0][CHANS-1:0][ACC_W-1:0] i_acc,
    input  logic [FACTOR_W-1:0]                       i_factor,
    output logic [   LANES-1:0][ PX_W-1:0]            o_px
);

  localparam int unsigned NORM_W = ACC_W + FACTOR_W;
  localparam int unsigned OUT_SHIFT = 17;

  logic [LANES-1:0][CHANS-1:0][NORM_W-1:0] norm_r;

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        for (int unsigned chan = 0; chan < CHANS; chan++) begin
          norm_r[lane][chan] <= i_acc[lane][chan] * i_factor;
        end
      end
    end
  end

  // (norm + 2**16) >> 17, at most 255
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned chan = 0; chan < CHANS; chan++) begin
        logic [NORM_W:0] rounded;
        rounded = ((NORM_W + 1)'(norm_r[lane][chan]) + ((NORM_W + 1)'(1'b1) << (OUT_SHIFT - 1))) >>
            OUT_SHIFT;
        o_px[lane][chan*CHAN_W+:CHAN_W] = (rounded > (NORM_W + 1)'(8'hFF)) ? 8'hFF :
            rounded[CHAN_W-1:0];
      end
    end
  end

endmodule
