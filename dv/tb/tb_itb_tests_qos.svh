// Tests of bandwidth regulation, included in tb_tests

    localparam int MODE_OFF = 0;
    localparam int MODE_MARK = 1;
    localparam int MODE_CAP = 2;
    localparam int WR_CAP_MAX = 28;
    localparam bit [31:0] QOS_RESET = 32'h001C_0000;
    localparam bit [31:0] BW_RATE_RESET = 32'h2000;
    localparam bit [31:0] BW_DEPTH_MAX = 32'h10_0000;
    localparam longint BUCKET_FLOOR = -64'sh10_0000;

    // Longest stretch without traffic that still counts as busy, two 200-cycle read latencies
    localparam longint unsigned IDLE_LIMIT = 400;

    // QoS checker and memory-model hooks

    function longint unsigned qos_charged(int q);
      return tb_qos_stats::charged[q];
    endfunction

    function longint unsigned qos_tile_charged(int q);
      return tb_qos_stats::tile_charged[q];
    endfunction

    function longint unsigned qos_largest_tile(int q);
      return tb_qos_stats::largest_tile[q];
    endfunction

    function longint qos_bucket(int q);
      return tb_qos_stats::bucket[q];
    endfunction

    function longint unsigned qos_bursts(int q, int value);
      return tb_qos_stats::bursts[q][value];
    endfunction

    // Values below the threshold starve while a higher one waits, 0 restores plain order
    function void mem_starve_below(int value);
      if (value == 0) tb_mem_cfg::set_qos(MEM_QOS_NONE);
      else tb_mem_cfg::set_qos(MEM_QOS_STARVE, value);
    endfunction

    function void mem_slow_writes(longint unsigned lo, longint unsigned hi, int latency);
      if (hi > lo) tb_mem_cfg::slow_range(lo, hi - lo, latency);
      else tb_mem_cfg::no_slow_range();
    endfunction

    // Secure-page words of the contract

    function bit [31:0] qos_word(int qos_in, int qos_over, int mode, int wr_cap = WR_CAP_MAX);
      return {10'h0, 6'(wr_cap), 6'h0, 2'(mode), 4'(qos_over), 4'(qos_in)};
    endfunction

    // Stored value of a contract word after a write. As for WEIGHT, BW_DEPTH is clamped as the
    // whole merged word, so a set bit above the field stores the maximum.
    function bit [31:0] contract_stored(int offset, bit [31:0] old, bit [31:0] data, bit [3:0] strb);
      bit [31:0] merged;
      bit [31:0] value;
      for (int b = 0; b < 4; b++) merged[b*8+:8] = strb[b] ? data[b*8+:8] : old[b*8+:8];
      value = 0;
      case (offset)
        SEC_QOS: begin
          value[7:0] = merged[7:0];
          value[9:8] = (merged[9:8] == 2'd3) ? 2'd2 : merged[9:8];
          value[21:16] = (merged[21:16] == 0) ? 6'd1 : (merged[21:16] > WR_CAP_MAX) ? 6'(WR_CAP_MAX) :
              merged[21:16];
        end
        SEC_BW_RATE: value[15:0] = merged[15:0];
        default: value = (merged > BW_DEPTH_MAX) ? BW_DEPTH_MAX : merged;
      endcase
      return value;
    endfunction

    task automatic secure_read(int q, int offset, output bit [31:0] value);
      bit [1:0] resp;
      bus.read(SECURE_PAGE + q * SECURE_STRIDE + offset, 3'b000, value, resp);
      if (resp != RESP_OKAY)
        tb_run::fail($sformatf("secure read of queue %0d word 0x%02h answered %0d", q, offset, resp));
    endtask

    // Rate and depth first, so a mode that leaves OFF loads the new depth
    task automatic set_contract(int q, int mode, int rate, int depth, int qos_in = 0, int qos_over = 0,
                                int wr_cap = WR_CAP_MAX);
      hyp.write(q * SECURE_STRIDE + SEC_BW_RATE, 32'(rate));
      hyp.write(q * SECURE_STRIDE + SEC_BW_DEPTH, 32'(depth));
      hyp.write(q * SECURE_STRIDE + SEC_QOS, qos_word(qos_in, qos_over, mode, wr_cap));
    endtask

    task automatic set_mode(int q, int mode, int qos_in = 0, int qos_over = 0, int wr_cap = WR_CAP_MAX);
      hyp.write(q * SECURE_STRIDE + SEC_QOS, qos_word(qos_in, qos_over, mode, wr_cap));
    endtask

    task automatic moved_total(int queues[$], output longint unsigned value);
      longint unsigned moved;
      value = 0;
      foreach (queues[i]) begin
        moved_bytes(queues[i], moved);
        value += moved;
      end
    endtask

    // Tile bytes charged to queue q sampled every 1,024 cycles while sampling is set, and
    // the longest stretch in which no queue requested or wrote a byte
    bit              sampling;
    longint unsigned sample_cycle[$];
    longint unsigned sample_charged[$];
    longint unsigned longest_idle;

    task automatic sample_charges(int q);
      sample_cycle.delete();
      sample_charged.delete();
      while (sampling && tb_run::errors == 0) begin
        @(negedge vif.clk);
        sample_cycle.push_back(vif.cycle);
        sample_charged.push_back(qos_tile_charged(q));
        repeat (1023) @(negedge vif.clk);
      end
    endtask

    function longint unsigned bytes_on_bus();
      longint unsigned sum;
      sum = 0;
      for (int q = 0; q < QUEUES; q++) sum += tb_scoreboard::queue_read_bytes[q] + tb_scoreboard::queue_write_bytes[q];
      return sum;
    endfunction

    task automatic watch_idle(longint unsigned stop);
      longint unsigned last;
      longint unsigned since;
      last = bytes_on_bus();
      since = vif.cycle;
      longest_idle = 0;
      while (vif.cycle < stop && tb_run::errors == 0) begin
        @(negedge vif.clk);
        if (bytes_on_bus() != last) begin
          last = bytes_on_bus();
          since = vif.cycle;
        end else if (vif.cycle - since > longest_idle) begin
          longest_idle = vif.cycle - since;
        end
      end
    endtask

    // Every window between two samples stays below BW_RATE * N / 256 + BW_DEPTH + T
    function void check_cap_bound(string prefix, int q, int rate, int depth, longint unsigned tile);
      longint unsigned cycles;
      longint unsigned charged;
      longint unsigned bound;
      longint unsigned worst_cycles;
      longint unsigned worst_charged;
      longint unsigned worst_bound;
      real worst_ratio;
      real ratio;
      int last;
      worst_ratio = 0.0;
      worst_cycles = 0;
      worst_charged = 0;
      worst_bound = 0;
      last = sample_cycle.size() - 1;
      if (last < 1) begin
        tb_run::fail($sformatf("queue %0d: %0d samples of its tile charges", q, sample_cycle.size()));
        return;
      end
      for (int i = 0; i < sample_cycle.size(); i++)
        for (int j = i + 1; j < sample_cycle.size(); j++) begin
          cycles = sample_cycle[j] - sample_cycle[i];
          charged = sample_charged[j] - sample_charged[i];
          bound = 64'(rate) * cycles / 256 + 64'(depth) + tile;
          ratio = real'(charged) / real'(bound);
          if (ratio > worst_ratio) begin
            worst_ratio = ratio;
            worst_cycles = cycles;
            worst_charged = charged;
            worst_bound = bound;
          end
          if (charged >= bound) begin
            tb_run::fail($sformatf("queue %0d charged %0d tile bytes in the %0d cycles from cycle %0d, bound %0d",
                                   q, charged, cycles, sample_cycle[i], bound));
            return;
          end
        end
      cycles = sample_cycle[last] - sample_cycle[0];
      charged = sample_charged[last] - sample_charged[0];
      bound = 64'(rate) * cycles / 256 + 64'(depth) + tile;
      $display("PERF %s_capped_bytes %0d tile bytes in %0d cycles, bound %0d%s", prefix, charged, cycles, bound,
               perf_verdict(charged < bound));
      $display("PERF %s_capped_closest %0d tile bytes in %0d cycles, bound %0d (%0.1f %%) over %0d windows%s", prefix,
               worst_charged, worst_cycles, worst_bound, 100.0 * worst_ratio,
               sample_cycle.size() * (sample_cycle.size() - 1) / 2, perf_verdict(worst_ratio < 1.0));
    endfunction

    // A capped best-effort queue beside three backlogged uncapped queues weighted 8:4:2.
    // The three run alone first, so the engine's rate with the capped queue can be compared.
    task automatic cap_fairness(bit short_jobs);
      int queues[3] = '{1, 6, 12};
      int weights[3] = '{8, 4, 2};
      int all_queues[$];
      int uncapped[$];
      int capped;
      int rates[4] = '{128, 256, 512, 1024};
      int depths[3] = '{4096, 16384, 65536};
      int rate;
      int depth;
      string prefix;
      longint unsigned baseline_window;
      longint unsigned window;
      longint unsigned start;
      longint unsigned base_start;
      longint unsigned base_end;
      longint unsigned start_bytes[3];
      longint unsigned end_bytes[3];
      longint unsigned moved[3];
      longint unsigned capped_start;
      longint unsigned capped_end;
      longint unsigned total;
      longint unsigned tile;
      longint unsigned base_idle;
      real share;
      real weighted;
      real base_rate;
      real rate_with_cap;
      bit started;
      capped = 14;
      baseline_window = 100_000;
      window = 300_000;
      prefix = short_jobs ? "qos_cap_fairness_short" : "qos_cap_fairness";
      rate = rates[tb_rng::range(0, 3)];
      depth = depths[tb_rng::range(0, 2)];
      if (short_jobs) begin
        rate = 256;
        depth = 4096;
      end
      tb_mem_cfg::no_backpressure(200);
      foreach (queues[i]) begin
        setup(queues[i], 3, weights[i]);
        uncapped.push_back(queues[i]);
        all_queues.push_back(queues[i]);
      end
      all_queues.push_back(capped);
      setup(capped, 3, 8);
      set_contract(capped, MODE_CAP, rate, depth);
      tb_run::note($sformatf("queue %0d in CAP at BW_RATE %0d, BW_DEPTH %0d, %s jobs", capped, rate, depth,
                             short_jobs ? "short fenced" : "mixed"));

      feeding = 1;
      foreach (queues[i]) begin
        automatic int q = queues[i];
        fork
          feed(q, 4, FEED_MIXED);
        join_none
      end
      do begin
        repeat (100) @(posedge vif.clk);
        started = 1;
        foreach (queues[i])
          if (fed[queues[i]].size() == 0 || (fed[queues[i]][0].first_read_cycle == 0 &&
                                             fed[queues[i]][0].bytes_written == 0))
            started = 0;
      end while (!started && tb_run::errors == 0);
      repeat (2000) @(posedge vif.clk);

      // The three uncapped queues alone
      start = vif.cycle;
      fork
        watch_idle(start + baseline_window);
      join_none
      moved_total(uncapped, base_start);
      while (vif.cycle < start + baseline_window && tb_run::errors == 0) @(posedge vif.clk);
      moved_total(uncapped, base_end);
      repeat (2) @(posedge vif.clk);
      base_idle = longest_idle;
      base_rate = real'(base_end - base_start) / real'(baseline_window);

      // The capped queue joins
      fork
        feed(capped, short_jobs ? 6 : 4, short_jobs ? FEED_SHORT : FEED_MIXED);
      join_none
      while ((fed[capped].size() == 0 || (fed[capped][0].first_read_cycle == 0 &&
                                          fed[capped][0].bytes_written == 0)) && tb_run::errors == 0)
        @(posedge vif.clk);
      repeat (2000) @(posedge vif.clk);

      start = vif.cycle;
      tb_qos_stats::open_window(start);
      sampling = 1;
      fork
        sample_charges(capped);
        watch_idle(start + window);
      join_none
      foreach (queues[i]) moved_bytes(queues[i], start_bytes[i]);
      moved_bytes(capped, capped_start);
      while (vif.cycle < start + window && tb_run::errors == 0) @(posedge vif.clk);
      foreach (queues[i]) moved_bytes(queues[i], end_bytes[i]);
      moved_bytes(capped, capped_end);
      repeat (1100) @(posedge vif.clk);
      sampling = 0;
      tile = qos_largest_tile(capped);

      // Let the capped queue drain at full speed
      set_mode(capped, MODE_OFF);
      feeding = 0;

      total = 0;
      foreach (queues[i]) begin
        moved[i] = end_bytes[i] - start_bytes[i];
        total += moved[i];
      end
      foreach (queues[i]) begin
        bit met;
        share = 100.0 * real'(moved[i]) / real'((total != 0) ? total : 1);
        weighted = 100.0 * real'(weights[i]) / 14.0;
        met = share >= 0.95 * weighted && share <= 1.05 * weighted;
        $display("PERF %s_share_w%0d %0.2f %% target %0.2f%s", prefix, weights[i], share, weighted,
                 perf_verdict(met));
        $display("  queue %0d weight %0d moved %0d bytes in the window", queues[i], weights[i], moved[i]);
        if (!met)
          tb_run::fail($sformatf("weight-%0d share %0.2f %% is outside 5%% of %0.2f %% beside the capped queue",
                                 weights[i], share, weighted));
      end
      total += capped_end - capped_start;
      rate_with_cap = real'(total) / real'(window);
      $display("PERF %s_moved %0.1f B/clk, %0.1f B/clk for the three queues alone, target %0.1f%s", prefix,
               rate_with_cap, base_rate, 0.9 * base_rate, perf_verdict(rate_with_cap >= 0.9 * base_rate));
      $display("PERF %s_capped_moved %0.2f B/clk, BW_RATE %0d is %0.2f B/clk", prefix,
               real'(capped_end - capped_start) / real'(window), rate, real'(rate) / 256.0);

      // The counters also hold descriptor and record bytes, which the cap does not bound,
      // so this figure is only printed
      $display("PERF %s_capped_counted %0d bytes in RD_BYTES and WR_BYTES in %0d cycles, tile bound %0d", prefix,
               capped_end - capped_start, window, 64'(rate) * window / 256 + 64'(depth) + tile);
      $display("PERF %s_longest_idle %0d cycles without a read request or a written byte, %0d for the three queues alone, target below %0d%s",
               prefix, longest_idle, base_idle, IDLE_LIMIT, perf_verdict(longest_idle < IDLE_LIMIT));
      $display("  largest tile charge of queue %0d: %0d bytes", capped, tile);
      if (rate_with_cap < 0.9 * base_rate)
        tb_run::fail($sformatf("the engine moved %0.1f B/clk with the capped queue, %0.1f B/clk without it",
                               rate_with_cap, base_rate));
      if (longest_idle >= IDLE_LIMIT)
        tb_run::fail($sformatf("the engine moved nothing for %0d cycles beside the capped queue", longest_idle));
      check_cap_bound(prefix, capped, rate, depth, tile);
      wait fork;
    endtask

    task automatic test_qos_cap_fairness();
      cap_fairness(0);
    endtask

    task automatic test_qos_cap_fairness_short();
      cap_fairness(1);
    endtask

    // Real-time jobs one doorbell at a time, then a ring of them back to back
    task automatic rt_round(int q, int doorbells, int burst, output longint unsigned worst_first,
                            output real rate);
      tb_job job;
      tb_job burst_jobs[$];
      longint unsigned rung;
      longint unsigned start;
      longint unsigned stop;
      worst_first = 0;
      for (int n = 0; n < doorbells && tb_run::errors == 0; n++) begin
        repeat (tb_rng::range(300, 2500)) @(posedge vif.clk);
        job = host_of(q).submit(q, copy_job(source_for(0, 64, 32), with_rect(surface(64, 32), 0, 0, 64, 32)));
        timed_doorbell(q, rung);
        wait_until_first_read(job, 200_000);
        host_of(q).wait_idle(q);
        $display("    doorbell %0d: descriptor read after %0d, its data by %0d, surface read after %0d cycles", n,
                 job.desc_read_cycle - rung, job.desc_done_cycle - rung, job.first_read_cycle - rung);
        if (job.first_read_cycle - rung > worst_first) worst_first = job.first_read_cycle - rung;
      end
      for (int n = 0; n < burst; n++)
        burst_jobs.push_back(host_of(q).submit(q, copy_job(source_for(0, 128, 32),
                                                           with_rect(surface(128, 32), 0, 0, 128, 32))));
      timed_doorbell(q, start);
      host_of(q).wait_idle(q);
      stop = 0;
      foreach (burst_jobs[i]) if (burst_jobs[i].record_cycle > stop) stop = burst_jobs[i].record_cycle;
      rate = 1000.0 * real'(burst) / real'(stop - start);
    endtask

    // A real-time cluster queue beside a best-effort queue at a middle value and, in the
    // second round, a queue in MARK whose bucket is negative and whose QOS_OVER the memory
    // starves
    task automatic test_qos_rt_starve();
      int rt_q;
      int mid_q;
      int low_q;
      longint unsigned first_alone;
      longint unsigned first_beside;
      real rate_alone;
      real rate_beside;
      int low_rounds;
      rt_q = 0;
      mid_q = 11;
      low_q = 6;
      tb_mem_cfg::no_backpressure(200);
      mem_starve_below(2);
      setup(rt_q, 4, 4, 1);
      setup(mid_q, 3, 4);
      setup(low_q, 3, 4);
      set_contract(rt_q, MODE_OFF, 32'h2000, 32'h10_0000, 12);
      set_contract(mid_q, MODE_OFF, 32'h2000, 32'h10_0000, 6);
      set_contract(low_q, MODE_MARK, 16, 4096, 8, 1);

      feeding = 1;
      fork
        feed(mid_q, 4, FEED_MIXED);
      join_none
      while ((fed[mid_q].size() == 0 || (fed[mid_q][0].first_read_cycle == 0 &&
                                         fed[mid_q][0].bytes_written == 0)) && tb_run::errors == 0)
        @(posedge vif.clk);
      tb_run::note("real-time queue beside the middle queue alone");
      rt_round(rt_q, 8, 8, first_alone, rate_alone);

      // The low queue overdraws its 4 KB bucket with its first tiles
      fork
        feed(low_q, 4, FEED_MIXED);
      join_none
      low_rounds = 0;
      while (qos_bucket(low_q) >= 0 && tb_run::errors == 0 && low_rounds < 400) begin
        repeat (500) @(posedge vif.clk);
        low_rounds++;
      end
      if (qos_bucket(low_q) >= 0) tb_run::fail($sformatf("queue %0d never overdrew its bucket", low_q));
      tb_run::note("real-time queue beside the middle queue and the starved low queue");
      rt_round(rt_q, 8, 8, first_beside, rate_beside);
      if (qos_bucket(low_q) >= 0)
        tb_run::fail($sformatf("queue %0d was back in budget by the end of the round", low_q));

      $display("PERF qos_rt_starve_first_read %0d cycles beside the low queue, %0d without, target 2500%s",
               first_beside, first_alone, perf_verdict(first_beside <= 2500));
      $display("PERF qos_rt_starve_job_rate %0.3f jobs per 1000 cycles beside the low queue, %0.3f without, target %0.3f%s",
               rate_beside, rate_alone, 0.8 * rate_alone, perf_verdict(rate_beside >= 0.8 * rate_alone));
      $display("  low queue %0d bursts at QOS_OVER 1: %0d, at QOS_IN 8 or raised: %0d", low_q, qos_bursts(low_q, 1),
               qos_bursts(low_q, 8) + qos_bursts(low_q, 12) + qos_bursts(low_q, 6));
      tb_run::check("first_read", first_beside <= 2500,
                    $sformatf("real-time first surface read %0d cycles after its doorbell beside the low queue",
                              first_beside));
      tb_run::check("job_rate", rate_beside >= 0.8 * rate_alone,
                    $sformatf("real-time job rate %0.3f per 1000 cycles beside the low queue, %0.3f without it",
                              rate_beside, rate_alone));

      // Both queues drain in mode OFF with the memory arbitrating as usual
      mem_starve_below(0);
      set_mode(low_q, MODE_OFF, 8, 1);
      feeding = 0;
      wait fork;
    endtask

    // Write bursts of queue q at the AW and B handshakes against its WR_CAP. The AW that was
    // already presented when a lowered cap took effect may still go, once.
    bit              wr_watching;
    int              wr_cap_now;
    longint unsigned wr_cap_from;
    int              wr_most;

    task automatic watch_write_cap(int q);
      longint unsigned aw_prev;
      longint unsigned b_prev;
      longint unsigned outstanding;
      bit grace;
      int cap_seen;
      aw_prev = tb_scoreboard::aw_bursts[q];
      b_prev = tb_scoreboard::b_bursts[q];
      cap_seen = wr_cap_now;
      grace = 0;
      wr_most = 0;
      while (wr_watching && tb_run::errors == 0) begin
        @(negedge vif.clk);
        if (wr_cap_now != cap_seen && vif.cycle > wr_cap_from) begin
          grace = wr_cap_now < cap_seen;
          cap_seen = wr_cap_now;
        end
        if (tb_scoreboard::aw_bursts[q] != aw_prev) begin
          outstanding = aw_prev - b_prev;
          if (outstanding >= 64'(cap_seen)) begin
            if (grace) begin
              tb_run::note($sformatf("queue %0d: the AW presented before WR_CAP fell to %0d went with %0d outstanding",
                                     q, cap_seen, outstanding));
            end else begin
              tb_run::fail($sformatf("queue %0d issued a write burst in cycle %0d with %0d outstanding, WR_CAP %0d",
                                     q, vif.cycle - 1, outstanding, cap_seen));
            end
          end
          grace = 0;
        end
        aw_prev = tb_scoreboard::aw_bursts[q];
        b_prev = tb_scoreboard::b_bursts[q];
        if (int'(aw_prev - b_prev) > wr_most) wr_most = int'(aw_prev - b_prev);
      end
    endtask

    task automatic set_write_cap(int q, int cap);
      hyp.write(q * SECURE_STRIDE + SEC_QOS, qos_word(0, 0, MODE_OFF, cap));
      wr_cap_from = vif.cycle;
      wr_cap_now = cap;
    endtask

    // Jobs of a list kept depth deep on the ring of q while feeding is set
    task automatic feed_list(int q, tb_desc list[$], int depth);
      tb_host h;
      bit added;
      h = host_of(q);
      while (feeding && list.size() > 0 && tb_run::errors == 0) begin
        added = 0;
        while (list.size() > 0 && h.queues[q].open.size() < depth) begin
          fed[q].push_back(h.submit(q, list.pop_front()));
          added = 1;
        end
        if (added) h.doorbell(q);
        repeat (200) @(posedge vif.clk);
        h.collect(q);
      end
      h.wait_idle(q);
    endtask

    // Bytes written per cycle by q's copies, run back to back
    task automatic write_rate(int q, int jobs, output real rate);
      tb_desc list[$];
      longint unsigned start;
      longint unsigned written_start;
      longint unsigned written_end;
      repeat (jobs) list.push_back(copy_job(source_for(0, 256, 32), with_rect(surface(256, 32), 0, 0, 256, 32)));
      read_counter(q, REG_WR_BYTES_LO, written_start);
      start = vif.cycle;
      run_jobs(q, list);
      read_counter(q, REG_WR_BYTES_LO, written_end);
      rate = real'(written_end - written_start) / real'(vif.cycle - start);
    endtask

    // One queue writes into the slow range under its WR_CAP while another keeps writing
    task automatic test_qos_wr_cap();
      int slow_q;
      int fast_q;
      longint unsigned slow_lo;
      longint unsigned slow_hi;
      tb_surf_t pool;
      tb_desc slow_list[$];
      real alone;
      real capped_8;
      real capped_28;
      slow_q = 3;
      fast_q = 9;
      tb_mem_cfg::no_backpressure(200);
      setup(slow_q, 3, 4);
      setup(fast_q, 3, 4);
      write_rate(fast_q, 3, alone);

      // Fills of 64x16 into one surface of the slow range
      pool = surface(64 * 8, 16 * 12, SWZ_ARGB, 0);
      slow_lo = pool.base;
      slow_hi = pool.base + 64'(pool.stride) * 64'(pool.height);
      mem_slow_writes(slow_lo, slow_hi, 1500);
      for (int y = 0; y < 12; y++)
        for (int x = 0; x < 8; x++) slow_list.push_back(fill_job(with_rect(pool, x * 64, y * 16, 64, 16), tb_rng::word()));

      set_write_cap(slow_q, 8);
      wr_watching = 1;
      feeding = 1;
      fork
        watch_write_cap(slow_q);
        feed_list(slow_q, slow_list, 4);
      join_none
      repeat (5000) @(posedge vif.clk);
      write_rate(fast_q, 3, capped_8);
      if (wr_most != 8)
        tb_run::fail($sformatf("queue %0d reached %0d write bursts outstanding under WR_CAP 8", slow_q, wr_most));

      // The default cap leaves four entries
      set_write_cap(slow_q, 28);
      repeat (5000) @(posedge vif.clk);
      write_rate(fast_q, 3, capped_28);

      // Lowered below the count outstanding, then raised
      set_write_cap(slow_q, 3);
      repeat (6000) @(posedge vif.clk);
      set_write_cap(slow_q, 1);
      repeat (6000) @(posedge vif.clk);
      set_write_cap(slow_q, 8);

      $display("PERF qos_wr_cap_fast_queue %0.2f B/clk written beside WR_CAP 8, %0.2f beside WR_CAP 28, %0.2f alone",
               capped_8, capped_28, alone);
      $display("  queue %0d: most write bursts outstanding %0d", slow_q, wr_most);
      feeding = 0;
      mem_slow_writes(0, 0, 0);
      host_of(slow_q).wait_idle(slow_q);
      wr_watching = 0;
      wait fork;
    endtask

    // Wait until q's job stops moving: no byte written for quiet cycles
    task automatic wait_paused(tb_job job, int quiet, int max_cycles = 400_000);
      longint unsigned last;
      longint unsigned since;
      int waited;
      last = job.bytes_written;
      since = vif.cycle;
      waited = 0;
      while (vif.cycle < since + 64'(quiet) && waited < max_cycles && !job.record_seen) begin
        @(posedge vif.clk);
        waited++;
        if (job.bytes_written != last) begin
          last = job.bytes_written;
          since = vif.cycle;
        end
      end
      if (job.record_seen || waited >= max_cycles)
        tb_run::fail($sformatf("%s was never paused by its cap at BW_RATE 0", job.name()));
    endtask

    // A capped queue at BW_RATE 0 after its bucket is spent: ABORT (seed 1) or a read error
    // (other seeds) still ends the job, and a clean one-tile job still writes its record
    task automatic test_qos_rate0_abort();
      int q;
      int other;
      tb_desc d;
      tb_job job;
      tb_job held;
      tb_surf_t src;
      longint unsigned lo;
      longint unsigned hi;
      longint unsigned at;
      longint unsigned rung;
      bit [1:0] resp;
      q = 5;
      other = 9;
      setup(q, 4, 1);
      setup(other, 3);
      set_contract(q, MODE_CAP, 0, 4096);
      fork
        run_queue_random(other, 6);
        begin
          src = source_for(0, 512, 64);
          d = copy_job(src, with_rect(surface(512, 64), 0, 0, 512, 64));
          if (tb_run::seed == 1) begin
            job = host_of(q).submit(q, d, 1);
            host_of(q).doorbell(q);
            while (job.bytes_written == 0 && tb_run::errors == 0) @(posedge vif.clk);
            wait_paused(job, 4000);
            if (qos_bucket(q) >= 0) tb_run::fail($sformatf("queue %0d paused with a bucket of %0d", q, qos_bucket(q)));
            tb_run::note($sformatf("%s paused after %0d of %0d bytes, bucket %0d", job.name(), job.bytes_written,
                                   job.window_bytes, qos_bucket(q)));
            bus.write(q * QUEUE_PAGE + REG_CTRL, CTRL_ENABLE | CTRL_ABORT, 4'hF, 3'b010, resp);
            at = vif.cycle;
            job.stop_writes(at);
            check_fault(q, job, SYN_ABORT, 0, 0);
          end else begin
            lo = src.base + 64'(src.stride) * 64'(src.y + 2);
            hi = lo + 64'(src.stride) * 2;
            tb_memory::add_error(lo, hi, RESP_SLVERR, 0);
            job = host_of(q).submit(q, d, 1);
            at = vif.cycle;
            host_of(q).doorbell(q);
            while (job.stop_cycle == 0 && tb_run::errors == 0 && vif.cycle < at + 200_000) @(posedge vif.clk);
            if (qos_bucket(q) >= 0)
              tb_run::fail($sformatf("queue %0d took its read error with a bucket of %0d", q, qos_bucket(q)));
            tb_run::note($sformatf("%s took its read error with a bucket of %0d", job.name(), qos_bucket(q)));
            at = job.stop_cycle;
            check_fault(q, job, SYN_RD_SLVERR, lo, hi);
            tb_memory::clear_errors();
          end
          $display("PERF qos_rate0_fault_to_halt %0d cycles", vif.cycle - at);
          resume(q);

          // A one-tile fill overdraws a 300-byte bucket after its 256-byte descriptor
          set_mode(q, MODE_OFF);
          set_contract(q, MODE_CAP, 0, 300);
          job = host_of(q).submit(q, fill_job(with_rect(surface(16, 4), 0, 0, 16, 4), tb_rng::word()));
          timed_doorbell(q, rung);
          host_of(q).wait_idle(q, 10_000);
          $display("PERF qos_rate0_capped_record %0d cycles from the doorbell to DONE",
                   job.record_cycle - rung);
          if (qos_bucket(q) >= 0)
            tb_run::fail($sformatf("queue %0d ended its one-tile job with a bucket of %0d", q, qos_bucket(q)));

          // The next job waits for the bucket, which BW_RATE 0 never refills
          held = host_of(q).submit(q, fill_job(with_rect(surface(16, 4), 0, 0, 16, 4), tb_rng::word()));
          host_of(q).doorbell(q);
          repeat (10_000) @(posedge vif.clk);
          if (held.bytes_written != 0 || held.record_seen)
            tb_run::fail($sformatf("%s ran on queue %0d at BW_RATE 0 with a spent bucket", held.name(), q));
          set_mode(q, MODE_OFF);
          host_of(q).wait_idle(q);
        end
      join
    endtask

    // MARK far below the floor and back, then OFF to CAP after heavy traffic
    task automatic test_qos_overdraw_floor();
      int q;
      int depth;
      longint unsigned start;
      longint unsigned moved;
      longint unsigned over_before;
      longint unsigned in_before;
      longint unsigned t0;
      longint unsigned charged_at;
      longint unsigned charged_after;
      longint unsigned last;
      longint unsigned since;
      longint unsigned tile;
      q = 7;
      tb_mem_cfg::no_backpressure(200);
      setup(q, 3, 1);
      set_contract(q, MODE_MARK, 1, 4096, 9, 2);

      // 2.5 MB of traffic at 1 byte per 256 cycles: a 22-bit bucket without the floor wraps
      moved_bytes(q, start);
      feeding = 1;
      fork
        feed(q, 4, FEED_MIXED);
      join_none
      do begin
        repeat (2000) @(posedge vif.clk);
        moved_bytes(q, moved);
      end while (moved - start < 64'h28_0000 + 4096 && tb_run::errors == 0);
      if (qos_bucket(q) > BUCKET_FLOOR + 1024)
        tb_run::fail($sformatf("queue %0d bucket %0d after %0d bytes at 1 B per 256 cycles, floor %0d", q,
                               qos_bucket(q), moved - start, BUCKET_FLOOR));
      feeding = 0;
      wait fork;
      $display("  queue %0d moved %0d bytes in MARK, bursts at QOS_OVER %0d, at QOS_IN %0d", q, moved - start,
               qos_bursts(q, 2), qos_bursts(q, 9));
      if (qos_bursts(q, 2) == 0) tb_run::fail("no burst carried QOS_OVER during the overdraw");

      // 64 top-ups of 16 KB bring 1 MB of debt back to zero in 16,384 cycles, and the
      // deeper bucket keeps the second copy in budget
      hyp.write(q * SECURE_STRIDE + SEC_BW_RATE, 32'h4000);
      hyp.write(q * SECURE_STRIDE + SEC_BW_DEPTH, BW_DEPTH_MAX);
      t0 = vif.cycle;
      repeat (1000) @(posedge vif.clk);
      over_before = qos_bursts(q, 2);
      in_before = qos_bursts(q, 9);
      run_one(q, small_copy());
      if (qos_bursts(q, 2) == over_before || qos_bursts(q, 9) != in_before)
        tb_run::fail($sformatf("a copy %0d cycles after the refill started was not marked over budget",
                               vif.cycle - t0));
      while (vif.cycle < t0 + 24_000) @(posedge vif.clk);
      over_before = qos_bursts(q, 2);
      in_before = qos_bursts(q, 9);
      run_one(q, small_copy());
      if (qos_bursts(q, 2) != over_before || qos_bursts(q, 9) == in_before)
        tb_run::fail($sformatf("a copy %0d cycles after the refill started was still marked over budget",
                               vif.cycle - t0));

      // Heavy traffic in OFF, then CAP at rate 0 must start from a full 256 KB bucket
      set_mode(q, MODE_OFF, 9, 2);
      moved_bytes(q, start);
      feeding = 1;
      fork
        feed(q, 4, FEED_MIXED);
      join_none
      do begin
        repeat (2000) @(posedge vif.clk);
        moved_bytes(q, moved);
      end while (moved - start < 64'h20_0000 && tb_run::errors == 0);
      depth = 32'h4_0000;
      hyp.write(q * SECURE_STRIDE + SEC_BW_RATE, 0);
      hyp.write(q * SECURE_STRIDE + SEC_BW_DEPTH, 32'(depth));

      // Charges during the mode write count toward the lower check only, so neither
      // check can fail on the cycle in which the mode changes. The bucket is spent by every
      // charge, and the bound holds the tile charges alone.
      tb_qos_stats::open_window(vif.cycle);
      set_mode(q, MODE_CAP, 9, 2);
      charged_at = qos_tile_charged(q);
      last = qos_charged(q);
      since = vif.cycle;
      while (vif.cycle < since + 10_000 && tb_run::errors == 0) begin
        @(posedge vif.clk);
        if (qos_charged(q) != last) begin
          last = qos_charged(q);
          since = vif.cycle;
        end
      end
      charged_after = qos_tile_charged(q) - charged_at;
      tile = qos_largest_tile(q);
      $display("PERF qos_overdraw_floor_cap_from_off %0d bytes charged, %0d of them for tiles after the mode write, depth %0d, largest tile %0d",
               last, charged_after, depth, tile);
      if (last <= 64'(depth) || charged_after >= 64'(depth) + tile)
        tb_run::fail($sformatf("queue %0d charged %0d bytes, %0d for tiles, after entering CAP at rate 0, expected above %0d and tiles below %0d",
                               q, last, charged_after, depth, 64'(depth) + tile));
      set_mode(q, MODE_OFF, 9, 2);
      feeding = 0;
      wait fork;
    endtask

    // Contract words written at random while three queues run
    task automatic test_qos_regs_midtraffic();
      int queues[3] = '{2, 7, 13};
      int offsets[3] = '{SEC_QOS, SEC_BW_RATE, SEC_BW_DEPTH};
      bit [31:0] model[QUEUES][3];
      bit [31:0] data;
      bit [31:0] value;
      bit [3:0] strb;
      bit [1:0] resp;
      int q;
      int k;
      for (int i = 0; i < QUEUES; i++) model[i] = '{QOS_RESET, BW_RATE_RESET, BW_DEPTH_MAX};
      tb_mem_cfg::no_backpressure(200);
      foreach (queues[i]) setup(queues[i], 3, 2);
      feeding = 1;
      foreach (queues[i]) begin
        automatic int qq = queues[i];
        fork
          feed(qq, 3, FEED_MIXED);
        join_none
      end
      repeat (3000) @(posedge vif.clk);
      for (int n = 0; n < 60 && tb_run::errors == 0; n++) begin
        q = queues[tb_rng::range(0, 2)];
        k = int'(tb_rng::range(0, 2));
        data = tb_rng::word();

        // Unlisted QOS bits stay 0, because whether a set bit above WR_CAP counts in its clamp
        // is not specified
        if (k == 0) begin
          data[31:22] = 0;
          data[15:10] = 0;
        end
        case (tb_rng::range(0, 3))
          0: data[9:8] = 2'd3;
          1: data[21:16] = tb_rng::chance(50) ? 6'd0 : 6'(tb_rng::range(29, 63));
          2: data[20:0] = 21'(tb_rng::range(32'h10_0001, 32'h1F_FFFF));
          default: ;
        endcase
        strb = tb_rng::chance(60) ? 4'hF : 4'(tb_rng::range(0, 15));
        bus.write(SECURE_PAGE + q * SECURE_STRIDE + offsets[k], data, strb, 3'b000, resp);
        if (resp != RESP_OKAY) tb_run::fail($sformatf("secure write of queue %0d word 0x%02h answered %0d", q, offsets[k], resp));
        model[q][k] = contract_stored(offsets[k], model[q][k], data, strb);
        secure_read(q, offsets[k], value);
        if (value != model[q][k])
          tb_run::fail($sformatf("queue %0d word 0x%02h reads 0x%08h after writing 0x%08h with strobes %b, expected 0x%08h",
                                 q, offsets[k], value, data, strb, model[q][k]));
        repeat (tb_rng::range(200, 3000)) @(posedge vif.clk);
      end

      // Every other queue keeps its reset contract
      for (int i = 0; i < QUEUES; i++)
        for (int j = 0; j < 3; j++) begin
          secure_read(i, offsets[j], value);
          if (value != model[i][j])
            tb_run::fail($sformatf("queue %0d word 0x%02h reads 0x%08h, expected 0x%08h", i, offsets[j], value,
                                   model[i][j]));
        end
      foreach (queues[i]) set_mode(queues[i], MODE_OFF);
      feeding = 0;
      wait fork;
    endtask

    // Non-secure accesses to the contract words of every queue, one of them running
    task automatic test_qos_regs_nonsecure();
      int offsets[3] = '{SEC_QOS, SEC_BW_RATE, SEC_BW_DEPTH};
      bit [31:0] expected[3];
      bit [31:0] value;
      bit [1:0] resp;
      bit [2:0] prots[4] = '{3'b010, 3'b011, 3'b110, 3'b111};
      bit [31:0] attempts[3] = '{32'h0000_0202, 0, 0};
      int run_q;
      int done_before;
      tb_host host;
      run_q = 4;
      setup(run_q, 3, 1);
      set_contract(run_q, MODE_OFF, 32'h2000, 32'h10_0000, 5, 3);
      feeding = 1;
      fork
        feed(run_q, 4, FEED_MIXED);
      join_none
      repeat (3000) @(posedge vif.clk);
      for (int q = 0; q < QUEUES; q++) begin
        expected = '{QOS_RESET, BW_RATE_RESET, BW_DEPTH_MAX};
        if (q == run_q) expected[0] = qos_word(5, 3, MODE_OFF);
        foreach (offsets[k]) begin
          expect_read(SECURE_PAGE + q * SECURE_STRIDE + offsets[k], prots[tb_rng::range(0, 3)], 0, RESP_SLVERR,
                      "non-secure read of a contract word");
          expect_write(SECURE_PAGE + q * SECURE_STRIDE + offsets[k], attempts[k],
                       tb_rng::chance(70) ? 4'hF : 4'(tb_rng::range(1, 15)), prots[tb_rng::range(0, 3)],
                       RESP_SLVERR, "non-secure write of a contract word");
          secure_read(q, offsets[k], value);
          if (value != expected[k])
            tb_run::fail($sformatf("queue %0d word 0x%02h reads 0x%08h after a non-secure write, expected 0x%08h", q,
                                   offsets[k], value, expected[k]));
        end
      end

      // The running queue is not capped by the refused writes and keeps completing jobs
      host = host_of(run_q);
      done_before = host.queues[run_q].completed;
      repeat (60_000) @(posedge vif.clk);
      if (host.queues[run_q].completed < done_before + 3)
        tb_run::fail($sformatf("queue %0d completed %0d jobs in 60,000 cycles after the non-secure writes", run_q,
                               host.queues[run_q].completed - done_before));
      if (qos_bursts(run_q, 5) == 0) tb_run::fail("no burst of the running queue carried its QOS_IN of 5");
      feeding = 0;
      wait fork;
    endtask

    // Reset with caps set and traffic on six queues, then an access in the first cycle
    // after reset, the reset contract of every queue and uncapped jobs
    task automatic test_qos_reset_traffic();
      int first_times[5];
      int later_times[5];
      bit [31:0] value;
      int delay_lo[2] = '{300, 3000};
      int delay_hi[2] = '{1500, 8000};
      longint unsigned zero_before[6];
      longint unsigned old_before[6];
      for (int round = 0; round < 2; round++) begin
        for (int q = 0; q < 6; q++) begin
          setup(q, 4);
          set_contract(q, (q % 2 == 0) ? MODE_CAP : MODE_MARK, q * 4, 2048 * (q + 1), q + 1, 15 - q,
                       q + 1);
        end
        for (int q = 0; q < 6; q++) begin
          automatic int qq = q;
          fork
            begin
              tb_desc list[$];
              repeat (4) list.push_back(random_job(64));
              while (list.size() > 0) void'(host_of(qq).submit(qq, list.pop_front()));
              host_of(qq).doorbell(qq);
            end
          join_none
        end
        wait fork;
        repeat (int'(tb_rng::range(delay_lo[round], delay_hi[round]))) @(posedge vif.clk);

        bus.lock.get();
        @(negedge vif.clk);
        vif.rst_n = 0;
        repeat (int'(tb_rng::range(2, 6))) @(negedge vif.clk);
        tb_scoreboard::jobs.delete();
        tb_memory::clear_errors();
        tb_scoreboard::reset_live();
        present_access(1, first_times);
        present_access(0, later_times);
        bus.lock.put();
        if (first_times != later_times)
          tb_run::fail($sformatf("first AXI4-Lite access after reset took cycles %p (AW, W, AR, B, R), later %p",
                                 first_times, later_times));
        for (int q = 0; q < QUEUES; q++) begin
          secure_read(q, SEC_QOS, value);
          if (value != QOS_RESET) tb_run::fail($sformatf("queue %0d QOS 0x%08h after reset", q, value));
          secure_read(q, SEC_BW_RATE, value);
          if (value != BW_RATE_RESET) tb_run::fail($sformatf("queue %0d BW_RATE 0x%08h after reset", q, value));
          secure_read(q, SEC_BW_DEPTH, value);
          if (value != BW_DEPTH_MAX) tb_run::fail($sformatf("queue %0d BW_DEPTH 0x%08h after reset", q, value));
        end
      end

      // Jobs run in mode OFF afterwards, the first doorbell right away
      for (int q = 0; q < 6; q++) begin
        zero_before[q] = qos_bursts(q, 0);
        old_before[q] = qos_bursts(q, q + 1);
      end
      for (int q = 0; q < 6; q++) setup(q);
      for (int q = 0; q < 6; q++) begin
        automatic int qq = q;
        fork
          run_queue_random(qq, 3);
        join_none
      end
      wait fork;
      for (int q = 0; q < 6; q++)
        if (qos_bursts(q, 0) == zero_before[q] || qos_bursts(q, q + 1) != old_before[q])
          tb_run::fail($sformatf("queue %0d after reset: %0d bursts at QoS 0 and %0d at its old QOS_IN", q,
                                 qos_bursts(q, 0) - zero_before[q], qos_bursts(q, q + 1) - old_before[q]));
    endtask

    function longint unsigned qos_cycle_budget(string name);
      case (name)
        "qos_cap_fairness", "qos_cap_fairness_short", "qos_rt_starve": return 1_500_000;
        "qos_wr_cap", "qos_overdraw_floor": return 1_000_000;
        default: return 600_000;
      endcase
    endfunction

    task automatic run_qos(string name, output bit known);
      known = 1'b1;
      case (name)
        "qos_cap_fairness": test_qos_cap_fairness();
        "qos_cap_fairness_short": test_qos_cap_fairness_short();
        "qos_rt_starve": test_qos_rt_starve();
        "qos_wr_cap": test_qos_wr_cap();
        "qos_rate0_abort": test_qos_rate0_abort();
        "qos_overdraw_floor": test_qos_overdraw_floor();
        "qos_regs_midtraffic": test_qos_regs_midtraffic();
        "qos_regs_nonsecure": test_qos_regs_nonsecure();
        "qos_reset_traffic": test_qos_reset_traffic();
        default: known = 1'b0;
      endcase
    endtask
