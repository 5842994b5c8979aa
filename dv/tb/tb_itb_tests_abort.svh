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

    task automatic run_abort(string name, output bit known);
      known = 1'b1;
      case (name)
        "abort_record_race": test_abort_record_race();
        default: known = 1'b0;
      endcase
    endtask
