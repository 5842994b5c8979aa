// Mutant M46: original and mutated itb_walk_chroma side by side on the same inputs
module itb_mut_m46_miter
  import itb_pkg::*;
#(
    parameter bit FETCH = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                           i_load,
    input logic       [1:0]               i_en,
    input logic       [1:0][  ADDR_W-1:0] i_addr,
    input logic       [1:0][  ADDR_W-1:0] i_edge,
    input itb_coord_t [1:0]               i_near,
    input itb_coord_t [1:0]               i_top,
    input itb_coord_t [1:0]               i_bottom,
    input logic       [1:0][STRIDE_W-1:0] i_stride,
    input logic       [1:0]               i_down,
    input logic                           i_row,
    input logic       [1:0]               i_row_slot,
    input itb_coord_t [1:0]               i_row_y,
    input logic                           i_valid,
    input logic                           i_step,
    input logic                           i_fill
);

  // The fetch instance keeps whole addresses and late neighbours, the charge and
  // unpack instances keep a 5-bit offset
  localparam int unsigned KEEP_W = FETCH ? ADDR_W : 5;

  logic [1:0] take[2];
  logic [KEEP_W-1:0] addr0[2];
  logic [KEEP_W-1:0] addr1[2];
  logic [1:0] near[2];
  logic [1:0] far[2];

  itb_walk_chroma #(
      .ADDR_KEEP_W    (KEEP_W),
      .SLOTS          (2),
      .LATE_NEIGHBOURS(FETCH)
  ) gold (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_load     (i_load),
      .i_en       (i_en),
      .i_addr     ({i_addr[1][KEEP_W-1:0], i_addr[0][KEEP_W-1:0]}),
      .i_edge     ({i_edge[1][KEEP_W-1:0], i_edge[0][KEEP_W-1:0]}),
      .i_near     (i_near),
      .i_top      (i_top),
      .i_bottom   (i_bottom),
      .i_stride   (i_stride),
      .i_down     (i_down),
      .i_row      (i_row),
      .i_row_slot (i_row_slot),
      .i_row_y    (i_row_y),
      .i_valid    (i_valid),
      .i_step     (i_step),
      .i_fill     (i_fill),
      .o_take     (take[0]),
      .o_addr0    (addr0[0]),
      .o_addr1    (addr1[0]),
      .o_near     (near[0]),
      .o_far      (far[0])
  );

  itb_walk_chroma_gate #(
      .ADDR_KEEP_W    (KEEP_W),
      .SLOTS          (2),
      .LATE_NEIGHBOURS(FETCH)
  ) gate (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_load     (i_load),
      .i_en       (i_en),
      .i_addr     ({i_addr[1][KEEP_W-1:0], i_addr[0][KEEP_W-1:0]}),
      .i_edge     ({i_edge[1][KEEP_W-1:0], i_edge[0][KEEP_W-1:0]}),
      .i_near     (i_near),
      .i_top      (i_top),
      .i_bottom   (i_bottom),
      .i_stride   (i_stride),
      .i_down     (i_down),
      .i_row      (i_row),
      .i_row_slot (i_row_slot),
      .i_row_y    (i_row_y),
      .i_valid    (i_valid),
      .i_step     (i_step),
      .i_fill     (i_fill),
      .o_take     (take[1]),
      .o_addr0    (addr0[1]),
      .o_addr1    (addr1[1]),
      .o_near     (near[1]),
      .o_far      (far[1])
  );

  // Reset in the first cycle, from a state common to both copies
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  // Caller contract: a step comes only after a row registered with a source slot
  logic slot_seen_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) slot_seen_r <= 1'b0;
    else if (i_row) slot_seen_r <= i_row_slot < 2'd2;
  end

  always_comb begin
    if (first_r) assume (!i_rst_n);
    if (i_valid && i_step) assume (slot_seen_r);
  end

  // Registers that the mutant cannot reach
  logic state_same;

  assign state_same = gold.en_r == gate.en_r && gold.held_r == gate.held_r &&
      gold.hold_all_r == gate.hold_all_r && gold.oldest_r == gate.oldest_r &&
      gold.older_r == gate.older_r && gold.newer_r == gate.newer_r &&
      gold.last_take_r == gate.last_take_r && gold.last_addr0_r == gate.last_addr0_r &&
      gold.last_addr1_r == gate.last_addr1_r && gold.last_near_r == gate.last_near_r &&
      gold.last_far_r == gate.last_far_r &&
      gold.newer_addr_r == gate.newer_addr_r && gold.near_addr_r == gate.near_addr_r &&
      gold.near_below_r == gate.near_below_r && gold.near_above_r == gate.near_above_r &&
      gold.newer_below_r == gate.newer_below_r && gold.newer_above_r == gate.newer_above_r &&
      gold.edge_addr_r == gate.edge_addr_r && gold.edge_below_r == gate.edge_below_r &&
      gold.edge_above_r == gate.edge_above_r && gold.near_r == gate.near_r &&
      gold.top_r == gate.top_r && gold.edge_row_r == gate.edge_row_r &&
      gold.bottom_r == gate.bottom_r && gold.stride_r == gate.stride_r &&
      gold.down_r == gate.down_r && gold.row_ok_r == gate.row_ok_r;

  always_comb begin
    if (first_r)
      assume (state_same && gold.row_sel_r == gate.row_sel_r && gold.row_r == gate.row_r);
  end

  // The selected row differs only while no source slot is named, and every
  // output taken on a step is the same
  always_comb begin
    assert (state_same);
    if (slot_seen_r) assert (gold.row_ok_r);
    if (gold.row_ok_r) assert (gold.row_sel_r == gate.row_sel_r && gold.row_r == gate.row_r);
    if (i_valid && i_step) begin
      assert (take[0] == take[1]);
      assert (addr0[0] == addr0[1]);
      assert (addr1[0] == addr1[1]);
      assert (near[0] == near[1]);
      assert (far[0] == far[1]);
    end
  end

endmodule
