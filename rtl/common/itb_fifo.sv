// Synchronous FIFO in flops with registered output
module itb_fifo #(
    parameter type T = logic [7:0],
    parameter int unsigned DEPTH = 2,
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

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  T   [    DEPTH-1:0] mem_r;
  logic [  PTR_W-1:0] rd_ptr_r;
  logic [  PTR_W-1:0] wr_ptr_r;
  logic [COUNT_W-1:0] count_r;
  logic               push;
  logic               pop;

  assign o_ready = (count_r != COUNT_W'(DEPTH));
  assign o_valid = (count_r != '0);
  assign o_data  = mem_r[rd_ptr_r];
  assign o_count = count_r;
  assign push    = i_valid && o_ready;
  assign pop     = o_valid && i_ready;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Pointers and count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (push) wr_ptr_r <= next_ptr(wr_ptr_r);
      if (pop) rd_ptr_r <= next_ptr(rd_ptr_r);
      count_r <= count_r + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // Storage is data only and needs no reset
  always_ff @(posedge i_clk) begin
    if (push) mem_r[wr_ptr_r] <= i_data;
  end

`ifndef SYNTHESIS
  // Constant when DEPTH + 1 is a power of two
  // verilator lint_off CMPCONST
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH));
  // verilator lint_on CMPCONST
  a_valid_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));
`endif

endmodule
