// Ordering, loss and duplication checks of itb_fifo, or of itb_head_fifo with HEAD set
module itb_fifo_props #(
    parameter int unsigned DEPTH = 2,
    parameter bit HEAD = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    input logic i_ready,
    input logic i_mark
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic               fifo_ready;
  logic               fifo_valid;
  logic [        1:0] fifo_in;
  logic [        1:0] fifo_out;
  logic [COUNT_W-1:0] fifo_count;
  logic               push;
  logic               pop;

  assign push = i_valid && fifo_ready;
  assign pop  = fifo_valid && i_ready;

  // itb_head_fifo takes a push only with room, so its offer is gated here
  if (HEAD) begin : g_head
    itb_head_fifo #(
        .T    (logic [1:0]),
        .DEPTH(DEPTH)
    ) u_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(push),
        .o_ready(fifo_ready),
        .i_data (fifo_in),
        .o_valid(fifo_valid),
        .i_ready(i_ready),
        .o_data (fifo_out),
        .o_count(fifo_count)
    );
  end else begin : g_plain
    itb_fifo #(
        .T    (logic [1:0]),
        .DEPTH(DEPTH)
    ) u_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_valid),
        .o_ready(fifo_ready),
        .i_data (fifo_in),
        .o_valid(fifo_valid),
        .i_ready(i_ready),
        .o_data (fifo_out),
        .o_count(fifo_count)
    );
  end

  itb_order_check #(
      .CAPACITY(DEPTH)
  ) u_check (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (push),
      .i_pop      (pop),
      .i_mark     (i_mark),
      .o_symbol   (fifo_in),
      .i_out      (fifo_out),
      .i_out_valid(fifo_valid),
      .i_in_ready (fifo_ready)
  );

  // Count output against the reference count
  logic [COUNT_W-1:0] model_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) model_count_r <= '0;
    else model_count_r <= model_count_r + COUNT_W'(push) - COUNT_W'(pop);
  end

`ifdef FORMAL
  // Reset in the first cycle
  logic init_r;

  initial init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
    if (i_rst_n) assert (fifo_count == model_count_r);
  end
`endif

`ifdef VERILATOR
  p_count_model :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_count == model_count_r);
`endif

endmodule
