// Top-level tests of source formats, table loads and scaling, included in tb_tests

    // Jobs of a list in order. With +SRC_JOB=<n> only job n of each list runs, which
    // repeats one failing job of a seed on its own.
    task automatic run_src_jobs(int q, tb_desc list[$]);
      int only;
      tb_desc one[$];
      if ($value$plusargs("SRC_JOB=%d", only)) begin
        if (only < list.size()) one.push_back(list[only]);
        run_jobs(q, one);
      end else begin
        run_jobs(q, list);
      end
    endtask

    // Source surfaces of any format

    function int plane_align(int fmt);
      case (fmt)
        FMT_ARGB8888, FMT_YUV444: return 4;
        FMT_RGB565, FMT_ARGB1555, FMT_ARGB4444, FMT_YUV422: return 2;
        default: return 1;
      endcase
    endfunction

    // A surface with random content. Formats without alignment rules start at any byte.
    function tb_surf_t src_surface(int fmt, int width, int height, bit [7:0] swz = SWZ_ARGB,
                                   int pad = -1);
      tb_surf_t s;
      int align;
      longint unsigned bytes;
      align = plane_align(fmt);
      if (pad < 0) pad = int'(tb_rng::range(0, 24)) * align;
      s = make_surf(0, fmt, width, height, int'(row_bytes(fmt, width)) + pad);
      bytes = 64'(s.stride) * 64'(height) + 64;
      s.base = alloc(bytes + 64) + 64'(int'(tb_rng::range(0, 63 / align)) * align);
      s.swz = swz;
      s.premul = tb_rng::chance(50);
      if (bytes <= 64'h80000) tb_memory::randomize_region(s.base & ~64'h3, bytes + 4);
      if (fmt == FMT_YUV420_2P) begin
        s.stride1 = ((width + 1) / 2) * 2 + 2 * int'(tb_rng::range(0, 12));
        bytes = 64'(s.stride1) * 64'((height + 1) / 2) + 64;
        s.base1 = alloc(bytes + 64) + 64'(2 * tb_rng::range(0, 31));
        if (bytes <= 64'h80000) tb_memory::randomize_region(s.base1, bytes);
      end
      return s;
    endfunction

    function bit [7:0] src_swizzle(int fmt);
      bit [7:0] yuyv[4];
      yuyv = '{8'h1B, 8'h4E, 8'hD8, 8'h72};
      if (fmt == FMT_YUV422) return yuyv[tb_rng::range(0, 3)];
      if (fmt == FMT_YUV420_2P) return 8'(tb_rng::range(0, 1));
      return any_swizzle();
    endfunction

    function bit is_yuv(int fmt);
      return fmt == FMT_YUV444 || fmt == FMT_YUV422 || fmt == FMT_YUV420_2P;
    endfunction

    // Copy of a source of the given format onto an ARGB8888 destination rect w x h.
    // The source rect covers what the steps ask for, starting at a random offset.
    function tb_desc src_job(int fmt, int mode, int w, int h, bit [31:0] hstep = STEP_ONE,
                             bit [31:0] vstep = STEP_ONE);
      tb_desc d;
      tb_surf_t src;
      tb_surf_t dst;
      int wp;
      int hp;
      int sw;
      int sh;
      int ox;
      int oy;
      source_size(mode, w, h, wp, hp);
      sw = int'((64'(wp) * 64'(hstep) + 64'hFF_FFFF) >> 24);
      sh = int'((64'(hp) * 64'(vstep) + 64'hFF_FFFF) >> 24);
      if (sw < 1) sw = 1;
      if (sh < 1) sh = 1;
      ox = int'(tb_rng::range(0, 13));
      oy = int'(tb_rng::range(0, 3));
      src = src_surface(fmt, sw + ox + int'(tb_rng::range(0, 5)), sh + oy + int'(tb_rng::range(0, 2)),
                        src_swizzle(fmt));
      src = with_rect(src, ox, oy, sw, sh);
      dst = surface(w + 4, h + 2, any_swizzle());
      dst = with_rect(dst, int'(tb_rng::range(0, 4)), int'(tb_rng::range(0, 2)), w, h);
      dst.premul = tb_rng::chance(70);
      d = copy_job(src, dst, mode);
      d.hstep1 = hstep;
      d.vstep1 = vstep;
      d.fix_inverses();
      d.brush_fg = tb_rng::word();
      d.brush_bg = tb_rng::word();
      if (is_yuv(fmt)) d.csc1 = 4'(tb_rng::range(0, 6));
      return d;
    endfunction

    // The same job blended SRC_OVER onto a second ARGB8888 source
    function tb_desc src_over(tb_desc d);
      d.op = OP_BLEND;
      d.rule = PD_SRC_OVER;
      d.src2 = source_for(d.mode, d.dst.w, d.dst.h, any_swizzle());
      d.src2.premul = tb_rng::chance(50);
      d.src2_en = 1;
      d.galpha = tb_rng::chance(50) ? 8'hFF : 8'(tb_rng::range(0, 255));
      return d;
    endfunction

    // Table blocks

    // Windowed sinc with 8 fraction bits, every phase summing to 256 after rounding
    function void sinc_taps(int taps, int centre, int phase, real sharpen, ref int coef[]);
      real value[];
      real total;
      real t;
      real pi;
      int sum;
      int peak;
      pi = 3.14159265358979;
      coef = new[taps];
      value = new[taps];
      total = 0;
      for (int k = 0; k < taps; k++) begin
        t = (real'(k - centre) - real'(phase) / 64.0) * sharpen;
        value[k] = (t == 0.0) ? 1.0 : $sin(pi * t) / (pi * t);
        value[k] *= 0.54 + 0.46 * $cos(pi * (real'(k - centre) - real'(phase) / 64.0) / real'(taps / 2 + 1));
        total += value[k];
      end
      sum = 0;
      peak = 0;
      for (int k = 0; k < taps; k++) begin
        coef[k] = int'($floor(256.0 * value[k] / total + 0.5));
        sum += coef[k];
        if (coef[k] > coef[peak]) peak = k;
      end
      coef[peak] += 256 - sum;
    endfunction

    // Coefficient kinds: 0 identity (the sample at or left of the centre), 1 windowed sinc,
    // 2 sharpened sinc whose lobes ring and clamp, 3 random taps over the whole range
    function int coef_value(int kind, int taps, int centre, int phase, int k);
      int coef[];
      case (kind)
        0: return (k == centre) ? 256 : 0;
        1: begin
          sinc_taps(taps, centre, phase, 1.0, coef);
          return coef[k];
        end
        2: begin
          sinc_taps(taps, centre, phase, 1.6, coef);
          return coef[k] * 3 / 2;
        end
        default: return int'(tb_rng::range(0, 1023)) - 512;
      endcase
    endfunction

    // A 256-byte aligned table block with a random CLUT, coefficients of one kind and
    // a random custom CSC. Bits [15:10] of the taps carry junk, which the engine ignores.
    function longint unsigned table_block(int coef_kind = 1);
      longint unsigned addr;
      bit [15:0] half;
      addr = (alloc(64'(TBL_BYTES) + 256) + 255) & ~64'hFF;
      for (int i = 0; i < 256; i++) tb_memory::wr32(addr + TBL_CLUT + 64'(4 * i), tb_rng::word());
      for (int p = 0; p < PHASES; p++) begin
        for (int k = 0; k < HTAPS; k++) begin
          half = {6'(tb_rng::range(0, 63)), 10'(coef_value(coef_kind, HTAPS, 3, p, k))};
          tb_memory::wr8(addr + TBL_HCOEF + 64'(16 * p + 2 * k), half[7:0]);
          tb_memory::wr8(addr + TBL_HCOEF + 64'(16 * p + 2 * k + 1), half[15:8]);
        end
        for (int k = 0; k < VTAPS; k++) begin
          half = {6'(tb_rng::range(0, 63)), 10'(coef_value(coef_kind, VTAPS, 1, p, k))};
          tb_memory::wr8(addr + TBL_VCOEF + 64'(8 * p + 2 * k), half[7:0]);
          tb_memory::wr8(addr + TBL_VCOEF + 64'(8 * p + 2 * k + 1), half[15:8]);
        end
      end
      for (int i = 0; i < 9; i++) begin
        half = 16'(int'(tb_rng::range(0, 24000)) - 12000);
        if (i % 4 == 0) half = 16'(int'(tb_rng::range(6000, 11000)));
        tb_memory::wr8(addr + TBL_CSC_M + 64'(2 * i), half[7:0]);
        tb_memory::wr8(addr + TBL_CSC_M + 64'(2 * i + 1), half[15:8]);
      end
      for (int i = 0; i < 3; i++) begin
        half = 16'(int'(tb_rng::range(0, 200)) - 40);
        tb_memory::wr8(addr + TBL_CSC_P + 64'(2 * i), half[7:0]);
        tb_memory::wr8(addr + TBL_CSC_P + 64'(2 * i + 1), half[15:8]);
        half = 16'(int'(tb_rng::range(0, 96)) - 32);
        tb_memory::wr8(addr + TBL_CSC_Q + 64'(2 * i), half[7:0]);
        tb_memory::wr8(addr + TBL_CSC_Q + 64'(2 * i + 1), half[15:8]);
      end
      return addr;
    endfunction

    function void load_tables(tb_desc d, bit clut, bit coef, int coef_kind = 1);
      d.table_addr = table_block(coef_kind);
      d.load_clut = clut;
      d.load_coef = coef;
    endfunction

    // Formats

    task automatic test_src_formats_rgb();
      tb_desc list[$];
      tb_desc d;
      int formats[7];
      bit [31:0] steps[4];
      formats = '{FMT_ARGB8888, FMT_RGB888, FMT_RGB565, FMT_ARGB1555, FMT_ARGB4444, FMT_A8, FMT_A1};
      steps = '{STEP_ONE, 32'h0200_0000, 32'h0180_0000, 32'h0080_0000};
      setup(1);
      foreach (formats[f]) begin
        list.push_back(src_job(formats[f], 0, int'(tb_rng::range(9, 40)), int'(tb_rng::range(3, 20))));
        list.push_back(src_job(formats[f], int'(tb_rng::range(1, 7)), int'(tb_rng::range(9, 40)),
                               int'(tb_rng::range(3, 20))));
        d = src_job(formats[f], int'(tb_rng::range(0, 7)), int'(tb_rng::range(9, 40)), int'(tb_rng::range(3, 20)),
                    steps[tb_rng::range(1, 3)], steps[tb_rng::range(0, 3)]);
        list.push_back(src_over(d));
        d = src_job(formats[f], 0, int'(tb_rng::range(9, 40)), int'(tb_rng::range(3, 20)));
        d.src1.premul = !d.src1.premul;
        list.push_back(src_over(d));
      end
      run_src_jobs(1, list);
    endtask

    task automatic test_src_formats_mono();
      tb_desc list[$];
      tb_desc d;
      int formats[4];
      formats = '{FMT_MONO1, FMT_MONO2, FMT_MONO4, FMT_MONO8};
      setup(2);
      foreach (formats[f]) begin
        for (int mode = 0; mode < 8; mode += 3)
          list.push_back(src_job(formats[f], mode, int'(tb_rng::range(5, 45)), int'(tb_rng::range(2, 20))));
        d = src_job(formats[f], int'(tb_rng::range(0, 7)), int'(tb_rng::range(9, 40)), int'(tb_rng::range(3, 20)),
                    32'h0200_0000, 32'h0180_0000);
        list.push_back(src_over(d));
        d = src_job(formats[f], 0, int'(tb_rng::range(9, 40)), int'(tb_rng::range(3, 20)), 32'h0080_0000,
                    32'h0200_0000);
        d.brush_fg[31:24] = 8'(tb_rng::range(0, 255));
        list.push_back(src_over(d));
      end
      run_src_jobs(2, list);
    endtask

    task automatic test_src_clut();
      tb_desc list[$];
      tb_desc d;
      setup(3);
      d = src_job(FMT_CLUT8, 0, 37, 13);
      load_tables(d, 1, 0);
      list.push_back(d);
      for (int mode = 1; mode < 8; mode += 2)
        list.push_back(src_job(FMT_CLUT8, mode, int'(tb_rng::range(5, 45)), int'(tb_rng::range(2, 20))));
      d = src_over(src_job(FMT_CLUT8, 2, 30, 17, 32'h0200_0000, 32'h0200_0000));
      load_tables(d, 1, 0);
      list.push_back(d);
      list.push_back(src_over(src_job(FMT_CLUT8, 0, 40, 9, 32'h0180_0000, STEP_ONE)));
      run_src_jobs(3, list);
    endtask

    task automatic test_src_formats_yuv();
      tb_desc list[$];
      tb_desc d;
      int formats[3];
      formats = '{FMT_YUV444, FMT_YUV422, FMT_YUV420_2P};
      setup(5);
      foreach (formats[f]) begin
        for (int mode = 0; mode < 8; mode += 3)
          list.push_back(src_job(formats[f], mode, int'(tb_rng::range(5, 45)), int'(tb_rng::range(2, 20))));
        d = src_job(formats[f], int'(tb_rng::range(0, 7)), int'(tb_rng::range(9, 40)), int'(tb_rng::range(3, 20)),
                    32'h0200_0000, 32'h0200_0000);
        list.push_back(src_over(d));
        d = src_job(formats[f], 0, int'(tb_rng::range(9, 40)), int'(tb_rng::range(3, 20)), 32'h0080_0000,
                    32'h0180_0000);
        list.push_back(src_over(d));
      end
      run_src_jobs(5, list);
    endtask

    // Mono-1 at a bit offset with a stride that is no multiple of 32 bytes, to ARGB8888 and RGB565
    task automatic test_src_mono1_offset();
      tb_desc list[$];
      tb_desc d;
      int offsets[4];
      int dst_fmt;
      offsets = '{3, 5, 13, 22};
      setup(6);
      foreach (offsets[i]) begin
        for (int k = 0; k < 2; k++) begin
          d = src_job(FMT_MONO1, (i == 3) ? 1 : 0, 43, 9);
          d.src1 = src_surface(FMT_MONO1, 80, 60, SWZ_ARGB, 0);
          d.src1.stride = 45 + 2 * i;
          d.src1 = with_rect(d.src1, offsets[i], 1 + i, (i == 3) ? 9 : 43, (i == 3) ? 43 : 9);
          tb_memory::randomize_region(d.src1.base & ~64'h3, 64'(d.src1.stride) * 60 + 8);
          dst_fmt = k ? FMT_RGB565 : FMT_ARGB8888;
          d.dst = make_surf(alloc(240 * 14 + 64), dst_fmt, 60, 14, (k ? 120 : 240) + 6 * k);
          tb_memory::randomize_region(d.dst.base, 64'(d.dst.stride) * 14);
          d.dst = with_rect(d.dst, 1 + i, 2, 43, 9);
          d.dither = k && i[0];
          list.push_back(d);
        end
      end
      run_src_jobs(6, list);
    endtask

    // Two-plane 4:2:0 with odd rect offsets under a destination x range that crosses 512,
    // so a chroma pair serves pixels on both sides of a slice edge
    task automatic test_src_yuv420_split();
      tb_desc list[$];
      tb_desc d;
      int odd_x[3];
      odd_x = '{301, 1, 77};
      setup(8);
      foreach (odd_x[i]) begin
        d = src_job(FMT_YUV420_2P, 0, 400, 5);
        d.src1 = with_rect(src_surface(FMT_YUV420_2P, 800, 12, 8'(i % 2)), odd_x[i], 2 * i + 1, 400, 5);
        d.dst = with_rect(surface(1000, 8), 511 - 2 * i - (i == 2 ? 200 : 0), 1, 400, 5);
        d.csc1 = 4'(CSC_BT601_LIMIT + i);
        list.push_back(d);
      end

      // Scaled, and rotated so that the source columns cross the slice edge
      d = src_job(FMT_YUV420_2P, 0, 300, 6, 32'h0180_0000, 32'h0180_0000);
      d.src1 = with_rect(src_surface(FMT_YUV420_2P, 480, 14, 8'h1), 3, 1, 451, 9);
      d.dst = with_rect(surface(720, 8), 360, 1, 300, 6);
      list.push_back(d);
      d = src_job(FMT_YUV420_2P, 3, 530, 3);
      d.src1 = with_rect(src_surface(FMT_YUV420_2P, 8, 540, 8'h0), 1, 3, 3, 530);
      d.dst = with_rect(surface(560, 5), 5, 1, 530, 3);
      list.push_back(d);
      run_src_jobs(8, list);
    endtask

    // Every CSC preset and the custom matrix on every YUV format
    task automatic test_src_csc();
      tb_desc list[$];
      tb_desc d;
      tb_desc other;
      int formats[3];
      formats = '{FMT_YUV444, FMT_YUV422, FMT_YUV420_2P};
      setup(9);
      foreach (formats[f]) begin
        for (int code = CSC_NONE; code <= CSC_CUSTOM; code++) begin
          d = src_job(formats[f], 0, int'(tb_rng::range(16, 40)), int'(tb_rng::range(4, 12)));
          d.csc1 = 4'(code);
          d.src1.premul = 1;
          d.dst.premul = 1;
          if (code == CSC_CUSTOM && f == 0) load_tables(d, 0, 1);
          list.push_back(d);
        end
      end

      // The second source converts with CSC2
      d = src_over(src_job(FMT_YUV422, 0, 24, 10));
      other = src_job(FMT_YUV420_2P, 0, 24, 10);
      d.src2 = other.src1;
      d.csc2 = CSC_BT709_FULL;
      list.push_back(d);
      run_src_jobs(9, list);
    endtask

    // The read back of a YUV destination converts with CSC2
    task automatic test_src_csc_read_back();
      tb_desc list[$];
      tb_desc d;
      setup(9);
      d = src_job(FMT_ARGB8888, 0, 24, 8);
      d.src2_en = 1;
      d.src2_is_dst = 1;
      d.rule = PD_DST_OVER;
      d.dst = with_rect(src_surface(FMT_YUV444, 30, 10, 8'hE4, 0), 2, 1, 24, 8);
      d.csc2 = CSC_BT2020_LIMIT;
      d.cscd = CSC_BT2020_LIMIT;
      list.push_back(d);
      run_src_jobs(9, list);
    endtask

    // Polyphase filtering

    function tb_desc poly_job(int fmt, int w, int h, bit [31:0] hstep, bit [31:0] vstep, bit [1:0] poly,
                              int coef_kind, int mode = 0);
      tb_desc d;
      d = src_job(fmt, mode, w, h, hstep, vstep);
      d.filt = {2'b00, poly};
      load_tables(d, fmt == FMT_CLUT8, 1, coef_kind);

      // Random taps give colours above alpha, which a straight destination turns into
      // saturated values that no double-precision check can hold to 2 LSB
      if (coef_kind == 3) d.dst.premul = 1;
      return d;
    endfunction

    task automatic test_src_poly();
      tb_desc list[$];
      bit [31:0] steps[4];
      steps = '{32'h0080_0000, STEP_ONE, 32'h0180_0000, 32'h0200_0000};
      setup(10);
      for (int kind = 0; kind < 3; kind++)
        foreach (steps[i]) begin
          list.push_back(poly_job(FMT_ARGB8888, int'(tb_rng::range(12, 40)), int'(tb_rng::range(6, 20)),
                                  steps[i], steps[3 - i], 2'b11, kind));
          list.push_back(poly_job(FMT_ARGB8888, 33, 9, steps[i], STEP_ONE, 2'b01, kind,
                                  int'(tb_rng::range(0, 7))));
          list.push_back(poly_job(FMT_ARGB8888, 9, 33, STEP_ONE, steps[i], 2'b10, kind));
        end

      // Area on one axis and polyphase on the other, and random taps that clamp
      list.push_back(poly_job(FMT_ARGB8888, 30, 20, 32'h0200_0000, 32'h0180_0000, 2'b01, 1));
      list.push_back(poly_job(FMT_ARGB8888, 30, 20, 32'h0180_0000, 32'h0080_0000, 2'b10, 2));
      list.push_back(poly_job(FMT_ARGB8888, 30, 20, 32'h0133_3333, 32'h00C0_0000, 2'b11, 3));
      list.push_back(src_over(poly_job(FMT_YUV420_2P, 40, 16, 32'h0180_0000, 32'h0180_0000, 2'b11, 2)));
      run_src_jobs(10, list);
    endtask

    // 16x upscale of one-pixel-wide and one-line surfaces through the polyphase filter,
    // with outputs crossing tile and slice edges
    task automatic test_src_poly_16x();
      tb_desc list[$];
      tb_desc d;
      setup(11);
      d = poly_job(FMT_ARGB8888, 16, 600, 32'h0010_0000, 32'h0010_0000, 2'b11, 2);
      d.src1 = with_rect(src_surface(FMT_ARGB8888, 3, 40), 1, 1, 1, 38);
      d.dst = with_rect(surface(20, 610), 3, 4, 16, 600);
      list.push_back(d);
      d = poly_job(FMT_ARGB8888, 600, 16, 32'h0010_0000, 32'h0010_0000, 2'b11, 1);
      d.src1 = with_rect(src_surface(FMT_ARGB8888, 40, 3), 2, 2, 38, 1);
      d.dst = with_rect(surface(620, 18), 7, 1, 600, 16);
      list.push_back(d);
      d = poly_job(FMT_ARGB8888, 16, 16, 32'h0010_0000, 32'h0010_0000, 2'b11, 1);
      d.src1 = with_rect(src_surface(FMT_ARGB8888, 3, 3), 1, 1, 1, 1);
      list.push_back(d);
      d = poly_job(FMT_ARGB8888, 64, 48, 32'h0010_0000, 32'h0010_0000, 2'b11, 2, 1);
      d.src1 = with_rect(src_surface(FMT_ARGB8888, 5, 6), 2, 1, 3, 4);
      list.push_back(d);
      run_src_jobs(11, list);
    endtask

    // Table loads in ring order

    // CLUT8 and polyphase jobs that each load their own tables
    function void table_jobs(ref tb_desc list[$], input int count);
      tb_desc d;
      for (int i = 0; i < count; i++) begin
        d = src_job(FMT_CLUT8, int'(tb_rng::range(0, 7)), int'(tb_rng::range(8, 40)), int'(tb_rng::range(3, 16)));
        load_tables(d, 1, 0);
        list.push_back(d);
      end
      for (int i = 0; i < count; i++)
        list.push_back(poly_job(FMT_ARGB8888, int'(tb_rng::range(8, 40)), int'(tb_rng::range(3, 16)),
                                32'h0180_0000, 32'h0140_0000, 2'b11, 1 + i % 3));
      for (int i = 0; i < count; i++) begin
        d = poly_job(FMT_CLUT8, int'(tb_rng::range(8, 40)), int'(tb_rng::range(3, 16)), 32'h0100_0000 + 32'(i) * 32'h0020_0000,
                     32'h00C0_0000, 2'b11, 1 + i % 3);
        list.push_back(d);
      end
    endfunction

    task automatic test_src_tables_seq();
      tb_desc first[$];
      tb_desc second[$];
      setup(3);
      setup(13);
      table_jobs(first, 3);
      run_src_jobs(3, first);
      if (tb_run::errors > 0) return;
      first.delete();
      table_jobs(first, 4);
      table_jobs(second, 4);
      fork
        run_src_jobs(3, first);
        run_src_jobs(13, second);
      join
    endtask

    // More than 16 loads on one queue while another queue keeps using its own CLUT,
    // loaded once, so a bank tag that wraps its load number must not match
    task automatic test_src_tables_wrap();
      tb_desc busy[$];
      tb_desc resident[$];
      tb_desc d;
      setup(4);
      setup(14);
      d = src_job(FMT_CLUT8, 0, 32, 8);
      load_tables(d, 1, 1);
      run_one(14, d);
      for (int i = 0; i < 20; i++) begin
        d = src_job(FMT_CLUT8, 0, int'(tb_rng::range(16, 40)), int'(tb_rng::range(4, 10)));
        load_tables(d, 1, i % 4 == 0);
        if (i % 4 == 0) d.filt = 4'b0011;
        d.hstep1 = (i % 4 == 0) ? 32'h0180_0000 : STEP_ONE;
        d.fix_inverses();
        busy.push_back(d);
      end
      for (int i = 0; i < 8; i++) begin
        d = src_job(FMT_CLUT8, int'(tb_rng::range(0, 7)), int'(tb_rng::range(16, 40)), int'(tb_rng::range(4, 10)),
                    32'h0140_0000, STEP_ONE);
        d.filt = 4'b0001;
        resident.push_back(d);
      end
      fork
        run_src_jobs(4, busy);
        begin
          foreach (resident[i]) begin
            repeat (tb_rng::range(500, 3000)) @(posedge vif.clk);
            run_one(14, resident[i]);
          end
        end
      join

      // Both queues again, the busy one without loading
      busy.delete();
      repeat (2) busy.push_back(src_job(FMT_CLUT8, 0, 24, 6));
      busy.push_back(src_job(FMT_CLUT8, 0, 24, 6));
      run_src_jobs(4, busy);
      run_one(14, src_job(FMT_CLUT8, 0, 24, 6));
    endtask

    // Illegal descriptors of formats, CSC codes and polyphase steps
    task automatic test_src_illegal();
      tb_desc d;
      tb_desc other;
      tb_desc list[$];
      setup(12);
      for (int fmt = 15; fmt < 32; fmt += 4) begin
        d = src_job(FMT_ARGB8888, 0, 8, 8);
        d.src1.fmt = fmt;
        expect_rejected(12, d, SYN_BAD_FORMAT);
      end
      d = src_job(FMT_YUV422, 0, 8, 8);
      d.csc1 = 4'(tb_rng::range(8, 15));
      expect_rejected(12, d, SYN_BAD_FORMAT);
      d = src_over(src_job(FMT_ARGB8888, 0, 8, 8));
      other = src_job(FMT_YUV420_2P, 0, 8, 8);
      d.src2 = other.src1;
      d.csc2 = 4'hF;
      expect_rejected(12, d, SYN_BAD_FORMAT);
      d = poly_job(FMT_ARGB8888, 8, 8, 32'h0200_0001, STEP_ONE, 2'b01, 1);
      expect_rejected(12, d, SYN_BAD_POLYPHASE);
      d = poly_job(FMT_CLUT8, 8, 8, STEP_ONE, 32'h0400_0000, 2'b10, 1);
      expect_rejected(12, d, SYN_BAD_POLYPHASE);
      d = src_job(FMT_YUV444, 0, 8, 8);
      d.src1.swz = 8'h55;
      expect_rejected(12, d, SYN_BAD_SWIZZLE);
      d = src_job(FMT_YUV422, 0, 8, 8);
      d.src1.swz = 8'hE5;
      expect_rejected(12, d, SYN_BAD_SWIZZLE);
      d = src_job(FMT_RGB565, 0, 8, 8);
      d.src1.base |= 64'h1;
      expect_rejected(12, d, SYN_BAD_GEOMETRY);
      d = src_job(FMT_YUV444, 0, 8, 8);
      d.src1.stride += 2;
      expect_rejected(12, d, SYN_BAD_GEOMETRY);
      d = src_job(FMT_YUV420_2P, 0, 8, 8);
      d.src1.base1 |= 64'h1;
      expect_rejected(12, d, SYN_BAD_GEOMETRY);
      d = src_job(FMT_YUV420_2P, 0, 8, 8);
      d.src1.stride1 += 1;
      expect_rejected(12, d, SYN_BAD_GEOMETRY);

      // Legal look-alikes: step 2.0 exactly with polyphase, junk CSC on an RGB source,
      // an unused polyphase bit on an unscaled axis, a YUV420 luma plane at an odd address
      d = poly_job(FMT_ARGB8888, 8, 8, 32'h0200_0000, 32'h0200_0000, 2'b11, 1);
      list.push_back(d);
      d = src_job(FMT_RGB565, 0, 8, 8);
      d.csc1 = 4'hB;
      list.push_back(d);
      d = src_job(FMT_ARGB8888, 0, 8, 8, STEP_ONE, 32'h0400_0000);
      d.filt = 4'b0001;
      list.push_back(d);
      d = src_job(FMT_YUV420_2P, 0, 8, 8);
      d.src1.base |= 64'h1;
      d.src1.stride |= 1;
      list.push_back(d);
      run_src_jobs(12, list);
    endtask

    // The reference model alone over jobs of every source format, with each expected
    // image stored as if the engine had written it. With +DUMP_DIR the jobs are dumped
    // for the NumPy model, which checks the reference model without any RTL.
    task automatic test_src_model_cross();
      tb_desc list[$];
      tb_desc d;
      tb_tables state;
      bit [31:0] expected[];
      bit [7:0] snapshot[];
      bit no_other[];
      longint unsigned lo;
      longint unsigned hi;
      longint unsigned addr;
      int formats[15];
      formats = '{FMT_ARGB8888, FMT_RGB888, FMT_RGB565, FMT_ARGB1555, FMT_ARGB4444, FMT_A8, FMT_A1, FMT_MONO1,
                  FMT_MONO2, FMT_MONO4, FMT_MONO8, FMT_CLUT8, FMT_YUV444, FMT_YUV422, FMT_YUV420_2P};
      foreach (formats[f]) begin
        d = src_job(formats[f], int'(tb_rng::range(0, 7)), int'(tb_rng::range(5, 40)), int'(tb_rng::range(2, 20)));
        if (f == 11) load_tables(d, 1, 1);
        list.push_back(d);
        list.push_back(src_over(src_job(formats[f], int'(tb_rng::range(0, 7)), int'(tb_rng::range(5, 40)),
                                        int'(tb_rng::range(2, 20)), 32'h0200_0000, 32'h0180_0000)));
        list.push_back(src_job(formats[f], 0, int'(tb_rng::range(5, 40)), int'(tb_rng::range(2, 20)), 32'h0080_0000,
                               32'h0300_0000));
      end
      for (int code = CSC_NONE; code <= CSC_CUSTOM; code++)
        for (int f = 12; f < 15; f++) begin
          d = src_job(formats[f], 0, int'(tb_rng::range(16, 40)), int'(tb_rng::range(4, 12)));
          d.csc1 = 4'(code);
          d.src1.premul = 1;
          d.dst.premul = 1;
          list.push_back(d);
        end
      for (int kind = 0; kind < 4; kind++) begin
        list.push_back(poly_job(FMT_ARGB8888, 30, 12, 32'h0080_0000, 32'h0180_0000, 2'b11, kind));
        list.push_back(poly_job(FMT_ARGB8888, 20, 17, 32'h0200_0000, 32'h0133_3333, 2'b11, kind,
                                int'(tb_rng::range(0, 7))));
        list.push_back(poly_job(FMT_YUV420_2P, 24, 12, 32'h0010_0000, 32'h0200_0000, 2'b01, kind));
      end

      state = new();
      foreach (list[i]) begin
        d = list[i];
        if (d.load_clut || d.load_coef) state = state.loaded(d.table_addr, d.load_clut, d.load_coef);
        d.tables = state;
        tb_ref::not_modelled = "";
        if (tb_itb_dump_pkg::tb_dump::active()) tb_itb_dump_pkg::tb_dump::capture(5000 + i, d);
        tb_ref::compute(d, expected);
        if (tb_ref::not_modelled != "") begin
          tb_run::fail($sformatf("reference model, job %0d: %s", i, tb_ref::not_modelled));
          continue;
        end
        lo = d.dst.base - 64;
        hi = d.dst.base + 64'(d.dst.stride) * 64'(d.dst.height) + 64;
        snapshot = new[hi - lo];
        no_other = new[hi - lo];
        foreach (snapshot[b]) snapshot[b] = tb_memory::rd8(lo + 64'(b));
        for (int y = 0; y < d.dst.h; y++)
          for (int x = 0; x < d.dst.w; x++)
            if (tb_ref::in_window(d, d.dst.x + x, d.dst.y + y))
              for (int b = 0; b < 4; b++) begin
                addr = d.dst.base + 64'(d.dst.y + y) * 64'(d.dst.stride) + 64'(d.dst.x + x) * 4 + 64'(b);
                tb_memory::wr8(addr, expected[y*d.dst.w+x][b*8+:8]);
                if (tb_itb_dump_pkg::tb_dump::active()) tb_itb_dump_pkg::tb_dump::wrote(5000 + i, addr, expected[y*d.dst.w+x][b*8+:8]);
              end
        if (tb_itb_dump_pkg::tb_dump::active())
          tb_itb_dump_pkg::tb_dump::finish(tb_run::test_name, tb_run::seed, 5000 + i, 0, i, d, lo, snapshot, no_other);
      end
    endtask

    // Throughput and latency

    // 90-degree rotation with 2:1 downscale onto 1280x720 from two-plane 4:2:0
    function tb_desc rotate_420(int src_x, int dst_x);
      tb_surf_t src;
      tb_surf_t dst;
      tb_desc d;
      src = make_surf(alloc(64'(1440 + 32) * 2560), FMT_YUV420_2P, 1440 + 32, 2560, 1440 + 32);
      src.base1 = alloc(64'(1440 + 32) * 1280);
      src.stride1 = 1440 + 32;
      src.swz = 8'h0;
      dst = make_surf(alloc(64'(1280 + 32) * 4 * 720), FMT_ARGB8888, 1280 + 32, 720);
      d = copy_job(with_rect(src, src_x, 0, 1440, 2560), with_rect(dst, dst_x, 0, 1280, 720), 1);
      d.hstep1 = 32'h0200_0000;
      d.vstep1 = 32'h0200_0000;
      d.fix_inverses();
      d.csc1 = CSC_BT709_LIMIT;
      return d;
    endfunction

    task automatic test_perf_rotate_420();
      tb_mem_cfg::no_backpressure(200);
      setup(0);
      measure_rate("rot90_down2_yuv420", 0, rotate_420(0, 0), 2.8, "");
    endtask

    task automatic test_perf_rotate_420_unaligned();
      tb_mem_cfg::no_backpressure(200);
      setup(0);
      measure_rate("rot90_down2_yuv420_unaligned_x", 0, rotate_420(5, 7), 2.8, "");
    endtask

    // Longest run of cycles without a write burst while the flag is set
    longint unsigned write_gap;
    bit watching;

    task automatic watch_write_gap();
      longint unsigned seen;
      longint unsigned quiet;
      bit started;
      seen = tb_scoreboard::write_bursts;
      quiet = 0;
      started = 0;
      write_gap = 0;
      while (watching) begin
        @(posedge vif.clk);
        if (tb_scoreboard::write_bursts != seen) begin
          if (started && quiet > write_gap) write_gap = quiet;
          started = 1;
          quiet = 0;
          seen = tb_scoreboard::write_bursts;
        end else begin
          quiet++;
        end
      end
    endtask

    function tb_desc video_copy(bit yuv);
      tb_desc d;
      d = src_job(yuv ? FMT_YUV420_2P : FMT_ARGB8888, 0, 256, 64);
      d.dst = with_rect(surface(256, 64, SWZ_ARGB, 0), 0, 0, 256, 64);
      d.csc1 = yuv ? 4'(CSC_BT601_LIMIT) : 4'(CSC_NONE);
      d.src1.premul = 1;
      d.fence_waive = 1;
      return d;
    endfunction

    task automatic run_gap(string name, int jobs, bit video, bit ui, output longint unsigned gap,
                           output real rate);
      tb_desc first[$];
      tb_desc second[$];
      longint unsigned start;
      repeat (jobs) begin
        if (video) first.push_back(video_copy(1));
        if (ui) second.push_back(video_copy(0));
      end
      watching = 1;
      start = vif.cycle;
      fork
        watch_write_gap();
        begin
          if (video && ui) begin
            fork
              run_src_jobs(2, first);
              run_src_jobs(7, second);
            join_any
            watching = 0;
            wait fork;
          end else begin
            if (video) run_src_jobs(2, first);
            if (ui) run_src_jobs(7, second);
            watching = 0;
          end
        end
      join
      gap = write_gap;
      rate = real'(64'(jobs) * 256 * 64 * (64'(video) + 64'(ui))) / real'(vif.cycle - start);
      $display("  %s: %0.2f px/clk, longest write gap %0d cycles", name, rate, gap);
    endtask

    // A 4:2:0 queue and an ARGB8888 queue taking turns must not drain a pipe at each switch.
    // A drain would show as a gap in the writes of at least one read latency (200 cycles).
    // The jobs waive the fence, and the gap is taken only while both queues have work.
    task automatic test_perf_alternate_420();
      longint unsigned gap_video;
      longint unsigned gap_ui;
      longint unsigned gap_both;
      real rate_video;
      real rate_ui;
      real rate_both;
      tb_mem_cfg::no_backpressure(200);
      setup(2, 3);
      setup(7, 3);
      run_gap("ARGB8888 alone", 6, 0, 1, gap_ui, rate_ui);
      run_gap("4:2:0 alone", 6, 1, 0, gap_video, rate_video);
      run_gap("alternating", 10, 1, 1, gap_both, rate_both);
      $display("PERF alternate_420_argb_rate %0.2f px/clk (alone %0.2f and %0.2f)", rate_both, rate_video,
               rate_ui);
      $display("PERF alternate_420_argb_write_gap %0d cycles target 200%s", gap_both,
               perf_verdict(gap_both < 200));
      if (gap_both >= 200)
        tb_run::fail($sformatf("write gap of %0d cycles between the alternating queues", gap_both));
    endtask

    // A real-time doorbell while the other queues run 1/16 downscales of CLUT8, mono-1, A8
    // and ARGB8888 sources. The sources are never written, so they read the address pattern.
    // The sources hold 128 KB to 256 KB, so every background queue stays busy through the
    // doorbells. Mono-1 gets fewer bytes because its unpack time grows with pixels.
    function tb_desc background_job(int kind);
      tb_surf_t src;
      tb_desc d;
      int formats[4];
      int widths[4];
      int heights[4];
      formats = '{FMT_CLUT8, FMT_MONO1, FMT_A8, FMT_ARGB8888};
      widths = '{1024, 4096, 1024, 512};
      heights = '{256, 256, 256, 128};
      src = make_surf(0, formats[kind], widths[kind], heights[kind], int'(row_bytes(formats[kind], widths[kind])));
      src.base = alloc(64'(src.stride) * 64'(heights[kind]));
      d = copy_job(src, with_rect(surface(widths[kind] / 16, heights[kind] / 16, SWZ_ARGB, 0), 0, 0,
                                  widths[kind] / 16, heights[kind] / 16));
      d.hstep1 = 32'h1000_0000;
      d.vstep1 = 32'h1000_0000;
      d.fix_inverses();
      d.brush_fg = tb_rng::word();
      d.brush_bg = tb_rng::word();
      if (formats[kind] == FMT_CLUT8) load_tables(d, 1, 0);
      return d;
    endfunction

    task automatic test_perf_rt_latency_src();
      int rt_q;
      int busy;
      tb_job rt_job;
      tb_job background[$];
      longint unsigned rung;
      longint unsigned worst_desc;
      longint unsigned worst_surface;
      bit started;
      rt_q = 4;
      worst_desc = 0;
      worst_surface = 0;
      tb_mem_cfg::no_backpressure(200);
      for (int q = 0; q < QUEUES; q++) setup(q, 2, (q == rt_q) ? 4 : 1, q == rt_q);
      for (int q = 0; q < QUEUES; q++) begin
        if (q == rt_q) continue;
        background.push_back(host_of(q).submit(q, background_job(q % 4)));
        host_of(q).doorbell(q);
      end
      do begin
        repeat (100) @(posedge vif.clk);
        started = 1;
        foreach (background[i]) if (background[i].first_read_cycle == 0) started = 0;
      end while (!started && tb_run::errors == 0);

      for (int n = 0; n < 16 && tb_run::errors == 0; n++) begin
        repeat (tb_rng::range(300, 2500)) @(posedge vif.clk);
        busy = 0;
        foreach (background[i]) if (!background[i].record_seen) busy++;
        if (busy < 12) begin
          tb_run::fail($sformatf("only %0d background queues still busy at doorbell %0d", busy, n));
          break;
        end
        rt_job = host_of(rt_q).submit(rt_q, copy_job(source_for(0, 64, 32), with_rect(surface(64, 32), 0, 0, 64, 32)));
        fork
          watch_first_read(rt_job);
        join_none
        timed_doorbell(rt_q, rung);
        wait_until_first_read(rt_job, 200_000);
        host_of(rt_q).wait_idle(rt_q);
        if (desc_read_at == 0) tb_run::fail($sformatf("%s: no descriptor read seen", rt_job.name()));
        $display("  doorbell %0d with %0d queues busy: descriptor read after %0d, surface read after %0d cycles",
                 n, busy, desc_read_at - rung, rt_job.first_read_cycle - rung);
        if (desc_read_at - rung > worst_desc) worst_desc = desc_read_at - rung;
        if (rt_job.first_read_cycle - rung > worst_surface) worst_surface = rt_job.first_read_cycle - rung;
      end
      $display("PERF rt_src_doorbell_to_descriptor_read %0d cycles target 2500%s", worst_desc,
               perf_verdict(worst_desc <= 2500));
      $display("PERF rt_src_doorbell_to_surface_read %0d cycles target 2500%s", worst_surface,
               perf_verdict(worst_surface <= 2500));
      if (worst_desc > 2500)
        tb_run::fail($sformatf("real-time doorbell reached its first read after %0d cycles", worst_desc));
      if (worst_surface > 2500)
        tb_run::fail($sformatf("real-time doorbell reached its first surface read after %0d cycles", worst_surface));
      for (int q = 0; q < QUEUES; q++) if (q != rt_q) host_of(q).wait_idle(q);
    endtask

    // Any source format, mode, step, filter, CSC and alpha kind, with tables loaded now and then
    function tb_desc src_random_job();
      tb_desc d;
      int formats[15];
      bit [31:0] steps[7];
      bit [31:0] hstep;
      bit [31:0] vstep;
      formats = '{FMT_ARGB8888, FMT_RGB888, FMT_RGB565, FMT_ARGB1555, FMT_ARGB4444, FMT_A8, FMT_A1, FMT_MONO1,
                  FMT_MONO2, FMT_MONO4, FMT_MONO8, FMT_CLUT8, FMT_YUV444, FMT_YUV422, FMT_YUV420_2P};
      steps = '{STEP_ONE, STEP_ONE, 32'h0080_0000, 32'h0180_0000, 32'h0200_0000, 32'h0010_0000, 32'h0300_0000};
      hstep = steps[tb_rng::range(0, 6)];
      vstep = steps[tb_rng::range(0, 6)];
      if (hstep == 32'h0010_0000 && vstep == 32'h0010_0000) vstep = STEP_ONE;
      d = src_job(formats[tb_rng::range(0, 14)], int'(tb_rng::range(0, 7)), int'(tb_rng::range(1, 48)),
                  int'(tb_rng::range(1, 24)), hstep, vstep);
      if (tb_rng::chance(40)) begin
        if (hstep <= 32'h0200_0000) d.filt[0] = 1'b1;
        if (vstep <= 32'h0200_0000) d.filt[1] = 1'b1;
      end
      if (is_yuv(d.src1.fmt) && tb_rng::chance(15)) d.csc1 = CSC_CUSTOM;
      if (tb_rng::chance(20)) load_tables(d, 1, 1, int'(tb_rng::range(0, 2)));
      if (tb_rng::chance(30)) d = src_over(d);
      return d;
    endfunction

    // Four queues of random source jobs. Each queue starts with a full table load, so no
    // job uses a table its queue never loaded.
    task automatic test_src_random();
      int queues[4];
      queues = '{1, 5, 10, 15};
      foreach (queues[i]) setup(queues[i], 3, int'(tb_rng::range(1, 8)));
      foreach (queues[i]) begin
        automatic int q = queues[i];
        fork
          begin
            tb_desc list[$];
            tb_desc d;
            d = src_random_job();
            load_tables(d, 1, 1, 1);
            list.push_back(d);
            repeat (11) list.push_back(src_random_job());
            run_jobs(q, list);
          end
        join_none
      end
      wait fork;
    endtask

    // Worked examples of the specification through the source side of the reference model
    task automatic area_example(string what, bit [31:0] step, bit [31:0] inv, bit [7:0] samples[$], int u,
                                bit [7:0] expected);
      bit [31:0] line_in[];
      bit [31:0] line_out[];
      line_in = new[samples.size()];
      foreach (samples[i]) line_in[i] = {4{samples[i]}};
      tb_ref::area_line(line_in, samples.size(), step, inv, u + 1, 1'b0, line_out);
      check_value(what, line_out[u], {4{expected}});
    endtask

    task automatic test_src_ref_examples();
      longint unsigned row;
      tb_desc d;
      area_example("area step 2.0", 32'h0200_0000, 32'h0080_0000, '{10, 13}, 0, 12);
      area_example("area step 1.5", 32'h0180_0000, 32'h00AA_AAAB, '{0, 100, 200, 0}, 1, 167);
      area_example("area step 3/16", 32'h0030_0000, 32'h0555_5555, '{100, 200}, 5, 167);

      // MONO1 pixels 3 and 4 of a row whose first byte is 0b10110000
      row = alloc(64);
      tb_memory::wr8(row, 8'b1011_0000);
      check_value("MONO1 pixel 3", tb_ref::sub_byte(row, 3, 1), 1);
      check_value("MONO1 pixel 4", tb_ref::sub_byte(row, 4, 1), 0);

      // Colour expansion ends on the brush colours, and the widening by replication
      d = new();
      d.brush_fg = 32'h8040_20FF;
      d.brush_bg = 32'h0010_E001;
      check_value("expansion of 255", tb_ref::expand(d, 255), d.brush_fg);
      check_value("expansion of 0", tb_ref::expand(d, 0), d.brush_bg);
      check_value("5-bit 0x1F", tb_ref::widen(31, 5), 255);
      check_value("6-bit 0x20", tb_ref::widen(32, 6), 130);
      check_value("swizzle 0xC6", tb_ref::decode(8'hC6, 32'h4433_2211), 32'h4411_2233);

      // Grey through every preset, and the NONE mapping
      for (int code = CSC_BT601_FULL; code <= CSC_BT2020_LIMIT; code++)
        check_value($sformatf("CSC %0d of mid grey", code), tb_ref::csc_to_rgb(d, code, 32'hFF80_8080),
                    (code % 2) ? 32'hFF80_8080 : 32'hFF82_8282);
      check_value("CSC NONE", tb_ref::csc_to_rgb(d, CSC_NONE, 32'h1122_3344), 32'h1144_2233);
      check_value("BT709 limited white", tb_ref::csc_to_rgb(d, CSC_BT709_LIMIT, 32'hFFEB_8080), 32'hFFFF_FFFF);
      check_value("BT601 full red", tb_ref::csc_to_rgb(d, CSC_BT601_FULL, 32'hFF4C_55FF), 32'hFFFE_0000);
    endtask

    task automatic run_src(string name, output bit known);
      known = 1'b1;
      case (name)
        "src_formats_rgb": test_src_formats_rgb();
        "src_formats_mono": test_src_formats_mono();
        "src_formats_yuv": test_src_formats_yuv();
        "src_clut": test_src_clut();
        "src_mono1_offset": test_src_mono1_offset();
        "src_yuv420_split": test_src_yuv420_split();
        "src_csc": test_src_csc();
        "src_csc_read_back": test_src_csc_read_back();
        "src_poly": test_src_poly();
        "src_poly_16x": test_src_poly_16x();
        "src_tables_seq": test_src_tables_seq();
        "src_tables_wrap": test_src_tables_wrap();
        "src_illegal": test_src_illegal();
        "src_model_cross": test_src_model_cross();
        "src_ref_examples": test_src_ref_examples();
        "src_random": test_src_random();
        "perf_rotate_420": test_perf_rotate_420();
        "perf_rotate_420_unaligned": test_perf_rotate_420_unaligned();
        "perf_alternate_420": test_perf_alternate_420();
        "perf_rt_latency_src": test_perf_rt_latency_src();
        default: known = 1'b0;
      endcase
    endtask
