// Burst stage of the packer. Beats of the two planes are merged, staying on one plane while it
// has beats, and a marker leaves only after plane 1 has drained. Each beat is held until the
// next one shows whether its burst ends: at a row end, a 128-byte line end, a plane change or
// before a beat without strobes, which is dropped.
module itb_pack_burst
  import itb_pkg::*;
(
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  logic           i_plane0_valid,
    output logic           o_plane0_ready,
    input  itb_pack_beat_t i_plane0,
    input  logic           i_plane1_valid,
    output logic           o_plane1_ready,
    input  itb_pack_beat_t i_plane1,
    input  logic           i_plane1_idle,
    output logic           o_beat_valid,
    input  logic           i_beat_ready,
    output itb_wbeat_t     o_beat
);

  localparam int unsigned POS_W = $clog2(BEAT_BYTES);
  localparam int unsigned LINE_BEAT_W = $clog2(BURST_BEATS);

  // Plane merge
  logic           plane_r;
  logic           pick;
  logic           head_valid;
  itb_pack_beat_t head;
  logic           pop;
  logic           plane0_open;

  // A marker waits for plane 1 so that it follows every beat of its tile
  assign plane0_open = i_plane0_valid && (!(i_plane0.eoj || i_plane0.fence) || i_plane1_idle);
  assign pick = plane_r ? (i_plane1_valid || !plane0_open) : (!plane0_open && i_plane1_valid);
  assign head_valid = pick ? i_plane1_valid : plane0_open;
  assign head = pick ? i_plane1 : i_plane0;
  assign o_plane0_ready = pop && !pick;
  assign o_plane1_ready = pop && pick;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) plane_r <= 1'b0;
    else if (pop) plane_r <= pick;
  end

  // Burst cut
  logic           hold_valid_r;
  itb_pack_beat_t hold_r;
  logic           out_valid_r;
  itb_wbeat_t     out_r;
  logic           out_free;
  logic           head_empty;
  logic           hold_alone;
  logic           release_hold;
  logic           hold_last;

  assign out_free = !out_valid_r || i_beat_ready;
  assign head_empty = !head.eoj && !head.fence && head.strb == '0;
  assign hold_alone = hold_r.eoj || hold_r.fence || hold_r.row_last;
  assign release_hold = hold_valid_r && out_free && (hold_alone || head_valid);
  assign pop = head_valid && (!hold_valid_r || release_hold);
  // A 128-byte line holds four beats, so the line end also bounds the burst length
  assign hold_last = hold_alone || (hold_r.addr[POS_W+:LINE_BEAT_W] == '1) || head_empty ||
      head.plane != hold_r.plane || head.eoj || head.fence;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= 1'b0;
      out_valid_r  <= 1'b0;
    end else begin
      if (pop) hold_valid_r <= !head_empty;
      else if (release_hold) hold_valid_r <= 1'b0;

      if (out_free) out_valid_r <= release_hold;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pop) hold_r <= head;
    if (release_hold) begin
      out_r.tag   <= hold_r.meta.tag;
      out_r.eoj   <= hold_r.eoj;
      out_r.fence <= hold_r.fence;
      out_r.last  <= hold_last;
      out_r.addr  <= hold_r.addr;
      out_r.data  <= hold_r.data;
      out_r.strb  <= hold_r.strb;
      out_r.sid   <= hold_r.meta.sid;
      out_r.prot  <= hold_r.meta.prot;
      out_r.index <= hold_r.meta.index;
    end
  end

  assign o_beat_valid = out_valid_r;
  assign o_beat = out_r;

`ifndef SYNTHESIS
  logic out_marker;

  assign out_marker = o_beat.eoj || o_beat.fence;

  // Output burst tracking
  logic            burst_open_r;
  itb_addr_t       burst_next_r;
  logic      [2:0] burst_beats_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      burst_open_r  <= 1'b0;
      burst_beats_r <= '0;
    end else if (o_beat_valid && i_beat_ready && !out_marker) begin
      burst_open_r  <= !o_beat.last;
      burst_next_r  <= o_beat.addr + ADDR_W'(BEAT_BYTES);
      burst_beats_r <= o_beat.last ? '0 : burst_beats_r + 1'b1;
    end
  end

  a_burst_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beat_valid && !out_marker && burst_open_r |-> o_beat.addr == burst_next_r);
  a_burst_in_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beat_valid && !out_marker && burst_open_r |-> o_beat.addr[POS_W+:LINE_BEAT_W] != '0);
  a_burst_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beat_valid && !out_marker && burst_beats_r == 3'(BURST_BEATS - 1) |-> o_beat.last);
  a_marker_after_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beat_valid && out_marker |-> !burst_open_r);
  a_marker_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beat_valid && out_marker |-> o_beat.strb == '0 && o_beat.last &&
      !(o_beat.eoj && o_beat.fence));
  a_beat_has_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beat_valid && !out_marker |-> o_beat.strb != '0);
  a_beat_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beat_valid && !out_marker |-> o_beat.addr[POS_W-1:0] == '0);
  a_marker_plane0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_plane1_valid |-> !i_plane1.eoj && !i_plane1.fence);
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beat_valid && !i_beat_ready |=> o_beat_valid && $stable(
      o_beat
  ));
`endif

endmodule
