// Polyphase filter arithmetic for a few output pixels at a time. The samples are quarter
// values, the taps and coefficients go to the multiplier bank of the axis, and the products
// come back one clock later to a tree with one adder level per stage. The last level drops
// the fraction and clamps, to quarter values (0..1020) for a group flagged quarter and to
// 8-bit components otherwise, which leave as four times the component. The sideband of
// every output group travels alongside.
module itb_scale_fir
  import itb_pkg::*;
#(
    parameter  int unsigned OUTS   = 2,
    parameter  int unsigned TAPS   = 8,
    parameter  int unsigned TAP_W  = 10,
    parameter  int unsigned PROD_W = TAP_W + QCHAN_W,
    parameter  type         INFO_T = logic,
    localparam int unsigned MULS   = OUTS * 4 * TAPS
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic                                          i_valid,
    input  INFO_T                                         i_info,
    input  logic                                          i_quarter,
    input  itb_qargb_t [OUTS-1:0][   TAPS-1:0]            i_px,
    input  logic       [OUTS-1:0][   TAPS-1:0][TAP_W-1:0] i_coef,
    // Multiplier bank
    output logic       [MULS-1:0][  TAP_W-1:0]            o_mul_coef,
    output logic       [MULS-1:0][QCHAN_W-1:0]            o_mul_sample,
    input  logic       [MULS-1:0][ PROD_W-1:0]            i_mul_prod,
    // Filtered pixels
    output logic                                          o_valid,
    output INFO_T                                         o_info,
    output itb_qargb_t [OUTS-1:0]                         o_px
);

  localparam int unsigned CHANS = 4;
  localparam int unsigned LEVELS = $clog2(TAPS);
  localparam int unsigned SUM_W = TAP_W + QCHAN_W + LEVELS;
  localparam int unsigned TAP_FRAC_W = 8;
  localparam int unsigned WHOLE_W = SUM_W - TAP_FRAC_W;
  localparam logic signed [SUM_W-1:0] ROUND_QUARTER = SUM_W'(1 << (TAP_FRAC_W - 1));
  localparam logic signed [SUM_W-1:0] ROUND_WHOLE = SUM_W'(1 << (TAP_FRAC_W + 1));
  localparam logic signed [WHOLE_W-1:0] QUARTER_MAX = WHOLE_W'(1020);

  typedef logic signed [OUTS-1:0][CHANS-1:0][TAPS-1:0][SUM_W-1:0] terms_t;

  // Stage 0 is the product register of the bank, stage k holds the sums of level k
  logic   [LEVELS-1:0] valid_r;
  INFO_T               info_r    [    LEVELS];
  logic   [LEVELS-1:0] quarter_r;
  terms_t              prod;
  terms_t              term_r    [1:LEVELS-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      o_valid <= 1'b0;
    end else begin
      valid_r <= {valid_r[LEVELS-2:0], i_valid};
      o_valid <= valid_r[LEVELS-1];
    end
  end

  // Products, slot (out * 4 + chan) * TAPS + tap
  always_comb begin
    prod = '0;
    for (int unsigned out = 0; out < OUTS; out++) begin
      for (int unsigned chan = 0; chan < CHANS; chan++) begin
        for (int unsigned tap = 0; tap < TAPS; tap++) begin
          o_mul_coef[(out*CHANS+chan)*TAPS+tap] = i_coef[out][tap];
          o_mul_sample[(out*CHANS+chan)*TAPS+tap] = i_px[out][tap][chan];
          prod[out][chan][tap] = SUM_W'($signed(i_mul_prod[(out*CHANS+chan)*TAPS+tap]));
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      info_r[0]    <= i_info;
      quarter_r[0] <= i_quarter;
    end
  end

  // Adder levels, the rounding half of the output unit added in the first
  for (genvar level = 1; level < LEVELS; level++) begin : g_level
    terms_t below;

    if (level == 1) begin : g_first
      assign below = prod;
    end else begin : g_next
      assign below = term_r[level-1];
    end

    always_ff @(posedge i_clk) begin
      if (valid_r[level-1]) begin
        info_r[level] <= info_r[level-1];
        quarter_r[level] <= quarter_r[level-1];
        term_r[level] <= '0;
        for (int unsigned out = 0; out < OUTS; out++) begin
          for (int unsigned chan = 0; chan < CHANS; chan++) begin
            for (int unsigned part = 0; part < (TAPS >> level); part++) begin
              term_r[level][out][chan][part] <= below[out][chan][2*part] +
                  below[out][chan][2*part+1] +
                  ((level == 1 && part == 0) ?
                  (quarter_r[0] ? ROUND_QUARTER : ROUND_WHOLE) : '0);
            end
          end
        end
      end
    end
  end

  // Last level, scale and clamp. A component leaves as a quarter value with its two
  // fraction bits cleared.
  always_ff @(posedge i_clk) begin
    if (valid_r[LEVELS-1]) begin
      o_info <= info_r[LEVELS-1];
      for (int unsigned out = 0; out < OUTS; out++) begin
        for (int unsigned chan = 0; chan < CHANS; chan++) begin
          logic signed [  SUM_W-1:0] sum;
          logic signed [WHOLE_W-1:0] quarter;
          logic signed [WHOLE_W-3:0] whole;
          sum     = term_r[LEVELS-1][out][chan][0] + term_r[LEVELS-1][out][chan][1];
          quarter = WHOLE_W'(sum >>> TAP_FRAC_W);
          whole   = (WHOLE_W - 2)'(quarter >>> 2);
          if (quarter_r[LEVELS-1]) begin
            if (quarter < 0) o_px[out][chan] <= '0;
            else if (quarter > QUARTER_MAX) o_px[out][chan] <= QCHAN_W'(QUARTER_MAX);
            else o_px[out][chan] <= quarter[QCHAN_W-1:0];
          end else begin
            if (whole < 0) o_px[out][chan] <= '0;
            else if (whole > 255) o_px[out][chan] <= {8'hFF, 2'b00};
            else o_px[out][chan] <= {whole[CHAN_W-1:0], 2'b00};
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  if (TAPS != (1 << LEVELS) || LEVELS < 2) begin : g_bad_taps
    $error("itb_scale_fir takes a power of two of at least four taps");
  end
`endif

endmodule
