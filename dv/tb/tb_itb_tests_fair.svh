// Tests of fairness on slow mixed jobs and of the table load of a FILL, included in tb_tests

    localparam int FAIR_WIDTH = 1280;
    localparam int FAIR_HEIGHT = 720;
    localparam int FAIR_DEPTH = 2;
    localparam int FAIR_QUIET = 2000;

    // Jobs a fairness ring is fed with
    localparam int FAIR_MIX = 0;
    localparam int FAIR_LARGE_TILE = 1;

    longint unsigned fair_tables[QUEUES];
    int              fair_kind[QUEUES];

    function string source_label(int fmt);
      case (fmt)
        FMT_A1: return "A1";
        FMT_MONO1: return "MONO1";
        FMT_MONO2: return "MONO2";
        FMT_MONO4: return "MONO4";
        FMT_CLUT8: return "CLUT8";
        default: return format_label(fmt);
      endcase
    endfunction

    function string step_label(bit [31:0] hstep, bit [31:0] vstep);
      return $sformatf("%0.2fx%0.2f", real'(hstep) / real'(STEP_ONE), real'(vstep) / real'(STEP_ONE));
    endfunction

    function bit [7:0] fair_swizzle(int fmt);
      if (fmt == FMT_YUV422 || fmt == FMT_YUV420_2P) return src_swizzle(fmt);
      return any_swizzle();
    endfunction

    // Polyphase on the axes whose step allows it and is not a plain copy
    function bit [1:0] fair_filters(bit [31:0] hstep, bit [31:0] vstep);
      bit [1:0] filt;
      filt[0] = hstep != STEP_ONE && hstep <= 32'h0200_0000 && tb_rng::chance(50);
      filt[1] = vstep != STEP_ONE && vstep <= 32'h0200_0000 && tb_rng::chance(50);
      return filt;
    endfunction

    // Steps of one source, unscaled about two times in three
    function void fair_steps(output bit [31:0] hstep, output bit [31:0] vstep);
      bit [31:0] steps[5];
      steps = '{32'h0080_0000, 32'h00C0_0000, 32'h0180_0000, 32'h0200_0000, 32'h0300_0000};
      hstep = STEP_ONE;
      vstep = STEP_ONE;
      if (!tb_rng::chance(35)) return;
      hstep = steps[tb_rng::range(0, 4)];
      vstep = tb_rng::chance(50) ? hstep : steps[tb_rng::range(0, 4)];
    endfunction

    // A source of any format whose rect covers what the steps ask for under the mode
    function tb_surf_t fair_source(int fmt, int mode, bit [31:0] hstep, bit [31:0] vstep);
      tb_surf_t s;
      int wp;
      int hp;
      int sw;
      int sh;
      int ox;
      int oy;
      source_size(mode, FAIR_WIDTH, FAIR_HEIGHT, wp, hp);
      sw = int'((64'(wp) * 64'(hstep) + 64'hFF_FFFF) >> 24);
      sh = int'((64'(hp) * 64'(vstep) + 64'hFF_FFFF) >> 24);
      ox = int'(tb_rng::range(0, 13));
      oy = int'(tb_rng::range(0, 3));
      s = src_surface(fmt, sw + ox + int'(tb_rng::range(0, 4)), sh + oy + int'(tb_rng::range(0, 2)),
                      fair_swizzle(fmt));
      return with_rect(s, ox, oy, sw, sh);
    endfunction

    // Copies, fills, Porter-Duff blends of two sources with and without a mask, and ROP3s
    // of every source format onto a 1280x720 rect of every destination format, some of
    // them scaled or rotated. Every surface has its own bytes, so no job is serialized,
    // and a read back is left out on YUV422 and YUV420_2P, which would serialize it.
    // Jobs that use the CLUT, polyphase taps or the custom CSC load the queue's own
    // table block, so two jobs of a queue in flight always see the same tables.
    function tb_desc slow_mixed_job(int q);
      tb_desc d;
      tb_surf_t dst;
      int kind;
      int dst_fmt;
      int src_fmt[2];
      int dst_formats[10];
      int src_formats[14];
      bit [31:0] hstep[2];
      bit [31:0] vstep[2];
      bit [1:0] filt[2];
      bit back;
      bit uses_clut;
      bit uses_coef;
      dst_formats = '{FMT_ARGB8888, FMT_RGB888, FMT_RGB565, FMT_ARGB1555, FMT_ARGB4444, FMT_A8, FMT_MONO8,
                      FMT_YUV444, FMT_YUV422, FMT_YUV420_2P};
      src_formats = '{FMT_ARGB8888, FMT_RGB888, FMT_RGB565, FMT_ARGB1555, FMT_ARGB4444, FMT_A8, FMT_MONO1,
                      FMT_MONO2, FMT_MONO4, FMT_MONO8, FMT_CLUT8, FMT_YUV444, FMT_YUV422, FMT_YUV420_2P};
      if (fair_tables[q] == 0) fair_tables[q] = table_block(1);

      // Destination
      dst_fmt = dst_formats[tb_rng::range(0, 9)];
      dst = dst_surface(dst_fmt, FAIR_WIDTH, FAIR_HEIGHT, fair_swizzle(dst_fmt));
      dst = with_rect(dst, 0, 0, FAIR_WIDTH, FAIR_HEIGHT);
      dst.premul = tb_rng::chance(70);
      kind = int'(tb_rng::range(0, 4));
      if (kind == 1) begin
        d = fill_job(dst, tb_rng::word());
      end else begin
        d = new();
        d.mode = tb_rng::chance(30) ? int'(tb_rng::range(1, 7)) : 0;
        foreach (src_fmt[i]) begin
          src_fmt[i] = src_formats[tb_rng::range(0, 13)];
          fair_steps(hstep[i], vstep[i]);
          filt[i] = fair_filters(hstep[i], vstep[i]);
        end
        d = copy_job(fair_source(src_fmt[0], d.mode, hstep[0], vstep[0]), dst, d.mode);
        d.src1.premul = tb_rng::chance(50);
        d.hstep1 = hstep[0];
        d.vstep1 = vstep[0];
        d.filt[1:0] = filt[0];
        if (kind != 0) begin
          back = dst_fmt != FMT_YUV422 && dst_fmt != FMT_YUV420_2P && tb_rng::chance(30);
          d.src2_en = 1;
          if (back) begin
            d.src2_is_dst = 1;
            src_fmt[1] = dst_fmt;
          end else begin
            d.src2 = fair_source(src_fmt[1], d.mode, hstep[1], vstep[1]);
            d.src2.premul = tb_rng::chance(50);
            d.hstep2 = hstep[1];
            d.vstep2 = vstep[1];
            d.filt[3:2] = filt[1];
          end
          d.rule = int'(tb_rng::range(0, PD_RULES - 1));
          d.galpha = tb_rng::chance(50) ? 8'hFF : 8'(tb_rng::range(0, 255));
        end
        if (kind == 3) begin
          d.mask = fair_source(tb_rng::chance(50) ? FMT_A8 : FMT_A1, 0, STEP_ONE, STEP_ONE);
          d.mask_en = 1;
        end
        if (kind == 4) begin
          d.op = OP_ROP;
          d.rop = 8'(tb_rng::range(0, 255));
        end
        d.fix_inverses();
        if (is_yuv(src_fmt[0])) d.csc1 = 4'(tb_rng::range(0, 7));
        if (d.src2_en && is_yuv(src_fmt[1])) d.csc2 = 4'(tb_rng::range(0, 7));
      end

      // Colours, brush and tables
      d.brush = {tb_rng::word(), tb_rng::word()};
      d.brush_fg = tb_rng::word();
      d.brush_bg = tb_rng::word();
      d.brush_ox = int'(tb_rng::range(0, 7));
      d.brush_oy = int'(tb_rng::range(0, 7));
      d.dither = tb_rng::chance(50);
      if (is_yuv(dst_fmt)) d.cscd = 4'(tb_rng::range(0, 7));
      uses_clut = d.op != OP_FILL && (d.src1.fmt == FMT_CLUT8 || (d.src2_en && !d.src2_is_dst &&
                                                                  d.src2.fmt == FMT_CLUT8));
      uses_coef = d.filt != 0 || d.csc1 == CSC_CUSTOM || d.csc2 == CSC_CUSTOM || d.cscd == CSC_CUSTOM;
      if (uses_clut || uses_coef) begin
        d.table_addr = fair_tables[q];
        d.load_clut = uses_clut;
        d.load_coef = uses_coef;
      end
      d.fence_waive = 1;
      return d;
    endfunction

    // A Porter-Duff blend of two unscaled CLUT8 sources with an A8 mask onto ARGB8888, which
    // moves about 7 bytes per pixel, so its tiles carry the largest charges of the mix
    function tb_desc large_tile_job(int q);
      tb_desc d;
      tb_surf_t dst;
      if (fair_tables[q] == 0) fair_tables[q] = table_block(1);
      dst = dst_surface(FMT_ARGB8888, FAIR_WIDTH, FAIR_HEIGHT, any_swizzle());
      dst = with_rect(dst, 0, 0, FAIR_WIDTH, FAIR_HEIGHT);
      dst.premul = tb_rng::chance(70);
      d = blend_job(fair_source(FMT_CLUT8, 0, STEP_ONE, STEP_ONE), fair_source(FMT_CLUT8, 0, STEP_ONE, STEP_ONE),
                    dst, tb_rng::chance(50) ? PD_SRC_OVER : int'(tb_rng::range(0, PD_RULES - 1)));
      d.src1.premul = tb_rng::chance(50);
      d.src2.premul = tb_rng::chance(50);
      d.galpha = tb_rng::chance(50) ? 8'hFF : 8'(tb_rng::range(0, 255));
      d.mask = fair_source(FMT_A8, 0, STEP_ONE, STEP_ONE);
      d.mask_en = 1;
      d.fix_inverses();
      d.table_addr = fair_tables[q];
      d.load_clut = 1;
      d.fence_waive = 1;
      return d;
    endfunction

    function tb_desc fair_job(int q);
      case (fair_kind[q])
        FAIR_LARGE_TILE: return large_tile_job(q);
        default: return slow_mixed_job(q);
      endcase
    endfunction

    function string slow_job_label(tb_desc d);
      string text;
      string kinds[3];
      kinds = '{"fill", "blend", "rop"};
      text = kinds[d.op];
      if (d.op == OP_BLEND) text = {text, $sformatf(" rule %0d", d.rule)};
      if (d.op == OP_ROP) text = {text, $sformatf(" %02h", d.rop)};
      if (d.op != OP_FILL) begin
        text = {text, $sformatf(" %s %s", source_label(d.src1.fmt), step_label(d.hstep1, d.vstep1))};
        if (d.src2_is_dst) text = {text, " + read back"};
        else if (d.src2_en) text = {text, $sformatf(" + %s %s", source_label(d.src2.fmt), step_label(d.hstep2, d.vstep2))};
        if (d.mask_en) text = {text, $sformatf(" mask %s", source_label(d.mask.fmt))};
        text = {text, $sformatf(" mode %0d", d.mode)};
        if (d.filt != 0) text = {text, $sformatf(" poly %04b", d.filt)};
      end
      return {text, $sformatf(" onto %s", source_label(d.dst.fmt))};
    endfunction

    // Bytes of a queue on the bus (read bursts at their address, strobes at their beat)
    // in runs split by FAIR_QUIET cycles without any. The run open at the start and the
    // one open at the end are cut by the window and not counted.
    task automatic watch_steps(int q, longint unsigned stop, output longint unsigned largest,
                               output int steps);
      longint unsigned last;
      longint unsigned now;
      longint unsigned run;
      int quiet;
      bit armed;
      largest = 0;
      steps = 0;
      run = 0;
      quiet = 0;
      armed = 0;
      last = tb_scoreboard::queue_read_bytes[q] + tb_scoreboard::queue_write_bytes[q];
      while (vif.cycle < stop && tb_run::errors == 0) begin
        @(negedge vif.clk);
        now = tb_scoreboard::queue_read_bytes[q] + tb_scoreboard::queue_write_bytes[q];
        if (now != last) begin
          run += now - last;
          last = now;
          quiet = 0;
        end else if (++quiet == FAIR_QUIET) begin
          if (armed && run > 0) begin
            steps++;
            if (run > largest) largest = run;
          end
          armed = 1;
          run = 0;
        end
      end
    endtask

    // Abort a queue's jobs and let them go, since none would end within the test
    task automatic abort_backlog(int q);
      tb_host h;
      tb_job job;
      bit [31:0] status;
      bit [31:0] syn;
      bit [1:0] resp;
      int waited;
      h = host_of(q);
      if (h.queues[q].open.size() == 0) return;
      bus.write(q * QUEUE_PAGE + REG_CTRL, CTRL_ENABLE | CTRL_ABORT, 4'hF, 3'b010, resp);
      foreach (h.queues[q].open[i]) h.queues[q].open[i].stop_writes(vif.cycle);
      waited = 0;
      forever begin
        while (!vif.irq[q] && waited < 200_000) begin
          @(posedge vif.clk);
          waited++;
        end
        if (!vif.irq[q]) begin
          tb_run::fail($sformatf("queue %0d never halted after ABORT", q));
          return;
        end
        h.rd(q, REG_IRQ_STATUS, status);
        h.wr(q, REG_IRQ_STATUS, status);
        if ((status & IRQ_DONE) != 0) h.collect(q);
        if ((status & IRQ_FAULT) != 0) break;
        if (h.queues[q].open.size() == 0) return;
      end
      h.rd(q, REG_FAULT_SYN, syn);
      if (syn[7:0] != SYN_ABORT)
        tb_run::fail($sformatf("queue %0d halted with syndrome 0x%02h after ABORT", q, syn[7:0]));
      while (h.queues[q].open.size() > 0) begin
        job = h.queues[q].open.pop_front();
        if (job.prepared) void'(tb_scoreboard::check_faulted(job));
        tb_scoreboard::remove(job);
      end
    endtask

    // Four best-effort queues weighted 8:4:2:1 as in perf_fairness, each ring holding two
    // 1280x720 jobs of the kind fair_kind gives it. No floor applies to the bytes moved.
    task automatic fairness_slow(string label);
      int queues[4] = '{1, 6, 12, 14};
      int weights[4] = '{8, 4, 2, 1};
      longint unsigned start_bytes[4];
      longint unsigned end_bytes[4];
      longint unsigned moved[4];
      int jobs_done[4];
      longint unsigned total;
      longint unsigned start;
      longint unsigned window;
      longint unsigned step;
      int steps;
      real share;
      real weighted;
      bit started;
      window = 300_000;
      feed_rejected = 0;
      // The jobs are far longer than the window, so the rings are left running to be aborted
      feed_drain = 0;
      tb_mem_cfg::no_backpressure(200);
      foreach (queues[i]) setup(queues[i], 3, weights[i]);
      feeding = 1;
      foreach (queues[i]) begin
        automatic int q = queues[i];
        fork
          feed(q, FAIR_DEPTH, FEED_SLOW);
        join_none
      end

      // Window opens as in perf_fairness, 2,000 cycles after every queue has read for its first job
      do begin
        repeat (100) @(posedge vif.clk);
        started = 1;
        foreach (queues[i])
          if (fed[queues[i]].size() == 0 || (fed[queues[i]][0].first_read_cycle == 0 &&
                                             fed[queues[i]][0].bytes_written == 0))
            started = 0;
      end while (!started && tb_run::errors == 0);
      repeat (2000) @(posedge vif.clk);
      start = vif.cycle;
      tb_qos_stats::open_window(start);
      foreach (queues[i]) begin
        moved_bytes(queues[i], start_bytes[i]);
        jobs_done[i] = host_of(queues[i]).queues[queues[i]].completed;
      end
      watch_steps(queues[3], start + window, step, steps);
      foreach (queues[i]) begin
        moved_bytes(queues[i], end_bytes[i]);
        jobs_done[i] = host_of(queues[i]).queues[queues[i]].completed - jobs_done[i];
      end
      feeding = 0;
      wait fork;

      total = 0;
      foreach (queues[i]) begin
        moved[i] = end_bytes[i] - start_bytes[i];
        total += moved[i];
      end
      $display("PERF %s_window cycles %0d to %0d", label, start, start + window);
      foreach (queues[i]) begin
        bit met;
        share = 100.0 * real'(moved[i]) / real'((total != 0) ? total : 1);
        weighted = 100.0 * real'(weights[i]) / 15.0;
        met = share >= 0.95 * weighted && share <= 1.05 * weighted;
        $display("PERF %s_share_w%0d %0.2f %% target %0.2f%s", label, weights[i], share, weighted,
                 perf_verdict(met));
        $display("  queue %0d weight %0d moved %0d bytes and completed %0d jobs in the window, largest tile charge %0d B",
                 queues[i], weights[i], moved[i], jobs_done[i], tb_qos_stats::largest_tile[queues[i]]);
        if (!met)
          tb_run::fail($sformatf("weight-%0d share %0.2f %% is outside 5%% of %0.2f %%", weights[i], share,
                                 weighted));
      end
      $display("PERF %s_moved %0.1f B/clk", label, real'(total) / real'(window));
      $display("PERF %s_step_w1 %0d B, largest of %0d runs between %0d-cycle quiet stretches", label,
               step, steps, FAIR_QUIET);
      $display("PERF %s_rejected %0d jobs target 0%s", label, feed_rejected,
               perf_verdict(feed_rejected == 0));
      if (tb_run::errors > 0) return;

      foreach (queues[i]) abort_backlog(queues[i]);
    endtask

    // A FILL onto YUV444 through the custom CSC loads the matrix with LOAD_COEF, and a
    // copy after it uses that matrix without a load of its own
    task automatic test_fill_table_load();
      tb_desc list[$];
      tb_desc d;
      tb_surf_t dst;
      longint unsigned tables;
      int read_beats;
      setup(3);
      tables = table_block();
      tb_scoreboard::id0_log.delete();
      tb_scoreboard::id0_log_on = 1;

      dst = dst_surface(FMT_YUV444, 16, 4, any_swizzle());
      d = fill_job(with_rect(dst, 0, 0, 16, 4), tb_rng::word());
      d.cscd = CSC_CUSTOM;
      d.table_addr = tables;
      d.load_coef = 1;
      list.push_back(d);
      dst = dst_surface(FMT_YUV444, 16, 4, any_swizzle());
      d = copy_job(source_for(0, 16, 4, any_swizzle()), with_rect(dst, 0, 0, 16, 4));
      d.cscd = CSC_CUSTOM;
      list.push_back(d);
      run_jobs(3, list);

      // Every beat of the coefficient part of the block is read
      read_beats = 0;
      for (longint unsigned beat = tables + 64'(TBL_HCOEF); beat < tables + 64'(TBL_BYTES); beat += 32) begin
        bit seen;
        seen = 0;
        foreach (tb_scoreboard::id0_log[i])
          if (beat >= tb_scoreboard::id0_log[i].addr &&
              beat < tb_scoreboard::id0_log[i].addr + 64'(32 * tb_scoreboard::id0_log[i].beats))
            seen = 1;
        if (seen) read_beats++;
        else tb_run::fail($sformatf("table block beat at +0x%03h never read under LOAD_COEF", beat - tables));
      end
      tb_scoreboard::id0_log_on = 0;
      $display("  %0d beats of the table block read", read_beats);
    endtask

    task automatic test_perf_fairness_slow();
      fair_kind = '{default: FAIR_MIX};
      fairness_slow("fairness_slow");
    endtask

    // The weight-1 queue runs only the large-tile blend, whose charge is the largest part of
    // its share when the other queues move few bytes per clock
    task automatic test_perf_fairness_slow_tile();
      fair_kind = '{default: FAIR_MIX};
      fair_kind[14] = FAIR_LARGE_TILE;
      fairness_slow("fairness_slow_tile");
    endtask

    task automatic run_fair(string name, output bit known);
      known = 1'b1;
      case (name)
        "perf_fairness_slow": test_perf_fairness_slow();
        "perf_fairness_slow_tile": test_perf_fairness_slow_tile();
        "fill_table_load": test_fill_table_load();
        default: known = 1'b0;
      endcase
    endtask
