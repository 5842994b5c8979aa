// Tile scheduler. Real-time queues whose token bucket is not negative win over
// best-effort ones by strict priority, and inside each class the queues share by
// deficit round robin in bytes. We pick from registered state every cycle and show
// the pick a cycle later, masked by the live eligible bits, so a grant drops as
// soon as its queue stops being eligible. A best-effort queue whose ring still
// holds work keeps every refill of its class while it has no tile and keeps the
// turn while its deficit is positive, and one whose ring is empty holds less
// than five quanta. A best-effort queue that holds credit while its next job is
// on the way to the walker holds back the class refill for up to HOLD_CYCLES
// cycles, so the others do not outrun it meanwhile. A queue capped by its byte
// bucket counts as having no tile at all unless its next grant is a marker.
module itb_sched
  import itb_pkg::*;
#(
    parameter int unsigned HOLD_CYCLES = 1536
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Only the ring state, class, weight, cap mode and the token fields are used here.
    input  itb_qcfg_t   [QUEUES-1:0] i_qcfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        [QUEUES-1:0] i_backlog,
    input  logic        [QUEUES-1:0] i_eligible,
    input  logic        [QUEUES-1:0] i_fence_wait,
    input  itb_qstat_t  [QUEUES-1:0] i_qstat,
    input  logic        [QUEUES-1:0] i_unwalked,
    input  logic        [QUEUES-1:0] i_capped,
    input  logic        [QUEUES-1:0] i_marker,
    output logic                     o_grant_valid,
    input  logic                     i_grant_ready,
    output itb_queue_t               o_grant_queue,
    input  logic                     i_charge_valid,
    input  itb_charge_t              i_charge
);

  localparam int unsigned CHARGE_W = TILE_BYTES_W + 1;
  localparam int unsigned DEFICIT_W = TILE_BYTES_W + 4;
  localparam int unsigned QUANTUM_SHIFT = 10;
  localparam int unsigned BANK_SHIFT = QUANTUM_SHIFT + 2;
  localparam int unsigned BANKED_W = DEFICIT_W - 1 - BANK_SHIFT;
  localparam int unsigned CEILING_BIT = DEFICIT_W - 2;
  localparam int unsigned BUCKET_W = TOKEN_W + 2;
  localparam int unsigned TICK_W = 8;
  localparam int unsigned HOLD_W = $clog2(HOLD_CYCLES + 1);

  // Top-up steps inside each queue's 16-cycle slot of the 256-cycle period
  localparam logic [3:0] STEP_HEADROOM = 4'd0;
  localparam logic [3:0] STEP_CLAMP = 4'd1;
  localparam logic [3:0] STEP_ADD = 4'd2;

  typedef logic signed [DEFICIT_W-1:0] deficit_t;
  typedef logic signed [BUCKET_W-1:0] bucket_t;
  typedef logic [WEIGHT_W-1:0] weight_t;

  deficit_t   [QUEUES-1:0] deficit_r;
  deficit_t   [QUEUES-1:0] deficit_nxt;
  bucket_t    [QUEUES-1:0] bucket_r;
  bucket_t    [QUEUES-1:0] bucket_nxt;
  logic       [QUEUES-1:0] pending_r;
  logic       [QUEUES-1:0] pending_nxt;
  logic       [QUEUES-1:0] refill_r;
  logic       [QUEUES-1:0] refill_nxt;
  logic       [QUEUES-1:0] ring_r;
  logic       [QUEUES-1:0] ring_nxt;
  weight_t    [QUEUES-1:0] weight_r;
  logic                    refill_rt_r;
  logic                    refill_be_r;
  logic                    filled_r;
  logic       [HOLD_W-1:0] hold_count_r;
  logic       [HOLD_W-1:0] hold_count_nxt;
  logic                    be_hold_r;
  logic                    be_hold_nxt;

  logic       [TICK_W-1:0] tick_r;
  bucket_t                 topup_r;
  bucket_t                 topup_nxt;
  itb_queue_t              tick_queue;
  logic       [       3:0] tick_step;

  logic                    pick_valid_r;
  itb_queue_t              pick_queue_r;
  logic                    pick_rt_r;
  logic       [QUEUES-1:0] pick_select_nxt;
  logic       [QUEUES-1:0] armed_r;
  logic                    pick_valid_nxt;
  itb_queue_t              pick_queue_nxt;
  logic                    pick_rt_nxt;
  itb_queue_t              rt_pointer_r;
  itb_queue_t              be_pointer_r;

  logic       [QUEUES-1:0] rt_class;
  logic       [QUEUES-1:0] positive;
  logic       [QUEUES-1:0] positive_r;
  logic       [QUEUES-1:0] positive_nxt;
  logic       [QUEUES-1:0] banked;
  logic       [QUEUES-1:0] below_ceiling;
  logic       [QUEUES-1:0] clamp;
  logic       [QUEUES-1:0] accept_now;
  logic       [QUEUES-1:0] charge_now;
  logic       [QUEUES-1:0] candidate;
  logic       [QUEUES-1:0] rt_candidate;
  logic       [QUEUES-1:0] be_candidate;
  logic       [QUEUES-1:0] rt_backlog;
  logic       [QUEUES-1:0] be_backlog;
  logic       [QUEUES-1:0] rt_waiting;
  logic                    need_rt;
  logic                    need_be;
  logic                    due_be;
  logic       [QUEUES-1:0] be_waiting;
  logic                    hold_step;
  logic                    hold_last;
  logic                    hold_end;
  logic       [QUEUES-1:0] hold_used_r;
  logic       [QUEUES-1:0] hold_used_nxt;
  logic                    rt_charging;
  logic                    rt_hold;
  logic                    accept;
  logic       [QUEUES-1:0] held;
  logic       [QUEUES-1:0] work;
  logic       [QUEUES-1:0] cap_mode;
  logic       [QUEUES-1:0] settle;
  logic       [QUEUES-1:0] settle_r;

  // Round-robin pick: the first set bit at or after the pointer, wrapping
  function automatic itb_queue_t first_set(logic [QUEUES-1:0] vector);
    itb_queue_t index;
    index = '0;
    for (int q = QUEUES - 1; q >= 0; q--) begin
      if (vector[q]) index = itb_queue_t'(q);
    end
    return index;
  endfunction

  function automatic itb_queue_t rr_pick(logic [QUEUES-1:0] request, itb_queue_t pointer);
    logic [QUEUES-1:0] upper;
    upper = request & ~((QUEUES'(1) << pointer) - QUEUES'(1));
    return (|upper) ? first_set(upper) : first_set(request);
  endfunction

  // Per-queue view of the registered state
  assign accept = o_grant_valid && i_grant_ready;

  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      rt_class[q] = i_qcfg[q].rt && !bucket_r[q][BUCKET_W-1];
      banked[q]     = !deficit_r[q][DEFICIT_W-1] &&
          (deficit_r[q][DEFICIT_W-2:BANK_SHIFT] >= BANKED_W'(i_qcfg[q].weight));
      below_ceiling[q] = deficit_r[q][DEFICIT_W-1] || !deficit_r[q][CEILING_BIT];
      accept_now[q] = accept && (o_grant_queue == itb_queue_t'(q));
      charge_now[q] = i_charge_valid && (i_charge.queue == itb_queue_t'(q));
      cap_mode[q] = i_qcfg[q].qos_mode == QOS_CAP;
    end
  end

  // Cap. Both inputs are registered, so a capped queue is dropped from the pick
  // and the grant output stays as short as before. A queue whose next grant is a
  // marker is not held, so a finished or aborted job always retires. The bucket
  // sees a tile charge two cycles after the charge pulse, so a queue in mode CAP
  // sits out one more cycle after each charge, or the pick could grant a second
  // tile on a bucket that the first one has already emptied.
  assign held   = i_capped & ~i_marker;
  assign work   = i_backlog & ~held;
  assign settle = settle_r & cap_mode & ~i_marker;

  assign candidate    = i_eligible & work & positive & ~pending_r & ~accept_now & ~settle;
  assign rt_candidate = candidate & rt_class;
  assign be_candidate = candidate & ~rt_class;
  assign rt_backlog   = work & ~i_fence_wait & rt_class;
  assign be_backlog   = work & ~i_fence_wait & ~rt_class;

  // Class refill, every backlogged queue of the class at once. The decision is
  // registered and applied a cycle later, so we skip the cycle after a refill to
  // avoid adding the quantum twice, also when the queue changes class in between.
  // A queue at a tile fence is refilled only when its deficit is spent, so it
  // never gathers more than one quantum.
  assign need_rt = (|rt_backlog) && !(|(rt_backlog & positive)) && !refill_rt_r;
  assign due_be  = (|be_backlog) && !(|(be_backlog & positive)) && !refill_be_r;
  assign need_be = due_be && !be_hold_r;

  // Best-effort hold. A queue between two jobs has no tile to spend its credit
  // on, so a refill now would let the others run ahead of it, most often the
  // largest weight, whose jobs end most often. The refill waits while such a
  // queue holds credit, for at most HOLD_CYCLES cycles in a row. When the hold
  // runs out, every queue loses the right to hold until its next charge,
  // because a queue whose writes never return must cost the others only once.
  // The limit covers a write response, the next descriptor and its first read.
  // The decision is registered, so it acts a cycle late, which only moves a
  // refill by a cycle. A real-time queue never holds and the real-time refill
  // never waits.
  //
  // Only a job the walker has not finished counts. The last job of a ring
  // stays in it until its record, long after its end-of-job marker, and no
  // tile can come from it in that time.
  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      be_waiting[q] = !i_qcfg[q].rt && i_unwalked[q] && positive[q] && !i_backlog[q] &&
          !hold_used_r[q] && !held[q];
    end
  end

  assign hold_step = due_be && be_hold_r;
  assign hold_last = hold_count_r == HOLD_W'(HOLD_CYCLES - 1);
  assign hold_end  = hold_step && hold_last;

  always_comb begin
    hold_count_nxt = '0;
    if (be_hold_r) hold_count_nxt = hold_step ? hold_count_r + 1'b1 : hold_count_r;
    if (hold_end) hold_count_nxt = '0;
  end

  assign be_hold_nxt = (|be_waiting) && !hold_end;

  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      hold_used_nxt[q] = hold_used_r[q] || hold_end;
      if (charge_now[q]) hold_used_nxt[q] = 1'b0;
    end
  end

  // Ring state, a cycle late. The ring holds work from the doorbell until the
  // record of its last job, and a halted or disabled queue counts as empty,
  // because it would otherwise bank without end.
  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      ring_nxt[q] = i_qcfg[q].enable && (i_qcfg[q].tail != i_qstat[q].head) &&
          (i_qstat[q].state != JS_HALT);
    end
  end

  // A best-effort queue without tiles neither blocks a refill nor would take
  // one otherwise, so the rounds that fall due while it waits for its next job
  // would be lost, most often by the largest weight, which ends jobs most often.
  // While its ring holds work it takes every refill up to 256 KB, a ceiling
  // only a stalled queue reaches, and with an empty ring it takes them below
  // four quanta. Real-time queues bank nothing, because credit banked from
  // real-time refills would be spent in the best-effort class once the token
  // bucket runs dry. The bank test reads only the deficit bits from four quanta
  // of weight 1 up, because the low bits lie on the grant output path.
  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      logic idle_take;
      idle_take = !i_qcfg[q].rt && (ring_r[q] ? below_ceiling[q] : !banked[q]);
      refill_nxt[q] = (i_backlog[q] ? !positive[q] : idle_take) && !refill_r[q] && !held[q] &&
          (rt_class[q] ? need_rt : need_be);
    end
  end

  // A bank at or above four quanta is cut to exactly four quanta once the ring
  // is empty, and at a WEIGHT write in quanta of the new weight, so a lowered
  // weight cannot leave a queue with many of its new quanta.
  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      clamp[q] = banked[q] && (!ring_r[q] || (weight_r[q] != i_qcfg[q].weight));
    end
  end

  // A real-time queue that waits for a refill holds off the best-effort class,
  // also while the refill itself waits for charges. A real-time queue that waits
  // for its own charge does not, so the walker is not left idle. A queue that
  // sits out the cycle after its charge under the cap counts as charging, or
  // a best-effort tile would slip in ahead of it.
  assign rt_waiting = i_eligible & rt_backlog & ~pending_r;
  assign rt_charging = (|(rt_backlog & positive)) &&
      !(|(rt_backlog & positive & ~pending_r & ~settle));
  assign rt_hold = (|rt_waiting) && (need_rt || refill_rt_r || rt_charging);

  // Pick
  always_comb begin
    pick_valid_nxt = 1'b0;
    pick_queue_nxt = '0;
    pick_rt_nxt    = 1'b0;
    if (|rt_candidate) begin
      pick_valid_nxt = 1'b1;
      pick_queue_nxt = rr_pick(rt_candidate, rt_pointer_r);
      pick_rt_nxt    = 1'b1;
    end else if (!rt_hold && (|be_candidate)) begin
      pick_valid_nxt = 1'b1;
      pick_queue_nxt = rr_pick(be_candidate, be_pointer_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= 1'b0;
      pick_queue_r <= '0;
      pick_rt_r    <= 1'b0;
      armed_r      <= '0;
      rt_pointer_r <= '0;
      be_pointer_r <= '0;
    end else begin
      pick_valid_r <= pick_valid_nxt;
      pick_queue_r <= pick_queue_nxt;
      pick_rt_r    <= pick_rt_nxt;
      armed_r      <= pick_select_nxt & ~pending_nxt & positive_nxt;
      // A best-effort queue keeps the turn until its deficit is spent, so a
      // bank is spent before the weights of the others count again. Real-time
      // queues bank nothing and move on after every tile.
      if (accept && pick_rt_r) rt_pointer_r <= o_grant_queue + 1'b1;
      if (accept && !pick_rt_r) be_pointer_r <= o_grant_queue;
    end
  end

  // The grant masks a one-hot copy of the pick, already masked with the
  // pending and positive flags of the same cycle, so only the live eligible bits
  // are left on the output path. A mux on the queue number after the deficit
  // test missed the output budget, and so did the mask with all four terms.
  assign pick_select_nxt = pick_valid_nxt ? (QUEUES'(1) << pick_queue_nxt) : '0;
  assign o_grant_valid   = i_rst_n && (|(armed_r & i_eligible));
  assign o_grant_queue   = pick_queue_r;

  // Outstanding charge. The walker charges every grant it takes, markers with
  // zero bytes, and a queue that goes idle drops the wait.
  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      pending_nxt[q] = pending_r[q];
      if (accept_now[q]) pending_nxt[q] = 1'b1;
      else if (charge_now[q] || !i_backlog[q]) pending_nxt[q] = 1'b0;
    end
  end

  // Deficits. An idle queue keeps its deficit, credit and debt alike. A queue
  // with a stream of short jobs goes idle between every two of them, and
  // forgiving its last tile's overdraw would favour the small weights. Only a
  // marker's zero charge can arrive while the queue is idle. A clamp wins over a
  // refill that lands with it.
  //
  // The positive flags are registered beside the deficits, because the test on
  // the deficit register missed the output budget of the grant. The zero test
  // compares the operands of the subtraction so that it does not wait for the
  // difference.
  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      deficit_t charge;
      deficit_t quantum;
      deficit_t base;
      charge = (charge_now[q] && i_backlog[q]) ? deficit_t'(i_charge.bytes) : '0;
      quantum = refill_r[q] ? deficit_t'({i_qcfg[q].weight, QUANTUM_SHIFT'(0)}) : '0;
      base = clamp[q] ? deficit_t'({i_qcfg[q].weight, BANK_SHIFT'(0)}) : deficit_r[q] + quantum;
      deficit_nxt[q] = base - charge;
      positive_nxt[q] = !deficit_nxt[q][DEFICIT_W-1] && (base != charge);
    end
  end

  assign positive   = positive_r;

  // Token top-up, one queue per 16-cycle slot: headroom, clamp to the rate, add.
  // Charges between the steps only lower the bucket, so it never passes its depth,
  // and a depth lowered by software pulls the bucket down at the next top-up.
  assign tick_queue = tick_r[TICK_W-1-:QUEUE_W];
  assign tick_step  = tick_r[3:0];

  always_comb begin
    topup_nxt = topup_r;
    case (tick_step)
      STEP_HEADROOM: topup_nxt = bucket_t'(i_qcfg[tick_queue].tok_depth) - bucket_r[tick_queue];
      STEP_CLAMP:
      if (topup_r > bucket_t'(i_qcfg[tick_queue].tok_rate)) begin
        topup_nxt = bucket_t'(i_qcfg[tick_queue].tok_rate);
      end
      default: ;
    endcase
  end

  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      bucket_t add;
      bucket_t charge;
      add = ((tick_step == STEP_ADD) && (tick_queue == itb_queue_t'(q))) ? topup_r : '0;
      charge = (charge_now[q] && i_qcfg[q].rt) ? bucket_t'(i_charge.bytes) : '0;
      bucket_nxt[q] = bucket_r[q] + add - charge;
    end
  end

  // State
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_r       <= '0;
      topup_r      <= '0;
      refill_r     <= '0;
      ring_r       <= '0;
      weight_r     <= '0;
      refill_rt_r  <= 1'b0;
      refill_be_r  <= 1'b0;
      pending_r    <= '0;
      settle_r     <= '0;
      positive_r   <= '0;
      filled_r     <= 1'b0;
      hold_count_r <= '0;
      hold_used_r  <= '0;
      be_hold_r    <= 1'b0;
      bucket_r     <= '0;
      deficit_r    <= '0;
    end else begin
      tick_r   <= tick_r + 1'b1;
      topup_r  <= topup_nxt;
      refill_r <= refill_nxt;
      ring_r   <= ring_nxt;
      for (int q = 0; q < QUEUES; q++) weight_r[q] <= i_qcfg[q].weight;
      refill_rt_r  <= need_rt;
      refill_be_r  <= need_be;
      pending_r    <= pending_nxt;
      settle_r     <= charge_now;
      deficit_r    <= deficit_nxt;
      positive_r   <= positive_nxt;
      bucket_r     <= bucket_nxt;
      filled_r     <= 1'b1;
      hold_count_r <= hold_count_nxt;
      hold_used_r  <= hold_used_nxt;
      be_hold_r    <= be_hold_nxt;

      // Buckets start full from the depth seen in the first cycle after reset,
      // when the queue registers are known to hold their own reset values.
      if (!filled_r) begin
        for (int q = 0; q < QUEUES; q++) bucket_r[q] <= bucket_t'(i_qcfg[q].tok_depth);
      end
    end
  end

`ifndef SYNTHESIS
  logic [QUEUES-1:0] deficit_low;
  logic [QUEUES-1:0] weight_set;
  logic [QUEUES-1:0] backlog_r;
  logic [QUEUES-1:0] deficit_high;
  logic [QUEUES-1:0] ring_empty_r;
  logic [QUEUES-1:0] empty_over_cap;
  logic [QUEUES-1:0] deficit_positive;
  logic [QUEUES-1:0] held_r;
  logic [QUEUES-1:0] blocked_r;

  // Backlog at the refill decision, cap at the pick
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      backlog_r <= '0;
      ring_empty_r <= '0;
      held_r <= '0;
      blocked_r <= '0;
    end else begin
      backlog_r <= i_backlog;
      ring_empty_r <= ~ring_r;
      held_r <= held;
      blocked_r <= held | settle;
    end
  end

  // Below five quanta of the weight at the last decision once the ring has
  // been empty for a cycle, and below the ceiling plus a quantum of the largest
  // weight the field holds
  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      deficit_t cap;
      cap = deficit_t'({weight_r[q], QUANTUM_SHIFT'(0)}) * deficit_t'(5);
      deficit_high[q] = deficit_r[q] >=
          deficit_t'((1 << CEILING_BIT) + ((1 << WEIGHT_W) << QUANTUM_SHIFT));
      empty_over_cap[q] = ring_empty_r[q] && !ring_r[q] && (deficit_r[q] >= cap) &&
          (deficit_r[q] > 0);
    end
  end

  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      weight_set[q] = |i_qcfg[q].weight;
      deficit_low[q] = deficit_r[q] < -deficit_t'(3 << CHARGE_W);
      deficit_positive[q] = deficit_r[q] > 0;
    end
  end

  a_grant_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_grant_valid |-> i_eligible[o_grant_queue] && i_backlog[o_grant_queue]);
  a_grant_uncharged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_grant_valid |-> !pending_r[o_grant_queue]);
  a_grant_not_fenced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_grant_valid |-> !i_fence_wait[o_grant_queue]);
  a_fenced_no_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (|(be_backlog & ~positive)) && !(|(be_backlog & positive)) && !refill_be_r && !be_hold_r
      |-> need_be);
  a_hold_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      be_hold_r |-> hold_count_r < HOLD_W'(HOLD_CYCLES));
  a_refill_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      refill_r != '0 |-> (refill_r & positive & backlog_r) == '0);
  a_pick_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      armed_r == ((pick_valid_r ? (QUEUES'(1) << pick_queue_r) : '0) & ~pending_r & positive));
  a_grant_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_grant_valid |-> positive[o_grant_queue]);
  a_rt_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_valid_nxt && !pick_rt_nxt |-> !(|rt_candidate));
  a_refill_spent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (|refill_nxt) |-> !(|(refill_nxt & i_backlog & positive)) &&
      !(|(refill_nxt & banked & ~ring_r)) && !(|(refill_nxt & ~below_ceiling)));
  a_deficit_ceiling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) deficit_high == '0);
  a_empty_ring_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) empty_over_cap == '0);
  a_positive_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) positive == deficit_positive);
  a_deficit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) deficit_low == '0);
  a_weight_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_backlog & ~weight_set) == '0);
  // A capped queue gets no tile and no refill and holds nothing back
  a_grant_not_capped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_grant_valid |-> !blocked_r[o_grant_queue]);
  a_capped_no_refill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (refill_r & held_r) == '0);
  a_capped_no_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (be_waiting & held) == '0);
  a_capped_no_claim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((rt_backlog | be_backlog | rt_waiting) & held) == '0);
  a_reset_quiet :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_grant_valid);
`endif

endmodule
