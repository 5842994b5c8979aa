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

endpackage
