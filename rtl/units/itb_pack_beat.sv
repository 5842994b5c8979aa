// Beat assembly of one destination plane. The bytes of each entry are placed at their offset
// inside a two-beat window starting at the row's first byte address, and a beat leaves once it
// is full or its row ends. An entry that spills past a row's last beat leaves the spill as one
// more beat in the next cycle. Markers pass as single beats.
module itb_pack_beat
  import itb_pkg::*;
#(
    parameter logic PLANE = 1'b0
) (
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  logic            i_valid,
    output logic            o_ready,
    input  itb_pack_bytes_t i_entry,
    output logic            o_valid,
    input  logic            i_ready,
    output itb_pack_beat_t  o_beat,
    output logic            o_idle
);

  localparam int unsigned POS_W = $clog2(BEAT_BYTES);
  localparam int unsigned END_W = POS_W + 1;
  localparam int unsigned ACC_BYTES = 2 * BEAT_BYTES;
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  logic                               queue_ready;
  logic                               queue_push;
  itb_pack_beat_t                     queue_in;
  logic                               pend_r;
  itb_pack_beat_t                     pend_beat_r;
  logic           [     2*BEAT_W-1:0] acc_data_r;
  logic           [    ACC_BYTES-1:0] acc_strb_r;
  itb_addr_t                          acc_addr_r;
  logic           [        POS_W-1:0] pos_r;
  logic           [     2*BEAT_W-1:0] placed_data;
  logic           [    ACC_BYTES-1:0] placed_strb;
  logic           [     2*BEAT_W-1:0] merged_data;
  logic           [    ACC_BYTES-1:0] merged_strb;
  logic           [        POS_W-1:0] start_pos;
  itb_addr_t                          start_addr;
  logic           [          END_W:0] end_pos;
  logic                               marker;
  logic                               take;
  logic           [QUEUE_COUNT_W-1:0] queue_count;

  assign marker = i_entry.eoj || i_entry.fence;
  assign o_ready = queue_ready && !pend_r;
  assign take = i_valid && o_ready;
  assign start_pos = i_entry.row_start ? i_entry.addr[POS_W-1:0] : pos_r;
  assign start_addr = i_entry.row_start ? {i_entry.addr[ADDR_W-1:POS_W], POS_W'(0)} : acc_addr_r;
  assign end_pos = (END_W + 1)'(start_pos) + (END_W + 1)'(i_entry.bytes);

  always_comb begin
    placed_data = (2 * BEAT_W)'(i_entry.data) << {start_pos, 3'b000};
    placed_strb = ACC_BYTES'(i_entry.strb) << start_pos;
    merged_data = placed_data | (i_entry.row_start ? '0 : acc_data_r);
    merged_strb = placed_strb | (i_entry.row_start ? '0 : acc_strb_r);
  end

  always_comb begin
    queue_push = 1'b0;
    queue_in = '0;
    queue_in.plane = PLANE;
    if (pend_r) begin
      queue_push = 1'b1;
      queue_in   = pend_beat_r;
    end else if (i_valid && marker) begin
      queue_push     = 1'b1;
      queue_in.eoj   = i_entry.eoj;
      queue_in.fence = i_entry.fence;
      queue_in.meta  = i_entry.meta;
      queue_in.addr  = i_entry.addr;
    end else if (i_valid && (i_entry.eol || end_pos >= (END_W + 1)'(BEAT_BYTES))) begin
      queue_push        = 1'b1;
      queue_in.row_last = i_entry.eol && end_pos <= (END_W + 1)'(BEAT_BYTES);
      queue_in.meta     = i_entry.meta;
      queue_in.addr     = start_addr;
      queue_in.data     = merged_data[BEAT_W-1:0];
      queue_in.strb     = merged_strb[BEAT_BYTES-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r     <= 1'b0;
      acc_strb_r <= '0;
      pos_r      <= '0;
    end else if (pend_r) begin
      if (queue_ready) pend_r <= 1'b0;
    end else if (take && !marker) begin
      if (i_entry.eol) begin
        pend_r     <= end_pos > (END_W + 1)'(BEAT_BYTES);
        acc_strb_r <= '0;
        pos_r      <= '0;
      end else if (end_pos >= (END_W + 1)'(BEAT_BYTES)) begin
        acc_strb_r <= merged_strb >> BEAT_BYTES;
        pos_r      <= POS_W'(end_pos - (END_W + 1)'(BEAT_BYTES));
      end else begin
        acc_strb_r <= merged_strb;
        pos_r      <= POS_W'(end_pos);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take && !marker) begin
      if (end_pos >= (END_W + 1)'(BEAT_BYTES)) begin
        acc_data_r <= merged_data >> BEAT_W;
        acc_addr_r <= start_addr + ADDR_W'(BEAT_BYTES);
      end else begin
        acc_data_r <= merged_data;
        acc_addr_r <= start_addr;
      end
      pend_beat_r.eoj      <= 1'b0;
      pend_beat_r.fence    <= 1'b0;
      pend_beat_r.plane    <= PLANE;
      pend_beat_r.row_last <= 1'b1;
      pend_beat_r.meta     <= i_entry.meta;
      pend_beat_r.addr     <= start_addr + ADDR_W'(BEAT_BYTES);
      pend_beat_r.data     <= merged_data[2*BEAT_W-1:BEAT_W];
      pend_beat_r.strb     <= merged_strb[ACC_BYTES-1:BEAT_BYTES];
    end
  end

  itb_fifo #(
      .T    (itb_pack_beat_t),
      .DEPTH(QUEUE_DEPTH)
  ) u_beat_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(queue_push && queue_ready),
      .o_ready(queue_ready),
      .i_data (queue_in),
      .o_valid(o_valid),
      .i_ready(i_ready),
      .o_data (o_beat),
      .o_count(queue_count)
  );

  // Nothing held: the row in assembly is closed and every beat has left
  logic row_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) row_open_r <= 1'b0;
    else if (take && !marker) row_open_r <= !i_entry.eol;
  end

  assign o_idle = !row_open_r && !pend_r && queue_count == '0;

`ifndef SYNTHESIS
  a_tile_starts_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take && i_entry.tile_start |-> !row_open_r && acc_strb_r == '0 && !pend_r);
  a_row_starts_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take && !marker |-> i_entry.row_start == !row_open_r);
  a_marker_between_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take && marker |-> !row_open_r);
  a_entry_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_entry.bytes <= ($clog2(
      PACK_BYTES
  ) + 1)'(PACK_BYTES) && (i_entry.strb >> i_entry.bytes) == '0);
`endif

endmodule
