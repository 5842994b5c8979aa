// Top-level tests of wrapped and overlapped YUV surfaces, narrow repeat rates, YUV read back,
// tables after a failed load, A1 sources, zero-area windows and waived fences, included in tb_tests

    // REPEAT of YUV sources

    // A YUV422 or YUV420_2P source rect of sw x sh at (rx, ry) repeated across a wide
    // destination. Kind 1 and 2 scale by area 2:1 and 1:2, kind 3 filters by polyphase at
    // 2:1 or 1:2, and kind 4 scales 2:1 across and 1:2 down.
    function tb_desc repeat_yuv_job(int fmt, int mode, int sw, int sh, int rx, int ry, int kind);
      tb_desc d;
      tb_surf_t src;
      tb_surf_t dst;
      int dst_w;
      int dst_h;
      src = src_surface(fmt, rx + sw + int'(tb_rng::range(0, 3)), ry + sh + int'(tb_rng::range(0, 2)),
                        src_swizzle(fmt));
      src = with_rect(src, rx, ry, sw, sh);
      dst_w = int'(tb_rng::range(64, 260));
      dst_h = int'(tb_rng::range(5, 40));
      dst = surface(dst_w + 6, dst_h + 3, any_swizzle());
      dst = with_rect(dst, int'(tb_rng::range(0, 6)), int'(tb_rng::range(0, 3)), dst_w, dst_h);
      dst.premul = tb_rng::chance(70);
      d = copy_job(src, dst, mode);
      d.repeat_en = 1;
      d.csc1 = 4'(tb_rng::range(0, 6));
      case (kind)
        1: begin
          d.hstep1 = 32'h0200_0000;
          d.vstep1 = 32'h0200_0000;
        end
        2: begin
          d.hstep1 = 32'h0080_0000;
          d.vstep1 = 32'h0080_0000;
        end
        3: begin
          d.hstep1 = tb_rng::chance(50) ? 32'h0200_0000 : 32'h0080_0000;
          d.vstep1 = tb_rng::chance(50) ? 32'h0200_0000 : 32'h0080_0000;
          d.filt = 4'b0011;
          load_tables(d, 0, 1);
        end
        4: begin
          d.hstep1 = 32'h0200_0000;
          d.vstep1 = 32'h0080_0000;
        end
        default: ;
      endcase
      d.fix_inverses();
      return d;
    endfunction

    // Widths and heights 1, 2, 3 and 9 at odd and even rect x and y, every mode. Each
    // width and height pair comes twice per format.
    task automatic test_repeat_yuv_small();
      tb_desc list[$];
      int sizes[4];
      int formats[2];
      int sw;
      int sh;
      int rx;
      int ry;
      sizes = '{1, 2, 3, 9};
      formats = '{FMT_YUV422, FMT_YUV420_2P};
      setup(13);
      foreach (formats[f]) begin
        for (int mode = 0; mode < 8; mode++) begin
          for (int i = 0; i < 4; i++) begin
            sw = sizes[i];
            sh = sizes[(i + mode) % 4];
            rx = (mode + i) % 2 + 2 * int'(tb_rng::range(0, 2));
            ry = (mode / 2 + i + f) % 2 + 2 * int'(tb_rng::range(0, 1));
            list.push_back(repeat_yuv_job(formats[f], mode, sw, sh, rx, ry, (mode + i + f) % 5));
          end
        end
      end

      // Two that cross the 512-pixel slice edge
      list.push_back(repeat_yuv_job(FMT_YUV420_2P, 0, 3, 3, 1, 1, 0));
      list[list.size()-1].dst = with_rect(surface(620, 8), 3, 1, 600, 6);
      list.push_back(repeat_yuv_job(FMT_YUV422, 0, 9, 2, 3, 0, 0));
      list[list.size()-1].dst = with_rect(surface(560, 6), 1, 0, 540, 5);
      run_src_jobs(13, list);
    endtask

    // Wide YUV rects under REPEAT

    // A YUV422 or YUV420_2P source rect of sw x sh at (rx, ry) repeated unscaled (kind 0),
    // 2:1 (kind 1) or 1:2 (kind 2) by area. The intermediate image is at least three rect
    // widths and three periods wide and one period and a few rows high, so every row wraps
    // inside 32-pixel tiles. Unrotated rects of 100 pixels and more also cross the 512-pixel
    // slice edge.
    function tb_desc repeat_wide_job(int fmt, int mode, int sw, int sh, int rx, int ry, int kind);
      tb_desc d;
      tb_surf_t src;
      tb_surf_t dst;
      bit [31:0] steps[3];
      int period_h;
      int period_v;
      int wp;
      int hp;
      int dst_w;
      int dst_h;
      steps = '{STEP_ONE, 32'h0200_0000, 32'h0080_0000};
      period_h = (kind == 1) ? (sw + 1) / 2 : (kind == 2) ? 2 * sw : sw;
      period_v = (kind == 1) ? (sh + 1) / 2 : (kind == 2) ? 2 * sh : sh;
      wp = 3 * ((period_h > sw) ? period_h : sw) + int'(tb_rng::range(1, 40));
      hp = period_v + int'(tb_rng::range(2, 9));
      if (sw >= 100 && mode != 1 && wp < 520) wp = 520 + int'(tb_rng::range(0, 60));
      src = src_surface(fmt, rx + sw + int'(tb_rng::range(0, 3)), ry + sh + int'(tb_rng::range(0, 2)),
                        src_swizzle(fmt));
      src = with_rect(src, rx, ry, sw, sh);

      // Modes 1, 3, 6 and 7 lay the intermediate rows down the destination
      source_size(mode, wp, hp, dst_w, dst_h);
      dst = surface(dst_w + 6, dst_h + 3, any_swizzle());
      dst = with_rect(dst, int'(tb_rng::range(0, 6)), int'(tb_rng::range(0, 3)), dst_w, dst_h);
      dst.premul = tb_rng::chance(70);
      d = copy_job(src, dst, mode);
      d.repeat_en = 1;
      d.csc1 = 4'(tb_rng::range(0, 6));
      d.hstep1 = steps[kind];
      d.vstep1 = steps[kind];
      d.fix_inverses();

      // Two clips on half the jobs, leaving margins and a gap that must keep their old bytes
      if (tb_rng::chance(50)) begin
        d.set_clip(0, dst.x + int'(tb_rng::range(0, dst_w / 6)), dst.y + int'(tb_rng::range(0, 2)),
                   dst.x + dst_w / 2, dst.y + dst_h - int'(tb_rng::range(0, 2)));
        d.set_clip(1, dst.x + dst_w / 2 + int'(tb_rng::range(1, 1 + dst_w / 8)), dst.y,
                   dst.x + dst_w - int'(tb_rng::range(0, dst_w / 6)), dst.y + dst_h);
      end
      return d;
    endfunction

    // Widths 65, 80, 100 and 130 and heights 3, 9 and 40 at odd and even rect x and y in
    // modes 0, 1, 2 and 5. Every format meets every width at every scale.
    task automatic test_repeat_yuv_wide();
      tb_desc list[$];
      int widths[4];
      int heights[3];
      int modes[4];
      int formats[2];
      int sw;
      int sh;
      int rx;
      int ry;
      widths = '{65, 80, 100, 130};
      heights = '{3, 9, 40};
      modes = '{0, 1, 2, 5};
      formats = '{FMT_YUV422, FMT_YUV420_2P};
      setup(13);
      foreach (formats[f]) begin
        foreach (modes[m]) begin
          for (int kind = 0; kind < 3; kind++) begin
            sw = widths[(m + kind + f) % 4];
            sh = heights[(m + 2 * kind + f) % 3];
            rx = (m + kind) % 2 + 2 * int'(tb_rng::range(0, 3));
            ry = (m / 2 + kind + f) % 2 + 2 * int'(tb_rng::range(0, 2));
            list.push_back(repeat_wide_job(formats[f], modes[m], sw, sh, rx, ry, kind));
          end
        end
      end
      run_src_jobs(13, list);
    endtask

    // Overlapped jobs onto YUV destinations

    // Surfaces at fixed addresses keep the memory's address pattern, so the data of every
    // job is the same for every seed.
    function tb_surf_t fixed_yuv_surface(longint unsigned base, int fmt, int w, int h);
      tb_surf_t s;
      s = make_surf(base, fmt, w, h, (fmt == FMT_YUV422) ? 2 * w + 16 : w + 16);
      s.swz = (fmt == FMT_YUV422) ? 8'h1B : 8'h00;
      if (fmt == FMT_YUV420_2P) begin
        s.base1 = base + 64'h8000;
        s.stride1 = w + 16;
      end
      return s;
    endfunction

    function tb_desc scaled_by_two(tb_desc d);
      d.hstep1 = 32'h0200_0000;
      d.vstep1 = 32'h0200_0000;
      d.fix_inverses();
      return d;
    endfunction

    // Same-surface copies onto YUV422 and YUV420_2P destinations with rotation, flips and
    // 2:1 scaling at one-pixel and one-pair offsets, and jobs where only a chroma plane
    // overlaps. The digest of every destination is printed, and must be the same for every
    // seed and latency.
    task automatic test_overlap_yuv();
      tb_desc d;
      tb_surf_t s;
      tb_surf_t t;
      longint unsigned base;
      bit [31:0] digest;
      int cases;
      setup(3);
      base = 64'h31_0000_0000;
      digest = 32'h811C_9DC5;
      cases = 0;
      for (int variant = 0; variant < 22; variant++) begin
        s = fixed_yuv_surface(base, (variant < 10) ? FMT_YUV422 : FMT_YUV420_2P, 96, 80);
        base += 64'h1_0000;
        case (variant)
          // YUV422, luma and chroma share the plane
          0: d = copy_job(with_rect(s, 9, 8, 48, 32), with_rect(s, 10, 8, 48, 32));
          1: d = copy_job(with_rect(s, 9, 8, 32, 32), with_rect(s, 10, 8, 32, 32), 1);
          2: d = copy_job(with_rect(s, 12, 8, 32, 32), with_rect(s, 10, 9, 32, 32), 3);
          3: d = copy_job(with_rect(s, 8, 8, 48, 32), with_rect(s, 10, 9, 48, 32), 4);
          4: d = copy_job(with_rect(s, 11, 9, 40, 24), with_rect(s, 10, 8, 40, 24), 2);
          5: d = scaled_by_two(copy_job(with_rect(s, 8, 8, 64, 32), with_rect(s, 10, 8, 32, 16)));
          6: d = scaled_by_two(copy_job(with_rect(s, 7, 6, 32, 64), with_rect(s, 8, 6, 32, 16), 3));
          7: d = scaled_by_two(copy_job(with_rect(s, 10, 10, 64, 32), with_rect(s, 8, 10, 32, 16), 5));
          8: begin
            d = copy_job(with_rect(s, 9, 8, 48, 32), with_rect(s, 10, 8, 48, 32), 7);
            d.src1 = with_rect(s, 9, 8, 32, 48);
          end
          9: begin
            // A YUV420_2P source whose chroma plane lies in the YUV422 destination plane
            t = fixed_yuv_surface(base, FMT_YUV420_2P, 64, 32);
            t.base1 = s.base + 64'(10 * s.stride);
            t.stride1 = s.stride;
            d = copy_job(with_rect(t, 1, 1, 40, 20), with_rect(s, 8, 12, 40, 20));
          end

          // YUV420_2P, luma over luma and chroma over chroma
          10: d = copy_job(with_rect(s, 9, 8, 48, 32), with_rect(s, 10, 8, 48, 32));
          11: d = copy_job(with_rect(s, 8, 8, 48, 32), with_rect(s, 10, 10, 48, 32));
          12: d = copy_job(with_rect(s, 9, 9, 32, 32), with_rect(s, 10, 10, 32, 32), 1);
          13: d = copy_job(with_rect(s, 11, 9, 40, 24), with_rect(s, 10, 8, 40, 24), 2);
          14: d = scaled_by_two(copy_job(with_rect(s, 8, 8, 64, 32), with_rect(s, 10, 8, 32, 16), 5));
          15: d = scaled_by_two(copy_job(with_rect(s, 9, 7, 32, 64), with_rect(s, 8, 8, 32, 16), 6));
          16: d = copy_job(with_rect(s, 10, 11, 48, 32), with_rect(s, 10, 10, 48, 32), 4);

          // Only the chroma planes meet: another luma plane over the same chroma plane
          17: begin
            t = s;
            t.base = base;
            d = copy_job(with_rect(t, 12, 10, 48, 32), with_rect(s, 10, 10, 48, 32));
          end
          18: begin
            t = s;
            t.base = base;
            d = scaled_by_two(copy_job(with_rect(t, 6, 6, 32, 64), with_rect(s, 8, 8, 32, 16), 1));
          end

          // Plane 0 of another source meets the destination chroma plane
          19: begin
            t = make_surf(s.base1 + 64'(4 * s.stride1), FMT_ARGB8888, 24, 20, s.stride1);
            d = copy_job(with_rect(t, 0, 0, 24, 20), with_rect(s, 16, 10, 48, 40));
            d.hstep1 = 32'h0080_0000;
            d.vstep1 = 32'h0080_0000;
            d.fix_inverses();
          end
          20: begin
            // Read back beside an overlapping source, which counts only through source 1
            d = copy_job(with_rect(s, 9, 9, 32, 32), with_rect(s, 10, 10, 32, 32), 1);
            d.rule = PD_SRC_OVER;
            d.src2_en = 1;
            d.src2_is_dst = 1;
            d.galpha = 8'd150;
          end
          default: begin
            // Chroma plane of the source is the luma plane of the destination
            t = s;
            t.base1 = s.base + 64'(20 * s.stride);
            t.stride1 = s.stride;
            t.base = base;
            d = copy_job(with_rect(t, 3, 2, 40, 24), with_rect(s, 8, 10, 40, 24), 2);
          end
        endcase
        d.csc1 = (variant % 3 == 0) ? 4'(CSC_BT601_LIMIT) : 4'(CSC_NONE);
        d.cscd = (variant % 3 == 0) ? 4'(CSC_BT601_LIMIT) : 4'(CSC_NONE);
        d.csc2 = d.csc1;
        run_one(3, d);
        for (int y = d.dst.y; y < d.dst.y + d.dst.h; y++)
          for (int x = 0; x < 2 * d.dst.w + 8; x++)
            digest = (digest ^ 32'(tb_memory::rd8(s.base + 64'(y * s.stride + 2 * d.dst.x + x)))) * 32'h0100_0193;
        if (s.fmt == FMT_YUV420_2P)
          for (int y = d.dst.y / 2; y < (d.dst.y + d.dst.h) / 2; y++)
            for (int x = 0; x < d.dst.w + 4; x++)
              digest = (digest ^ 32'(tb_memory::rd8(s.base1 + 64'(y * s.stride1 + d.dst.x + x)))) * 32'h0100_0193;
        cases++;
        if (tb_run::errors >= tb_run::max_errors) return;
      end
      $display("NOTE overlap_yuv digest 0x%08h over %0d jobs (the same for every seed when every job matches the reference)",
               digest, cases);
    endtask

    // Narrow pattern repeat

    // ARGB8888 sources of the given width repeated across a destination, in mode 0 and
    // rotated by 90, each checked against the model, with the rate from the doorbell to
    // the completion interrupt
    task automatic repeat_narrow_rate(string name, int width, int dst_w, int dst_h, real target);
      tb_desc d;
      tb_surf_t src;
      tb_surf_t dst;
      longint unsigned start;
      longint unsigned stop;
      real rate;
      int modes[2];
      modes = '{0, 1};
      foreach (modes[m]) begin
        src = with_rect(surface(width + 5, 20), 3, 2, width, 16);
        dst = make_surf(alloc(64'(dst_w + 8) * 4 * 64'(dst_h) + 64), FMT_ARGB8888, dst_w + 8, dst_h);
        d = copy_job(src, with_rect(dst, 4, 0, dst_w, dst_h), modes[m]);
        d.repeat_en = 1;
        void'(host_of(14).submit(14, d));
        start = vif.cycle;
        host_of(14).doorbell(14);
        while (!vif.irq[14] && tb_run::errors == 0) @(posedge vif.clk);
        stop = vif.cycle;
        rate = real'(dst_w * dst_h) / real'(stop - start);
        if (modes[m] == 0)
          $display("PERF %s_w%0d_mode0 %0.2f px/clk target %0.1f%s, %0d cycles", name, width, rate, target,
                   perf_verdict(rate >= target), stop - start);
        else
          $display("PERF %s_w%0d_mode%0d %0.2f px/clk, %0d cycles (no target)", name, width, modes[m], rate,
                   stop - start);
        host_of(14).wait_idle(14);
        if (tb_run::errors >= tb_run::max_errors) return;
      end
    endtask

    // 1280x720 destinations at fixed 200-cycle latency. +REPEAT_WIDTH=<n> runs one width.
    task automatic test_perf_repeat_narrow();
      int widths[4];
      int only;
      widths = '{1, 3, 9, 64};
      if (!$value$plusargs("REPEAT_WIDTH=%d", only)) only = 0;
      tb_mem_cfg::no_backpressure(200);
      tb_scoreboard::max_snapshot = 4 << 20;
      setup(14);
      foreach (widths[i])
        if (only == 0 || only == widths[i]) repeat_narrow_rate("repeat_narrow_1280x720", widths[i], 1280, 720, 2.0);
    endtask

    // A short case for every CI run: a 1-pixel-wide pattern onto 256x64
    task automatic test_repeat_narrow_short();
      tb_mem_cfg::no_backpressure(200);
      setup(14);
      repeat_narrow_rate("repeat_narrow_256x64", 1, 256, 64, 2.0);
    endtask

    // Destination read back of subsampled formats

    // BLEND onto the read back of YUV422 and YUV420_2P destinations, inside the surface,
    // past its right and bottom edges and under clips
    task automatic test_read_back_yuv();
      tb_desc list[$];
      tb_desc d;
      tb_surf_t dst;
      int formats[2];
      int rules[4];
      int w;
      int h;
      int sw;
      int sh;
      formats = '{FMT_YUV422, FMT_YUV420_2P};
      rules = '{PD_DST, PD_SRC_OVER, PD_DST_OVER, PD_XOR};
      setup(11);
      foreach (formats[f]) begin
        for (int variant = 0; variant < 10; variant++) begin
          w = 2 * int'(tb_rng::range(1, 24));
          h = 2 * int'(tb_rng::range(1, 10));
          dst = dst_surface(formats[f], w + 2 * int'(tb_rng::range(0, 4)), h + 2 * int'(tb_rng::range(0, 3)),
                            src_swizzle(formats[f]));
          dst.premul = tb_rng::chance(50);
          if (variant < 4) begin
            dst = with_rect(dst, 2 * int'(tb_rng::range(0, (dst.width - w) / 2)),
                            2 * int'(tb_rng::range(0, (dst.height - h) / 2)), w, h);
          end else begin
            // The rect runs past the right or bottom edge, or both
            dst = with_rect(dst, dst.width - w + 2 * int'(tb_rng::range(1, w / 2)),
                            (variant % 2 == 0) ? dst.height - h + 2 * int'(tb_rng::range(1, h / 2)) : 0, w, h);
            if (dst.x >= dst.width) dst.x = dst.width - 2;
            if (dst.y >= dst.height) dst.y = dst.height - 2;
          end
          d = copy_job(source_for(variant % 8, w, h, any_swizzle()), dst, variant % 8);
          d.op = OP_BLEND;
          d.rule = rules[variant % 4];
          d.src1.premul = tb_rng::chance(50);
          d.src2_en = 1;
          d.src2_is_dst = 1;
          d.galpha = 8'(tb_rng::range(60, 255));
          d.csc2 = 4'(tb_rng::range(0, 6));
          d.cscd = tb_rng::chance(60) ? d.csc2 : 4'(tb_rng::range(0, 6));
          if (variant == 9) begin
            d.op = OP_ROP;
            d.rop = 8'h66;
          end
          if (variant % 3 == 1 && w >= 6)
            d.set_clip(0, dst.x + 2, (formats[f] == FMT_YUV420_2P) ? dst.y + 2 : dst.y + 1, dst.x + w - 2,
                       dst.y + h);
          if (variant == 8) d.set_clip(2, dst.x, dst.y, dst.x + 2, dst.y + 2);
          list.push_back(d);
        end
      end

      // A window across the slice edge, its rect past the right edge of the surface
      d = copy_job(source_for(0, 560, 4), with_rect(dst_surface(FMT_YUV420_2P, 540, 8, 8'h01), 8, 2, 560, 4));
      d.op = OP_BLEND;
      d.rule = PD_SRC_OVER;
      d.src1.premul = 0;
      d.src2_en = 1;
      d.src2_is_dst = 1;
      d.csc2 = CSC_BT709_LIMIT;
      d.cscd = CSC_BT709_LIMIT;
      list.push_back(d);
      d = copy_job(source_for(0, 600, 2), with_rect(dst_surface(FMT_YUV422, 530, 4, 8'h4E), 4, 1, 600, 2));
      d.op = OP_BLEND;
      d.rule = PD_DST_ATOP;
      d.src2_en = 1;
      d.src2_is_dst = 1;
      d.csc2 = CSC_BT601_FULL;
      d.cscd = CSC_BT601_FULL;
      d.set_clip(0, 500, 0, 530, 4);
      d.set_clip(1, 0, 2, 64, 3);
      list.push_back(d);
      run_src_jobs(11, list);
    endtask

    // Tables after a failed load

    // A CLUT8 copy and a polyphase 2:1 copy, each loading its tables or not
    function tb_desc clut_job(bit load, longint unsigned tables);
      tb_desc d;
      d = src_job(FMT_CLUT8, int'(tb_rng::range(0, 7)), int'(tb_rng::range(8, 40)), int'(tb_rng::range(3, 16)));
      d.load_clut = load;
      d.table_addr = tables;
      return d;
    endfunction

    function tb_desc coef_job(bit load, longint unsigned tables);
      tb_desc d;
      d = src_job(FMT_ARGB8888, int'(tb_rng::range(0, 7)), int'(tb_rng::range(8, 40)), int'(tb_rng::range(3, 16)),
                  32'h0200_0000, 32'h0180_0000);
      d.filt = 4'b0011;
      d.load_coef = load;
      d.table_addr = tables;
      return d;
    endfunction

    // A custom CSC from a YUV444 source, which also uses the COEF tables
    function tb_desc custom_csc_job();
      tb_desc d;
      d = src_job(FMT_YUV444, 0, int'(tb_rng::range(8, 30)), int'(tb_rng::range(3, 10)));
      d.csc1 = CSC_CUSTOM;
      return d;
    endfunction

    // Run a job whose values are undefined: only the bytes written are checked
    task automatic run_undefined(int q, tb_desc d);
      tb_job job;
      job = host_of(q).submit(q, d);
      job.check_data = 0;
      host_of(q).doorbell(q);
      host_of(q).wait_idle(q);
    endtask

    // A job whose table read returns SLVERR halts the queue with the read syndrome, and
    // leaves the kinds it asked for undefined
    task automatic failed_load(int q, tb_desc d, longint unsigned lo, longint unsigned hi);
      tb_job job;
      tb_memory::add_error(lo, hi, RESP_SLVERR, 0);
      job = host_of(q).submit(q, d, 1);
      host_of(q).doorbell(q);
      check_fault(q, job, SYN_RD_SLVERR, lo, hi);
      tb_memory::clear_errors();
      tb_scoreboard::tables[q] = tb_scoreboard::tables[q].invalidated(d.load_clut, d.load_coef);
      resume(q);
    endtask

    task automatic test_tables_fault();
      int q;
      tb_desc d;
      longint unsigned clean;
      longint unsigned bad;
      q = 7;
      setup(q);
      clean = table_block();

      // Clean loads of both kinds
      d = clut_job(1, clean);
      d.load_coef = 1;
      run_one(q, d);
      run_one(q, coef_job(0, clean));

      // CLUT load fails, the coefficients stay
      tb_run::note("CLUT load with SLVERR");
      bad = table_block();
      failed_load(q, clut_job(1, bad), bad + TBL_CLUT, bad + TBL_CLUT + 64'h400);
      run_undefined(q, clut_job(0, 0));
      run_one(q, coef_job(0, 0));
      run_undefined(q, clut_job(0, 0));
      run_one(q, clut_job(1, table_block()));
      run_one(q, clut_job(0, 0));

      // COEF load fails, the CLUT stays
      tb_run::note("COEF load with SLVERR");
      bad = table_block();
      failed_load(q, coef_job(1, bad), bad + TBL_HCOEF, bad + TBL_BYTES);
      run_undefined(q, coef_job(0, 0));
      run_undefined(q, custom_csc_job());
      run_one(q, clut_job(0, 0));
      d = coef_job(1, table_block());
      run_one(q, d);
      run_one(q, coef_job(0, 0));
      run_one(q, custom_csc_job());

      // A job asking for both kinds whose CLUT read fails leaves both undefined
      tb_run::note("CLUT and COEF load with SLVERR on the CLUT");
      bad = table_block();
      d = clut_job(1, bad);
      d.load_coef = 1;
      failed_load(q, d, bad + TBL_CLUT, bad + TBL_CLUT + 64'h400);
      run_undefined(q, clut_job(0, 0));
      run_undefined(q, coef_job(0, 0));
      d = coef_job(1, table_block());
      d.load_clut = 1;
      run_one(q, d);
      run_one(q, clut_job(0, 0));
      run_one(q, coef_job(0, 0));
    endtask

    // A1 sources

    // A1 sources at bit offsets, with strides that are not multiples of 32 bytes, copied
    // and blended onto every destination format family
    task automatic test_src_a1();
      tb_desc list[$];
      tb_desc d;
      tb_surf_t src;
      tb_surf_t dst;
      int formats[10];
      int fmt;
      int mode;
      int w;
      int h;
      int sw;
      int sh;
      int rx;
      formats = '{FMT_ARGB8888, FMT_RGB565, FMT_ARGB1555, FMT_ARGB4444, FMT_A8, FMT_MONO8, FMT_RGB888,
                  FMT_YUV444, FMT_YUV422, FMT_YUV420_2P};
      setup(12);
      for (int i = 0; i < 30; i++) begin
        fmt = formats[i % 10];
        mode = (i * 3) % 8;
        w = 2 * int'(tb_rng::range(1, 30));
        h = 2 * int'(tb_rng::range(1, 9));
        source_size(mode, w, h, sw, sh);
        rx = i % 8 + 8 * int'(tb_rng::range(0, 2));
        src = src_surface(FMT_A1, rx + sw + int'(tb_rng::range(0, 9)), sh + 3, SWZ_ARGB,
                          1 + 2 * int'(tb_rng::range(0, 10)));
        src = with_rect(src, rx, int'(tb_rng::range(0, 3)), sw, sh);
        dst = dst_surface(fmt, w + 2 * int'(tb_rng::range(0, 3)), h + 2 * int'(tb_rng::range(0, 2)), any_swizzle());
        if (fmt == FMT_YUV422) dst.swz = src_swizzle(fmt);
        dst = with_rect(dst, 2 * int'(tb_rng::range(0, (dst.width - w) / 2)),
                        2 * int'(tb_rng::range(0, (dst.height - h) / 2)), w, h);
        dst.premul = tb_rng::chance(50);
        case (i / 10)
          0: d = copy_job(src, dst, mode);
          1: begin
            // A1 as source 1 over a second source, straight or premultiplied
            d = blend_job(src, source_for(mode, w, h, any_swizzle()), dst, PD_SRC_OVER, mode);
            d.src1.premul = tb_rng::chance(50);
            d.galpha = 8'(tb_rng::range(80, 255));
          end
          default: begin
            // A1 as source 2, keeping source 1 where its bit is set
            d = blend_job(source_for(mode, w, h, any_swizzle()), src, dst, (i % 2) ? PD_SRC_IN : PD_DST_OUT, mode);
            d.src1.premul = tb_rng::chance(50);
          end
        endcase
        d.cscd = 4'(tb_rng::range(0, 6));
        d.dither = tb_rng::chance(30);
        list.push_back(d);
      end

      // Scaled, repeated and ROP cases onto ARGB8888
      list.push_back(src_job(FMT_A1, 1, 40, 12, 32'h0200_0000, 32'h0080_0000));
      d = src_job(FMT_A1, 0, 90, 10);
      d.src1.w = 5;
      d.src1.h = 3;
      d.repeat_en = 1;
      list.push_back(d);
      d = src_job(FMT_A1, 2, 33, 7);
      d.op = OP_ROP;
      d.rop = 8'h66;
      d.src2 = source_for(2, 33, 7, any_swizzle());
      d.src2_en = 1;
      list.push_back(d);
      run_src_jobs(12, list);
    endtask

    // Zero-area windows

    function tb_desc zero_area_job(int kind);
      tb_desc d;
      tb_surf_t dst;
      dst = surface(64, 32);
      case (kind)
        0: d = copy_job(source_for(0, 10, 6), with_rect(dst, 4, 4, 0, 6));
        1: d = fill_job(with_rect(dst, 4, 4, 10, 0), tb_rng::word());
        2: d = copy_job(source_for(1, 16, 8), with_rect(dst, 64, 4, 16, 8), 1);
        3: d = copy_job(source_for(0, 16, 8), with_rect(dst, 10, 40, 16, 8));
        4: begin
          d = copy_job(source_for(0, 30, 20), with_rect(dst, 2, 2, 30, 20));
          d.set_clip(0, 40, 0, 60, 32);
          d.set_clip(3, 10, 10, 5, 20);
        end
        5: begin
          d = fill_job(with_rect(dst, 0, 0, 64, 32), tb_rng::word());
          d.set_clip(1, 20, 20, 20, 30);
        end
        6: begin
          dst = dst_surface(FMT_YUV422, 32, 8, 8'h1B);
          d = copy_job(source_for(0, 8, 4), with_rect(dst, 32, 2, 8, 4));
          d.rule = PD_SRC_OVER;
          d.src2_en = 1;
          d.src2_is_dst = 1;
        end
        default: begin
          dst = dst_surface(FMT_YUV420_2P, 32, 8, 8'h00);
          d = copy_job(source_for(0, 16, 4), with_rect(dst, 8, 2, 16, 4));
          d.set_clip(0, 0, 0, 8, 8);
        end
      endcase
      return d;
    endfunction

    task automatic write_counter(int q, output longint unsigned value);
      read_counter(q, REG_WR_BYTES_LO, value);
    endtask

    // Every zero-area window completes with a record of 0 bytes and writes only the
    // record, alone and between other jobs of the same queue
    task automatic test_zero_area();
      tb_desc list[$];
      tb_job jobs[$];
      longint unsigned first_count;
      longint unsigned last_count;
      longint unsigned expected;
      int q;
      q = 2;
      setup(q);
      for (int kind = 0; kind < 8; kind++) begin
        write_counter(q, first_count);
        run_one(q, zero_area_job(kind));
        write_counter(q, last_count);
        if (last_count - first_count != 32)
          tb_run::fail($sformatf("zero-area job of kind %0d moved WR_BYTES by %0d, expected 32 for the record", kind,
                                 last_count - first_count));
      end

      // Between other jobs, in one doorbell
      write_counter(q, first_count);
      expected = 0;
      for (int kind = 0; kind < 8; kind++) begin
        jobs.push_back(cluster.submit(q, copy_job(source_for(0, 20, 6), with_rect(surface(24, 8), 1, 1, 20, 6))));
        jobs.push_back(cluster.submit(q, zero_area_job(7 - kind)));
        if (kind == 3) begin
          cluster.doorbell(q);
          cluster.wait_idle(q);
        end
      end
      jobs.push_back(cluster.submit(q, fill_job(surface(8, 8), tb_rng::word())));
      cluster.doorbell(q);
      cluster.wait_idle(q);
      foreach (jobs[i]) expected += jobs[i].window_bytes + 32;
      write_counter(q, last_count);
      if (last_count - first_count != expected)
        tb_run::fail($sformatf("WR_BYTES moved by %0d over the mixed jobs, expected %0d", last_count - first_count, expected));
    endtask

    // Waived fence behind a slow job

    // A 1/16 downscale with a fence-waived copy behind it on one queue, beside a real-time
    // queue. The copy's writes must not wait for the older job's last write response, and
    // the real-time job's first surface read must come within 2,500 cycles of its doorbell.
    task automatic test_fence_waive_slow();
      int slow_q;
      int rt_q;
      tb_desc d;
      tb_surf_t src;
      tb_job older;
      tb_job younger;
      tb_job rt_job;
      longint unsigned rung;
      longint unsigned worst;
      slow_q = 9;
      rt_q = 4;
      worst = 0;
      tb_mem_cfg::no_backpressure(200);
      setup(slow_q);
      setup(rt_q, 4, 4, 1);
      for (int round = 0; round < 2 && tb_run::errors == 0; round++) begin
        src = make_surf(alloc(64'(1024 * 4 * 384)), FMT_ARGB8888, 1024, 384);
        d = copy_job(src, with_rect(surface(64, 24), 0, 0, 64, 24));
        d.hstep1 = 32'h1000_0000;
        d.vstep1 = 32'h1000_0000;
        d.fix_inverses();
        older = host_of(slow_q).submit(slow_q, d);
        d = copy_job(source_for(0, 32, 4), with_rect(surface(32, 4), 0, 0, 32, 4));
        d.fence_waive = 1;
        younger = host_of(slow_q).submit(slow_q, d);
        host_of(slow_q).doorbell(slow_q);
        wait_until_first_read(older, 200_000);
        repeat (tb_rng::range(500, 3000)) @(posedge vif.clk);

        // Real-time doorbell while the slow job runs
        rt_job = host_of(rt_q).submit(rt_q, copy_job(source_for(0, 64, 32), with_rect(surface(64, 32), 0, 0, 64, 32)));
        timed_doorbell(rt_q, rung);
        wait_until_first_read(rt_job, 200_000);
        if (older.record_seen) tb_run::fail("the slow job finished before the real-time doorbell was measured");
        if (rt_job.first_read_cycle - rung > worst) worst = rt_job.first_read_cycle - rung;
        host_of(rt_q).wait_idle(rt_q);
        host_of(slow_q).wait_idle(slow_q);
        $display("  round %0d: older first read %0d, last write response %0d, record %0d; younger first read %0d, first write %0d, record %0d",
                 round, older.first_read_cycle, older.last_b_cycle, older.record_cycle, younger.first_read_cycle,
                 younger.first_write_cycle, younger.record_cycle);
        if (younger.first_write_cycle == 0 || younger.first_write_cycle >= older.last_b_cycle)
          tb_run::fail($sformatf("the fence-waived %s wrote first at cycle %0d, not before the last write response of %s at %0d",
                                 younger.name(), younger.first_write_cycle, older.name(), older.last_b_cycle));
        if (younger.record_cycle < older.record_cycle)
          tb_run::fail("the younger job's record was written before the older job's");
      end
      $display("PERF fence_waive_slow_rt_surface_read %0d cycles target 2500%s", worst, perf_verdict(worst <= 2500));
      if (worst > 2500)
        tb_run::fail($sformatf("real-time first surface read %0d cycles after its doorbell beside the slow job", worst));
    endtask

    task automatic run_edge(string name, output bit known);
      known = 1'b1;
      case (name)
        "repeat_yuv_small": test_repeat_yuv_small();
        "repeat_yuv_wide": test_repeat_yuv_wide();
        "overlap_yuv": test_overlap_yuv();
        "perf_repeat_narrow": test_perf_repeat_narrow();
        "repeat_narrow_short": test_repeat_narrow_short();
        "read_back_yuv": test_read_back_yuv();
        "tables_fault": test_tables_fault();
        "src_a1": test_src_a1();
        "zero_area": test_zero_area();
        "fence_waive_slow": test_fence_waive_slow();
        default: known = 1'b0;
      endcase
    endtask
