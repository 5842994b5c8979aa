// Grant legality, deficit caps and single-queue progress of itb_sched, beside queues held at a tile fence or capped
module itb_sched_props
  import itb_pkg::*;
#(
    parameter bit PROGRESS = 1'b0,
    parameter bit CAP = 1'b0,
    parameter int unsigned CHARGE_DELAY = 4,
    parameter int unsigned GRANT_BOUND = 8,
    parameter int unsigned HOLD_CYCLES = 1024
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input itb_qcfg_t   [QUEUES-1:0] i_qcfg,
    input logic        [QUEUES-1:0] i_backlog,
    input logic        [QUEUES-1:0] i_eligible,
    input logic        [QUEUES-1:0] i_fence_wait,
    input itb_qstat_t  [QUEUES-1:0] i_qstat,
    input logic        [QUEUES-1:0] i_unwalked,
    input logic        [QUEUES-1:0] i_capped,
    input logic        [QUEUES-1:0] i_marker,
    input logic                     i_grant_ready,
    input logic                     i_charge_valid,
    input itb_charge_t              i_charge,
    input itb_queue_t               i_target
);

  localparam int unsigned QUANTUM_SHIFT = 10;
  localparam int unsigned DELAY_W = $clog2(CHARGE_DELAY + 1);
  localparam int unsigned DEFICIT_W = TILE_BYTES_W + 4;
  localparam int unsigned CEILING = 1 << (DEFICIT_W - 2);

  logic        [QUEUES-1:0] backlog;
  logic        [QUEUES-1:0] eligible;
  logic        [QUEUES-1:0] fence_wait;
  logic                     grant_ready;
  logic        [QUEUES-1:0] capped;
  logic                     grant_valid;
  itb_queue_t               grant_queue;
  logic                     accept;
  logic                     charge_valid;
  itb_charge_t              charge;

  // The walker's eligible bits are a subset of its backlog bits, and a queue at
  // a tile fence is backlogged but never eligible. Progress runs let any other
  // queue sit at a fence, with whatever deficit it had, or go idle, and be
  // capped or not, while the target is never capped.
  always_comb begin
    if (PROGRESS) begin
      capped      = i_capped & ~(QUEUES'(1) << i_target);
      fence_wait  = i_fence_wait & ~(QUEUES'(1) << i_target);
      backlog     = (QUEUES'(1) << i_target) | fence_wait;
      eligible    = QUEUES'(1) << i_target;
      grant_ready = 1'b1;
    end else begin
      capped      = i_capped;
      fence_wait  = i_fence_wait & i_backlog;
      backlog     = i_backlog;
      eligible    = i_eligible & i_backlog & ~fence_wait;
      grant_ready = i_grant_ready;
    end
  end

  itb_sched #(
      .HOLD_CYCLES(HOLD_CYCLES)
  ) u_sched (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_qcfg        (i_qcfg),
      .i_backlog     (backlog),
      .i_eligible    (eligible),
      .i_fence_wait  (fence_wait),
      .i_qstat       (i_qstat),
      .i_unwalked    (i_unwalked),
      .i_capped      (capped),
      .i_marker      (i_marker),
      .o_grant_valid (grant_valid),
      .i_grant_ready (grant_ready),
      .o_grant_queue (grant_queue),
      .i_charge_valid(charge_valid),
      .i_charge      (charge)
  );

  assign accept = grant_valid && grant_ready;

  // Progress runs charge each tile within CHARGE_DELAY cycles of its grant, by at
  // most the queue's quantum, as the walker does at dispatch.
  logic               charge_due_r;
  logic [DELAY_W-1:0] charge_wait_r;
  logic               charge_now;
  logic [       16:0] quantum;
  logic [ QUEUES-1:0] owed_r;

  assign quantum    = 17'({i_qcfg[i_target].weight, QUANTUM_SHIFT'(0)});
  assign charge_now = charge_due_r && (i_charge_valid || (charge_wait_r == '0));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      charge_due_r  <= 1'b0;
      charge_wait_r <= '0;
    end else if (accept) begin
      charge_due_r  <= 1'b1;
      charge_wait_r <= DELAY_W'(CHARGE_DELAY - 1);
    end else if (charge_now) begin
      charge_due_r <= 1'b0;
    end else if (charge_due_r) begin
      charge_wait_r <= charge_wait_r - 1'b1;
    end
  end

  always_comb begin
    if (PROGRESS) begin
      charge_valid = charge_now;
      charge.queue = i_target;
      charge.bytes = (i_charge.bytes > quantum) ? quantum : i_charge.bytes;
    end else begin
      charge_valid = i_charge_valid && owed_r[i_charge.queue];
      charge       = i_charge;
    end
  end

  // Legality runs charge only a queue whose grant is still uncharged, as the
  // walker charges every grant it takes once
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= '0;
    end else begin
      if (charge_valid) owed_r[charge.queue] <= 1'b0;
      if (accept) owed_r[grant_queue] <= 1'b1;
    end
  end

  // Cap rules as the specification gives them. A queue capped without a marker
  // next, or in mode CAP with a tile charge in the cycle before, is not granted
  // in the next cycle, and a queue capped without a marker next takes no quantum
  // in the next cycle and gains no deficit two cycles later. The proof checks the
  // quantum, because PDR did not decide the deficit comparison of 16 queues in
  // its time box, and the Verilator copy checks both.
  logic [QUEUES-1:0] held;
  logic [QUEUES-1:0] charged_r;
  logic [QUEUES-1:0] blocked_r;
  logic [QUEUES-1:0] held_r;
  logic [QUEUES-1:0] held_before_r;
  logic [QUEUES-1:0] gained;
  logic [QUEUES-1:0] quantum_held;
  logic signed [DEFICIT_W-1:0] deficit_before_r[QUEUES];

  assign held = capped & ~i_marker;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      charged_r     <= '0;
      blocked_r     <= '0;
      held_r        <= '0;
      held_before_r <= '0;
    end else begin
      for (int q = 0; q < QUEUES; q++) begin
        charged_r[q] <= charge_valid && (charge.queue == itb_queue_t'(q));
        blocked_r[q] <= held[q] || (charged_r[q] && (i_qcfg[q].qos_mode == QOS_CAP) &&
            !i_marker[q]);
      end
      held_r        <= held;
      held_before_r <= held_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int q = 0; q < QUEUES; q++) deficit_before_r[q] <= u_sched.deficit_r[q];
  end

  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      gained[q] = held_before_r[q] && (u_sched.deficit_r[q] > deficit_before_r[q]);
      quantum_held[q] = held_r[q] && u_sched.refill_r[q];
    end
  end

  // Cycles the target queue has waited for a grant
  logic [7:0] waited_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || accept) waited_r <= '0;
    else if (waited_r != 8'hFF) waited_r <= waited_r + 1'b1;
  end

  // Ring state and weight of the cycle before
  logic [QUEUES-1:0]               empty_r;
  logic [QUEUES-1:0]               reweight_r;
  logic [QUEUES-1:0][WEIGHT_W-1:0] weight_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      empty_r    <= '0;
      reweight_r <= '0;
      weight_r   <= '0;
    end else begin
      empty_r <= ~u_sched.ring_r;
      for (int q = 0; q < QUEUES; q++) begin
        reweight_r[q] <= u_sched.weight_r[q] != i_qcfg[q].weight;
        weight_r[q]   <= i_qcfg[q].weight;
      end
    end
  end

  // Deficits out of bounds. In progress runs only the target is charged, so a
  // queue at a fence or idle never goes negative. It holds at most five quanta
  // once its ring has been empty for a cycle, and otherwise at most the bank
  // ceiling plus a quantum.
  logic [QUEUES-1:0] deficit_out;
  logic [QUEUES-1:0] over_cap;

  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      logic signed [DEFICIT_W-1:0] limit;
      logic signed [DEFICIT_W-1:0] cap;
      cap = DEFICIT_W'({weight_r[q], QUANTUM_SHIFT'(0)}) * DEFICIT_W'(5);
      limit = (empty_r[q] && !u_sched.ring_r[q]) ?
          DEFICIT_W'({i_qcfg[q].weight, QUANTUM_SHIFT'(0)}) * DEFICIT_W'(5) :
          DEFICIT_W'(CEILING) + DEFICIT_W'({i_qcfg[q].weight, QUANTUM_SHIFT'(0)});
      deficit_out[q] = (u_sched.deficit_r[q] > limit) ||
          ((q != int'(i_target)) && (u_sched.deficit_r[q] < 0));
      // After a WEIGHT write, or with the ring empty for two cycles, below five
      // quanta of the weight of the cycle before
      over_cap[q] = (reweight_r[q] || (empty_r[q] && !u_sched.ring_r[q])) &&
          (u_sched.deficit_r[q] > 0) && (u_sched.deficit_r[q] >= cap);
    end
  end

  // The registered positive flags match the deficits
  logic [QUEUES-1:0] positive_match;

  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      positive_match[q] = u_sched.positive[q] == (u_sched.deficit_r[q] > 0);
    end
  end

`ifdef FORMAL
  // Reset in the first cycle, constant configuration in progress runs
  logic init_r;

  initial init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  always @(posedge i_clk) begin
    if (PROGRESS && !init_r) begin
      assume (i_target == $past(i_target));
      assume (i_qcfg == $past(i_qcfg));
    end
  end

  always_comb begin
    if (PROGRESS) assume (i_qcfg[i_target].weight != '0);
  end

  always_comb begin
    if (i_rst_n) begin
      if (!init_r) assert (positive_match == '1);
      if (!CAP && grant_valid) assert (eligible[grant_queue]);
      if (!CAP && grant_valid) assert (backlog[grant_queue]);
      if (!CAP && grant_valid) assert (!u_sched.pending_r[grant_queue]);
      if (!CAP && grant_valid) assert (u_sched.positive[grant_queue]);
      if (!CAP && grant_valid) assert (!fence_wait[grant_queue]);
      if (!CAP && grant_valid) assert (!blocked_r[grant_queue]);
      if (!CAP && !init_r) assert (quantum_held == '0);
      if (PROGRESS) assert (waited_r < 8'(GRANT_BOUND));
      if (PROGRESS && grant_valid) assert (grant_queue == i_target);
      if (CAP && !init_r) assert (over_cap == '0);
    end
  end

  // Progress invariants: the target's charge is outstanding exactly while the
  // wrapper owes it, its deficit stays within one quantum either side of zero, and
  // no deficit is out of bounds
  logic signed [DEFICIT_W-1:0] target_deficit;
  logic signed [DEFICIT_W-1:0] target_quantum;

  assign target_deficit = u_sched.deficit_r[i_target];
  assign target_quantum = DEFICIT_W'(quantum);

  always_comb begin
    if (PROGRESS && i_rst_n && !init_r) begin
      assert (u_sched.pending_r[i_target] == charge_due_r);
      assert (target_deficit <= target_quantum);
      assert (target_deficit > -target_quantum);
      if (charge_due_r) assert (32'(charge_wait_r) < CHARGE_DELAY);
      if (u_sched.refill_r[i_target]) assert (target_deficit <= 0);
      assert (deficit_out == '0);
    end
  end
`endif

`ifdef VERILATOR
  // Concurrent copies
  p_grant_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_valid |-> eligible[grant_queue]);
  p_grant_backlog :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_valid |-> backlog[grant_queue]);
  p_grant_uncharged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant_valid |-> !u_sched.pending_r[grant_queue]);
  p_grant_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant_valid |-> u_sched.positive[grant_queue]);
  p_grant_not_capped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_valid |-> !blocked_r[grant_queue]);
  p_capped_no_quantum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) quantum_held == '0);
  p_capped_gains_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gained == '0);
  p_grant_not_fenced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_valid |-> !fence_wait[grant_queue]);
  p_positive_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) positive_match == '1);
  p_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) PROGRESS |-> waited_r < 8'(GRANT_BOUND));
  p_deficit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) PROGRESS |-> deficit_out == '0);
  p_weight_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !PROGRESS |-> over_cap == '0);
  p_progress_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      PROGRESS && grant_valid |-> grant_queue == i_target);
`endif

endmodule
