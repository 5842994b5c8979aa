// Tests of wide YUV420_2P repeat, included in tb_tests

    // A YUV420_2P source rect of sw x sh at (rx, ry) repeated unscaled (kind 0), 2:1 by
    // area (kind 1) or 1:2 by area (kind 2) across a short destination that is wider than the rect, so the rows
    // of some tiles wrap from the rect's right edge back to its left edge. Mode 1 lays
    // the source rows down a tall and narrow destination.
    function tb_desc repeat_1k_job(int mode, int sw, int sh, int rx, int ry, int kind, int wide);
      tb_desc d;
      tb_surf_t src;
      tb_surf_t dst;
      int wp;
      int hp;
      int dst_w;
      int dst_h;
      wp = (wide > 0) ? wide : sw + int'(tb_rng::range(200, 900));
      if (kind == 1 && wide == 0) wp = (sw + 1) / 2 + int'(tb_rng::range(300, 1300));
      if (kind == 2 && wide == 0) wp = 2 * sw + int'(tb_rng::range(200, 600));
      hp = ((kind == 1) ? (sh + 1) / 2 : (kind == 2) ? 2 * sh : sh) + int'(tb_rng::range(1, 4));
      src = src_surface(FMT_YUV420_2P, rx + sw + int'(tb_rng::range(0, 5)),
                        ry + sh + int'(tb_rng::range(0, 2)), src_swizzle(FMT_YUV420_2P));
      src = with_rect(src, rx, ry, sw, sh);

      source_size(mode, wp, hp, dst_w, dst_h);
      dst = surface(dst_w + 4, dst_h + 2, any_swizzle());
      dst = with_rect(dst, int'(tb_rng::range(0, 4)), int'(tb_rng::range(0, 2)), dst_w, dst_h);
      dst.premul = tb_rng::chance(50);
      d = copy_job(src, dst, mode);
      d.repeat_en = 1;
      d.csc1 = 4'(tb_rng::range(0, 6));
      if (kind == 1) begin
        d.hstep1 = 32'h0200_0000;
        d.vstep1 = 32'h0200_0000;
      end else if (kind == 2) begin
        d.hstep1 = 32'h0080_0000;
        d.vstep1 = 32'h0080_0000;
      end
      d.fix_inverses();
      return d;
    endfunction

    // Rect widths 1,025, 1,100 and 1,279 at odd and even rect x and y, heights 3, 5 and 8,
    // modes 0 and 1, unscaled and 2:1, and one 1:2 job. Then the 1,100-pixel pattern
    // across 1,920 destination pixels.
    task automatic test_repeat_yuv_1k();
      tb_desc list[$];
      int widths[3];
      int heights[3];
      int sw;
      int sh;
      int rx;
      int ry;
      int index;
      widths = '{1025, 1100, 1279};
      heights = '{3, 5, 8};
      setup(14);
      index = 0;
      for (int mode = 0; mode < 2; mode++) begin
        for (int kind = 0; kind < 2; kind++) begin
          foreach (widths[w]) begin
            sw = widths[w];
            sh = heights[(w + kind + mode) % 3];
            rx = (index % 2) + 2 * int'(tb_rng::range(0, 20));
            ry = ((index / 2) % 2) + 2 * int'(tb_rng::range(0, 2));
            list.push_back(repeat_1k_job(mode, sw, sh, rx, ry, kind, 0));
            index++;
          end
        end
      end
      list.push_back(repeat_1k_job(0, 1100, 3, 1 + 2 * int'(tb_rng::range(0, 20)), 1, 2, 0));
      run_src_jobs(14, list);
      if (tb_run::errors > 0) return;

      // The 1,100-pixel pattern at an odd and an even rect x, one job at a time for its rate
      for (int odd = 1; odd >= 0; odd--) begin
        tb_desc d;
        tb_job job;
        longint unsigned start;
        d = repeat_1k_job(0, 1100, 6, odd + 2 * int'(tb_rng::range(0, 20)), odd, 0, 1920);
        job = host_of(14).submit(14, d);
        start = vif.cycle;
        host_of(14).doorbell(14);
        host_of(14).wait_idle(14);
        $display("NOTE repeat 1100 at x %0d across %0dx%0d: %0d luma and %0d chroma bytes read, %0.2f px/clk",
                 d.src1.x, d.dst.w, d.dst.h, job.stream_read_bytes[1], job.stream_read_bytes[2],
                 real'(d.dst.w * d.dst.h) / real'(vif.cycle - start));
        if (tb_run::errors > 0) return;
      end
    endtask

    task automatic run_rep(string name, output bit known);
      known = 1'b1;
      case (name)
        "repeat_yuv_1k": test_repeat_yuv_1k();
        default: known = 1'b0;
      endcase
    endtask
