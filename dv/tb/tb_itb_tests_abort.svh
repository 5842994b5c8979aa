// Tests of ABORT timing around the completion record, included in tb_tests

    typedef struct {
      longint last_b;
      longint record_in;
      longint abort_at;
      bit     recorded;
    } race_t;

    // Reset the engine alone, so that the next run starts from the same state
    task automatic reset_engine();
      bus.lock.get();
      @(negedge vif.clk);
      vif.rst_n = 0;
      repeat (4) @(negedge vif.clk);
      tb_scoreboard::jobs.delete();
      tb_memory::clear_errors();
      tb_scoreboard::reset_live();
      vif.rst_n = 1;
      bus.lock.put();
      repeat (4) @(posedge vif.clk);
    endtask

    // One run of the race job from reset. With abort_due above 0 the ABORT write starts
    // lead cycles before abort_due, counted from the doorbell write. The result gives
    // the last data response, the record's entry into the write buffer and the abort
    // pulse in the same count, and whether the job ended with its record.
    task automatic race_run(int q, tb_desc d, longint abort_due, int lead, output race_t result);
      tb_job           job;
      longint unsigned start;
      bit        [31:0] status;
      bit        [31:0] syn;
      bit        [ 1:0] resp;
      int               waited;
      result = '{default: 0};
      reset_engine();
      setup(q);
      job = cluster.submit(q, d);
      start = vif.cycle;
      cluster.doorbell(q);
      if (abort_due > 0) begin
        while (vif.cycle < start + 64'(abort_due - lead)) @(posedge vif.clk);
        bus.write(q * QUEUE_PAGE + REG_CTRL, CTRL_ENABLE | CTRL_ABORT, 4'hF, 3'b010, resp);
      end

      waited = 0;
      while (!vif.irq[q] && waited < 100000) begin
        @(posedge vif.clk);
        waited++;
      end
      if (!vif.irq[q]) begin
        tb_run::fail($sformatf("%s: neither a record nor a fault after the ABORT", job.name()));
        return;
      end

      // Later effects would show up within these cycles
      repeat (500) @(posedge vif.clk);
      cluster.rd(q, REG_IRQ_STATUS, status);
      cluster.wr(q, REG_IRQ_STATUS, status);
      cluster.rd(q, REG_FAULT_SYN, syn);
      if ((status & IRQ_FAULT) != 0) begin
        if ((status & IRQ_DONE) != 0 || job.record_seen)
          tb_run::fail($sformatf("%s: ABORT syndrome and a completion record", job.name()));
        if (syn[7:0] != SYN_ABORT)
          tb_run::fail($sformatf("%s: syndrome 0x%02h, expected ABORT", job.name(), syn[7:0]));
        cluster.wr(q, REG_CTRL, CTRL_ENABLE | CTRL_RESUME);
        void'(cluster.drop_failed(q));
      end else begin
        if (syn[7:0] != SYN_NONE)
          tb_run::fail($sformatf("%s: completed with syndrome 0x%02h", job.name(), syn[7:0]));
        cluster.collect(q);
        if (cluster.queues[q].open.size() != 0)
          tb_run::fail($sformatf("%s: interrupt without a fault, yet HEAD did not move", job.name()));
        result.recorded = 1;
      end

      result.last_b = longint'(job.last_b_cycle - start);
      if (vif.record_in_cycle[q] > start) result.record_in = longint'(vif.record_in_cycle[q] - start);
      if (vif.abort_cycle[q] > start) result.abort_at = longint'(vif.abort_cycle[q] - start);
    endtask

    // An ABORT lands in each cycle from 4 before to 4 after the cycle in which the
    // job's record enters the write buffer. Every run must end with the record and
    // no syndrome or with the ABORT syndrome and no record, and the aborted runs must
    // all come before the recorded ones.
    task automatic test_abort_record_race();
      int     q;
      int     w;
      int     h;
      tb_desc d;
      race_t  first;
      race_t  run;
      int     lead;
      longint target;
      bit     recorded[int];
      int     aborted_runs;
      int     recorded_runs;
      bus.random_delays = 0;
      tb_mem_cfg::no_backpressure(60);

      // A fill or a copy, so that one read ID or two are in use
      q = int'(tb_rng::range(0, 4));
      w = int'(tb_rng::range(8, 160));
      h = int'(tb_rng::range(1, 16));
      if (tb_rng::chance(50)) begin
        d = fill_job(with_rect(surface(w, h, SWZ_ARGB, 0), 0, 0, w, h), tb_rng::word());
      end else begin
        d = copy_job(source_for(0, w, h), with_rect(surface(w, h, SWZ_ARGB, 0), 0, 0, w, h));
      end
      tb_run::note($sformatf("queue %0d, %s", q, d.describe()));

      // The record's cycle from a run without ABORT
      race_run(q, d, 0, 0, first);
      if (!first.recorded || first.record_in == 0) begin
        tb_run::fail("the run without ABORT wrote no record");
        return;
      end
      tb_run::note($sformatf("without ABORT: last data response %0d, record in the buffer %0d cycles after the doorbell",
                             first.last_b, first.record_in));

      // The write's latency to the abort pulse is learned from the probe
      lead = 4;
      aborted_runs = 0;
      recorded_runs = 0;
      for (int k = -4; k <= 4; k++) begin
        target = first.record_in + longint'(k);
        for (int attempt = 0; attempt < 4; attempt++) begin
          race_run(q, d, target, lead, run);
          if (tb_run::errors != 0) return;
          if (run.last_b != first.last_b)
            tb_run::fail($sformatf("offset %0d: last data response at %0d, %0d in the run without ABORT",
                                   k, run.last_b, first.last_b));
          if (run.abort_at == target) break;
          lead += int'(run.abort_at - target);
          if (attempt == 3)
            tb_run::fail($sformatf("offset %0d: the ABORT took effect at %0d, not at %0d", k,
                                   run.abort_at, target));
        end
        if (run.recorded && run.record_in != first.record_in)
          tb_run::fail($sformatf("offset %0d: record entered the buffer at %0d, %0d without ABORT", k,
                                 run.record_in, first.record_in));
        recorded[k] = run.recorded;
        if (run.recorded) recorded_runs++;
        else aborted_runs++;
        if (run.recorded) tb_run::note($sformatf("ABORT at offset %0d: record, no syndrome", k));
        else tb_run::note($sformatf("ABORT at offset %0d: ABORT syndrome, no record", k));
        if (tb_run::errors != 0) return;
      end

      if (aborted_runs == 0 || recorded_runs == 0)
        tb_run::fail($sformatf("%0d aborted and %0d recorded runs, the offsets missed the race",
                               aborted_runs, recorded_runs));
      for (int k = -3; k <= 4; k++)
        if (recorded[k-1] && !recorded[k])
          tb_run::fail($sformatf("the job was recorded with ABORT at offset %0d and aborted at %0d", k - 1, k));
      bus.random_delays = 1;
    endtask

    typedef struct {
      longint record_in;
      longint abort_at;
      longint younger_first_write;
      longint younger_record_in;
      longint younger_bytes_at_abort;
      longint younger_window;
      bit     older_recorded;
      int     fault_index;
    } younger_race_t;

    // One run of an older job and a fence-waived younger job on queue q beside a list of
    // jobs on queue other, from reset. With abort_due above 0 the ABORT write starts lead
    // cycles before abort_due, counted from the doorbell of q. Each job must end with its
    // record and no syndrome or with the ABORT syndrome and no record, the younger job
    // that was writing is aborted, and the other queue completes every job.
    task automatic younger_run(int q, int other, tb_desc older_d, tb_desc younger_d, tb_desc other_list[$],
                               bit [63:0] rng_state, longint abort_due, int lead, output younger_race_t result);
      tb_job           older;
      tb_job           younger;
      tb_job           other_jobs[$];
      longint unsigned start;
      longint unsigned b_cycle;
      bit        [31:0] status;
      bit        [31:0] syn;
      bit        [31:0] word;
      bit        [31:0] head;
      bit        [ 1:0] resp;
      int               waited;
      bit               watching_records;
      longint           record_in;
      longint           younger_record_in;
      result = '{default: 0};
      result.fault_index = -1;
      reset_engine();

      // The memory picks among due IDs at random, so every run replays the same draws
      tb_rng::state = rng_state;
      setup(q, 4, 16);
      setup(other, 3);
      foreach (other_list[i]) other_jobs.push_back(host_of(other).submit(other, other_list[i]));
      older = cluster.submit(q, older_d);
      younger = cluster.submit(q, younger_d);
      result.younger_window = longint'(younger.window_bytes);
      host_of(other).doorbell(other);
      start = vif.cycle;
      cluster.doorbell(q);

      // The older job's record is the first of the queue
      watching_records = 1;
      record_in = 0;
      younger_record_in = 0;
      fork
        while (watching_records) begin
          @(posedge vif.clk);
          if (record_in == 0 && vif.record_in_cycle[q] > start)
            record_in = longint'(vif.record_in_cycle[q] - start);
          else if (record_in != 0 && younger_record_in == 0 && vif.record_in_cycle[q] > start + 64'(record_in))
            younger_record_in = longint'(vif.record_in_cycle[q] - start);
        end
      join_none

      if (abort_due > 0) begin
        tb_scoreboard::fault_allowed[q] = 1;
        while (vif.cycle < start + 64'(abort_due - lead)) @(posedge vif.clk);
        bus.write(q * QUEUE_PAGE + REG_CTRL, CTRL_ENABLE | CTRL_ABORT, 4'hF, 3'b010, resp);
        b_cycle = vif.cycle;
        result.younger_bytes_at_abort = longint'(younger.bytes_written);
        older.stop_writes(b_cycle);
        younger.stop_writes(b_cycle);

        // Both jobs are held to the ABORT outcome until the queue halts
        waited = 0;
        forever begin
          while (!vif.irq[q] && waited < 100000) begin
            @(posedge vif.clk);
            waited++;
          end
          if (!vif.irq[q]) begin
            tb_run::fail($sformatf("%s: no fault within 100000 cycles of the ABORT", younger.name()));
            watching_records = 0;
            return;
          end
          cluster.rd(q, REG_IRQ_STATUS, status);
          cluster.wr(q, REG_IRQ_STATUS, status);
          if ((status & IRQ_DONE) != 0) cluster.collect(q);
          if ((status & IRQ_FAULT) != 0) break;
        end
        cluster.rd(q, REG_STATUS, word);
        if (word[3:0] != ST_HALT)
          tb_run::fail($sformatf("queue %0d raised FAULT but STATUS is 0x%0h", q, word));
        cluster.rd(q, REG_FAULT_SYN, syn);
        if (syn[7:0] != SYN_ABORT)
          tb_run::fail($sformatf("queue %0d: syndrome 0x%02h, expected ABORT", q, syn[7:0]));
        cluster.rd(q, REG_FAULT_ADDR_LO, word);
        if (word != 0) tb_run::fail($sformatf("queue %0d: FAULT_ADDR 0x%08h after an ABORT", q, word));
        cluster.rd(q, REG_FAULT_INDEX, word);
        result.fault_index = int'(word[11:0]);

        // Later effects would show up within these cycles
        repeat (500) @(posedge vif.clk);
        cluster.collect(q);
        result.older_recorded = older.record_seen;
        if (older.record_seen && result.fault_index == older.index)
          tb_run::fail($sformatf("%s: completion record and the ABORT syndrome", older.name()));
        if (!older.record_seen && result.fault_index != older.index)
          tb_run::fail($sformatf("%s: neither a record nor the ABORT syndrome (FAULT_INDEX %0d)", older.name(),
                                 result.fault_index));
        if (younger.record_seen)
          tb_run::fail($sformatf("%s: writing at the ABORT, yet it wrote a completion record", younger.name()));
        if (older.record_seen && result.fault_index != younger.index)
          tb_run::fail($sformatf("%s: aborted after the older job completed, yet FAULT_INDEX is %0d",
                                 younger.name(), result.fault_index));
        cluster.rd(q, REG_HEAD, head);
        if (int'(head) != (older.record_seen ? younger.index : older.index))
          tb_run::fail($sformatf("queue %0d: HEAD %0d in HALT, older job at %0d %s", q, head, older.index,
                                 older.record_seen ? "recorded" : "aborted"));

        // RESUME moves HEAD past the failed job, so a younger job aborted with the older runs again
        cluster.wr(q, REG_CTRL, CTRL_ENABLE | CTRL_RESUME);
        void'(cluster.drop_failed(q));
        cluster.wait_idle(q);
      end else begin
        cluster.wait_idle(q);
      end
      result.younger_first_write = (younger.first_write_cycle > start) ?
          longint'(younger.first_write_cycle - start) : 0;
      host_of(other).wait_idle(other);
      watching_records = 0;
      result.record_in = record_in;
      result.younger_record_in = younger_record_in;
      foreach (other_jobs[i])
        if (!other_jobs[i].record_seen)
          tb_run::fail($sformatf("%s on the other queue has no record", other_jobs[i].name()));
      if (vif.abort_cycle[q] > start) result.abort_at = longint'(vif.abort_cycle[q] - start);
    endtask

    // An older job and a fence-waived younger job of one queue, with the younger one writing
    // when the older job's record enters the write buffer. An ABORT lands in each cycle from 4
    // before to 4 after that cycle, while another queue runs four jobs. The older job either
    // completes or is aborted, the aborted runs come before the recorded ones, and the younger
    // job is aborted every time.
    task automatic test_abort_record_younger();
      int            q;
      int            other;
      int            w;
      int            h;
      tb_desc        older_d;
      tb_desc        younger_d;
      tb_desc        other_list[$];
      bus.random_delays = 0;
      tb_mem_cfg::no_backpressure(150);

      // A short fill or copy ahead of a long fill
      q = int'(tb_rng::range(0, 4));
      other = 8;
      w = int'(tb_rng::range(8, 160));
      h = int'(tb_rng::range(1, 16));
      if (tb_rng::chance(50)) begin
        older_d = fill_job(with_rect(surface(w, h, SWZ_ARGB, 0), 0, 0, w, h), tb_rng::word());
      end else begin
        older_d = copy_job(source_for(0, w, h), with_rect(surface(w, h, SWZ_ARGB, 0), 0, 0, w, h));
      end
      // The younger job is a fill, because a younger copy first wrote 66 cycles after the
      // record of an older 103x12 copy had entered the write buffer, and 41 and 33 cycles
      // after that of an older 118x6 and 30x13 fill
      younger_d = fill_job(with_rect(surface(512, 48, SWZ_ARGB, 0), 0, 0, 512, 48), tb_rng::word());
      younger_d.fence_waive = 1;
      repeat (4) other_list.push_back(random_job(64));
      younger_case(q, other, older_d, younger_d, other_list);
      if (tb_run::errors != 0) return;

      // A younger copy, whose reads are issued once the older job's last tile is granted,
      // is still writing when a 512-pixel fill slice ahead of it gets its record
      older_d = fill_job(with_rect(surface(512, 16, SWZ_ARGB, 0), 0, 0, 512, 16), tb_rng::word());
      younger_d = copy_job(source_for(0, 256, 32), with_rect(surface(256, 32, SWZ_ARGB, 0), 0, 0, 256, 32));
      younger_d.fence_waive = 1;
      younger_case(q, other, older_d, younger_d, other_list);
      bus.random_delays = 1;
    endtask

    // ABORT in each cycle from 4 before to 4 after the older record enters the write buffer
    task automatic younger_case(int q, int other, tb_desc older_d, tb_desc younger_d, tb_desc other_list[$]);
      younger_race_t first;
      younger_race_t run;
      bit     [63:0] rng_state;
      int            lead;
      longint        target;
      bit            recorded[int];
      string         outcome;
      int            aborted_runs;
      int            recorded_runs;
      rng_state = tb_rng::state;
      tb_run::note($sformatf("queue %0d, older %s", q, older_d.describe()));
      tb_run::note($sformatf("queue %0d, younger %s", q, younger_d.describe()));

      // The records' cycles from a run without ABORT
      younger_run(q, other, older_d, younger_d, other_list, rng_state, 0, 0, first);
      if (tb_run::errors != 0) return;
      if (first.record_in == 0 || first.younger_record_in == 0) begin
        tb_run::fail("the run without ABORT wrote no record for one of the jobs");
        return;
      end
      tb_run::note($sformatf({"without ABORT: older record in the buffer %0d, younger first write %0d, ",
                              "younger record %0d cycles after the doorbell"}, first.record_in,
                             first.younger_first_write, first.younger_record_in));
      if (first.younger_first_write == 0 || first.younger_first_write >= first.record_in - 4 ||
          first.younger_record_in <= first.record_in + 64) begin
        tb_run::fail("the younger job is not writing around the older job's record");
        return;
      end

      lead = 4;
      aborted_runs = 0;
      recorded_runs = 0;
      for (int k = -4; k <= 4; k++) begin
        target = first.record_in + longint'(k);
        for (int attempt = 0; attempt < 4; attempt++) begin
          younger_run(q, other, older_d, younger_d, other_list, rng_state, target, lead, run);
          if (tb_run::errors != 0) begin
            tb_run::note($sformatf("offset %0d: ABORT at %0d, older record in the buffer at %0d", k,
                                   run.abort_at, run.record_in));
            return;
          end
          if (run.abort_at == target) break;
          lead += int'(run.abort_at - target);
          if (attempt == 3)
            tb_run::fail($sformatf("offset %0d: the ABORT took effect at %0d, not at %0d", k,
                                   run.abort_at, target));
        end
        if (run.younger_bytes_at_abort == 0 || run.younger_bytes_at_abort >= run.younger_window)
          tb_run::fail($sformatf("offset %0d: the younger job had written %0d of %0d bytes at the ABORT", k,
                                 run.younger_bytes_at_abort, run.younger_window));
        if (run.older_recorded && run.record_in != first.record_in)
          tb_run::fail($sformatf("offset %0d: older record entered the buffer at %0d, %0d without ABORT", k,
                                 run.record_in, first.record_in));
        recorded[k] = run.older_recorded;
        if (run.older_recorded) recorded_runs++;
        else aborted_runs++;
        if (run.older_recorded) outcome = "completed";
        else outcome = "aborted";
        tb_run::note($sformatf("ABORT at offset %0d: older job %s, younger job aborted after %0d bytes, FAULT_INDEX %0d",
                               k, outcome, run.younger_bytes_at_abort, run.fault_index));
        if (tb_run::errors != 0) return;
      end

      if (aborted_runs == 0 || recorded_runs == 0)
        tb_run::fail($sformatf("%0d aborted and %0d completed runs of the older job, the offsets missed the race",
                               aborted_runs, recorded_runs));
      for (int k = -3; k <= 4; k++)
        if (recorded[k-1] && !recorded[k])
          tb_run::fail($sformatf("the older job was recorded with ABORT at offset %0d and aborted at %0d", k - 1,
                                 k));
    endtask

    task automatic run_abort(string name, output bit known);
      known = 1'b1;
      case (name)
        "abort_record_race": test_abort_record_race();
        "abort_record_younger": test_abort_record_younger();
        default: known = 1'b0;
      endcase
    endtask
