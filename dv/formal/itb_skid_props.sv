// Ordering, loss and duplication checks of itb_skid as a two-entry buffer
module itb_skid_props (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    input logic i_ready,
    input logic i_mark
);

  logic       skid_ready;
  logic       skid_valid;
  logic [1:0] skid_in;
  logic [1:0] skid_out;
  logic       push;
  logic       pop;

  assign push = i_valid && skid_ready;
  assign pop  = skid_valid && i_ready;

  itb_skid #(
      .T(logic [1:0])
  ) u_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .o_ready(skid_ready),
      .i_data (skid_in),
      .o_valid(skid_valid),
      .i_ready(i_ready),
      .o_data (skid_out)
  );

  itb_order_check #(
      .CAPACITY(2)
  ) u_check (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (push),
      .i_pop      (pop),
      .i_mark     (i_mark),
      .o_symbol   (skid_in),
      .i_out      (skid_out),
      .i_out_valid(skid_valid),
      .i_in_ready (skid_ready)
  );

`ifdef FORMAL
  // Reset in the first cycle
  logic init_r;

  initial init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end
`endif

endmodule
