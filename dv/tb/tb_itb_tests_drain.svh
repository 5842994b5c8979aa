// Tests of the drain before a halt with a younger descriptor fetch in flight, included in tb_tests

    localparam int DRAIN_QUEUE = 3;
    localparam int DRAIN_NEIGHBOUR = 9;
    localparam int DRAIN_RING_LOG2 = 3;
    localparam int DRAIN_LATENCY_MIN = 20;
    localparam int DRAIN_LATENCY_MAX = 200;
    localparam longint DRAIN_MARGIN = 8;
    localparam longint DRAIN_FAULT_LEAD = 64;
    localparam longint DRAIN_HALT_LEAD = 16;
    localparam longint DRAIN_AFTER_IRQ = 16;
    localparam int DRAIN_POLLS = 2000;

    // Ring indexes of the running copy and of the job fetched ahead of it
    localparam int DRAIN_FAILED = 2;
    localparam int DRAIN_FETCHED = 3;

    localparam int DRAIN_ABORT = 0;
    localparam int DRAIN_READ_ERROR = 1;
    localparam int DRAIN_WRITE_ERROR = 2;

    typedef struct {
      longint trigger_at;
      longint fault_at;
      longint halt_at;
      longint drained_at;
      longint first_fetch;
      longint second_fetch;
      longint fetch_end;
      longint failed_desc_done;
      longint failed_record;
      longint resumed_in;
      int     fetch_bursts;
      int     fetch_beats;
      int     fault_index;
      int     neighbour_records;
      bit     fetch_open;
      bit     late_fetch;
    } drain_run_t;

    // A register read with the cycle it was started in and the cycle after its data
    typedef struct {
      longint unsigned issued;
      longint unsigned answered;
      int              offset;
      bit [31:0]       value;
    } drain_sign_t;

    function string drain_kind_name(int kind);
      case (kind)
        DRAIN_ABORT: return "ABORT";
        DRAIN_READ_ERROR: return "read error";
        default: return "write error";
      endcase
    endfunction

    function bit shows_halt(drain_sign_t sign);
      case (sign.offset)
        REG_STATUS: return sign.value[3:0] == 4'(ST_HALT) || sign.value[STATUS_HALTED_BIT];
        REG_IRQ_STATUS: return (sign.value & IRQ_FAULT) != 0;
        default: return sign.value[7:0] != 8'(SYN_NONE);
      endcase
    endfunction

    function string register_name(int offset);
      case (offset)
        REG_STATUS: return "STATUS";
        REG_IRQ_STATUS: return "IRQ_STATUS";
        default: return "FAULT_SYN";
      endcase
    endfunction

    function bit in_slot(longint unsigned addr, tb_job job);
      return addr >= job.slot && addr < job.slot + 64'(DESC_BYTES);
    endfunction

    // What a read burst of the queue belongs to, for the messages
    function string burst_name(tb_stream_read_t burst, tb_job jobs[$]);
      foreach (jobs[i]) begin
        if (burst.id == 0 && in_slot(burst.addr, jobs[i]))
          return $sformatf("descriptor burst of index %0d", jobs[i].index);
        if (jobs[i].may_read(burst.addr, burst.addr + 64'(burst.beats * BEAT_BYTES), burst.id))
          return $sformatf("read burst of index %0d", jobs[i].index);
      end
      return "read burst";
    endfunction

    function string last_beat_text(tb_stream_read_t burst, longint unsigned from);
      if (burst.last_cycle == 0) return "still to come";
      return $sformatf("in cycle %0d, %0d cycles later", burst.last_cycle, longint'(burst.last_cycle - from));
    endfunction

    // No read burst of the queue is outstanding in the interrupt's first cycle, and none
    // leaves from that cycle up to the RESUME. After a bus fault only descriptor bursts
    // are held to the second rule, because a younger job may still run while HALT shows.
    function void check_drained(int kind, tb_job jobs[$], longint unsigned irq_at, longint unsigned resumed,
                                string what);
      bit [SID_W-1:0] sid;
      bit             open_seen;
      bit             late_seen;
      sid = tb_scoreboard::live_sid[DRAIN_QUEUE];
      open_seen = 0;
      late_seen = 0;
      foreach (tb_stream_reads::log[i]) begin
        tb_stream_read_t burst;
        burst = tb_stream_reads::log[i];
        if (burst.sid != sid) continue;
        if (!open_seen && burst.ar_cycle < irq_at && (burst.last_cycle == 0 || burst.last_cycle >= irq_at)) begin
          open_seen = 1;
          tb_run::fail($sformatf({"test %s seed %0d %s: FAULT interrupt of queue %0d in cycle %0d while the %s ",
                                  "at 0x%010h on ARID %0d (AR in cycle %0d) was outstanding, its last beat %s"},
                                 tb_run::test_name, tb_run::seed, what, DRAIN_QUEUE, irq_at,
                                 burst_name(burst, jobs), burst.addr, burst.id, burst.ar_cycle,
                                 last_beat_text(burst, irq_at)));
        end
        if (!late_seen && burst.ar_cycle >= irq_at && burst.ar_cycle <= resumed &&
            (kind == DRAIN_ABORT || burst.id == 0)) begin
          late_seen = 1;
          tb_run::fail($sformatf("test %s seed %0d %s: %s at 0x%010h on ARID %0d in cycle %0d, %0d cycles after the FAULT interrupt and before RESUME",
                                 tb_run::test_name, tb_run::seed, what, burst_name(burst, jobs), burst.addr,
                                 burst.id, burst.ar_cycle, longint'(burst.ar_cycle - irq_at)));
        end
      end
    endfunction

    // A register read that shows the halt must not have started while a read burst of the
    // queue was outstanding that still had its last beat to come when the data returned
    function void check_signs(drain_sign_t signs[$], tb_job jobs[$], string what);
      bit [SID_W-1:0] sid;
      sid = tb_scoreboard::live_sid[DRAIN_QUEUE];
      foreach (signs[k]) begin
        if (!shows_halt(signs[k])) continue;
        foreach (tb_stream_reads::log[i]) begin
          tb_stream_read_t burst;
          burst = tb_stream_reads::log[i];
          if (burst.sid != sid || burst.ar_cycle >= signs[k].issued) continue;
          if (burst.last_cycle != 0 && burst.last_cycle + 1 < signs[k].answered) continue;
          tb_run::fail($sformatf({"test %s seed %0d %s: %s read 0x%0h from cycle %0d to %0d while the %s at ",
                                  "0x%010h (AR in cycle %0d) was outstanding, its last beat %s"}, tb_run::test_name,
                                 tb_run::seed, what, register_name(signs[k].offset), signs[k].value,
                                 signs[k].issued, signs[k].answered, burst_name(burst, jobs), burst.addr,
                                 burst.ar_cycle, last_beat_text(burst, signs[k].answered)));
          return;
        end
      end
    endfunction

    // The fetched job's descriptor bursts before the halt, whether one was still
    // outstanding once the failed job had its last response, and whether the fetch
    // started after the cycle given as late
    function void fetch_figures(tb_job jobs[$], longint unsigned irq_at, longint unsigned start,
                                longint unsigned late, inout drain_run_t r);
      bit [SID_W-1:0]  sid;
      longint unsigned drained;
      tb_job           failed;
      tb_job           fetched;
      sid = tb_scoreboard::live_sid[DRAIN_QUEUE];
      failed = jobs[DRAIN_FAILED];
      fetched = jobs[DRAIN_FETCHED];
      drained = failed.last_b_cycle;
      foreach (tb_stream_reads::log[i]) begin
        tb_stream_read_t burst;
        burst = tb_stream_reads::log[i];
        if (burst.sid != sid || (irq_at != 0 && burst.ar_cycle >= irq_at)) continue;
        if (failed.may_read(burst.addr, burst.addr + 64'(burst.beats * BEAT_BYTES), burst.id) &&
            burst.last_cycle > drained)
          drained = burst.last_cycle;
      end
      r.drained_at = since(drained, start);
      r.first_fetch = -1;
      r.second_fetch = -1;
      r.fetch_end = -1;
      foreach (tb_stream_reads::log[i]) begin
        tb_stream_read_t burst;
        burst = tb_stream_reads::log[i];
        if (burst.sid != sid || burst.id != 0 || !in_slot(burst.addr, fetched)) continue;
        if ((irq_at != 0 && burst.ar_cycle >= irq_at) || r.fetch_bursts == 2) continue;
        if (r.fetch_bursts == 0) r.first_fetch = since(burst.ar_cycle, start);
        else r.second_fetch = since(burst.ar_cycle, start);
        r.fetch_bursts++;
        r.fetch_beats += burst.beats;
        if (burst.last_cycle == 0) r.fetch_end = longint'(64'hFFFF_FFFF);
        else if (since(burst.last_cycle, start) > r.fetch_end) r.fetch_end = since(burst.last_cycle, start);
        if (burst.ar_cycle < drained && (burst.last_cycle == 0 || burst.last_cycle >= drained)) r.fetch_open = 1;
        if (r.fetch_bursts == 1 && late != 0 && burst.ar_cycle > late) r.late_fetch = 1;
      end
    endfunction

    // Collect a ring until HEAD reaches TAIL, also after an earlier failure
    task automatic drain_wait_ring(int q, string what);
      tb_host host;
      host = host_of(q);
      for (int polls = 0; polls < DRAIN_POLLS && host.queues[q].open.size() > 0; polls++) begin
        host.collect(q);
        if (host.queues[q].open.size() > 0) repeat (20) @(posedge vif.clk);
      end
      if (host.queues[q].open.size() > 0)
        tb_run::fail($sformatf("%s: %0d jobs of queue %0d still open after %0d polls of HEAD", what,
                               host.queues[q].open.size(), q, DRAIN_POLLS));
    endtask

    // One run from reset on DRAIN_QUEUE with the neighbour queue beside it. With an ABORT
    // every job of the ring is rung at once and the ABORT's response comes due cycles after
    // the doorbell. With a fault every byte of the last row of the copy's source rect (read
    // error) or of its destination (write error) answers resp, because little of the copy is
    // then left to drain after the error. The jobs up to the copy are rung first and the
    // rest due cycles after that doorbell. With due 0 there is no ABORT, or the rest are
    // rung after RESUME.
    task automatic drain_run(int kind, tb_desc ring[$], tb_desc neighbour[$], bit [63:0] rng_state, longint due,
                             int lead, bit [1:0] resp, string what, output drain_run_t r);
      tb_host          host;
      tb_job           jobs[$];
      tb_job           failed;
      tb_job           dropped;
      tb_job           neighbour_jobs[$];
      drain_sign_t     signs[$];
      int              offsets[3];
      longint unsigned start;
      longint unsigned irq_at;
      longint unsigned resumed;
      longint unsigned trigger;
      longint unsigned lo;
      longint unsigned hi;
      longint unsigned fault_addr;
      bit              watching;
      bit        [31:0] word;
      bit        [31:0] head;
      bit        [31:0] addr_hi;
      bit        [ 1:0] write_resp;
      int               syn_expected;
      int               polls;
      int               waited;
      r = '{default: 0};
      r.fault_index = -1;
      host = host_of(DRAIN_QUEUE);
      offsets = '{REG_STATUS, REG_IRQ_STATUS, REG_FAULT_SYN};
      sweep_reset(rng_state);
      tb_stream_reads::on = 1;
      setup(DRAIN_QUEUE, DRAIN_RING_LOG2);
      setup(DRAIN_NEIGHBOUR, DRAIN_RING_LOG2);
      foreach (ring[i]) jobs.push_back(host.submit(DRAIN_QUEUE, ring[i], kind != DRAIN_ABORT && i == DRAIN_FAILED));
      failed = jobs[DRAIN_FAILED];

      // Error range of the copy
      lo = 0;
      hi = 0;
      if (kind == DRAIN_READ_ERROR) begin
        lo = failed.d.src1.base + 64'(failed.d.src1.stride) * 64'(failed.d.src1.y + failed.d.src1.h - 1);
        hi = lo + 64'(failed.d.src1.stride);
        tb_memory::add_error(lo, hi, resp, 0);
      end
      if (kind == DRAIN_WRITE_ERROR) begin
        lo = failed.d.dst.base + 64'(failed.d.dst.stride) * 64'(failed.d.dst.height - 1);
        hi = lo + 64'(failed.d.dst.stride);
        tb_memory::add_error(lo, hi, resp, 1);
      end

      irq_at = 0;
      watching = 1;
      fork
        while (watching) begin
          @(negedge vif.clk);
          if (irq_at == 0 && vif.irq[DRAIN_QUEUE]) irq_at = vif.cycle;
        end
      join_none

      // The neighbour's host stays off the register bus until the end of the run, so that
      // every cycle of the sweep can be reached by the swept write. Its DONE interrupts wait.
      foreach (neighbour[i])
        neighbour_jobs.push_back(host_of(DRAIN_NEIGHBOUR).submit(DRAIN_NEIGHBOUR, neighbour[i]));
      host_of(DRAIN_NEIGHBOUR).doorbell(DRAIN_NEIGHBOUR);
      start = vif.cycle;
      if (kind == DRAIN_ABORT) host.doorbell(DRAIN_QUEUE);
      else host.wr(DRAIN_QUEUE, REG_TAIL, DRAIN_FAILED + 1);

      // Swept write
      trigger = 0;
      if (due > 0) begin
        while (vif.cycle + 64'(lead) < start + 64'(due)) @(posedge vif.clk);
        if (kind == DRAIN_ABORT) begin
          bus.write(DRAIN_QUEUE * QUEUE_PAGE + REG_CTRL, CTRL_ENABLE | CTRL_ABORT, 4'hF, 3'b010, write_resp);
          foreach (jobs[i]) jobs[i].stop_writes(vif.cycle);
        end else begin
          host.doorbell(DRAIN_QUEUE);
        end
        trigger = vif.cycle - 1;
        r.trigger_at = since(trigger, start);
      end

      resumed = 0;
      if (kind == DRAIN_ABORT && due == 0) begin
        drain_wait_ring(DRAIN_QUEUE, what);
      end else begin
        waited = 0;
        while (failed.stop_cycle == 0 && waited++ < JOB_BOUND) @(posedge vif.clk);
        r.fault_at = since(failed.stop_cycle, start);

        // Signs of the halt, read in turn until some cycles after the interrupt
        polls = 0;
        while ((irq_at == 0 || vif.cycle < irq_at + DRAIN_AFTER_IRQ) && vif.cycle < start + 64'(JOB_BOUND)) begin
          drain_sign_t sign;
          sign.offset = offsets[polls % 3];
          sign.issued = vif.cycle;
          host.rd(DRAIN_QUEUE, sign.offset, sign.value);
          sign.answered = vif.cycle;
          signs.push_back(sign);
          polls++;
        end
        if (irq_at == 0) begin
          tb_run::fail($sformatf("%s: no FAULT interrupt within %0d cycles", what, JOB_BOUND));
        end else begin
          r.halt_at = since(irq_at, start);
          if (kind == DRAIN_ABORT) r.fault_index = failed.record_seen ? DRAIN_FETCHED : DRAIN_FAILED;
          else r.fault_index = DRAIN_FAILED;
          check_halt_state(DRAIN_QUEUE, r.fault_index, what);

          // Fault registers, and IRQ_STATUS cleared
          if (kind == DRAIN_ABORT) begin
            check_fault_regs(DRAIN_QUEUE, SYN_ABORT, r.fault_index, what);
          end else begin
            if (kind == DRAIN_READ_ERROR) syn_expected = (resp == RESP_SLVERR) ? SYN_RD_SLVERR : SYN_RD_DECERR;
            else syn_expected = (resp == RESP_SLVERR) ? SYN_WR_SLVERR : SYN_WR_DECERR;
            host.rd(DRAIN_QUEUE, REG_IRQ_STATUS, word);
            if ((word & IRQ_FAULT) == 0) tb_run::fail($sformatf("%s: IRQ_STATUS 0x%0h at the halt", what, word));
            host.wr(DRAIN_QUEUE, REG_IRQ_STATUS, word);
            host.rd(DRAIN_QUEUE, REG_FAULT_SYN, word);
            if (word[7:0] != 8'(syn_expected))
              tb_run::fail($sformatf("%s: FAULT_SYN 0x%02h, expected 0x%02h", what, word[7:0], syn_expected));
            host.rd(DRAIN_QUEUE, REG_FAULT_ADDR_LO, word);
            host.rd(DRAIN_QUEUE, REG_FAULT_ADDR_HI, addr_hi);
            fault_addr = 64'({addr_hi[7:0], word});
            if (fault_addr < (lo & ~64'h7F) || fault_addr >= hi || fault_addr % 64'(BEAT_BYTES) != 0)
              tb_run::fail($sformatf("%s: FAULT_ADDR 0x%010h is not a burst address in 0x%010h..0x%010h", what,
                                     fault_addr, lo, hi));
            host.rd(DRAIN_QUEUE, REG_FAULT_INDEX, word);
            if (int'(word[11:0]) != r.fault_index)
              tb_run::fail($sformatf("%s: FAULT_INDEX %0d, expected %0d", what, word[11:0], r.fault_index));
          end

          // RESUME at once, so that it may meet the younger fetch still in flight
          host.collect(DRAIN_QUEUE);
          tb_memory::clear_errors();
          host.wr(DRAIN_QUEUE, REG_CTRL, CTRL_ENABLE | CTRL_RESUME);
          resumed = vif.cycle;
          dropped = host.drop_failed(DRAIN_QUEUE);
          dropped.expect_fault = 1;
          if (kind != DRAIN_ABORT && due == 0) host.doorbell(DRAIN_QUEUE);
          do begin
            host.rd(DRAIN_QUEUE, REG_HEAD, head);
            host.rd(DRAIN_QUEUE, REG_STATUS, word);
          end while ((int'(head) == r.fault_index || word[3:0] == 4'(ST_HALT)) &&
                     vif.cycle < resumed + 64'(RESUME_BOUND));
          r.resumed_in = since(vif.cycle, resumed);
          if (int'(head) == r.fault_index || word[3:0] == 4'(ST_HALT))
            tb_run::fail($sformatf("%s: STATUS 0x%0h and HEAD %0d %0d cycles after RESUME", what, word, head,
                                   RESUME_BOUND));
          drain_wait_ring(DRAIN_QUEUE, what);
          host.rd(DRAIN_QUEUE, REG_HEAD, head);
          if (int'(head) != host.queues[DRAIN_QUEUE].tail)
            tb_run::fail($sformatf("%s: HEAD %0d at the end of the ring, TAIL %0d", what, head,
                                   host.queues[DRAIN_QUEUE].tail));
        end
      end

      // The neighbour runs every job to its record, and shows no fault
      drain_wait_ring(DRAIN_NEIGHBOUR, what);
      host_of(DRAIN_NEIGHBOUR).rd(DRAIN_NEIGHBOUR, REG_FAULT_SYN, word);
      host_of(DRAIN_NEIGHBOUR).rd(DRAIN_NEIGHBOUR, REG_IRQ_STATUS, addr_hi);
      if (word[7:0] != 8'(SYN_NONE) || (addr_hi & IRQ_FAULT) != 0)
        tb_run::fail($sformatf("%s: queue %0d shows FAULT_SYN 0x%02h and IRQ_STATUS 0x%0h", what, DRAIN_NEIGHBOUR,
                               word[7:0], addr_hi));
      host_of(DRAIN_NEIGHBOUR).wr(DRAIN_NEIGHBOUR, REG_IRQ_STATUS, addr_hi);
      foreach (neighbour_jobs[i])
        if (neighbour_jobs[i].record_seen && neighbour_jobs[i].record_cycle > start + 64'(r.trigger_at) &&
            (resumed == 0 || neighbour_jobs[i].record_cycle < resumed))
          r.neighbour_records++;
      watching = 0;

      r.failed_desc_done = since(failed.desc_done_cycle, start);
      r.failed_record = failed.record_seen ? since(failed.record_cycle, start) : -1;
      fetch_figures(jobs, irq_at, start, (kind == DRAIN_ABORT) ? trigger : failed.stop_cycle, r);
      if (irq_at != 0) begin
        check_drained(kind, jobs, irq_at, resumed, what);
        check_signs(signs, jobs, what);
      end
    endtask

    // Reads after 20 to 200 cycles, drawn per burst, and no back-pressure
    function void drain_memory();
      tb_mem_cfg::fixed_latency = 0;
      tb_mem_cfg::fixed_write_latency = 0;
      tb_mem_cfg::min_latency = DRAIN_LATENCY_MIN;
      tb_mem_cfg::max_latency = DRAIN_LATENCY_MAX;
      tb_mem_cfg::ready_percent = 100;
      tb_mem_cfg::gap_percent = 0;
    endfunction

    // Two 8x2 fills ahead, the 64x16 copy that fails, the job fetched ahead of it and two more
    function void drain_jobs(output tb_desc ring[$], output tb_desc neighbour[$]);
      tb_desc d;
      ring.delete();
      neighbour.delete();
      repeat (2) ring.push_back(fill_job(with_rect(surface(8, 2, SWZ_ARGB, 0), 0, 0, 8, 2), tb_rng::word()));
      ring.push_back(copy_job(source_for(0, 64, 16), with_rect(surface(64, 16, SWZ_ARGB, 0), 0, 0, 64, 16)));
      ring.push_back(copy_job(source_for(0, 32, 8), with_rect(surface(40, 8), 4, 0, 32, 8)));
      ring.push_back(fill_job(with_rect(surface(24, 6), 2, 1, 20, 4), tb_rng::word()));
      ring.push_back(copy_job(source_for(0, 16, 4), with_rect(surface(16, 4), 0, 0, 16, 4)));

      // DONE stays clear, so the queue's interrupt is the halt alone
      foreach (ring[i]) ring[i].irq_en = 0;
      repeat (6) begin
        d = random_job(40);
        neighbour.push_back(d);
      end
    endfunction

    // Run a sweep point until the swept write's response lands on its target cycle
    task automatic drain_point(int kind, tb_desc ring[$], tb_desc neighbour[$], bit [63:0] rng_state, longint target,
                               inout int lead, input bit [1:0] resp, string what, output drain_run_t r);
      for (int attempt = 0; attempt < 4; attempt++) begin
        drain_run(kind, ring, neighbour, rng_state, target, lead, resp, what, r);
        if (r.trigger_at == target || tb_run::errors >= tb_run::max_errors) return;
        lead += int'(r.trigger_at - target);
      end
      tb_run::fail($sformatf("%s: response at %0d, not at %0d", what, r.trigger_at, target));
    endtask

    // Queue 3 runs two fills and then a 64x16 copy (index 2) while the engine fetches the
    // next descriptor (index 3) in two bursts on ARID 0, beside six jobs on queue 9. The
    // ABORT's response comes in each cycle from 8 before that fetch's first AR to 8 after
    // its last beat, one run from reset per cycle. The FAULT interrupt, and every read of
    // STATUS, IRQ_STATUS and FAULT_SYN that shows the halt, must come after the last beat
    // of every read burst of the queue, no read of the queue may leave after it, and
    // RESUME must run index 3 and the rest of the ring against the model.
    task automatic test_abort_fetch_drain();
      tb_desc     ring[$];
      tb_desc     neighbour[$];
      drain_run_t calib;
      drain_run_t run;
      bit  [63:0] rng_state;
      int         lead;
      int         counts[4];
      int         late;
      bus.random_delays = 0;
      drain_memory();
      drain_jobs(ring, neighbour);
      rng_state = tb_rng::state;

      drain_run(DRAIN_ABORT, ring, neighbour, rng_state, 0, 0, RESP_OKAY, "run without ABORT", calib);
      if (tb_run::errors != 0) return;
      tb_run::note($sformatf({"without ABORT: index 2 fetched by %0d, index 3 fetched in bursts at %0d and %0d ",
                              "with the last beat at %0d, index 2 recorded at %0d cycles after the doorbell"},
                             calib.failed_desc_done, calib.first_fetch, calib.second_fetch, calib.fetch_end,
                             calib.failed_record));
      if (calib.fetch_bursts != 2 || calib.fetch_beats != DESC_BYTES / BEAT_BYTES ||
          calib.first_fetch <= calib.failed_desc_done ||
          calib.failed_record <= calib.fetch_end + DRAIN_MARGIN + longint'(2 * WRITE_STOP_CYCLES)) begin
        tb_run::fail("the copy at index 2 does not run across the whole fetch of index 3");
        return;
      end

      lead = 4;
      counts = '{default: 0};
      late = 0;
      for (longint t = calib.first_fetch - DRAIN_MARGIN; t <= calib.fetch_end + DRAIN_MARGIN; t++) begin
        string what;
        what = $sformatf("ABORT at %0d", t - calib.first_fetch);
        drain_point(DRAIN_ABORT, ring, neighbour, rng_state, t, lead, RESP_OKAY, what, run);
        if (t < calib.first_fetch) counts[0]++;
        else if (t < calib.second_fetch) counts[1]++;
        else if (t <= calib.fetch_end) counts[2]++;
        else counts[3]++;
        if (run.late_fetch) late++;
        tb_run::note($sformatf({"%s: index 3 bursts at %0d and %0d, last beat at %0d, FAULT interrupt at %0d ",
                                "(FAULT_INDEX %0d), RESUME took effect within %0d cycles, ",
                                "%0d records of queue 9 in between"}, what,
                               run.first_fetch - calib.first_fetch, run.second_fetch - calib.first_fetch,
                               run.fetch_end - calib.first_fetch, run.halt_at - calib.first_fetch, run.fault_index,
                               run.resumed_in, run.neighbour_records));
        if (tb_run::errors >= tb_run::max_errors) return;
      end
      tb_run::note($sformatf({"%0d runs with the ABORT before the fetch, %0d between its AR handshakes, %0d while ",
                              "its beats were due and %0d after them, %0d fetches started after the ABORT"},
                             counts[0], counts[1], counts[2], counts[3], late));
      bus.random_delays = 1;
    endtask

    // The copy at index 2 ends in a read error on the last row of its source rect (first
    // case) or a write error on its last destination row (second case), SLVERR on odd
    // seeds and DECERR on even ones. The rest of the ring is rung in each cycle from 64
    // before to 8 after the first error response of a run that rings it after RESUME, so
    // that the fetch of index 3 is in flight as the copy drains, and in each cycle from 16
    // before to 8 after that run's halt. The checks are those of abort_fetch_drain, and some runs must have had a
    // descriptor burst of index 3 outstanding once the copy had drained.
    task automatic test_fault_fetch_drain();
      tb_desc     ring[$];
      tb_desc     neighbour[$];
      drain_run_t calib;
      drain_run_t run;
      bit  [63:0] rng_state;
      bit  [ 1:0] resp;
      int         kinds[2];
      int         lead;
      int         open_runs;
      int         late;
      longint     targets[$];
      bus.random_delays = 0;
      drain_memory();
      drain_jobs(ring, neighbour);
      rng_state = tb_rng::state;
      resp = (tb_run::seed % 2 == 1) ? RESP_SLVERR : RESP_DECERR;
      kinds = '{DRAIN_READ_ERROR, DRAIN_WRITE_ERROR};

      foreach (kinds[k]) begin
        string kind_name;
        kind_name = drain_kind_name(kinds[k]);
        drain_run(kinds[k], ring, neighbour, rng_state, 0, 0, resp, {kind_name, ", rest rung after RESUME"}, calib);
        if (tb_run::errors >= tb_run::max_errors) return;
        tb_run::note($sformatf("%s, rest rung after RESUME: first error response %0d, copy drained %0d, FAULT interrupt %0d cycles after the doorbell",
                               kind_name, calib.fault_at, calib.drained_at, calib.halt_at));

        targets.delete();
        for (longint t = calib.fault_at - DRAIN_FAULT_LEAD; t <= calib.fault_at + DRAIN_MARGIN; t++)
          targets.push_back(t);
        for (longint t = calib.halt_at - DRAIN_HALT_LEAD; t <= calib.halt_at + DRAIN_MARGIN; t++)
          if (t > calib.fault_at + DRAIN_MARGIN) targets.push_back(t);

        lead = 4;
        open_runs = 0;
        late = 0;
        foreach (targets[i]) begin
          string  what;
          longint t;
          t = targets[i];
          what = $sformatf("%s, TAIL at %0d", kind_name, t - calib.fault_at);
          drain_point(kinds[k], ring, neighbour, rng_state, t, lead, resp, what, run);
          if (run.fetch_open) open_runs++;
          if (run.late_fetch) late++;
          tb_run::note($sformatf({"%s: error response at %0d, copy drained at %0d, index 3 bursts at %0d and %0d ",
                                  "with the last beat at %0d, FAULT interrupt at %0d, ",
                                  "RESUME took effect within %0d cycles, ",
                                  "%0d records of queue 9 from the TAIL write to RESUME"},
                                 what, run.fault_at - calib.fault_at, run.drained_at - calib.fault_at,
                                 run.first_fetch - calib.fault_at, run.second_fetch - calib.fault_at,
                                 run.fetch_end - calib.fault_at, run.halt_at - calib.fault_at, run.resumed_in,
                                 run.neighbour_records));
          if (tb_run::errors >= tb_run::max_errors) return;
        end
        tb_run::note($sformatf("%s: %0d runs with a descriptor burst of index 3 outstanding once the copy had drained, %0d fetches started after the error response",
                               kind_name, open_runs, late));
        if (open_runs == 0)
          tb_run::fail($sformatf("%s: no run had the fetch of index 3 in flight as the copy drained", kind_name));
      end
      bus.random_delays = 1;
    endtask

    task automatic run_drain(string name, output bit known);
      known = 1'b1;
      case (name)
        "abort_fetch_drain": test_abort_fetch_drain();
        "fault_fetch_drain": test_fault_fetch_drain();
        default: known = 1'b0;
      endcase
    endtask
