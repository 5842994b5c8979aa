// Scheduler charge of the walker's tile plans, in dispatch order. We walk a
// plan's rows as the read segments will, count the read beats each segment and
// its chroma rows touch, add them to the plan's destination bytes and send the
// sum once the last row is counted.
module itb_walk_charge
  import itb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Plan at the charge pointer
    // verilator lint_off UNUSEDSIGNAL
    // The charge needs only the owner, the byte count and the row fields of a plan.
    input  itb_walk_plan_t i_plan,
    // verilator lint_on UNUSEDSIGNAL
    input  logic           i_pending,
    output logic           o_busy,
    output logic           o_done,

    output logic        o_charge_valid,
    output itb_charge_t o_charge
);

  localparam int unsigned MASK_SLOT = 2;
  localparam int unsigned CHARGE_W = WALK_CHARGE_W;
  localparam int unsigned OFFSET_W = 5;
  localparam logic [CHARGE_W-1:0] BEAT_ROUND = {{(CHARGE_W - 5) {1'b1}}, 5'b0};

  // Slots that fetch, and the beat offsets of their first rows
  logic [PIPES-1:0]                 charge_en;
  logic [PIPES-1:0][  OFFSET_W-1:0] charge_start;
  logic [PIPES-1:0][ROWBYTES_W-1:0] charge_first_bytes;

  for (genvar slot = 0; slot < PIPES; slot++) begin : g_start
    assign charge_en[slot]          = i_plan.row_en[slot] && !i_plan.uprow[slot].solid;
    assign charge_start[slot]       = i_plan.rdseg[slot].addr[OFFSET_W-1:0];
    assign charge_first_bytes[slot] = i_plan.rdseg[slot].bytes;
  end

  logic                        charge_busy_r;
  logic                        charge_load;
  logic                        charge_rows;
  logic                        charge_lead;
  logic       [           1:0] charge_slot;
  itb_coord_t                  charge_y;
  logic       [  OFFSET_W-1:0] charge_offset;
  logic       [ROWBYTES_W-1:0] charge_bytes;
  logic                        charge_chroma;
  logic       [           1:0] charge_c_take;
  logic       [  OFFSET_W-1:0] charge_c_addr0;
  logic       [  OFFSET_W-1:0] charge_c_addr1;
  logic       [ROWBYTES_W-1:0] chroma_bytes;
  logic       [  CHARGE_W-1:0] chroma_charge0;
  logic       [  CHARGE_W-1:0] chroma_charge1;
  logic       [  CHARGE_W-1:0] charge_r;
  logic       [  CHARGE_W-1:0] row_charge;
  // verilator lint_off UNUSEDSIGNAL
  // The charge needs no row flags or pixel counts.
  logic                        charge_c_near_last;
  logic                        charge_c_same;
  logic       [   ROWPX_W-1:0] charge_px;
  logic                        charge_more;
  logic                        charge_full;
  logic                        charge_first;
  logic                        charge_last;
  // verilator lint_on UNUSEDSIGNAL

  assign charge_load = !charge_busy_r && i_pending;
  assign o_done = charge_busy_r && !charge_rows;
  assign o_busy = charge_busy_r;
  assign charge_chroma = charge_rows && charge_slot != 2'(MASK_SLOT) && charge_lead &&
      i_plan.c_en[charge_slot];
  assign chroma_bytes = ROWBYTES_W'(i_plan.uprow[charge_slot].c_pairs) << 1;
  assign chroma_charge0 = (CHARGE_W'(charge_c_addr0) + CHARGE_W'(chroma_bytes) +
                           CHARGE_W'(BEAT_BYTES - 1)) & BEAT_ROUND;
  assign chroma_charge1 = (CHARGE_W'(charge_c_addr1) + CHARGE_W'(chroma_bytes) +
                           CHARGE_W'(BEAT_BYTES - 1)) & BEAT_ROUND;
  assign row_charge = ((CHARGE_W'(charge_offset) + CHARGE_W'(charge_bytes) +
                        CHARGE_W'(BEAT_BYTES - 1)) & BEAT_ROUND) +
      ((charge_chroma && charge_c_take != 2'd0) ? chroma_charge0 : '0) +
      ((charge_chroma && charge_c_take == 2'd2) ? chroma_charge1 : '0);

  itb_walk_chroma #(
      .ADDR_KEEP_W(OFFSET_W),
      .SLOTS      (2)
  ) u_charge_chroma (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_load     (charge_load),
      .i_en       (i_plan.c_en[1:0]),
      .i_addr     ({i_plan.c_addr[1][OFFSET_W-1:0], i_plan.c_addr[0][OFFSET_W-1:0]}),
      .i_near     ({i_plan.y[1] >> 1, i_plan.y[0] >> 1}),
      .i_top      (i_plan.c_top[1:0]),
      .i_bottom   (i_plan.c_bottom[1:0]),
      .i_stride   (i_plan.c_stride[1:0]),
      .i_down     (i_plan.down[1:0]),
      .i_valid    (charge_chroma),
      .i_slot     (charge_slot),
      .i_y        (charge_y),
      .i_step     (charge_busy_r && charge_rows),
      .o_take     (charge_c_take),
      .o_addr0    (charge_c_addr0),
      .o_addr1    (charge_c_addr1),
      .o_near_last(charge_c_near_last),
      .o_same     (charge_c_same)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      charge_busy_r <= 1'b0;
    end else if (charge_load) begin
      charge_busy_r <= 1'b1;
    end else if (o_done) begin
      charge_busy_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (charge_load) begin
      charge_r <= i_plan.bytes;
    end else if (charge_busy_r && charge_rows) begin
      charge_r <= charge_r + row_charge;
    end
  end

  itb_walk_rows #(
      .ADDR_KEEP_W(OFFSET_W),
      .SKIP_W     (WALK_SKIP_W),
      .DELTA_W    (WALK_DELTA_W)
  ) u_charge_rows (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_load       (charge_load),
      .i_en         (charge_en),
      .i_rows       (i_plan.rows),
      .i_hold       (i_plan.hold),
      .i_adv        (i_plan.adv),
      .i_addr       (charge_start),
      .i_skip       (i_plan.skip),
      .i_stride     (i_plan.stride),
      .i_down       (i_plan.down),
      .i_wrap       (i_plan.wrap),
      .i_to_wrap    (i_plan.to_wrap),
      .i_wrap_rows  (i_plan.wrap_rows),
      .i_wrap_delta (i_plan.wrap_delta),
      .i_first_px   (i_plan.first_px),
      .i_first_bytes(charge_first_bytes),
      .i_row_px     (i_plan.row_px),
      .i_wrap_px    (i_plan.wrap_px),
      .i_full_bytes (i_plan.full_bytes),
      .i_tail_bytes (i_plan.tail_bytes),
      .i_y          (i_plan.y),
      .i_defer_mask (1'b0),
      .i_step       (charge_busy_r && charge_rows),
      .o_busy       (charge_rows),
      .o_slot       (charge_slot),
      .o_addr       (charge_offset),
      .o_px         (charge_px),
      .o_bytes      (charge_bytes),
      .o_lead       (charge_lead),
      .o_more       (charge_more),
      .o_full       (charge_full),
      .o_y          (charge_y),
      .o_first      (charge_first),
      .o_last       (charge_last)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_charge_valid <= 1'b0;
    end else begin
      o_charge_valid <= o_done;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_done) o_charge <= '{queue: i_plan.owner, bytes: charge_r};
  end

`ifndef SYNTHESIS
  a_charge_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      charge_busy_r && charge_rows |-> 32'(charge_r) + 32'(row_charge) < (32'd1 << CHARGE_W));
`endif

endmodule
