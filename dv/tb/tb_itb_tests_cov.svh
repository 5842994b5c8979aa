// Top-level tests of the test-plan cover points and of wrapped YUV422 rows, included in tb_tests

    // STATUS fields against the Lifecycle section
    function void check_status_word(int q, bit [31:0] status, string what);
      int state;
      state = int'(status[3:0]);
      if (state > ST_HALT || status[31:10] != 0 || status[7:4] != 0 ||
          status[STATUS_HALTED_BIT] != (state == ST_HALT) ||
          status[STATUS_BUSY_BIT] != (state != ST_IDLE && state != ST_HALT))
        tb_run::fail($sformatf("queue %0d STATUS 0x%0h %s breaks the STATUS fields", q, status, what));
    endfunction

    function string state_list(bit seen[9]);
      string names[9];
      string text;
      names = '{"IDLE", "FETCH", "VALIDATE", "LOAD", "READY", "RUN", "DRAIN", "RECORD", "HALT"};
      text = "";
      foreach (seen[s]) if (seen[s]) text = {text, (text == "") ? "" : " ", names[s]};
      return text;
    endfunction

    task automatic wait_cycle(longint unsigned at);
      while (vif.cycle < at) @(negedge vif.clk);
    endtask

    // Back-to-back STATUS reads of queue q while one job runs alone on it, until it has
    // its record and STATUS is IDLE, or until STATUS is HALT. With offset >= 0 one read
    // is placed offset cycles after the last beat of the job's descriptor. The states must
    // come in lifecycle order and IDLE may follow only the record.
    task automatic watch_states(int q, tb_job job, ref bit seen[9], input int offset = -1,
                                input int max_polls = 100000);
      bit [31:0] status;
      int state;
      int last;
      bit placed;
      last = ST_IDLE;
      placed = offset < 0;
      for (int n = 0; n < max_polls && tb_run::errors == 0; n++) begin
        if (!placed && job.desc_read_cycle != 0) begin
          while (job.desc_done_cycle == 0 && vif.cycle < job.desc_read_cycle + 20000) @(negedge vif.clk);
          wait_cycle(job.desc_done_cycle + 64'(offset));
          placed = 1;
        end
        host_of(q).rd(q, REG_STATUS, status);
        check_status_word(q, status, $sformatf("while %s runs", job.name()));
        state = int'(status[3:0]);
        seen[state] = 1;
        if (state == ST_HALT) return;
        if (state == ST_IDLE && last != ST_IDLE) begin
          if (!job.record_seen)
            tb_run::fail($sformatf("queue %0d STATUS went from %0d to IDLE before the record of %s",
                                   q, last, job.name()));
          return;
        end
        if (state != ST_IDLE && state < last)
          tb_run::fail($sformatf("queue %0d STATUS went back from %0d to %0d while %s runs", q, last,
                                 state, job.name()));
        if (state == ST_IDLE && job.record_seen) return;
        last = state;
      end
      tb_run::fail($sformatf("queue %0d: %s did not finish while STATUS was polled", q, job.name()));
    endtask

    // A real-time queue that wins every scheduling decision while its copy runs
    task automatic start_hog(int q, output tb_job hog);
      hyp.write(q * SECURE_STRIDE + SEC_TOK_RATE, 32'hFFFF_FFFF);
      hyp.write(q * SECURE_STRIDE + SEC_TOK_DEPTH, 32'hFFFF_FFFF);
      setup(q, 4, 16, 1);
      hog = host_of(q).submit(q, copy_job(source_for(0, 512, 96), with_rect(surface(512, 96), 0, 0, 512, 96)));
      host_of(q).doorbell(q);
      while (hog.bytes_written == 0 && tb_run::errors == 0) @(posedge vif.clk);
    endtask

    // Each job state read from STATUS
    task automatic test_cov_status();
      bit seen[9];
      tb_desc d;
      tb_job job;
      tb_job hog;
      tb_surf_t src;
      int q;
      q = 2;
      bus.random_delays = 0;
      tb_mem_cfg::no_backpressure(400);
      setup(q);

      // A large copy, then one with a table load, each polled throughout
      job = host_of(q).submit(q, copy_job(source_for(0, 512, 64), with_rect(surface(512, 64), 0, 0, 512, 64)));
      host_of(q).doorbell(q);
      watch_states(q, job, seen);
      host_of(q).wait_idle(q);
      d = copy_job(source_for(0, 64, 16), with_rect(surface(64, 16), 0, 0, 64, 16));
      load_tables(d, 1, 1);
      job = host_of(q).submit(q, d);
      host_of(q).doorbell(q);
      watch_states(q, job, seen);
      host_of(q).wait_idle(q);

      // One read at each offset after the descriptor arrives, for the short states
      for (int offset = 0; offset < 8; offset++) begin
        job = host_of(q).submit(q, copy_job(source_for(0, 32, 8), with_rect(surface(32, 8), 0, 0, 32, 8)));
        host_of(q).doorbell(q);
        watch_states(q, job, seen, offset);
        host_of(q).wait_idle(q);
      end

      // Beside a real-time queue that takes every tile
      start_hog(0, hog);
      for (int offset = 0; offset < 4; offset++) begin
        job = host_of(q).submit(q, copy_job(source_for(0, 32, 8), with_rect(surface(32, 8), 0, 0, 32, 8)));
        host_of(q).doorbell(q);
        watch_states(q, job, seen, offset);
        host_of(q).wait_idle(q);
      end
      host_of(0).wait_idle(0);

      // A read error halts the queue
      src = source_for(0, 64, 16);
      tb_memory::add_error(src.base, src.base + 64'(src.stride) * 16, RESP_SLVERR, 0);
      job = host_of(q).submit(q, copy_job(src, with_rect(surface(64, 16), 0, 0, 64, 16)), 1);
      host_of(q).doorbell(q);
      watch_states(q, job, seen);
      check_fault(q, job, SYN_RD_SLVERR, src.base, src.base + 64'(src.stride) * 16);
      tb_memory::clear_errors();
      resume(q);
      run_one(q, fill_job(surface(16, 4), tb_rng::word()));

      $display("NOTE STATUS showed %s", state_list(seen));
      foreach (seen[s])
        if (!seen[s] && s != 2 && s != 4)
          tb_run::fail($sformatf("STATUS never showed state %0d, which lasts at least one memory latency", s));
      bus.random_delays = 1;
    endtask

    // Write ABORT to queue q and check the outcome. A job caught before RECORD halts the queue
    // with ABORT, FAULT_ADDR 0 and its own index, a job in RECORD completes. With may_finish set
    // either outcome is accepted and reported.
    task automatic abort_and_check(int q, tb_job job, bit must_finish, bit may_finish, string what);
      bit [1:0] resp;
      bit [31:0] status;
      $display("NOTE ABORT %s of %s written from cycle %0d", what, job.name(), vif.cycle);
      bus.write(q * QUEUE_PAGE + REG_CTRL, CTRL_ENABLE | CTRL_ABORT, 4'hF, 3'b010, resp);
      if (resp != RESP_OKAY) tb_run::fail($sformatf("ABORT write %s answered %0d", what, resp));
      job.stop_writes(vif.cycle);
      while (!vif.irq[q] && tb_run::errors == 0) @(posedge vif.clk);
      host_of(q).rd(q, REG_IRQ_STATUS, status);
      if ((status & IRQ_FAULT) != 0) begin
        if (must_finish) tb_run::fail($sformatf("%s was aborted %s, in RECORD it must complete", job.name(), what));
        check_fault(q, job, SYN_ABORT, 0, 0);
        resume(q);
        $display("NOTE abort %s: %s aborted", what, job.name());
      end else begin
        if (!must_finish && !may_finish)
          tb_run::fail($sformatf("%s completed after an ABORT %s (IRQ_STATUS 0x%0h, record %s)", job.name(), what,
                                 status, job.record_seen ? "written" : "not written"));
        host_of(q).wait_idle(q);
        $display("NOTE abort %s: %s completed", what, job.name());
      end
    endtask

    // Poll STATUS until it shows state, then abort. A state that may pass unseen (READY) is
    // only reported when it does.
    task automatic abort_in_state(int q, tb_job job, int state, bit must_finish, bit may_finish, string what,
                                  bit required = 1);
      bit [31:0] status;
      int polls;
      polls = 0;
      do begin
        host_of(q).rd(q, REG_STATUS, status);
        polls++;
      end while (int'(status[3:0]) != state && !job.record_seen && polls < 100000 && tb_run::errors == 0);
      if (int'(status[3:0]) != state && required) begin
        tb_run::fail($sformatf("queue %0d never showed state %0d for an ABORT %s", q, state, what));
        return;
      end
      if (int'(status[3:0]) != state) begin
        $display("NOTE queue %0d never showed state %0d, so no ABORT %s", q, state, what);
        host_of(q).wait_idle(q);
        return;
      end
      abort_and_check(q, job, must_finish, may_finish, what);
    endtask

    // ABORT in every job state
    task automatic test_cov_abort_states();
      tb_desc d;
      tb_job job;
      tb_job hog;
      tb_surf_t src;
      bit [1:0] resp;
      int q;
      q = 2;
      bus.random_delays = 0;
      tb_mem_cfg::no_backpressure(400);
      setup(q);

      // IDLE: no effect
      bus.write(q * QUEUE_PAGE + REG_CTRL, CTRL_ENABLE | CTRL_ABORT, 4'hF, 3'b010, resp);
      expect_read(q * QUEUE_PAGE + REG_STATUS, 3'b010, ST_IDLE, RESP_OKAY, "ABORT while IDLE");
      expect_read(q * QUEUE_PAGE + REG_FAULT_SYN, 3'b010, SYN_NONE, RESP_OKAY, "ABORT while IDLE");
      expect_read(q * QUEUE_PAGE + REG_IRQ_STATUS, 3'b010, 0, RESP_OKAY, "ABORT while IDLE");
      run_one(q, fill_job(surface(16, 4), tb_rng::word()));

      // FETCH, RUN, DRAIN and RECORD of jobs alone on the queue
      job = host_of(q).submit(q, small_copy());
      host_of(q).doorbell(q);
      abort_in_state(q, job, 1, 0, 0, "in FETCH");
      job = host_of(q).submit(q, copy_job(source_for(0, 512, 64), with_rect(surface(512, 64), 0, 0, 512, 64)));
      host_of(q).doorbell(q);
      abort_in_state(q, job, 5, 0, 0, "in RUN");
      job = host_of(q).submit(q, copy_job(source_for(0, 256, 16), with_rect(surface(256, 16), 0, 0, 256, 16)));
      host_of(q).doorbell(q);
      abort_in_state(q, job, 6, 0, 1, "in DRAIN");
      job = host_of(q).submit(q, copy_job(source_for(0, 256, 16), with_rect(surface(256, 16), 0, 0, 256, 16)));
      host_of(q).doorbell(q);
      abort_in_state(q, job, 7, 1, 0, "in RECORD");

      // Short states: the write lands at each offset after the descriptor's last beat
      for (int offset = 0; offset < 8; offset++) begin
        job = host_of(q).submit(q, small_copy());
        host_of(q).doorbell(q);
        while (job.desc_done_cycle == 0 && tb_run::errors == 0) @(negedge vif.clk);
        wait_cycle(job.desc_done_cycle + 64'(offset));
        abort_and_check(q, job, 0, 0, $sformatf("%0d cycles after the descriptor", offset));
      end

      // READY, beside a real-time queue that takes every tile
      start_hog(0, hog);
      job = host_of(q).submit(q, small_copy());
      host_of(q).doorbell(q);
      abort_in_state(q, job, 4, 0, 0, "in READY", 0);
      host_of(0).wait_idle(0);

      // HALT: no effect, the first fault stays recorded
      src = source_for(0, 64, 16);
      tb_memory::add_error(src.base, src.base + 64'(src.stride) * 16, RESP_DECERR, 0);
      job = host_of(q).submit(q, copy_job(src, with_rect(surface(64, 16), 0, 0, 64, 16)), 1);
      host_of(q).doorbell(q);
      check_fault(q, job, SYN_RD_DECERR, src.base, src.base + 64'(src.stride) * 16);
      bus.write(q * QUEUE_PAGE + REG_CTRL, CTRL_ENABLE | CTRL_ABORT, 4'hF, 3'b010, resp);
      repeat (50) @(posedge vif.clk);
      expect_read(q * QUEUE_PAGE + REG_STATUS, 3'b010, ST_HALT | (1 << STATUS_HALTED_BIT), RESP_OKAY,
                  "ABORT while HALT");
      expect_read(q * QUEUE_PAGE + REG_FAULT_SYN, 3'b010, SYN_RD_DECERR, RESP_OKAY, "ABORT while HALT");
      expect_read(q * QUEUE_PAGE + REG_FAULT_INDEX, 3'b010, job.index, RESP_OKAY, "ABORT while HALT");
      expect_read(q * QUEUE_PAGE + REG_IRQ_STATUS, 3'b010, 0, RESP_OKAY, "ABORT while HALT");
      tb_memory::clear_errors();
      resume(q);
      run_one(q, fill_job(surface(16, 4), tb_rng::word()));
      bus.random_delays = 1;
    endtask

    // ABORT during the table loads of a job in LOAD
    task automatic test_cov_abort_load();
      tb_desc d;
      tb_job job;
      int q;
      q = 2;
      bus.random_delays = 0;
      tb_mem_cfg::no_backpressure(400);
      setup(q);
      for (int kind = 0; kind < 3; kind++) begin
        d = copy_job(source_for(0, 64, 16), with_rect(surface(64, 16), 0, 0, 64, 16));
        load_tables(d, kind != 1, kind != 0);
        job = host_of(q).submit(q, d);
        host_of(q).doorbell(q);
        abort_in_state(q, job, 3, 0, 0, $sformatf("in LOAD with%s%s", d.load_clut ? " CLUT" : "",
                                                 d.load_coef ? " COEF" : ""));
      end

      // Later jobs load and use their tables normally
      d = src_job(FMT_CLUT8, 0, 40, 12);
      load_tables(d, 1, 1);
      run_one(q, d);
      bus.random_delays = 1;
    endtask

    // Fence waived, with the older job faulting, the younger faulting and both faulting
    task automatic test_cov_waived_faults();
      tb_job older;
      tb_job younger;
      tb_desc d;
      tb_surf_t src;
      longint unsigned lo;
      longint unsigned hi;
      bit [31:0] value;
      int waited;
      int q;
      int ring;
      q = 11;
      ring = 16;
      setup(q);

      // Older job faults: the younger completes with its record and DONE while STATUS shows HALT
      tb_run::note("write error on the older job");
      d = copy_job(source_for(0, 256, 32), with_rect(surface(256, 32), 0, 0, 256, 32));
      lo = d.dst.base + 64'(d.dst.stride) * 6;
      hi = lo + 64'(d.dst.stride);
      tb_memory::add_error(lo, hi, RESP_SLVERR, 1);
      older = passenger.submit(q, d, 1);
      d = copy_job(source_for(0, 64, 24), with_rect(surface(64, 24), 0, 0, 64, 24));
      d.fence_waive = 1;
      younger = passenger.submit(q, d);
      passenger.wr(q, REG_IRQ_ENABLE, IRQ_FAULT);
      passenger.doorbell(q);
      waited = 0;
      while (!(younger.record_seen && vif.irq[q]) && waited < 400000) begin
        @(posedge vif.clk);
        waited++;
      end
      if (!younger.record_seen) tb_run::fail("the younger job wrote no record after the older job's fault");
      repeat (1000) @(posedge vif.clk);
      expect_read(q * QUEUE_PAGE + REG_STATUS, 3'b010, ST_HALT | (1 << STATUS_HALTED_BIT), RESP_OKAY,
                  "STATUS after the younger job completed beside the older fault");
      expect_read(q * QUEUE_PAGE + REG_HEAD, 3'b010, older.index, RESP_OKAY, "HEAD held at the failed job");
      expect_read(q * QUEUE_PAGE + REG_IRQ_STATUS, 3'b010, IRQ_DONE | IRQ_FAULT, RESP_OKAY,
                  "DONE of the younger job and FAULT of the older");
      check_fault(q, older, SYN_WR_SLVERR, lo, hi);
      passenger.wr(q, REG_IRQ_ENABLE, IRQ_DONE | IRQ_FAULT);
      tb_memory::clear_errors();
      resume(q);
      expect_read(q * QUEUE_PAGE + REG_HEAD, 3'b010, (younger.index + 1) % ring, RESP_OKAY,
                  "HEAD past both jobs after RESUME");
      passenger.collect(q);
      run_one(q, fill_job(surface(16, 4), tb_rng::word()));

      // Younger job faults alone: the older completes and the queue halts at the younger
      tb_run::note("read error on the younger job");
      older = passenger.submit(q, copy_job(source_for(0, 256, 32), with_rect(surface(256, 32), 0, 0, 256, 32)));
      src = source_for(0, 64, 16);
      lo = src.base + 64'(src.stride) * 8;
      hi = lo + 64'(src.stride) * 2;
      tb_memory::add_error(lo, hi, RESP_DECERR, 0);
      d = copy_job(src, with_rect(surface(64, 16), 0, 0, 64, 16));
      d.fence_waive = 1;
      younger = passenger.submit(q, d, 1);
      passenger.doorbell(q);
      check_fault(q, younger, SYN_RD_DECERR, lo, hi);
      if (!older.record_seen) tb_run::fail("the older job has no record when the younger job's fault halts the queue");
      expect_read(q * QUEUE_PAGE + REG_HEAD, 3'b010, younger.index, RESP_OKAY, "HEAD at the failed younger job");
      tb_memory::clear_errors();
      resume(q);
      expect_read(q * QUEUE_PAGE + REG_HEAD, 3'b010, (younger.index + 1) % ring, RESP_OKAY,
                  "HEAD past the younger job after RESUME");

      // Both fault: only the older fault is reported and the younger runs again after RESUME
      tb_run::note("write error on the older job and read error on the younger job");
      d = copy_job(source_for(0, 256, 32), with_rect(surface(256, 32), 0, 0, 256, 32));
      lo = d.dst.base + 64'(d.dst.stride) * 2;
      hi = lo + 64'(d.dst.stride);
      tb_memory::add_error(lo, hi, RESP_SLVERR, 1);
      older = passenger.submit(q, d, 1);
      src = source_for(0, 64, 16);
      tb_memory::add_error(src.base + 64'(src.stride) * 12, src.base + 64'(src.stride) * 14, RESP_SLVERR, 0);
      d = copy_job(src, with_rect(surface(64, 16), 0, 0, 64, 16));
      d.fence_waive = 1;
      younger = passenger.submit(q, d);
      passenger.doorbell(q);
      check_fault(q, older, SYN_WR_SLVERR, lo, hi);
      waited = 0;
      while (younger.stop_cycle == 0 && waited < 400000) begin
        @(posedge vif.clk);
        waited++;
      end
      if (younger.stop_cycle == 0) tb_run::fail("the younger job never met its read error");
      repeat (2000) @(posedge vif.clk);
      if (younger.record_seen) tb_run::fail("the younger job wrote a record although its read failed");
      if (younger.outstanding_reads != 0 || younger.outstanding_writes != 0)
        tb_run::fail($sformatf("the younger job has %0d reads and %0d writes outstanding while the queue is halted",
                               younger.outstanding_reads, younger.outstanding_writes));
      expect_read(q * QUEUE_PAGE + REG_FAULT_SYN, 3'b010, SYN_WR_SLVERR, RESP_OKAY, "only the older fault reported");
      expect_read(q * QUEUE_PAGE + REG_FAULT_INDEX, 3'b010, older.index, RESP_OKAY, "only the older fault reported");
      expect_read(q * QUEUE_PAGE + REG_HEAD, 3'b010, older.index, RESP_OKAY, "HEAD at the older job");
      tb_memory::clear_errors();
      resume(q);
      expect_read(q * QUEUE_PAGE + REG_HEAD, 3'b010, younger.index, RESP_OKAY, "HEAD at the younger job after RESUME");
      passenger.wait_idle(q);
      expect_read(q * QUEUE_PAGE + REG_HEAD, 3'b010, (younger.index + 1) % ring, RESP_OKAY,
                  "HEAD past the younger job once it ran again");
    endtask

    // Reset while a queue fetches its descriptor and another queue's writes are outstanding
    task automatic test_cov_reset_fetch();
      tb_job copying;
      tb_job fetching;
      int times[5];
      int wait_cycles;
      for (int round = 0; round < 3; round++) begin
        tb_mem_cfg::no_backpressure(200 + 100 * round);
        setup(0);
        setup(1);
        copying = host_of(0).submit(0, copy_job(source_for(0, 512, 64), with_rect(surface(512, 64), 0, 0, 512, 64)));
        host_of(0).doorbell(0);
        while ((copying.bytes_written == 0 || tb_scoreboard::writes_out == 0) && tb_run::errors == 0)
          @(posedge vif.clk);
        fetching = host_of(1).submit(1, fill_job(surface(16, 4), tb_rng::word()));
        host_of(1).doorbell(1);
        while (fetching.desc_read_cycle == 0 && tb_run::errors == 0) @(posedge vif.clk);
        wait_cycles = int'(tb_rng::range(2, 40));
        repeat (wait_cycles) @(posedge vif.clk);
        if (fetching.desc_done_cycle != 0 || tb_scoreboard::reads_out == 0 || tb_scoreboard::writes_out == 0)
          tb_run::fail($sformatf("round %0d: the reset would not meet a fetch with reads (%0d) and writes (%0d) outstanding",
                                 round, tb_scoreboard::reads_out, tb_scoreboard::writes_out));
        $display("NOTE reset %0d cycles after the descriptor read, %0d reads and %0d writes outstanding",
                 wait_cycles, tb_scoreboard::reads_out, tb_scoreboard::writes_out);

        bus.lock.get();
        @(negedge vif.clk);
        vif.rst_n = 0;
        repeat (int'(tb_rng::range(2, 6))) @(negedge vif.clk);
        tb_scoreboard::jobs.delete();
        tb_memory::clear_errors();
        tb_scoreboard::reset_live();
        present_access(1, times);
        bus.lock.put();
        for (int q = 0; q < 2; q++) begin
          expect_read(q * QUEUE_PAGE + REG_HEAD, 3'b010, 0, RESP_OKAY, "HEAD after reset");
          expect_read(q * QUEUE_PAGE + REG_STATUS, 3'b010, ST_IDLE, RESP_OKAY, "STATUS after reset");
          expect_read(q * QUEUE_PAGE + REG_CTRL, 3'b010, 0, RESP_OKAY, "CTRL after reset");
          expect_read(q * QUEUE_PAGE + REG_FAULT_SYN, 3'b010, SYN_NONE, RESP_OKAY, "FAULT_SYN after reset");
        end
        if (vif.irq != 0) tb_run::fail($sformatf("o_irq 0x%04h after reset", vif.irq));
      end

      // Both queues run normally afterwards
      tb_mem_cfg::fixed_latency = 0;
      setup(0);
      setup(1);
      fork
        run_queue_random(0, 3);
        run_queue_random(1, 3);
      join
    endtask

    // Reset while a one-tile fill drains its writes beside a copy with reads and writes
    // outstanding
    task automatic test_cov_reset_drain();
      tb_job copying;
      tb_job filling;
      int times[5];
      int met;
      met = 0;
      for (int round = 0; round < 3; round++) begin
        tb_mem_cfg::no_backpressure(200 + 100 * round);
        setup(0, 4, 16);
        setup(1);
        copying = host_of(0).submit(0, copy_job(source_for(0, 512, 64), with_rect(surface(512, 64), 0, 0, 512, 64)));
        host_of(0).doorbell(0);
        while ((copying.bytes_written == 0 || tb_scoreboard::writes_out == 0) && tb_run::errors == 0)
          @(posedge vif.clk);
        filling = host_of(1).submit(1, fill_job(surface(16, 4), tb_rng::word()));
        host_of(1).doorbell(1);
        while (filling.bytes_written == 0 && tb_run::errors == 0) @(posedge vif.clk);
        if (filling.outstanding_writes != 0 && tb_scoreboard::reads_out != 0 && tb_scoreboard::writes_out != 0)
          met++;
        $display("NOTE reset at the fill's first write beat, %0d of its writes, %0d reads and %0d writes outstanding",
                 filling.outstanding_writes, tb_scoreboard::reads_out, tb_scoreboard::writes_out);

        bus.lock.get();
        @(negedge vif.clk);
        vif.rst_n = 0;
        repeat (int'(tb_rng::range(2, 6))) @(negedge vif.clk);
        tb_scoreboard::jobs.delete();
        tb_memory::clear_errors();
        tb_scoreboard::reset_live();
        present_access(1, times);
        bus.lock.put();
        for (int q = 0; q < 2; q++) begin
          expect_read(q * QUEUE_PAGE + REG_HEAD, 3'b010, 0, RESP_OKAY, "HEAD after reset");
          expect_read(q * QUEUE_PAGE + REG_STATUS, 3'b010, ST_IDLE, RESP_OKAY, "STATUS after reset");
          expect_read(q * QUEUE_PAGE + REG_FAULT_SYN, 3'b010, SYN_NONE, RESP_OKAY, "FAULT_SYN after reset");
        end
        if (vif.irq != 0) tb_run::fail($sformatf("o_irq 0x%04h after reset", vif.irq));
      end
      if (met == 0) tb_run::fail("no round reset a draining fill with reads and writes outstanding");

      // Both queues run normally afterwards
      tb_mem_cfg::fixed_latency = 0;
      setup(0);
      setup(1);
      fork
        run_queue_random(0, 3);
        run_queue_random(1, 3);
      join
    endtask

    // Fill and copy widths 1, 31, 32, 33, 512 and 513, and every mode with width-1 and
    // partial edge tiles
    task automatic test_cov_widths();
      tb_desc list[$];
      tb_desc d;
      tb_surf_t s;
      int widths[6];
      widths = '{1, 31, 32, 33, 512, 513};
      setup(4);
      foreach (widths[i]) begin
        list.push_back(fill_job(with_rect(surface(widths[i] + 3, 4), int'(tb_rng::range(0, 3)), 1, widths[i], 2),
                                tb_rng::word()));
        list.push_back(copy_job(source_for(0, widths[i], 3), with_rect(surface(widths[i] + 5, 5),
                                int'(tb_rng::range(0, 5)), 1, widths[i], 3)));
      end
      for (int mode = 0; mode < 8; mode++) begin
        list.push_back(copy_job(source_for(mode, 1, 20), with_rect(surface(4, 24), 2, 1, 1, 20), mode));
        list.push_back(copy_job(source_for(mode, 20, 1), with_rect(surface(24, 3), 1, 1, 20, 1), mode));
        list.push_back(copy_job(source_for(mode, 1, 1), with_rect(surface(3, 3), 1, 1, 1, 1), mode));
        list.push_back(copy_job(source_for(mode, 33, 5), with_rect(surface(40, 8), 0, 2, 33, 5), mode));
        list.push_back(copy_job(source_for(mode, 2, 33), with_rect(surface(70, 40), 31, 0, 2, 33), mode));
        if (mode == 1 || mode == 3 || mode == 6 || mode == 7)
          d = copy_job(with_rect(surface(44, 4), 1, 1, 40, 2), with_rect(surface(4, 24), 2, 1, 1, 20), mode);
        else
          d = copy_job(with_rect(surface(8, 40), 1, 0, 2, 40), with_rect(surface(4, 24), 2, 1, 1, 20), mode);
        d.hstep1 = 32'h0200_0000;
        d.vstep1 = 32'h0200_0000;
        d.fix_inverses();
        list.push_back(d);
      end

      // Full 32x32 tiles of a vertical flip, serialized onto its own surface and upscaled
      s = surface(100, 100);
      list.push_back(copy_job(with_rect(s, 0, 0, 64, 64), with_rect(s, 32, 32, 64, 64), 4));
      d = copy_job(source_for(0, 32, 32), with_rect(surface(64, 64, SWZ_ARGB, 0), 0, 0, 64, 64), 4);
      d.hstep1 = 32'h0080_0000;
      d.vstep1 = 32'h0080_0000;
      d.fix_inverses();
      list.push_back(d);
      run_jobs(4, list);
    endtask

    // Writes to every read-only queue register and every strobe pattern on TAIL and CTRL,
    // each of which must leave the register as it was
    task automatic test_cov_regs_writes();
      int q;
      int base;
      int read_only[10];
      q = 3;
      base = q * QUEUE_PAGE;
      read_only = '{REG_HEAD, REG_STATUS, REG_FAULT_SYN, REG_FAULT_ADDR_LO, REG_FAULT_ADDR_HI, REG_FAULT_INDEX,
                    REG_RD_BYTES_LO, REG_RD_BYTES_HI, REG_WR_BYTES_LO, REG_WR_BYTES_HI};
      foreach (read_only[i]) begin
        expect_write(base + read_only[i], 32'hFFFF_FFFF, 4'hF, 3'b010, RESP_OKAY, "read-only register");
        expect_read(base + read_only[i], 3'b010, 0, RESP_OKAY, $sformatf("read-only register 0x%03h", read_only[i]));
      end
      expect_write(base + REG_RING_SIZE, 4, 4'hF, 3'b010, RESP_OKAY, "RING_SIZE");
      for (int strobe = 0; strobe < 15; strobe++) begin
        expect_write(base + REG_TAIL, 32'h0000_0909, 4'(strobe), 3'b010, RESP_OKAY, "TAIL partial strobe");
        expect_read(base + REG_TAIL, 3'b010, 0, RESP_OKAY, $sformatf("TAIL after strobe 0x%0h", strobe));
        expect_write(base + REG_CTRL, CTRL_ENABLE, 4'(strobe), 3'b010, RESP_OKAY, "CTRL partial strobe");
        expect_read(base + REG_CTRL, 3'b010, 0, RESP_OKAY, $sformatf("CTRL after strobe 0x%0h", strobe));
      end
      expect_write(base + REG_TAIL, 32'h0000_0005, 4'hF, 3'b010, RESP_OKAY, "TAIL");
      expect_read(base + REG_TAIL, 3'b010, 5, RESP_OKAY, "TAIL with all strobes");
      expect_write(base + REG_TAIL, 0, 4'hF, 3'b010, RESP_OKAY, "TAIL");
      expect_write(base + REG_CTRL, 0, 4'hF, 3'b010, RESP_OKAY, "CTRL");
      expect_read(base + REG_CTRL, 3'b010, 0, RESP_OKAY, "CTRL with all strobes");
      expect_read(base + REG_STATUS, 3'b010, ST_IDLE, RESP_OKAY, "STATUS after the strobe writes");
      expect_read(base + REG_HEAD, 3'b010, 0, RESP_OKAY, "HEAD after the strobe writes");
    endtask

    // Self-overlapping scaled copies, serialized with tile sides 32, 16, 8, 4 and 2
    task automatic test_cov_serial_sides();
      tb_desc d;
      tb_surf_t s;
      bit [31:0] hsteps[6];
      bit [31:0] vsteps[6];
      int modes[6];
      int w;
      int h;
      int sw;
      int sh;
      hsteps = '{32'h0300_0000, 32'h0600_0000, 32'h0C00_0000, 32'h1000_0000, STEP_ONE, 32'h0300_0000};
      vsteps = '{32'h0300_0000, 32'h0600_0000, 32'h0A00_0000, 32'h1000_0000, 32'h0500_0000, 32'h0380_0000};
      modes = '{0, 0, 0, 0, 0, 1};
      setup(6);
      foreach (hsteps[i]) begin
        w = (i == 3) ? 16 : 24;
        h = (i == 3) ? 8 : 12;
        sw = int'((64'((modes[i] == 1) ? h : w) * 64'(hsteps[i])) >> 24);
        sh = int'((64'((modes[i] == 1) ? w : h) * 64'(vsteps[i])) >> 24);
        s = surface(sw + 8, sh + 6);
        d = copy_job(with_rect(s, 1 + (i % 3), i % 2, sw, sh),
                     with_rect(s, int'(tb_rng::range(0, 6)), int'(tb_rng::range(0, 5)), w, h), modes[i]);
        d.hstep1 = hsteps[i];
        d.vstep1 = vsteps[i];
        d.fix_inverses();
        if (i == 4) begin
          d.op = OP_BLEND;
          d.rule = PD_SRC_OVER;
          d.src1.premul = 0;
          d.src2 = with_rect(s, d.dst.x, d.dst.y, w, h);
          d.src2_en = 1;
          d.src2_is_dst = 1;
        end
        run_one(6, d);
      end
    endtask

    // Every Porter-Duff rule with global alpha 0, 255 and between
    task automatic test_cov_blend_alpha();
      tb_desc list[$];
      tb_desc d;
      bit [7:0] alphas[3];
      setup(9);
      alphas = '{8'd0, 8'd255, 8'(tb_rng::range(1, 254))};
      for (int rule = 0; rule < PD_RULES; rule++) begin
        foreach (alphas[a]) begin
          d = blend_job(source_for(0, 24, 6, any_swizzle()), source_for(0, 24, 6, any_swizzle()),
                        with_rect(surface(28, 8, any_swizzle()), int'(tb_rng::range(0, 4)), 1, 24, 6), rule);
          d.galpha = alphas[a];
          d.src1.premul = tb_rng::chance(50);
          d.src2.premul = tb_rng::chance(50);
          d.dst.premul = tb_rng::chance(50);
          if (a == 2 && rule % 3 == 0) begin
            d.mask = with_rect(surface(26, 7, SWZ_ARGB, 0, FMT_A8), 1, 0, 24, 6);
            d.mask_en = 1;
          end
          list.push_back(d);
        end
      end
      run_jobs(9, list);
    endtask

    // YUV422 sources under REPEAT whose rows wrap inside a slice or tile, with the tail piece
    // starting on even and odd pixels of the surface. Length is the intermediate row, which
    // a rotation turns into a destination column. Kind 1 and 2 scale by 0.5 and 2.0, kind 3
    // filters by polyphase at 0.75 and kind 4 blends a second wrapped YUV422 source.
    function tb_surf_t repeat_yuv422_source(int rx, int rw);
      tb_surf_t src;
      int rh;
      rh = int'(tb_rng::range(1, 5));
      src = src_surface(FMT_YUV422, rx + rw + int'(tb_rng::range(0, 3)), rh + 2, src_swizzle(FMT_YUV422));
      return with_rect(src, rx, int'(tb_rng::range(0, 2)), rw, rh);
    endfunction

    function tb_desc repeat_yuv422_job(int mode, int rx, int rw, int length, int kind);
      tb_desc d;
      tb_surf_t dst;
      int dst_w;
      int dst_h;
      bit [31:0] steps[4];
      steps = '{STEP_ONE, 32'h0080_0000, 32'h0200_0000, 32'h00C0_0000};
      if (mode == 1 || mode == 3 || mode == 6 || mode == 7) begin
        dst_w = int'(tb_rng::range(3, 9));
        dst_h = length;
      end else begin
        dst_w = length;
        dst_h = int'(tb_rng::range(3, 9));
      end
      dst = surface(dst_w + 6, dst_h + 2, any_swizzle());
      dst = with_rect(dst, int'(tb_rng::range(0, 6)), int'(tb_rng::range(0, 2)), dst_w, dst_h);
      dst.premul = tb_rng::chance(70);
      d = copy_job(repeat_yuv422_source(rx, rw), dst, mode);
      d.repeat_en = 1;
      d.csc1 = 4'(tb_rng::range(0, 6));
      if (kind >= 1 && kind <= 3) begin
        d.hstep1 = steps[kind];
        d.vstep1 = tb_rng::chance(50) ? STEP_ONE : 32'h0180_0000;
        d.fix_inverses();
      end
      if (kind == 3) begin
        d.filt = 4'b0011;
        load_tables(d, 0, 1);
      end
      if (kind == 4) begin
        d.op = OP_BLEND;
        d.rule = PD_SRC_OVER;
        d.galpha = 8'(tb_rng::range(40, 200));
        d.src2 = repeat_yuv422_source(int'(tb_rng::range(0, 7)), int'(tb_rng::range(1, 9)));
        d.src2_en = 1;
        d.csc2 = 4'(tb_rng::range(0, 6));
      end
      return d;
    endfunction

    task automatic test_repeat_yuv422();
      tb_desc list[$];
      int widths[8];
      widths = '{1, 2, 3, 4, 5, 6, 7, 10};
      setup(13);
      for (int mode = 0; mode < 8; mode++) begin
        for (int rx = 0; rx < 4; rx++) begin
          list.push_back(repeat_yuv422_job(mode, rx, widths[tb_rng::range(0, 7)], int'(tb_rng::range(9, 80)), 0));
          list.push_back(repeat_yuv422_job(mode, rx + 4 * int'(tb_rng::range(0, 1)), widths[tb_rng::range(0, 7)],
                                           int'(tb_rng::range(9, 45)), 1 + (mode + rx) % 4));
        end
      end
      list.push_back(repeat_yuv422_job(0, 3, 5, 600, 0));
      list.push_back(repeat_yuv422_job(0, 2, 7, 530, 0));
      list.push_back(repeat_yuv422_job(1, 1, 5, 100, 0));
      list.push_back(repeat_yuv422_job(6, 2, 3, 70, 0));
      run_src_jobs(13, list);
    endtask

    task automatic run_cov(string name, output bit known);
      known = 1'b1;
      case (name)
        "cov_status": test_cov_status();
        "cov_abort_states": test_cov_abort_states();
        "cov_abort_load": test_cov_abort_load();
        "cov_waived_faults": test_cov_waived_faults();
        "cov_reset_fetch": test_cov_reset_fetch();
        "cov_reset_drain": test_cov_reset_drain();
        "cov_widths": test_cov_widths();
        "cov_regs_writes": test_cov_regs_writes();
        "cov_serial_sides": test_cov_serial_sides();
        "cov_blend_alpha": test_cov_blend_alpha();
        "repeat_yuv422": test_repeat_yuv422();
        default: known = 1'b0;
      endcase
    endtask
