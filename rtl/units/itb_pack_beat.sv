// Beat assembly of one destination plane. The bytes of each entry are placed at their offset
// inside a two-beat window starting at the row's first byte address, and a beat leaves once it
// is full or its row ends. A row's last entry can complete two beats, which enter the beat
// queue together, so an entry is taken every clock. Markers pass as single beats.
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
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  logic                               take;
  logic                               marker;
  logic           [       BEAT_W-1:0] acc_data_r;
  logic           [   BEAT_BYTES-1:0] acc_strb_r;
  itb_addr_t                          acc_addr_r;
  logic           [        POS_W-1:0] pos_r;
  logic           [     2*BEAT_W-1:0] placed_data;
  logic           [    ACC_BYTES-1:0] placed_strb;
  logic           [     2*BEAT_W-1:0] merged_data;
  logic           [    ACC_BYTES-1:0] merged_strb;
  logic           [        POS_W-1:0] start_pos;
  itb_addr_t                          start_addr;
  logic           [          END_W:0] end_pos;
  logic                               beat_full;
  logic                               push_low;
  logic                               push_high;
  itb_pack_beat_t                     low_beat;
  itb_pack_beat_t                     high_beat;
  itb_pack_beat_t [  QUEUE_DEPTH-1:0] queue_r;
  logic           [  QUEUE_PTR_W-1:0] wr_ptr_r;
  logic           [  QUEUE_PTR_W-1:0] rd_ptr_r;
  logic           [QUEUE_COUNT_W-1:0] count_r;
  logic                               pop;

  // Room for the two beats a row end can complete
  assign o_ready = count_r <= QUEUE_COUNT_W'(QUEUE_DEPTH - 2);
  assign take = i_valid && o_ready;
  assign marker = i_entry.eoj || i_entry.fence;
  assign start_pos = i_entry.row_start ? i_entry.addr[POS_W-1:0] : pos_r;
  assign start_addr = i_entry.row_start ? {i_entry.addr[ADDR_W-1:POS_W], POS_W'(0)} : acc_addr_r;
  assign end_pos = (END_W + 1)'(start_pos) + (END_W + 1)'(i_entry.bytes);
  assign beat_full = end_pos >= (END_W + 1)'(BEAT_BYTES);

  // Placement into the two-beat window
  always_comb begin
    placed_data = (2 * BEAT_W)'(i_entry.data) << {start_pos, 3'b000};
    placed_strb = ACC_BYTES'(i_entry.strb) << start_pos;
    merged_data = placed_data | (i_entry.row_start ? '0 : (2 * BEAT_W)'(acc_data_r));
    merged_strb = placed_strb | (i_entry.row_start ? '0 : ACC_BYTES'(acc_strb_r));
  end

  // Beats completed by this entry: the low one when it fills or the row ends, and the high
  // one when the row's last bytes spill into it
  always_comb begin
    low_beat       = '0;
    low_beat.plane = PLANE;
    low_beat.meta  = i_entry.meta;
    high_beat      = low_beat;
    push_low       = 1'b0;
    push_high      = 1'b0;
    if (marker) begin
      push_low       = 1'b1;
      low_beat.eoj   = i_entry.eoj;
      low_beat.fence = i_entry.fence;
      low_beat.addr  = i_entry.addr;
    end else begin
      push_low           = i_entry.eol || beat_full;
      push_high          = i_entry.eol && end_pos > (END_W + 1)'(BEAT_BYTES);
      low_beat.row_last  = i_entry.eol && !push_high;
      low_beat.addr      = start_addr;
      low_beat.data      = merged_data[BEAT_W-1:0];
      low_beat.strb      = merged_strb[BEAT_BYTES-1:0];
      high_beat.row_last = 1'b1;
      high_beat.addr     = start_addr + ADDR_W'(BEAT_BYTES);
      high_beat.data     = merged_data[2*BEAT_W-1:BEAT_W];
      high_beat.strb     = merged_strb[ACC_BYTES-1:BEAT_BYTES];
    end
  end

  // Accumulator
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_strb_r <= '0;
      pos_r      <= '0;
    end else if (take && !marker) begin
      if (i_entry.eol) begin
        acc_strb_r <= '0;
        pos_r      <= '0;
      end else if (beat_full) begin
        acc_strb_r <= merged_strb[ACC_BYTES-1:BEAT_BYTES];
        pos_r      <= POS_W'(end_pos - (END_W + 1)'(BEAT_BYTES));
      end else begin
        acc_strb_r <= merged_strb[BEAT_BYTES-1:0];
        pos_r      <= POS_W'(end_pos);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take && !marker) begin
      if (beat_full) begin
        acc_data_r <= merged_data[2*BEAT_W-1:BEAT_W];
        acc_addr_r <= start_addr + ADDR_W'(BEAT_BYTES);
      end else begin
        acc_data_r <= merged_data[BEAT_W-1:0];
        acc_addr_r <= start_addr;
      end
    end
  end

  // Beat queue taking up to two beats per clock
  assign pop = o_valid && i_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (take) wr_ptr_r <= wr_ptr_r + QUEUE_PTR_W'(push_low) + QUEUE_PTR_W'(push_high);
      if (pop) rd_ptr_r <= rd_ptr_r + 1'b1;
      count_r <= count_r + QUEUE_COUNT_W'(take && push_low) + QUEUE_COUNT_W'(take && push_high) -
          QUEUE_COUNT_W'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (take && push_low) queue_r[wr_ptr_r] <= low_beat;
    if (take && push_high) queue_r[wr_ptr_r+1'b1] <= high_beat;
  end

  assign o_valid = count_r != '0;
  assign o_beat  = queue_r[rd_ptr_r];

  // Nothing held: the row in assembly is closed and every beat has left
  logic row_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) row_open_r <= 1'b0;
    else if (take && !marker) row_open_r <= !i_entry.eol;
  end

  assign o_idle = !row_open_r && count_r == '0;

`ifndef SYNTHESIS
  a_tile_starts_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take && i_entry.tile_start |-> !row_open_r && acc_strb_r == '0);
  a_row_starts_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take && !marker |-> i_entry.row_start == !row_open_r);
  a_marker_between_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take && marker |-> !row_open_r);
  a_entry_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_entry.bytes <= ($clog2(
      PACK_BYTES
  ) + 1)'(PACK_BYTES) && (i_entry.strb >> i_entry.bytes) == '0);
  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= QUEUE_COUNT_W'(QUEUE_DEPTH));
  a_high_after_low :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_high |-> push_low);
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_beat
  ));
`endif

endmodule
