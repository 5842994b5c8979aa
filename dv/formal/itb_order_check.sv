// Two-symbol scoreboard of an in-order buffer
module itb_order_check #(
    parameter int unsigned CAPACITY = 2,
    localparam int unsigned COUNT_W = $clog2(CAPACITY + 1)
) (
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_push,
    input  logic       i_pop,
    input  logic       i_mark,
    output logic [1:0] o_symbol,
    input  logic [1:0] i_out,
    input  logic       i_out_valid,
    input  logic       i_in_ready
);

  // Every write carries OTHER except the first marked one (A) and the second (B).
  // A buffer that never looks at its data is covered for every pair of entries.
  localparam logic [1:0] SYM_OTHER = 2'd0;
  localparam logic [1:0] SYM_A = 2'd1;
  localparam logic [1:0] SYM_B = 2'd2;

  // Reference count
  logic [COUNT_W-1:0] model_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) model_count_r <= '0;
    else model_count_r <= model_count_r + COUNT_W'(i_push) - COUNT_W'(i_pop);
  end

  // Symbol positions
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

  assign push_a   = i_push && i_mark && !a_sent_r;
  assign push_b   = i_push && i_mark && a_sent_r && !b_sent_r;
  assign o_symbol = push_a ? SYM_A : push_b ? SYM_B : SYM_OTHER;
  assign a_due    = a_in_r && (a_ahead_r == '0);
  assign b_due    = b_in_r && (b_ahead_r == '0);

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
        a_ahead_r <= model_count_r - COUNT_W'(i_pop);
      end else if (i_pop && a_in_r) begin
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
        b_ahead_r <= model_count_r - COUNT_W'(i_pop);
      end else if (i_pop && b_in_r) begin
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
  always_comb begin
    if (i_rst_n) begin
      assert (model_count_r <= COUNT_W'(CAPACITY));
      assert (i_out_valid == (model_count_r != '0));
      assert (i_in_ready == (model_count_r != COUNT_W'(CAPACITY)));
      if (i_pop && a_due) assert (i_out == SYM_A);
      if (i_pop && !a_due) assert (i_out != SYM_A);
      if (i_pop && b_due) assert (i_out == SYM_B);
      if (i_pop && !b_due) assert (i_out != SYM_B);
      assert (!b_out_r || a_out_r);
      if (a_in_r) assert (a_ahead_r < model_count_r);
      if (b_in_r) assert (b_ahead_r < model_count_r);
    end
  end
`endif

`ifdef VERILATOR
  // verilator lint_off CMPCONST
  p_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) model_count_r <= COUNT_W'(CAPACITY));
  // verilator lint_on CMPCONST
  p_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_out_valid |-> model_count_r == '0);
  p_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_out_valid |-> model_count_r != '0);
  p_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_in_ready |-> model_count_r == COUNT_W'(CAPACITY));
  p_not_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_in_ready |-> model_count_r != COUNT_W'(CAPACITY));
  p_a_in_turn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop && a_due |-> i_out == SYM_A);
  p_a_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop && !a_due |-> i_out != SYM_A);
  p_b_in_turn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop && b_due |-> i_out == SYM_B);
  p_b_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop && !b_due |-> i_out != SYM_B);
  p_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_out_r |-> a_out_r);
  p_a_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) a_in_r |-> a_ahead_r < model_count_r);
  p_b_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_in_r |-> b_ahead_r < model_count_r);
  p_a_leaves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) a_due && i_pop |=> a_out_r);
`endif

endmodule
