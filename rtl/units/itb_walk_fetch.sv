// Read segments of the walker's tile plans, in dispatch order and ahead of the
// unpack rows. We step through a plan's rows with itb_walk_rows, one segment per
// cycle, through a one-segment register. A 4:2:0 luma row spends one more
// cycle there to find the plane 1 rows it takes, and sends them first. Both
// pieces of a split REPEAT row take rows, each for its own pairs.
module itb_walk_fetch
  import itb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Plan at the fetch pointer
    // verilator lint_off UNUSEDSIGNAL
    // Segments need only the stream templates and row fields of a plan.
    input  itb_walk_plan_t i_plan,
    // verilator lint_on UNUSEDSIGNAL
    input  logic           i_pending,
    output logic           o_busy,
    output logic           o_done,

    // Read segments
    output logic       o_rdseg_valid,
    input  logic       i_rdseg_ready,
    output itb_rdseg_t o_rdseg
);

  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned MASK_SLOT = 2;

  logic                                   rdseg_push;
  logic                                   rdseg_room;
  itb_rdseg_t                             rdseg_data;
  // verilator lint_off UNUSEDSIGNAL
  // The occupancy count is not needed.
  logic       [$clog2(OUT_DEPTH + 1)-1:0] rdseg_count;
  // verilator lint_on UNUSEDSIGNAL

  itb_fifo #(
      .T    (itb_rdseg_t),
      .DEPTH(OUT_DEPTH)
  ) u_rdseg_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rdseg_push),
      .o_ready(rdseg_room),
      .i_data (rdseg_data),
      .o_valid(o_rdseg_valid),
      .i_ready(i_rdseg_ready),
      .o_data (o_rdseg),
      .o_count(rdseg_count)
  );

  // Slots that fetch, and their first rows
  logic [PIPES-1:0]                 fetch_en;
  logic [PIPES-1:0][    ADDR_W-1:0] fetch_start;
  logic [PIPES-1:0][ROWBYTES_W-1:0] fetch_first_bytes;

  for (genvar slot = 0; slot < PIPES; slot++) begin : g_start
    assign fetch_en[slot]          = i_plan.row_en[slot] && !i_plan.uprow[slot].solid;
    assign fetch_start[slot]       = i_plan.rdseg[slot].addr;
    assign fetch_first_bytes[slot] = i_plan.rdseg[slot].bytes;
  end

  logic                         fetch_busy_r;
  logic                         fetch_load;
  logic                         fetch_rows;
  logic                         rows_step;
  logic        [           1:0] fetch_slot;
  itb_addr_t                    fetch_addr;
  logic        [ROWBYTES_W-1:0] fetch_bytes;
  logic                         fetch_lead;
  logic                         fetch_whole;
  logic                         fetch_split;
  // Segments need no loop fields.
  // verilator lint_off UNUSEDSIGNAL
  itb_uploop_t                  fetch_loop;
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_off UNUSEDSIGNAL
  // The mask slot reads no chroma rows.
  itb_coord_t  [     PIPES-1:0] fetch_y;
  // verilator lint_on UNUSEDSIGNAL
  logic        [           1:0] fetch_c_take;
  itb_addr_t                    fetch_c_addr0;
  itb_addr_t                    fetch_c_addr1;
  logic                         fetch_left;
  logic                         fetch_full;
  // verilator lint_off UNUSEDSIGNAL
  // Read segments need only the take, the addresses and the byte counts.
  logic        [           1:0] fetch_c_near;
  logic        [           1:0] fetch_c_far;
  logic        [   ROWPX_W-1:0] fetch_px;
  logic                         fetch_more;
  logic                         fetch_first;
  logic                         fetch_last;
  // verilator lint_on UNUSEDSIGNAL

  // Segment at hand, taken from the row sequencer. A 4:2:0 luma row first asks
  // the chroma tracker which plane 1 rows it takes, registers the answer and
  // sends those rows ahead of its own segment.
  logic                         seg_valid_r;
  itb_rdseg_t                   seg_r;
  logic        [           1:0] seg_slot_r;
  logic                         seg_chroma_r;
  logic        [ROWBYTES_W-1:0] seg_c_bytes_r;
  logic        [ROWBYTES_W-1:0] seg_c_col_r;
  logic                         seg_fill_r;
  logic                         asked_r;
  logic        [           1:0] take_r;
  itb_addr_t                    take_addr0_r;
  itb_addr_t                    take_addr1_r;
  logic        [           1:0] issued_r;
  logic                         ask;
  logic                         chroma_push;
  logic                         luma_push;

  assign fetch_load = !fetch_busy_r && i_pending;
  assign ask = seg_valid_r && seg_chroma_r && !asked_r;
  assign chroma_push = seg_valid_r && seg_chroma_r && asked_r && issued_r < take_r && rdseg_room;
  assign luma_push   = seg_valid_r && (!seg_chroma_r || (asked_r && issued_r >= take_r)) &&
      rdseg_room;
  assign rows_step = fetch_busy_r && fetch_rows && (!seg_valid_r || luma_push);
  assign rdseg_push = chroma_push || luma_push;
  assign o_done = fetch_busy_r && !fetch_rows && !seg_valid_r;
  assign o_busy = fetch_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seg_valid_r <= 1'b0;
      asked_r     <= 1'b0;
      issued_r    <= '0;
    end else begin
      if (rows_step) seg_valid_r <= 1'b1;
      else if (luma_push) seg_valid_r <= 1'b0;
      if (luma_push) begin
        asked_r  <= 1'b0;
        issued_r <= '0;
      end else begin
        if (ask) asked_r <= 1'b1;
        if (chroma_push) issued_r <= issued_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rows_step) begin
      seg_r <= i_plan.rdseg[fetch_slot];
      seg_r.addr <= fetch_addr;
      seg_r.bytes <= fetch_bytes;
      seg_slot_r <= fetch_slot;
      seg_chroma_r <= fetch_slot != 2'(MASK_SLOT) && (fetch_lead || fetch_split) &&
          i_plan.c_en[fetch_slot];
      seg_c_bytes_r <= ROWBYTES_W'(chroma_pairs(
          i_plan.uprow[fetch_slot].c_pairs,
          i_plan.full_pairs[fetch_slot],
          i_plan.tail_pairs[fetch_slot],
          fetch_whole,
          fetch_left,
          fetch_full
      )) << 1;
      seg_c_col_r <= (fetch_split && fetch_lead) ? ROWBYTES_W'(wrap_lead_pairs(
          i_plan.wrap_px[fetch_slot], i_plan.first_px[fetch_slot], i_plan.left_odd[fetch_slot]
      )) << 1 : '0;
      seg_fill_r <= fetch_split && !fetch_lead;
    end
    if (ask) begin
      take_r       <= fetch_c_take;
      take_addr0_r <= fetch_c_addr0;
      take_addr1_r <= fetch_c_addr1;
    end
  end

  itb_walk_chroma #(
      .ADDR_KEEP_W    (ADDR_W),
      .SLOTS          (2),
      .LATE_NEIGHBOURS(1'b1)
  ) u_fetch_chroma (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (fetch_load),
      .i_en      (i_plan.c_en[1:0]),
      .i_addr    (i_plan.c_addr[1:0]),
      .i_edge    (i_plan.c_edge[1:0]),
      .i_near    ({i_plan.y[1] >> 1, i_plan.y[0] >> 1}),
      .i_top     (i_plan.c_top[1:0]),
      .i_bottom  (i_plan.c_bottom[1:0]),
      .i_stride  (i_plan.c_stride[1:0]),
      .i_down    (i_plan.down[1:0]),
      .i_row     (rows_step),
      .i_row_slot(fetch_slot),
      .i_row_y   (fetch_y[1:0]),
      .i_valid   (ask),
      .i_step    (ask),
      .i_fill    (seg_fill_r),
      .o_take    (fetch_c_take),
      .o_addr0   (fetch_c_addr0),
      .o_addr1   (fetch_c_addr1),
      .o_near    (fetch_c_near),
      .o_far     (fetch_c_far)
  );

  always_comb begin
    rdseg_data = seg_r;
    if (chroma_push) begin
      rdseg_data.stream = seg_slot_r[0] ? STR_P2_C : STR_P1_C;
      rdseg_data.addr   = ((issued_r == '0) ? take_addr0_r : take_addr1_r) + ADDR_W'(seg_c_col_r);
      rdseg_data.bytes  = seg_c_bytes_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_busy_r <= 1'b0;
    end else if (fetch_load) begin
      fetch_busy_r <= 1'b1;
    end else if (o_done) begin
      fetch_busy_r <= 1'b0;
    end
  end

  itb_walk_rows #(
      .ADDR_KEEP_W(ADDR_W),
      .SKIP_W     (WALK_SKIP_W),
      .DELTA_W    (WALK_DELTA_W)
  ) u_fetch_rows (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_load       (fetch_load),
      .i_en         (fetch_en),
      .i_rows       (i_plan.rows),
      .i_hold       (i_plan.hold),
      .i_adv        (i_plan.adv),
      .i_addr       (fetch_start),
      .i_skip       (i_plan.skip),
      .i_stride     (i_plan.stride),
      .i_down       (i_plan.down),
      .i_wrap       (i_plan.wrap),
      .i_to_wrap    (i_plan.to_wrap),
      .i_wrap_rows  (i_plan.wrap_rows),
      .i_wrap_delta (i_plan.wrap_delta),
      .i_first_px   (i_plan.first_px),
      .i_first_bytes(fetch_first_bytes),
      .i_row_px     (i_plan.row_px),
      .i_wrap_px    (i_plan.wrap_px),
      .i_full_bytes (i_plan.full_bytes),
      .i_tail_bytes (i_plan.tail_bytes),
      .i_loop       (i_plan.loop),
      .i_y          (i_plan.y),
      .i_defer_mask (!i_plan.slice),
      .i_tile       (!i_plan.slice),
      .i_step       (rows_step),
      .o_busy       (fetch_rows),
      .o_slot       (fetch_slot),
      .o_addr       (fetch_addr),
      .o_px         (fetch_px),
      .o_bytes      (fetch_bytes),
      .o_lead       (fetch_lead),
      .o_left       (fetch_left),
      .o_whole      (fetch_whole),
      .o_split      (fetch_split),
      .o_loop       (fetch_loop),
      .o_more       (fetch_more),
      .o_full       (fetch_full),
      .o_y          (fetch_y),
      .o_first      (fetch_first),
      .o_last       (fetch_last)
  );

`ifndef SYNTHESIS
  a_segment_is_fetched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rdseg_push |-> !i_plan.uprow[seg_slot_r].solid && i_plan.row_en[seg_slot_r]);
  a_segment_in_plan :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seg_valid_r |-> fetch_busy_r);
  a_row_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rdseg_push |-> rdseg_data.bytes != '0 && 32'(rdseg_data.bytes) <= 4096);
`endif

endmodule
