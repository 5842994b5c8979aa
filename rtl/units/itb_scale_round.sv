// Last step of the area filter for a beat of accumulators: one stage multiplies each
// accumulator by the normalization factor, and the registered products are rounded and
// clamped on the way out. Results are quarter values, rounded to a quarter of a level
// when i_quarter is set and otherwise four times an 8-bit component.
module itb_scale_round
  import itb_pkg::*;
#(
    localparam int unsigned LANES    = 4,
    localparam int unsigned CHANS    = 4,
    localparam int unsigned ACC_W    = 16,
    localparam int unsigned FACTOR_W = 12
) (
    input  logic                                            i_clk,
    input  logic                                            i_load,
    input  logic                                            i_quarter,
    input  logic       [   LANES-1:0][CHANS-1:0][ACC_W-1:0] i_acc,
    input  logic       [FACTOR_W-1:0]                       i_factor,
    output itb_qargb_t [   LANES-1:0]                       o_px
);

  localparam int unsigned NORM_W = ACC_W + FACTOR_W;
  localparam int unsigned QUARTER_SHIFT = 15;
  localparam int unsigned FULL_SHIFT = 17;
  localparam int unsigned SUM_W = NORM_W + 1;
  localparam int unsigned STEPS_W = SUM_W - QUARTER_SHIFT;
  localparam int unsigned QUARTER_MAX = 1020;

  logic [LANES-1:0][CHANS-1:0][NORM_W-1:0] norm_r;
  logic                                    quarter_r;

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      quarter_r <= i_quarter;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        for (int unsigned chan = 0; chan < CHANS; chan++) begin
          norm_r[lane][chan] <= i_acc[lane][chan] * i_factor;
        end
      end
    end
  end

  // Quarter values (norm + 2**14) >> 15 up to 1020, or four times (norm + 2**16) >> 17
  // up to 255. Both come from one adder, whose sum counts quarter steps above bit 15.
  always_comb begin
    logic [SUM_W-1:0] half;
    half = quarter_r ? (SUM_W'(1) << (QUARTER_SHIFT - 1)) : (SUM_W'(1) << (FULL_SHIFT - 1));
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned chan = 0; chan < CHANS; chan++) begin
        logic [STEPS_W-1:0] steps;
        steps = STEPS_W'((SUM_W'(norm_r[lane][chan]) + half) >> QUARTER_SHIFT);
        if (quarter_r) begin
          o_px[lane][chan] = (steps > STEPS_W'(QUARTER_MAX)) ? QCHAN_W'(QUARTER_MAX) :
              steps[QCHAN_W-1:0];
        end else begin
          o_px[lane][chan] = (steps > STEPS_W'(QUARTER_MAX + 3)) ? QCHAN_W'(QUARTER_MAX) :
              {steps[QCHAN_W-1:2], 2'b00};
        end
      end
    end
  end

endmodule
