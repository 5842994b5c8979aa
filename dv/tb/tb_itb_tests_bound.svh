// Tests of the 16 KB tile read bound and wide alternating jobs, included in tb_tests

    // Steps that are not powers of two, as 5.24 values: 3.9, 7.5 and 15.99
    function bit [31:0] bound_step(int k);
      bit [31:0] steps[3];
      steps = '{32'h03E6_6666, 32'h0780_0000, 32'h0FFD_70A4};
      return steps[k];
    endfunction

    // A destination rect a few tiles across at each step, so every tile shape
    // comes up full as well as cut at the rect edges
    function int bound_side(int k);
      int sides[3];
      sides = '{20, 12, 6};
      return sides[k];
    endfunction

    // Source rect for a destination rect under a mode and one step on both axes.
    // An unaligned rect starts on an odd pixel.
    function tb_surf_t bound_source(int fmt, int mode, int w, int h, bit [31:0] step, bit unaligned);
      tb_surf_t src;
      int wp;
      int hp;
      int sw;
      int sh;
      int ox;
      source_size(mode, w, h, wp, hp);
      sw = int'((64'(wp) * 64'(step) + 64'hFF_FFFF) >> 24);
      sh = int'((64'(hp) * 64'(step) + 64'hFF_FFFF) >> 24);
      ox = unaligned ? 1 + 2 * int'(tb_rng::range(0, 4)) : int'(tb_rng::range(0, 9));
      src = src_surface(fmt, sw + ox + 3, sh + 3, src_swizzle(fmt));
      return with_rect(src, ox, 1, sw, sh);
    endfunction

    function tb_desc bound_job(int fmt, int mode, int k, bit unaligned, bit two, bit mask);
      tb_desc d;
      tb_surf_t dst;
      int side;
      side = bound_side(k);
      dst = surface(side + 6, side + 3, any_swizzle());
      dst = with_rect(dst, int'(tb_rng::range(0, 5)), int'(tb_rng::range(0, 2)), side, side - 1);
      d = copy_job(bound_source(fmt, mode, dst.w, dst.h, bound_step(k), unaligned), dst, mode);
      d.hstep1 = bound_step(k);
      d.vstep1 = bound_step(k);
      if (is_yuv(fmt)) d.csc1 = 4'(tb_rng::range(0, 6));
      if (two) begin
        d.rule = PD_SRC_OVER;
        d.src2 = bound_source(FMT_ARGB8888, mode, dst.w, dst.h, bound_step(k), 1);
        d.src2.premul = tb_rng::chance(50);
        d.src2_en = 1;
        d.hstep2 = bound_step(k);
        d.vstep2 = bound_step(k);
      end
      if (mask) begin
        d.mask = with_rect(surface(dst.w + 9, dst.h + 2, SWZ_ARGB, 0, FMT_A8), 5, 1, dst.w, dst.h);
        d.mask.base = d.mask.base + 64'd17;
        d.mask_en = 1;
      end
      d.fix_inverses();
      return d;
    endfunction

    // A 64-pixel-wide ARGB8888 rect starting 16 bytes into a beat, repeated
    // across a rotated destination
    function tb_surf_t bound_pattern();
      tb_surf_t src;
      src = surface(80, 40, any_swizzle(), 0);
      src.base = src.base & ~64'h1F;
      src.premul = tb_rng::chance(50);
      return with_rect(src, 4, 2, 64, 30);
    endfunction

    // Every tile of every job stays within the 16 KB tile bound. The walker's
    // tile check stops the run on the first tile above it, and the worst
    // planned tile is reported.
    task automatic test_tile_bound();
      tb_desc list[$];
      tb_desc d;
      int formats[4];
      formats = '{FMT_YUV420_2P, FMT_YUV422, FMT_RGB888, FMT_ARGB8888};
      tb_itb_tile_bound_pkg::clear();
      setup(11);

      // One source of each format, then two sources under an A8 mask
      for (int k = 0; k < 3; k++) begin
        for (int mode = 0; mode < 2; mode++) begin
          foreach (formats[f]) list.push_back(bound_job(formats[f], mode, k, f == 3, 0, 0));
          foreach (formats[f]) list.push_back(bound_job(formats[f], mode, k, f == 3, 1, 1));
        end
      end

      // REPEAT of 64-pixel rows in mode 1, one source and SRC_OVER of two under a mask
      d = copy_job(bound_pattern(), with_rect(surface(100, 100), 2, 0, 96, 96), 1);
      d.repeat_en = 1;
      list.push_back(d);
      d = blend_job(bound_pattern(), bound_pattern(), with_rect(surface(100, 100), 0, 2, 96, 96), PD_SRC_OVER,
                    1);
      d.repeat_en = 1;
      list.push_back(d);
      d = blend_job(bound_pattern(), bound_pattern(), with_rect(surface(100, 100), 0, 2, 96, 96), PD_SRC_OVER,
                    1);
      d.repeat_en = 1;
      d.mask = with_rect(surface(110, 100, SWZ_ARGB, 0, FMT_A8), 7, 1, 96, 96);
      d.mask_en = 1;
      list.push_back(d);
      run_jobs(11, list);

      $display("PERF tile_bound_worst %0d bytes target 16384 (%0d tiles)%s",
               tb_itb_tile_bound_pkg::worst_bytes, tb_itb_tile_bound_pkg::tiles,
               perf_verdict(tb_itb_tile_bound_pkg::worst_bytes <= 16384));
      if (tb_itb_tile_bound_pkg::tiles == 0) tb_run::fail("no tile was planned");
    endtask

    // SRC_OVER of two 64-pixel REPEAT rects rotated onto a window of their own
    // surface is serialized. On 32x32 tiles its 32 looped source rows would read
    // nine beats each per source, about 18 KB a tile, so REPEAT halves the side.
    task automatic test_tile_bound_serial();
      tb_desc list[$];
      tb_desc d;
      tb_surf_t s;
      tb_itb_tile_bound_pkg::clear();
      setup(12);
      s = surface(100, 100, any_swizzle(), 0);
      s.premul = 1;
      d = blend_job(with_rect(s, 4, 2, 64, 30), with_rect(s, 20, 5, 64, 30), with_rect(s, 0, 10, 96, 80),
                    PD_SRC_OVER, 1);
      d.repeat_en = 1;
      list.push_back(d);
      run_jobs(12, list);
      $display("PERF tile_bound_serial_worst %0d bytes target 16384 (%0d tiles)%s",
               tb_itb_tile_bound_pkg::worst_bytes, tb_itb_tile_bound_pkg::tiles,
               perf_verdict(tb_itb_tile_bound_pkg::worst_bytes <= 16384));
    endtask

    // Rotated SRC_OVER of two repeated YUV420_2P rects of width sw at odd x, under mode 1
    // or 3, unscaled (kind 0), 2:1 by area (kind 1) or by polyphase filters at a step of
    // 0.99 (kind 2). The intermediate rows run past the period, so the source rows of the
    // tiles on the wrap cross the rect's right edge. A short rect (four rows at an odd y)
    // also wraps its rows every few tile rows. The clip keeps the walk to the tiles around
    // the wrap, which lies at image y = period under mode 1 and at dst_h - period under
    // mode 3.
    function tb_desc bound_wrap_job(int sw, int mode, int kind, bit mask, bit clip, bit short_rect = 0);
      tb_desc d;
      tb_surf_t src[2];
      tb_surf_t dst;
      bit [31:0] step;
      int period;
      int sh;
      int wp;
      int hp;
      int dst_w;
      int dst_h;
      int at;
      step = (kind == 1) ? 32'h0200_0000 : (kind == 2) ? 32'h00FD_70A4 : STEP_ONE;
      period = int'((64'(sw) << 24) / 64'(step));
      sh = short_rect ? 4 : 40 + int'(tb_rng::range(0, 8));
      wp = period + 96 + int'(tb_rng::range(0, 64));
      hp = 40 + int'(tb_rng::range(0, 24));
      foreach (src[k]) begin
        src[k] = src_surface(FMT_YUV420_2P, sw + 40, sh + 4, src_swizzle(FMT_YUV420_2P));
        src[k] = with_rect(src[k], 1 + 2 * int'(tb_rng::range(0, 15)),
                           short_rect ? 1 : int'(tb_rng::range(0, 3)), sw, sh);
      end
      source_size(mode, wp, hp, dst_w, dst_h);
      dst = surface(dst_w + 6, dst_h + 2, any_swizzle());
      dst = with_rect(dst, int'(tb_rng::range(0, 6)), int'(tb_rng::range(0, 2)), dst_w, dst_h);
      dst.premul = tb_rng::chance(50);
      d = blend_job(src[0], src[1], dst, PD_SRC_OVER, mode);
      d.repeat_en = 1;
      d.csc1 = 4'(tb_rng::range(0, 6));
      d.csc2 = 4'(tb_rng::range(0, 6));
      d.hstep1 = step;
      d.vstep1 = step;
      d.hstep2 = step;
      d.vstep2 = step;
      d.fix_inverses();
      if (kind == 2) begin
        d.filt = 4'b1111;
        load_tables(d, 0, 1);
      end
      if (mask) begin
        d.mask = with_rect(surface(dst_w + 7, dst_h + 1, SWZ_ARGB, 0, FMT_A8), 3, 1, dst_w, dst_h);
        d.mask.base = d.mask.base + 64'd9;
        d.mask_en = 1;
      end
      if (clip) begin
        at = (mode == 1) ? period : dst_h - period;
        d.set_clip(0, dst.x, dst.y + at - 48, dst.x + dst_w, dst.y + at + 48);
      end
      return d;
    endfunction

    task automatic report_bound(string name);
      $display("PERF %s_worst %0d bytes target 16384 (%0d tiles)%s", name, tb_itb_tile_bound_pkg::worst_bytes,
               tb_itb_tile_bound_pkg::tiles, perf_verdict(tb_itb_tile_bound_pkg::worst_bytes <= 16384));
      if (tb_itb_tile_bound_pkg::tiles == 0) tb_run::fail("no tile was planned");
    endtask

    // Rects wider than 1,024 pixels split every source row that wraps, and each piece
    // takes its own chroma rows. Widths 1,025, 1,100 and 1,279, modes 1 and 3, unscaled
    // and 2:1, with and without an A8 mask. Two jobs walk the whole window.
    task automatic test_tile_bound_repeat_split();
      tb_desc list[$];
      int widths[3];
      int index;
      widths = '{1025, 1100, 1279};
      tb_itb_tile_bound_pkg::clear();
      setup(13);
      index = 0;
      foreach (widths[w]) begin
        for (int mode = 1; mode <= 3; mode += 2) begin
          for (int kind = 0; kind < 2; kind++) begin
            for (int mask = 0; mask < 2; mask++) begin
              list.push_back(bound_wrap_job(widths[w], mode, kind, mask[0], index != 5 && index != 18));
              index++;
            end
          end
        end
      end
      run_jobs(13, list);
      report_bound("tile_bound_repeat_split");
    endtask

    // The same blends on rects of 128 to 1,024 pixels, whose wrapped rows take chroma
    // rows that cover the whole rect unless the rows are split. Short rects, polyphase
    // upscaling and the mask each add to a tile's reads. One job walks the whole window.
    task automatic test_tile_bound_repeat_wide();
      tb_desc list[$];
      int widths[7];
      widths = '{128, 130, 256, 400, 512, 700, 1024};
      tb_itb_tile_bound_pkg::clear();
      setup(13);
      foreach (widths[w]) begin
        list.push_back(bound_wrap_job(widths[w], 1, 0, 1, w != 4, 1));
        list.push_back(bound_wrap_job(widths[w], 3, 1, 0, 1, 0));
        list.push_back(bound_wrap_job(widths[w], 1, 2, 1, 1, 1));
        list.push_back(bound_wrap_job(widths[w], 3, 2, 1, 1, 0));
      end
      run_jobs(13, list);
      report_bound("tile_bound_repeat_wide");
    endtask

    // SRC_OVER of two repeated YUV420_2P rects of width sw onto an ARGB8888 destination
    // whose rows start in the middle of the luma plane of source 1 (source 2 with over2),
    // under an A8 mask. The destination meets a source plane, so the job is serialized.
    // The clip keeps the walk to the tiles around the wrap at intermediate x = period.
    function tb_desc bound_serial_job(int sw, int mode, int kind, bit over2);
      tb_desc d;
      tb_surf_t src[2];
      tb_surf_t dst;
      bit [31:0] step;
      int period;
      int sh;
      int wp;
      int hp;
      int dst_w;
      int dst_h;
      int rows;
      step = (kind == 1) ? 32'h0200_0000 : STEP_ONE;
      period = (kind == 1) ? (sw + 1) / 2 : sw;
      sh = 24 + int'(tb_rng::range(0, 16));
      wp = period + 64 + int'(tb_rng::range(0, 64));
      hp = 32 + int'(tb_rng::range(0, 16));
      source_size(mode, wp, hp, dst_w, dst_h);

      // Source surfaces tall enough to hold the destination below the rect's middle row
      rows = (dst_w * 4 * dst_h) / (sw + 8) + 8;
      foreach (src[k]) begin
        src[k] = src_surface(FMT_YUV420_2P, sw + 8, sh + 4 + rows, src_swizzle(FMT_YUV420_2P));
        src[k] = with_rect(src[k], 1 + 2 * int'(tb_rng::range(0, 3)), int'(tb_rng::range(0, 3)), sw, sh);
      end
      dst = make_surf((src[over2].base + 64'(src[over2].stride * (src[over2].y + sh / 2))) & ~64'h3,
                      FMT_ARGB8888, dst_w, dst_h, dst_w * 4);
      dst.swz = any_swizzle();
      dst.premul = tb_rng::chance(50);
      d = blend_job(src[0], src[1], dst, PD_SRC_OVER, mode);
      d.repeat_en = 1;
      d.csc1 = 4'(tb_rng::range(0, 6));
      d.csc2 = 4'(tb_rng::range(0, 6));
      d.hstep1 = step;
      d.vstep1 = step;
      d.hstep2 = step;
      d.vstep2 = step;
      d.fix_inverses();
      d.mask = with_rect(surface(dst_w + 5, dst_h + 1, SWZ_ARGB, 0, FMT_A8), 5, 1, dst_w, dst_h);
      d.mask.base = d.mask.base + 64'd13;
      d.mask_en = 1;
      if (mode == 1) d.set_clip(0, 0, period - 40, dst_w, period + 40);
      else d.set_clip(0, period - 40, 0, period + 40, dst_h);
      return d;
    endfunction

    // Serialized tiles keep the side TS, so each 16-row tile of two wrapped rects of 520
    // to 1,100 pixels takes up to nine chroma rows per source
    task automatic test_tile_bound_serial_wide();
      tb_desc list[$];
      int widths[5];
      widths = '{520, 700, 900, 1024, 1100};
      tb_itb_tile_bound_pkg::clear();
      setup(12);
      foreach (widths[w]) begin
        for (int kind = 0; kind < 2; kind++)
          list.push_back(bound_serial_job(widths[w], (w + kind) % 2, kind, w % 2));
      end
      run_jobs(12, list);
      report_bound("tile_bound_serial_wide");
    endtask

    // Serialized SRC_OVER of two repeated rects at a step of 15.99 on both axes:
    // 64-pixel ARGB8888 rects, whose wrapped rows are read as the two pieces they
    // use, and YUV420_2P rects of 100 and 700 pixels. The destination rows start in the luma
    // plane of source 1. TS is 1 on an ARGB8888 destination, where a tile covers up
    // to 17 source rows of each source, and 2 on a YUV420_2P destination, where it
    // covers up to 33. The chroma plane of that destination lies apart. The ARGB8888
    // test also runs one source alone rotated by 90 degrees, whose one-pixel tiles
    // take turns on the two pipes.
    function tb_desc bound_steep_job(int fmt, int sw, int dst_fmt = FMT_ARGB8888);
      tb_desc d;
      tb_surf_t src[2];
      tb_surf_t dst;
      bit [31:0] step;
      int sh;
      int dst_w;
      int dst_h;
      int dst_bpp;
      int rows;
      step = bound_step(2);
      sh = 40 + int'(tb_rng::range(0, 8));
      dst_w = sw / 16 + 8;
      dst_h = 6;
      dst_bpp = 4;
      if (dst_fmt == FMT_YUV420_2P) begin
        dst_w = dst_w & ~1;
        dst_bpp = 1;
      end
      rows = (dst_w * dst_bpp * dst_h) / (sw + 8) + 8;
      foreach (src[k]) begin
        src[k] = src_surface(fmt, sw + 8, sh + 4 + rows, src_swizzle(fmt));
        src[k] = with_rect(src[k], 1 + 2 * int'(tb_rng::range(0, 3)), int'(tb_rng::range(0, 3)), sw, sh);
      end
      dst = make_surf((src[0].base + 64'(src[0].stride * (src[0].y + sh / 2))) & ~64'h3, dst_fmt,
                      dst_w, dst_h, dst_w * dst_bpp);
      dst.swz = any_swizzle();
      if (dst_fmt == FMT_YUV420_2P) begin
        dst.swz = src_swizzle(FMT_YUV420_2P);
        dst.stride1 = dst_w;
        dst.base1 = alloc(64'(dst_w * dst_h / 2) + 64);
        tb_memory::randomize_region(dst.base1, 64'(dst_w * dst_h / 2));
      end
      d = blend_job(src[0], src[1], dst, PD_SRC_OVER, 0);
      d.repeat_en = 1;
      if (is_yuv(fmt)) begin
        d.csc1 = 4'(tb_rng::range(0, 6));
        d.csc2 = 4'(tb_rng::range(0, 6));
      end
      if (dst_fmt == FMT_YUV420_2P) d.cscd = 4'(tb_rng::range(0, 6));
      d.hstep1 = step;
      d.vstep1 = step;
      d.hstep2 = step;
      d.vstep2 = step;
      d.fix_inverses();
      d.mask = with_rect(surface(dst_w + 5, dst_h + 1, SWZ_ARGB, 0, FMT_A8), 5, 1, dst_w, dst_h);
      d.mask_en = 1;
      return d;
    endfunction

    task automatic test_tile_bound_serial_steep();
      tb_desc list[$];
      tb_desc d;
      tb_itb_tile_bound_pkg::clear();
      setup(12);
      list.push_back(bound_steep_job(FMT_ARGB8888, 64));
      list.push_back(bound_steep_job(FMT_YUV420_2P, 100));
      list.push_back(bound_steep_job(FMT_YUV420_2P, 700));
      d = bound_steep_job(FMT_ARGB8888, 64);
      d.rule = PD_SRC;
      d.src2_en = 0;
      d.mode = 1;
      list.push_back(d);
      run_jobs(12, list);
      report_bound("tile_bound_serial_steep");
    endtask

    // The same jobs onto a YUV420_2P destination, whose serialized tiles keep TS = 2
    task automatic test_tile_bound_serial_steep_yuv();
      tb_desc list[$];
      tb_itb_tile_bound_pkg::clear();
      setup(12);
      list.push_back(bound_steep_job(FMT_ARGB8888, 64, FMT_YUV420_2P));
      list.push_back(bound_steep_job(FMT_YUV420_2P, 100, FMT_YUV420_2P));
      list.push_back(bound_steep_job(FMT_YUV420_2P, 700, FMT_YUV420_2P));
      run_jobs(12, list);
      report_bound("tile_bound_serial_steep_yuv");
    endtask

    // SRC_OVER at step 16 of two repeated YUV420_2P rects of width sw, 4 rows high at odd
    // y and x = 2, onto a window of their own surface, so the job is serialized with TS = 2.
    // The luma base and stride sit on beats and the chroma base 28 bytes into one, so every
    // chroma row of the rect starts 30 bytes into a beat. The window is 256 pixels wide so
    // that its tiles meet the wrap at every source column, and the clip keeps the walk to
    // the 16 tiles of each row from window x = 224, where the 127-pixel rect wraps at
    // columns 125 and 126 of a tile.
    function tb_desc bound_u6_job(int sw);
      tb_desc d;
      tb_surf_t s;
      int dst_x;
      int dst_w;
      int stride;
      longint unsigned bytes;
      dst_x = 136;
      dst_w = 256;
      stride = ((dst_x + dst_w) + 31) & ~31;
      s = make_surf(0, FMT_YUV420_2P, dst_x + dst_w, 10, stride);
      bytes = 64'(stride) * 10;
      s.base = alloc(bytes + 64);
      tb_memory::randomize_region(s.base, bytes);
      s.stride1 = stride;
      s.base1 = alloc(bytes / 2 + 64) + 64'd28;
      tb_memory::randomize_region(s.base1, bytes / 2);
      s.swz = src_swizzle(FMT_YUV420_2P);
      s.premul = tb_rng::chance(50);
      d = blend_job(with_rect(s, 2, 1, sw, 4), with_rect(s, 2, 5, sw, 4), with_rect(s, dst_x, 2, dst_w, 6),
                    PD_SRC_OVER, 0);
      d.repeat_en = 1;
      d.csc1 = 4'(tb_rng::range(0, 6));
      d.csc2 = 4'(tb_rng::range(0, 6));
      d.cscd = 4'(tb_rng::range(0, 6));
      d.hstep1 = 32'h1000_0000;
      d.vstep1 = 32'h1000_0000;
      d.hstep2 = 32'h1000_0000;
      d.vstep2 = 32'h1000_0000;
      d.fix_inverses();
      d.set_clip(0, dst_x + 224, 2, dst_x + dst_w, 8);
      return d;
    endfunction

    // The 127-pixel case of design review row U6, then rects of 98, 112 and 128 pixels
    task automatic test_tile_bound_u6();
      tb_desc list[$];
      int widths[4];
      widths = '{127, 98, 112, 128};
      tb_itb_tile_bound_pkg::clear();
      setup(12);
      foreach (widths[w]) list.push_back(bound_u6_job(widths[w]));
      run_jobs(12, list);
      report_bound("tile_bound_u6");
    endtask

    // The jobs of tile_bound_u6 on rects of six rows at an odd y, whose four chroma rows
    // are one more than the unpack keeps for a short rect, so a tile takes two of them
    // again after every wrap
    function tb_desc bound_six_rows_job(int sw);
      tb_desc d;
      tb_surf_t s;
      int dst_x;
      int dst_w;
      int stride;
      longint unsigned bytes;
      dst_x = 136;
      dst_w = 256;
      stride = ((dst_x + dst_w) + 31) & ~31;
      s = make_surf(0, FMT_YUV420_2P, dst_x + dst_w, 16, stride);
      bytes = 64'(stride) * 16;
      s.base = alloc(bytes + 64);
      tb_memory::randomize_region(s.base, bytes);
      s.stride1 = stride;
      s.base1 = alloc(bytes / 2 + 64) + 64'd28;
      tb_memory::randomize_region(s.base1, bytes / 2);
      s.swz = src_swizzle(FMT_YUV420_2P);
      s.premul = tb_rng::chance(50);
      d = blend_job(with_rect(s, 2, 1, sw, 6), with_rect(s, 2, 9, sw, 6),
                    with_rect(s, dst_x, 2, dst_w, 6), PD_SRC_OVER, 0);
      d.repeat_en = 1;
      d.csc1 = 4'(tb_rng::range(0, 6));
      d.csc2 = 4'(tb_rng::range(0, 6));
      d.cscd = 4'(tb_rng::range(0, 6));
      d.hstep1 = 32'h1000_0000;
      d.vstep1 = 32'h1000_0000;
      d.hstep2 = 32'h1000_0000;
      d.vstep2 = 32'h1000_0000;
      d.fix_inverses();
      d.set_clip(0, dst_x + 224, 2, dst_x + dst_w, 8);
      return d;
    endfunction

    task automatic test_tile_bound_six_rows();
      tb_desc list[$];
      int widths[4];
      widths = '{127, 98, 112, 128};
      tb_itb_tile_bound_pkg::clear();
      setup(12);
      foreach (widths[w]) list.push_back(bound_six_rows_job(widths[w]));
      run_jobs(12, list);
      report_bound("tile_bound_six_rows");
    endtask

    // Rotation tiles without REPEAT keep 32x32 output pixels at any load. Upscaled
    // through the polyphase filters at a step of 0.99, a tile reads 35 rows of up to
    // 39 pixels of each source, and SRC_OVER of two ARGB8888 sources under an A8 mask
    // comes closest to the bound. Modes 0 and 1, and a blend onto the read back.
    task automatic test_tile_bound_poly();
      tb_desc list[$];
      tb_desc d;
      tb_surf_t dst;
      bit [31:0] step;
      step = 32'h00FD_70A4;
      tb_itb_tile_bound_pkg::clear();
      setup(11);
      for (int variant = 0; variant < 3; variant++) begin
        dst = surface(70, 68, any_swizzle());
        dst = with_rect(dst, 1 + int'(tb_rng::range(0, 4)), int'(tb_rng::range(0, 2)), 64, 64);
        d = copy_job(bound_source(FMT_ARGB8888, variant % 2, 64, 64, step, 1), dst, variant % 2);
        d.rule = PD_SRC_OVER;
        d.hstep1 = step;
        d.vstep1 = step;
        if (variant < 2) begin
          d.src2 = bound_source(FMT_ARGB8888, variant % 2, 64, 64, step, 1);
          d.hstep2 = step;
          d.vstep2 = step;
          d.filt = 4'b1111;
        end else begin
          d.src2_is_dst = 1;
          d.filt = 4'b0011;
        end
        d.src2_en = 1;
        d.fix_inverses();
        load_tables(d, 0, 1);
        d.mask = with_rect(surface(75, 66, SWZ_ARGB, 0, FMT_A8), 5, 1, 64, 64);
        d.mask.base = d.mask.base + 64'd17;
        d.mask_en = 1;
        list.push_back(d);
      end
      run_jobs(11, list);
      report_bound("tile_bound_poly");
    endtask

    // Copies 1,280 pixels wide whose height leaves a short last slice: 22 rows
    // are three slices of 7 and one of 1 for ARGB8888, two of 8 and one of 6 for
    // 4:2:0
    localparam int WIDE_W = 1280;
    localparam int WIDE_H = 22;

    function tb_desc wide_copy(bit yuv);
      tb_desc d;
      d = src_job(yuv ? FMT_YUV420_2P : FMT_ARGB8888, 0, WIDE_W, WIDE_H);
      d.dst = with_rect(surface(WIDE_W, WIDE_H, SWZ_ARGB, 0), 0, 0, WIDE_W, WIDE_H);
      d.csc1 = yuv ? 4'(CSC_BT601_LIMIT) : 4'(CSC_NONE);
      d.src1.premul = 1;
      d.fence_waive = 1;
      return d;
    endfunction

    task automatic run_wide_gap(string name, int jobs, bit video, bit ui, output longint unsigned gap,
                                output real rate);
      tb_desc first[$];
      tb_desc second[$];
      longint unsigned start;
      repeat (jobs) begin
        if (video) first.push_back(wide_copy(1));
        if (ui) second.push_back(wide_copy(0));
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
      rate = real'(64'(jobs) * WIDE_W * WIDE_H * (64'(video) + 64'(ui))) / real'(vif.cycle - start);
      $display("  %s: %0.2f px/clk, longest write gap %0d cycles", name, rate, gap);
    endtask

    // The 4:2:0 and ARGB8888 queues of perf_alternate_420 on wide jobs. The gap
    // is taken only while both queues have work and must stay below one read
    // latency (200 cycles).
    task automatic test_alternate_420_wide();
      longint unsigned gap_video;
      longint unsigned gap_ui;
      longint unsigned gap_both;
      real rate_video;
      real rate_ui;
      real rate_both;
      tb_mem_cfg::no_backpressure(200);
      setup(2, 3);
      setup(7, 3);
      run_wide_gap("ARGB8888 alone", 3, 0, 1, gap_ui, rate_ui);
      run_wide_gap("4:2:0 alone", 3, 1, 0, gap_video, rate_video);
      run_wide_gap("alternating", 6, 1, 1, gap_both, rate_both);
      $display("PERF alternate_420_wide_rate %0.2f px/clk (alone %0.2f and %0.2f)", rate_both, rate_video,
               rate_ui);
      $display("PERF alternate_420_wide_write_gap %0d cycles target 200%s", gap_both,
               perf_verdict(gap_both < 200));
      if (gap_both >= 200)
        tb_run::fail($sformatf("write gap of %0d cycles between the alternating queues", gap_both));
    endtask

    task automatic run_bound(string name, output bit known);
      known = 1'b1;
      case (name)
        "tile_bound": test_tile_bound();
        "tile_bound_serial": test_tile_bound_serial();
        "tile_bound_repeat_split": test_tile_bound_repeat_split();
        "tile_bound_repeat_wide": test_tile_bound_repeat_wide();
        "tile_bound_serial_wide": test_tile_bound_serial_wide();
        "tile_bound_serial_steep": test_tile_bound_serial_steep();
        "tile_bound_serial_steep_yuv": test_tile_bound_serial_steep_yuv();
        "tile_bound_poly": test_tile_bound_poly();
        "tile_bound_u6": test_tile_bound_u6();
        "tile_bound_six_rows": test_tile_bound_six_rows();
        "alternate_420_wide": test_alternate_420_wide();
        default: known = 1'b0;
      endcase
    endtask
