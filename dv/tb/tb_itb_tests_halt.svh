// Tests of halts around a table load and a descriptor fetch, included in tb_tests

    localparam int SWEEP_LATENCY = 100;
    localparam int SWEEP_QUEUE = 2;
    localparam int LOAD_OFFSETS = 64;
    localparam int RESUME_BOUND = 1000;
    localparam int JOB_BOUND = 40000;

    typedef struct {
      longint desc_done;
      longint first_table;
      longint first_surface;
      longint abort_at;
      longint halt_at;
      int     tables_before;
      int     tables_after;
      int     reads_left;
    } load_run_t;

    typedef struct {
      longint desc_done;
      longint trigger_at;
      longint halt_at;
      longint next_fetch;
      longint resumed_in;
    } fetch_run_t;

    function longint since(longint unsigned cycle, longint unsigned start);
      return (cycle >= start) ? longint'(cycle - start) : -1;
    endfunction

    // Reset the engine and the testbench's view of it, then replay the same random draws
    task automatic sweep_reset(bit [63:0] rng_state);
      reset_engine();
      tb_scoreboard::history.delete();
      foreach (tb_scoreboard::tables[q]) tb_scoreboard::tables[q] = null;
      tb_scoreboard::id0_log.delete();
      tb_scoreboard::id0_log_on = 1;
      tb_rng::state = rng_state;
    endtask

    // A small copy through the CLUT (CLUT8 source), the polyphase filters (2:1 and 1.5:1)
    // or both, loading them from the table block at tables unless that is 0
    function tb_desc table_copy(bit clut, bit coef, longint unsigned tables);
      tb_desc d;
      d = src_job(clut ? FMT_CLUT8 : FMT_ARGB8888, int'(tb_rng::range(0, 7)), int'(tb_rng::range(8, 24)),
                  int'(tb_rng::range(3, 8)), coef ? 32'h0200_0000 : STEP_ONE, coef ? 32'h0180_0000 : STEP_ONE);
      if (coef) d.filt = 4'b0011;
      d.table_addr = tables;
      d.load_clut = clut && tables != 0;
      d.load_coef = coef && tables != 0;
      return d;
    endfunction

    function bit in_block(longint unsigned addr, longint unsigned block);
      return block != 0 && addr >= block && addr < block + 64'(TBL_BYTES);
    endfunction

    // The queue is halted with HEAD at the failed job
    task automatic check_halt_state(int q, int index, string what);
      bit [31:0] word;
      host_of(q).rd(q, REG_STATUS, word);
      if (word[3:0] != ST_HALT || !word[STATUS_HALTED_BIT])
        tb_run::fail($sformatf("%s: STATUS 0x%0h after the FAULT interrupt", what, word));
      host_of(q).rd(q, REG_HEAD, word);
      if (int'(word) != index) tb_run::fail($sformatf("%s: HEAD %0d in HALT, expected %0d", what, word, index));
    endtask

    // FAULT alone in IRQ_STATUS, then cleared, and the fault registers of the failed job
    task automatic check_fault_regs(int q, int syn, int index, string what);
      bit [31:0] word;
      bit [31:0] hi;
      host_of(q).rd(q, REG_IRQ_STATUS, word);
      if ((word & IRQ_FAULT) == 0 || (word & IRQ_DONE) != 0)
        tb_run::fail($sformatf("%s: IRQ_STATUS 0x%0h at the halt, expected FAULT alone", what, word));
      host_of(q).wr(q, REG_IRQ_STATUS, word);
      host_of(q).rd(q, REG_FAULT_SYN, word);
      if (word[7:0] != 8'(syn))
        tb_run::fail($sformatf("%s: FAULT_SYN 0x%02h, expected 0x%02h", what, word[7:0], syn));
      host_of(q).rd(q, REG_FAULT_ADDR_LO, word);
      host_of(q).rd(q, REG_FAULT_ADDR_HI, hi);
      if (word != 0 || hi[7:0] != 0)
        tb_run::fail($sformatf("%s: FAULT_ADDR 0x%02h%08h, expected 0", what, hi[7:0], word));
      host_of(q).rd(q, REG_FAULT_INDEX, word);
      if (int'(word[11:0]) != index)
        tb_run::fail($sformatf("%s: FAULT_INDEX %0d, expected %0d", what, word[11:0], index));
    endtask

    // ABORT around a table load

    // One run from reset of a job with table loads on queue q. With abort_due above 0 the
    // ABORT's write response comes abort_due cycles after the doorbell, and after the halt
    // and RESUME the jobs of next run on the queue.
    task automatic load_run(int q, tb_desc a_d, tb_desc next[$], bit [63:0] rng_state, longint abort_due,
                            int lead, string what, output load_run_t r);
      tb_host          host;
      tb_job           job;
      longint unsigned start;
      longint unsigned halt;
      longint unsigned block;
      tb_burst_t       late;
      bit        [31:0] head;
      bit        [ 1:0] resp;
      int               waited;
      r = '{default: 0};
      host = host_of(q);
      block = a_d.table_addr;
      sweep_reset(rng_state);
      setup(q);
      job = host.submit(q, a_d);
      start = vif.cycle;
      host.doorbell(q);

      // Without ABORT the job completes, and its timing places the sweep
      if (abort_due == 0) begin
        host.wait_idle(q, JOB_BOUND);
        r.desc_done = since(job.desc_done_cycle, start);
        r.first_surface = since(job.first_read_cycle, start);
        foreach (tb_scoreboard::id0_log[i])
          if (in_block(tb_scoreboard::id0_log[i].addr, block) && r.first_table == 0)
            r.first_table = since(tb_scoreboard::id0_log[i].cycle, start);
        return;
      end

      while (vif.cycle + 64'(lead) < start + 64'(abort_due)) @(posedge vif.clk);
      bus.write(q * QUEUE_PAGE + REG_CTRL, CTRL_ENABLE | CTRL_ABORT, 4'hF, 3'b010, resp);
      r.abort_at = since(vif.cycle - 1, start);
      r.desc_done = since(job.desc_done_cycle, start);
      job.stop_writes(vif.cycle);

      // STATUS shows HALT at most one cycle after the FAULT interrupt rises, so every burst
      // of the job must have its response by the end of the interrupt's first cycle
      waited = 0;
      do begin
        @(posedge vif.clk);
        waited++;
      end while (!vif.irq[q] && waited < JOB_BOUND);
      if (!vif.irq[q]) begin
        tb_run::fail($sformatf("%s: no FAULT interrupt within %0d cycles of the ABORT", what, JOB_BOUND));
        return;
      end
      halt = vif.cycle;
      @(negedge vif.clk);
      r.halt_at = since(halt, start);
      r.reads_left = job.outstanding_reads;
      if (r.reads_left != 0)
        tb_run::fail($sformatf("%s: %0d read bursts of %s outstanding at the halt", what, r.reads_left, job.name()));

      // A table burst issued after the halt would show up within these cycles
      repeat (4 * SWEEP_LATENCY) @(posedge vif.clk);
      late = '{default: 0};
      foreach (tb_scoreboard::id0_log[i]) begin
        if (!in_block(tb_scoreboard::id0_log[i].addr, block)) continue;
        if (tb_scoreboard::id0_log[i].cycle <= halt) begin
          r.tables_before++;
        end else begin
          if (r.tables_after == 0) late = tb_scoreboard::id0_log[i];
          r.tables_after++;
        end
      end
      if (r.tables_after != 0)
        tb_run::fail($sformatf("%s: %0d table bursts of %s issued after the FAULT interrupt, the first at 0x%010h %0d cycles after it",
                               what, r.tables_after, job.name(), late.addr, late.cycle - halt));
      check_halt_state(q, job.index, what);
      check_fault_regs(q, SYN_ABORT, job.index, what);
      if (job.record_seen) tb_run::fail($sformatf("%s: %s wrote a completion record", what, job.name()));
      if (tb_run::errors != 0) return;

      // The aborted load counts as no load, and the next jobs load and use their own tables
      host.wr(q, REG_CTRL, CTRL_ENABLE | CTRL_RESUME);
      void'(host.drop_failed(q));
      tb_scoreboard::tables[q] = tb_scoreboard::tables[q].invalidated(a_d.load_clut, a_d.load_coef);
      foreach (next[i]) void'(host.submit(q, next[i]));
      host.doorbell(q);
      host.wait_idle(q, JOB_BOUND);
      host.rd(q, REG_HEAD, head);
      if (int'(head) != host.queues[q].tail)
        tb_run::fail($sformatf("%s: HEAD %0d after the jobs behind the aborted one, TAIL %0d", what, head,
                               host.queues[q].tail));
    endtask

    // A CLUT8 copy with LOAD_CLUT (seed 1), a polyphase copy with LOAD_COEF (seed 2) or a
    // polyphase CLUT8 copy with both (seed 3) is aborted once for each cycle from the
    // descriptor's last beat to 64 cycles later, one run from reset per cycle. No table
    // burst may be issued after the halt and none may be outstanding at it, and after
    // RESUME a job that loads a new block and one that reuses it must match the model.
    task automatic test_abort_load_sweep();
      int         q;
      bit         clut;
      bit         coef;
      tb_desc     a_d;
      tb_desc     next[$];
      load_run_t  first;
      load_run_t  run;
      bit  [63:0] rng_state;
      int         lead;
      longint     target;
      int         before_load;
      int         in_load;
      bus.random_delays = 0;
      tb_mem_cfg::no_backpressure(SWEEP_LATENCY);
      q = SWEEP_QUEUE;
      clut = tb_run::seed % 3 != 2;
      coef = tb_run::seed % 3 != 1;
      a_d = table_copy(clut, coef, table_block());
      next.push_back(table_copy(clut, coef, table_block()));
      next.push_back(table_copy(clut, coef, 0));
      rng_state = tb_rng::state;
      tb_run::note($sformatf("queue %0d, aborted job %s with%s%s", q, a_d.describe(), clut ? " LOAD_CLUT" : "",
                             coef ? " LOAD_COEF" : ""));

      load_run(q, a_d, next, rng_state, 0, 0, "run without ABORT", first);
      if (tb_run::errors != 0) return;
      tb_run::note($sformatf({"without ABORT: descriptor's last beat %0d, first table burst %0d, ",
                              "first surface read %0d cycles after the doorbell"}, first.desc_done,
                             first.first_table, first.first_surface));
      if (first.first_table <= first.desc_done || first.first_table > first.desc_done + LOAD_OFFSETS - 16 ||
          first.first_surface <= first.desc_done + LOAD_OFFSETS + 4) begin
        tb_run::fail("the sweep does not cover the entry into LOAD, or reaches past the table load");
        return;
      end

      lead = 4;
      before_load = 0;
      in_load = 0;
      for (int k = 0; k <= LOAD_OFFSETS; k++) begin
        string what;
        what = $sformatf("offset %0d", k);
        target = first.desc_done + longint'(k);
        for (int attempt = 0; attempt < 4; attempt++) begin
          load_run(q, a_d, next, rng_state, target, lead, what, run);
          if (tb_run::errors != 0) return;
          if (run.desc_done != first.desc_done)
            tb_run::fail($sformatf("%s: descriptor's last beat at %0d, %0d without ABORT", what, run.desc_done,
                                   first.desc_done));
          if (run.abort_at == target) break;
          lead += int'(run.abort_at - target);
          if (attempt == 3)
            tb_run::fail($sformatf("%s: ABORT response at %0d, not at %0d", what, run.abort_at, target));
        end
        if (run.tables_before == 0) before_load++;
        else in_load++;
        tb_run::note($sformatf("ABORT at offset %0d: FAULT interrupt %0d cycles later, %0d table bursts before it",
                               k, run.halt_at - run.abort_at, run.tables_before));
        if (tb_run::errors != 0) return;
      end
      if (before_load == 0 || in_load == 0)
        tb_run::fail($sformatf("%0d runs aborted before the first table burst and %0d after it", before_load,
                               in_load));
      bus.random_delays = 1;
    endtask

    // Halt as a younger descriptor fetch starts

    localparam int FETCH_ABORT = 1;
    localparam int FETCH_REJECT = 2;
    localparam int LOADER_QUEUE = 5;

    // One run from reset on SWEEP_QUEUE, with the swept write's response due cycles after
    // the first doorbell. With FETCH_ABORT a job with table loads on LOADER_QUEUE is rung
    // loader_lead cycles ahead, the later jobs are rung just after the first descriptor
    // arrives, and the swept write is an ABORT. With FETCH_REJECT the first job has an
    // illegal format and the swept write rings the later jobs. With due 0 there is no
    // ABORT, or the later jobs are rung after RESUME.
    task automatic fetch_run(int mode, tb_desc loader_d, int loader_lead, tb_desc first[$], tb_desc later[$],
                             bit [63:0] rng_state, longint due, int lead, string what, output fetch_run_t r);
      tb_host          host;
      tb_job           jobs[$];
      tb_job           dropped;
      longint unsigned start;
      longint unsigned resumed;
      longint unsigned irq_at;
      bit              watching;
      bit        [31:0] word;
      bit        [31:0] head;
      bit        [ 1:0] resp;
      int               waited;
      r = '{default: 0};
      host = host_of(SWEEP_QUEUE);
      sweep_reset(rng_state);
      setup(SWEEP_QUEUE);
      if (mode == FETCH_ABORT) begin
        setup(LOADER_QUEUE, 4, 1, 1);
        void'(host_of(LOADER_QUEUE).submit(LOADER_QUEUE, loader_d));
        host_of(LOADER_QUEUE).doorbell(LOADER_QUEUE);
        repeat (loader_lead) @(posedge vif.clk);
      end
      foreach (first[i]) jobs.push_back(host.submit(SWEEP_QUEUE, first[i], mode == FETCH_REJECT && i == 0,
                                                     mode == FETCH_REJECT && i == 0));
      start = vif.cycle;

      irq_at = 0;
      watching = 1;
      fork
        while (watching && irq_at == 0) begin
          @(posedge vif.clk);
          if (vif.irq[SWEEP_QUEUE] && irq_at == 0) irq_at = vif.cycle;
        end
      join_none
      host.doorbell(SWEEP_QUEUE);
      if (mode == FETCH_ABORT) begin
        waited = 0;
        while (jobs[0].desc_done_cycle == 0 && waited++ < JOB_BOUND) @(posedge vif.clk);
        repeat (4) @(posedge vif.clk);
        foreach (later[i]) jobs.push_back(host.submit(SWEEP_QUEUE, later[i]));
        host.doorbell(SWEEP_QUEUE);
      end

      // Swept write
      if (due > 0) begin
        while (vif.cycle + 64'(lead) < start + 64'(due)) @(posedge vif.clk);
        if (mode == FETCH_ABORT) begin
          bus.write(SWEEP_QUEUE * QUEUE_PAGE + REG_CTRL, CTRL_ENABLE | CTRL_ABORT, 4'hF, 3'b010, resp);
          foreach (jobs[i]) jobs[i].stop_writes(vif.cycle);
        end else begin
          foreach (later[i]) jobs.push_back(host.submit(SWEEP_QUEUE, later[i]));
          host.doorbell(SWEEP_QUEUE);
        end
        r.trigger_at = since(vif.cycle - 1, start);
      end

      if (mode == FETCH_ABORT && due == 0) begin
        host.wait_idle(SWEEP_QUEUE, JOB_BOUND);
        watching = 0;
      end else begin
        waited = 0;
        while (irq_at == 0 && waited++ < JOB_BOUND) @(posedge vif.clk);
        watching = 0;
        if (irq_at == 0) begin
          tb_run::fail($sformatf("%s: no FAULT interrupt within %0d cycles", what, JOB_BOUND));
          return;
        end
        r.halt_at = since(irq_at, start);
        check_halt_state(SWEEP_QUEUE, jobs[0].index, what);
        if (tb_run::errors != 0) return;

        // RESUME at once, so that it may meet a fetch still in flight. It takes effect
        // once that fetch has ended, and the fault registers keep their values.
        host.wr(SWEEP_QUEUE, REG_CTRL, CTRL_ENABLE | CTRL_RESUME);
        resumed = vif.cycle;
        check_fault_regs(SWEEP_QUEUE, (mode == FETCH_ABORT) ? SYN_ABORT : SYN_BAD_FORMAT, jobs[0].index, what);
        if (tb_run::errors != 0) return;
        // The jobs rung behind the failed one were submitted before it failed, so the
        // scoreboard's fence check must not wait for its writes
        dropped = host.drop_failed(SWEEP_QUEUE);
        dropped.expect_fault = 1;
        if (due == 0) begin
          foreach (later[i]) jobs.push_back(host.submit(SWEEP_QUEUE, later[i]));
          host.doorbell(SWEEP_QUEUE);
        end
        do begin
          host.rd(SWEEP_QUEUE, REG_HEAD, head);
          host.rd(SWEEP_QUEUE, REG_STATUS, word);
        end while ((int'(head) == jobs[0].index || word[3:0] == ST_HALT) &&
                   vif.cycle < resumed + 64'(RESUME_BOUND));
        r.resumed_in = since(vif.cycle, resumed);
        if (int'(head) == jobs[0].index || word[3:0] == ST_HALT)
          tb_run::fail($sformatf("%s: STATUS 0x%0h and HEAD %0d %0d cycles after RESUME", what, word, head,
                                 RESUME_BOUND));
        host.wait_idle(SWEEP_QUEUE, JOB_BOUND);
      end
      host.rd(SWEEP_QUEUE, REG_HEAD, head);
      if (int'(head) != host.queues[SWEEP_QUEUE].tail)
        tb_run::fail($sformatf("%s: HEAD %0d at the end of the ring, TAIL %0d", what, head,
                               host.queues[SWEEP_QUEUE].tail));
      if (mode == FETCH_ABORT) host_of(LOADER_QUEUE).wait_idle(LOADER_QUEUE, JOB_BOUND);

      // Cycles of the first descriptor's last beat and of the next descriptor's first burst
      r.desc_done = since(jobs[0].desc_done_cycle, start);
      r.next_fetch = -1;
      if (jobs.size() > 1)
        foreach (tb_scoreboard::id0_log[i])
          if (r.next_fetch < 0 && tb_scoreboard::id0_log[i].addr >= jobs[1].slot &&
              tb_scoreboard::id0_log[i].addr < jobs[1].slot + 64'(DESC_BYTES))
            r.next_fetch = since(tb_scoreboard::id0_log[i].cycle, start);
    endtask

    // A job of SWEEP_QUEUE halts around the start of the next descriptor fetch of its
    // queue, one run from reset per cycle. Seed 1 holds that fetch behind a real-time
    // table load, placed by two first runs so that its first burst comes 49 cycles after
    // the first descriptor's last beat, and the ABORT lands in each cycle from 25 to 65
    // after that beat. Seed 2 gives the first job an illegal format and rings the next two
    // jobs in each cycle from 32 before to 8 after its halt. RESUME must move HEAD past the
    // failed job within RESUME_BOUND cycles, and the rest of the ring must match the model.
    task automatic test_halt_fetch_sweep();
      int         mode;
      tb_desc     loader_d;
      tb_desc     first[$];
      tb_desc     later[$];
      tb_desc     d;
      fetch_run_t calib;
      fetch_run_t run;
      bit  [63:0] rng_state;
      int         lead;
      int         loader_lead;
      longint     origin;
      longint     lo;
      longint     hi;
      string      swept;
      bus.random_delays = 0;
      tb_mem_cfg::no_backpressure(SWEEP_LATENCY);
      mode = (tb_run::seed % 2 == 1) ? FETCH_ABORT : FETCH_REJECT;

      // Jobs, the same in every run
      if (mode == FETCH_ABORT) loader_d = table_copy(1, 1, table_block());
      d = table_copy(0, 0, 0);
      if (mode == FETCH_REJECT) d.src1.fmt = 15;
      first.push_back(d);
      later.push_back(table_copy(0, 0, 0));
      later.push_back(table_copy(0, 0, 0));
      rng_state = tb_rng::state;

      if (mode == FETCH_ABORT) begin
        // The next fetch waits for the real-time load, so it moves with the load's lead
        loader_lead = 130;
        fetch_run(mode, loader_d, loader_lead, first, later, rng_state, 0, 0, "run without ABORT", calib);
        if (tb_run::errors != 0) return;
        loader_lead += int'(calib.next_fetch - calib.desc_done - 49);
        fetch_run(mode, loader_d, loader_lead, first, later, rng_state, 0, 0, "run without ABORT", calib);
        if (tb_run::errors != 0) return;
        origin = calib.desc_done;
        lo = origin + 25;
        hi = origin + 65;
        tb_run::note($sformatf({"without ABORT and the load rung %0d cycles ahead: first descriptor's last beat %0d, ",
                                "next descriptor's first burst %0d"}, loader_lead, calib.desc_done, calib.next_fetch));
        if (calib.next_fetch != calib.desc_done + 49) begin
          tb_run::fail("the next fetch does not start where the sweep is placed");
          return;
        end
      end else begin
        fetch_run(mode, loader_d, 0, first, later, rng_state, 0, 0, "run without the swept write", calib);
        if (tb_run::errors != 0) return;
        origin = calib.halt_at;
        lo = origin - 32;
        hi = origin + 8;
        tb_run::note($sformatf("halt %0d cycles after the first doorbell", calib.halt_at));
      end

      swept = (mode == FETCH_ABORT) ? "ABORT" : "TAIL";
      lead = 4;
      for (longint t = lo; t <= hi; t++) begin
        string what;
        what = $sformatf("%s at %0d", swept, t - origin);
        for (int attempt = 0; attempt < 4; attempt++) begin
          fetch_run(mode, loader_d, loader_lead, first, later, rng_state, t, lead, what, run);
          if (tb_run::errors != 0) return;
          if (run.trigger_at == t) break;
          lead += int'(run.trigger_at - t);
          if (attempt == 3) tb_run::fail($sformatf("%s: response at %0d, not at %0d", what, run.trigger_at, t));
        end
        tb_run::note($sformatf("%s: halt at %0d, next descriptor's first burst at %0d, RESUME took effect within %0d cycles",
                               what, run.halt_at - origin, run.next_fetch - origin, run.resumed_in));
        if (tb_run::errors != 0) return;
      end
      bus.random_delays = 1;
    endtask

    task automatic run_halt(string name, output bit known);
      known = 1'b1;
      case (name)
        "abort_load_sweep": test_abort_load_sweep();
        "halt_fetch_sweep": test_halt_fetch_sweep();
        default: known = 1'b0;
      endcase
    endtask
