// Byte bucket of itb_qos against a model of the bucket, for one watched queue
module itb_qos_props
  import itb_pkg::*;
(
    input logic                         i_clk,
    input logic                         i_rst_n,
    input itb_qcfg_t       [QUEUES-1:0] i_qcfg,
    input logic                         i_charge_valid,
    input itb_charge_t                  i_charge,
    input logic                         i_desc_charge_valid,
    input itb_bus_charge_t              i_desc_charge,
    input logic                         i_rec_charge_valid,
    input itb_bus_charge_t              i_rec_charge,
    input itb_queue_t                   i_watch
);

  localparam int unsigned MODEL_W = BW_BUCKET_W + 2;
  localparam int unsigned RATE_MAX = (1 << BW_RATE_W) - 1;

  typedef logic signed [MODEL_W-1:0] model_t;

  localparam model_t FULL = model_t'(BW_DEPTH_MAX);
  localparam model_t FLOOR = -model_t'(BW_DEPTH_MAX);

  itb_qos_t [QUEUES-1:0] value;
  logic     [QUEUES-1:0] capped;

  itb_qos u_qos (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_qcfg             (i_qcfg),
      .i_charge_valid     (i_charge_valid),
      .i_charge           (i_charge),
      .i_desc_charge_valid(i_desc_charge_valid),
      .i_desc_charge      (i_desc_charge),
      .i_rec_charge_valid (i_rec_charge_valid),
      .i_rec_charge       (i_rec_charge),
      .o_value            (value),
      .o_capped           (capped)
  );

  // Watched queue's registers
  itb_qcfg_t     config_now;
  itb_qos_mode_e mode;
  model_t        depth;
  model_t        rate;
  model_t        bucket;

  assign config_now = i_qcfg[i_watch];
  assign mode       = config_now.qos_mode;
  assign depth      = model_t'(config_now.bw_depth);
  assign rate       = model_t'(config_now.bw_rate);
  assign bucket     = model_t'(u_qos.bucket_r[i_watch]);

  // Charge of the cycle before: every event of the watched queue, added one by one
  model_t charge_r;
  model_t events;

  always_comb begin
    events = '0;
    if (i_charge_valid && (i_charge.queue == i_watch)) events = events + model_t'(i_charge.bytes);
    if (i_desc_charge_valid && (i_desc_charge.queue == i_watch)) begin
      events = events + model_t'(i_desc_charge.bytes);
    end
    if (i_rec_charge_valid && (i_rec_charge.queue == i_watch)) begin
      events = events + model_t'(i_rec_charge.bytes);
    end
  end

  // Top-up in tick 16q+2: headroom from the bucket two cycles before, clamped to
  // the rate of the cycle before, and nothing when the mode was OFF in either
  logic   [7:0] tick_r;
  logic         headroom_step;
  logic         clamp_step;
  logic         add_step;
  model_t       headroom_r;
  model_t       topup_r;
  model_t       topup;

  assign headroom_step = tick_r == {i_watch, 4'd0};
  assign clamp_step    = tick_r == {i_watch, 4'd1};
  assign add_step      = tick_r == {i_watch, 4'd2};
  assign topup         = add_step ? topup_r : '0;

  // Model of the bucket: the sum of every charge and top-up, from the depth
  // whenever the mode is OFF, saturating at the floor
  model_t shadow_r;
  model_t shadow_sum;

  assign shadow_sum = shadow_r + topup - charge_r;

  // Mode and depth of the cycles before, sign of the bucket and the QoS fields
  // of the cycle before
  itb_qos_mode_e mode_1_r;
  itb_qos_mode_e mode_2_r;
  model_t        depth_1_r;
  model_t        depth_2_r;
  logic          negative_1_r;
  itb_qos_t      qos_in_1_r;
  itb_qos_t      qos_over_1_r;
  model_t        ceiling_r;
  logic          settled_r;
  logic          past_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_r       <= '0;
      headroom_r   <= '0;
      topup_r      <= '0;
      charge_r     <= '0;
      shadow_r     <= FULL;
      ceiling_r    <= FULL;
      mode_1_r     <= QOS_OFF;
      mode_2_r     <= QOS_OFF;
      depth_1_r    <= '0;
      depth_2_r    <= '0;
      negative_1_r <= 1'b0;
      qos_in_1_r   <= '0;
      qos_over_1_r <= '0;
      settled_r    <= 1'b0;
      past_r       <= 1'b0;
    end else begin
      tick_r <= tick_r + 1'b1;
      if (headroom_step) headroom_r <= (mode == QOS_OFF) ? '0 : depth - shadow_r;
      if (clamp_step) topup_r <= (mode == QOS_OFF) ? '0 : (headroom_r > rate) ? rate : headroom_r;
      charge_r <= events;
      if (mode == QOS_OFF) shadow_r <= depth;
      else if (shadow_sum < FLOOR) shadow_r <= FLOOR;
      else shadow_r <= shadow_sum;
      mode_1_r     <= mode;
      mode_2_r     <= mode_1_r;
      depth_1_r    <= depth;
      depth_2_r    <= depth_1_r;
      negative_1_r <= bucket < 0;
      qos_in_1_r   <= config_now.qos_in;
      qos_over_1_r <= config_now.qos_over;
      past_r       <= 1'b1;

      // Depth that the bucket was last filled or topped up against. A top-up
      // with the mode on through its three cycles fills to the depth of its
      // headroom step, and one with OFF in them adds nothing.
      if (mode == QOS_OFF) ceiling_r <= depth;
      else if (add_step && (mode_1_r != QOS_OFF) && (mode_2_r != QOS_OFF)) ceiling_r <= depth_2_r;
      settled_r <= add_step && (mode != QOS_OFF) && (mode_1_r != QOS_OFF) &&
          (mode_2_r != QOS_OFF) && (depth == depth_1_r) && (depth_1_r == depth_2_r);
    end
  end

  // Checks
  logic model_match;
  logic above_full;
  logic above_ceiling;
  logic below_floor;
  logic above_depth;
  logic capped_wrong;
  logic value_wrong;
  logic charge_match;
  logic steps_match;

  assign model_match = bucket == shadow_r;
  assign above_full = bucket > FULL;
  assign above_ceiling = bucket > ceiling_r;
  assign below_floor = bucket < FLOOR;
  assign above_depth = settled_r && (bucket > depth_1_r);
  assign capped_wrong = past_r && (capped[i_watch] != ((mode_1_r == QOS_CAP) && negative_1_r));
  assign value_wrong = past_r && (value[i_watch] !=
      (((mode_1_r != QOS_OFF) && negative_1_r) ? qos_over_1_r : qos_in_1_r));

  // Helpers for the induction: the unit's pipeline against the model's, and the
  // headroom against the bucket between the steps of a top-up
  logic headroom_bound;
  logic topup_bound;
  logic off_bound;
  logic depth_bound;

  assign headroom_bound = !clamp_step || (mode_1_r == QOS_OFF) || (bucket + headroom_r <= depth_1_r);
  assign topup_bound = !add_step || (mode_1_r == QOS_OFF) || (mode_2_r == QOS_OFF) ||
      (bucket + topup_r <= depth_2_r);
  assign off_bound = (!clamp_step || (mode_1_r != QOS_OFF) || (headroom_r == 0)) &&
      (!add_step || ((mode_1_r != QOS_OFF) && (mode_2_r != QOS_OFF)) || (topup_r == 0));
  assign depth_bound = (depth_1_r <= FULL) && (depth_2_r <= FULL) && (depth_1_r >= 0) &&
      (depth_2_r >= 0) && (ceiling_r <= FULL) && (ceiling_r >= 0) &&
      (!add_step || (topup_r <= model_t'(RATE_MAX)));
  assign charge_match = model_t'(u_qos.tile_sum_r[i_watch]) + model_t'(u_qos.bus_sum_r[i_watch]) ==
      charge_r;
  assign steps_match = (u_qos.tick_r == tick_r) && (u_qos.add_r[i_watch] == add_step) &&
      (!clamp_step || (model_t'(u_qos.headroom_r) == headroom_r)) &&
      (!add_step || (model_t'(u_qos.topup_r) == topup_r));

`ifdef FORMAL
  // Reset in the first cycle, a fixed watched queue, and the register contract:
  // the depth is stored at most BW_DEPTH_MAX and MODE 3 is stored as CAP
  logic init_r;

  initial init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  always @(posedge i_clk) begin
    if (!init_r) assume (i_watch == $past(i_watch));
  end

  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      assume (i_qcfg[q].bw_depth <= BW_DEPTH_W'(BW_DEPTH_MAX));
      assume (i_qcfg[q].qos_mode != 2'd3);
    end
  end

  always_comb begin
    if (i_rst_n && !init_r) begin
      assert (model_match);
      assert (!above_full);
      assert (!above_ceiling);
      assert (!below_floor);
      assert (!above_depth);
      assert (!capped_wrong);
      assert (!value_wrong);
      assert (charge_match);
      assert (steps_match);
      assert (headroom_bound);
      assert (topup_bound);
      assert (off_bound);
      assert (depth_bound);
    end
  end
`endif

`ifdef VERILATOR
  // Concurrent copies
  p_model_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) model_match);
  p_bucket_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !above_full);
  p_bucket_ceiling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !above_ceiling);
  p_bucket_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !below_floor);
  p_bucket_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !above_depth);
  p_capped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !capped_wrong);
  p_value :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !value_wrong);
  p_charge_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) charge_match);
  p_steps_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) steps_match);
  p_headroom_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) headroom_bound);
  p_topup_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) topup_bound);
  p_off_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) off_bound);
  p_depth_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) depth_bound);
`endif

endmodule
