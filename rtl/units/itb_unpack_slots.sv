// Four-slot beat queue of the fetch and the window. Slot 0 always holds the oldest beat,
// so the reader sees its two oldest beats at fixed places, and up to two beats leave per
// clock while one arrives.
module itb_unpack_slots #(
    parameter type T = logic [7:0],
    localparam int unsigned SLOTS = 4,
    localparam int unsigned COUNT_W = 3
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    // Read beats
    input  logic               i_beat_valid,
    output logic               o_beat_ready,
    input  T                   i_beat_data,
    // Pops and the two oldest beats
    input  logic [COUNT_W-1:0] i_pop,
    output logic [COUNT_W-1:0] o_count,
    output T                   o_first,
    output T                   o_second
);

  T     [  SLOTS-1:0] slot_r;
  logic [COUNT_W-1:0] count_r;
  logic               push;

  assign o_beat_ready = (count_r < COUNT_W'(SLOTS));
  assign push         = i_beat_valid && o_beat_ready;
  assign o_count      = count_r;
  assign o_first      = slot_r[0];
  assign o_second     = slot_r[1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_r - i_pop + COUNT_W'(push);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (push && (COUNT_W'(slot) == count_r - i_pop)) begin
        slot_r[slot] <= i_beat_data;
      end else if (i_pop == COUNT_W'(1) && slot + 1 < SLOTS) begin
        slot_r[slot] <= slot_r[slot+1];
      end else if (i_pop == COUNT_W'(2) && slot + 2 < SLOTS) begin
        slot_r[slot] <= slot_r[slot+2];
      end
    end
  end

`ifndef SYNTHESIS
  a_pop_available :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop <= count_r);
  a_pop_two :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop <= COUNT_W'(2));
  a_beat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat_valid && !o_beat_ready |=> i_beat_valid && $stable(
      i_beat_data
  ));
`endif

endmodule
