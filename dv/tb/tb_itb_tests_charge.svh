// Tests of the scheduler charge on clipped jobs, included in tb_tests

    localparam longint unsigned CHARGE_SHARE_START = 10_000;
    localparam longint unsigned CHARGE_SHARE_WINDOW = 300_000;
    localparam int CHARGE_SHARE_STRIDE = 5120;

    // Clip arrangements of charge_clip_exact
    localparam int CHARGE_CLIP_NONE = 0;
    localparam int CHARGE_CLIP_ONE = 1;
    localparam int CHARGE_CLIP_DISJOINT = 2;
    localparam int CHARGE_CLIP_OVERLAP = 3;
    localparam int CHARGE_CLIP_NESTED = 4;
    localparam int CHARGE_CLIP_IDENTICAL = 5;
    localparam int CHARGE_CLIP_FOUR = 6;
    localparam int CHARGE_CLIP_OUTSIDE = 7;
    localparam int CHARGE_CLIP_EMPTY = 8;
    localparam int CHARGE_CLIP_ALL_EMPTY = 9;
    localparam int CHARGE_CLIP_DISABLED = 10;
    localparam int CHARGE_CLIP_COVER = 11;
    localparam int CHARGE_ARRANGEMENTS = 12;

    // Operations of charge_clip_exact
    localparam int CHARGE_COPY = 0;
    localparam int CHARGE_FILL = 1;
    localparam int CHARGE_READ_BACK = 2;
    localparam int CHARGE_ROTATE = 3;
    localparam int CHARGE_OPS = 4;

    // Tile charges, surface reads and destination bytes per queue
    longint unsigned charge_totals[QUEUES][3];

    // Two best-effort queues of weight 4, each ring kept holding two 1280x720 ARGB8888
    // copies, one queue's copies clipped to a 160-pixel column at either edge
    task automatic test_charge_clip_share();
      int queues[2] = '{1, 6};
      int clipped;
      longint unsigned start_bytes[2];
      longint unsigned end_bytes[2];
      longint unsigned moved[2];
      longint unsigned total;
      longint unsigned start;
      tb_surf_t src;
      tb_surf_t dst;
      tb_desc d;
      real share[2];
      bit met[2];
      string kind[2];
      string note[2];

      // Seed 2 clips the other queue, so both round-robin orders are tried
      clipped = (tb_run::seed % 2 == 1) ? 0 : 1;
      tb_mem_cfg::no_backpressure(200);
      foreach (queues[i]) begin
        setup(queues[i], 2, 4);
        for (int k = 0; k < 2; k++) begin
          src = make_surf(alloc_at(64'(CHARGE_SHARE_STRIDE) * 720, 0), FMT_ARGB8888, 1280, 720,
                          CHARGE_SHARE_STRIDE);
          dst = make_surf(alloc_at(64'(CHARGE_SHARE_STRIDE) * 720, 0), FMT_ARGB8888, 1280, 720,
                          CHARGE_SHARE_STRIDE);
          d = copy_job(src, dst);
          if (i == clipped) begin
            d.set_clip(0, 0, 0, 160, 720);
            d.set_clip(1, 1120, 0, 1280, 720);
          end
          fixed_jobs[queues[i]].push_back(d);
        end
      end
      feeding = 1;
      feed_drain = 0;
      foreach (queues[i]) begin
        automatic int q = queues[i];
        fork
          feed(q, 2, FEED_FIXED);
        join_none
      end

      // Window
      while (vif.cycle < CHARGE_SHARE_START && tb_run::errors == 0) @(posedge vif.clk);
      foreach (queues[i])
        if (fed[queues[i]].size() == 0 || fed[queues[i]][0].first_read_cycle == 0)
          tb_run::fail($sformatf("queue %0d has not read a surface by cycle %0d", queues[i], vif.cycle));
      start = vif.cycle;
      foreach (queues[i]) moved_bytes(queues[i], start_bytes[i]);
      while (vif.cycle < start + CHARGE_SHARE_WINDOW && tb_run::errors == 0) @(posedge vif.clk);
      foreach (queues[i]) moved_bytes(queues[i], end_bytes[i]);
      feeding = 0;
      wait fork;
      foreach (queues[i]) charge_abort(queues[i]);

      total = 0;
      foreach (queues[i]) begin
        moved[i] = end_bytes[i] - start_bytes[i];
        total += moved[i];
      end
      foreach (queues[i]) begin
        kind[i] = (i == clipped) ? string'("clipped") : string'("full");
        note[i] = (i == clipped) ? string'(" (clipped)") : string'("");
        share[i] = 100.0 * real'(moved[i]) / real'((total != 0) ? total : 1);
        met[i] = share[i] >= 47.5 && share[i] <= 52.5;
        $display("PERF charge_clip_share_%s %0.2f %% target 50.00%s", kind[i],
                 share[i], perf_verdict(met[i]));
        $display("  queue %0d%s moved %0d bytes in the window", queues[i], note[i], moved[i]);
      end
      $display("PERF charge_clip_share_moved %0.1f B/clk", real'(total) / real'(CHARGE_SHARE_WINDOW));
      foreach (queues[i])
        if (!met[i])
          tb_run::fail($sformatf("test charge_clip_share seed %0d: queue %0d%s moved %0.2f %% of the bytes, expected 47.50 to 52.50 %%",
                                 tb_run::seed, queues[i], note[i], share[i]));
    endtask

    // ABORT ends a fed queue, because draining its 1280x720 jobs would take longer than the window
    task automatic charge_abort(int q);
      tb_host h;
      int syn;
      longint unsigned addr;
      int index;
      h = host_of(q);
      tb_scoreboard::fault_allowed[q] = 1;
      h.wr(q, REG_CTRL, CTRL_ENABLE | CTRL_ABORT);
      foreach (h.queues[q].open[i]) if (!h.queues[q].open[i].record_seen) h.queues[q].open[i].stop_writes(vif.cycle);
      h.wait_fault(q, syn, addr, index);
      if (syn >= 0 && syn != SYN_ABORT)
        tb_run::fail($sformatf("queue %0d halted with syndrome 0x%02h after ABORT", q, syn));
      while (h.queues[q].open.size() > 0) tb_scoreboard::remove(h.queues[q].open.pop_front());
    endtask

    function string charge_clip_label(int arrangement);
      case (arrangement)
        CHARGE_CLIP_NONE: return "no clip";
        CHARGE_CLIP_ONE: return "one rect";
        CHARGE_CLIP_DISJOINT: return "two disjoint rects";
        CHARGE_CLIP_OVERLAP: return "overlapping rects";
        CHARGE_CLIP_NESTED: return "nested rects and a corner rect";
        CHARGE_CLIP_IDENTICAL: return "identical rects";
        CHARGE_CLIP_FOUR: return "four corner rects";
        CHARGE_CLIP_OUTSIDE: return "rects past the window and surface";
        CHARGE_CLIP_EMPTY: return "empty rects beside one rect";
        CHARGE_CLIP_ALL_EMPTY: return "empty rects only";
        CHARGE_CLIP_DISABLED: return "rects partly disabled";
        CHARGE_CLIP_COVER: return "two rects covering the window";
        default: return "slice-wide rects";
      endcase
    endfunction

    function string charge_op_label(int op);
      case (op)
        CHARGE_COPY: return "copy";
        CHARGE_FILL: return "fill";
        CHARGE_READ_BACK: return "SRC_OVER with read back";
        default: return "rotated copy";
      endcase
    endfunction

    // A coordinate on the grid of step pixels, never below 0
    function int charge_grid(int value, int step);
      if (value < 0) return 0;
      return value - value % step;
    endfunction

    function int charge_pick(int lo, int hi, int step);
      return charge_grid(int'(tb_rng::range((lo < 0) ? 0 : lo, (hi < 0) ? 0 : hi)), step);
    endfunction

    // A clip rect on the even grid that subsampled destinations need
    function void charge_rect(tb_desc d, int k, int x0, int y0, int x1, int y1, int gx, int gy);
      d.set_clip(k, charge_grid(x0, gx), charge_grid(y0, gy), charge_grid(x1, gx), charge_grid(y1, gy));
    endfunction

    // Clip rects of one arrangement around the window (x, y, w, h)
    function void charge_clips(tb_desc d, int arrangement, int gx, int gy);
      int x;
      int y;
      int w;
      int h;
      int x1;
      int y1;
      int xm;
      int ym;
      x = d.dst.x;
      y = d.dst.y;
      w = d.dst.w;
      h = d.dst.h;
      x1 = x + w;
      y1 = y + h;
      xm = x + w / 2;
      ym = y + h / 2;
      case (arrangement)
        CHARGE_CLIP_ONE:
        charge_rect(d, int'(tb_rng::range(0, 3)), x + charge_pick(1, w / 3, gx), y + charge_pick(1, h / 3, gy),
                    x1 - charge_pick(1, w / 3, gx), y1 - charge_pick(0, h / 3, gy), gx, gy);
        CHARGE_CLIP_DISJOINT: begin
          charge_rect(d, 0, x, y, x + w / 4, ym, gx, gy);
          charge_rect(d, 2, x1 - w / 4, ym, x1, y1, gx, gy);
        end
        CHARGE_CLIP_OVERLAP: begin
          charge_rect(d, 1, x + w / 8, y, xm + w / 8, ym + h / 8, gx, gy);
          charge_rect(d, 3, xm - w / 8, ym - h / 8, x1 - w / 8, y1, gx, gy);
        end
        CHARGE_CLIP_NESTED: begin
          charge_rect(d, 0, x + w / 3, y + h / 3, x1, y1, gx, gy);
          charge_rect(d, 1, xm, ym, xm + w / 8 + gx, ym + h / 8 + gy, gx, gy);
          charge_rect(d, 2, x, y, x + w / 8 + gx, y + h / 8 + gy, gx, gy);
        end
        CHARGE_CLIP_IDENTICAL: begin
          charge_rect(d, 1, x + w / 5, y + h / 4, x1 - w / 5, y1 - h / 4, gx, gy);
          d.set_clip(2, d.clip_x0[1], d.clip_y0[1], d.clip_x1[1], d.clip_y1[1]);
        end
        CHARGE_CLIP_FOUR: begin
          charge_rect(d, 0, x, y, x + w / 4, y + h / 4, gx, gy);
          charge_rect(d, 1, x1 - w / 4, y, x1, y + h / 4, gx, gy);
          charge_rect(d, 2, x, y1 - h / 4, x + w / 4, y1, gx, gy);
          charge_rect(d, 3, x1 - w / 3, y1 - h / 3, x1, y1, gx, gy);
        end
        CHARGE_CLIP_OUTSIDE: begin
          charge_rect(d, 0, x - 2 * gx, y - 4 * gy, x + w / 3, y + h / 3, gx, gy);
          charge_rect(d, 3, xm, ym, d.dst.width + 40, d.dst.height + 30, gx, gy);
          charge_rect(d, 1, x1 + 2 * gx, y, d.dst.width + 100, y1, gx, gy);
        end
        CHARGE_CLIP_EMPTY: begin
          charge_rect(d, 0, xm, y, xm, y1, gx, gy);
          charge_rect(d, 1, x, ym + gy, x1, ym, gx, gy);
          charge_rect(d, 2, x1, y1, x, y, gx, gy);
          charge_rect(d, 3, x + w / 4, y + h / 4, xm, ym + gy, gx, gy);
        end
        CHARGE_CLIP_ALL_EMPTY: begin
          charge_rect(d, 1, xm, y, xm, y1, gx, gy);
          charge_rect(d, 2, x, ym + gy, x1, ym, gx, gy);
        end
        CHARGE_CLIP_DISABLED: begin
          charge_rect(d, 0, x, y, x1, y1, gx, gy);
          charge_rect(d, 1, x + w / 6, y + h / 6, x + w / 3, y1, gx, gy);
          charge_rect(d, 2, 0, 0, d.dst.width, d.dst.height, gx, gy);
          charge_rect(d, 3, xm, y, x1 - w / 6, ym, gx, gy);
          d.clip_en = 4'b1010;
        end
        CHARGE_CLIP_COVER: begin
          charge_rect(d, 0, x, y, xm, y1, gx, gy);
          d.set_clip(1, d.clip_x1[0], y, x1, y1);
        end
        default: ;
      endcase
    endfunction

    // Destination bytes the window and clip leave to write, by the rule of the interface
    // specification: bytes per pixel, and for YUV420_2P a chroma pair per written 2x2 quad
    function longint unsigned charge_dst_bytes(tb_desc d);
      longint unsigned bytes;
      int per_pixel;
      per_pixel = (d.dst.fmt == FMT_YUV422) ? 2 : bytes_per_pixel(d.dst.fmt);
      bytes = 0;
      for (int y = d.dst.y; y < d.dst.y + d.dst.h; y++)
        for (int x = d.dst.x; x < d.dst.x + d.dst.w; x++)
          if (tb_ref::in_window(d, x, y)) begin
            bytes += 64'(per_pixel);
            if (d.dst.fmt == FMT_YUV420_2P && x % 2 == 0 && y % 2 == 0) bytes += 2;
          end
      return bytes;
    endfunction

    // One job of charge_clip_exact onto a w x h window of a destination of format fmt
    function tb_desc charge_job(int fmt, int arrangement, int op, int w, int h);
      tb_desc d;
      tb_surf_t dst;
      int gx;
      int gy;
      int mode;
      int modes[4];
      modes = '{1, 3, 6, 7};
      gx = (fmt == FMT_YUV422 || fmt == FMT_YUV420_2P) ? 2 : 1;
      gy = (fmt == FMT_YUV420_2P) ? 2 : 1;
      w = charge_grid(w, gx);
      h = charge_grid(h, gy);
      dst = dst_surface(fmt, w + charge_pick(0, 12, gx), h + charge_pick(0, 6, gy),
                        (fmt == FMT_YUV422 || fmt == FMT_ARGB8888) ? any_swizzle() : SWZ_ARGB);
      dst = with_rect(dst, charge_pick(0, dst.width - w, gx), charge_pick(0, dst.height - h, gy), w, h);
      case (op)
        CHARGE_FILL: d = fill_job(dst, tb_rng::word());
        CHARGE_READ_BACK: begin
          d = copy_job(source_for(0, w, h, any_swizzle()), dst);
          d.rule = PD_SRC_OVER;
          d.src1.premul = tb_rng::chance(50);
          d.src2_en = 1;
          d.src2_is_dst = 1;
          d.galpha = 8'(tb_rng::range(60, 255));
        end
        CHARGE_ROTATE: begin
          mode = modes[tb_rng::range(0, 3)];
          d = copy_job(source_for(mode, w, h, any_swizzle()), dst, mode);
        end
        default: d = copy_job(source_for(0, w, h, any_swizzle()), dst);
      endcase
      if (fmt == FMT_YUV422 || fmt == FMT_YUV420_2P) begin
        d.cscd = 4'(tb_rng::range(0, 6));
        d.csc2 = d.cscd;
      end
      charge_clips(d, arrangement, gx, gy);
      return d;
    endfunction

    // Wide jobs whose clip rects sit in the first, a middle and the last 512-pixel slice
    function tb_desc charge_slice_job(int fmt, int op);
      tb_desc d;
      int gy;
      gy = (fmt == FMT_YUV420_2P) ? 2 : 1;
      d = charge_job(fmt, CHARGE_CLIP_NONE, op, 1100 + int'(tb_rng::range(0, 100)), 6 + int'(tb_rng::range(0, 6)));
      charge_rect(d, 0, d.dst.x, d.dst.y, d.dst.x + 40, d.dst.y + d.dst.h, 2, gy);
      charge_rect(d, 1, d.dst.x + 500, d.dst.y + gy, d.dst.x + 530, d.dst.y + d.dst.h, 2, gy);
      charge_rect(d, 2, d.dst.x + d.dst.w - 60, d.dst.y, d.dst.x + d.dst.w, d.dst.y + 2 * gy, 2, gy);
      return d;
    endfunction

    // Run one job alone on its queue and compare its tile charges with the bytes it moved
    task automatic charge_check(int q, tb_desc d, string label);
      tb_host h;
      tb_job job;
      longint unsigned charged_before;
      longint unsigned charge;
      longint unsigned reads;
      longint unsigned written;
      string clips;
      string verdict;
      h = host_of(q);
      charged_before = tb_qos_stats::tile_charged[q];
      job = h.submit(q, d);
      h.doorbell(q);
      h.wait_idle(q);
      if (tb_run::errors >= tb_run::max_errors) return;
      charge = tb_qos_stats::tile_charged[q] - charged_before;

      // Surface streams only, since ARID 0 carries the descriptor and table reads
      reads = 0;
      for (int id = 1; id < READ_STREAMS; id++) reads += job.stream_read_bytes[id];
      written = charge_dst_bytes(d);
      charge_totals[q][0] += charge;
      charge_totals[q][1] += reads;
      charge_totals[q][2] += written;
      verdict = (charge == reads + written) ? string'("") : string'(" MISMATCH");
      $display("  %s %s on %s, %s: charge %0d, reads %0d + written %0d = %0d%s", job.name(), label,
               format_label(d.dst.fmt), d.describe(), charge, reads, written, reads + written, verdict);
      if (charge != reads + written) begin
        clips = "";
        for (int k = 0; k < 4; k++)
          if (d.clip_en[k])
            clips = {clips, $sformatf(" %0d:(%0d,%0d)-(%0d,%0d)", k, d.clip_x0[k], d.clip_y0[k], d.clip_x1[k],
                                      d.clip_y1[k])};
        tb_run::fail($sformatf("test charge_clip_exact seed %0d %s, %s on %s, clip_en %04b%s: tile charge %0d, expected %0d (surface reads %0d, destination bytes %0d)",
                               tb_run::seed, job.name(), label, format_label(d.dst.fmt), d.clip_en, clips,
                               charge, reads + written, reads, written));
      end
    endtask

    task automatic test_charge_clip_exact();
      int queues[4] = '{2, 7, 11, 15};
      int formats[6];
      tb_desc lists[4][$];
      string labels[4][$];
      int n;
      int op;
      formats = '{FMT_ARGB8888, FMT_RGB888, FMT_RGB565, FMT_A8, FMT_YUV422, FMT_YUV420_2P};
      charge_totals = '{default: '{default: 0}};
      foreach (queues[i]) setup(queues[i], 2, int'(tb_rng::range(1, 8)));

      // Every arrangement on every format, the operation turning with both
      n = 0;
      foreach (formats[f])
        for (int a = 0; a < CHARGE_ARRANGEMENTS; a++) begin
          op = (f + a) % CHARGE_OPS;
          lists[n % 4].push_back(charge_job(formats[f], a, op, int'(tb_rng::range(24, 150)),
                                            int'(tb_rng::range(8, 60))));
          labels[n % 4].push_back({charge_op_label(op), ", ", charge_clip_label(a)});
          n++;
        end
      foreach (formats[f]) begin
        op = (f % 2 == 0) ? CHARGE_COPY : CHARGE_FILL;
        lists[n % 4].push_back(charge_slice_job(formats[f], op));
        labels[n % 4].push_back({charge_op_label(op), ", ", charge_clip_label(CHARGE_ARRANGEMENTS)});
        n++;
      end

      foreach (queues[i]) begin
        automatic int k = i;
        fork
          while (lists[k].size() > 0 && tb_run::errors < tb_run::max_errors)
            charge_check(queues[k], lists[k].pop_front(), labels[k].pop_front());
        join_none
      end
      wait fork;

      foreach (queues[i]) begin
        automatic longint unsigned charged = charge_totals[queues[i]][0];
        automatic longint unsigned moved = charge_totals[queues[i]][1] + charge_totals[queues[i]][2];
        $display("  queue %0d: tile charges %0d B, surface reads %0d B, destination bytes %0d B%s", queues[i],
                 charged, charge_totals[queues[i]][1], charge_totals[queues[i]][2],
                 (charged == moved) ? string'("") : string'(" MISMATCH"));
      end
    endtask

    task automatic run_charge(string name, output bit known);
      known = 1'b1;
      case (name)
        "charge_clip_share": test_charge_clip_share();
        "charge_clip_exact": test_charge_clip_exact();
        default: known = 1'b0;
      endcase
    endtask
