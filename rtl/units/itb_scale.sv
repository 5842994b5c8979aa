// Scaler of one source pipe: the horizontal pass first, then the vertical pass, each
// with its own copy of the tile command so the two can work on different tiles.
module itb_scale
  import itb_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    // Tile commands
    input  logic       i_cmd_valid,
    output logic       o_cmd_ready,
    input  itb_sccmd_t i_cmd,
    // Unpacked pixels
    input  logic       i_px_valid,
    output logic       o_px_ready,
    input  itb_px8_t   i_px,
    // Scaled pixels
    output logic       o_px_valid,
    input  logic       i_px_ready,
    output itb_px4_t   o_px
);

  localparam int unsigned CMD_DEPTH = 2;

  // Command copies
  logic       h_cmd_in_ready;
  logic       v_cmd_in_ready;
  logic       cmd_push;
  logic       h_cmd_valid;
  logic       h_cmd_ready;
  itb_sccmd_t h_cmd;
  logic       v_cmd_valid;
  logic       v_cmd_ready;
  itb_sccmd_t v_cmd;

  assign o_cmd_ready = h_cmd_in_ready && v_cmd_in_ready;
  assign cmd_push    = i_cmd_valid && o_cmd_ready;

  // Occupancy is not needed; the ready output is enough.
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(CMD_DEPTH + 1)-1:0] h_cmd_count;
  // verilator lint_on UNUSEDSIGNAL

  itb_fifo #(
      .T    (itb_sccmd_t),
      .DEPTH(CMD_DEPTH)
  ) u_h_cmd_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(cmd_push),
      .o_ready(h_cmd_in_ready),
      .i_data (i_cmd),
      .o_valid(h_cmd_valid),
      .i_ready(h_cmd_ready),
      .o_data (h_cmd),
      .o_count(h_cmd_count)
  );

  // Occupancy is not needed; the ready output is enough.
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(CMD_DEPTH + 1)-1:0] v_cmd_count;
  // verilator lint_on UNUSEDSIGNAL

  itb_fifo #(
      .T    (itb_sccmd_t),
      .DEPTH(CMD_DEPTH)
  ) u_v_cmd_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(cmd_push),
      .o_ready(v_cmd_in_ready),
      .i_data (i_cmd),
      .o_valid(v_cmd_valid),
      .i_ready(v_cmd_ready),
      .o_data (v_cmd),
      .o_count(v_cmd_count)
  );

  // Horizontal then vertical
  logic     h_px_valid;
  logic     h_px_ready;
  itb_px4_t h_px;

  itb_scale_h u_h (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_cmd_valid(h_cmd_valid),
      .o_cmd_ready(h_cmd_ready),
      .i_cmd      (h_cmd),
      .i_px_valid (i_px_valid),
      .o_px_ready (o_px_ready),
      .i_px       (i_px),
      .o_px_valid (h_px_valid),
      .i_px_ready (h_px_ready),
      .o_px       (h_px)
  );

  itb_scale_v u_v (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_cmd_valid(v_cmd_valid),
      .o_cmd_ready(v_cmd_ready),
      .i_cmd      (v_cmd),
      .i_px_valid (h_px_valid),
      .o_px_ready (h_px_ready),
      .i_px       (h_px),
      .o_px_valid (o_px_valid),
      .i_px_ready (i_px_ready),
      .o_px       (o_px)
  );

`ifndef SYNTHESIS
  a_cmd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid && !o_cmd_ready |=> i_cmd_valid && $stable(
      i_cmd
  ));
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_px_valid && !i_px_ready |=> o_px_valid && $stable(
      o_px
  ));
  a_area_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid |-> !i_cmd.h.poly && !i_cmd.v.poly);
  a_bypass_in_equals_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid && i_cmd.h_bypass |-> i_cmd.in_w == i_cmd.out_w);
`endif

endmodule
