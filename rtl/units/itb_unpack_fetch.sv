// Byte and bit extraction of source rows from the read-beat stream. Beats sit in a
// four-slot queue, and every group of pixels is read as a run of bytes starting at a
// byte pointer into the first two slots, shifted left by the row's bit offset for
// sub-byte formats. The pointer advances by the format's bytes per group, and a row pops
// exactly the beats its offset and pixel count span.
module itb_unpack_fetch
  import itb_pkg::*;
#(
    parameter int unsigned OUT_BYTES = 32,
    parameter int unsigned SIDE_W = 1
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    // Row commands
    input  logic                                 i_row_valid,
    output logic                                 o_row_ready,
    input  itb_fmt_e                             i_row_fmt,
    input  logic     [          4:0]             i_row_offset,
    input  logic     [          2:0]             i_row_bitoff,
    input  logic     [  ROWPX_W-1:0]             i_row_px,
    input  logic     [  ROWPX_W-1:0]             i_row_pairs,
    input  logic     [   SIDE_W-1:0]             i_row_side,
    // Read beats
    input  logic                                 i_beat_valid,
    output logic                                 o_beat_ready,
    input  logic     [   BEAT_W-1:0]             i_beat_data,
    // Pixel groups
    output logic                                 o_valid,
    input  logic                                 i_ready,
    output logic     [OUT_BYTES-1:0][CHAN_W-1:0] o_bytes,
    output logic     [          3:0]             o_n,
    output logic                                 o_eol,
    output logic     [          2:0]             o_pairs,
    output logic     [   SIDE_W-1:0]             o_side,
    // Next group: its row and index, and a hold that keeps it back
    output logic     [   SIDE_W-1:0]             o_next_side,
    output logic     [  ROWPX_W-1:0]             o_next_group,
    input  logic                                 i_hold
);

  localparam int unsigned SLOT_CNT_W = 3;
  localparam int unsigned POS_W = 6;
  localparam int unsigned BITS_W = ROWPX_W + 6;
  localparam int unsigned SPAN_W = BITS_W - 3 + 1;
  localparam int unsigned BEATS_W = SPAN_W - 5;
  localparam int unsigned GROUPS_W = ROWPX_W;

  typedef logic [BEAT_BYTES-1:0][CHAN_W-1:0] beat_t;

  // Row parameters, computed once per row
  typedef struct packed {
    logic [POS_W-1:0]    pos;
    logic [2:0]          bitoff;
    logic [POS_W-1:0]    step;
    logic [POS_W-1:0]    need;
    logic [BEATS_W-1:0]  beats;
    logic [GROUPS_W-1:0] groups;
    logic [3:0]          last_n;
    logic [3:0]          group_px;
    logic [ROWPX_W-1:0]  pairs;
    logic [SIDE_W-1:0]   side;
  } row_t;

  // Bytes per group of eight pixels (four for CLUT8)
  function automatic logic [POS_W-1:0] group_step(itb_fmt_e fmt);
    case (fmt)
      FMT_ARGB8888, FMT_YUV444: return POS_W'(32);
      FMT_RGB888: return POS_W'(24);
      FMT_RGB565, FMT_ARGB1555, FMT_ARGB4444, FMT_YUV422: return POS_W'(16);
      FMT_A8, FMT_MONO8, FMT_YUV420_2P: return POS_W'(8);
      FMT_CLUT8, FMT_MONO4: return POS_W'(4);
      FMT_MONO2: return POS_W'(2);
      default: return POS_W'(1);
    endcase
  endfunction

  function automatic logic [BITS_W-1:0] row_bits(itb_fmt_e fmt, logic [ROWPX_W-1:0] px);
    case (fmt)
      FMT_ARGB8888, FMT_YUV444: return BITS_W'(px) << 5;
      FMT_RGB888: return (BITS_W'(px) << 4) + (BITS_W'(px) << 3);
      FMT_RGB565, FMT_ARGB1555, FMT_ARGB4444, FMT_YUV422: return BITS_W'(px) << 4;
      FMT_A8, FMT_MONO8, FMT_CLUT8, FMT_YUV420_2P: return BITS_W'(px) << 3;
      FMT_MONO4: return BITS_W'(px) << 2;
      FMT_MONO2: return BITS_W'(px) << 1;
      default: return BITS_W'(px);
    endcase
  endfunction

  // Row setup. The last byte is counted from the row's first beat, and a YUV422 row
  // covers its pair words.
  row_t              row_in;
  logic [SPAN_W-1:0] last_byte;

  always_comb begin
    if (i_row_fmt == FMT_YUV422) begin
      last_byte = SPAN_W'(i_row_offset) + (SPAN_W'(i_row_pairs) << 2) - 1'b1;
    end else begin
      last_byte = SPAN_W'(i_row_offset) +
          SPAN_W'((BITS_W'(i_row_bitoff) + row_bits(i_row_fmt, i_row_px) - 1'b1) >> 3);
    end
    row_in = '0;
    row_in.pos = POS_W'(i_row_offset);
    row_in.bitoff = i_row_bitoff;
    row_in.step = group_step(i_row_fmt);
    row_in.need = group_step(i_row_fmt) + POS_W'(i_row_bitoff != '0) +
        ((i_row_fmt == FMT_YUV422) ? POS_W'(4) : '0);
    row_in.beats = BEATS_W'((last_byte >> 5) + 1'b1);
    row_in.pairs = i_row_pairs;
    row_in.side = i_row_side;
    if (i_row_fmt == FMT_CLUT8) begin
      row_in.group_px = 4'd4;
      row_in.groups   = GROUPS_W'((i_row_px + ROWPX_W'(3)) >> 2);
      row_in.last_n   = 4'(((i_row_px - 1'b1) & ROWPX_W'(3)) + 1'b1);
    end else begin
      row_in.group_px = 4'd8;
      row_in.groups   = GROUPS_W'((i_row_px + ROWPX_W'(7)) >> 3);
      row_in.last_n   = 4'(((i_row_px - 1'b1) & ROWPX_W'(7)) + 1'b1);
    end
  end

  // Next and active rows
  // The start pointer is read from the next-row copy only.
  // verilator lint_off UNUSEDSIGNAL
  row_t                  next_row;
  row_t                  act_r;
  // verilator lint_on UNUSEDSIGNAL
  logic                  act_valid_r;
  logic [     POS_W-1:0] pos_r;
  logic [   BEATS_W-1:0] popped_r;
  logic [  GROUPS_W-1:0] group_r;
  logic [   ROWPX_W-1:0] pairs_r;

  logic                  go;
  logic                  row_end;
  logic                  act_load;
  logic                  beats_ok;
  logic [   BEATS_W-1:0] beats_left;
  logic [       POS_W:0] pos_step;
  logic [       POS_W:0] pos_need;
  logic [SLOT_CNT_W-1:0] pop_count;
  logic [SLOT_CNT_W-1:0] slot_count;

  assign row_end = (group_r == act_r.groups - 1'b1);

  itb_unpack_rows #(
      .T(row_t)
  ) u_rows (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_row_valid(i_row_valid),
      .o_row_ready(o_row_ready),
      .i_row      (row_in),
      .i_row_end  (go && row_end),
      .o_load     (act_load),
      .o_next     (next_row),
      .o_act_valid(act_valid_r),
      .o_act      (act_r)
  );

  // Beat readiness: the group needs the second slot when its bytes cross into it
  assign beats_left = act_r.beats - popped_r;
  assign pos_step   = (POS_W + 1)'(pos_r) + (POS_W + 1)'(act_r.step);
  assign pos_need   = (POS_W + 1)'(pos_r) + (POS_W + 1)'(act_r.need) - 1'b1;

  always_comb begin
    if (pos_need >= (POS_W + 1)'(BEAT_BYTES) && beats_left > 1) begin
      beats_ok = (slot_count >= 2);
    end else begin
      beats_ok = (slot_count >= 1);
    end
  end

  assign go = act_valid_r && (!o_valid || i_ready) && beats_ok && !i_hold;
  assign o_next_side = act_r.side;
  assign o_next_group = ROWPX_W'(group_r);

  // Pops: one when the pointer crosses a beat, the rest of the row at its end
  always_comb begin
    pop_count = '0;
    if (go) begin
      if (row_end) begin
        pop_count = (beats_left > 1) ? SLOT_CNT_W'(2) : SLOT_CNT_W'(1);
      end else if (pos_step >= (POS_W + 1)'(BEAT_BYTES)) begin
        pop_count = SLOT_CNT_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pos_r    <= '0;
      popped_r <= '0;
      group_r  <= '0;
      pairs_r  <= '0;
    end else if (act_load) begin
      pos_r    <= next_row.pos;
      popped_r <= '0;
      group_r  <= '0;
      pairs_r  <= next_row.pairs;
    end else if (go) begin
      group_r <= group_r + 1'b1;
      pairs_r <= pairs_r - ROWPX_W'(4);
      popped_r <= popped_r + BEATS_W'(pop_count);
      pos_r <= (pop_count != '0) ? POS_W'(pos_step - (POS_W + 1)'(BEAT_BYTES)) : POS_W'(pos_step);
    end
  end

  // Beat queue
  beat_t first_beat;
  beat_t second_beat;

  itb_unpack_slots #(
      .T(beat_t)
  ) u_slots (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_beat_valid(i_beat_valid),
      .o_beat_ready(o_beat_ready),
      .i_beat_data (beat_t'(i_beat_data)),
      .i_pop       (pop_count),
      .o_count     (slot_count),
      .o_first     (first_beat),
      .o_second    (second_beat)
  );

  // Byte selection and bit alignment, most significant bit first
  logic [2*BEAT_BYTES-1:0][CHAN_W-1:0] window;
  logic [OUT_BYTES-1:0][CHAN_W-1:0] bytes;

  assign window = {second_beat, first_beat};

  always_comb begin
    for (int unsigned index = 0; index < OUT_BYTES; index++) begin
      logic [2*CHAN_W-1:0] pair;
      logic [POS_W-1:0] here;
      here = pos_r + POS_W'(index);
      pair = {window[here], window[POS_W'(here+1'b1)]};
      bytes[index] = CHAN_W'(pair >> (CHAN_W - 32'(act_r.bitoff)));
    end
  end

  // Output register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else if (go) begin
      o_valid <= 1'b1;
    end else if (i_ready) begin
      o_valid <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (go) begin
      o_bytes <= bytes;
      o_n     <= row_end ? act_r.last_n : act_r.group_px;
      o_eol   <= row_end;
      o_pairs <= (pairs_r > ROWPX_W'(4)) ? 3'd5 : 3'(pairs_r);
      o_side  <= act_r.side;
    end
  end

`ifndef SYNTHESIS
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_bytes
  ) && $stable(
      o_n
  ) && $stable(
      o_eol
  ));
  a_row_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_row_valid |-> i_row_px != '0);
  a_row_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      go && row_end |-> popped_r + BEATS_W'(pop_count) == act_r.beats);
  a_row_end_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) go && row_end |-> beats_left <= 2);
  a_pointer_in_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      act_valid_r |-> pos_r < POS_W'(BEAT_BYTES));
`endif

endmodule
