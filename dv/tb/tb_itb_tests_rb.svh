// Tests of YUV read back and narrow YUV420_2P windows, included in tb_tests

    // Probes

    // The testbench top fills these while rb_probe_on is set: the pixels leaving the pipe 2
    // unpack (the read back), the pixels entering itb_pack and the packer command of each tile
    // as x0, y0, w and h.
    static bit rb_probe_on;
    static bit [31:0] rb_probe_back[$];
    static bit [31:0] rb_probe_pack[$];
    static int rb_probe_tiles[$];

    static function void rb_probe_clear();
      rb_probe_back.delete();
      rb_probe_pack.delete();
      rb_probe_tiles.delete();
    endfunction

    // First pixel of a probed stream that differs from the model over the tile. A stream
    // that ends early or runs past the tile counts as a difference.
    function bit rb_stream_differs(tb_desc d, string stage, const ref bit [31:0] stream[$],
                                   const ref bit [31:0] expected[], input int x0, input int y0,
                                   input int w, input int h, input int first, output string msg);
      int i;
      bit [31:0] want;
      i = first;
      for (int y = y0; y < y0 + h; y++)
        for (int x = x0; x < x0 + w; x++) begin
          if (i >= stream.size()) begin
            msg = $sformatf("%s ends after %0d pixels, before pixel (%0d,%0d)", stage, i - first, x, y);
            return 1;
          end
          want = expected[(y-d.dst.y)*d.dst.w+(x-d.dst.x)];
          if (stream[i] != want) begin
            msg = $sformatf("%s pixel (%0d,%0d) expected 0x%08h actual 0x%08h", stage, x, y, want, stream[i]);
            return 1;
          end
          i++;
        end
      msg = "";
      return 0;
    endfunction

    // Run one job whose only tile reads the memory as it stands, and compare the read back
    // and the packer input with the model before the bytes are judged
    task automatic rb_run_probed(int q, tb_desc d);
      bit [31:0] back[];
      bit [31:0] image[];
      string msg;
      int x0;
      int y0;
      int w;
      int h;
      int errors_before;
      errors_before = tb_run::errors;
      tb_ref::overlay.delete();
      tb_ref::read_back(d, back);
      tb_ref::compute_image(d, image);
      rb_probe_clear();
      rb_probe_on = 1;
      run_one(q, d);
      rb_probe_on = 0;
      if (rb_probe_tiles.size() != 4) begin
        tb_run::fail($sformatf("read_back_yuv_unit: %0d tiles packed, one expected (%s)", rb_probe_tiles.size() / 4,
                               d.describe()));
        return;
      end
      x0 = rb_probe_tiles[0];
      y0 = rb_probe_tiles[1];
      w = rb_probe_tiles[2];
      h = rb_probe_tiles[3];
      if (rb_stream_differs(d, "read back at the pipe 2 unpack output", rb_probe_back, back, x0, y0, w, h, 0, msg) ||
          rb_stream_differs(d, "packer input", rb_probe_pack, image, x0, y0, w, h, 0, msg))
        tb_run::fail($sformatf("test %s seed %0d, tile at (%0d,%0d) %0dx%0d of %s: %s", tb_run::test_name,
                               tb_run::seed, x0, y0, w, h, d.describe(), msg));
      else if (tb_run::errors > errors_before)
        tb_run::note($sformatf("tile at (%0d,%0d) %0dx%0d of %s: read back and packer input agree with the model, so the bytes first differ in itb_pack",
                               x0, y0, w, h, d.describe()));
      if (rb_probe_back.size() != w * h || rb_probe_pack.size() != w * h)
        tb_run::fail($sformatf("test %s seed %0d, %s: %0d read-back and %0d packer pixels for a %0dx%0d tile",
                               tb_run::test_name, tb_run::seed, d.describe(), rb_probe_back.size(),
                               rb_probe_pack.size(), w, h));
    endtask

    // Directed read back

    // BLEND or ROP of an ARGB8888 source onto the read back of a window of w x h at
    // (x, y). The clip kind cuts nothing (0), cuts the first pair of the window (1), or
    // cuts its last pair (2).
    function tb_desc rb_job(int fmt, int mode, int x, int y, int w, int h, int clip, int rule);
      tb_desc d;
      tb_surf_t dst;
      int rows;
      rows = (fmt == FMT_YUV420_2P) ? 2 : 1;
      dst = dst_surface(fmt, 64, 40, src_swizzle(fmt));
      dst = with_rect(dst, x, y, w, h);
      dst.premul = tb_rng::chance(50);
      d = copy_job(source_for(mode, w, h, any_swizzle()), dst, mode);
      d.rule = rule;
      d.src1.premul = tb_rng::chance(50);
      d.src2_en = 1;
      d.src2_is_dst = 1;
      d.galpha = 8'(tb_rng::range(60, 255));
      d.csc2 = 4'(tb_rng::range(0, 6));
      d.cscd = tb_rng::chance(60) ? d.csc2 : 4'(tb_rng::range(0, 6));
      if (clip == 1) d.set_clip(0, x + 2, (h > 2 * rows) ? y + rows : y, x + w, y + h);
      if (clip == 2) d.set_clip(0, x, y, x + w - 2, y + h);
      return d;
    endfunction

    // One tile each: the window lies in the 32x32 tile at (32, 0) of a 64x40 surface, two
    // to five pairs wide, starting 0 to 3 pairs into the tile
    task automatic test_read_back_yuv_unit();
      int formats[2];
      int rules[5];
      int w;
      int h;
      int y;
      int clip;
      tb_desc d;
      formats = '{FMT_YUV422, FMT_YUV420_2P};
      rules = '{PD_SRC_OVER, PD_DST_OVER, PD_XOR, PD_DST_ATOP, PD_PLUS};
      tb_run::max_errors = 8;
      setup(12);
      foreach (formats[f]) begin
        for (int mode = 0; mode < 8; mode++) begin
          for (int pair = 0; pair < 4; pair++) begin
            w = 2 * int'(tb_rng::range(3, 5));
            h = 2 * int'(tb_rng::range(2, 6));
            y = (formats[f] == FMT_YUV420_2P) ? 2 * int'(tb_rng::range(0, 4)) : int'(tb_rng::range(0, 8));
            clip = (mode + pair) % 3;
            d = rb_job(formats[f], mode, 32 + 2 * pair, y, w, h, clip, rules[(mode + pair) % 5]);
            rb_run_probed(12, d);
            if (tb_run::errors >= tb_run::max_errors) return;
          end
        end

        // One ROP (S xor D), with the first pair clipped
        d = rb_job(formats[f], int'(tb_rng::range(0, 7)), 34, 2, 8, 6, 1, PD_SRC_OVER);
        d.op = OP_ROP;
        d.rop = 8'h66;
        rb_run_probed(12, d);
        if (tb_run::errors >= tb_run::max_errors) return;
      end
    endtask

    // Narrow YUV420_2P windows

    // Step s on both axes of source 1, with the source rect covering what the step asks for
    function void rb_scale_src1(tb_desc d, bit [31:0] step);
      int wp;
      int hp;
      source_size(d.mode, d.dst.w, d.dst.h, wp, hp);
      d.src1 = source_for(0, int'((64'(wp) * 64'(step) + 64'hFF_FFFF) >> 24),
                          int'((64'(hp) * 64'(step) + 64'hFF_FFFF) >> 24), any_swizzle());
      d.hstep1 = step;
      d.vstep1 = step;
      d.fix_inverses();
    endfunction

    // Windows of 2 to 8 pixels on a YUV420_2P destination at x = 0 or 2 modulo 4, copied,
    // blended over a second source or clipped, and windows cut that narrow by the surface
    // edge. Odd x and odd widths are rejected. Then serialized jobs on tiles of 8, 4 and 2
    // pixels: BLEND onto the read back under a downscaled source, with and without a clip
    // inside the tile, and a 3:1 copy from the destination surface onto itself.
    task automatic test_yuv420_narrow();
      tb_desc list[$];
      tb_desc d;
      tb_surf_t dst;
      int w;
      int h;
      int x;
      int y;
      int mode;
      bit [31:0] steps[3];
      setup(13);
      for (int width = 2; width <= 8; width += 2) begin
        for (int phase = 0; phase < 2; phase++) begin
          h = 2 * int'(tb_rng::range(1, 4));
          x = 4 * int'(tb_rng::range(0, 4)) + 2 * phase;
          y = 2 * int'(tb_rng::range(0, 3));
          mode = int'(tb_rng::range(0, 7));
          dst = dst_surface(FMT_YUV420_2P, x + width + 2 * int'(tb_rng::range(0, 3)), y + h + 2,
                            src_swizzle(FMT_YUV420_2P));
          dst.premul = tb_rng::chance(50);
          d = copy_job(source_for(mode, width, h, any_swizzle()), with_rect(dst, x, y, width, h), mode);
          d.cscd = 4'(tb_rng::range(0, 6));
          case ((width / 2 + phase) % 3)
            1: begin
              d.op = OP_BLEND;
              d.rule = PD_SRC_OVER;
              d.src1.premul = tb_rng::chance(50);
              d.src2 = source_for(mode, width, h, any_swizzle());
              d.src2_en = 1;
              d.galpha = 8'(tb_rng::range(60, 255));
            end
            2: if (width >= 4) d.set_clip(1, x + 2, y, x + width, y + h);
            default: ;
          endcase
          list.push_back(d);
        end
      end

      // The surface edge cuts a wide rect down to 2, 4, 6 and 8 pixels
      for (int width = 2; width <= 8; width += 2) begin
        dst = dst_surface(FMT_YUV420_2P, 10 + width, 8, src_swizzle(FMT_YUV420_2P));
        d = copy_job(source_for(0, 20, 6, any_swizzle()), with_rect(dst, 10, 2, 20, 6));
        d.cscd = 4'(tb_rng::range(0, 6));
        list.push_back(d);
      end

      // Serialized on tiles of 8 (step 4), 4 (step 8) and 2 (step 12)
      steps = '{32'h0400_0000, 32'h0800_0000, 32'h0C00_0000};
      foreach (steps[s]) begin
        for (int width = 2; width <= 8; width += 2) begin
          h = 2 * int'(tb_rng::range(1, 4));
          x = 2 * int'(tb_rng::range(0, 3));
          y = 2 * int'(tb_rng::range(0, 2));
          mode = int'(tb_rng::range(0, 7));
          dst = dst_surface(FMT_YUV420_2P, x + width + 4, y + h + 2, src_swizzle(FMT_YUV420_2P));
          dst.premul = tb_rng::chance(50);
          d = copy_job(source_for(mode, width, h), with_rect(dst, x, y, width, h), mode);
          rb_scale_src1(d, steps[s]);
          d.op = OP_BLEND;
          d.rule = (width == 4) ? PD_DST_ATOP : PD_SRC_OVER;
          d.src1.premul = tb_rng::chance(50);
          d.src2_en = 1;
          d.src2_is_dst = 1;
          d.galpha = 8'(tb_rng::range(60, 255));
          d.csc2 = 4'(tb_rng::range(0, 6));
          d.cscd = tb_rng::chance(60) ? d.csc2 : 4'(tb_rng::range(0, 6));
          if (width >= 6) d.set_clip(0, x + 2, y, x + width, y + h);
          list.push_back(d);
        end
      end

      // The source rect of a 3:1 copy covers the window on the same surface
      dst = dst_surface(FMT_YUV420_2P, 40, 30, src_swizzle(FMT_YUV420_2P));
      d = copy_job(with_rect(dst, 2, 2, 24, 18), with_rect(dst, 6, 4, 8, 6));
      d.src1.swz = dst.swz;
      d.hstep1 = 32'h0300_0000;
      d.vstep1 = 32'h0300_0000;
      d.fix_inverses();
      d.csc1 = 4'(tb_rng::range(1, 6));
      d.cscd = d.csc1;
      list.push_back(d);
      run_src_jobs(13, list);

      // Odd x or width on the same destination
      for (int c = 0; c < 2; c++) begin
        dst = dst_surface(FMT_YUV420_2P, 16, 8, src_swizzle(FMT_YUV420_2P));
        d = copy_job(source_for(0, 4, 4), with_rect(dst, 3 + 2 * c, 2, 4 - c, 4));
        expect_rejected(13, d, SYN_ODD_EDGE);
      end
    endtask

    // Read back over its own source

    // BLEND DST_IN onto the read back of a window of a YUV422 surface whose source 1 rect
    // lies on the same surface, up and to the left of it. The job is flagged but is no
    // translation, because it reads back a subsampled destination, so it runs as
    // serialized tiles from right to left.
    function tb_desc rb_own_source_job();
      tb_surf_t s;
      tb_desc d;
      s = make_surf(alloc(64'(194 * 48) + 64), FMT_YUV422, 80, 48, 194);
      s.swz = 8'h63;
      tb_memory::randomize_region(s.base, 64'(194 * 48));
      d = new();
      d.op = OP_BLEND;
      d.rule = PD_DST_IN;
      d.src1 = with_rect(s, 1, 11, 40, 20);
      d.src1_en = 1;
      d.src2_en = 1;
      d.src2_is_dst = 1;
      d.dst = with_rect(s, 14, 10, 40, 20);
      d.csc1 = CSC_BT709_FULL;
      d.csc2 = CSC_BT709_FULL;
      d.cscd = CSC_BT709_FULL;
      return d;
    endfunction

    // Eight jobs at a fixed 60-cycle latency, then eight at 50 to 400 cycles, each on
    // fresh data. +RB_REPEATS=<n> sets the number of jobs of each half.
    task automatic test_read_back_yuv_translation();
      int repeats;
      if (!$value$plusargs("RB_REPEATS=%d", repeats)) repeats = 8;
      setup(11);
      for (int i = 0; i < 2 * repeats; i++) begin
        tb_mem_cfg::fixed_latency = (i < repeats) ? 60 : 0;
        tb_run::note($sformatf("repeat %0d, read latency %s", i, (i < repeats) ? "60" : "50 to 400"));
        run_one(11, rb_own_source_job());
        if (tb_run::errors >= tb_run::max_errors) return;
      end
    endtask

    task automatic run_rb(string name, output bit known);
      known = 1'b1;
      case (name)
        "read_back_yuv_unit": test_read_back_yuv_unit();
        "yuv420_narrow": test_yuv420_narrow();
        "read_back_yuv_translation": test_read_back_yuv_translation();
        default: known = 1'b0;
      endcase
    endtask
