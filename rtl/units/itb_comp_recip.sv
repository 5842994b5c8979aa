// Straight-output stages of the compositor. The colors of a straight destination are divided by
// the rounded alpha as a multiply with a reciprocal from a constant table, rounded inside the
// multiply and saturated. Premultiplied results and the alpha channel pass through unchanged.
module itb_comp_recip
  import itb_pkg::*;
(
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  logic           i_valid10,
    input  itb_comp_beat_t i_sum10,
    input  logic           i_straight12,
    output itb_comp_beat_t o_px12
);

  localparam int unsigned LANES = COMP_LANES;
  localparam int unsigned CHANS = COMP_CHANS;
  localparam int unsigned ALPHA = COMP_ALPHA;
  localparam int unsigned RECIP_W = 24;
  localparam int unsigned RECIP_PROD_W = CHAN_W + RECIP_W;
  localparam int unsigned RECIP_SHIFT = 16;
  localparam int unsigned QUOTIENT_W = RECIP_PROD_W - RECIP_SHIFT;
  localparam int unsigned RECIP_BANKS = 4;
  localparam int unsigned RECIP_BANK_DEPTH = 64;
  localparam logic [CHAN_W-1:0] OPAQUE = 8'hFF;
  localparam logic [RECIP_PROD_W-1:0] RECIP_ROUND = 1 << (RECIP_SHIFT - 1);
  localparam int unsigned RECIP_ONE = 255 * 65536;

  typedef logic [RECIP_W-1:0] recip_t;
  typedef logic [RECIP_BANKS-1:0][RECIP_BANK_DEPTH-1:0][RECIP_W-1:0] recip_table_t;

  // Reciprocals computed at elaboration. Four 64-entry banks keep every ROM under the flow's
  // 4,096-bit limit for memories that are not macros.
  function automatic recip_table_t make_recip();
    recip_table_t table_value;
    table_value[0][0] = '0;
    for (int unsigned alpha = 1; alpha < 256; alpha++) begin
      table_value[alpha/RECIP_BANK_DEPTH][alpha%RECIP_BANK_DEPTH] =
          RECIP_W'((RECIP_ONE + alpha / 2) / alpha);
    end
    return table_value;
  endfunction

  localparam recip_table_t RECIP = make_recip();

  function automatic recip_t recip_lookup(itb_chan_t alpha);
    recip_t [RECIP_BANKS-1:0] bank_value;
    for (int unsigned bank = 0; bank < RECIP_BANKS; bank++) begin
      bank_value[bank] = RECIP[bank][alpha[5:0]];
    end
    return bank_value[alpha[7:6]];
  endfunction

  // Stages 11 and 12: reciprocal of the alpha, then the rounded product
  itb_comp_beat_t                                          sum11_r;
  recip_t         [LANES-1:0]                              recip11_r;
  itb_comp_beat_t                                          sum12_r;
  logic           [LANES-1:0][CHANS-1:0][RECIP_PROD_W-1:0] recip_prod12_r;

  always_ff @(posedge i_clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      recip11_r[lane] <= recip_lookup(i_sum10[lane][ALPHA]);
      for (int unsigned chan = 0; chan < CHANS; chan++) begin
        recip_prod12_r[lane][chan] <=
            RECIP_PROD_W'(sum11_r[lane][chan]) * RECIP_PROD_W'(recip11_r[lane]) + RECIP_ROUND;
      end
    end
    sum11_r <= i_sum10;
    sum12_r <= sum11_r;
  end

  // Quotient with saturation, zero for a transparent pixel
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned chan = 0; chan < CHANS; chan++) begin
        logic [QUOTIENT_W-1:0] quotient;
        quotient = QUOTIENT_W'(recip_prod12_r[lane][chan] >> RECIP_SHIFT);
        if (!i_straight12 || chan == ALPHA) begin
          o_px12[lane][chan] = sum12_r[lane][chan];
        end else if (sum12_r[lane][ALPHA] == '0) begin
          o_px12[lane][chan] = '0;
        end else if (quotient > QUOTIENT_W'(OPAQUE)) begin
          o_px12[lane][chan] = OPAQUE;
        end else begin
          o_px12[lane][chan] = quotient[CHAN_W-1:0];
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Every looked-up reciprocal times its alpha lands within half an alpha of 255 * 2**16
  logic [LANES-1:0] recip_close;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      longint unsigned product;
      longint unsigned half;
      product = longint'(recip11_r[lane]) * longint'(sum11_r[lane][ALPHA]);
      half = longint'(sum11_r[lane][ALPHA]) >> 1;
      recip_close[lane] = sum11_r[lane][ALPHA] == '0 ||
          (product + half >= longint'(RECIP_ONE) && product <= longint'(RECIP_ONE) + half);
    end
  end

  a_recip_close :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid10 |=> &recip_close);
`endif

endmodule
