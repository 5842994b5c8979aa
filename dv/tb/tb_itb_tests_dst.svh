// Top-level tests of destination formats, composition and walker orders, included in tb_tests

    // Destination of any format; a YUV420_2P surface gets its chroma plane after plane 0
    function tb_surf_t dst_surface(int fmt, int w, int h, bit [7:0] swz = SWZ_ARGB);
      tb_surf_t s;
      longint unsigned bytes;
      s = surface(w, h, swz, -1, fmt);
      if (fmt == FMT_YUV420_2P) begin
        s.stride1 = ((w + 1) & ~1) + 2 * int'(tb_rng::range(0, 8));
        bytes = 64'(s.stride1) * 64'((h + 1) / 2);
        s.base1 = alloc(bytes + 64);
        tb_memory::randomize_region(s.base1, bytes);
      end
      return s;
    endfunction

    // Table block with random filter taps and a custom RGB-to-YUV matrix
    function longint unsigned custom_tables();
      longint unsigned addr;
      int m[9];
      int p[3];
      int q[3];
      addr = alloc(4096);
      tb_memory::randomize_region(addr, 64'hA00);
      m = '{2000, 5000, 1192, -1300, -2800, 4100, 4100, -3500, -600};
      p = '{16, -8, 4};
      q = '{10, 120, 130};
      for (int i = 0; i < 9; i++) begin
        tb_memory::wr8(addr + 64'h0A00 + 64'(2 * i), 8'(m[i]));
        tb_memory::wr8(addr + 64'h0A01 + 64'(2 * i), 8'(m[i] >> 8));
      end
      for (int i = 0; i < 3; i++) begin
        tb_memory::wr8(addr + 64'h0A12 + 64'(2 * i), 8'(p[i]));
        tb_memory::wr8(addr + 64'h0A13 + 64'(2 * i), 8'(p[i] >> 8));
        tb_memory::wr8(addr + 64'h0A18 + 64'(2 * i), 8'(q[i]));
        tb_memory::wr8(addr + 64'h0A19 + 64'(2 * i), 8'(q[i] >> 8));
      end
      return addr;
    endfunction

    // One job of each kind onto a destination rect: fill, copy, straight SRC_OVER, A8 copy,
    // a solid source under global alpha, and copies from packed RGB, YUV444 and MONO8 sources
    function tb_desc dst_job(int variant, tb_surf_t dst);
      tb_desc d;
      tb_surf_t src;
      int mode;
      int sw;
      int sh;
      int formats[4];
      formats = '{FMT_RGB565, FMT_ARGB1555, FMT_ARGB4444, FMT_RGB888};
      mode = int'(tb_rng::range(0, 7));
      source_size(mode, dst.w, dst.h, sw, sh);
      case (variant % 8)
        0: d = fill_job(dst, tb_rng::word());
        1: begin
          d = copy_job(source_for(mode, dst.w, dst.h, any_swizzle()), dst, mode);
          d.src1.premul = tb_rng::chance(50);
        end
        2: begin
          d = blend_job(source_for(0, dst.w, dst.h, any_swizzle()), source_for(0, dst.w, dst.h, any_swizzle()),
                        dst, PD_SRC_OVER);
          d.src1.premul = 0;
          d.dst.premul = 0;
        end
        3: begin
          d = copy_job(with_rect(surface(dst.w + 3, dst.h + 1, SWZ_ARGB, 1, FMT_A8), 2, 1, dst.w, dst.h), dst);
        end
        4: begin
          d = blend_job(solid_surf(tb_rng::word(), 1, 1), source_for(0, dst.w, dst.h), dst, PD_SRC_OVER);
          d.src1.premul = 0;
          d.galpha = 8'(tb_rng::range(0, 255));
          d.dst.premul = tb_rng::chance(50);
        end
        5: begin
          src = src_surface(formats[tb_rng::range(0, 3)], sw + 2, sh + 1);
          d = copy_job(with_rect(src, 1, 1, sw, sh), dst, mode);
        end
        6: begin
          src = src_surface(FMT_YUV444, sw + 1, sh + 2, any_swizzle());
          d = copy_job(with_rect(src, 1, 0, sw, sh), dst, mode);
          d.csc1 = 4'(tb_rng::range(1, 6));
        end
        default: begin
          src = src_surface(FMT_MONO8, dst.w + 3, dst.h);
          d = blend_job(with_rect(src, 3, 0, dst.w, dst.h), source_for(0, dst.w, dst.h, any_swizzle()), dst,
                        PD_SRC_OVER);
          d.brush_fg = tb_rng::word();
          d.brush_bg = tb_rng::word();
        end
      endcase
      return d;
    endfunction

    // Every RGB-family destination format from several sources, with and without dither
    task automatic test_dst_formats();
      tb_desc list[$];
      tb_desc d;
      tb_surf_t dst;
      int formats[7];
      int w;
      int h;
      formats = '{FMT_RGB888, FMT_RGB565, FMT_ARGB1555, FMT_ARGB4444, FMT_A8, FMT_MONO8, FMT_ARGB8888};
      setup(4);
      foreach (formats[f]) begin
        for (int variant = 0; variant < 16; variant++) begin
          w = int'(tb_rng::range(5, 45));
          h = int'(tb_rng::range(2, 19));
          dst = dst_surface(formats[f], w + int'(tb_rng::range(0, 6)), h + int'(tb_rng::range(0, 3)), any_swizzle());
          dst = with_rect(dst, int'(tb_rng::range(0, dst.width - w)), int'(tb_rng::range(0, dst.height - h)), w, h);
          d = dst_job(variant, dst);
          d.dither = variant >= 8;
          if (variant % 5 == 2) d.set_clip(0, dst.x + 1, dst.y, dst.x + w - 2, dst.y + h);
          list.push_back(d);
        end
      end
      run_jobs(4, list);
    endtask

    // YUV444, YUV422 and YUV420_2P destinations under every CSCD code, the subsampled
    // ones beside copies on another queue and across the 512-pixel slice edges
    task automatic test_dst_yuv();
      tb_desc yuv[$];
      tb_desc copies[$];
      tb_desc d;
      tb_surf_t dst;
      int formats[3];
      int w;
      int h;
      longint unsigned tables;
      formats = '{FMT_YUV444, FMT_YUV422, FMT_YUV420_2P};
      setup(5);
      setup(6);
      tables = custom_tables();
      for (int cscd = 0; cscd < 8; cscd++) begin
        foreach (formats[f]) begin
          w = 2 * int'(tb_rng::range(1, 24));
          h = 2 * int'(tb_rng::range(1, 8));
          dst = dst_surface(formats[f], w + 2 * int'(tb_rng::range(0, 3)), h + 2 * int'(tb_rng::range(0, 2)),
                            any_swizzle());
          dst = with_rect(dst, 2 * int'(tb_rng::range(0, (dst.width - w) / 2)),
                          2 * int'(tb_rng::range(0, (dst.height - h) / 2)), w, h);
          d = dst_job(cscd + f, dst);
          d.cscd = 4'(cscd);
          if (cscd == 7) begin
            d.load_coef = 1;
            d.table_addr = tables;
          end
          if (cscd == 3 && w > 4) d.set_clip(1, dst.x + 2, 0, dst.x + w - 2, dst.height);
          yuv.push_back(d);
        end
      end

      // Windows across slice edges, one with even clips and one past the surface edge
      d = copy_job(source_for(0, 1040, 4), with_rect(dst_surface(FMT_YUV422, 1100, 6, SWZ_BGRA), 2, 2, 1040, 4));
      d.cscd = 4;
      yuv.push_back(d);
      d = copy_job(source_for(0, 1050, 6), with_rect(dst_surface(FMT_YUV420_2P, 1060, 10, 8'h00), 4, 2, 1050, 6));
      d.cscd = 1;
      d.set_clip(0, 0, 0, 512, 10);
      d.set_clip(1, 600, 4, 1060, 8);
      yuv.push_back(d);
      d = copy_job(source_for(0, 600, 4), with_rect(dst_surface(FMT_YUV420_2P, 1030, 8, 8'h01), 500, 2, 600, 4));
      d.cscd = 6;
      yuv.push_back(d);
      d = blend_job(source_for(1, 520, 2), source_for(1, 520, 2), with_rect(dst_surface(FMT_YUV422, 530, 4), 6, 2, 520, 2),
                    PD_SRC_OVER, 1);
      d.cscd = 2;
      yuv.push_back(d);

      repeat (12) copies.push_back(copy_job(source_for(0, 200, 24), with_rect(surface(210, 24), 3, 0, 200, 24)));
      fork
        run_jobs(5, yuv);
        run_jobs(6, copies);
      join
    endtask

    // Odd edges on subsampled destinations are rejected before any memory access
    task automatic test_dst_odd_edge();
      tb_desc d;
      int q;
      q = 7;
      setup(q);
      for (int fmt = FMT_YUV422; fmt <= FMT_YUV420_2P; fmt++) begin
        for (int c = 0; c < 10; c++) begin
          if (fmt == FMT_YUV422 && c >= 5) break;
          d = copy_job(source_for(0, 20, 6), with_rect(dst_surface(fmt, 40, 12), 2, 2, 20, 6));
          case (c)
            0: begin d.dst.x = 3; end
            1: begin d.dst.w = 19; d.src1.w = 19; end
            2: begin d.dst.width = 39; end
            3: d.set_clip(2, 5, 0, 30, 12);
            4: d.set_clip(0, 4, 0, 21, 12);
            5: begin d.dst.y = 1; end
            6: begin d.dst.h = 5; d.src1.h = 5; end
            7: begin d.dst.height = 11; end
            8: d.set_clip(3, 0, 3, 40, 8);
            default: d.set_clip(1, 0, 2, 40, 7);
          endcase
          expect_rejected(q, d, SYN_ODD_EDGE);
        end
      end

      // A disabled clip rect with odd edges is not checked
      d = copy_job(source_for(0, 20, 6), with_rect(dst_surface(FMT_YUV420_2P, 40, 12), 2, 2, 20, 6));
      d.set_clip(0, 3, 3, 9, 9);
      d.clip_en = 4'b0000;
      run_one(q, d);
    endtask

    // The 13 Porter-Duff rules on premultiplied and straight operands, with global alpha and masks
    task automatic porter_duff(bit a1_masks);
      tb_desc lists[2][$];
      tb_desc d;
      tb_surf_t mask;
      int w;
      int h;
      int kind;
      setup(9);
      setup(10);
      for (int rule = 0; rule < PD_RULES; rule++) begin
        for (int operands = 0; operands < 4; operands++) begin
          w = int'(tb_rng::range(3, 40));
          h = int'(tb_rng::range(2, 20));
          d = blend_job(source_for(0, w, h, any_swizzle()), source_for(0, w, h, any_swizzle()),
                        with_rect(surface(w + 3, h + 2, any_swizzle()), 1, 2, w, h), rule);
          d.src1.premul = operands[0];
          d.src2.premul = operands[1];
          d.dst.premul = tb_rng::chance(50);
          d.galpha = (operands == 3) ? 8'hFF : 8'(tb_rng::range(0, 255));
          kind = (rule + operands) % 4;
          if (a1_masks) kind = 1 + (operands & 1) * 2;
          case (kind)
            1: begin
              mask = surface(w + 9, h + 1, SWZ_ARGB, a1_masks ? -1 : 3, a1_masks ? FMT_A1 : FMT_A8);
              d.mask = with_rect(mask, int'(tb_rng::range(0, 9)), 1, w, h);
              d.mask_en = 1;
            end
            2: begin
              d.mask = solid_surf(tb_rng::word(), 1, 1);
              d.mask_en = 1;
            end
            3: begin
              mask = surface(w + 9, h + 1, SWZ_ARGB, a1_masks ? -1 : 3, a1_masks ? FMT_A1 : FMT_A8);
              d.mask = with_rect(mask, int'(tb_rng::range(0, 9)), 0, (w + 1) / 2, (h + 1) / 2);
              d.mask_en = 1;
            end
            default: ;
          endcase
          if (operands == 2 && rule % 3 == 0) begin
            d.src2 = d.dst;
            d.src2_is_dst = 1;
          end
          lists[operands % 2].push_back(d);
        end
      end
      fork
        run_jobs(9, lists[0]);
        run_jobs(10, lists[1]);
      join
    endtask

    // Same-surface copies offset by one pixel in eight directions. Surfaces are at fixed
    // addresses and keep the memory's address pattern, so the data is the same for every
    // seed and only the memory timing changes with it.
    task automatic overlap_directions(bit fixed_latency);
      tb_desc d;
      tb_surf_t s;
      longint unsigned base;
      int dx;
      int dy;
      int directions[8][2];
      bit [31:0] digest;
      directions = '{'{1, 0}, '{1, 1}, '{0, 1}, '{-1, 1}, '{-1, 0}, '{-1, -1}, '{0, -1}, '{1, -1}};
      if (fixed_latency) tb_mem_cfg::no_backpressure(200);
      setup(3);
      base = 64'h30_0000_0000;
      digest = 32'h811C_9DC5;
      for (int variant = 0; variant < 7; variant++) begin
        for (int k = 0; k < 8; k++) begin
          dx = directions[k][0];
          dy = directions[k][1];
          s = make_surf(base, FMT_ARGB8888, 100, 80);
          base += 64'h1_0000;
          case (variant)
            0: d = copy_job(with_rect(s, 10, 10, 64, 40), with_rect(s, 10 + dx, 10 + dy, 64, 40));
            1: d = copy_job(with_rect(s, 20, 20, 40, 40), with_rect(s, 20 + dx, 20 + dy, 40, 40), 1);
            2: d = copy_job(with_rect(s, 20, 20, 40, 40), with_rect(s, 20 + dx, 20 + dy, 40, 40), 3);
            3: d = copy_job(with_rect(s, 10, 10, 64, 40), with_rect(s, 10 + dx, 10 + dy, 64, 40), 4);
            4: d = copy_job(with_rect(s, 10, 10, 64, 40), with_rect(s, 10 + dx, 10 + dy, 64, 40), 5);
            5: begin
              d = copy_job(with_rect(s, 10, 10, 64, 40), with_rect(s, 10 + dx, 10 + dy, 32, 20));
              d.hstep1 = 32'h0200_0000;
              d.vstep1 = 32'h0200_0000;
              d.fix_inverses();
            end
            default: begin
              d = copy_job(with_rect(s, 10, 10, 40, 64), with_rect(s, 10 + dx, 10 + dy, 32, 20), 1);
              d.hstep1 = 32'h0200_0000;
              d.vstep1 = 32'h0200_0000;
              d.fix_inverses();
            end
          endcase
          run_one(3, d);
          for (int y = d.dst.y; y < d.dst.y + d.dst.h; y++)
            for (int x = d.dst.x; x < d.dst.x + d.dst.w; x++)
              digest = (digest ^ tb_memory::rd32(s.base + 64'(y * s.stride + x * 4))) * 32'h0100_0193;
        end
      end
      $display("NOTE overlap digest 0x%08h (the same for every seed when every job matches the reference)", digest);
    endtask

    // Vertical flip of a 512x4 surface onto itself, then mirror and rotation in place
    task automatic test_overlap_flip_inplace();
      tb_surf_t s;
      setup(3);
      s = surface(512, 4);
      run_one(3, copy_job(s, s, 4));
      run_one(3, copy_job(s, s, 5));
      run_one(3, copy_job(s, s, 2));
      s = surface(64, 64);
      run_one(3, copy_job(s, s, 1));
    endtask

    // Copy throughput on one queue, alone and beside a serialized overlapped job
    task automatic copies_timed(int q, int count, output real rate);
      tb_desc list[$];
      longint unsigned start;
      longint unsigned pixels;
      pixels = 0;
      repeat (count) begin
        list.push_back(copy_job(source_for(0, 256, 64), with_rect(surface(256, 64), 0, 0, 256, 64)));
        pixels += 256 * 64;
      end
      start = vif.cycle;
      run_jobs(q, list);
      rate = real'(pixels) / real'(vif.cycle - start);
    endtask

    task automatic test_overlap_beside_copy();
      tb_surf_t s;
      tb_desc d;
      real alone;
      real beside;
      bit done;
      tb_mem_cfg::no_backpressure(200);
      setup(3);
      setup(8);
      copies_timed(8, 4, alone);
      s = surface(300, 300);
      d = copy_job(with_rect(s, 20, 20, 256, 256), with_rect(s, 21, 20, 256, 256), 1);
      done = 0;
      fork
        begin
          run_one(3, d);
          done = 1;
        end
        copies_timed(8, 4, beside);
      join_any
      if (done) tb_run::fail("the serialized job finished before the copies beside it, so the rate was not measured beside it");
      wait fork;
      $display("PERF overlap_beside_copy %0.2f px/clk beside a serialized job, %0.2f alone, target %0.2f%s", beside, alone,
               alone / 2, perf_verdict(beside >= alone / 2));
      if (beside < alone / 2)
        tb_run::fail($sformatf("copies ran at %0.2f px/clk beside a serialized job, below half of %0.2f alone",
                               beside, alone));
    endtask

    // Blocks of 32x32 on the destination grid that the window of a job meets
    function int window_blocks(tb_desc d);
      int x0;
      int y0;
      int x1;
      int y1;
      tb_ref::window(d, x0, y0, x1, y1);
      if (x1 <= x0 || y1 <= y0) return 0;
      return ((x1 - 1) / 32 - x0 / 32 + 1) * ((y1 - 1) / 32 - y0 / 32 + 1);
    endfunction

    // Narrow sources repeated across a wide destination in several modes. The walker may
    // shrink REPEAT tiles, and tile shapes do not show at the ports, so the 16 KB per tile
    // bound is not judged here. The source bytes read per 32x32 destination block are
    // reported instead, worst job last.
    task automatic test_repeat_narrow();
      tb_desc d;
      tb_job job;
      tb_surf_t src;
      int widths[3];
      int modes[4];
      longint unsigned bytes;
      longint unsigned start;
      real per_block;
      real worst;
      real rate;
      real slowest;
      string worst_job;
      widths = '{1, 3, 9};
      modes = '{0, 1, 2, 5};
      worst = 0;
      slowest = 1000;
      setup(14);
      foreach (widths[i]) begin
        foreach (modes[m]) begin
          src = with_rect(surface(widths[i] + 4, 20), 2, 3, widths[i], 12);
          d = copy_job(src, with_rect(surface(620, 12), 3, 1, 600, 10), modes[m]);
          d.repeat_en = 1;
          if (m == 3) begin
            d.hstep1 = 32'h0080_0000;
            d.vstep1 = 32'h0200_0000;
            d.fix_inverses();
          end
          if (i == 1 && m == 0) begin
            d.op = OP_BLEND;
            d.rule = PD_SRC_OVER;
            d.src1.premul = 0;
            d.src2 = source_for(0, 600, 10);
            d.src2_en = 1;
          end
          job = host_of(14).submit(14, d);
          start = vif.cycle;
          host_of(14).doorbell(14);
          host_of(14).wait_idle(14);
          rate = real'(d.dst.w * d.dst.h) / real'(vif.cycle - start);
          if (rate < slowest) slowest = rate;
          bytes = d.src2_en ? job.stream_read_bytes[1] : job.stream_read_bytes[1] + job.stream_read_bytes[3];
          per_block = real'(bytes) / real'(window_blocks(d));
          $display("NOTE repeat width %0d mode %0d: %0d source bytes read, %0.0f per 32x32 block, %0.2f px/clk",
                   widths[i], modes[m], bytes, per_block, rate);
          if (per_block > worst) begin
            worst = per_block;
            worst_job = $sformatf("width %0d mode %0d", widths[i], modes[m]);
          end
          if (tb_run::errors > 0) return;
        end
      end
      $display("PERF repeat_read_per_block %0.0f bytes worst (%s), 16384 per tile where tiles are 32x32", worst,
               worst_job);
      $display("PERF repeat_narrow_rate %0.2f px/clk slowest job, doorbell to completion", slowest);
    endtask

    // 16x and 1/16x of one-pixel-wide and one-line surfaces, phases on tile and slice edges
    task automatic test_scale_extremes();
      tb_desc list[$];
      tb_desc d;
      setup(12);
      list.push_back(scaled_copy(1, 40, 16, 640, 32'h0010_0000, 32'h0010_0000));
      d = scaled_copy(1, 40, 1, 635, STEP_ONE, 32'h0010_0000);
      d.dst = with_rect(surface(3, 650), 1, 5, 1, 635);
      list.push_back(d);
      list.push_back(scaled_copy(64, 1, 1024, 1, 32'h0010_0000, STEP_ONE));
      d = scaled_copy(64, 1, 1024, 3, 32'h0010_0000, 32'h0010_0000);
      d.dst = with_rect(surface(1040, 4), 7, 1, 1024, 3);
      list.push_back(d);
      d = scaled_copy(33, 1, 520, 2, 32'h0010_0001, 32'h0080_0000);
      list.push_back(d);
      d = scaled_copy(1, 1, 1, 1, 32'h1000_0000, STEP_ONE);
      d.src1 = with_rect(make_surf(alloc(8200 * 4), FMT_ARGB8888, 8200, 1), 3, 0, 8192, 1);
      d.dst = with_rect(surface(520, 1), 0, 0, 512, 1);
      list.push_back(d);
      d = scaled_copy(1, 1, 1, 1, STEP_ONE, 32'h1000_0000);
      d.src1 = with_rect(make_surf(alloc(8 * 1030), FMT_ARGB8888, 2, 1030), 1, 2, 1, 1024);
      d.dst = with_rect(surface(2, 70), 1, 3, 1, 64);
      list.push_back(d);
      d = scaled_copy(1, 1, 1, 1, 32'h0FFF_FFFF, 32'h1000_0000);
      d.src1 = with_rect(make_surf(alloc(8200 * 4 * 16), FMT_ARGB8888, 8200, 16), 5, 0, 8190, 16);
      d.dst = with_rect(surface(530, 2), 9, 0, 515, 1);
      list.push_back(d);
      d = scaled_copy(512, 1, 1, 32, 32'h1000_0000, 32'h1000_0000, 1);
      list.push_back(d);
      d = scaled_copy(1, 32, 512, 1, 32'h0010_0000, 32'h0010_0000, 3);
      list.push_back(d);
      run_jobs(12, list);
    endtask

    // Some job of queue q read before cycle lo and wrote its record after cycle hi
    function bit mid_job(int q, longint unsigned lo, longint unsigned hi);
      foreach (tb_scoreboard::history[i])
        if (tb_scoreboard::history[i].queue == q && tb_scoreboard::history[i].first_read_cycle != 0 &&
            tb_scoreboard::history[i].first_read_cycle < lo && tb_scoreboard::history[i].record_cycle > hi)
          return 1;
      return 0;
    endfunction

    // Two queues of copies; the worst gap in write traffic where the writing queue changes
    // while both queues are inside a job. Gaps at job ends, where a new job waits for its
    // fence and its first reads, are reported apart.
    task automatic test_queue_switch();
      tb_desc lists[2][$];
      longint unsigned start;
      longint unsigned worst;
      longint unsigned worst_any;
      int counted;
      tb_mem_cfg::no_backpressure(200);
      setup(0);
      setup(1);
      for (int q = 0; q < 2; q++)
        repeat (4) lists[q].push_back(copy_job(source_for(0, 512, 64), with_rect(surface(512, 64), 0, 0, 512, 64)));
      tb_scoreboard::w_last_cycle = 0;
      tb_scoreboard::w_switch_end.delete();
      tb_scoreboard::w_switch_gap.delete();
      fork
        run_jobs(0, lists[0]);
        run_jobs(1, lists[1]);
      join
      worst = 0;
      worst_any = 0;
      counted = 0;
      foreach (tb_scoreboard::w_switch_gap[i]) begin
        start = tb_scoreboard::w_switch_end[i] - tb_scoreboard::w_switch_gap[i];
        if (tb_scoreboard::w_switch_gap[i] > worst_any) worst_any = tb_scoreboard::w_switch_gap[i];
        if (!mid_job(0, start, tb_scoreboard::w_switch_end[i]) || !mid_job(1, start, tb_scoreboard::w_switch_end[i]))
          continue;
        counted++;
        if (tb_scoreboard::w_switch_gap[i] > worst) worst = tb_scoreboard::w_switch_gap[i];
      end
      $display("PERF queue_switch_write_gap %0d cycles worst of %0d switches inside jobs, target below the 200-cycle read latency%s",
               worst, counted, perf_verdict(worst < 200));
      $display("PERF queue_switch_write_gap_any %0d cycles worst of %0d switches, job ends included", worst_any,
               tb_scoreboard::w_switch_gap.size());
      if (counted == 0) tb_run::fail("the two queues never alternated on the write port inside their jobs");
      if (worst >= 200)
        tb_run::fail($sformatf("write traffic stopped for %0d cycles at a queue switch inside both jobs", worst));
    endtask

    // The reference model alone over every destination format, with each expected result
    // stored as if the engine had written it. With +DUMP_DIR the jobs are dumped for the
    // NumPy model and ffmpeg, which check the destination side without any RTL.
    task automatic test_dst_model_cross();
      tb_desc list[$];
      tb_desc d;
      tb_surf_t dst;
      tb_tables state;
      bit [7:0] bytes[longint unsigned];
      bit [7:0] snapshot[];
      bit no_other[];
      longint unsigned lo;
      longint unsigned hi;
      longint unsigned tables;
      int formats[9];
      int w;
      int h;
      formats = '{FMT_RGB888, FMT_RGB565, FMT_ARGB1555, FMT_ARGB4444, FMT_A8, FMT_MONO8, FMT_YUV444, FMT_YUV422,
                  FMT_YUV420_2P};
      tables = custom_tables();
      foreach (formats[f]) begin
        for (int variant = 0; variant < 16; variant++) begin
          w = 2 * int'(tb_rng::range(2, 20));
          h = 2 * int'(tb_rng::range(1, 8));
          dst = dst_surface(formats[f], w + 2 * int'(tb_rng::range(0, 3)), h + 2 * int'(tb_rng::range(0, 2)),
                            any_swizzle());
          dst = with_rect(dst, 2 * int'(tb_rng::range(0, (dst.width - w) / 2)),
                          2 * int'(tb_rng::range(0, (dst.height - h) / 2)), w, h);
          d = dst_job(variant, dst);
          d.dither = variant[0];
          d.cscd = 4'(tb_rng::range(0, 7));
          if (d.cscd == 7) begin
            d.load_coef = 1;
            d.table_addr = tables;
          end
          if (variant % 8 == 6 && w > 4) d.set_clip(0, dst.x + 2, dst.y, dst.x + w - 2, dst.y + h);
          list.push_back(d);
        end
      end

      state = new();
      foreach (list[i]) begin
        d = list[i];
        if (d.load_clut || d.load_coef) state = state.loaded(d.table_addr, d.load_clut, d.load_coef);
        d.tables = state;
        tb_ref::not_modelled = "";
        if (tb_itb_dump_pkg::tb_dump::active()) tb_itb_dump_pkg::tb_dump::capture(6000 + i, d);
        tb_ref::dst_bytes(d, 1, bytes);
        if (tb_ref::not_modelled != "") begin
          tb_run::fail($sformatf("reference model, job %0d: %s", i, tb_ref::not_modelled));
          continue;
        end
        lo = d.dst.base - 64;
        hi = d.dst.base + 64'(d.dst.stride) * 64'(d.dst.height) + 64;
        snapshot = new[hi - lo];
        no_other = new[hi - lo];
        foreach (snapshot[b]) snapshot[b] = tb_memory::rd8(lo + 64'(b));
        foreach (bytes[a]) begin
          tb_memory::wr8(a, bytes[a]);
          if (tb_itb_dump_pkg::tb_dump::active()) tb_itb_dump_pkg::tb_dump::wrote(6000 + i, a, bytes[a]);
        end
        if (tb_itb_dump_pkg::tb_dump::active())
          tb_itb_dump_pkg::tb_dump::finish(tb_run::test_name, tb_run::seed, 6000 + i, 0, i, d, lo, snapshot, no_other);
      end
    endtask

    task automatic run_dst(string name, output bit known);
      known = 1'b1;
      case (name)
        "dst_formats": test_dst_formats();
        "dst_yuv": test_dst_yuv();
        "dst_odd_edge": test_dst_odd_edge();
        "pd_rules": porter_duff(0);
        "pd_rules_a1": porter_duff(1);
        "overlap_dirs": overlap_directions(0);
        "overlap_dirs_fixed": overlap_directions(1);
        "overlap_flip_inplace": test_overlap_flip_inplace();
        "overlap_beside_copy": test_overlap_beside_copy();
        "repeat_narrow": test_repeat_narrow();
        "scale_extremes": test_scale_extremes();
        "queue_switch": test_queue_switch();
        "dst_model_cross": test_dst_model_cross();
        default: known = 1'b0;
      endcase
    endtask
