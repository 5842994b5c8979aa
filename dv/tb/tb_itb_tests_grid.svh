// Tests of write continuity across the slice column grid, included in tb_tests

    localparam int GRID_LATENCY = 200;
    localparam int GRID_LINE_BYTES = 128;
    localparam int GRID_OFFSET_STEP = 4;
    localparam int GRID_ROWS = 16;
    localparam int GRID_WIDTHS = 7;

    typedef struct {
      longint unsigned first;
      longint unsigned last;
      longint unsigned bytes;
      longint unsigned gap;
      longint unsigned gap_end;
    } beat_span_t;

    bit              beat_watching;
    tb_job           beat_jobs       [$];
    beat_span_t      beat_spans[int];
    longint unsigned beat_cycles     [$];
    int              beat_queues     [$];

    function void clear_beats();
      beat_jobs.delete();
      beat_spans.delete();
      beat_cycles.delete();
      beat_queues.delete();
    endfunction

    // Data beats of the watched jobs. We sample on the falling edge, after the
    // scoreboard has taken the beat of the rising edge, and take its cycle from there.
    task automatic watch_data_beats();
      beat_span_t span;
      longint unsigned cycle;
      while (beat_watching) begin
        @(negedge vif.clk);
        foreach (beat_jobs[i]) begin
          if (!beat_spans.exists(beat_jobs[i].serial)) beat_spans[beat_jobs[i].serial] = '{default: 0};
          span = beat_spans[beat_jobs[i].serial];
          if (beat_jobs[i].bytes_written == span.bytes) continue;
          cycle = tb_scoreboard::w_last_cycle;
          if (span.last != 0 && cycle - span.last > span.gap) begin
            span.gap = cycle - span.last;
            span.gap_end = cycle;
          end
          if (span.first == 0) span.first = cycle;
          span.last = cycle;
          span.bytes = beat_jobs[i].bytes_written;
          beat_spans[beat_jobs[i].serial] = span;
          beat_cycles.push_back(cycle);
          beat_queues.push_back(beat_jobs[i].queue);
        end
      end
    endtask

    // Some watched job of queue q had read before cycle lo and still wrote data after hi
    function bit has_work(int q, longint unsigned lo, longint unsigned hi);
      foreach (beat_jobs[i]) begin
        if (beat_jobs[i].queue != q || beat_jobs[i].first_read_cycle == 0) continue;
        if (beat_jobs[i].first_read_cycle > lo || !beat_spans.exists(beat_jobs[i].serial)) continue;
        if (beat_spans[beat_jobs[i].serial].last >= hi) return 1;
      end
      return 0;
    endfunction

    function string format_label(int fmt);
      case (fmt)
        FMT_ARGB8888: return "ARGB8888";
        FMT_RGB888: return "RGB888";
        FMT_RGB565: return "RGB565";
        FMT_ARGB1555: return "ARGB1555";
        FMT_ARGB4444: return "ARGB4444";
        FMT_A8: return "A8";
        FMT_MONO8: return "MONO8";
        FMT_YUV444: return "YUV444";
        FMT_YUV422: return "YUV422";
        FMT_YUV420_2P: return "YUV420_2P";
        default: return $sformatf("format %0d", fmt);
      endcase
    endfunction

    // A surface whose base lies offset bytes into a 128-byte line, with random content
    function tb_surf_t line_surface(int fmt, int width, int height, int stride, int offset);
      tb_surf_t s;
      longint unsigned bytes;
      int chroma_rows;
      bytes = 64'(stride) * 64'(height);
      s = make_surf(alloc(bytes + 64'(GRID_LINE_BYTES)) + 64'(offset), fmt, width, height, stride);
      tb_memory::randomize_region(s.base & ~64'h3, bytes + 4);
      if (fmt == FMT_YUV420_2P) begin
        s.stride1 = stride;
        chroma_rows = (height + 1) / 2;
        bytes = 64'(stride) * 64'(chroma_rows);
        s.base1 = alloc(bytes + 64'(GRID_LINE_BYTES)) + 64'(offset);
        tb_memory::randomize_region(s.base1 & ~64'h3, bytes + 4);
      end
      return s;
    endfunction

    function int line_stride(int fmt, int width);
      longint unsigned lines;
      lines = (row_bytes(fmt, width) + 64'(2 * GRID_LINE_BYTES - 1)) / 64'(GRID_LINE_BYTES);
      return int'(lines) * GRID_LINE_BYTES;
    endfunction

    // Two queues of copies onto destinations off a 128-byte line. Seed 1 places every
    // destination 20 bytes into its line and every source on a line. Later seeds draw
    // a 4-byte offset for each queue's destinations and sources.
    task automatic test_queue_switch_unaligned();
      tb_desc d;
      tb_surf_t src;
      tb_surf_t dst;
      int dst_offset[2];
      int src_offset[2];
      longint unsigned lo;
      longint unsigned hi;
      longint unsigned gap;
      longint unsigned worst;
      longint unsigned worst_end;
      longint unsigned worst_switch;
      int counted;
      int switches;
      beat_span_t span;
      string verdict;
      tb_mem_cfg::no_backpressure(GRID_LATENCY);
      setup(0);
      setup(1);
      clear_beats();

      // Four copies per queue
      for (int q = 0; q < 2; q++) begin
        dst_offset[q] = (tb_run::seed == 1) ? 20 : GRID_OFFSET_STEP * int'(tb_rng::range(1, 31));
        src_offset[q] = (tb_run::seed == 1) ? 0 : GRID_OFFSET_STEP * int'(tb_rng::range(0, 31));
        $display("NOTE queue %0d: destinations %0d bytes and sources %0d bytes into a 128-byte line", q, dst_offset[q],
                 src_offset[q]);
        repeat (4) begin
          src = line_surface(FMT_ARGB8888, 512, 24, 2048, src_offset[q]);
          dst = line_surface(FMT_ARGB8888, 512, 24, 2048, dst_offset[q]);
          d = copy_job(src, dst);
          d.fence_waive = 1;
          beat_jobs.push_back(host_of(q).submit(q, d));
        end
      end

      // Both rings rung together
      beat_watching = 1;
      fork
        watch_data_beats();
        begin
          host_of(0).doorbell(0);
          host_of(1).doorbell(1);
          fork
            host_of(0).wait_idle(0);
            host_of(1).wait_idle(1);
          join
          beat_watching = 0;
        end
      join

      // Gaps while both queues have work
      worst = 0;
      worst_end = 0;
      worst_switch = 0;
      counted = 0;
      switches = 0;
      for (int i = 1; i < beat_cycles.size(); i++) begin
        lo = beat_cycles[i-1];
        hi = beat_cycles[i];
        if (!has_work(0, lo, hi) || !has_work(1, lo, hi)) continue;
        gap = hi - lo;
        counted++;
        if (gap > worst) begin
          worst = gap;
          worst_end = hi;
        end
        if (beat_queues[i] != beat_queues[i-1]) begin
          switches++;
          if (gap > worst_switch) worst_switch = gap;
        end
      end

      // Job spans
      foreach (beat_jobs[i]) begin
        span = beat_spans[beat_jobs[i].serial];
        $display("NOTE %s: first read %0d, data beats %0d to %0d, longest gap %0d cycles ending at %0d",
                 beat_jobs[i].name(), beat_jobs[i].first_read_cycle, span.first, span.last, span.gap, span.gap_end);
      end
      verdict = perf_verdict(worst < 64'(GRID_LATENCY));
      $display("PERF queue_switch_unaligned_write_gap %0d cycles worst of %0d gaps, %0d of %0d at a queue change%s",
               worst, counted, worst_switch, switches, verdict);
      if (switches == 0) tb_run::fail("the two queues never alternated on the write port inside their jobs");
      if (worst >= 64'(GRID_LATENCY))
        tb_run::fail($sformatf("no data beat for %0d cycles up to cycle %0d on two busy queues", worst, worst_end));
      clear_beats();
    endtask

    // One job alone on its queue, with its longest gap between data beats and its time
    // from the doorbell to the completion record
    task automatic run_watched(int q, tb_desc d, output beat_span_t span, output longint unsigned duration);
      tb_job job;
      longint unsigned start;
      clear_beats();
      job = host_of(q).submit(q, d);
      beat_jobs.push_back(job);
      beat_watching = 1;
      start = vif.cycle;
      fork
        watch_data_beats();
        begin
          host_of(q).doorbell(q);
          host_of(q).wait_idle(q);
          beat_watching = 0;
        end
      join
      span = beat_spans.exists(job.serial) ? beat_spans[job.serial] : '{default: 0};
      duration = job.record_cycle - start;
      clear_beats();

      // Checked jobs hold their expected bytes, which a sweep of hundreds would pile up
      tb_scoreboard::history.delete();
    endtask

    // Figures of a sweep, per width and over the whole sweep
    int              align_failures;
    string           align_first_failure;
    bit              width_failed[int];
    longint unsigned width_worst;
    string           width_worst_job;
    longint unsigned width_shortest;
    longint unsigned width_longest;
    longint unsigned sweep_worst;
    string           sweep_worst_job;
    longint unsigned sweep_total;
    int              sweep_jobs;

    function void start_sweep();
      sweep_worst = 0;
      sweep_worst_job = "";
      sweep_total = 0;
      sweep_jobs = 0;
    endfunction

    function void start_width();
      width_failed.delete();
      width_worst = 0;
      width_worst_job = "";
      width_shortest = '1;
      width_longest = 0;
    endfunction

    // Failing offsets of one width as ranges
    function string failed_offsets();
      string text;
      int first;
      int last;
      text  = "";
      first = -1;
      last  = -1;
      foreach (width_failed[offset]) begin
        if (!width_failed[offset]) continue;
        if (first >= 0 && offset == last + GRID_OFFSET_STEP) begin
          last = offset;
          continue;
        end
        if (first >= 0) text = {text, (first == last) ? $sformatf("%0d ", first) : $sformatf("%0d-%0d ", first, last)};
        first = offset;
        last  = offset;
      end
      if (first >= 0) text = {text, (first == last) ? $sformatf("%0d", first) : $sformatf("%0d-%0d", first, last)};
      return (text == "") ? "none" : text;
    endfunction

    function void judge_span(string what, int offset, beat_span_t span, longint unsigned duration);
      string failure;
      width_failed[offset] = span.gap >= 64'(GRID_LATENCY) || span.first == 0;
      if (span.gap > width_worst || width_worst_job == "") begin
        width_worst = span.gap;
        width_worst_job = what;
      end
      if (duration < width_shortest) width_shortest = duration;
      if (duration > width_longest) width_longest = duration;
      sweep_total += duration;
      sweep_jobs++;
      if (!width_failed[offset]) return;
      align_failures++;
      if (span.first == 0) failure = $sformatf("%s wrote no data", what);
      else
        failure = $sformatf("%s, %0d cycles up to cycle %0d, job %0d cycles", what, span.gap, span.gap_end, duration);
      $display("NOTE column_align gap, %s", failure);
      if (align_first_failure == "") align_first_failure = failure;
    endfunction

    function void finish_width(string label);
      $display("NOTE column_align %s: longest gap %0d cycles (%s), job %0d to %0d cycles, offsets failing: %s", label,
               width_worst, width_worst_job, width_shortest, width_longest, failed_offsets());
      if (width_worst > sweep_worst || sweep_worst_job == "") begin
        sweep_worst = width_worst;
        sweep_worst_job = width_worst_job;
      end
    endfunction

    function void report_sweep(string label);
      longint unsigned mean;
      string verdict;
      mean = sweep_total / 64'(sweep_jobs);
      verdict = perf_verdict(sweep_worst < 64'(GRID_LATENCY));
      $display("PERF column_align_%s_gap %0d cycles worst (%s), mean job %0d cycles over %0d, target below %0d%s",
               label, sweep_worst, sweep_worst_job, mean, sweep_jobs, GRID_LATENCY, verdict);
    endfunction

    function tb_desc align_job(int fmt, int width, int offset);
      tb_desc   d;
      tb_surf_t dst;
      dst = line_surface(fmt, width, GRID_ROWS, line_stride(fmt, width), offset);
      d   = copy_job(source_for(0, width, GRID_ROWS), dst);
      if (fmt == FMT_YUV422 || fmt == FMT_YUV420_2P) d.cscd = 4'(CSC_BT601_LIMIT);
      return d;
    endfunction

    // Lone copies onto one destination format at every 4-byte offset in a line. Each
    // offset takes two of the widths in turn, so every width meets offsets across the
    // whole line.
    task automatic align_sweep(int fmt);
      int widths[GRID_WIDTHS];
      string what;
      beat_span_t span;
      longint unsigned duration;
      int offset;
      widths = '{512, 513, 1024, 1030, 500, 520, 1100};
      if (fmt == FMT_YUV422 || fmt == FMT_YUV420_2P) widths[1] = 514;
      start_sweep();
      foreach (widths[w]) begin
        start_width();
        for (int step = 0; step < GRID_LINE_BYTES / GRID_OFFSET_STEP; step++) begin
          if (step % GRID_WIDTHS != w && (step + 3) % GRID_WIDTHS != w) continue;
          offset = step * GRID_OFFSET_STEP;
          run_watched(0, align_job(fmt, widths[w], offset), span, duration);
          if (tb_run::errors > 0) return;
          what = $sformatf("%s %0dx%0d at %0d bytes", format_label(fmt), widths[w], GRID_ROWS, offset);
          judge_span(what, offset, span, duration);
        end
        finish_width($sformatf("%s width %0d", format_label(fmt), widths[w]));
      end
      report_sweep(format_label(fmt));
    endtask

    // Same-surface ARGB8888 copies shifted right by dx pixels and down by dy rows.
    // They are translations, which run right to left, so the grid is anchored at the
    // window's last pixel and the short column can fall at the window's left end.
    task automatic reverse_sweep(int dx, int dy);
      int widths[4];
      tb_surf_t s;
      tb_desc d;
      string what;
      beat_span_t span;
      longint unsigned duration;
      int top;
      int width;
      int offset;
      widths = '{512, 1024, 520, 1030};
      top = (dy < 0) ? -dy : 0;
      start_sweep();
      foreach (widths[w]) begin
        start_width();
        width = widths[w] + dx + 2;
        for (int step = 0; step < GRID_LINE_BYTES / GRID_OFFSET_STEP; step++) begin
          if (step % 4 != w) continue;
          offset = step * GRID_OFFSET_STEP;
          s = line_surface(FMT_ARGB8888, width, GRID_ROWS + ((dy < 0) ? -dy : dy), line_stride(FMT_ARGB8888, width),
                           offset);
          d = copy_job(with_rect(s, 0, top, widths[w], GRID_ROWS), with_rect(s, dx, top + dy, widths[w], GRID_ROWS));
          run_watched(0, d, span, duration);
          if (tb_run::errors > 0) return;
          what = $sformatf("ARGB8888 %0dx%0d by (%0d,%0d) at %0d bytes", widths[w], GRID_ROWS, dx, dy, offset);
          judge_span(what, offset, span, duration);
        end
        finish_width($sformatf("right to left by (%0d,%0d) width %0d", dx, dy, widths[w]));
      end
      report_sweep("right_to_left");
    endtask

    // Destination formats and right-to-left shifts by seed, to keep every run short
    task automatic test_column_align();
      int formats[$];
      tb_mem_cfg::no_backpressure(GRID_LATENCY);
      setup(0);
      align_failures = 0;
      align_first_failure = "";
      case (tb_run::seed)
        1: formats = '{FMT_ARGB8888, FMT_RGB888};
        2: formats = '{FMT_RGB565, FMT_A8};
        default: formats = '{FMT_YUV422, FMT_YUV420_2P};
      endcase
      foreach (formats[f]) begin
        align_sweep(formats[f]);
        if (tb_run::errors > 0) return;
      end
      case (tb_run::seed)
        1: reverse_sweep(3, 0);
        2: reverse_sweep(5, 8);
        default: reverse_sweep(2, -8);
      endcase
      if (align_failures > 0)
        tb_run::fail($sformatf("%0d jobs paused a read latency, first %s", align_failures, align_first_failure));
    endtask

    task automatic run_grid(string name, output bit known);
      known = 1'b1;
      case (name)
        "queue_switch_unaligned": test_queue_switch_unaligned();
        "column_align": test_column_align();
        default: known = 1'b0;
      endcase
    endtask
