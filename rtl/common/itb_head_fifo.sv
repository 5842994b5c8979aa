// FIFO whose oldest entry sits in a head register, refilled from an itb_fifo of DEPTH - 1
// entries behind it, so valid and data leave from flops and the read pointer stays off the
// output path. A push goes straight into the head when nothing waits behind it, so the queue
// adds no clock over a plain FIFO. Every push must find room, and a caller that cannot
// promise it gates its push with o_ready.
module itb_head_fifo #(
    parameter type T = logic [7:0],
    parameter int unsigned DEPTH = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_valid,
    output logic               o_ready,
    input  T                   i_data,
    output logic               o_valid,
    input  logic               i_ready,
    output T                   o_data,
    output logic [COUNT_W-1:0] o_count
);

  localparam int unsigned BEHIND = DEPTH - 1;
  localparam int unsigned BEHIND_W = $clog2(BEHIND + 1);

  if (DEPTH < 2) begin : g_depth_check
    $error("itb_head_fifo needs a DEPTH of at least 2");
  end

  logic                head_valid_r;
  T                    head_r;
  logic                head_free;
  logic                behind_ready;
  logic                behind_valid;
  logic                behind_push;
  logic                behind_pop;
  T                    behind_head;
  logic [BEHIND_W-1:0] behind_count;

  // Queue behind the head
  assign head_free   = !head_valid_r || i_ready;
  assign behind_pop  = head_free && behind_valid;
  assign behind_push = i_valid && (behind_valid || !head_free);

  itb_fifo #(
      .T    (T),
      .DEPTH(BEHIND)
  ) u_behind (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(behind_push),
      .o_ready(behind_ready),
      .i_data (i_data),
      .o_valid(behind_valid),
      .i_ready(behind_pop),
      .o_data (behind_head),
      .o_count(behind_count)
  );

  // Head
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) head_valid_r <= 1'b0;
    else if (head_free) head_valid_r <= behind_valid || i_valid;
  end

  always_ff @(posedge i_clk) begin
    if (head_free && (behind_valid || i_valid)) head_r <= behind_valid ? behind_head : i_data;
  end

  // The head is full whenever an entry waits behind it, so the queue as a whole has room
  // exactly when the part behind the head has.
  assign o_ready = behind_ready;
  assign o_valid = head_valid_r;
  assign o_data  = head_r;
  assign o_count = COUNT_W'(behind_count) + COUNT_W'(head_valid_r);

`ifndef SYNTHESIS
  logic [COUNT_W-1:0] count_r;

  // Reference count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) count_r <= '0;
    else count_r <= count_r + COUNT_W'(i_valid) - COUNT_W'(o_valid && i_ready);
  end

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> o_ready);
  a_behind_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) behind_push |-> behind_ready);
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) behind_pop |-> behind_valid);
  // Constant when DEPTH + 1 is a power of two
  // verilator lint_off CMPCONST
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_count <= COUNT_W'(DEPTH));
  // verilator lint_on CMPCONST
  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_count == count_r);
  a_head_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) behind_valid |-> head_valid_r);
  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_free && behind_valid |=> o_data == $past(
      behind_head
  ));
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));
`endif

endmodule
