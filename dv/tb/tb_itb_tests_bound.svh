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
        "alternate_420_wide": test_alternate_420_wide();
        default: known = 1'b0;
      endcase
    endtask
