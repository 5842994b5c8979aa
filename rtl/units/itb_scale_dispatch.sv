// Engine select of one scaler pass. A tile goes to the area or the polyphase engine of the
// axis, and the pass moves to the other engine only once the engine it leaves is idle, so
// output beats stay in tile order. Input beats follow the selected engine while tiles with
// input outstanding are counted, and the output of the selected engine is passed on.
module itb_scale_dispatch
  import itb_pkg::*;
#(
    parameter bit          VERTICAL   = 1'b0,
    parameter int unsigned CMD_DEPTH  = 2,
    parameter int unsigned SEL_COPIES = 8,
    parameter type         OUT_T      = itb_px4_t
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // Tile commands of the pass
    input  logic                        i_cmd_valid,
    output logic                        o_cmd_ready,
    input  itb_sccmd_t                  i_cmd,
    input  logic                        i_cmd_have,
    output logic                        o_cmd_poly,
    output logic                        o_area_cmd_valid,
    input  logic                        i_area_cmd_ready,
    output logic                        o_poly_cmd_valid,
    input  logic                        i_poly_cmd_ready,
    input  logic                        i_area_idle,
    input  logic                        i_poly_idle,
    // Input beats
    input  logic                        i_px_valid,
    input  logic                        i_px_eot,
    output logic                        o_px_ready,
    output logic                        o_area_px_valid,
    input  logic                        i_area_px_ready,
    output logic                        o_poly_px_valid,
    input  logic                        i_poly_px_ready,
    // Engine outputs
    input  logic                        i_area_out_valid,
    input  OUT_T                        i_area_out,
    output logic                        o_area_out_ready,
    input  logic                        i_poly_out_valid,
    input  OUT_T                        i_poly_out,
    output logic                        o_poly_out_ready,
    // Pass output
    output logic                        o_px_valid,
    input  logic                        i_px_ready,
    output OUT_T                        o_px,
    // Polyphase engine selected, one copy per group of multiplexer loads
    output logic       [SEL_COPIES-1:0] o_poly_sel
);

  localparam int unsigned TILES_W = $clog2(CMD_DEPTH + 2) + 1;
  localparam int unsigned OUT_W = $bits(OUT_T);

  logic                  axis_poly;
  logic [    STEP_W-1:0] axis_step;
  logic                  bypass;
  logic                  poly;
  logic                  sel_r;
  logic [SEL_COPIES-1:0] sel_copy_r;
  logic                  switch_ok;
  logic                  take_cmd;
  logic [   TILES_W-1:0] in_tiles_r;
  logic                  in_open;
  logic                  in_take;

  assign axis_poly = VERTICAL ? i_cmd.v.poly : i_cmd.h.poly;
  assign axis_step = VERTICAL ? i_cmd.v.step : i_cmd.h.step;
  assign bypass = VERTICAL ? i_cmd.v_bypass : i_cmd.h_bypass;
  assign poly = axis_poly && !bypass;

  // Command
  assign switch_ok = (poly == sel_r) || (poly ? i_area_idle : i_poly_idle);
  assign o_area_cmd_valid = i_cmd_valid && !poly && switch_ok;
  assign o_poly_cmd_valid = i_cmd_valid && poly && switch_ok && i_cmd_have;
  assign take_cmd         = (o_area_cmd_valid && i_area_cmd_ready) ||
      (o_poly_cmd_valid && i_poly_cmd_ready);
  assign o_cmd_ready = take_cmd;
  assign o_cmd_poly = poly;

  // Input beats
  assign in_open = in_tiles_r != '0;
  assign o_area_px_valid = i_px_valid && in_open && !sel_r;
  assign o_poly_px_valid = i_px_valid && in_open && sel_r;
  assign o_px_ready = in_open && (sel_r ? i_poly_px_ready : i_area_px_ready);
  assign in_take = i_px_valid && o_px_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sel_r      <= 1'b0;
      in_tiles_r <= '0;
    end else begin
      if (take_cmd) sel_r <= poly;
      in_tiles_r <= in_tiles_r + TILES_W'(take_cmd) - TILES_W'(in_take && i_px_eot);
    end
  end

  // Select copies. The pass output and the multiplier and buffer operands behind the
  // dispatch are several hundred multiplexers, which one flop reaches only through a deep
  // buffer tree. Each copy loads from its neighbour while no command is taken, because
  // copies that hold their own value have the same inputs and synthesis merges them.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sel_copy_r <= '0;
    end else begin
      for (int unsigned copy = 0; copy < SEL_COPIES; copy++) begin
        sel_copy_r[copy] <= take_cmd ? poly : sel_copy_r[(copy+1)%SEL_COPIES];
      end
    end
  end

  // Output
  logic [OUT_W-1:0] area_bits;
  logic [OUT_W-1:0] poly_bits;
  logic [OUT_W-1:0] out_bits;

  assign area_bits = i_area_out;
  assign poly_bits = i_poly_out;

  always_comb begin
    for (int unsigned bit_index = 0; bit_index < OUT_W; bit_index++) begin
      out_bits[bit_index] = sel_copy_r[bit_index%SEL_COPIES] ? poly_bits[bit_index] :
          area_bits[bit_index];
    end
  end

  assign o_area_out_ready = i_px_ready && !sel_r;
  assign o_poly_out_ready = i_px_ready && sel_r;
  assign o_px_valid       = sel_r ? i_poly_out_valid : i_area_out_valid;
  assign o_px             = OUT_T'(out_bits);
  assign o_poly_sel       = sel_copy_r;

`ifndef SYNTHESIS
  a_sel_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sel_copy_r == {SEL_COPIES{sel_r}});
  a_area_cmd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_area_cmd_valid && !i_area_cmd_ready |=> o_area_cmd_valid && $stable(
      i_cmd
  ));
  a_poly_cmd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_poly_cmd_valid && !i_poly_cmd_ready |=> o_poly_cmd_valid && $stable(
      i_cmd
  ));
  a_poly_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_poly_cmd_valid |-> axis_step <= STEP_W'(2 << FRAC_W));
  a_input_routed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_px_valid && !in_open |-> !o_px_ready);
  a_one_engine_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_area_out_valid && i_poly_out_valid));
  // The walker lets a pipe hold up to four tiles while short slices are in
  // flight, and the tile ahead of them may still be ending its input here.
  a_tile_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_tiles_r <= TILES_W'(CMD_DEPTH + 3));
`endif

endmodule
