// Area filter widths and fragment arithmetic of the scaler
package itb_scale_pkg;
  import itb_pkg::*;

  localparam int unsigned FRAG_W = FRAC_W + 1;
  localparam int unsigned WEIGHT_FRAC_W = 10;
  localparam int unsigned WGT_W = WEIGHT_FRAC_W + 1;
  localparam int unsigned ACC_W = 16;
  localparam int unsigned ACC_FRAC_W = 7;
  localparam int unsigned PART_W = ACC_W;
  localparam int unsigned DOWN_W = 3;
  localparam int unsigned GAIN_W = 2;
  localparam int unsigned FACTOR_W = 12;
  localparam int unsigned FRAG_PROD_W = CHAN_W + WGT_W;

  // Only unscaled sources run in slices, so every row with a vertical pass is a tile side
  // of at most TILE_DIM. The extra chroma column of a subsampled destination stays inside
  // it, because such tiles are 16 + 1 wide on the grid and a serialized tile takes the
  // column only where the clip box cuts it below its side.
  localparam int unsigned V_ROW_MAX_W = TILE_DIM;

  // Weight of a fragment, ((frag << g) + 2**13) >> 14. A whole pixel under a gain
  // overflows, but no output uses it because upscaled outputs never span a pixel.
  function automatic logic [WGT_W-1:0] frag_weight(logic [FRAG_W-1:0] frag, logic [GAIN_W-1:0] g);
    logic [FRAG_W+2:0] shifted;
    shifted = (FRAG_W + 3)'(frag) << g;
    return shifted[FRAC_W-WEIGHT_FRAC_W+:WGT_W] + WGT_W'(shifted[FRAC_W-WEIGHT_FRAC_W-1]);
  endfunction

  // Part of a fragment from the product p * w, (p * w) >> (3 + d)
  function automatic logic [PART_W-1:0] frag_part(logic [FRAG_PROD_W-1:0] product,
                                                  logic [DOWN_W-1:0] d);
    return PART_W'(product >> (WEIGHT_FRAC_W - ACC_FRAC_W + 32'(d)));
  endfunction

  // Quarter values of a pixel, four times each component plus its offset
  function automatic itb_qargb_t to_quarter(itb_argb_t px, itb_qoff_t qoff);
    itb_qargb_t quarter;
    for (int unsigned chan = 0; chan < 4; chan++) begin
      quarter[chan] = {px[chan*CHAN_W+:CHAN_W], 2'b00} + QCHAN_W'($signed(qoff[chan]));
    end
    return quarter;
  endfunction

  // Quarter values of a pixel that has no offsets
  function automatic itb_qargb_t times_four(itb_argb_t px);
    itb_qargb_t quarter;
    for (int unsigned chan = 0; chan < 4; chan++) quarter[chan] = {px[chan*CHAN_W+:CHAN_W], 2'b00};
    return quarter;
  endfunction

  // Components of quarter values that are four times a component
  function automatic itb_argb_t from_quarter(itb_qargb_t quarter);
    itb_argb_t px;
    for (int unsigned chan = 0; chan < 4; chan++)
    px[chan*CHAN_W+:CHAN_W] = quarter[chan][QCHAN_W-1:2];
    return px;
  endfunction

endpackage
