// Byte buckets of bandwidth regulation, one per queue. Every cycle we register each
// queue's tile charge and the sum of its descriptor and record charges, and in the
// next cycle take both and any top-up off the bucket in one four-input add that
// saturates at the floor. The top-up runs in the queue's 16-cycle slot of the
// 256-cycle period in three steps (headroom, clamp to the rate, add), and a queue in
// mode OFF has its bucket held at its depth. The QoS value and capped flag are
// registered from the bucket's sign and the queue's registers.
module itb_qos
  import itb_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Only the QoS, BW_RATE and BW_DEPTH fields are used here.
    input  itb_qcfg_t       [QUEUES-1:0] i_qcfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                         i_charge_valid,
    input  itb_charge_t                  i_charge,
    input  logic                         i_desc_charge_valid,
    input  itb_bus_charge_t              i_desc_charge,
    input  logic                         i_rec_charge_valid,
    input  itb_bus_charge_t              i_rec_charge,
    output itb_qos_t        [QUEUES-1:0] o_value,
    output logic            [QUEUES-1:0] o_capped
);

  localparam int unsigned TICK_W = 8;
  localparam int unsigned TILE_SUM_W = TILE_BYTES_W + 1;
  localparam int unsigned BUS_SUM_W = 9;
  localparam int unsigned SUM_W = TILE_BYTES_W + 2;
  localparam int unsigned HEADROOM_W = BW_BUCKET_W + 1;
  localparam int unsigned NEXT_W = BW_BUCKET_W + 1;

  // Top-up steps inside each queue's 16-cycle slot of the 256-cycle period
  localparam logic [3:0] STEP_HEADROOM = 4'd0;
  localparam logic [3:0] STEP_CLAMP = 4'd1;

  typedef logic signed [BW_BUCKET_W-1:0] bucket_t;
  typedef logic signed [HEADROOM_W-1:0] headroom_t;
  typedef logic signed [NEXT_W-1:0] next_t;
  typedef logic [TILE_SUM_W-1:0] sum_t;
  typedef logic [BUS_SUM_W-1:0] bus_sum_t;

  localparam bucket_t BUCKET_FULL = bucket_t'(BW_DEPTH_MAX);
  localparam bucket_t BUCKET_FLOOR = -bucket_t'(BW_DEPTH_MAX);

  logic       [TICK_W-1:0] tick_r;
  itb_queue_t              tick_queue;
  logic       [       3:0] tick_step;
  headroom_t               headroom_r;
  headroom_t               headroom_nxt;
  bucket_t                 topup_r;
  bucket_t                 topup_nxt;
  logic       [QUEUES-1:0] add_r;
  logic       [QUEUES-1:0] add_nxt;

  sum_t       [QUEUES-1:0] tile_sum_r;
  sum_t       [QUEUES-1:0] tile_sum_nxt;
  bus_sum_t   [QUEUES-1:0] bus_sum_r;
  bus_sum_t   [QUEUES-1:0] bus_sum_nxt;
  bucket_t    [QUEUES-1:0] bucket_r;
  bucket_t    [QUEUES-1:0] bucket_nxt;
  itb_qos_t   [QUEUES-1:0] value_nxt;
  logic       [QUEUES-1:0] capped_nxt;

  // Charge sums of the cycle. The descriptor and record charges follow the
  // SoC's ARREADY and AWREADY through another unit, so they get a short adder of
  // their own and meet the tile charge only in the bucket update.
  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      sum_t     tile;
      bus_sum_t desc;
      bus_sum_t rec;
      tile = (i_charge_valid && (i_charge.queue == itb_queue_t'(q))) ? sum_t'(i_charge.bytes) : '0;
      desc = (i_desc_charge_valid && (i_desc_charge.queue == itb_queue_t'(q))) ?
          bus_sum_t'(i_desc_charge.bytes) : '0;
      rec = (i_rec_charge_valid && (i_rec_charge.queue == itb_queue_t'(q))) ?
          bus_sum_t'(i_rec_charge.bytes) : '0;
      tile_sum_nxt[q] = tile;
      bus_sum_nxt[q] = desc + rec;
    end
  end

  // Top-up steps
  assign tick_queue = tick_r[TICK_W-1-:QUEUE_W];
  assign tick_step  = tick_r[3:0];

  always_comb begin
    headroom_nxt = headroom_r;
    topup_nxt    = topup_r;
    if (tick_step == STEP_HEADROOM) begin
      headroom_nxt = headroom_t'(i_qcfg[tick_queue].bw_depth) - headroom_t'(bucket_r[tick_queue]);
    end
    if (tick_step == STEP_CLAMP) begin
      topup_nxt = bucket_t'(headroom_r);
      if (headroom_r > headroom_t'(i_qcfg[tick_queue].bw_rate)) begin
        topup_nxt = bucket_t'(i_qcfg[tick_queue].bw_rate);
      end
    end

    // A bucket in mode OFF is refilled to its depth behind the headroom's back,
    // so we drop the top-up when the mode is OFF in either step before the add,
    // or the bucket would leave OFF above its depth by up to the rate.
    if ((tick_step == STEP_HEADROOM) && (i_qcfg[tick_queue].qos_mode == QOS_OFF)) begin
      headroom_nxt = '0;
    end
    if ((tick_step == STEP_CLAMP) && (i_qcfg[tick_queue].qos_mode == QOS_OFF)) begin
      topup_nxt = '0;
    end
  end

  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      add_nxt[q] = (tick_step == STEP_CLAMP) && (tick_queue == itb_queue_t'(q));
    end
  end

  // Bucket update: one four-input add, then the floor. The sum stays above
  // -2**22 and below 2**21 (the registers store a depth of at most
  // BW_DEPTH_MAX), so bit 22 is its sign and the floor test needs
  // only the top three bits.
  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      next_t add;
      next_t next;
      add  = add_r[q] ? next_t'(topup_r) : '0;
      next = next_t'(bucket_r[q]) + add - next_t'(tile_sum_r[q]) - next_t'(bus_sum_r[q]);
      if (i_qcfg[q].qos_mode == QOS_OFF) begin
        bucket_nxt[q] = bucket_t'(i_qcfg[q].bw_depth);
      end else if (next[NEXT_W-1] && !(next[NEXT_W-2] && next[NEXT_W-3])) begin
        bucket_nxt[q] = BUCKET_FLOOR;
      end else begin
        bucket_nxt[q] = bucket_t'(next);
      end
    end
  end

  // QoS value and cap
  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      logic over;
      over = (i_qcfg[q].qos_mode != QOS_OFF) && bucket_r[q][BW_BUCKET_W-1];
      value_nxt[q] = over ? i_qcfg[q].qos_over : i_qcfg[q].qos_in;
      capped_nxt[q] = (i_qcfg[q].qos_mode == QOS_CAP) && bucket_r[q][BW_BUCKET_W-1];
    end
  end

  // State
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_r     <= '0;
      headroom_r <= '0;
      topup_r    <= '0;
      add_r      <= '0;
      tile_sum_r <= '0;
      bus_sum_r  <= '0;
      bucket_r   <= {QUEUES{BUCKET_FULL}};
      o_value    <= '0;
      o_capped   <= '0;
    end else begin
      tick_r     <= tick_r + 1'b1;
      headroom_r <= headroom_nxt;
      topup_r    <= topup_nxt;
      add_r      <= add_nxt;
      tile_sum_r <= tile_sum_nxt;
      bus_sum_r  <= bus_sum_nxt;
      bucket_r   <= bucket_nxt;
      o_value    <= value_nxt;
      o_capped   <= capped_nxt;
    end
  end

`ifndef SYNTHESIS
  logic      [QUEUES-1:0] over_ceiling;
  logic      [QUEUES-1:0] under_floor;
  logic      [QUEUES-1:0] value_wrong;
  logic      [QUEUES-1:0] capped_wrong;
  logic      [QUEUES-1:0] sum_wrong;
  logic      [QUEUES-1:0] step_wrong;
  logic      [QUEUES-1:0] mode_legal;
  logic      [QUEUES-1:0] depth_legal;
  bucket_t   [QUEUES-1:0] past_bucket;
  itb_qcfg_t [QUEUES-1:0] past_qcfg;
  logic                   past_valid_r;
  logic      [ SUM_W+1:0] events_r;
  logic      [ SUM_W+1:0] sums;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      past_valid_r <= 1'b0;
      past_bucket  <= '0;
      past_qcfg    <= '0;
      events_r     <= '0;
    end else begin
      past_valid_r <= 1'b1;
      past_bucket <= bucket_r;
      past_qcfg <= i_qcfg;
      events_r     <= (i_charge_valid ? (SUM_W + 2)'(i_charge.bytes) : '0) +
          (i_desc_charge_valid ? (SUM_W + 2)'(i_desc_charge.bytes) : '0) +
          (i_rec_charge_valid ? (SUM_W + 2)'(i_rec_charge.bytes) : '0);
    end
  end

  always_comb begin
    sums = '0;
    for (int q = 0; q < QUEUES; q++) begin
      logic [SUM_W+1:0] expected;
      logic past_over;
      sums = sums + (SUM_W + 2)'(tile_sum_r[q]) + (SUM_W + 2)'(bus_sum_r[q]);
      over_ceiling[q] = bucket_r[q] > BUCKET_FULL;
      under_floor[q] = bucket_r[q] < BUCKET_FLOOR;
      past_over = (past_qcfg[q].qos_mode != QOS_OFF) && (past_bucket[q] < 0);
      value_wrong[q] = past_valid_r &&
          (o_value[q] != (past_over ? past_qcfg[q].qos_over : past_qcfg[q].qos_in));
      capped_wrong[q] = past_valid_r &&
          (o_capped[q] != ((past_qcfg[q].qos_mode == QOS_CAP) && (past_bucket[q] < 0)));
      expected = '0;
      if (i_charge_valid && i_charge.queue == itb_queue_t'(q))
        expected += (SUM_W + 2)'(i_charge.bytes);
      if (i_desc_charge_valid && i_desc_charge.queue == itb_queue_t'(q)) begin
        expected += (SUM_W + 2)'(i_desc_charge.bytes);
      end
      if (i_rec_charge_valid && i_rec_charge.queue == itb_queue_t'(q)) begin
        expected += (SUM_W + 2)'(i_rec_charge.bytes);
      end
      sum_wrong[q]   = (SUM_W + 2)'(tile_sum_nxt[q]) + (SUM_W + 2)'(bus_sum_nxt[q]) != expected;
      step_wrong[q]  = add_r[q] != (tick_r == TICK_W'(16 * q + 2));
      mode_legal[q]  = i_qcfg[q].qos_mode inside {QOS_OFF, QOS_MARK, QOS_CAP};
      depth_legal[q] = i_qcfg[q].bw_depth <= BW_DEPTH_W'(BW_DEPTH_MAX);
    end
  end

  a_bucket_ceiling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) over_ceiling == '0);
  a_bucket_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) under_floor == '0);
  a_value :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) value_wrong == '0);
  a_capped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) capped_wrong == '0);
  a_charge_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sum_wrong == '0);
  a_charge_total :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) past_valid_r |-> sums == events_r);
  a_topup_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_wrong == '0);
  a_mode_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mode_legal == '1);
  a_depth_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) depth_legal == '1);
`endif

endmodule
