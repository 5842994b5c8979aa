// Row command queue of a source unpack. Rows are kept in a one-read one-write RAM
// and read ahead into three flop entries, so the head row always sits in a
// register and one row can leave every clock. A read is issued only while the
// flop entries have room for it and for the read still in flight.
module itb_unpack_rowq #(
    parameter type T = logic [7:0],
    parameter int unsigned DEPTH = 32
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_valid,
    output logic o_ready,
    input  T     i_data,
    output logic o_valid,
    input  logic i_ready,
    output T     o_data
);

  localparam int unsigned AHEAD = 3;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned AHEAD_W = $clog2(AHEAD + 1);
  localparam int unsigned WIDTH = $bits(T);

  logic [  PTR_W-1:0] wr_ptr_r;
  logic [  PTR_W-1:0] rd_ptr_r;
  logic [COUNT_W-1:0] stored_r;
  logic               reading_r;
  logic               push;
  logic               read;
  logic [  WIDTH-1:0] ram_rdata;
  logic [AHEAD_W-1:0] ahead_count;
  logic               ahead_room;

  assign o_ready = stored_r != COUNT_W'(DEPTH);
  assign push = i_valid && o_ready;
  assign read = (stored_r != '0) &&
      ((AHEAD_W + 1)'(ahead_count) + (AHEAD_W + 1)'(reading_r) < (AHEAD_W + 1)'(AHEAD));

  itb_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_wen  (push),
      .i_waddr(wr_ptr_r),
      .i_wdata(WIDTH'(i_data)),
      .i_ren  (read),
      .i_raddr(rd_ptr_r),
      .o_rdata(ram_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r  <= '0;
      rd_ptr_r  <= '0;
      stored_r  <= '0;
      reading_r <= 1'b0;
    end else begin
      if (push) wr_ptr_r <= wr_ptr_r + 1'b1;
      if (read) rd_ptr_r <= rd_ptr_r + 1'b1;
      stored_r  <= stored_r + COUNT_W'(push) - COUNT_W'(read);
      reading_r <= read;
    end
  end

  // Rows read ahead
  itb_fifo #(
      .T    (T),
      .DEPTH(AHEAD)
  ) u_ahead (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(reading_r),
      .o_ready(ahead_room),
      .i_data (T'(ram_rdata)),
      .o_valid(o_valid),
      .i_ready(i_ready),
      .o_data (o_data),
      .o_count(ahead_count)
  );

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH == (1 << PTR_W))
    else $error("itb_unpack_rowq: DEPTH must be a power of two");
  end

  a_ahead_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reading_r |-> ahead_room);
  a_stored_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stored_r <= COUNT_W'(DEPTH));
`endif

endmodule
