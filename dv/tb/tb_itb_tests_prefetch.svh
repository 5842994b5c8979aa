// Top-level tests of read errors on a prefetched job, included in tb_tests

    // What fails on the job behind the running one: the second burst of its
    // descriptor, or one burst of its CLUT or coefficient load with its fence waived
    localparam int PREFETCH_DESC = 0;
    localparam int PREFETCH_CLUT = 1;
    localparam int PREFETCH_COEF = 2;

    function string prefetch_kind_name(int kind);
      case (kind)
        PREFETCH_DESC: return "second descriptor burst";
        PREFETCH_CLUT: return "CLUT burst, fence waived";
        default: return "coefficient burst, fence waived";
      endcase
    endfunction

    function tb_desc prefetch_copy();
      return copy_job(source_for(0, 16, 4), with_rect(surface(16, 4), 0, 0, 16, 4));
    endfunction

    // On a fresh eight-slot ring, lead 16x4 copies come first. Then one slot holds a
    // 256x24 copy, the next two hold 16x4 copies, and one TAIL write queues them all.
    // A read of the job after the long copy fails, so the long copy must complete and
    // the queue then halts on the failing index. After RESUME, the last job runs.
    task automatic prefetch_round(int q, int lead, int kind, bit [1:0] resp);
      tb_host h;
      tb_desc d;
      tb_job running;
      tb_job failing;
      tb_job last;
      longint unsigned lo;
      longint unsigned hi;
      longint unsigned addr;
      bit [31:0] status;
      bit [31:0] head;
      bit [31:0] word;
      bit [31:0] addr_lo;
      bit [31:0] addr_hi;
      bit done_seen;
      bit addr_ok;
      int syn;
      int syn_expected;
      int index;
      int waited;
      string where;

      h = host_of(q);
      setup(q, 3);
      syn_expected = (resp == RESP_SLVERR) ? SYN_RD_SLVERR : SYN_RD_DECERR;
      tb_run::note($sformatf("queue %0d, %0d jobs ahead, %s, %s", q, lead, prefetch_kind_name(kind),
                             (resp == RESP_SLVERR) ? "SLVERR" : "DECERR"));

      // The jobs
      repeat (lead) void'(h.submit(q, prefetch_copy()));
      d = copy_job(source_for(0, 256, 24), with_rect(surface(256, 24), 0, 0, 256, 24));
      d.irq_en = 1;
      running = h.submit(q, d);
      d = prefetch_copy();
      if (kind == PREFETCH_CLUT) begin
        d = src_job(FMT_CLUT8, 0, 16, 4);
        d.load_clut = 1;
      end
      if (kind == PREFETCH_COEF) d.load_coef = 1;
      if (kind != PREFETCH_DESC) begin
        d.table_addr = table_block();
        d.fence_waive = 1;
      end
      failing = h.submit(q, d, 1);
      last = h.submit(q, prefetch_copy());
      if (running.index != lead)
        tb_run::fail($sformatf("queue %0d: the long copy sits at index %0d, not %0d", q, running.index, lead));

      // Every beat of one burst of the failing job answers the error
      case (kind)
        PREFETCH_DESC: lo = failing.slot + 64'h80;
        PREFETCH_CLUT: lo = failing.d.table_addr + 64'h100;
        default: lo = failing.d.table_addr + TBL_VCOEF;
      endcase
      hi = lo + 64'h80;
      tb_memory::add_error(lo, hi, resp, 0);
      h.doorbell(q);

      // Interrupts until the fault, collecting the completed jobs at each DONE
      done_seen = 0;
      waited = 0;
      forever begin
        while (!vif.irq[q] && waited < 1_000_000) begin
          @(posedge vif.clk);
          waited++;
        end
        if (!vif.irq[q]) begin
          h.rd(q, REG_STATUS, status);
          h.rd(q, REG_HEAD, head);
          tb_run::fail($sformatf("queue %0d: no interrupt after the doorbell (STATUS 0x%0h, HEAD %0d), %s record %0d",
                                 q, status, head, running.name(), running.record_seen));
          return;
        end
        h.rd(q, REG_IRQ_STATUS, status);
        h.wr(q, REG_IRQ_STATUS, status);
        if (status & IRQ_DONE) begin
          h.collect(q);
          if (running.record_seen) done_seen = 1;
        end
        if (status & IRQ_FAULT) break;
        if (h.queues[q].open.size() < 2) begin
          tb_run::fail($sformatf("queue %0d: %s completed, but its %s failed", q, failing.name(),
                                 prefetch_kind_name(kind)));
          return;
        end
      end

      // The long copy complete, then the halt on the failing job
      tb_run::note($sformatf("%s descriptor read by cycle %0d, first surface read %0d, last write response %0d, record %0d; error on %s at %0d",
                             running.name(), running.desc_done_cycle, running.first_read_cycle, running.last_b_cycle,
                             running.record_cycle, failing.name(), failing.stop_cycle));
      h.rd(q, REG_HEAD, head);
      h.rd(q, REG_STATUS, status);
      h.rd(q, REG_FAULT_SYN, word);
      syn = word[7:0];
      h.rd(q, REG_FAULT_ADDR_LO, addr_lo);
      h.rd(q, REG_FAULT_ADDR_HI, addr_hi);
      addr = {addr_hi[7:0], addr_lo};
      h.rd(q, REG_FAULT_INDEX, word);
      index = word[11:0];
      if (kind == PREFETCH_DESC) begin
        addr_ok = addr == lo;
        where = $sformatf("0x%010h", lo);
      end else begin
        addr_ok = addr >= lo && addr < hi && addr % 32 == 0;
        where = $sformatf("a burst in 0x%010h..0x%010h", lo, hi);
      end
      if (!done_seen || head != failing.index || syn != syn_expected || index != failing.index || !addr_ok)
        tb_run::fail($sformatf(
                     "test %s seed %0d queue %0d, %s: halted with HEAD %0d, DONE %0s, %s record %0s, FAULT_SYN 0x%02h FAULT_INDEX %0d FAULT_ADDR 0x%010h; expected %s to complete (record, DONE, HEAD %0d) and then FAULT_SYN 0x%02h FAULT_INDEX %0d FAULT_ADDR %s",
                     tb_run::test_name, tb_run::seed, q, prefetch_kind_name(kind), head,
                     done_seen ? "seen" : "not seen", running.name(), running.record_seen ? "written" : "not written",
                     syn, index, addr, running.name(), failing.index, syn_expected, failing.index, where));
      if (status[3:0] != ST_HALT || !status[STATUS_HALTED_BIT])
        tb_run::fail($sformatf("queue %0d raised FAULT but STATUS is 0x%0h", q, status));
      if (failing.outstanding_reads != 0 || failing.outstanding_writes != 0)
        tb_run::fail($sformatf("%s: queue halted with %0d read and %0d write bursts of the job outstanding",
                               failing.name(), failing.outstanding_reads, failing.outstanding_writes));
      if (failing.bytes_written != 0 || last.bytes_written != 0 || failing.record_seen || last.record_seen)
        tb_run::fail($sformatf("queue %0d: before RESUME %s wrote %0d bytes (record %0d) and %s %0d bytes (record %0d)",
                               q, failing.name(), failing.bytes_written, failing.record_seen, last.name(),
                               last.bytes_written, last.record_seen));
      if (tb_run::errors >= tb_run::max_errors) return;

      // A descriptor error must meet the long copy between its own descriptor and its
      // last write response, or the round tests nothing. This engine starts a table load only
      // once the failing job is the oldest of its queue, so that error comes later.
      if (kind == PREFETCH_DESC &&
          (failing.stop_cycle <= running.desc_done_cycle || failing.stop_cycle >= running.last_b_cycle))
        tb_run::fail($sformatf("queue %0d: the descriptor error at cycle %0d came outside the run of %s", q,
                               failing.stop_cycle, running.name()));

      // RESUME moves HEAD past the failing index, and the last job runs
      tb_memory::clear_errors();
      if (kind != PREFETCH_DESC)
        tb_scoreboard::tables[q] = tb_scoreboard::tables[q].invalidated(failing.d.load_clut, failing.d.load_coef);
      h.wr(q, REG_CTRL, CTRL_ENABLE | CTRL_RESUME);
      void'(h.drop_failed(q));
      waited = 0;
      do begin
        h.rd(q, REG_HEAD, head);
        waited++;
      end while (head != last.index && !(head == last.index + 1 && last.record_seen) && waited < 200);
      if (head != last.index && !(head == last.index + 1 && last.record_seen))
        tb_run::fail($sformatf("queue %0d: HEAD is %0d after RESUME, expected %0d past the failed index %0d", q, head,
                               last.index, failing.index));
      h.wait_idle(q);
    endtask

    // The filed case alone on a fresh queue, then on other fresh queues beside a copy
    // on queue 12: the same, with the running job's tag parity 1 and the failing job's
    // 0, and a failed CLUT and coefficient load of a fence-waived job. Odd seeds answer
    // SLVERR and even seeds DECERR, at a fixed 150-cycle read and 30-cycle write latency
    // without back-pressure. +PREFETCH_ROUND=<n> runs round n alone.
    task automatic test_prefetch_read_error();
      int queues[5];
      int leads[5];
      int kinds[5];
      int only;
      bit neighbour_ready;
      bit [1:0] resp;
      queues = '{3, 6, 8, 9, 10};
      leads = '{0, 0, 1, 0, 0};
      kinds = '{PREFETCH_DESC, PREFETCH_DESC, PREFETCH_DESC, PREFETCH_CLUT, PREFETCH_COEF};
      resp = (tb_run::seed % 2 == 1) ? RESP_SLVERR : RESP_DECERR;
      if (!$value$plusargs("PREFETCH_ROUND=%d", only)) only = -1;
      tb_mem_cfg::no_backpressure(150);
      tb_mem_cfg::fixed_write_latency = 30;
      neighbour_ready = 0;
      for (int round = 0; round < 5; round++) begin
        if (only >= 0 && only != round) continue;
        if (round == 0) begin
          prefetch_round(queues[round], leads[round], kinds[round], resp);
        end else begin
          if (!neighbour_ready) setup(12);
          neighbour_ready = 1;
          fork
            prefetch_round(queues[round], leads[round], kinds[round], resp);
            run_one(12, copy_job(source_for(0, 256, 32), with_rect(surface(256, 32), 0, 0, 256, 32)));
          join
        end
        if (tb_run::errors >= tb_run::max_errors) return;
      end
    endtask

    task automatic run_prefetch(string name, output bit known);
      known = 1'b1;
      case (name)
        "prefetch_read_error": test_prefetch_read_error();
        default: known = 1'b0;
      endcase
    endtask
