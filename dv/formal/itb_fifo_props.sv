// Ordering, loss and duplication checks of itb_fifo by two marked symbols
module itb_fifo_props #(
    parameter int unsigned DEPTH = 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    input logic i_ready,
    input logic i_mark
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  // Every write carries OTHER except the first marked one (A) and the second (B).
  // Because the FIFO never looks at its data, two symbols cover every pair of entries.
  typedef logic [1:0] symbol_t;
  localparam symbol_t SYM_OTHER = 2'd0;
  localparam symbol_t SYM_A = 2'd1;
  localparam symbol_t SYM_B = 2'd2;

  logic               fifo_ready;
  logic               fifo_valid;
  symbol_t            fifo_in;
  symbol_t            fifo_out;
  logic [COUNT_W-1:0] fifo_count;
  logic               push;
  logic               pop;

  itb_fifo #(
      .T    (symbol_t),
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

  assign push = i_valid && fifo_ready;
  assign pop  = fifo_valid && i_ready;

  // Reference count
  logic [COUNT_W-1:0] model_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) model_count_r <= '0;
    else model_count_r <= model_count_r + COUNT_W'(push) - COUNT_W'(pop);
  end

  // Symbol tracking
  logic               a_sent_r;
  logic               a_in_r;
  logic               a_out_r;
  logic [COUNT_W-1:0] a_ahead_r;
  logic               b_sent_r;
  logic               b_in_r;
  logic               b_out_r;
  logic [COUNT_W-1:0] b_ahead_r;
  logic               push_a;
  logic               push_b;
  logic               a_due;
  logic               b_due;

  assign push_a  = push && i_mark && !a_sent_r;
  assign push_b  = push && i_mark && a_sent_r && !b_sent_r;
  assign fifo_in = push_a ? SYM_A : push_b ? SYM_B : SYM_OTHER;
  assign a_due   = a_in_r && (a_ahead_r == '0);
  assign b_due   = b_in_r && (b_ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_sent_r  <= 1'b0;
      a_in_r    <= 1'b0;
      a_out_r   <= 1'b0;
      a_ahead_r <= '0;
      b_sent_r  <= 1'b0;
      b_in_r    <= 1'b0;
      b_out_r   <= 1'b0;
      b_ahead_r <= '0;
    end else begin
      if (push_a) begin
        a_sent_r  <= 1'b1;
        a_in_r    <= 1'b1;
        a_ahead_r <= model_count_r - COUNT_W'(pop);
      end else if (pop && a_in_r) begin
        if (a_due) begin
          a_in_r  <= 1'b0;
          a_out_r <= 1'b1;
        end else begin
          a_ahead_r <= a_ahead_r - 1'b1;
        end
      end

      if (push_b) begin
        b_sent_r  <= 1'b1;
        b_in_r    <= 1'b1;
        b_ahead_r <= model_count_r - COUNT_W'(pop);
      end else if (pop && b_in_r) begin
        if (b_due) begin
          b_in_r  <= 1'b0;
          b_out_r <= 1'b1;
        end else begin
          b_ahead_r <= b_ahead_r - 1'b1;
        end
      end
    end
  end

`ifdef FORMAL
  // Reset in the first cycle
  logic init_r;

  initial init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  always_comb begin
    if (i_rst_n) begin
      assert (fifo_count <= COUNT_W'(DEPTH));
      assert (fifo_count == model_count_r);
      assert (fifo_valid == (model_count_r != '0));
      assert (fifo_ready == (model_count_r != COUNT_W'(DEPTH)));
      if (pop && a_due) assert (fifo_out == SYM_A);
      if (pop && !a_due) assert (fifo_out != SYM_A);
      if (pop && b_due) assert (fifo_out == SYM_B);
      if (pop && !b_due) assert (fifo_out != SYM_B);
      assert (!b_out_r || a_out_r);
      if (a_in_r) assert (a_ahead_r < model_count_r);
      if (b_in_r) assert (b_ahead_r < model_count_r);
    end
  end
`endif

`ifdef VERILATOR
  // Concurrent copies
  // verilator lint_off CMPCONST
  p_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_count <= COUNT_W'(DEPTH));
  // verilator lint_on CMPCONST
  p_count_model :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_count == model_count_r);
  p_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !fifo_valid |-> model_count_r == '0);
  p_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_valid |-> model_count_r != '0);
  p_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !fifo_ready |-> model_count_r == COUNT_W'(DEPTH));
  p_not_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fifo_ready |-> model_count_r != COUNT_W'(DEPTH));
  p_a_in_turn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop && a_due |-> fifo_out == SYM_A);
  p_a_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop && !a_due |-> fifo_out != SYM_A);
  p_b_in_turn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop && b_due |-> fifo_out == SYM_B);
  p_b_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop && !b_due |-> fifo_out != SYM_B);
  p_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_out_r |-> a_out_r);
  p_a_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) a_in_r |-> a_ahead_r < model_count_r);
  p_b_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_in_r |-> b_ahead_r < model_count_r);
  p_a_leaves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) a_due && i_ready |=> a_out_r);
`endif

endmodule
