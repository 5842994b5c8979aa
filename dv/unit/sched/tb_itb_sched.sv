// Unit testbench of the tile scheduler against a walker model and a rule model
module tb_itb_sched;
  import itb_pkg::*;

  localparam int unsigned FAIR_CYCLES = 300_000;
  localparam int unsigned PRIORITY_CYCLES = 200_000;
  localparam int unsigned RANDOM_CYCLES = 150_000;
  localparam int unsigned FENCE_CYCLES = 200_000;
  localparam int unsigned FENCE_QUEUE = 4;
  localparam int unsigned GAP_CYCLES = 300_000;
  localparam int unsigned WEIGHT_CYCLES = 20_000;
  localparam int unsigned RT_IDLE_CYCLES = 200_000;
  localparam int unsigned IDLE_QUANTA = 5;
  localparam int unsigned CAP_QUANTA = 4;
  // A queue whose ring holds work banks every refill up to 256 KB
  localparam longint BANK_CEILING = 64'd262_144;
  // Cycles from a ring or WEIGHT change at the inputs to the clamped deficit
  localparam int unsigned CLAMP_CYCLES = 3;
  localparam int unsigned TILE_MIN = 4096;
  localparam int unsigned TILE_MAX = 16384;
  localparam int unsigned STEADY = 8;
  localparam int unsigned STUCK_LIMIT = 24;
  localparam int unsigned DECISION_CYCLES = 4;
  // With the queue that holds credit away, the others can all be deep in debt,
  // and each refill takes two cycles
  localparam int unsigned GAP_DECISION_CYCLES = DECISION_CYCLES + 2 * TILE_MAX / 1024;
  localparam int unsigned STARVE_LIMIT = 4000;
  localparam int unsigned HOLD_CYCLES = 1536;
  localparam int unsigned STALL_CYCLES = 200_000;
  localparam int unsigned STALL_QUEUE = 4;
  localparam int unsigned WALKED_CYCLES = 200_000;
  localparam int unsigned CAP_CYCLES = 300_000;
  localparam int unsigned CAP_QUEUE = 4;
  // Byte bucket of the capped queue: 4 bytes a cycle into 16 KB
  localparam longint CAP_RATE = 4;
  localparam longint CAP_DEPTH = 16_384;
  localparam longint TOKEN_PERIOD = 256;
  localparam real FAIR_TOLERANCE = 0.05;
  localparam real DEMOTED_TOLERANCE = 0.10;

  typedef enum int {
    PH_FAIR,
    PH_PRIORITY,
    PH_FENCE,
    PH_GAPS,
    PH_SHORT_GAPS,
    PH_WEIGHT,
    PH_RT_IDLE,
    PH_STALL,
    PH_WALKED,
    PH_CAP,
    PH_RANDOM
  } phase_e;

  typedef struct {
    longint      due;
    itb_charge_t charge;
  } charge_event_t;

  logic                     clk;
  logic                     rst_n;
  itb_qcfg_t   [QUEUES-1:0] qcfg;
  logic        [QUEUES-1:0] backlog;
  logic        [QUEUES-1:0] base_backlog;
  logic        [QUEUES-1:0] eligible;
  logic        [QUEUES-1:0] fence_wait;
  itb_qstat_t  [QUEUES-1:0] qstat;
  logic        [QUEUES-1:0] ring;
  logic        [QUEUES-1:0] base_ring;
  logic        [QUEUES-1:0] halted;
  logic        [QUEUES-1:0] walked;
  logic        [QUEUES-1:0] base_walked;
  logic        [QUEUES-1:0] unwalked;
  logic        [QUEUES-1:0] capped;
  logic        [QUEUES-1:0] marker;
  logic                     grant_valid;
  logic                     grant_ready;
  itb_queue_t               grant_queue;
  logic                     charge_valid;
  itb_charge_t              charge;

  itb_sched #(
      .HOLD_CYCLES(HOLD_CYCLES)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_qcfg        (qcfg),
      .i_backlog     (backlog),
      .i_eligible    (eligible),
      .i_fence_wait  (fence_wait),
      .i_qstat       (qstat),
      .i_unwalked    (unwalked),
      .i_capped      (capped),
      .i_marker      (marker),
      .o_grant_valid (grant_valid),
      .i_grant_ready (grant_ready),
      .o_grant_queue (grant_queue),
      .i_charge_valid(charge_valid),
      .i_charge      (charge)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // Bench state
  phase_e                           phase;
  longint                           cycle;
  longint                           phase_start;
  int                               errors;
  int                               busy;
  bit                               fast_walker;
  charge_event_t                    charges           [     $];
  bit                               outstanding       [QUEUES];
  longint                           fence_until;
  bit                               running;
  bit                               fence_armed;
  longint                           fence_grants;
  longint                           fenced_cycles;
  longint                           tokens            [QUEUES];
  bit                               ever_idle         [QUEUES];
  int                               tiles_left        [QUEUES];
  longint                           gap_until         [QUEUES];
  longint                           jobs_ended        [QUEUES];
  bit                               ending            [QUEUES];
  int                               rt_ready_count    [QUEUES];
  int                               stuck_count;
  int                               stuck_limit;
  int                               longest_wait;
  int                               starve_count;
  longint                           bytes             [QUEUES];
  longint                           demoted_bytes     [QUEUES];
  longint                           grants;
  longint                           be_grants_demoted;
  int                               job_tiles_min;
  int                               job_tiles_max;
  int                               gap_min;
  int                               gap_max;
  int                               ring_quiet        [QUEUES];
  int                               weight_quiet      [QUEUES];
  int                               weight_seen       [QUEUES];
  int                               idle_cycles       [QUEUES];
  longint                           deficit_max       [QUEUES];
  longint                           idle_rises;
  logic signed   [TILE_BYTES_W+3:0] deficit_seen      [QUEUES];
  logic          [      QUEUES-1:0] held_seen;
  logic          [      QUEUES-1:0] held_before;
  logic          [      QUEUES-1:0] blocked_seen;
  logic          [      QUEUES-1:0] charged_seen;
  logic          [      QUEUES-1:0] marker_seen;
  logic          [      QUEUES-1:0] capped_seen;
  longint                           cap_bucket;
  longint                           cap_tiles;
  longint                           cap_markers;
  longint                           cap_resumes;
  longint                           resume_deficit;
  bit                               resume_armed;
  bit                               charge_valid_seen;
  itb_charge_t                      charge_seen;

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  // Token bucket classification with a margin of one top-up, because the rules do
  // not fix where inside the 256-cycle period a queue's top-up lands.
  function automatic bit surely_rt(int q);
    return qcfg[q].rt && (tokens[q] - longint'(qcfg[q].tok_rate) >= 0);
  endfunction

  function automatic bit surely_be(int q);
    return !qcfg[q].rt || (tokens[q] + longint'(qcfg[q].tok_rate) < 0);
  endfunction

  function automatic longint deficit_of(int q);
    logic signed [TILE_BYTES_W+3:0] deficit;
    deficit = u_dut.deficit_r[q];
    return longint'(deficit);
  endfunction

  function automatic void set_queue(int q, bit rt, int weight, int rate, int depth);
    qcfg[q].rt        = rt;
    qcfg[q].weight    = WEIGHT_W'(weight);
    qcfg[q].tok_rate  = TOKEN_W'(rate);
    qcfg[q].tok_depth = TOKEN_W'(depth);
    qcfg[q].enable    = 1'b1;
    qcfg[q].tail      = itb_index_t'(1);
  endfunction

  function automatic void clear_stats();
    for (int q = 0; q < QUEUES; q++) begin
      bytes[q] = 0;
      demoted_bytes[q] = 0;
    end
    grants = 0;
    be_grants_demoted = 0;
    longest_wait = 0;
    fence_grants = 0;
    fenced_cycles = 0;
    idle_rises = 0;
    for (int q = 0; q < QUEUES; q++) begin
      ever_idle[q]   = 1'b0;
      deficit_max[q] = 0;
      tiles_left[q]  = $urandom_range(job_tiles_max, job_tiles_min);
      gap_until[q]   = 0;
      jobs_ended[q]  = 0;
      ending[q]      = 1'b0;
    end
  endfunction

  // Walker model, rule model and checks
  always @(posedge clk) begin
    cycle <= cycle + 1;

    if (!rst_n) begin
      if (grant_valid) fail("grant valid during reset");
      busy = 0;
      charges.delete();
      stuck_count  = 0;
      starve_count = 0;
      fence_armed  = 1'b0;
      fence_until  = 0;
      for (int q = 0; q < QUEUES; q++) begin
        outstanding[q] = 1'b0;
        tokens[q] = longint'(qcfg[q].tok_depth);
        rt_ready_count[q] = 0;
      end
      grant_ready  <= 1'b0;
      charge_valid <= 1'b0;
      capped       <= '0;
      marker       <= '0;
      held_seen    = '0;
      held_before  = '0;
      blocked_seen = '0;
      charged_seen = '0;
      capped_seen  = '0;
      marker_seen  = '0;
      resume_armed = 1'b0;
      cap_bucket   = CAP_DEPTH;
    end else begin
      bit accept;
      int granted;

      accept = grant_valid && grant_ready;
      granted = int'(grant_queue);
      charge_valid_seen = charge_valid;
      charge_seen = charge;

      // Cap: a queue capped without a marker next in the cycle before gets no
      // grant, nor does a queue in mode CAP whose tile charge came two cycles
      // before, and a capped queue gains no deficit two cycles on.
      if (grant_valid && blocked_seen[grant_queue]) begin
        fail($sformatf("grant to queue %0d while capped", grant_queue));
      end
      for (int q = 0; q < QUEUES; q++) begin
        if (held_before[q] && deficit_of(q) > longint'(deficit_seen[q])) begin
          fail($sformatf(
               "capped queue %0d gained from %0d to %0d", q, deficit_seen[q], deficit_of(q)));
        end
      end

      // Presented grants
      if (grant_valid && !eligible[grant_queue])
        fail($sformatf("grant to non-eligible queue %0d", grant_queue));
      if (grant_valid && !backlog[grant_queue])
        fail($sformatf("grant to idle queue %0d", grant_queue));

      // Token model
      if (charge_valid && qcfg[charge.queue].rt) tokens[charge.queue] -= longint'(charge.bytes);
      if (((cycle - phase_start) % TOKEN_PERIOD) == TOKEN_PERIOD - 1) begin
        for (int q = 0; q < QUEUES; q++) begin
          tokens[q] += longint'(qcfg[q].tok_rate);
          if (tokens[q] > longint'(qcfg[q].tok_depth)) tokens[q] = longint'(qcfg[q].tok_depth);
        end
      end

      // A queue backlogged since the phase began holds at most one quantum,
      // whichever queues wait at a fence. A queue that has been idle holds less
      // than five quanta once its ring has been empty for a few cycles, and
      // otherwise less than the bank ceiling and a quantum. A real-time queue
      // never gains while it has been idle for two cycles. The weights change
      // between phases, so only running phases are checked.
      for (int q = 0; q < QUEUES; q++) begin
        logic signed [TILE_BYTES_W+3:0] deficit;
        longint limit;
        deficit = u_dut.deficit_r[q];
        if (longint'(deficit) > deficit_max[q]) deficit_max[q] = longint'(deficit);
        if (running && !backlog[q]) ever_idle[q] = 1'b1;
        ring_quiet[q]   = (ring[q] && !halted[q]) ? 0 : ring_quiet[q] + 1;
        idle_cycles[q]  = backlog[q] ? 0 : idle_cycles[q] + 1;
        weight_quiet[q] = (int'(qcfg[q].weight) == weight_seen[q]) ? weight_quiet[q] + 1 : 0;
        weight_seen[q]  = int'(qcfg[q].weight);
        if (!ever_idle[q]) begin
          limit = longint'(qcfg[q].weight) * 1024;
        end else if (ring_quiet[q] >= CLAMP_CYCLES || qcfg[q].rt) begin
          limit = longint'(qcfg[q].weight) * 1024 * IDLE_QUANTA - 1;
        end else begin
          limit = BANK_CEILING + 16 * 1024 - 1;
        end
        if (running && weight_quiet[q] >= CLAMP_CYCLES && longint'(deficit) > limit) begin
          fail($sformatf("queue %0d deficit %0d above %0d", q, deficit, limit));
        end
        if (running && qcfg[q].rt && idle_cycles[q] >= 3 &&
            longint'(deficit) > longint'(deficit_seen[q])) begin
          idle_rises++;
          fail($sformatf(
               "idle real-time queue %0d gained from %0d to %0d", q, deficit_seen[q], deficit));
        end
        deficit_seen[q] = deficit;
      end
      if (grant_valid && fence_wait[grant_queue]) begin
        fail($sformatf("grant to queue %0d at a tile fence", grant_queue));
      end
      if (fence_wait[FENCE_QUEUE]) fenced_cycles++;

      // Accepted grant
      if (accept) begin
        int tile;
        int delay;
        grants++;
        if (stuck_count > longest_wait) longest_wait = stuck_count;
        starve_count = 0;
        stuck_count  = 0;
        if (outstanding[granted]) fail($sformatf("queue %0d granted before its charge", granted));
        if (phase == PH_FENCE && granted == int'(FENCE_QUEUE)) begin
          fence_grants++;
          fence_armed = 1'b1;
        end

        // Strict priority: nothing that is surely best-effort may pass a real-time
        // queue that has been ready for a while.
        if (surely_be(granted)) begin
          for (int q = 0; q < QUEUES; q++) begin
            if (rt_ready_count[q] >= STEADY) begin
              fail($sformatf("best-effort queue %0d granted over real-time queue %0d", granted, q));
            end
          end
        end

        tile = $urandom_range(TILE_MAX, TILE_MIN);
        if (phase == PH_RANDOM && $urandom_range(9, 0) == 0) tile = 0;
        if (phase == PH_RANDOM && marker_seen[granted]) tile = 0;

        // The capped queue resumes with the deficit it kept
        if (phase == PH_CAP && granted == int'(CAP_QUEUE)) begin
          longint kept;
          kept = deficit_of(granted);
          if (resume_armed && kept != resume_deficit) begin
            fail($sformatf("queue %0d resumed with %0d, not %0d", granted, kept, resume_deficit));
          end
          if (resume_armed) cap_resumes++;
          resume_armed = 1'b0;
        end

        // Jobs closed by a marker, after which the queue has no tiles until its
        // next job arrives
        if (phase == PH_GAPS || phase == PH_SHORT_GAPS || (phase == PH_RT_IDLE && granted == 0) ||
            (phase == PH_CAP && granted == int'(CAP_QUEUE)))
        begin
          if (tiles_left[granted] == 0) begin
            tile = 0;
            tiles_left[granted] = $urandom_range(job_tiles_max, job_tiles_min);
            gap_until[granted] = cycle + longint'($urandom_range(gap_max, gap_min));
            jobs_ended[granted]++;
            ending[granted] = 1'b1;
          end else begin
            tiles_left[granted]--;
          end
        end
        bytes[granted] += longint'(tile);
        if (phase == PH_CAP && granted == int'(CAP_QUEUE)) begin
          if (tile != 0) cap_tiles++;
          if (tile == 0 && capped_seen[granted]) cap_markers++;
        end
        if (phase == PH_PRIORITY && !backlog[9] && surely_be(5)) begin
          demoted_bytes[granted] += longint'(tile);
        end

        // Every grant is charged, some with zero bytes as for a marker
        delay = fast_walker ? $urandom_range(40, 1) : $urandom_range(120, 1);
        begin
          charge_event_t event_new;
          event_new.due = cycle + longint'(delay);
          event_new.charge.queue = itb_queue_t'(granted);
          event_new.charge.bytes = (TILE_BYTES_W + 1)'(tile);
          charges.push_back(event_new);
          outstanding[granted] = 1'b1;
        end
        busy = fast_walker ? $urandom_range(6, 1) : (tile / 32) + 1;
      end else if (busy > 0) begin
        busy--;
      end

      // Charges go out one per cycle in grant order
      charge_valid <= 1'b0;
      if (charges.size() > 0 && charges[0].due <= cycle) begin
        charge_event_t event_out;
        event_out = charges.pop_front();
        charge_valid <= 1'b1;
        charge <= event_out.charge;
        outstanding[event_out.charge.queue] = 1'b0;
        ending[event_out.charge.queue] = 1'b0;

        // A serialized queue waits for its own writes after every tile
        if (phase == PH_FENCE && event_out.charge.queue == itb_queue_t'(FENCE_QUEUE) && fence_armed)
        begin
          fence_armed = 1'b0;
          fence_until = cycle + longint'($urandom_range(900, 300));
        end
      end

      grant_ready <= (busy == 0) && !(accept && busy != 0);
      if (accept) grant_ready <= 1'b0;

      // Real-time readiness for the priority check
      for (int q = 0; q < QUEUES; q++) begin
        if (eligible[q] && backlog[q] && !outstanding[q] && surely_rt(
                q
            ) && !blocked_seen[q] && !blocked_now() [q]) begin
          rt_ready_count[q]++;
        end else begin
          rt_ready_count[q] = 0;
        end
      end

      // Progress: with every backlogged queue eligible a grant must come soon,
      // and in the random phase no eligible queue may wait forever.
      if (grant_ready && !accept && (|(eligible & ~outstanding_vector() & ~blocked_seen & ~blocked_now()))) begin
        stuck_count++;
        starve_count++;
      end
      // A lone real-time queue of weight 1 in debt after a 16 KB tile takes a
      // refill every two cycles, and the best-effort class waits meanwhile. In
      // the phases where a best-effort queue with work in its ring goes idle
      // with credit, a refill may also wait out the hold.
      stuck_limit = STUCK_LIMIT;
      if (phase == PH_RT_IDLE) stuck_limit = STUCK_LIMIT + 2 * TILE_MAX / 1024;
      if (phase == PH_GAPS || phase == PH_SHORT_GAPS || phase == PH_WEIGHT || phase == PH_STALL)
        stuck_limit = HOLD_CYCLES + GAP_DECISION_CYCLES;
      if (phase != PH_RANDOM && stuck_count > stuck_limit) begin
        fail("no grant while an eligible queue waits");
        stuck_count = 0;
      end
      if (starve_count > STARVE_LIMIT) begin
        fail("scheduler starved every eligible queue");
        starve_count = 0;
      end

      // Byte bucket of the capped queue, with the timing of the engine's: a
      // charge pulse lowers it a cycle later and the capped flag follows a
      // cycle after that. The queue is also capped through its gaps and
      // whenever its next grant is a marker.
      if (phase == PH_CAP) begin
        bit next_marker;
        next_marker = tiles_left[CAP_QUEUE] == 0 && !ending[CAP_QUEUE];
        capped[CAP_QUEUE] <= cap_bucket < 0 || next_marker || ending[CAP_QUEUE] ||
            cycle < gap_until[CAP_QUEUE];
        marker[CAP_QUEUE] <= next_marker;
        if (cap_bucket < -longint'(TILE_MAX)) begin
          fail($sformatf("capped queue %0d overdrew to %0d bytes", CAP_QUEUE, cap_bucket));
        end
        if (charge_valid_seen && charge_seen.queue == itb_queue_t'(CAP_QUEUE)) begin
          cap_bucket -= longint'(charge_seen.bytes);
        end
        cap_bucket = (cap_bucket + CAP_RATE > CAP_DEPTH) ? CAP_DEPTH : cap_bucket + CAP_RATE;
      end else if (phase == PH_RANDOM) begin
        for (int q = 0; q < QUEUES; q++) begin
          if ($urandom_range(299, 0) == 0) capped[q] <= !capped[q];
          if ($urandom_range(99, 0) == 0) marker[q] <= !marker[q] && backlog[q];
          else if (!backlog[q]) marker[q] <= 1'b0;
        end
      end else begin
        capped <= '0;
        marker <= '0;
      end

      // An uncapped queue that holds credit and owes no charge resumes with it
      if (phase == PH_CAP) begin
        bit uncapped;
        bit owed;
        uncapped = held_seen[CAP_QUEUE] && !capped[CAP_QUEUE];
        owed = outstanding[CAP_QUEUE] ||
            (charge_valid_seen && charge_seen.queue == itb_queue_t'(CAP_QUEUE));
        if (uncapped && !owed && deficit_of(CAP_QUEUE) > 0) begin
          resume_armed   = 1'b1;
          resume_deficit = deficit_of(CAP_QUEUE);
        end
      end

      // Cap history for the checks
      held_before  = held_seen;
      held_seen    = held_vector();
      blocked_seen = blocked_now();
      capped_seen  = capped;
      marker_seen  = marker;
      for (int q = 0; q < QUEUES; q++) begin
        charged_seen[q] = charge_valid_seen && (charge_seen.queue == itb_queue_t'(q));
      end
    end
  end

  function automatic logic [QUEUES-1:0] held_vector();
    return capped & ~marker;
  endfunction

  // Queues the scheduler may not pick in this cycle because of the cap
  function automatic logic [QUEUES-1:0] blocked_now();
    logic [QUEUES-1:0] vector;
    for (int q = 0; q < QUEUES; q++) begin
      vector[q] = (capped[q] || (charged_seen[q] && qcfg[q].qos_mode == QOS_CAP)) && !marker[q];
    end
    return vector;
  endfunction

  function automatic logic [QUEUES-1:0] outstanding_vector();
    logic [QUEUES-1:0] vector;
    for (int q = 0; q < QUEUES; q++) vector[q] = outstanding[q];
    return vector;
  endfunction

  // Ring state at the queue status inputs. TAIL is 1 and HEAD 0 while the ring
  // holds work. A walked ring holds only jobs past their end-of-job marker. The
  // random phase also halts queues with work in their ring.
  always @(posedge clk) begin
    if (phase == PH_RANDOM && rst_n) begin
      for (int q = 0; q < QUEUES; q++) begin
        if ($urandom_range(499, 0) == 0) ring[q] <= !ring[q];
        if ($urandom_range(299, 0) == 0) walked[q] <= !walked[q];
        if ($urandom_range(999, 0) == 0) halted[q] <= 1'b1;
        else if ($urandom_range(99, 0) == 0) halted[q] <= 1'b0;
      end
    end else begin
      ring   <= base_ring;
      walked <= base_walked;
      halted <= '0;
    end
  end

  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      qstat[q].head  = ring[q] ? itb_index_t'(0) : itb_index_t'(1);
      qstat[q].state = halted[q] ? JS_HALT : JS_RUN;
      unwalked[q]    = ring[q] && !walked[q] && !halted[q];
    end
  end

  // Traffic of each phase
  always @(posedge clk) begin
    fence_wait <= '0;
    if (phase == PH_FENCE) begin
      bit waiting;
      waiting = rst_n && (cycle < fence_until);
      fence_wait <= 16'(waiting) << FENCE_QUEUE;
      backlog <= base_backlog;
      eligible <= base_backlog & ~(16'(waiting) << FENCE_QUEUE);
    end else if (phase == PH_PRIORITY) begin
      longint local_cycle;
      bit     burst;
      local_cycle = cycle - phase_start;
      burst = base_backlog[9] && ((local_cycle % 20000) >= 15000);
      backlog  <= base_backlog & ~16'h0200 | (16'(burst) << 9);
      eligible <= base_backlog & ~16'h0200 | (16'(burst) << 9);
    end else if (phase == PH_GAPS || phase == PH_SHORT_GAPS || phase == PH_RT_IDLE ||
                 phase == PH_CAP) begin
      logic [QUEUES-1:0] present;
      for (int q = 0; q < QUEUES; q++) begin
        present[q] = base_backlog[q] && (cycle >= gap_until[q]) && !ending[q];
        if (phase == PH_RT_IDLE && q != 0) present[q] = base_backlog[q];
        if (phase == PH_CAP && q != int'(CAP_QUEUE)) present[q] = base_backlog[q];
      end
      backlog  <= present;
      eligible <= present;
    end else if (phase == PH_RANDOM) begin
      for (int q = 0; q < QUEUES; q++) begin
        bit next_backlog;
        next_backlog = backlog[q];
        if ($urandom_range(299, 0) == 0 && !outstanding[q]) next_backlog = !backlog[q];
        backlog[q] <= next_backlog;
        if (qcfg[q].rt) begin
          eligible[q] <= next_backlog;
        end else if ($urandom_range(3, 0) == 0) begin
          eligible[q] <= next_backlog && ($urandom_range(3, 0) != 0);
        end else begin
          eligible[q] <= eligible[q] && next_backlog;
        end
      end
    end else begin
      backlog  <= base_backlog;
      eligible <= base_backlog;
    end
  end

  task automatic apply_reset();
    rst_n <= 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    phase_start = cycle + 1;
  endtask

  task automatic report_shares(string title, int first, int last, longint count[QUEUES]);
    longint total;
    total = 0;
    for (int q = first; q <= last; q++) total += count[q];
    $display("%s: %0d bytes moved", title, total);
    for (int q = first; q <= last; q++) begin
      if (count[q] != 0 || qcfg[q].weight != 0) begin
        $display("  queue %2d weight %2d: %9d bytes, share %6.3f%%", q, qcfg[q].weight, count[q],
                 100.0 * real'(count[q]) / real'(total));
      end
    end
  endtask

  // Fair share check of a set of continuously backlogged queues
  task automatic check_shares(string title, int queues[], longint count[QUEUES], real tolerance);
    longint total;
    int weight_sum;
    total = 0;
    weight_sum = 0;
    foreach (queues[i]) begin
      total += count[queues[i]];
      weight_sum += int'(qcfg[queues[i]].weight);
    end
    foreach (queues[i]) begin
      real expected;
      real measured;
      expected = real'(qcfg[queues[i]].weight) / real'(weight_sum);
      measured = real'(count[queues[i]]) / real'(total);
      $display("  %s queue %0d: expected %6.3f%%, measured %6.3f%%, error %6.2f%%", title,
               queues[i], 100.0 * expected, 100.0 * measured, 100.0 * (measured / expected - 1.0));
      if (measured < expected * (1.0 - tolerance) || measured > expected * (1.0 + tolerance)) begin
        fail($sformatf("%s share of queue %0d out of tolerance", title, queues[i]));
      end
    end
  endtask

  initial begin
    static int fair_queues[] = '{0, 1, 2, 3};
    static int demoted_queues[] = '{5, 6, 7};

    cycle = 0;
    errors = 0;
    running = 1'b0;
    rst_n = 1'b0;
    grant_ready = 1'b0;
    charge_valid = 1'b0;
    charge = '0;
    base_backlog = '0;
    base_ring = '0;
    base_walked = '0;
    job_tiles_min = 8;
    job_tiles_max = 16;
    gap_min = 50;
    gap_max = 250;
    for (int q = 0; q < QUEUES; q++) begin
      ring_quiet[q]   = 0;
      weight_quiet[q] = 0;
      weight_seen[q]  = 0;
      idle_cycles[q]  = 0;
      deficit_seen[q] = '0;
    end
    qcfg = '0;
    for (int q = 0; q < QUEUES; q++) set_queue(q, 1'b0, 1, 32'h2000, 32'h10_0000);

    // Four best-effort queues weighted 8:4:2:1 with mixed tiles
    phase = PH_FAIR;
    fast_walker = 1'b0;
    set_queue(0, 1'b0, 8, 32'h2000, 32'h10_0000);
    set_queue(1, 1'b0, 4, 32'h2000, 32'h10_0000);
    set_queue(2, 1'b0, 2, 32'h2000, 32'h10_0000);
    set_queue(3, 1'b0, 1, 32'h2000, 32'h10_0000);
    apply_reset();
    clear_stats();
    base_backlog = 16'h000f;
    base_ring = 16'h000f;
    running = 1'b1;
    repeat (FAIR_CYCLES) @(posedge clk);
    running = 1'b0;
    report_shares("Fairness over 300,000 cycles", 0, 3, bytes);
    $display("  longest wait from walker ready to grant: %0d cycles", longest_wait);
    if (longest_wait >= DECISION_CYCLES) fail("a decision took longer than 4 cycles");
    check_shares("8:4:2:1", fair_queues, bytes, FAIR_TOLERANCE);

    // Reset in mid-traffic, then real-time priority and demotion. Queue 9 runs in
    // bursts with a bucket it never empties, queue 5 has a small rate and runs out.
    phase = PH_PRIORITY;
    qcfg  = '0;
    for (int q = 0; q < QUEUES; q++) set_queue(q, 1'b0, 1, 32'h2000, 32'h10_0000);
    set_queue(5, 1'b1, 2, 32'h100, 32'h4_0000);
    set_queue(6, 1'b0, 2, 32'h2000, 32'h10_0000);
    set_queue(7, 1'b0, 2, 32'h2000, 32'h10_0000);
    set_queue(9, 1'b1, 4, 32'h2000, 32'h10_0000);
    base_backlog = '0;
    base_ring = '0;
    apply_reset();
    clear_stats();
    base_backlog = 16'h02e0;
    base_ring = 16'h02e0;
    running = 1'b1;
    repeat (PRIORITY_CYCLES) @(posedge clk);
    running = 1'b0;
    report_shares("Priority phase", 0, QUEUES - 1, bytes);
    $display("  queue 5 bucket at the end: %0d bytes", tokens[5]);
    if (!surely_be(5)) fail("queue 5 was never demoted");
    if (bytes[6] == 0 || bytes[7] == 0) fail("best-effort queues starved by a demoted queue");
    report_shares("Demoted queue 5 against best-effort 6 and 7", 5, 7, demoted_bytes);
    check_shares("demoted", demoted_queues, demoted_bytes, DEMOTED_TOLERANCE);

    // A serialized queue beside the 8:4:2:1 queues: after each of its tiles it is
    // neither eligible nor counted in the refill test until its writes respond,
    // so the others keep their shares and every decision stays fast.
    phase = PH_FENCE;
    fast_walker = 1'b0;
    qcfg = '0;
    for (int q = 0; q < QUEUES; q++) set_queue(q, 1'b0, 1, 32'h2000, 32'h10_0000);
    set_queue(0, 1'b0, 8, 32'h2000, 32'h10_0000);
    set_queue(1, 1'b0, 4, 32'h2000, 32'h10_0000);
    set_queue(2, 1'b0, 2, 32'h2000, 32'h10_0000);
    set_queue(3, 1'b0, 1, 32'h2000, 32'h10_0000);
    set_queue(FENCE_QUEUE, 1'b0, 16, 32'h2000, 32'h10_0000);
    base_backlog = '0;
    base_ring = '0;
    apply_reset();
    clear_stats();
    base_backlog = 16'h001f;
    base_ring = 16'h001f;
    running = 1'b1;
    repeat (FENCE_CYCLES) @(posedge clk);
    running = 1'b0;
    report_shares("Serialized queue 4 beside 8:4:2:1", 0, 4, bytes);
    $display("  queue 4: %0d tiles, at a fence %0d of %0d cycles", fence_grants, fenced_cycles,
             FENCE_CYCLES);
    $display("  longest wait from walker ready to grant: %0d cycles", longest_wait);
    if (longest_wait >= DECISION_CYCLES) fail("a decision took longer than 4 cycles");
    if (fence_grants < 100) fail("the serialized queue was starved");
    check_shares("8:4:2:1 beside a fenced queue", fair_queues, bytes, FAIR_TOLERANCE);

    // The 8:4:2:1 queues with a gap between every two jobs, as the walker has
    // while it waits for the next job of a queue. Their rings hold further jobs
    // throughout. Refills fall due during the gaps whenever the queues left are
    // all in debt.
    phase = PH_GAPS;
    fast_walker = 1'b0;
    qcfg = '0;
    for (int q = 0; q < QUEUES; q++) set_queue(q, 1'b0, 1, 32'h2000, 32'h10_0000);
    set_queue(0, 1'b0, 8, 32'h2000, 32'h10_0000);
    set_queue(1, 1'b0, 4, 32'h2000, 32'h10_0000);
    set_queue(2, 1'b0, 2, 32'h2000, 32'h10_0000);
    set_queue(3, 1'b0, 1, 32'h2000, 32'h10_0000);
    base_backlog = '0;
    base_ring = '0;
    apply_reset();
    clear_stats();
    base_backlog = 16'h000f;
    base_ring = 16'h000f;
    running = 1'b1;
    repeat (GAP_CYCLES) @(posedge clk);
    running = 1'b0;
    report_shares("8:4:2:1 with gaps between jobs", 0, 3, bytes);
    $display("  jobs ended: %0d, %0d, %0d, %0d", jobs_ended[0], jobs_ended[1], jobs_ended[2],
             jobs_ended[3]);
    $display("  longest wait from walker ready to grant: %0d cycles", longest_wait);
    if (longest_wait >= HOLD_CYCLES + GAP_DECISION_CYCLES)
      fail("a decision took longer than the hold and a refill per 1 KB of debt");
    check_shares("8:4:2:1 with gaps", fair_queues, bytes, FAIR_TOLERANCE);

    // The same with jobs of 2 to 6 tiles and gaps of 150 to 450 cycles, so that
    // a gap spans more refills than four quanta hold
    phase = PH_SHORT_GAPS;
    job_tiles_min = 2;
    job_tiles_max = 6;
    gap_min = 150;
    gap_max = 450;
    qcfg = '0;
    for (int q = 0; q < QUEUES; q++) set_queue(q, 1'b0, 1, 32'h2000, 32'h10_0000);
    set_queue(0, 1'b0, 8, 32'h2000, 32'h10_0000);
    set_queue(1, 1'b0, 4, 32'h2000, 32'h10_0000);
    set_queue(2, 1'b0, 2, 32'h2000, 32'h10_0000);
    set_queue(3, 1'b0, 1, 32'h2000, 32'h10_0000);
    base_backlog = '0;
    base_ring = '0;
    apply_reset();
    clear_stats();
    base_backlog = 16'h000f;
    base_ring = 16'h000f;
    running = 1'b1;
    repeat (GAP_CYCLES) @(posedge clk);
    running = 1'b0;
    report_shares("8:4:2:1 with short jobs and long gaps", 0, 3, bytes);
    $display("  jobs ended: %0d, %0d, %0d, %0d", jobs_ended[0], jobs_ended[1], jobs_ended[2],
             jobs_ended[3]);
    $display("  largest deficits: %0d, %0d, %0d, %0d bytes", deficit_max[0], deficit_max[1],
             deficit_max[2], deficit_max[3]);
    $display("  longest wait from walker ready to grant: %0d cycles", longest_wait);
    if (longest_wait >= HOLD_CYCLES + GAP_DECISION_CYCLES)
      fail("a decision took longer than the hold and a refill per 1 KB of debt");
    check_shares("8:4:2:1 with short jobs", fair_queues, bytes, FAIR_TOLERANCE);
    job_tiles_min = 8;
    job_tiles_max = 16;
    gap_min = 50;
    gap_max = 250;

    // WEIGHT rewritten from 16 to 1 while queue 0 is banked, once with work in
    // its ring and once with an empty ring. Queue 1 runs alone meanwhile, so
    // every refill of the class reaches queue 0. Its weight is 16 because each
    // refill of a lone queue takes two cycles.
    phase = PH_WEIGHT;
    qcfg = '0;
    for (int q = 0; q < QUEUES; q++) set_queue(q, 1'b0, 1, 32'h2000, 32'h10_0000);
    set_queue(0, 1'b0, 16, 32'h2000, 32'h10_0000);
    set_queue(1, 1'b0, 16, 32'h2000, 32'h10_0000);
    base_backlog = '0;
    base_ring = '0;
    apply_reset();
    clear_stats();
    running = 1'b1;
    for (int round = 0; round < 2; round++) begin
      bit keep_ring;
      keep_ring = (round == 0);
      @(negedge clk);
      qcfg[0].weight = WEIGHT_W'(16);
      base_backlog = 16'h0002;
      base_ring = 16'h0003;
      repeat (WEIGHT_CYCLES) @(posedge clk);
      $display("Weight change, ring %s: queue 0 banked %0d bytes at weight 16",
               keep_ring ? "with work" : "empty", deficit_of(0));
      if (deficit_of(0) <= (longint'(CAP_QUANTA) + 1) * 16 * 1024) begin
        fail("queue 0 did not keep the refills of its wait");
      end

      // Queue 1 stops, so no refill lands beside the clamp
      @(negedge clk);
      base_backlog = '0;
      if (!keep_ring) base_ring = '0;
      repeat (200) @(posedge clk);
      if (!keep_ring) begin
        $display("  after the ring emptied: %0d bytes", deficit_of(0));
        if (deficit_of(0) != longint'(CAP_QUANTA) * 16 * 1024) begin
          fail("an empty ring did not cut the bank to four quanta");
        end
      end
      @(negedge clk);
      qcfg[0].weight = WEIGHT_W'(1);
      repeat (CLAMP_CYCLES) @(posedge clk);
      $display("  after WEIGHT 16 to 1: %0d bytes", deficit_of(0));
      if (deficit_of(0) != longint'(CAP_QUANTA) * 1024) begin
        fail("a WEIGHT write did not cut the bank to four quanta of the new weight");
      end
      repeat (100) @(posedge clk);
    end
    running = 1'b0;

    // Real-time queue 0 (weight 16, a 16 KB bucket) runs short jobs with long
    // gaps and work left in its ring, beside real-time queue 1 (weight 1), which
    // runs out of tokens and goes into debt with 16 KB tiles, and best-effort
    // queue 2 (weight 16). Queue 0 must bank nothing while it waits, which the
    // deficit checks above judge every cycle.
    phase = PH_RT_IDLE;
    job_tiles_min = 2;
    job_tiles_max = 4;
    gap_min = 1000;
    gap_max = 3000;
    qcfg = '0;
    for (int q = 0; q < QUEUES; q++) set_queue(q, 1'b0, 1, 32'h2000, 32'h10_0000);
    set_queue(0, 1'b1, 16, 32'h400, 32'h4000);
    set_queue(1, 1'b1, 1, 32'h1000, 32'h1_0000);
    set_queue(2, 1'b0, 16, 32'h2000, 32'h10_0000);
    base_backlog = '0;
    base_ring = '0;
    apply_reset();
    clear_stats();
    base_backlog = 16'h0007;
    base_ring = 16'h0007;
    running = 1'b1;
    repeat (RT_IDLE_CYCLES) @(posedge clk);
    running = 1'b0;
    report_shares("Idle real-time queue 0 beside real-time queue 1 in debt", 0, 2, bytes);
    $display("  jobs ended by queue 0: %0d, largest deficits %0d, %0d, %0d bytes", jobs_ended[0],
             deficit_max[0], deficit_max[1], deficit_max[2]);
    if (jobs_ended[0] < 20) fail("queue 0 ran too few jobs");
    if (bytes[2] == 0) fail("best-effort queue 2 starved");
    if (idle_rises != 0) fail("an idle real-time queue gained credit");
    job_tiles_min = 8;
    job_tiles_max = 16;
    gap_min = 50;
    gap_max = 250;

    // Best-effort queue 4 has work in its ring but its next job never starts,
    // as when its writes never return. It banks refills and holds every one of
    // them back, so the 8:4:2:1 queues must still get each refill within the
    // hold and keep their shares.
    phase = PH_STALL;
    fast_walker = 1'b0;
    qcfg = '0;
    for (int q = 0; q < QUEUES; q++) set_queue(q, 1'b0, 1, 32'h2000, 32'h10_0000);
    set_queue(0, 1'b0, 8, 32'h2000, 32'h10_0000);
    set_queue(1, 1'b0, 4, 32'h2000, 32'h10_0000);
    set_queue(2, 1'b0, 2, 32'h2000, 32'h10_0000);
    set_queue(3, 1'b0, 1, 32'h2000, 32'h10_0000);
    set_queue(STALL_QUEUE, 1'b0, 16, 32'h2000, 32'h10_0000);
    base_backlog = '0;
    base_ring = '0;
    apply_reset();
    clear_stats();
    base_backlog = 16'h000f;
    base_ring = 16'h000f | (16'h1 << STALL_QUEUE);
    running = 1'b1;
    repeat (STALL_CYCLES) @(posedge clk);
    running = 1'b0;
    report_shares("8:4:2:1 beside queue 4 stalled with work in its ring", 0, 4, bytes);
    begin
      longint total;
      total = bytes[0] + bytes[1] + bytes[2] + bytes[3];
      $display("  %0.2f bytes a cycle, queue 4 deficit %0d bytes",
               real'(total) / real'(STALL_CYCLES), deficit_of(STALL_QUEUE));
    end
    $display("  longest wait from walker ready to grant: %0d cycles", longest_wait);
    if (deficit_of(STALL_QUEUE) <= 0) fail("queue 4 never held credit, so nothing was held");
    if (longest_wait < HOLD_CYCLES / 2) fail("no refill was held for queue 4");
    if (longest_wait >= HOLD_CYCLES + GAP_DECISION_CYCLES)
      fail("a refill waited longer than the hold for a stalled queue");
    check_shares("8:4:2:1 beside a stalled queue", fair_queues, bytes, FAIR_TOLERANCE);

    // The same, but queue 4 has only its last job in the ring, past its
    // end-of-job marker and waiting for its writes. It banks refills and holds
    // none of them back, so every decision stays fast.
    phase = PH_WALKED;
    fast_walker = 1'b0;
    qcfg = '0;
    for (int q = 0; q < QUEUES; q++) set_queue(q, 1'b0, 1, 32'h2000, 32'h10_0000);
    set_queue(0, 1'b0, 8, 32'h2000, 32'h10_0000);
    set_queue(1, 1'b0, 4, 32'h2000, 32'h10_0000);
    set_queue(2, 1'b0, 2, 32'h2000, 32'h10_0000);
    set_queue(3, 1'b0, 1, 32'h2000, 32'h10_0000);
    set_queue(STALL_QUEUE, 1'b0, 16, 32'h2000, 32'h10_0000);
    base_backlog = '0;
    base_ring = '0;
    apply_reset();
    clear_stats();
    base_backlog = 16'h000f;
    base_ring = 16'h000f | (16'h1 << STALL_QUEUE);
    base_walked = 16'h1 << STALL_QUEUE;
    running = 1'b1;
    repeat (WALKED_CYCLES) @(posedge clk);
    running = 1'b0;
    report_shares("8:4:2:1 beside queue 4 with only a walked job in its ring", 0, 4, bytes);
    $display("  queue 4 deficit %0d bytes", deficit_of(STALL_QUEUE));
    $display("  longest wait from walker ready to grant: %0d cycles", longest_wait);
    if (deficit_of(STALL_QUEUE) <= 0) fail("queue 4 never held credit, so nothing was tested");
    if (longest_wait >= DECISION_CYCLES) fail("a refill was held for a walked ring");
    check_shares("8:4:2:1 beside a walked ring", fair_queues, bytes, FAIR_TOLERANCE);
    base_walked = '0;

    // Queue 4 (weight 16, mode CAP) runs short jobs with gaps beside the 8:4:2:1
    // queues, capped by a byte bucket of 4 bytes a cycle and through every gap
    // and every end-of-job marker. It gets no tile while capped, its markers
    // still go out, its bucket never falls below minus one tile, and the others
    // keep their shares without waiting on it.
    phase = PH_CAP;
    fast_walker = 1'b0;
    job_tiles_min = 2;
    job_tiles_max = 6;
    gap_min = 150;
    gap_max = 450;
    qcfg = '0;
    for (int q = 0; q < QUEUES; q++) set_queue(q, 1'b0, 1, 32'h2000, 32'h10_0000);
    set_queue(0, 1'b0, 8, 32'h2000, 32'h10_0000);
    set_queue(1, 1'b0, 4, 32'h2000, 32'h10_0000);
    set_queue(2, 1'b0, 2, 32'h2000, 32'h10_0000);
    set_queue(3, 1'b0, 1, 32'h2000, 32'h10_0000);
    set_queue(CAP_QUEUE, 1'b0, 16, 32'h2000, 32'h10_0000);
    qcfg[CAP_QUEUE].qos_mode = QOS_CAP;
    base_backlog = '0;
    base_ring = '0;
    apply_reset();
    clear_stats();
    cap_tiles = 0;
    cap_markers = 0;
    cap_resumes = 0;
    base_backlog = 16'h000f | (16'h1 << CAP_QUEUE);
    base_ring = 16'h000f | (16'h1 << CAP_QUEUE);
    running = 1'b1;
    repeat (CAP_CYCLES) @(posedge clk);
    running = 1'b0;
    report_shares("8:4:2:1 beside capped queue 4", 0, 4, bytes);
    $display("  queue 4: %0d tiles, %0d jobs, %0d markers granted while capped, %0d resumes",
             cap_tiles, jobs_ended[CAP_QUEUE], cap_markers, cap_resumes);
    $display("  queue 4: %0d bytes against %0d allowed", bytes[CAP_QUEUE],
             CAP_RATE * CAP_CYCLES + CAP_DEPTH + TILE_MAX);
    $display("  longest wait from walker ready to grant: %0d cycles", longest_wait);
    // A queue capped just after its charge leaves the refill to the cycle after,
    // so the decision may take one cycle longer than without a cap.
    if (longest_wait > DECISION_CYCLES) fail("a decision waited on the capped queue");
    if (cap_markers < 20) fail("too few markers granted while capped");
    if (cap_resumes < 20) fail("too few resumes with a kept deficit");
    if (bytes[CAP_QUEUE] >= CAP_RATE * CAP_CYCLES + CAP_DEPTH + TILE_MAX) begin
      fail("queue 4 moved more than its cap allows");
    end
    if (bytes[CAP_QUEUE] < CAP_RATE * CAP_CYCLES / 2) fail("queue 4 was starved");
    check_shares("8:4:2:1 beside a capped queue", fair_queues, bytes, FAIR_TOLERANCE);
    job_tiles_min = 8;
    job_tiles_max = 16;
    gap_min = 50;
    gap_max = 250;

    // Random classes, weights, backlog and eligibility with a fast walker
    phase = PH_RANDOM;
    fast_walker = 1'b1;
    qcfg = '0;
    for (int q = 0; q < QUEUES; q++) begin
      set_queue(q, ($urandom_range(9, 0) < 3), $urandom_range(16, 1), $urandom_range(
                32'h4000, 32'h40), $urandom_range(32'h10_0000, 32'h4000));
      qcfg[q].qos_mode = ($urandom_range(1, 0) == 0) ? QOS_CAP : QOS_MARK;
    end
    base_backlog = '0;
    base_ring = '0;
    apply_reset();
    clear_stats();
    running = 1'b1;
    repeat (RANDOM_CYCLES) @(posedge clk);
    running = 1'b0;
    $display("Random phase: %0d grants", grants);
    if (grants < 1000) fail("too few grants in the random phase");

    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1, "itb_sched unit test failed");
    end
  end

endmodule
