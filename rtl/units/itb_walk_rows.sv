// Row sequence of one tile, with the rows of up to three streams interleaved.
// We step through row 0 of every stream, then row 1, and so on, and keep each
// stream's row address, which holds on rows clamped to the source rectangle.
// ADDR_KEEP_W selects how many low address bits are kept.
module itb_walk_rows
  import itb_pkg::*;
#(
    parameter int unsigned ADDR_KEEP_W = ADDR_W
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                              i_load,
    input logic [PIPES-1:0]                  i_en,
    input logic [PIPES-1:0][  TILEDIM_W-1:0] i_rows,
    input logic [PIPES-1:0][  TILEDIM_W-1:0] i_hold,
    input logic [PIPES-1:0][  TILEDIM_W-1:0] i_adv,
    input logic [PIPES-1:0][ADDR_KEEP_W-1:0] i_addr,
    input logic [PIPES-1:0][   STRIDE_W-1:0] i_stride,
    input logic [PIPES-1:0]                  i_down,
    input logic                              i_defer_mask,

    input  logic                   i_step,
    output logic                   o_busy,
    output logic [            1:0] o_slot,
    output logic [ADDR_KEEP_W-1:0] o_addr,
    output logic                   o_first,
    output logic                   o_last
);

  localparam int unsigned LO_W = (ADDR_KEEP_W > 24) ? 24 : ADDR_KEEP_W;
  localparam int unsigned HI_W = (ADDR_KEEP_W > LO_W) ? ADDR_KEEP_W - LO_W : 1;
  localparam int unsigned MASK_SLOT = 2;
  localparam logic [TILEDIM_W-1:0] ONE_ROW = {{(TILEDIM_W - 1) {1'b0}}, 1'b1};

  logic [PIPES-1:0][TILEDIM_W-1:0] left_r;
  logic [PIPES-1:0][TILEDIM_W-1:0] hold_r;
  logic [PIPES-1:0][TILEDIM_W-1:0] adv_r;
  logic [PIPES-1:0][     LO_W-1:0] lo_r;
  logic [PIPES-1:0][     HI_W-1:0] hi_r;
  logic [PIPES-1:0]                first_r;
  logic [PIPES-1:0][ STRIDE_W-1:0] stride_r;
  logic [PIPES-1:0]                down_r;
  logic                            defer_r;
  logic [      1:0]                slot_r;

  // Mask rows can wait for the source rows of the tile
  function automatic logic [1:0] pick_slot(logic [1:0] after, logic [PIPES-1:0] left, logic defer);
    logic [PIPES-1:0] allowed;
    logic [      1:0] slot;
    logic             found;
    allowed = left;
    if (defer && (left[0] || left[1])) allowed[MASK_SLOT] = 1'b0;
    slot  = after;
    found = 1'b0;
    for (int unsigned step = 1; step <= PIPES; step++) begin
      logic [2:0] sum;
      logic [1:0] candidate;
      sum = {1'b0, after} + 3'(step);
      candidate = (sum >= 3'(PIPES)) ? 2'(sum - 3'(PIPES)) : 2'(sum);
      if (allowed[candidate] && !found) begin
        slot  = candidate;
        found = 1'b1;
      end
    end
    return slot;
  endfunction

  // Slots with rows left, before and after this step
  logic [PIPES-1:0] load_left;
  logic [PIPES-1:0] left_after;

  for (genvar slot = 0; slot < PIPES; slot++) begin : g_left
    assign load_left[slot] = i_en[slot] && i_rows[slot] != '0;
    assign left_after[slot] = (left_r[slot] != '0) &&
        !(i_step && slot_r == 2'(slot) && left_r[slot] == ONE_ROW);
  end

  assign o_busy  = left_r != '0;
  assign o_slot  = slot_r;
  assign o_first = first_r[slot_r];
  assign o_last  = left_r[slot_r] == ONE_ROW;

  if (ADDR_KEEP_W > LO_W) begin : g_wide
    assign o_addr = {hi_r[slot_r], lo_r[slot_r]};
  end else begin : g_narrow
    assign o_addr = lo_r[slot_r];
  end

  // Next row address, the low part with a carry into the high part
  logic [  LO_W:0] lo_next;
  logic [HI_W-1:0] hi_next;

  always_comb begin
    if (down_r[slot_r]) begin
      lo_next = {1'b0, lo_r[slot_r]} - (LO_W + 1)'(stride_r[slot_r]);
      hi_next = lo_next[LO_W] ? hi_r[slot_r] - 1'b1 : hi_r[slot_r];
    end else begin
      lo_next = {1'b0, lo_r[slot_r]} + (LO_W + 1)'(stride_r[slot_r]);
      hi_next = lo_next[LO_W] ? hi_r[slot_r] + 1'b1 : hi_r[slot_r];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      left_r <= '0;
      slot_r <= '0;
    end else if (i_load) begin
      for (int unsigned slot = 0; slot < PIPES; slot++) begin
        left_r[slot] <= load_left[slot] ? i_rows[slot] : '0;
      end
      slot_r <= pick_slot(2'(MASK_SLOT), load_left, i_defer_mask);
    end else if (i_step) begin
      left_r[slot_r] <= left_r[slot_r] - 1'b1;
      slot_r         <= pick_slot(slot_r, left_after, defer_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      for (int unsigned slot = 0; slot < PIPES; slot++) begin
        hold_r[slot]   <= i_hold[slot];
        adv_r[slot]    <= i_adv[slot];
        lo_r[slot]     <= i_addr[slot][LO_W-1:0];
        hi_r[slot]     <= (ADDR_KEEP_W > LO_W) ? HI_W'(i_addr[slot] >> LO_W) : '0;
        first_r[slot]  <= 1'b1;
        stride_r[slot] <= i_stride[slot];
        down_r[slot]   <= i_down[slot];
      end
      defer_r <= i_defer_mask;
    end else if (i_step) begin
      first_r[slot_r] <= 1'b0;
      if (hold_r[slot_r] != '0) begin
        hold_r[slot_r] <= hold_r[slot_r] - 1'b1;
      end else if (adv_r[slot_r] != '0) begin
        adv_r[slot_r] <= adv_r[slot_r] - 1'b1;
        lo_r[slot_r]  <= lo_next[LO_W-1:0];
        hi_r[slot_r]  <= hi_next;
      end
    end
  end

`ifndef SYNTHESIS
  a_step_when_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_step |-> o_busy && !i_load);
  a_load_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> !o_busy);
  a_slot_has_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_busy |-> left_r[slot_r] != '0);
`endif

endmodule
