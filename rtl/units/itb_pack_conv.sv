// Conversion FIFO of the packer, held in a 1R1W RAM. The head entry is the RAM's own read
// register: an entry is read as soon as the head is free or leaving, so a full FIFO still
// delivers one entry per clock. The writer issues against credits, so a push never meets a
// full FIFO.
module itb_pack_conv
  import itb_pkg::*;
#(
    parameter  int unsigned DEPTH   = 32,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_valid,
    output logic                         o_ready,
    input  itb_pack_conv_t               i_entry,
    output logic                         o_valid,
    input  logic                         i_ready,
    output itb_pack_conv_t               o_entry,
    output logic           [COUNT_W-1:0] o_count
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned ENTRY_W = $bits(itb_pack_conv_t);

  logic [  PTR_W-1:0] wr_ptr_r;
  logic [  PTR_W-1:0] rd_ptr_r;
  logic [COUNT_W-1:0] stored_r;
  logic               head_valid_r;
  logic               push;
  logic               pop;
  logic               read;
  logic [ENTRY_W-1:0] rdata;

  // Pointers wrap on their own
  if ((DEPTH & (DEPTH - 1)) != 0) begin : g_depth_check
    $error("conversion FIFO depth must be a power of two");
  end

  assign o_ready = stored_r != COUNT_W'(DEPTH);
  assign push    = i_valid && o_ready;
  assign pop     = head_valid_r && i_ready;
  assign read    = stored_r != '0 && (!head_valid_r || pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r     <= '0;
      rd_ptr_r     <= '0;
      stored_r     <= '0;
      head_valid_r <= 1'b0;
    end else begin
      if (push) wr_ptr_r <= wr_ptr_r + 1'b1;
      if (read) rd_ptr_r <= rd_ptr_r + 1'b1;
      stored_r <= stored_r + COUNT_W'(push) - COUNT_W'(read);
      if (read) head_valid_r <= 1'b1;
      else if (pop) head_valid_r <= 1'b0;
    end
  end

  itb_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(ENTRY_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_wen  (push),
      .i_waddr(wr_ptr_r),
      .i_wdata(i_entry),
      .i_ren  (read),
      .i_raddr(rd_ptr_r),
      .o_rdata(rdata)
  );

  assign o_valid = head_valid_r;
  assign o_entry = itb_pack_conv_t'(rdata);
  assign o_count = stored_r + COUNT_W'(head_valid_r);

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> o_ready);
  a_stored_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stored_r <= COUNT_W'(DEPTH));
  a_head_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_entry
  ));
`endif

endmodule
