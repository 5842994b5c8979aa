// Scheduler charge of the walker's tile plans, in dispatch order. We walk a
// plan's rows as the read segments will, count the read beats each segment and
// its chroma rows touch, add them to the plan's destination bytes and send the
// sum once the last row is counted. Rows pass a short pipe (row, chroma take,
// beats, sum), which nothing waits on except the release of the plan.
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

  logic                         charge_busy_r;
  logic                         charge_load;
  logic                         charge_rows;
  logic                         charge_step;
  logic                         charge_lead;
  logic                         charge_whole;
  logic                         charge_split;
  logic                         charge_left;
  logic                         charge_full;
  // The charge needs no loop fields.
  // verilator lint_off UNUSEDSIGNAL
  itb_uploop_t                  charge_loop;
  // verilator lint_on UNUSEDSIGNAL
  logic        [           1:0] charge_slot;
  // verilator lint_off UNUSEDSIGNAL
  // The mask slot reads no chroma rows.
  itb_coord_t  [     PIPES-1:0] charge_y;
  // verilator lint_on UNUSEDSIGNAL
  logic        [  OFFSET_W-1:0] charge_offset;
  logic        [ROWBYTES_W-1:0] charge_bytes;
  logic        [           1:0] charge_c_take;
  logic        [  OFFSET_W-1:0] charge_c_addr0;
  logic        [  OFFSET_W-1:0] charge_c_addr1;
  logic        [  CHARGE_W-1:0] charge_r;
  logic        [  CHARGE_W-1:0] row_charge;
  // verilator lint_off UNUSEDSIGNAL
  // The charge needs no row flags or pixel counts.
  logic        [           1:0] charge_c_near;
  logic        [           1:0] charge_c_far;
  logic        [   ROWPX_W-1:0] charge_px;
  logic                         charge_more;
  logic                         charge_first;
  logic                         charge_last;
  // verilator lint_on UNUSEDSIGNAL

  // Row pipe: the row as the sequencer gives it, then its chroma take, then the
  // beats of the row, then the running sum
  logic                         row_valid_r;
  logic                         row_chroma_r;
  logic        [  OFFSET_W-1:0] row_offset_r;
  logic        [ROWBYTES_W-1:0] row_bytes_r;
  logic        [ROWBYTES_W-1:0] row_c_bytes_r;
  logic        [  OFFSET_W-1:0] row_c_col_r;
  logic                         row_fill_r;
  logic                         take_valid_r;
  logic        [  OFFSET_W-1:0] take_offset_r;
  logic        [ROWBYTES_W-1:0] take_bytes_r;
  logic        [ROWBYTES_W-1:0] take_c_bytes_r;
  logic                         take_c0_r;
  logic                         take_c1_r;
  logic        [  OFFSET_W-1:0] take_c_addr0_r;
  logic        [  OFFSET_W-1:0] take_c_addr1_r;
  logic                         sum_valid_r;
  logic                         pipe_busy;

  function automatic logic [CHARGE_W-1:0] beat_bytes(logic [OFFSET_W-1:0] offset,
                                                     logic [ROWBYTES_W-1:0] bytes);
    return (CHARGE_W'(offset) + CHARGE_W'(bytes) + CHARGE_W'(BEAT_BYTES - 1)) & BEAT_ROUND;
  endfunction

  assign charge_load = !charge_busy_r && i_pending;
  assign charge_step = charge_busy_r && charge_rows;
  assign pipe_busy   = row_valid_r || take_valid_r || sum_valid_r;
  assign o_done      = charge_busy_r && !charge_rows && !pipe_busy;
  assign o_busy      = charge_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_valid_r  <= 1'b0;
      take_valid_r <= 1'b0;
      sum_valid_r  <= 1'b0;
    end else begin
      row_valid_r  <= charge_step;
      take_valid_r <= row_valid_r;
      sum_valid_r  <= take_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (charge_step) begin
      row_chroma_r <= charge_slot != 2'(MASK_SLOT) && (charge_lead || charge_split) &&
          i_plan.c_en[charge_slot];
      row_fill_r <= charge_split && !charge_lead;
      row_c_col_r <= (charge_split && charge_lead) ? OFFSET_W'(wrap_lead_pairs(
          i_plan.wrap_px[charge_slot], i_plan.first_px[charge_slot], i_plan.left_odd[charge_slot]
      ) << 1) : '0;
      row_offset_r <= charge_offset;
      row_bytes_r <= charge_bytes;
      row_c_bytes_r <= ROWBYTES_W'(chroma_pairs(
          i_plan.uprow[charge_slot].c_pairs,
          i_plan.full_pairs[charge_slot],
          i_plan.tail_pairs[charge_slot],
          charge_whole,
          charge_left,
          charge_full
      )) << 1;
    end
    if (row_valid_r) begin
      take_offset_r  <= row_offset_r;
      take_bytes_r   <= row_bytes_r;
      take_c_bytes_r <= row_c_bytes_r;
      take_c0_r      <= row_chroma_r && charge_c_take != 2'd0;
      take_c1_r      <= row_chroma_r && charge_c_take == 2'd2;
      take_c_addr0_r <= charge_c_addr0 + row_c_col_r;
      take_c_addr1_r <= charge_c_addr1 + row_c_col_r;
    end
    if (take_valid_r) begin
      row_charge <= beat_bytes(take_offset_r, take_bytes_r) +
          (take_c0_r ? beat_bytes(take_c_addr0_r, take_c_bytes_r) : '0) +
          (take_c1_r ? beat_bytes(take_c_addr1_r, take_c_bytes_r) : '0);
    end
  end

  itb_walk_chroma #(
      .ADDR_KEEP_W(OFFSET_W),
      .SLOTS      (2)
  ) u_charge_chroma (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (charge_load),
      .i_en      (i_plan.c_en[1:0]),
      .i_addr    ({i_plan.c_addr[1][OFFSET_W-1:0], i_plan.c_addr[0][OFFSET_W-1:0]}),
      .i_edge    ({i_plan.c_edge[1][OFFSET_W-1:0], i_plan.c_edge[0][OFFSET_W-1:0]}),
      .i_near    ({i_plan.y[1] >> 1, i_plan.y[0] >> 1}),
      .i_top     (i_plan.c_top[1:0]),
      .i_bottom  (i_plan.c_bottom[1:0]),
      .i_stride  (i_plan.c_stride[1:0]),
      .i_down    (i_plan.down[1:0]),
      .i_row     (charge_step),
      .i_row_slot(charge_slot),
      .i_row_y   (charge_y[1:0]),
      .i_valid   (row_chroma_r),
      .i_step    (row_valid_r),
      .i_fill    (row_fill_r),
      .o_take    (charge_c_take),
      .o_addr0   (charge_c_addr0),
      .o_addr1   (charge_c_addr1),
      .o_near    (charge_c_near),
      .o_far     (charge_c_far)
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
    end else if (sum_valid_r) begin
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
      .i_loop       (i_plan.loop),
      .i_y          (i_plan.y),
      .i_defer_mask (1'b0),
      .i_tile       (!i_plan.slice),
      .i_step       (charge_step),
      .o_busy       (charge_rows),
      .o_slot       (charge_slot),
      .o_addr       (charge_offset),
      .o_px         (charge_px),
      .o_bytes      (charge_bytes),
      .o_lead       (charge_lead),
      .o_left       (charge_left),
      .o_whole      (charge_whole),
      .o_split      (charge_split),
      .o_loop       (charge_loop),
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
      sum_valid_r |-> 32'(charge_r) + 32'(row_charge) < (32'd1 << CHARGE_W));
  a_pipe_in_plan :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pipe_busy |-> charge_busy_r);
`endif

endmodule
