// Top-level tests
`timescale 1ns / 1ps

package tb_itb_tests_pkg;
  import tb_itb_pkg::*;
  import tb_itb_ref_pkg::*;
  import tb_itb_env_pkg::*;

  import "DPI-C" function int itb_regs_header_present();
  import "DPI-C" function int itb_regs_header_value(input string name);

  typedef struct {
    string name;
    int    value;
  } tb_named_t;

  class tb_tests;
    virtual tb_ctl_if vif;
    tb_axil           bus;
    tb_host           cluster;
    tb_host           infotainment;
    tb_host           passenger;
    tb_hypervisor     hyp;
    longint unsigned  next_addr;
    bit [7:0]         swizzles[4];

    function new(virtual tb_ctl_if vif);
      this.vif = vif;
      bus = new(vif);
      cluster = new("cluster", bus, vif);
      infotainment = new("infotainment", bus, vif);
      passenger = new("passenger", bus, vif);
      hyp = new(bus);
      next_addr = 64'h20_0000_0000;
      swizzles = '{SWZ_ARGB, SWZ_ABGR, SWZ_RGBA, SWZ_BGRA};
    endfunction

    // Queues 0-4 belong to the cluster, 5-10 to infotainment, 11-15 to the passenger display
    function tb_host host_of(int q);
      if (q < 5) return cluster;
      if (q < 11) return infotainment;
      return passenger;
    endfunction

    function longint unsigned ring_base(int q);
      return 64'h10_0000_0000 + 64'(q) * 64'h10_0000;
    endfunction

    // Surfaces sit on 256-byte boundaries with a random gap between them
    function longint unsigned alloc(longint unsigned bytes);
      longint unsigned addr;
      addr = next_addr + 64'(tb_rng::range(1, 4)) * 256;
      next_addr = (addr + bytes + 255) & ~64'hFF;
      return addr;
    endfunction

    function bit [7:0] any_swizzle();
      return swizzles[tb_rng::range(0, 3)];
    endfunction

    function tb_surf_t surface(int w, int h, bit [7:0] swz = SWZ_ARGB, int pad = -1,
                               int fmt = FMT_ARGB8888);
      tb_surf_t s;
      int bpp;
      bpp = bytes_per_pixel(fmt);
      if (pad < 0) pad = int'(tb_rng::range(0, 16)) * bpp;
      s = make_surf(0, fmt, w, h, w * bpp + pad);
      s.base = alloc(64'(s.stride) * 64'(h) + 64);
      s.swz = swz;
      if (64'(s.stride) * 64'(h) <= 64'h40000) tb_memory::randomize_region(s.base, 64'(s.stride) * 64'(h));
      return s;
    endfunction

    function tb_surf_t with_rect(tb_surf_t s, int x, int y, int w, int h);
      s.x = x;
      s.y = y;
      s.w = w;
      s.h = h;
      return s;
    endfunction

    // Job builders
    function tb_desc fill_job(tb_surf_t dst, bit [31:0] color);
      tb_desc d;
      d = new();
      d.op = OP_FILL;
      d.dst = dst;
      d.fill = color;
      return d;
    endfunction

    // Source rect size for a destination rect under a mode
    function void source_size(int mode, int w, int h, output int sw, output int sh);
      if (mode == 1 || mode == 3 || mode == 6 || mode == 7) begin
        sw = h;
        sh = w;
      end else begin
        sw = w;
        sh = h;
      end
    endfunction

    function tb_desc copy_job(tb_surf_t src, tb_surf_t dst, int mode = 0);
      tb_desc d;
      d = new();
      d.op = OP_BLEND;
      d.rule = PD_SRC;
      d.src1 = src;
      d.src1_en = 1;
      d.dst = dst;
      d.mode = mode;
      return d;
    endfunction

    function tb_desc blend_job(tb_surf_t src1, tb_surf_t src2, tb_surf_t dst, int rule,
                               int mode = 0);
      tb_desc d;
      d = copy_job(src1, dst, mode);
      d.rule = rule;
      d.src2 = src2;
      d.src2_en = 1;
      return d;
    endfunction

    // A source surface with a rect that fits a destination rect under a mode
    function tb_surf_t source_for(int mode, int w, int h, bit [7:0] swz = SWZ_ARGB);
      tb_surf_t s;
      int sw;
      int sh;
      int ox;
      int oy;
      source_size(mode, w, h, sw, sh);
      ox = int'(tb_rng::range(0, 5));
      oy = int'(tb_rng::range(0, 3));
      s = surface(sw + ox + int'(tb_rng::range(0, 4)), sh + oy + int'(tb_rng::range(0, 2)), swz);
      return with_rect(s, ox, oy, sw, sh);
    endfunction

    function tb_desc random_job(int max_size = 64);
      tb_desc d;
      tb_surf_t dst;
      int w;
      int h;
      int kind;
      w = int'(tb_rng::range(1, max_size));
      h = int'(tb_rng::range(1, max_size));
      dst = surface(w + int'(tb_rng::range(0, 8)), h + int'(tb_rng::range(0, 4)), any_swizzle());
      dst = with_rect(dst, int'(tb_rng::range(0, dst.width - w)), int'(tb_rng::range(0, dst.height - h)), w, h);
      kind = int'(tb_rng::range(0, 3));
      case (kind)
        0: d = fill_job(dst, tb_rng::word());
        1: d = copy_job(source_for(0, w, h, any_swizzle()), dst);
        2: begin
          d = blend_job(source_for(0, w, h, any_swizzle()), source_for(0, w, h, any_swizzle()), dst,
                        PD_SRC_OVER);
          d.src1.premul = tb_rng::chance(50);
          d.galpha = 8'(tb_rng::range(0, 255));
        end
        default: begin
          d = new();
          d.mode = int'(tb_rng::range(0, 7));
          d = copy_job(source_for(d.mode, w, h, any_swizzle()), dst, d.mode);
        end
      endcase
      return d;
    endfunction

    // Any supported operation, mode, scale, mask and clip on small surfaces
    function tb_desc random_mixed_job(int max_size = 48);
      tb_desc d;
      tb_surf_t dst;
      int w;
      int h;
      int wp;
      int hp;
      int sw;
      int sh;
      bit [31:0] steps[6];
      steps = '{32'h0080_0000, STEP_ONE, STEP_ONE, 32'h0180_0000, 32'h0200_0000, 32'h03B3_3333};
      w = int'(tb_rng::range(1, max_size));
      h = int'(tb_rng::range(1, max_size));
      dst = surface(w + int'(tb_rng::range(0, 8)), h + int'(tb_rng::range(0, 4)), any_swizzle());
      dst = with_rect(dst, int'(tb_rng::range(0, dst.width - 1)), int'(tb_rng::range(0, dst.height - 1)), w, h);
      dst.premul = tb_rng::chance(70);
      d = new();
      d.mode = int'(tb_rng::range(0, 7));
      d.dst = dst;
      d.op = int'(tb_rng::range(0, 2));
      d.fill = tb_rng::word();
      d.rule = int'(tb_rng::range(0, PD_RULES - 1));
      d.rop = 8'(tb_rng::range(0, 255));
      d.galpha = tb_rng::chance(50) ? 8'hFF : 8'(tb_rng::range(0, 255));
      d.brush = {tb_rng::word(), tb_rng::word()};
      d.brush_fg = tb_rng::word();
      d.brush_bg = tb_rng::word();
      d.brush_ox = int'(tb_rng::range(0, 7));
      d.brush_oy = int'(tb_rng::range(0, 7));
      d.hstep1 = steps[tb_rng::range(0, 5)];
      d.vstep1 = steps[tb_rng::range(0, 5)];
      d.hstep2 = tb_rng::chance(50) ? STEP_ONE : steps[tb_rng::range(0, 5)];
      d.vstep2 = tb_rng::chance(50) ? STEP_ONE : steps[tb_rng::range(0, 5)];
      d.fix_inverses();
      source_size(d.mode, w, h, wp, hp);

      // Source rects about as large as the steps ask for
      sw = int'((64'(wp) * 64'(d.hstep1)) >> 24);
      sh = int'((64'(hp) * 64'(d.vstep1)) >> 24);
      d.src1 = source_for(0, (sw < 1) ? 1 : sw, (sh < 1) ? 1 : sh, any_swizzle());
      d.src1.premul = tb_rng::chance(60);
      if (tb_rng::chance(10)) d.src1 = solid_surf(tb_rng::word(), 1, 1);
      d.src1_en = 1;
      d.src2_en = 1;
      if (tb_rng::chance(40)) begin
        d.src2_is_dst = 1;
      end else begin
        sw = int'((64'(wp) * 64'(d.hstep2)) >> 24);
        sh = int'((64'(hp) * 64'(d.vstep2)) >> 24);
        d.src2 = source_for(0, (sw < 1) ? 1 : sw, (sh < 1) ? 1 : sh, any_swizzle());
        d.src2.premul = tb_rng::chance(60);
      end
      if (d.op == OP_BLEND && tb_rng::chance(30)) begin
        d.mask = with_rect(surface(w + 2, h + 1, SWZ_ARGB, int'(tb_rng::range(0, 8)), FMT_A8), 1, 0, w, h);
        d.mask_en = 1;
      end
      if (tb_rng::chance(25))
        for (int k = 0; k < 4; k++)
          if (tb_rng::chance(60))
            d.set_clip(k, int'(tb_rng::range(0, dst.width)), int'(tb_rng::range(0, dst.height)),
                       int'(tb_rng::range(0, dst.width + 4)), int'(tb_rng::range(0, dst.height + 4)));
      return d;
    endfunction

    task automatic test_random_mix();
      for (int q = 0; q < 6; q++) setup(q * 3, 3, int'(tb_rng::range(1, 16)), q == 0);
      for (int q = 0; q < 6; q++) begin
        automatic int qq = q * 3;
        fork
          begin
            tb_desc list[$];
            repeat (10) list.push_back(random_mixed_job());
            run_jobs(qq, list);
          end
        join_none
      end
      wait fork;
    endtask

    task automatic setup(int q, int ring_log2 = 4, int weight = 1, bit rt = 0);
      host_of(q).setup_queue(q, ring_base(q), ring_log2, weight, rt);
    endtask

    task automatic run_jobs(int q, tb_desc list[$]);
      tb_host h;
      h = host_of(q);
      while (list.size() > 0) begin
        while (list.size() > 0 && (h.queues[q].tail + 1) % h.queues[q].ring_size() !=
               h.queues[q].head)
          void'(h.submit(q, list.pop_front()));
        h.doorbell(q);
        h.wait_idle(q);
        if (tb_run::errors >= tb_run::max_errors) return;
      end
    endtask

    task automatic run_one(int q, tb_desc d);
      tb_desc list[$];
      list.push_back(d);
      run_jobs(q, list);
    endtask

    // Fill and copy

    task automatic test_fill_basic();
      tb_desc list[$];
      tb_surf_t s;
      setup(0);
      s = surface(100, 40, SWZ_ABGR, 32);
      list.push_back(fill_job(with_rect(s, 3, 5, 61, 17), tb_rng::word()));
      s = surface(1, 50, SWZ_RGBA, 0);
      list.push_back(fill_job(s, tb_rng::word()));
      s = surface(300, 1, SWZ_BGRA);
      list.push_back(fill_job(with_rect(s, 7, 0, 250, 1), tb_rng::word()));
      s = surface(37, 9);
      list.push_back(fill_job(with_rect(s, 30, 2, 20, 10), tb_rng::word()));
      s = surface(64, 64, SWZ_ARGB, 0);
      list.push_back(fill_job(s, tb_rng::word()));
      s = surface(600, 3, SWZ_ABGR, 4);
      list.push_back(fill_job(with_rect(s, 5, 1, 590, 2), tb_rng::word()));
      repeat (6) begin
        tb_desc d;
        d = random_job();
        d.op = OP_FILL;
        list.push_back(d);
      end
      run_jobs(0, list);
    endtask

    task automatic test_copy_basic();
      tb_desc list[$];
      tb_desc d;
      int w;
      int h;
      setup(1);
      foreach (swizzles[i]) begin
        w = int'(tb_rng::range(20, 90));
        h = int'(tb_rng::range(5, 40));
        list.push_back(copy_job(source_for(0, w, h, swizzles[i]),
                                with_rect(surface(w + 5, h + 3, swizzles[(i+1)%4]), 3, 1, w, h)));
      end
      list.push_back(copy_job(source_for(0, 1, 47), with_rect(surface(1, 47, SWZ_ARGB, 0), 0, 0, 1, 47)));
      list.push_back(copy_job(source_for(0, 333, 1), with_rect(surface(340, 1), 7, 0, 333, 1)));
      list.push_back(copy_job(source_for(0, 1, 1), with_rect(surface(9, 9), 8, 8, 1, 1)));
      list.push_back(copy_job(source_for(0, 700, 5), with_rect(surface(710, 6), 9, 1, 700, 5)));
      d = copy_job(source_for(0, 33, 31), with_rect(surface(40, 40), 5, 7, 33, 31));
      d.src1.premul = 0;
      d.dst.premul = 0;
      list.push_back(d);
      d = copy_job(source_for(0, 30, 20), with_rect(surface(60, 30), 20, 5, 30, 20));
      d.dst.x = 45;
      list.push_back(d);
      repeat (4) list.push_back(copy_job(source_for(0, 17, 9, any_swizzle()),
                                         with_rect(surface(17, 9, any_swizzle()), 0, 0, 17, 9)));
      run_jobs(1, list);
    endtask

    // Clips

    task automatic test_clip_basic();
      tb_desc list[$];
      tb_desc d;
      tb_surf_t dst;
      setup(2);
      dst = with_rect(surface(200, 100), 5, 3, 190, 90);
      d = fill_job(dst, tb_rng::word());
      d.set_clip(0, 10, 7, 45, 70);
      d.set_clip(1, 40, 33, 190, 41);
      list.push_back(d);
      d = copy_job(source_for(0, 190, 90), dst);
      d.set_clip(0, 31, 0, 33, 100);
      d.set_clip(2, 0, 31, 200, 34);
      d.set_clip(3, 60, 60, 50, 80);
      list.push_back(d);
      d = copy_job(source_for(0, 190, 90), dst);
      d.set_clip(1, 63, 20, 97, 95);
      d.clip_en = 4'b1010;
      d.set_clip(3, 150, 0, 250, 10);
      list.push_back(d);
      d = blend_job(source_for(0, 120, 60), source_for(0, 120, 60), with_rect(surface(130, 70), 4, 6, 120, 60),
                    PD_SRC_OVER);
      d.set_clip(0, 0, 0, 37, 70);
      d.set_clip(1, 90, 40, 130, 70);
      list.push_back(d);
      run_jobs(2, list);
    endtask

    task automatic test_clip_empty();
      tb_desc list[$];
      tb_desc d;
      tb_surf_t dst;
      setup(3);

      // Trailing slices removed, then leading and trailing slices removed
      dst = surface(1400, 6);
      d = copy_job(source_for(0, 1400, 6), dst);
      d.set_clip(0, 0, 0, 300, 6);
      list.push_back(d);
      d = copy_job(source_for(0, 1400, 6), dst);
      d.set_clip(0, 600, 1, 700, 5);
      list.push_back(d);
      d = fill_job(with_rect(dst, 0, 0, 1400, 6), tb_rng::word());
      d.set_clip(0, 1030, 0, 1040, 6);
      list.push_back(d);

      // Every tile removed
      dst = surface(64, 64);
      d = copy_job(source_for(0, 64, 64), dst);
      d.set_clip(0, 500, 500, 600, 600);
      list.push_back(d);
      d = fill_job(dst, tb_rng::word());
      d.set_clip(0, 10, 10, 10, 40);
      d.set_clip(1, 20, 30, 40, 20);
      list.push_back(d);
      d = copy_job(source_for(3, 64, 64), dst, 3);
      d.set_clip(2, 64, 0, 100, 64);
      list.push_back(d);
      run_jobs(3, list);
      if (tb_run::errors > 0) return;

      // Empty destination rects are not checked and complete with 0 bytes
      list.delete();
      list.push_back(fill_job(with_rect(surface(32, 32), 4, 4, 0, 10), tb_rng::word()));
      list.push_back(copy_job(source_for(0, 10, 1), with_rect(surface(32, 32), 4, 4, 10, 0)));
      list.push_back(fill_job(with_rect(surface(32, 32), 0, 0, 0, 0), tb_rng::word()));
      run_jobs(3, list);
    endtask

    // Submit one job that must halt the queue with a syndrome, then resume
    task automatic expect_rejected(int q, tb_desc d, int syn_expected);
      tb_host h;
      tb_job job;
      int syn;
      longint unsigned addr;
      int index;
      h = host_of(q);
      job = h.submit(q, d, 1, 1);
      h.doorbell(q);
      h.wait_fault(q, syn, addr, index);
      if (syn < 0) return;
      if (syn != syn_expected || addr != 0 || index != job.index)
        tb_run::fail($sformatf("%s (%s): fault syndrome 0x%02h address 0x%0h index %0d, expected 0x%02h, 0, %0d",
                               job.name(), d.describe(), syn, addr, index, syn_expected, job.index));
      resume(q);
    endtask

    task automatic resume(int q);
      tb_host h;
      bit [31:0] head;
      h = host_of(q);
      h.wr(q, REG_CTRL, CTRL_ENABLE | CTRL_RESUME);
      void'(h.drop_failed(q));
      repeat (4) @(posedge vif.clk);
      h.collect(q);
    endtask

    // Modes

    task automatic test_modes_paired();
      tb_desc list[$];
      int w;
      int h;
      setup(4);
      for (int mode = 0; mode < 8; mode++) begin
        w = (mode % 2 == 0) ? 40 : 70;
        h = (mode % 2 == 0) ? 24 : 45;
        list.push_back(copy_job(source_for(mode, w, h, any_swizzle()),
                                with_rect(surface(w + 3, h + 2, any_swizzle()), 2, 1, w, h), mode));
      end
      for (int mode = 0; mode < 8; mode++)
        list.push_back(copy_job(source_for(mode, 33, 65), with_rect(surface(40, 70), 7, 5, 33, 65), mode));
      run_jobs(4, list);
    endtask

    task automatic test_modes_two_src();
      tb_desc list[$];
      tb_desc d;
      setup(5);
      for (int mode = 0; mode < 8; mode++) begin
        d = blend_job(source_for(mode, 45, 37, any_swizzle()), source_for(mode, 45, 37, any_swizzle()),
                      with_rect(surface(50, 40, any_swizzle()), 3, 2, 45, 37), PD_SRC_OVER, mode);
        d.src1.premul = mode[0];
        list.push_back(d);
      end
      run_jobs(5, list);
    endtask

    task automatic test_modes_interleave();
      tb_desc first[$];
      tb_desc second[$];
      setup(6);
      setup(12);
      for (int mode = 0; mode < 8; mode++) begin
        first.push_back(copy_job(source_for(mode, 64, 40), with_rect(surface(70, 40), 6, 0, 64, 40), mode));
        second.push_back(copy_job(source_for(7 - mode, 40, 64), with_rect(surface(40, 70), 0, 5, 40, 64),
                                  7 - mode));
      end
      fork
        run_jobs(6, first);
        run_jobs(12, second);
      join
    endtask

    // Composition

    task automatic test_blend_rules();
      tb_desc first[$];
      tb_desc second[$];
      tb_desc d;
      setup(7);
      setup(8);
      for (int rule = 0; rule < PD_RULES; rule++) begin
        for (int straight = 0; straight < 2; straight++) begin
          d = blend_job(source_for(0, 37, 23), source_for(0, 37, 23), with_rect(surface(40, 25), 1, 2, 37, 23),
                        rule);
          d.src1.premul = !straight;
          d.src2.premul = !straight;
          d.dst.premul = !straight;
          if (tb_rng::chance(50)) d.galpha = 8'(tb_rng::range(0, 255));
          if (straight) first.push_back(d);
          else second.push_back(d);
        end
      end

      // Mask and global alpha together, and the destination read back
      d = blend_job(source_for(0, 50, 30), source_for(0, 50, 30), with_rect(surface(52, 31), 2, 1, 50, 30),
                    PD_SRC_OVER);
      d.mask = with_rect(surface(60, 34, SWZ_ARGB, 3, FMT_A8), 5, 2, 50, 30);
      d.mask_en = 1;
      d.galpha = 8'd200;
      first.push_back(d);
      d = blend_job(source_for(0, 50, 30), source_for(0, 50, 30), with_rect(surface(52, 31), 2, 1, 50, 30),
                    PD_SRC_ATOP);
      d.mask = with_rect(surface(20, 10, SWZ_ARGB, 0, FMT_A8), 0, 0, 20, 10);
      d.mask_en = 1;
      second.push_back(d);
      for (int rule = 0; rule < PD_RULES; rule += 3) begin
        d = copy_job(source_for(0, 36, 20), with_rect(surface(40, 22), 2, 1, 36, 20));
        d.rule = rule;
        d.src2_en = 1;
        d.src2_is_dst = 1;
        d.dst.premul = rule[0];
        d.galpha = 8'(tb_rng::range(0, 255));
        if (rule > 6) begin
          d.mask = solid_surf(tb_rng::word(), 1, 1);
          d.mask_en = 1;
        end
        second.push_back(d);
      end
      d = blend_job(solid_surf(32'h80FF_4020, 1, 1), source_for(0, 30, 30), with_rect(surface(30, 30), 0, 0, 30, 30),
                    PD_SRC_OVER);
      d.src1.premul = 0;
      first.push_back(d);
      fork
        run_jobs(7, first);
        run_jobs(8, second);
      join
    endtask

    task automatic test_rop3();
      tb_desc list[$];
      tb_desc d;
      bit [7:0] codes[$];
      setup(9);
      codes = '{8'hCC, 8'hAA, 8'h66, 8'hF0, 8'h5A, 8'h96, 8'hB8, 8'hE2, 8'h00, 8'hFF, 8'h33, 8'h88};
      repeat (4) codes.push_back(8'(tb_rng::range(0, 255)));
      foreach (codes[i]) begin
        d = new();
        d.op = OP_ROP;
        d.rop = codes[i];
        d.mode = (i >= 12) ? int'(tb_rng::range(0, 7)) : 0;
        d.dst = with_rect(surface(45, 21, any_swizzle()), 3, 1, 41, 19);
        d.src1 = source_for(d.mode, 41, 19, any_swizzle());
        d.src1_en = 1;
        d.src2_en = 1;
        if (i % 2 == 0) d.src2_is_dst = 1;
        else d.src2 = source_for(d.mode, 41, 19, any_swizzle());
        d.brush = {tb_rng::word(), tb_rng::word()};
        d.brush_fg = tb_rng::word();
        d.brush_bg = tb_rng::word();
        d.brush_ox = int'(tb_rng::range(0, 7));
        d.brush_oy = int'(tb_rng::range(0, 7));
        list.push_back(d);
      end
      run_jobs(9, list);
    endtask

    // Area scaling of a source rect sw x sh onto a destination rect w x h
    function tb_desc scaled_copy(int sw, int sh, int w, int h, bit [31:0] hstep, bit [31:0] vstep,
                                 int mode = 0);
      tb_desc d;
      tb_surf_t src;
      src = surface(sw + 3, sh + 2, any_swizzle());
      src = with_rect(src, 2, 1, sw, sh);
      d = copy_job(src, with_rect(surface(w + 4, h + 2, any_swizzle()), 1, 1, w, h), mode);
      d.hstep1 = hstep;
      d.vstep1 = vstep;
      d.fix_inverses();
      return d;
    endfunction

    task automatic test_scale_down();
      tb_desc list[$];
      tb_desc d;
      setup(10);
      list.push_back(scaled_copy(64, 48, 32, 24, 32'h0200_0000, 32'h0200_0000));
      list.push_back(scaled_copy(74, 37, 20, 10, 32'h03B3_3333, 32'h03B3_3333));
      list.push_back(scaled_copy(256, 64, 16, 4, 32'h1000_0000, 32'h1000_0000));
      list.push_back(scaled_copy(512, 1, 32, 1, 32'h1000_0000, STEP_ONE));
      list.push_back(scaled_copy(1, 128, 1, 8, STEP_ONE, 32'h1000_0000));
      list.push_back(scaled_copy(128, 1, 64, 1, 32'h0200_0000, STEP_ONE));
      list.push_back(scaled_copy(1, 37, 1, 10, STEP_ONE, 32'h03B3_3333));
      list.push_back(scaled_copy(100, 60, 50, 16, 32'h0200_0000, 32'h03B3_3333));
      list.push_back(scaled_copy(1100, 8, 550, 4, 32'h0200_0000, 32'h0200_0000));
      list.push_back(scaled_copy(48, 64, 32, 24, 32'h0200_0000, 32'h0200_0000, 1));
      d = scaled_copy(64, 64, 32, 32, 32'h0200_0000, 32'h0200_0000);
      d.op = OP_BLEND;
      d.rule = PD_SRC_OVER;
      d.src2 = source_for(0, 32, 32);
      d.src2_en = 1;
      d.src1.premul = 0;
      list.push_back(d);
      run_jobs(10, list);
    endtask

    task automatic test_scale_up();
      tb_desc list[$];
      setup(11);
      list.push_back(scaled_copy(16, 12, 32, 24, 32'h0080_0000, 32'h0080_0000));
      list.push_back(scaled_copy(20, 1, 40, 2, 32'h0080_0000, 32'h0080_0000));
      list.push_back(scaled_copy(1, 10, 2, 20, 32'h0080_0000, 32'h0080_0000));
      list.push_back(scaled_copy(1, 4, 16, 64, 32'h0010_0000, 32'h0010_0000));
      list.push_back(scaled_copy(4, 1, 64, 16, 32'h0010_0000, 32'h0010_0000));
      list.push_back(scaled_copy(300, 10, 600, 20, 32'h0080_0000, 32'h0080_0000));
      list.push_back(scaled_copy(20, 30, 60, 40, 32'h0080_0000, 32'h0080_0000, 3));
      list.push_back(scaled_copy(23, 17, 40, 30, 32'h0093_3333, 32'h0091_0000));
      run_jobs(11, list);
    endtask

    // Extreme steps whose output crosses slice and tile edges
    task automatic test_scale_edges();
      tb_desc list[$];
      tb_desc d;
      setup(12);
      list.push_back(scaled_copy(40, 2, 640, 32, 32'h0010_0000, 32'h0010_0000));
      list.push_back(scaled_copy(1, 3, 16, 48, 32'h0010_0000, 32'h0010_0000, 3));
      d = scaled_copy(16, 1, 1, 1, 32'h1000_0000, 32'h1000_0000);
      d.src1 = with_rect(make_surf(alloc(9700 * 4 * 17), FMT_ARGB8888, 9700, 17), 7, 1, 9600, 16);
      d.dst = with_rect(surface(610, 3), 3, 1, 600, 1);
      list.push_back(d);
      d = scaled_copy(16, 1, 1, 1, 32'h1000_0000, 32'h1000_0000);
      d.src1 = with_rect(make_surf(alloc(40 * 4 * 1100), FMT_ARGB8888, 40, 1100), 3, 2, 32, 1056);
      d.dst = with_rect(surface(70, 4), 1, 1, 66, 2);
      d.mode = 1;
      list.push_back(d);
      list.push_back(scaled_copy(2, 300, 32, 600, 32'h0010_0000, 32'h0080_0000));
      run_jobs(12, list);
    endtask

    // Sixteen queues on three hosts

    task automatic run_queue_random(int q, int jobs);
      tb_desc list[$];
      repeat (jobs) list.push_back(random_job(48));
      run_jobs(q, list);
    endtask

    task automatic test_multi_queue();
      for (int q = 0; q < QUEUES; q++)
        setup(q, (q % 3 == 0) ? 2 : 3, int'(tb_rng::range(1, 16)), q < 2 || q == 11);
      for (int q = 0; q < QUEUES; q++) begin
        automatic int qq = q;
        fork
          run_queue_random(qq, (qq % 3 == 0) ? 9 : 6);
        join_none
      end
      wait fork;

      // Byte counters of every queue against the traffic seen by the memory
      for (int q = 0; q < QUEUES; q++) begin
        check_counter(q, REG_RD_BYTES_LO, tb_scoreboard::queue_read_bytes[q], "RD_BYTES");
        check_counter(q, REG_WR_BYTES_LO, tb_scoreboard::queue_write_bytes[q], "WR_BYTES");
      end
    endtask

    // ENABLE gates new jobs, and IRQ_DONE is set only by jobs that ask for it
    task automatic test_queue_enable();
      tb_job jobs[$];
      tb_desc d;
      bit [31:0] value;
      setup(14);
      passenger.wr(14, REG_CTRL, 0);
      for (int i = 0; i < 3; i++) begin
        d = random_job(40);
        d.irq_en = (i != 2);
        jobs.push_back(passenger.submit(14, d));
      end
      passenger.doorbell(14);
      repeat (3000) @(posedge vif.clk);
      foreach (jobs[i])
        if (jobs[i].first_read_cycle != 0 || jobs[i].bytes_written != 0)
          tb_run::fail($sformatf("%s ran while ENABLE was 0", jobs[i].name()));
      passenger.rd(14, REG_HEAD, value);
      if (value != 0) tb_run::fail($sformatf("HEAD moved to %0d while ENABLE was 0", value));
      passenger.rd(14, REG_STATUS, value);
      if (value != 0) tb_run::fail($sformatf("STATUS is 0x%0h while ENABLE was 0", value));

      // Enable, wait for all three by HEAD, then only the first two may have set DONE
      passenger.wr(14, REG_IRQ_ENABLE, 0);
      passenger.wr(14, REG_CTRL, CTRL_ENABLE);
      poll_head(14, 2);
      passenger.wr(14, REG_IRQ_STATUS, IRQ_DONE);
      wait_head(14);
      passenger.rd(14, REG_IRQ_STATUS, value);
      if (value != 0) tb_run::fail($sformatf("IRQ_STATUS is 0x%0h after a job without IRQ_DONE", value));

      // A TAIL write while a job runs adds jobs behind it
      d = copy_job(source_for(0, 300, 30), with_rect(surface(300, 30), 0, 0, 300, 30));
      jobs.push_back(passenger.submit(14, d));
      passenger.doorbell(14);
      wait_until_first_read(jobs[3]);
      repeat (2) jobs.push_back(passenger.submit(14, random_job(32)));
      passenger.doorbell(14);
      passenger.wr(14, REG_IRQ_ENABLE, IRQ_DONE | IRQ_FAULT);
      wait_head(14);

      // ENABLE cleared while a job runs
      jobs.push_back(passenger.submit(14, copy_job(source_for(0, 300, 30), with_rect(surface(300, 30), 0, 0, 300, 30))));
      jobs.push_back(passenger.submit(14, random_job(32)));
      passenger.doorbell(14);
      wait_until_first_read(jobs[6]);
      passenger.wr(14, REG_CTRL, 0);
      wait_until_record(jobs[6]);

      // The next job may have been fetched already, and then it finishes too,
      // however long it runs
      poll_status_idle(14);
      passenger.wr(14, REG_CTRL, CTRL_ENABLE);
      wait_head(14);
    endtask

    task automatic poll_status_idle(int q, int max_polls = 20000);
      bit [31:0] status;
      repeat (max_polls) begin
        host_of(q).rd(q, REG_STATUS, status);
        if (status == 0) return;
        repeat (20) @(posedge vif.clk);
      end
      tb_run::fail($sformatf("queue %0d: STATUS is 0x%0h with ENABLE 0 long after the running jobs", q, status));
    endtask

    task automatic poll_head(int q, int target, int max_polls = 20000);
      bit [31:0] head;
      repeat (max_polls) begin
        host_of(q).rd(q, REG_HEAD, head);
        if (int'(head) == target) return;
        repeat (20) @(posedge vif.clk);
      end
      tb_run::fail($sformatf("queue %0d: HEAD never reached %0d", q, target));
    endtask

    task automatic wait_until_record(tb_job job, int max_cycles = 400000);
      int waited;
      waited = 0;
      while (!job.record_seen && waited < max_cycles) begin
        @(posedge vif.clk);
        waited++;
      end
      if (!job.record_seen) tb_run::fail($sformatf("%s wrote no record", job.name()));
    endtask

    task automatic wait_until_first_read(tb_job job, int max_cycles = 400000);
      int waited;
      waited = 0;
      while (job.first_read_cycle == 0 && waited < max_cycles) begin
        @(posedge vif.clk);
        waited++;
      end
      if (job.first_read_cycle == 0) tb_run::fail($sformatf("%s never read", job.name()));
    endtask

    // Registers

    task automatic expect_read(int addr, bit [2:0] prot, bit [31:0] value, bit [1:0] resp_expected,
                               string what);
      bit [31:0] data;
      bit [1:0] resp;
      bus.read(addr, prot, data, resp);
      if (data !== value || resp !== resp_expected)
        tb_run::fail($sformatf("%s: read of 0x%05h gave 0x%08h resp %0d, expected 0x%08h resp %0d",
                               what, addr, data, resp, value, resp_expected));
    endtask

    task automatic expect_write(int addr, bit [31:0] data, bit [3:0] strb, bit [2:0] prot,
                                bit [1:0] resp_expected, string what);
      bit [1:0] resp;
      bus.write(addr, data, strb, prot, resp);
      if (resp !== resp_expected)
        tb_run::fail($sformatf("%s: write of 0x%05h answered %0d, expected %0d", what, addr, resp,
                               resp_expected));
    endtask

    task automatic test_regs_reset();
      int base;
      bit [2:0] ns;
      ns = 3'b010;
      for (int q = 0; q < QUEUES; q++) begin
        base = q * QUEUE_PAGE;
        expect_read(base + REG_RING_BASE_LO, ns, 0, RESP_OKAY, "RING_BASE_LO reset");
        expect_read(base + REG_RING_BASE_HI, ns, 0, RESP_OKAY, "RING_BASE_HI reset");
        expect_read(base + REG_RING_SIZE, ns, 0, RESP_OKAY, "RING_SIZE reset");
        expect_read(base + REG_HEAD, ns, 0, RESP_OKAY, "HEAD reset");
        expect_read(base + REG_TAIL, ns, 0, RESP_OKAY, "TAIL reset");
        expect_read(base + REG_WEIGHT, ns, 1, RESP_OKAY, "WEIGHT reset");
        expect_read(base + REG_CLASS, ns, 0, RESP_OKAY, "CLASS reset");
        expect_read(base + REG_CTRL, ns, 0, RESP_OKAY, "CTRL reset");
        expect_read(base + REG_STATUS, ns, 0, RESP_OKAY, "STATUS reset");
        expect_read(base + REG_IRQ_STATUS, ns, 0, RESP_OKAY, "IRQ_STATUS reset");
        expect_read(base + REG_IRQ_ENABLE, ns, 0, RESP_OKAY, "IRQ_ENABLE reset");
        expect_read(base + REG_FAULT_SYN, ns, 0, RESP_OKAY, "FAULT_SYN reset");
        expect_read(base + REG_FAULT_ADDR_LO, ns, 0, RESP_OKAY, "FAULT_ADDR_LO reset");
        expect_read(base + REG_FAULT_ADDR_HI, ns, 0, RESP_OKAY, "FAULT_ADDR_HI reset");
        expect_read(base + REG_FAULT_INDEX, ns, 0, RESP_OKAY, "FAULT_INDEX reset");
        expect_read(base + REG_RD_BYTES_LO, ns, 0, RESP_OKAY, "RD_BYTES_LO reset");
        expect_read(base + REG_RD_BYTES_HI, ns, 0, RESP_OKAY, "RD_BYTES_HI reset");
        expect_read(base + REG_WR_BYTES_LO, ns, 0, RESP_OKAY, "WR_BYTES_LO reset");
        expect_read(base + REG_WR_BYTES_HI, ns, 0, RESP_OKAY, "WR_BYTES_HI reset");
        expect_read(base + 'h03C, ns, 0, RESP_OKAY, "unmapped queue word");
        expect_read(base + 'hFFC, ns, 0, RESP_OKAY, "unmapped queue word");
        base = SECURE_PAGE + q * SECURE_STRIDE;
        expect_read(base + SEC_STREAM_ID, 3'b000, q, RESP_OKAY, "STREAM_ID reset");
        expect_read(base + SEC_PROT, 3'b000, PROT_RESET, RESP_OKAY, "PROT reset");
        expect_read(base + SEC_TOK_RATE, 3'b000, 32'h2000, RESP_OKAY, "TOK_RATE reset");
        expect_read(base + SEC_TOK_DEPTH, 3'b000, 32'h10_0000, RESP_OKAY, "TOK_DEPTH reset");
        expect_read(base + SEC_RD_CAP, 3'b000, 88, RESP_OKAY, "RD_CAP reset");
        expect_read(base + SEC_QOS, 3'b000, 32'h001C_0000, RESP_OKAY, "QOS reset");
        expect_read(base + SEC_BW_RATE, 3'b000, 32'h2000, RESP_OKAY, "BW_RATE reset");
        expect_read(base + SEC_BW_DEPTH, 3'b000, 32'h10_0000, RESP_OKAY, "BW_DEPTH reset");
      end
      expect_read(SECURE_PAGE + 'h200, 3'b000, 0, RESP_OKAY, "unmapped secure word");
      expect_read(INFO_PAGE + INFO_ID, ns, INFO_ID_VALUE, RESP_OKAY, "ID");
      expect_read(INFO_PAGE + INFO_VERSION, ns, INFO_VERSION_VALUE, RESP_OKAY, "VERSION");
      expect_read(INFO_PAGE + INFO_CONFIG, 3'b000, 32'h6020_0010, RESP_OKAY, "CONFIG");
      expect_read(INFO_PAGE + 'h00C, ns, 0, RESP_OKAY, "unmapped info word");

      // Access types
      for (int q = 0; q < QUEUES; q += 5) begin
        base = q * QUEUE_PAGE;
        expect_write(base + REG_RING_BASE_LO, 32'hDEAD_BEEF, 4'hF, ns, RESP_OKAY, "RING_BASE_LO");
        expect_read(base + REG_RING_BASE_LO, ns, 32'hDEAD_BE00, RESP_OKAY, "RING_BASE_LO low bits");
        expect_write(base + REG_RING_BASE_HI, 32'hFFFF_FFA5, 4'hF, ns, RESP_OKAY, "RING_BASE_HI");
        expect_read(base + REG_RING_BASE_HI, ns, 32'hA5, RESP_OKAY, "RING_BASE_HI width");
        expect_write(base + REG_RING_SIZE, 15, 4'hF, ns, RESP_OKAY, "RING_SIZE");
        expect_read(base + REG_RING_SIZE, ns, 12, RESP_OKAY, "RING_SIZE clamp");
        expect_write(base + REG_RING_SIZE, 3, 4'hF, ns, RESP_OKAY, "RING_SIZE");
        expect_read(base + REG_RING_SIZE, ns, 3, RESP_OKAY, "RING_SIZE");
        expect_write(base + REG_WEIGHT, 0, 4'hF, ns, RESP_OKAY, "WEIGHT");
        expect_read(base + REG_WEIGHT, ns, 1, RESP_OKAY, "WEIGHT 0 stores 1");
        expect_write(base + REG_WEIGHT, 31, 4'hF, ns, RESP_OKAY, "WEIGHT");
        expect_read(base + REG_WEIGHT, ns, 16, RESP_OKAY, "WEIGHT clamp");
        expect_write(base + REG_WEIGHT, 7, 4'hF, ns, RESP_OKAY, "WEIGHT");
        expect_read(base + REG_WEIGHT, ns, 7, RESP_OKAY, "WEIGHT");
        expect_write(base + REG_CLASS, 32'hFFFF_FFFF, 4'hF, ns, RESP_OKAY, "CLASS");
        expect_read(base + REG_CLASS, ns, 1, RESP_OKAY, "CLASS width");
        expect_write(base + REG_IRQ_ENABLE, 32'hFFFF_FFFF, 4'hF, ns, RESP_OKAY, "IRQ_ENABLE");
        expect_read(base + REG_IRQ_ENABLE, ns, 3, RESP_OKAY, "IRQ_ENABLE width");
        expect_write(base + REG_HEAD, 5, 4'hF, ns, RESP_OKAY, "HEAD");
        expect_read(base + REG_HEAD, ns, 0, RESP_OKAY, "HEAD is read-only");
        expect_write(base + REG_STATUS, 32'hFFFF_FFFF, 4'hF, ns, RESP_OKAY, "STATUS");
        expect_read(base + REG_STATUS, ns, 0, RESP_OKAY, "STATUS is read-only");
        expect_write(base + REG_FAULT_SYN, 32'hFF, 4'hF, ns, RESP_OKAY, "FAULT_SYN");
        expect_read(base + REG_FAULT_SYN, ns, 0, RESP_OKAY, "FAULT_SYN is read-only");
        expect_write(base + REG_RD_BYTES_LO, 32'hFF, 4'hF, ns, RESP_OKAY, "RD_BYTES_LO");
        expect_read(base + REG_RD_BYTES_LO, ns, 0, RESP_OKAY, "RD_BYTES_LO is read-only");
        expect_write(base + REG_TAIL, 32'h0000_0FFF, 4'hF, ns, RESP_OKAY, "TAIL");
        expect_read(base + REG_TAIL, ns, 7, RESP_OKAY, "TAIL masked to the ring size");
        expect_write(base + REG_TAIL, 0, 4'hF, ns, RESP_OKAY, "TAIL");
        expect_write(base + REG_IRQ_STATUS, 32'h3, 4'hF, ns, RESP_OKAY, "IRQ_STATUS");
        expect_read(base + REG_IRQ_STATUS, ns, 0, RESP_OKAY, "IRQ_STATUS W1C of clear bits");
        expect_write(base + REG_CTRL, CTRL_ABORT | CTRL_RESUME, 4'hF, ns, RESP_OKAY, "CTRL");
        expect_read(base + REG_CTRL, ns, 0, RESP_OKAY, "CTRL ABORT and RESUME read 0");
        expect_read(base + REG_STATUS, ns, 0, RESP_OKAY, "ABORT and RESUME while IDLE");
        expect_write(base + REG_CTRL, CTRL_ENABLE, 4'hF, ns, RESP_OKAY, "CTRL");
        expect_read(base + REG_CTRL, ns, 1, RESP_OKAY, "CTRL ENABLE");
        expect_write(base + REG_RING_SIZE, 5, 4'hF, ns, RESP_OKAY, "RING_SIZE while enabled");
        expect_read(base + REG_RING_SIZE, ns, 3, RESP_OKAY, "RING_SIZE write ignored while enabled");
        expect_write(base + REG_RING_BASE_LO, 32'h1234_5600, 4'hF, ns, RESP_OKAY, "RING_BASE_LO while enabled");
        expect_read(base + REG_RING_BASE_LO, ns, 32'hDEAD_BE00, RESP_OKAY, "RING_BASE_LO ignored while enabled");
        expect_write(base + REG_CTRL, 0, 4'hF, ns, RESP_OKAY, "CTRL");
        base = SECURE_PAGE + q * SECURE_STRIDE;
        expect_write(base + SEC_STREAM_ID, 32'hFFFF_ABCD, 4'hF, 3'b000, RESP_OKAY, "STREAM_ID");
        expect_read(base + SEC_STREAM_ID, 3'b000, 32'h0000_ABCD, RESP_OKAY, "STREAM_ID width");
        expect_write(base + SEC_PROT, 32'hFF, 4'hF, 3'b000, RESP_OKAY, "PROT");
        expect_read(base + SEC_PROT, 3'b000, 7, RESP_OKAY, "PROT width");
        expect_write(base + SEC_RD_CAP, 0, 4'hF, 3'b000, RESP_OKAY, "RD_CAP");
        expect_read(base + SEC_RD_CAP, 3'b000, 1, RESP_OKAY, "RD_CAP 0 stores 1");
        expect_write(base + SEC_RD_CAP, 100, 4'hF, 3'b000, RESP_OKAY, "RD_CAP");
        expect_read(base + SEC_RD_CAP, 3'b000, 88, RESP_OKAY, "RD_CAP clamp");
        expect_write(base + SEC_TOK_RATE, 32'h1234_5678, 4'hF, 3'b000, RESP_OKAY, "TOK_RATE");
        expect_read(base + SEC_TOK_RATE, 3'b000, 32'h1234_5678, RESP_OKAY, "TOK_RATE");
        expect_write(base + SEC_TOK_DEPTH, 32'h8765_4321, 4'hF, 3'b000, RESP_OKAY, "TOK_DEPTH");
        expect_read(base + SEC_TOK_DEPTH, 3'b000, 32'h8765_4321, RESP_OKAY, "TOK_DEPTH");
      end
      expect_write(INFO_PAGE + INFO_ID, 0, 4'hF, ns, RESP_OKAY, "ID");
      expect_read(INFO_PAGE + INFO_ID, ns, INFO_ID_VALUE, RESP_OKAY, "ID is read-only");
    endtask

    task automatic test_regs_access();
      int base;
      bit [2:0] ns;
      ns = 3'b010;

      // Non-secure accesses to the secure page
      for (int q = 0; q < QUEUES; q += 3) begin
        base = SECURE_PAGE + q * SECURE_STRIDE;
        expect_read(base + SEC_STREAM_ID, ns, 0, RESP_SLVERR, "non-secure STREAM_ID read");
        expect_write(base + SEC_STREAM_ID, 32'h5555, 4'hF, ns, RESP_SLVERR, "non-secure STREAM_ID write");
        expect_write(base + SEC_PROT, 32'h0, 4'hF, 3'b011, RESP_SLVERR, "non-secure PROT write");
        expect_read(base + SEC_STREAM_ID, 3'b000, q, RESP_OKAY, "STREAM_ID after non-secure write");
        expect_read(base + SEC_PROT, 3'b001, PROT_RESET, RESP_OKAY, "PROT after non-secure write");
      end
      expect_read(SECURE_PAGE + 'h800, 3'b110, 0, RESP_SLVERR, "non-secure unmapped secure word");

      // Above the map
      expect_read(MAP_END, 3'b000, 0, RESP_DECERR, "read at the end of the map");
      expect_read('h1FFFC, ns, 0, RESP_DECERR, "read at the top of the address space");
      expect_write(MAP_END + 'h10, 32'h1, 4'hF, 3'b000, RESP_DECERR, "write above the map");
      expect_write('h1F000, 32'h1, 4'hF, ns, RESP_DECERR, "write above the map");

      // Partial strobes
      base = 2 * QUEUE_PAGE;
      expect_write(base + REG_RING_BASE_LO, 32'h1122_3344, 4'hF, ns, RESP_OKAY, "RING_BASE_LO");
      expect_write(base + REG_RING_BASE_LO, 32'hAABB_CCDD, 4'b0100, ns, RESP_OKAY, "RING_BASE_LO byte 2");
      expect_read(base + REG_RING_BASE_LO, ns, 32'h11BB_3300, RESP_OKAY, "RING_BASE_LO byte 2");
      expect_write(base + REG_RING_BASE_LO, 32'hAABB_CCDD, 4'b1010, ns, RESP_OKAY, "RING_BASE_LO bytes 1, 3");
      expect_read(base + REG_RING_BASE_LO, ns, 32'hAABB_CC00, RESP_OKAY, "RING_BASE_LO bytes 1, 3");
      expect_write(base + REG_WEIGHT, 32'h0000_0100, 4'b0010, ns, RESP_OKAY, "WEIGHT byte 1");
      expect_read(base + REG_WEIGHT, ns, 16, RESP_OKAY, "WEIGHT clamp of the merged value 0x101");
      expect_write(base + REG_WEIGHT, 32'h0000_0009, 4'b0001, ns, RESP_OKAY, "WEIGHT byte 0");
      expect_read(base + REG_WEIGHT, ns, 9, RESP_OKAY, "WEIGHT byte 0");
      expect_write(base + REG_RING_SIZE, 32'h0000_0004, 4'b0001, ns, RESP_OKAY, "RING_SIZE");
      expect_write(base + REG_TAIL, 32'h0000_0003, 4'b0001, ns, RESP_OKAY, "TAIL partial");
      expect_read(base + REG_TAIL, ns, 0, RESP_OKAY, "TAIL ignores a partial strobe");
      expect_write(base + REG_CTRL, CTRL_ENABLE, 4'b0001, ns, RESP_OKAY, "CTRL partial");
      expect_read(base + REG_CTRL, ns, 0, RESP_OKAY, "CTRL ignores a partial strobe");
      expect_write(base + REG_IRQ_ENABLE, 32'h3, 4'b0000, ns, RESP_OKAY, "IRQ_ENABLE no strobe");
      expect_read(base + REG_IRQ_ENABLE, ns, 0, RESP_OKAY, "IRQ_ENABLE no strobe");
      base = SECURE_PAGE + 2 * SECURE_STRIDE;
      expect_write(base + SEC_STREAM_ID, 32'h0000_7700, 4'b0010, 3'b000, RESP_OKAY, "STREAM_ID byte 1");
      expect_read(base + SEC_STREAM_ID, 3'b000, 32'h7702, RESP_OKAY, "STREAM_ID byte 1");
      expect_write(base + SEC_TOK_RATE, 32'hFFFF_FFFF, 4'b1000, 3'b000, RESP_OKAY, "TOK_RATE byte 3");
      expect_read(base + SEC_TOK_RATE, 3'b000, 32'hFF00_2000, RESP_OKAY, "TOK_RATE byte 3");

      // IRQ_STATUS W1C with a real DONE, partial strobes ignored
      hyp.set_stream(2, 16'h0002, PROT_RESET);
      setup(2);
      run_one(2, fill_job(surface(8, 8), tb_rng::word()));
      cluster.wr(2, REG_IRQ_ENABLE, 0);
      run_one_no_wait(2, fill_job(surface(8, 8), tb_rng::word()));
      wait_head(2);
      expect_read(2 * QUEUE_PAGE + REG_IRQ_STATUS, ns, IRQ_DONE, RESP_OKAY, "DONE set");
      expect_write(2 * QUEUE_PAGE + REG_IRQ_STATUS, IRQ_DONE, 4'b0001, ns, RESP_OKAY, "IRQ_STATUS partial");
      expect_read(2 * QUEUE_PAGE + REG_IRQ_STATUS, ns, IRQ_DONE, RESP_OKAY, "IRQ_STATUS ignores partial");
      if (vif.irq[2]) tb_run::fail("o_irq set with IRQ_ENABLE 0");
      cluster.wr(2, REG_IRQ_ENABLE, IRQ_DONE);
      repeat (2) @(posedge vif.clk);
      if (!vif.irq[2]) tb_run::fail("o_irq clear with DONE and its enable set");
      expect_write(2 * QUEUE_PAGE + REG_IRQ_STATUS, IRQ_DONE, 4'hF, ns, RESP_OKAY, "IRQ_STATUS");
      expect_read(2 * QUEUE_PAGE + REG_IRQ_STATUS, ns, 0, RESP_OKAY, "IRQ_STATUS cleared");
      repeat (2) @(posedge vif.clk);
      if (vif.irq[2]) tb_run::fail("o_irq still set after W1C");

      // Two 8x8 fills write 256 bytes each plus 32-byte records
      check_counter(2, REG_WR_BYTES_LO, 2 * (256 + 32), "WR_BYTES");
      check_counter(2, REG_RD_BYTES_LO, 2 * 256, "RD_BYTES");
    endtask

    task automatic check_counter(int q, int offset, longint unsigned expected, string what);
      bit [31:0] lo;
      bit [31:0] hi;
      bit [31:0] hi2;
      tb_host h;
      h = host_of(q);
      h.rd(q, offset + 4, hi);
      h.rd(q, offset, lo);
      h.rd(q, offset + 4, hi2);
      if ({hi2, lo} != expected)
        tb_run::fail($sformatf("%s of queue %0d is %0d, expected %0d", what, q, {hi2, lo}, expected));
    endtask

    task automatic run_one_no_wait(int q, tb_desc d);
      tb_host h;
      h = host_of(q);
      void'(h.submit(q, d));
      h.doorbell(q);
    endtask

    // Poll HEAD until every open job of the queue has completed
    task automatic wait_head(int q, int max_polls = 20000);
      tb_host h;
      h = host_of(q);
      repeat (max_polls) begin
        h.collect(q);
        if (h.queues[q].open.size() == 0 || tb_run::errors > 0) return;
        repeat (20) @(posedge vif.clk);
      end
      tb_run::fail($sformatf("queue %0d: HEAD did not reach TAIL", q));
    endtask

    // Register header offsets against the register map
    task automatic test_regs_header();
      tb_named_t table_rows[$];
      int value;
      if (itb_regs_header_present() == 0) begin
        tb_run::fail("the register header could not be compiled into the testbench");
        return;
      end
      table_rows = '{
        '{"QUEUE_PAGE", QUEUE_PAGE}, '{"RING_BASE_LO", REG_RING_BASE_LO},
        '{"RING_BASE_HI", REG_RING_BASE_HI}, '{"RING_SIZE", REG_RING_SIZE}, '{"HEAD", REG_HEAD},
        '{"TAIL", REG_TAIL}, '{"WEIGHT", REG_WEIGHT}, '{"CLASS", REG_CLASS}, '{"CTRL", REG_CTRL},
        '{"STATUS", REG_STATUS}, '{"IRQ_STATUS", REG_IRQ_STATUS}, '{"IRQ_ENABLE", REG_IRQ_ENABLE},
        '{"FAULT_SYN", REG_FAULT_SYN}, '{"FAULT_ADDR_LO", REG_FAULT_ADDR_LO},
        '{"FAULT_ADDR_HI", REG_FAULT_ADDR_HI}, '{"FAULT_INDEX", REG_FAULT_INDEX},
        '{"RD_BYTES_LO", REG_RD_BYTES_LO}, '{"RD_BYTES_HI", REG_RD_BYTES_HI},
        '{"WR_BYTES_LO", REG_WR_BYTES_LO}, '{"WR_BYTES_HI", REG_WR_BYTES_HI},
        '{"SECURE_PAGE", SECURE_PAGE}, '{"SECURE_STRIDE", SECURE_STRIDE},
        '{"STREAM_ID", SEC_STREAM_ID}, '{"PROT", SEC_PROT}, '{"TOK_RATE", SEC_TOK_RATE},
        '{"TOK_DEPTH", SEC_TOK_DEPTH}, '{"RD_CAP", SEC_RD_CAP}, '{"QOS", SEC_QOS}, '{"BW_RATE", SEC_BW_RATE},
        '{"BW_DEPTH", SEC_BW_DEPTH}, '{"QOS_MODE_SHIFT", 8}, '{"QOS_WR_CAP_SHIFT", 16}, '{"WR_CAP_MAX", 28},
        '{"QOS_RESET", 'h001C_0000}, '{"BW_RATE_RESET", 'h2000}, '{"BW_DEPTH_MAX", 'h10_0000},
        '{"INFO_PAGE", INFO_PAGE},
        '{"ID", INFO_ID}, '{"VERSION", INFO_VERSION}, '{"CONFIG", INFO_CONFIG},
        '{"ID_VALUE", INFO_ID_VALUE}, '{"VERSION_VALUE", INFO_VERSION_VALUE}, '{"MAP_END", MAP_END},
        '{"CTRL_ENABLE", CTRL_ENABLE}, '{"CTRL_ABORT", CTRL_ABORT}, '{"CTRL_RESUME", CTRL_RESUME},
        '{"STATUS_HALTED", 1 << STATUS_HALTED_BIT}, '{"STATUS_BUSY", 1 << STATUS_BUSY_BIT},
        '{"IRQ_DONE", IRQ_DONE}, '{"IRQ_FAULT", IRQ_FAULT}, '{"JS_HALT", ST_HALT},
        '{"PROT_RESET", PROT_RESET}, '{"TOK_RATE_RESET", 'h2000}, '{"TOK_DEPTH_RESET", 'h10_0000},
        '{"RD_CAP_MAX", 88}, '{"RING_SIZE_MAX", 12}, '{"WEIGHT_MAX", 16},
        '{"SYN_RD_SLVERR", SYN_RD_SLVERR}, '{"SYN_RD_DECERR", SYN_RD_DECERR},
        '{"SYN_WR_SLVERR", SYN_WR_SLVERR}, '{"SYN_WR_DECERR", SYN_WR_DECERR}, '{"SYN_ABORT", SYN_ABORT},
        '{"SYN_BAD_FORMAT", SYN_BAD_FORMAT}, '{"SYN_BAD_DST_FMT", SYN_BAD_DST_FMT},
        '{"SYN_BAD_OP", SYN_BAD_OP}, '{"SYN_BAD_STEP", SYN_BAD_STEP},
        '{"SYN_BAD_POLYPHASE", SYN_BAD_POLYPHASE}, '{"SYN_ODD_EDGE", SYN_ODD_EDGE},
        '{"SYN_BAD_GEOMETRY", SYN_BAD_GEOMETRY}, '{"SYN_BAD_SWIZZLE", SYN_BAD_SWIZZLE},
        '{"SYN_BAD_SOURCES", SYN_BAD_SOURCES}, '{"SYN_BAD_MASK", SYN_BAD_MASK},
        '{"DESC_BYTES", DESC_BYTES}, '{"D_CTRL", 'h80}, '{"D_PARAM", 'h88}, '{"D_TABLES", 'h9C},
        '{"D_CLIP_TL3", 'hB8}, '{"D_S2_VINV", 'hDC}, '{"D_RECORD", RECORD_OFFSET},
        '{"ATTR_PREMULT", 1 << 13}, '{"ATTR_SOLID", 1 << 14}, '{"CTRL_SRC2_IS_DST", 1 << 19},
        '{"CTRL_IRQ_DONE", 1 << 25}, '{"PARAM_CLIP_EN_SHIFT", 20}, '{"FMT_A8", FMT_A8},
        '{"FMT_YUV420_2P", FMT_YUV420_2P}, '{"PD_PLUS", PD_PLUS}
      };
      foreach (table_rows[i]) begin
        value = itb_regs_header_value(table_rows[i].name);
        if (value != table_rows[i].value)
          tb_run::fail($sformatf("register header %s is 0x%0h, the register map gives 0x%0h",
                                 table_rows[i].name, value, table_rows[i].value));
      end

      // Drive a queue and the secure page through the header's offsets
      expect_write(itb_regs_header_value("Q3_WEIGHT"), 5, 4'hF, 3'b010, RESP_OKAY, "header WEIGHT");
      expect_read(3 * QUEUE_PAGE + REG_WEIGHT, 3'b010, 5, RESP_OKAY, "WEIGHT through the header");
      expect_write(itb_regs_header_value("Q3_STREAM_ID"), 32'h33, 4'hF, 3'b000, RESP_OKAY, "header STREAM_ID");
      expect_read(SECURE_PAGE + 3 * SECURE_STRIDE + SEC_STREAM_ID, 3'b000, 32'h33, RESP_OKAY,
                  "STREAM_ID through the header");
      expect_read(itb_regs_header_value("Q3_STATUS"), 3'b010, 0, RESP_OKAY, "STATUS through the header");
    endtask

    // A hypervisor write of the stream ID during a job applies to the next job
    task automatic test_stream_id_change();
      tb_job first;
      tb_job second;
      tb_desc d;
      int waited;
      hyp.set_stream(13, 16'hA113, 3'b010);
      setup(13);
      d = copy_job(source_for(0, 400, 40), with_rect(surface(400, 40), 0, 0, 400, 40));
      first = passenger.submit(13, d);
      passenger.doorbell(13);
      waited = 0;
      while (first.first_read_cycle == 0 && waited < 200000) begin
        @(posedge vif.clk);
        waited++;
      end
      if (first.first_read_cycle == 0) tb_run::fail("the first job never read its source");
      hyp.set_stream(13, 16'h5EC0, 3'b000);
      second = passenger.submit(13, copy_job(source_for(0, 64, 16), with_rect(surface(64, 16), 0, 0, 64, 16)));
      passenger.doorbell(13);
      passenger.wait_idle(13);
      if (first.sid != 16'hA113 || second.sid != 16'h5EC0)
        tb_run::fail("stream IDs of the two jobs were not set up as intended");
      if (first.record_cycle <= first.first_read_cycle)
        tb_run::fail("the stream ID changed after the first job had completed");
    endtask

    // Faults

    // A bus fault names a burst that meets [lo, hi), which may start earlier in the
    // same 128-byte line
    task automatic check_fault(int q, tb_job job, int syn_expected, longint unsigned lo,
                               longint unsigned hi);
      int syn;
      longint unsigned addr;
      int index;
      host_of(q).wait_fault(q, syn, addr, index);
      if (job.outstanding_reads != 0 || job.outstanding_writes != 0)
        tb_run::fail($sformatf("%s: queue halted with %0d read and %0d write bursts of the job outstanding",
                               job.name(), job.outstanding_reads, job.outstanding_writes));
      if (syn != syn_expected || index != job.index)
        tb_run::fail($sformatf("%s: syndrome 0x%02h index %0d, expected 0x%02h index %0d", job.name(),
                               syn, index, syn_expected, job.index));
      if (hi == 0 && addr != 0)
        tb_run::fail($sformatf("%s: FAULT_ADDR 0x%0h, expected 0", job.name(), addr));
      if (hi != 0 && (addr < (lo & ~64'h7F) || addr >= hi || addr % 32 != 0))
        tb_run::fail($sformatf("%s: FAULT_ADDR 0x%010h is not a burst address in 0x%010h..0x%010h",
                               job.name(), addr, lo, hi));
    endtask

    task automatic test_err_read();
      tb_desc d;
      tb_job bad;
      tb_surf_t src;
      longint unsigned lo;
      longint unsigned hi;
      setup(0);
      setup(5);
      setup(14, 4, 1, 1);
      src = source_for(0, 200, 40);
      lo = src.base + 64'(src.stride) * 20;
      hi = lo + 64'(src.stride) * 4;
      tb_memory::add_error(lo, hi, RESP_SLVERR, 0);
      d = copy_job(src, with_rect(surface(200, 40), 0, 0, 200, 40));
      fork
        begin
          bad = cluster.submit(0, d, 1);
          cluster.doorbell(0);
          check_fault(0, bad, SYN_RD_SLVERR, lo, hi);
          tb_memory::clear_errors();
          resume(0);
          run_one(0, copy_job(source_for(0, 50, 20), with_rect(surface(50, 20), 0, 0, 50, 20)));
        end
        run_queue_random(5, 5);

        // A real-time doorbell lands as the error response returns
        begin
          int waited;
          waited = 0;
          while ((bad == null || bad.stop_cycle == 0) && waited < 200000) begin
            @(posedge vif.clk);
            waited++;
          end
          run_queue_random(14, 5);
        end
      join

      // DECERR on the destination read back
      tb_run::note("read error on the destination read back");
      src = with_rect(surface(64, 32), 0, 0, 64, 32);
      d = copy_job(source_for(0, 64, 32), src);
      d.rule = PD_SRC_OVER;
      d.src2_en = 1;
      d.src2_is_dst = 1;
      tb_memory::add_error(src.base, src.base + 64'(src.stride) * 32, RESP_DECERR, 0);
      bad = cluster.submit(0, d, 1);
      cluster.doorbell(0);
      check_fault(0, bad, SYN_RD_DECERR, src.base, src.base + 64'(src.stride) * 32);
      tb_memory::clear_errors();
      resume(0);

      // Error on a descriptor fetch
      tb_run::note("read error on a descriptor");
      lo = cluster.queues[0].slot(cluster.queues[0].tail);
      tb_memory::add_error(lo, lo + 256, RESP_SLVERR, 0);
      bad = cluster.submit(0, fill_job(surface(16, 16), 32'h1), 1, 1);
      cluster.doorbell(0);
      check_fault(0, bad, SYN_RD_SLVERR, lo, lo + 256);
      tb_memory::clear_errors();
      resume(0);
      run_one(0, fill_job(surface(16, 16), 32'h2));
    endtask

    task automatic test_err_write();
      tb_desc d;
      tb_job bad;
      tb_surf_t dst;
      longint unsigned lo;
      longint unsigned hi;
      setup(1);
      setup(6);
      setup(15);
      dst = with_rect(surface(256, 40), 0, 0, 256, 40);
      lo = dst.base + 64'(dst.stride) * 30;
      hi = lo + 64'(dst.stride);
      tb_memory::add_error(lo, hi, RESP_SLVERR, 1);
      d = copy_job(source_for(0, 256, 40), dst);
      fork
        begin
          bad = cluster.submit(1, d, 1);
          cluster.doorbell(1);
          check_fault(1, bad, SYN_WR_SLVERR, lo, hi);
          tb_memory::clear_errors();
          resume(1);
          run_one(1, fill_job(surface(50, 20), 32'h1234_5678));
        end
        run_queue_random(6, 5);
        run_queue_random(15, 5);
      join

      // DECERR on the completion record
      tb_run::note("write error on a completion record");
      lo = cluster.queues[1].slot(cluster.queues[1].tail);
      tb_memory::add_error(lo + RECORD_OFFSET, lo + DESC_BYTES, RESP_DECERR, 1);
      bad = cluster.submit(1, fill_job(surface(16, 16), 32'h3), 1);
      cluster.doorbell(1);
      check_fault(1, bad, SYN_WR_DECERR, lo + RECORD_OFFSET, lo + DESC_BYTES);
      tb_memory::clear_errors();
      bad.record_seen = 0;
      resume(1);
      run_one(1, fill_job(surface(16, 16), 32'h4));
    endtask

    // One illegal descriptor per syndrome, none of which may touch memory
    task automatic test_err_illegal();
      tb_desc d;
      tb_desc list[$];
      tb_surf_t dst;
      setup(4);
      d = copy_job(source_for(0, 8, 8), with_rect(surface(8, 8), 0, 0, 8, 8));
      d.src1.fmt = 15;
      expect_rejected(4, d, SYN_BAD_FORMAT);
      d = fill_job(with_rect(surface(8, 8), 0, 0, 8, 8), 1);
      d.dst.fmt = FMT_CLUT8;
      expect_rejected(4, d, SYN_BAD_DST_FMT);
      d = fill_job(with_rect(surface(8, 8), 0, 0, 8, 8), 1);
      d.dst.fmt = FMT_MONO1;
      expect_rejected(4, d, SYN_BAD_DST_FMT);
      d = fill_job(with_rect(surface(8, 8), 0, 0, 8, 8), 1);
      d.op = 3;
      expect_rejected(4, d, SYN_BAD_OP);
      d = copy_job(source_for(0, 8, 8), with_rect(surface(8, 8), 0, 0, 8, 8));
      d.rule = 13;
      expect_rejected(4, d, SYN_BAD_OP);
      d = copy_job(source_for(0, 8, 8), with_rect(surface(8, 8), 0, 0, 8, 8));
      d.hstep1 = 32'h1000_0001;
      expect_rejected(4, d, SYN_BAD_STEP);
      d = copy_job(source_for(0, 8, 8), with_rect(surface(8, 8), 0, 0, 8, 8));
      d.vstep1 = 32'h000F_FFFF;
      expect_rejected(4, d, SYN_BAD_STEP);
      d = copy_job(source_for(0, 24, 8), with_rect(surface(8, 8), 0, 0, 8, 8));
      d.hstep1 = 32'h0300_0000;
      d.filt = 4'b0001;
      expect_rejected(4, d, SYN_BAD_POLYPHASE);
      d = fill_job(with_rect(surface(8, 8), 1, 0, 6, 8), 1);
      d.dst.fmt = FMT_YUV422;
      d.dst.stride = 16;
      expect_rejected(4, d, SYN_ODD_EDGE);
      d = copy_job(source_for(0, 8, 8), with_rect(surface(8, 8), 0, 0, 8, 8));
      d.src1.x = d.src1.width - 4;
      expect_rejected(4, d, SYN_BAD_GEOMETRY);
      d = fill_job(with_rect(surface(8, 8), 0, 0, 8, 8), 1);
      d.dst.base += 2;
      expect_rejected(4, d, SYN_BAD_GEOMETRY);
      d = copy_job(source_for(0, 8, 8), with_rect(surface(8, 8), 0, 0, 8, 8));
      d.src1.w = 0;
      expect_rejected(4, d, SYN_BAD_GEOMETRY);
      dst = with_rect(surface(32, 8), 0, 0, 32, 8);
      d = copy_job(source_for(0, 32, 8), dst);
      d.rule = PD_SRC_OVER;
      d.src2 = source_for(0, 32, 8);
      d.src2_en = 1;
      d.mask = with_rect(make_surf(dst.base + 64'(dst.stride), FMT_A8, 32, 4, dst.stride), 0, 0, 32, 4);
      d.mask_en = 1;
      expect_rejected(4, d, SYN_BAD_GEOMETRY);
      d = copy_job(source_for(0, 8, 8), with_rect(surface(8, 8), 0, 0, 8, 8));
      d.src1.swz = 8'hE0;
      expect_rejected(4, d, SYN_BAD_SWIZZLE);
      d = fill_job(with_rect(surface(8, 8), 0, 0, 8, 8), 1);
      d.dst.swz = 8'h00;
      expect_rejected(4, d, SYN_BAD_SWIZZLE);
      d = blend_job(source_for(0, 8, 8), source_for(0, 8, 8), with_rect(surface(8, 8), 0, 0, 8, 8), PD_SRC_OVER);
      d.src2_en = 0;
      expect_rejected(4, d, SYN_BAD_SOURCES);
      d = copy_job(source_for(0, 8, 8), with_rect(surface(8, 8), 0, 0, 8, 8));
      d.src1_en = 0;
      expect_rejected(4, d, SYN_BAD_SOURCES);
      d = copy_job(source_for(0, 8, 8), with_rect(surface(8, 8), 0, 0, 8, 8));
      d.rule = PD_CLEAR;
      d.src1_en = 0;
      expect_rejected(4, d, SYN_BAD_SOURCES);
      d = copy_job(source_for(0, 8, 8), with_rect(surface(8, 8), 0, 0, 8, 8));
      d.mask = with_rect(surface(8, 8), 0, 0, 8, 8);
      d.mask_en = 1;
      expect_rejected(4, d, SYN_BAD_MASK);

      // A present surface is checked even when the operation does not need it
      d = copy_job(source_for(0, 8, 8), with_rect(surface(8, 8), 0, 0, 8, 8));
      d.src2 = source_for(0, 8, 8);
      d.src2.fmt = 31;
      d.src2_en = 1;
      expect_rejected(4, d, SYN_BAD_FORMAT);
      d = new();
      d.op = OP_ROP;
      d.rop = 8'hCC;
      d.src1 = source_for(0, 8, 8);
      d.src1_en = 1;
      d.dst = with_rect(surface(8, 8), 0, 0, 8, 8);
      d.mask = with_rect(surface(8, 8), 0, 0, 8, 8);
      d.mask_en = 1;
      expect_rejected(4, d, SYN_BAD_MASK);

      // Legal look-alikes: a CSC code on an RGB source, SOLID on the destination, a
      // destination rect outside its surface, and junk in a surface that is not present
      d = fill_job(with_rect(surface(8, 8), 0, 0, 8, 8), tb_rng::word());
      d.dst.solid = 1;
      list.push_back(d);
      list.push_back(fill_job(with_rect(surface(8, 8), 8, 3, 4, 4), tb_rng::word()));
      list.push_back(copy_job(source_for(0, 5, 5), with_rect(surface(8, 8), 3, 9, 5, 5)));
      d = copy_job(source_for(0, 8, 8), with_rect(surface(8, 8), 0, 0, 8, 8));
      d.src2.fmt = 31;
      d.src2.swz = 8'h00;
      d.mask.fmt = 31;
      list.push_back(d);
      d = copy_job(source_for(0, 8, 8), with_rect(surface(8, 8), 0, 0, 8, 8));
      d.csc1 = 8;
      d.cscd = 15;
      list.push_back(d);
      run_jobs(4, list);
    endtask

    task automatic test_abort_resume();
      tb_desc d;
      tb_job job;
      tb_job younger;
      bit [1:0] resp;
      int waited;
      setup(7);
      setup(8);

      // ABORT while idle has no effect
      expect_write(7 * QUEUE_PAGE + REG_CTRL, CTRL_ENABLE | CTRL_ABORT, 4'hF, 3'b010, RESP_OKAY, "ABORT while idle");
      expect_read(7 * QUEUE_PAGE + REG_STATUS, 3'b010, ST_IDLE, RESP_OKAY, "ABORT while idle");
      expect_read(7 * QUEUE_PAGE + REG_FAULT_SYN, 3'b010, SYN_NONE, RESP_OKAY, "ABORT while idle");

      // Abort a large copy once it writes, with another queue running
      d = copy_job(source_for(0, 512, 64), with_rect(surface(512, 64), 0, 0, 512, 64));
      job = infotainment.submit(7, d, 1);
      younger = infotainment.submit(7, copy_job(source_for(0, 64, 64), with_rect(surface(64, 64), 0, 0, 64, 64)));
      infotainment.doorbell(7);
      fork
        run_queue_random(8, 4);
        begin
          waited = 0;
          while (job.bytes_written == 0 && waited < 400000) begin
            @(posedge vif.clk);
            waited++;
          end
          bus.write(7 * QUEUE_PAGE + REG_CTRL, CTRL_ENABLE | CTRL_ABORT, 4'hF, 3'b010, resp);
          job.stop_writes(vif.cycle);
          check_fault(7, job, SYN_ABORT, 0, 0);

          // The younger job waited at its fence, so it was aborted too and runs again after RESUME
          infotainment.wr(7, REG_CTRL, CTRL_ENABLE | CTRL_RESUME);
          void'(infotainment.drop_failed(7));
          infotainment.wait_idle(7);
        end
      join

      // ABORT and RESUME in one write act on the state before it, so a running job
      // is aborted and a halted queue resumes
      job = infotainment.submit(7, copy_job(source_for(0, 512, 32), with_rect(surface(512, 32), 0, 0, 512, 32)), 1);
      infotainment.doorbell(7);
      waited = 0;
      while (job.bytes_written == 0 && waited < 400000) begin
        @(posedge vif.clk);
        waited++;
      end
      bus.write(7 * QUEUE_PAGE + REG_CTRL, CTRL_ENABLE | CTRL_ABORT | CTRL_RESUME, 4'hF, 3'b010, resp);
      job.stop_writes(vif.cycle);
      check_fault(7, job, SYN_ABORT, 0, 0);
      infotainment.wr(7, REG_CTRL, CTRL_ENABLE | CTRL_ABORT | CTRL_RESUME);
      void'(infotainment.drop_failed(7));
      run_one(7, fill_job(surface(24, 8), tb_rng::word()));
      expect_read(7 * QUEUE_PAGE + REG_FAULT_SYN, 3'b010, SYN_ABORT, RESP_OKAY, "FAULT_SYN kept after RESUME");
    endtask

    // Present a write and a read together and note the cycle of each handshake. With
    // in_reset set they are presented in the last reset cycle.
    task automatic present_access(bit in_reset, output int times[5]);
      int n;
      times = '{default: -1};
      vif.awvalid = 1;
      vif.awaddr = AXIL_ADDR_W'(QUEUE_PAGE + REG_IRQ_ENABLE);
      vif.awprot = 3'b010;
      vif.wvalid = 1;
      vif.wdata = in_reset ? 32'h3 : 32'h1;
      vif.wstrb = 4'hF;
      vif.arvalid = 1;
      vif.araddr = AXIL_ADDR_W'(INFO_PAGE + INFO_ID);
      vif.arprot = 3'b010;
      vif.bready = 1;
      vif.rready = 1;
      if (in_reset) begin
        @(posedge vif.clk);
        @(negedge vif.clk);
        vif.rst_n = 1;
      end
      for (n = 0; n < 100 && (times[3] < 0 || times[4] < 0); n++) begin
        @(posedge vif.clk);
        if (vif.awvalid && vif.awready) times[0] = n;
        if (vif.wvalid && vif.wready) times[1] = n;
        if (vif.arvalid && vif.arready) times[2] = n;
        if (vif.bvalid && times[3] < 0) begin
          times[3] = n;
          if (vif.bresp != RESP_OKAY) tb_run::fail("write in the first cycle after reset not OKAY");
        end
        if (vif.rvalid && times[4] < 0) begin
          times[4] = n;
          if (vif.rdata != INFO_ID_VALUE || vif.rresp != RESP_OKAY)
            tb_run::fail($sformatf("read in the first cycle after reset gave 0x%08h", vif.rdata));
        end
        @(negedge vif.clk);
        if (times[0] >= 0) vif.awvalid = 0;
        if (times[1] >= 0) vif.wvalid = 0;
        if (times[2] >= 0) vif.arvalid = 0;
        if (times[3] >= 0) vif.bready = 0;
        if (times[4] >= 0) vif.rready = 0;
      end
      vif.awvalid = 0;
      vif.wvalid = 0;
      vif.arvalid = 0;
      vif.bready = 0;
      vif.rready = 0;
      if (times[3] < 0 || times[4] < 0) tb_run::fail("AXI4-Lite accesses after reset were not answered");
      repeat (4) @(negedge vif.clk);
    endtask

    task automatic test_reset_traffic();
      int first_times[5];
      int later_times[5];
      int again_times[5];
      int delay_lo[3];
      int delay_hi[3];

      // Resets early in the first jobs, in the middle and late in the traffic
      delay_lo = '{20, 300, 2000};
      delay_hi = '{80, 1500, 5000};
      for (int round = 0; round < 3; round++) begin
        for (int q = 0; q < 6; q++) setup(q);
        for (int q = 0; q < 6; q++) begin
          automatic int qq = q;
          fork
            begin
              tb_desc list[$];
              repeat (4) list.push_back(random_job(64));
              while (list.size() > 0) void'(host_of(qq).submit(qq, list.pop_front()));
              host_of(qq).doorbell(qq);
            end
          join_none
        end
        wait fork;
        repeat (int'(tb_rng::range(delay_lo[round], delay_hi[round]))) @(posedge vif.clk);

        // Reset with an AXI-Lite write and read presented through the last reset cycle
        bus.lock.get();
        @(negedge vif.clk);
        vif.rst_n = 0;
        repeat (int'(tb_rng::range(2, 6))) @(negedge vif.clk);
        tb_scoreboard::jobs.delete();
        tb_memory::clear_errors();
        tb_scoreboard::reset_live();
        present_access(1, first_times);
        present_access(0, later_times);
        present_access(0, again_times);
        bus.lock.put();
        if (first_times != later_times && first_times != again_times)
          tb_run::fail($sformatf("first AXI4-Lite access after reset took cycles %p (AW, W, AR, B, R), later %p",
                                 first_times, later_times));
        expect_read(QUEUE_PAGE + REG_IRQ_ENABLE, 3'b010, 1, RESP_OKAY, "writes after reset");
        expect_read(0 * QUEUE_PAGE + REG_HEAD, 3'b010, 0, RESP_OKAY, "HEAD after reset");
        expect_read(3 * QUEUE_PAGE + REG_STATUS, 3'b010, 0, RESP_OKAY, "STATUS after reset");
      end

      // The engine runs normally afterwards, the first doorbell right away
      for (int q = 0; q < 6; q++) setup(q);
      for (int q = 0; q < 6; q++) begin
        automatic int qq = q;
        fork
          run_queue_random(qq, 3);
        join_none
      end
      wait fork;
    endtask

    // Throughput at fixed 200-cycle latency without back-pressure
    task automatic measure(string name, tb_desc d, real target, string placement);
      tb_job job;
      longint unsigned start;
      longint unsigned stop;
      real rate;
      string verdict;
      tb_mem_cfg::no_backpressure(200);
      setup(0);
      job = cluster.submit(0, d);
      start = vif.cycle;
      cluster.doorbell(0);
      while (!vif.irq[0]) @(posedge vif.clk);
      stop = vif.cycle;
      rate = real'(d.dst.w * d.dst.h) / real'(stop - start);
      verdict = (rate < target) ? "missed" : "met";
      $display("PERF %s %0.2f px/clk, target %0.1f %s, %0d cycles, %s", name, rate, target, verdict,
               stop - start, placement);
      cluster.wait_idle(0);
      if (rate < target)
        tb_run::fail($sformatf("%s at %0.3f px/clk, below the %0.1f target (%s)", name, rate, target, placement));
    endtask

    // Surface base at a byte offset into a 4 KB page
    function longint unsigned alloc_at(longint unsigned bytes, int offset);
      longint unsigned addr;
      addr = ((next_addr + 64'hFFF) & ~64'hFFF) + 64'(offset);
      next_addr = (addr + bytes + 255) & ~64'hFF;
      return addr;
    endfunction

    // A 4-byte page offset off both 2 KB lines of the page
    function int off_line();
      return 4 * int'(tb_rng::range(1, 511)) + 2048 * int'(tb_rng::range(0, 1));
    endfunction

    // Placement of the 1280x720 ARGB8888 surfaces of perf_copy, perf_fill and perf_src_over.
    // Seed 1 keeps every base on a page and the rect at x 0. Seed 2 puts the destination 20
    // bytes below a 2 KB line, and seed 3 puts it at 0xEF0 with the sources at 0x874 and
    // 0xFEC. Later seeds draw every offset and a rect x inside a wider destination.
    tb_surf_t perf_src[2];
    tb_surf_t perf_dst;
    string perf_placement;

    task automatic place_perf_surfaces(int sources);
      int dst_offset;
      int src_offset[2];
      int dst_width;
      int dst_x;
      dst_offset = 0;
      src_offset = '{0, 0};
      dst_width = 1280;
      dst_x = 0;
      case (tb_run::seed)
        1: ;
        2: dst_offset = 'h7EC;
        3: begin
          dst_offset = 'hEF0;
          src_offset = '{'h874, 'hFEC};
        end
        default: begin
          dst_offset = off_line();
          src_offset = '{off_line(), off_line()};
          dst_width = 1280 + int'(tb_rng::range(2, 640));
          dst_x = int'(tb_rng::range(1, dst_width - 1280));
        end
      endcase

      perf_placement = "";
      for (int i = 0; i < sources; i++) begin
        perf_src[i] = make_surf(alloc_at(1280 * 720 * 4, src_offset[i]), FMT_ARGB8888, 1280, 720);
        perf_placement = {perf_placement, $sformatf("src%0d 0x%0h, ", i + 1, perf_src[i].base)};
      end
      perf_dst = make_surf(alloc_at(64'(dst_width) * 720 * 4, dst_offset), FMT_ARGB8888, dst_width, 720);
      perf_dst = with_rect(perf_dst, dst_x, 0, 1280, 720);
      perf_placement = {perf_placement, $sformatf("dst 0x%0h x %0d of %0d", perf_dst.base, dst_x, dst_width)};
    endtask

    task automatic test_perf_copy();
      place_perf_surfaces(1);
      measure("copy_1280x720", copy_job(perf_src[0], perf_dst), 3.6, perf_placement);
    endtask

    task automatic test_perf_fill();
      place_perf_surfaces(0);
      measure("fill_1280x720", fill_job(perf_dst, 32'hFF20_4060), 3.6, perf_placement);
    endtask

    task automatic test_perf_src_over();
      place_perf_surfaces(2);
      measure("src_over_1280x720", blend_job(perf_src[0], perf_src[1], perf_dst, PD_SRC_OVER), 3.4,
              perf_placement);
    endtask

    // Worked examples of the specification through the reference model
    task automatic check_value(string what, bit [31:0] actual, bit [31:0] expected);
      if (actual != expected)
        tb_run::fail($sformatf("reference model, %s: 0x%08h, expected 0x%08h", what, actual, expected));
    endtask

    task automatic test_ref_model();
      bit [31:0] line_in[];
      bit [31:0] line_out[];
      bit [31:0] result[];
      tb_desc d;
      tb_surf_t s;

      // Area filter at step 2.0 of samples 10 and 13
      line_in = new[2];
      line_in[0] = 32'h0A0A_0A0A;
      line_in[1] = 32'h0D0D_0D0D;
      tb_ref::area_line(line_in, 2, 32'h0200_0000, 32'h0080_0000, 1, 0, line_out);
      check_value("area step 2.0 of 10 and 13", line_out[0], 32'h0C0C_0C0C);

      // SRC_OVER worked example, straight source under global and mask alpha
      d = new();
      d.op = OP_BLEND;
      d.rule = PD_SRC_OVER;
      d.dst.premul = 1;
      d.galpha = 160;
      d.mask_en = 1;
      check_value("SRC_OVER example", tb_ref::blend(d, 32'hC8B4_5A1E, 0, 32'hFF28_78DC, 1, 200),
                  32'hFF5E_6C93);
      check_value("div255(255 * 255)", tb_ref::div255(255 * 255), 255);
      check_value("RECIP[255]", tb_ref::recip(255), 65536);

      // ROP3 codes
      check_value("ROP3 0xCC", tb_ref::rop3(8'hCC, 32'hF0F0_F0F0, 32'h1234_5678, 32'h9ABC_DEF0), 32'h1234_5678);
      check_value("ROP3 0xAA", tb_ref::rop3(8'hAA, 32'hF0F0_F0F0, 32'h1234_5678, 32'h9ABC_DEF0), 32'h9ABC_DEF0);
      check_value("ROP3 0x66", tb_ref::rop3(8'h66, 32'hF0F0_F0F0, 32'h1234_5678, 32'h9ABC_DEF0),
                  32'h1234_5678 ^ 32'h9ABC_DEF0);
      check_value("ROP3 0xF0", tb_ref::rop3(8'hF0, 32'hF0F0_F0F0, 32'h1234_5678, 32'h9ABC_DEF0), 32'hF0F0_F0F0);

      // Swizzle fields give the byte of A, R, G and B, so 0xC6 stores R, G, B, A at
      // increasing addresses and 0x1B stores A, R, G, B
      check_value("swizzle 0xE4", tb_ref::encode(SWZ_ARGB, 32'hAA11_2233), 32'hAA11_2233);
      check_value("swizzle 0xC6", tb_ref::encode(SWZ_ABGR, 32'hAA11_2233), 32'hAA33_2211);
      check_value("swizzle 0x1B", tb_ref::encode(SWZ_BGRA, 32'hAA11_2233), 32'h3322_11AA);

      // Modes 1 and 7 of a 3x2 image with rows a b c and d e f
      s = surface(3, 2, SWZ_ARGB, 0);
      for (int i = 0; i < 6; i++) tb_memory::wr32(s.base + 64'(i * 4), 32'h0A + i);
      d = copy_job(s, with_rect(surface(2, 3, SWZ_ARGB, 0), 0, 0, 2, 3), 1);
      tb_ref::compute(d, result);
      check_value("mode 1 row 0", {result[0][7:0], result[1][7:0]}, 16'h0D0A);
      check_value("mode 1 row 1", {result[2][7:0], result[3][7:0]}, 16'h0E0B);
      check_value("mode 1 row 2", {result[4][7:0], result[5][7:0]}, 16'h0F0C);
      d.mode = 7;
      tb_ref::compute(d, result);
      check_value("mode 7 row 0", {result[0][7:0], result[1][7:0]}, 16'h0A0D);
      check_value("mode 7 row 1", {result[2][7:0], result[3][7:0]}, 16'h0B0E);
      check_value("mode 7 row 2", {result[4][7:0], result[5][7:0]}, 16'h0C0F);

      // A 64x32 copy scaled 2:1 onto its own YUV422 surface one pair to the right runs as
      // 16x16 tiles, so the pair at x = 16 is filtered from pixels 16 and 17 only
      begin
        bit [7:0] bytes[longint unsigned];
        bit [31:0] yuv[5];
        longint unsigned pair;
        s = surface(96, 40, 8'h1B, 16, FMT_YUV422);
        d = copy_job(with_rect(s, 8, 4, 64, 32), with_rect(s, 10, 4, 32, 16));
        d.hstep1 = 32'h0200_0000;
        d.vstep1 = 32'h0200_0000;
        d.fix_inverses();
        tb_ref::dst_bytes(d, 1, bytes);
        tb_ref::render(d, result);
        for (int i = 0; i < 5; i++) yuv[i] = tb_ref::to_yuv(d, result[3 + i]);
        pair = s.base + 64'(4 * s.stride + 4 * 8);
        check_value("tile-edge pair U", 32'(bytes[pair+1]), (3 * yuv[3][15:8] + yuv[4][15:8] + 2) >> 2);
        check_value("tile-edge pair V", 32'(bytes[pair+3]), (3 * yuv[3][7:0] + yuv[4][7:0] + 2) >> 2);
        pair = s.base + 64'(4 * s.stride + 4 * 7);
        check_value("inner pair U", 32'(bytes[pair+1]), (yuv[0][15:8] + 2 * yuv[1][15:8] + yuv[2][15:8] + 2) >> 2);
      end
    endtask

    // Copies that overlap their source on one surface
    task automatic test_overlap();
      tb_surf_t s;
      tb_desc d;
      setup(3);
      s = surface(100, 70);

      // Translations by one pixel in eight directions
      for (int dy = -1; dy <= 1; dy++) begin
        for (int dx = -1; dx <= 1; dx++) begin
          if (dx == 0 && dy == 0) continue;
          d = copy_job(with_rect(s, 10, 10, 64, 40), with_rect(s, 10 + dx, 10 + dy, 64, 40));
          run_one(3, d);
        end
      end

      // Rotations, flips, mirrors and a downscale onto their own source
      for (int mode = 1; mode < 8; mode++) begin
        d = copy_job(with_rect(s, 31, 4, 40, 40), with_rect(s, 32, 5 - mode % 2, 40, 40), mode);
        run_one(3, d);
      end
      d = copy_job(with_rect(s, 31, 0, 64, 64), with_rect(s, 32, 0, 64, 64), 1);
      run_one(3, d);
      d = scaled_copy(2, 2, 1, 1, 32'h0200_0000, 32'h0200_0000);
      d.src1 = with_rect(s, 0, 0, 64, 40);
      d.dst = with_rect(s, 1, 1, 32, 20);
      run_one(3, d);
      d = copy_job(with_rect(s, 5, 5, 60, 30), with_rect(s, 4, 6, 60, 30));
      d.rule = PD_SRC_OVER;
      d.src2 = with_rect(s, 4, 6, 60, 30);
      d.src2_en = 1;
      d.src2_is_dst = 1;
      run_one(3, d);
    endtask

    // Jobs of one queue that read what the previous job wrote
    task automatic test_fence_chain();
      tb_desc list[$];
      tb_desc d;
      tb_surf_t a;
      tb_surf_t b;
      tb_surf_t c;
      setup(9);
      a = surface(96, 40);
      b = surface(96, 40);
      c = surface(96, 40);
      list.push_back(fill_job(a, tb_rng::word()));
      d = blend_job(source_for(0, 96, 40), a, a, PD_SRC_OVER);
      d.src2_is_dst = 1;
      d.src1.premul = 0;
      list.push_back(d);
      list.push_back(copy_job(a, b));
      d = new();
      d.op = OP_ROP;
      d.rop = 8'h66;
      d.src1 = b;
      d.src1_en = 1;
      d.src2_en = 1;
      d.src2_is_dst = 1;
      d.dst = a;
      list.push_back(d);
      list.push_back(copy_job(a, c, 2));
      d = blend_job(c, b, a, PD_XOR);
      list.push_back(d);
      list.push_back(copy_job(with_rect(a, 0, 0, 40, 40), with_rect(b, 50, 0, 40, 40), 1));
      run_jobs(9, list);
    endtask

    // Fence waived, with record order, a fault of either job and an abort of both
    task automatic test_fence_waive();
      tb_job older;
      tb_job younger;
      tb_desc d;
      tb_surf_t src;
      longint unsigned lo;
      longint unsigned hi;
      bit [31:0] head;
      bit [1:0] resp;
      int waited;
      setup(10);

      // Independent jobs complete in ring order
      older = infotainment.submit(10, copy_job(source_for(0, 300, 40), with_rect(surface(300, 40), 0, 0, 300, 40)));
      d = fill_job(surface(16, 4), tb_rng::word());
      d.fence_waive = 1;
      younger = infotainment.submit(10, d);
      infotainment.doorbell(10);
      infotainment.wait_idle(10);
      if (older.record_cycle > younger.record_cycle)
        tb_run::fail("the younger job's record was written before the older job's");

      // Read error on the younger job only
      tb_run::note("read error on the younger job");
      older = infotainment.submit(10, copy_job(source_for(0, 200, 30), with_rect(surface(200, 30), 0, 0, 200, 30)));
      src = source_for(0, 64, 16);
      tb_memory::add_error(src.base, src.base + 64'(src.stride) * 16, RESP_SLVERR, 0);
      d = copy_job(src, with_rect(surface(64, 16), 0, 0, 64, 16));
      d.fence_waive = 1;
      younger = infotainment.submit(10, d, 1);
      infotainment.doorbell(10);
      check_fault(10, younger, SYN_RD_SLVERR, src.base, src.base + 64'(src.stride) * 16);
      if (!older.record_seen) tb_run::fail("the older job did not complete before the younger job's fault");
      tb_memory::clear_errors();
      resume(10);

      // Write error on the older job, so the younger completes and HEAD waits for RESUME
      tb_run::note("write error on the older job");
      d = copy_job(source_for(0, 128, 32), with_rect(surface(128, 32), 0, 0, 128, 32));
      lo = d.dst.base + 64'(d.dst.stride) * 20;
      hi = lo + 64'(d.dst.stride);
      tb_memory::add_error(lo, hi, RESP_SLVERR, 1);
      older = infotainment.submit(10, d, 1);
      d = copy_job(source_for(0, 48, 16), with_rect(surface(48, 16), 0, 0, 48, 16));
      d.fence_waive = 1;
      younger = infotainment.submit(10, d);
      infotainment.doorbell(10);
      check_fault(10, older, SYN_WR_SLVERR, lo, hi);
      waited = 0;
      while (!younger.record_seen && waited < 200000) begin
        @(posedge vif.clk);
        waited++;
      end
      if (!younger.record_seen) tb_run::fail("the younger job did not complete after the older job's fault");
      infotainment.rd(10, REG_HEAD, head);
      if (int'(head) != older.index)
        tb_run::fail($sformatf("HEAD is %0d before RESUME, expected the failed index %0d", head, older.index));
      tb_memory::clear_errors();
      infotainment.wr(10, REG_CTRL, CTRL_ENABLE | CTRL_RESUME);
      void'(infotainment.drop_failed(10));
      waited = 0;
      do begin
        infotainment.rd(10, REG_HEAD, head);
        waited++;
      end while (int'(head) != (younger.index + 1) % 16 && waited < 200);
      if (int'(head) != (younger.index + 1) % 16)
        tb_run::fail($sformatf("HEAD is %0d after RESUME, expected %0d past the completed younger job",
                               head, (younger.index + 1) % 16));
      infotainment.collect(10);

      // Abort with both jobs in flight, after which the younger runs again
      tb_run::note("abort of both jobs");
      older = infotainment.submit(10, copy_job(source_for(0, 512, 48), with_rect(surface(512, 48), 0, 0, 512, 48)), 1);
      d = copy_job(source_for(0, 256, 32), with_rect(surface(256, 32), 0, 0, 256, 32));
      d.fence_waive = 1;
      younger = infotainment.submit(10, d);
      infotainment.doorbell(10);
      waited = 0;
      while (older.bytes_written == 0 && waited < 400000) begin
        @(posedge vif.clk);
        waited++;
      end
      bus.write(10 * QUEUE_PAGE + REG_CTRL, CTRL_ENABLE | CTRL_ABORT, 4'hF, 3'b010, resp);
      older.stop_writes(vif.cycle);
      if (!younger.record_seen) younger.stop_writes(vif.cycle);
      check_fault(10, older, SYN_ABORT, 0, 0);
      resume(10);
      infotainment.wait_idle(10);
    endtask

    // A small source rect under a large destination, wrapped or clamped
    task automatic test_repeat();
      tb_desc list[$];
      tb_desc d;
      tb_surf_t src;
      setup(15);
      src = with_rect(surface(24, 20), 3, 2, 16, 16);
      d = copy_job(src, with_rect(surface(100, 50), 0, 0, 100, 50));
      d.repeat_en = 1;
      list.push_back(d);
      d = copy_job(src, with_rect(surface(100, 50), 0, 0, 100, 50));
      list.push_back(d);
      d = copy_job(src, with_rect(surface(70, 40), 5, 3, 60, 33), 1);
      d.repeat_en = 1;
      list.push_back(d);
      d = scaled_copy(16, 16, 40, 30, 32'h0200_0000, 32'h0200_0000);
      d.src1 = src;
      d.repeat_en = 1;
      list.push_back(d);
      d = scaled_copy(16, 16, 40, 30, 32'h0080_0000, 32'h0080_0000);
      d.src1 = with_rect(src, 0, 0, 5, 3);
      d.repeat_en = 1;
      list.push_back(d);
      d = blend_job(with_rect(src, 1, 1, 7, 5), source_for(0, 90, 20), with_rect(surface(90, 20), 0, 0, 90, 20),
                    PD_SRC_OVER);
      d.repeat_en = 1;
      d.src1.premul = 0;
      list.push_back(d);
      run_jobs(15, list);
    endtask

    // Per-queue read cap from the secure page
    task automatic test_rd_cap();
      tb_desc list[$];
      tb_desc d;
      hyp.write(12 * SECURE_STRIDE + SEC_RD_CAP, 2);
      tb_scoreboard::rd_cap[12] = 2;
      hyp.write(13 * SECURE_STRIDE + SEC_RD_CAP, 9);
      tb_scoreboard::rd_cap[13] = 9;
      setup(12);
      setup(13);
      list.push_back(copy_job(source_for(0, 256, 32), with_rect(surface(256, 32), 0, 0, 256, 32)));
      d = blend_job(source_for(1, 64, 64), source_for(1, 64, 64), with_rect(surface(64, 64), 0, 0, 64, 64),
                    PD_SRC_OVER, 1);
      d.mask = with_rect(surface(64, 64, SWZ_ARGB, 0, FMT_A8), 0, 0, 64, 64);
      d.mask_en = 1;
      list.push_back(d);
      fork
        run_jobs(12, list);
        run_queue_random(13, 6);
      join
    endtask

    // Targets under load

    bit              feeding;
    tb_job           fed[QUEUES][$];
    longint unsigned desc_read_at;

    function string perf_verdict(bit met);
      return met ? "" : " MISS";
    endfunction

    task automatic read_counter(int q, int offset, output longint unsigned value);
      bit [31:0] lo;
      bit [31:0] hi;
      bit [31:0] hi2;
      tb_host h;
      h = host_of(q);
      h.rd(q, offset + 4, hi);
      h.rd(q, offset, lo);
      h.rd(q, offset + 4, hi2);
      if (hi2 != hi) h.rd(q, offset, lo);
      value = {hi2, lo};
    endtask

    task automatic moved_bytes(int q, output longint unsigned value);
      longint unsigned rd_bytes;
      longint unsigned wr_bytes;
      read_counter(q, REG_RD_BYTES_LO, rd_bytes);
      read_counter(q, REG_WR_BYTES_LO, wr_bytes);
      value = rd_bytes + wr_bytes;
    endtask

    // Copies, fills, SRC_OVER, rotations and downscales of ARGB8888 with the fence waived
    function tb_desc mixed_job();
      tb_desc d;
      tb_surf_t dst;
      tb_surf_t src;
      int w;
      int h;
      int mode;
      int sw;
      int sh;
      bit [31:0] step;
      bit [31:0] steps[3];
      steps = '{32'h0180_0000, 32'h0200_0000, 32'h0400_0000};
      w = int'(tb_rng::range(4, 10)) * 32;
      h = int'(tb_rng::range(2, 4)) * 16;
      dst = surface(w, h, any_swizzle());
      dst = with_rect(dst, 0, 0, w, h);
      case (tb_rng::range(0, 4))
        0: d = copy_job(source_for(0, w, h, any_swizzle()), dst);
        1: d = fill_job(dst, tb_rng::word());
        2: begin
          d = blend_job(source_for(0, w, h, any_swizzle()), source_for(0, w, h, any_swizzle()), dst,
                        PD_SRC_OVER);
          d.src1.premul = tb_rng::chance(50);
          d.galpha = 8'(tb_rng::range(0, 255));
        end
        3: begin
          mode = int'(tb_rng::range(1, 7));
          d = copy_job(source_for(mode, w, h, any_swizzle()), dst, mode);
        end
        default: begin
          step = steps[tb_rng::range(0, 2)];
          sw = int'((64'(w) * 64'(step)) >> 24);
          sh = int'((64'(h) * 64'(step)) >> 24);
          src = surface(sw, sh, any_swizzle());
          d = copy_job(with_rect(src, 0, 0, sw, sh), dst);
          d.hstep1 = step;
          d.vstep1 = step;
          d.fix_inverses();
        end
      endcase
      d.fence_waive = 1;
      return d;
    endfunction

    function tb_desc small_copy();
      return copy_job(source_for(0, 128, 32), with_rect(surface(128, 32), 0, 0, 128, 32));
    endfunction

    // Jobs a fed ring is kept full of
    localparam int FEED_COPY = 0;
    localparam int FEED_MIXED = 1;
    localparam int FEED_SHORT = 2;
    localparam int FEED_FIXED = 3;
    localparam int FEED_SLOW = 4;

    // Descriptors a FEED_FIXED ring takes in turn, whether feed waits for the ring to drain,
    // and the jobs that VALIDATE refused
    tb_desc          fixed_jobs[QUEUES][$];
    int              fixed_turn[QUEUES];
    bit              feed_drain = 1;
    int              feed_rejected;

    function tb_desc next_fixed(int q);
      tb_desc d;
      d = fixed_jobs[q][fixed_turn[q] % fixed_jobs[q].size()];
      fixed_turn[q]++;
      return d;
    endfunction

    // Keep depth jobs of one kind on the ring while feeding is set, then let the queue drain
    task automatic feed(int q, int depth, int kind);
      tb_host h;
      tb_job job;
      bit [31:0] status;
      bit [31:0] index;
      bit added;
      h = host_of(q);
      while (feeding && tb_run::errors == 0) begin
        added = 0;
        while (h.queues[q].open.size() < depth) begin
          job = h.submit(q, (kind == FEED_SLOW) ? fair_job(q) : (kind == FEED_FIXED) ? next_fixed(q) :
                         (kind == FEED_SHORT) ? short_mixed_job() :
                         (kind == FEED_MIXED) ? mixed_job() : small_copy());
          fed[q].push_back(job);
          if (kind == FEED_SLOW)
            $display("  queue %0d %s at cycle %0d: %s", q, job.name(), vif.cycle, slow_job_label(job.d));
          added = 1;
        end
        if (added) h.doorbell(q);
        while (!vif.irq[q] && feeding) @(posedge vif.clk);
        if (!vif.irq[q]) break;
        h.rd(q, REG_IRQ_STATUS, status);
        h.wr(q, REG_IRQ_STATUS, status);
        if ((status & IRQ_FAULT) != 0) begin
          h.rd(q, REG_FAULT_INDEX, index);
          h.rd(q, REG_FAULT_SYN, status);
          if (status[7:0] >= SYN_BAD_FORMAT) feed_rejected++;
          if (kind == FEED_SLOW) begin
            foreach (h.queues[q].open[i])
              if (h.queues[q].open[i].index == int'(index[11:0]))
                $display("  faulted %s: %s", h.queues[q].open[i].name(),
                         slow_job_label(h.queues[q].open[i].d));
          end
          tb_run::fail($sformatf("queue %0d faulted with syndrome 0x%02h at index %0d", q, status[7:0],
                                 index));
          return;
        end
        h.collect(q);
      end
      if (feed_drain) h.wait_idle(q);
    endtask

    // Four best-effort queues weighted 8:4:2:1, each kept backlogged
    task automatic test_perf_fairness();
      int queues[4] = '{1, 6, 12, 14};
      int weights[4] = '{8, 4, 2, 1};
      longint unsigned start_bytes[4];
      longint unsigned end_bytes[4];
      longint unsigned moved[4];
      longint unsigned total;
      longint unsigned start;
      longint unsigned window;
      real share;
      real weighted;
      bit started;
      // Bytes per clock at which one tile plus five quanta is 5% of the weight-1 share
      longint unsigned moved_floor;
      window = 300_000;
      moved_floor = 21;
      tb_mem_cfg::no_backpressure(200);
      foreach (queues[i]) setup(queues[i], 3, weights[i]);
      feeding = 1;
      foreach (queues[i]) begin
        automatic int q = queues[i];
        fork
          feed(q, 4, FEED_MIXED);
        join_none
      end

      // Window opens once every queue has read for its first job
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
      foreach (queues[i]) moved_bytes(queues[i], start_bytes[i]);
      while (vif.cycle < start + window && tb_run::errors == 0) @(posedge vif.clk);
      foreach (queues[i]) moved_bytes(queues[i], end_bytes[i]);
      feeding = 0;

      total = 0;
      foreach (queues[i]) begin
        moved[i] = end_bytes[i] - start_bytes[i];
        total += moved[i];
      end
      foreach (queues[i]) begin
        bit met;
        share = 100.0 * real'(moved[i]) / real'((total != 0) ? total : 1);
        weighted = 100.0 * real'(weights[i]) / 15.0;
        met = share >= 0.95 * weighted && share <= 1.05 * weighted;
        $display("PERF fairness_share_w%0d %0.2f %% target %0.2f%s", weights[i], share, weighted,
                 perf_verdict(met));
        $display("  queue %0d weight %0d moved %0d bytes in the window", queues[i], weights[i], moved[i]);
        if (!met) begin
          tb_run::fail($sformatf("weight-%0d share %0.2f %% is outside 5%% of %0.2f %%", weights[i],
                                 share, weighted));
        end
      end
      $display("PERF fairness_moved %0.1f B/clk target %0d%s", real'(total) / real'(window),
               moved_floor, perf_verdict(total >= moved_floor * window));
      $display("PERF fairness_total_bytes %0d B target %0d%s", total, moved_floor * window,
               perf_verdict(total >= moved_floor * window));
      wait fork;
    endtask

    // The operations of mixed_job cut to one to six tiles, with the fence kept. Slices of
    // at most 256 pixels hold 8 rows for a fill or copy and 7 for SRC_OVER, rotation tiles
    // are 32x32 and downscaled tiles 16x16 at steps 1.5 and 2 and 8x8 at step 4.
    function tb_desc short_mixed_job();
      tb_desc d;
      tb_surf_t dst;
      tb_surf_t src;
      int kind;
      int tiles;
      int across;
      int side;
      int rows;
      int w;
      int h;
      int mode;
      int sw;
      int sh;
      bit [31:0] step;
      bit [31:0] steps[3];
      int sides[3];
      int modes[6];
      steps = '{32'h0180_0000, 32'h0200_0000, 32'h0400_0000};
      sides = '{16, 16, 8};
      modes = '{1, 2, 3, 5, 6, 7};
      step = STEP_ONE;
      kind = int'(tb_rng::range(0, 4));
      tiles = int'(tb_rng::range(1, 6));
      if (kind == 3 || kind == 4) begin
        // Tile mode, one or two tiles across
        across = (tiles % 2 == 0 && tb_rng::chance(50)) ? 2 : 1;
        if (tiles == 5) across = 1;
        side = 32;
        if (kind == 4) begin
          step = steps[tb_rng::range(0, 2)];
          side = (step == steps[2]) ? sides[2] : sides[0];
        end
        w = side * across;
        h = side * (tiles / across);
      end else begin
        // Slice mode, one slice across
        rows = (kind == 2) ? 7 : 8;
        w = int'(tb_rng::range(2, 8)) * 32;
        h = rows * tiles;
      end
      dst = surface(w, h, any_swizzle());
      dst = with_rect(dst, 0, 0, w, h);
      case (kind)
        0: d = copy_job(source_for(0, w, h, any_swizzle()), dst);
        1: d = fill_job(dst, tb_rng::word());
        2: begin
          d = blend_job(source_for(0, w, h, any_swizzle()), source_for(0, w, h, any_swizzle()), dst,
                        PD_SRC_OVER);
          d.src1.premul = tb_rng::chance(50);
          d.galpha = 8'(tb_rng::range(0, 255));
        end
        3: begin
          // Vertical flip runs in slices, so it is left out
          mode = modes[tb_rng::range(0, 5)];
          d = copy_job(source_for(mode, w, h, any_swizzle()), dst, mode);
        end
        default: begin
          sw = int'((64'(w) * 64'(step)) >> 24);
          sh = int'((64'(h) * 64'(step)) >> 24);
          src = surface(sw, sh, any_swizzle());
          d = copy_job(with_rect(src, 0, 0, sw, sh), dst);
          d.hstep1 = step;
          d.vstep1 = step;
          d.fix_inverses();
        end
      endcase
      return d;
    endfunction

    // Four best-effort queues weighted 8:4:2:1 whose rings keep six short jobs each. Every
    // job waits at its fence for the writes of the one before, so each queue goes without
    // a tile for a while between two of its jobs.
    task automatic test_perf_fairness_short();
      int queues[4] = '{1, 6, 12, 14};
      int weights[4] = '{8, 4, 2, 1};
      longint unsigned start_bytes[4];
      longint unsigned end_bytes[4];
      longint unsigned moved[4];
      longint unsigned jobs_done[4];
      longint unsigned total;
      longint unsigned start;
      longint unsigned window;
      real share;
      real weighted;
      bit started;
      window = 300_000;
      tb_mem_cfg::no_backpressure(200);
      foreach (queues[i]) setup(queues[i], 3, weights[i]);
      feeding = 1;
      foreach (queues[i]) begin
        automatic int q = queues[i];
        fork
          feed(q, 6, FEED_SHORT);
        join_none
      end

      // Window opens once every queue has completed a job
      do begin
        repeat (100) @(posedge vif.clk);
        started = 1;
        foreach (queues[i]) if (host_of(queues[i]).queues[queues[i]].completed == 0) started = 0;
      end while (!started && tb_run::errors == 0);
      repeat (2000) @(posedge vif.clk);
      start = vif.cycle;
      foreach (queues[i]) begin
        moved_bytes(queues[i], start_bytes[i]);
        jobs_done[i] = host_of(queues[i]).queues[queues[i]].completed;
      end
      while (vif.cycle < start + window && tb_run::errors == 0) @(posedge vif.clk);
      foreach (queues[i]) begin
        moved_bytes(queues[i], end_bytes[i]);
        jobs_done[i] = host_of(queues[i]).queues[queues[i]].completed - jobs_done[i];
      end
      feeding = 0;

      total = 0;
      foreach (queues[i]) begin
        moved[i] = end_bytes[i] - start_bytes[i];
        total += moved[i];
      end
      foreach (queues[i]) begin
        bit met;
        share = 100.0 * real'(moved[i]) / real'((total != 0) ? total : 1);
        weighted = 100.0 * real'(weights[i]) / 15.0;
        met = share >= 0.95 * weighted && share <= 1.05 * weighted;
        $display("PERF fairness_short_share_w%0d %0.2f %% target %0.2f%s", weights[i], share, weighted,
                 perf_verdict(met));
        $display("  queue %0d weight %0d moved %0d bytes in %0d jobs in the window", queues[i],
                 weights[i], moved[i], jobs_done[i]);
        if (!met) begin
          tb_run::fail($sformatf("weight-%0d share %0.2f %% is outside 5%% of %0.2f %%", weights[i],
                                 share, weighted));
        end
      end
      $display("PERF fairness_short_moved %0.1f B/clk", real'(total) / real'(window));
      wait fork;
    endtask

    // Ring the doorbell and return the cycle in which the TAIL write was taken
    task automatic timed_doorbell(int q, output longint unsigned at);
      int tail_addr;
      longint unsigned aw_at;
      longint unsigned w_at;
      bit done;
      tail_addr = q * QUEUE_PAGE + REG_TAIL;
      aw_at = 0;
      w_at = 0;
      done = 0;
      fork
        begin
          host_of(q).doorbell(q);
          done = 1;
        end
        while (!done) begin
          @(posedge vif.clk);
          if (vif.awvalid && vif.awready && int'(vif.awaddr) == tail_addr) aw_at = vif.cycle;
          if (vif.wvalid && vif.wready && int'(vif.awaddr) == tail_addr) w_at = vif.cycle;
        end
      join
      at = (aw_at > w_at) ? aw_at : w_at;
    endtask

    // Cycle of the first read burst the scoreboard gives to the job, its descriptor.
    // The memory model takes the AR at a rising edge, so at the falling edge the
    // cycle count is one ahead.
    task automatic watch_first_read(tb_job job);
      longint unsigned seen;
      seen = tb_scoreboard::read_bursts;
      desc_read_at = 0;
      repeat (200_000) begin
        @(negedge vif.clk);
        if (tb_scoreboard::read_bursts != seen && tb_scoreboard::last_owner == job) begin
          desc_read_at = vif.cycle - 1;
          return;
        end
        seen = tb_scoreboard::read_bursts;
      end
    endtask

    // A real-time doorbell while every other queue runs 1/16 downscales
    task automatic test_perf_rt_latency();
      int rt_q;
      int doorbells;
      int busy;
      tb_job rt_job;
      tb_job background[$];
      tb_desc d;
      tb_surf_t src;
      longint unsigned rung;
      longint unsigned desc_at;
      longint unsigned worst_desc;
      longint unsigned worst_surface;
      bit started;
      rt_q = 4;
      doorbells = 16;
      worst_desc = 0;
      worst_surface = 0;
      tb_mem_cfg::no_backpressure(200);
      for (int q = 0; q < QUEUES; q++) setup(q, 2, (q == rt_q) ? 4 : 1, q == rt_q);

      // Background sources are never written, so they read the address pattern
      for (int q = 0; q < QUEUES; q++) begin
        if (q == rt_q) continue;
        src = make_surf(alloc(256 * 4 * 192), FMT_ARGB8888, 256, 192);
        d = copy_job(src, with_rect(surface(16, 12), 0, 0, 16, 12));
        d.hstep1 = 32'h1000_0000;
        d.vstep1 = 32'h1000_0000;
        d.fix_inverses();
        background.push_back(host_of(q).submit(q, d));
        host_of(q).doorbell(q);
      end
      do begin
        repeat (100) @(posedge vif.clk);
        started = 1;
        foreach (background[i]) if (background[i].first_read_cycle == 0) started = 0;
      end while (!started && tb_run::errors == 0);

      for (int n = 0; n < doorbells && tb_run::errors == 0; n++) begin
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
        desc_at = desc_read_at;
        if (desc_at == 0) tb_run::fail($sformatf("%s: no descriptor read seen", rt_job.name()));
        $display("  doorbell %0d with %0d queues busy: descriptor read after %0d, surface read after %0d cycles",
                 n, busy, desc_at - rung, rt_job.first_read_cycle - rung);
        if (desc_at - rung > worst_desc) worst_desc = desc_at - rung;
        if (rt_job.first_read_cycle - rung > worst_surface) worst_surface = rt_job.first_read_cycle - rung;
      end
      $display("PERF rt_doorbell_to_surface_read %0d cycles target 2500%s", worst_surface,
               perf_verdict(worst_surface <= 2500));
      $display("PERF rt_doorbell_to_descriptor_read %0d cycles target 2500%s", worst_desc,
               perf_verdict(worst_desc <= 2500));
      if (worst_desc > 2500)
        tb_run::fail($sformatf("real-time doorbell reached its first read after %0d cycles", worst_desc));
      if (worst_surface > 2500)
        tb_run::fail($sformatf("real-time doorbell reached its first surface read after %0d cycles", worst_surface));
      for (int q = 0; q < QUEUES; q++) if (q != rt_q) host_of(q).wait_idle(q);
    endtask

    // Output pixels per clock from the doorbell to the completion interrupt. A job that only
    // stands in for the one of a target prints the target without failing below it.
    task automatic measure_rate(string name, int q, tb_desc d, real target, string note, bit binding = 1);
      tb_job job;
      longint unsigned start;
      longint unsigned stop;
      real rate;
      job = host_of(q).submit(q, d);
      start = vif.cycle;
      host_of(q).doorbell(q);
      while (!vif.irq[q]) @(posedge vif.clk);
      stop = vif.cycle;
      rate = real'(d.dst.w * d.dst.h) / real'(stop - start);
      $display("PERF %s %0.2f px/clk target %0.1f%s%s", name, rate, target, perf_verdict(rate >= target),
               note);
      $display("  %0d cycles", stop - start);
      host_of(q).wait_idle(q);
      if (binding && rate < target)
        tb_run::fail($sformatf("%s at %0.3f px/clk, below the %0.1f target", name, rate, target));
    endtask

    // Rotation by 90 degrees with 2:1 downscale onto 1280x720, then at an unaligned x.
    // The two-plane 4:2:0 source of the target is not built, so ARGB8888 stands in.
    function tb_desc rotate_down2(int src_x, int dst_x);
      tb_surf_t src;
      tb_surf_t dst;
      tb_desc d;
      src = make_surf(alloc(64'(1440 + 32) * 4 * 2560), FMT_ARGB8888, 1440 + 32, 2560);
      dst = make_surf(alloc(64'(1280 + 32) * 4 * 720), FMT_ARGB8888, 1280 + 32, 720);
      d = copy_job(with_rect(src, src_x, 0, 1440, 2560), with_rect(dst, dst_x, 0, 1280, 720), 1);
      d.hstep1 = 32'h0200_0000;
      d.vstep1 = 32'h0200_0000;
      d.fix_inverses();
      return d;
    endfunction

    task automatic test_perf_rotate();
      tb_mem_cfg::no_backpressure(200);
      setup(0);
      measure_rate("rot90_down2_argb8888", 0, rotate_down2(0, 0), 2.8,
                   " (the target is for a 4:2:0 source; ARGB8888 reads 16 B per output pixel)", 0);
    endtask

    task automatic test_perf_rotate_unaligned();
      tb_mem_cfg::no_backpressure(200);
      setup(0);
      measure_rate("rot90_down2_argb8888_unaligned_x", 0, rotate_down2(5, 7), 2.8,
                   " (the target is for a 4:2:0 source; ARGB8888 reads 16 B per output pixel)", 0);
    endtask

    // A rotated job on an 8192x8192 destination clipped to one pixel of its last tile,
    // beside a queue of copies that must keep completing
    task automatic test_clip_sparse();
      int big;
      int clip_q;
      int copy_q;
      int px;
      int py;
      int u;
      int v;
      int baseline_jobs;
      tb_surf_t src;
      tb_surf_t dst;
      tb_desc d;
      tb_desc one;
      tb_job job;
      bit [31:0] words[DESC_WORDS];
      longint unsigned start;
      longint unsigned stop;
      longint unsigned gap;
      longint unsigned baseline_gap;
      longint unsigned worst_gap;
      big = 8192;
      clip_q = 3;
      copy_q = 8;
      baseline_jobs = 6;
      tb_mem_cfg::no_backpressure(200);
      setup(clip_q);
      setup(copy_q, 3);
      feeding = 1;
      fork
        feed(copy_q, 3, FEED_COPY);
      join_none
      while (host_of(copy_q).queues[copy_q].completed < baseline_jobs && tb_run::errors == 0)
        @(posedge vif.clk);

      // Neither surface is written outside the clip, so both stay sparse
      src = make_surf(alloc(64'(big) * 64'(big) * 4), FMT_ARGB8888, big, big);
      dst = make_surf(alloc(64'(big) * 64'(big) * 4), FMT_ARGB8888, big, big);
      d = copy_job(src, dst, 1);
      px = big - 2;
      py = big - 3;
      d.set_clip(0, px, py, px + 1, py + 1);
      d.pack(words);

      // The engine gets the full job. The scoreboard gets the one-pixel job with the same
      // window and source pixel, because the reference model and the window count would
      // otherwise walk all 64M pixels.
      tb_ref::map_mode(1, px, py, big, big, u, v);
      one = copy_job(with_rect(src, u, v, 1, 1), with_rect(dst, px, py, 1, 1), 1);
      one.set_clip(0, px, py, px + 1, py + 1);
      one.raw = words;
      one.raw_valid = 1;
      job = host_of(clip_q).submit(clip_q, one);
      start = vif.cycle;
      host_of(clip_q).doorbell(clip_q);
      wait_until_record(job, 1_200_000);
      stop = job.record_cycle;
      baseline_jobs = host_of(copy_q).queues[copy_q].completed + 3;
      while (host_of(copy_q).queues[copy_q].completed < baseline_jobs && tb_run::errors == 0)
        @(posedge vif.clk);
      feeding = 0;
      host_of(clip_q).wait_idle(clip_q);
      wait fork;

      // Gaps between copy completions, alone and while the clipped job runs
      baseline_gap = 0;
      worst_gap = 0;
      for (int i = 1; i < fed[copy_q].size(); i++) begin
        gap = fed[copy_q][i].record_cycle - fed[copy_q][i - 1].record_cycle;
        if (fed[copy_q][i].record_cycle <= start && i >= 2 && gap > baseline_gap) baseline_gap = gap;
        if (fed[copy_q][i].record_cycle > start && fed[copy_q][i - 1].record_cycle < stop && gap > worst_gap)
          worst_gap = gap;
      end
      $display("PERF clip_sparse_job %0d cycles", stop - start);
      $display("PERF clip_sparse_copy_gap %0d cycles target %0d%s", worst_gap, 4 * baseline_gap + 2000,
               perf_verdict(worst_gap <= 4 * baseline_gap + 2000));
      if (worst_gap > 4 * baseline_gap + 2000)
        tb_run::fail($sformatf("copies on queue %0d stalled for %0d cycles beside the clipped job, %0d alone",
                               copy_q, worst_gap, baseline_gap));
    endtask

    // Tests of source formats, tables and scaling
    `include "tb_itb_tests_src.svh"

    // Tests of destination formats, composition and the walker's orders
    `include "tb_itb_tests_dst.svh"

    // Tests of the test-plan cover points and wrapped YUV422 rows
    `include "tb_itb_tests_cov.svh"

    // Tests of YUV repeat, overlap and read back, table faults, A1 sources and zero-area windows
    `include "tb_itb_tests_edge.svh"

    // Tests written for mutant survivors
    `include "tb_itb_tests_mut.svh"

    // Tests of YUV read back and narrow YUV420_2P windows
    `include "tb_itb_tests_rb.svh"

    // Tests of the 16 KB tile read bound and wide alternating jobs
    `include "tb_itb_tests_bound.svh"

    // Tests of wide YUV420_2P repeat
    `include "tb_itb_tests_rep.svh"

    // Tests of polyphase precision on YUV sources
    `include "tb_itb_tests_poly.svh"

    // Tests of ABORT timing around the completion record
    `include "tb_itb_tests_abort.svh"

    // Tests of halts around a table load and a descriptor fetch
    `include "tb_itb_tests_halt.svh"

    // Jobs dumped for the NumPy and ffmpeg checks
    `include "tb_itb_tests_chk.svh"

    // Short jobs for the gate-level runs
    `include "tb_itb_tests_gl.svh"

    // Tests of read errors on a prefetched job
    `include "tb_itb_tests_prefetch.svh"

    // Tests of bandwidth regulation
    `include "tb_itb_tests_qos.svh"

    // Tests of the QoS marking against the checker's bucket model
    `include "tb_itb_tests_qos_mark.svh"

    // Tests of write continuity across the slice column grid
    `include "tb_itb_tests_grid.svh"

    // Tests of the drain before a halt with a younger descriptor fetch in flight
    `include "tb_itb_tests_drain.svh"

    // Tests of the scheduler charge on clipped jobs
    `include "tb_itb_tests_charge.svh"

    // Tests of fairness on slow mixed jobs
    `include "tb_itb_tests_fair.svh"

    // Watchdog budget of a test in cycles, several times its usual length
    function longint unsigned cycle_budget(string name);
      if (name.substr(0, 4) == "perf_") return 1_500_000;
      if (name.substr(0, 7) == "qos_mark") return 2_000_000;
      if (name.substr(0, 3) == "qos_") return qos_cycle_budget(name);
      if (name == "multi_queue" || name == "random_mix" || name == "rd_cap") return 1_000_000;
      if (name == "clip_sparse") return 1_500_000;
      if (name == "repeat_yuv_small" || name == "src_a1" || name == "tables_fault") return 3_000_000;
      if (name == "repeat_yuv_wide") return 3_000_000;
      if (name == "repeat_yuv_1k") return 1_000_000;
      if (name == "abort_load_sweep" || name == "halt_fetch_sweep") return 2_000_000;
      if (name == "abort_fetch_drain" || name == "fault_fetch_drain") return 3_000_000;
      if (name == "overlap_yuv" || name == "read_back_yuv" || name == "fence_waive_slow") return 2_000_000;
      if (name == "column_align") return 2_000_000;
      return 500_000;
    endfunction

    task automatic run(string name);
      tb_scoreboard::reset_live();
      case (name)
        "ref_model": test_ref_model();
        "overlap": test_overlap();
        "fence_chain": test_fence_chain();
        "fence_waive": test_fence_waive();
        "rd_cap": test_rd_cap();
        "queue_enable": test_queue_enable();
        "repeat": test_repeat();
        "scale_edges": test_scale_edges();
        "random_mix": test_random_mix();
        "fill_basic": test_fill_basic();
        "copy_basic": test_copy_basic();
        "clip_basic": test_clip_basic();
        "clip_empty": test_clip_empty();
        "modes_paired": test_modes_paired();
        "modes_two_src": test_modes_two_src();
        "modes_interleave": test_modes_interleave();
        "blend_rules": test_blend_rules();
        "rop3": test_rop3();
        "scale_down": test_scale_down();
        "scale_up": test_scale_up();
        "multi_queue": test_multi_queue();
        "regs_reset": test_regs_reset();
        "regs_access": test_regs_access();
        "regs_header": test_regs_header();
        "stream_id_change": test_stream_id_change();
        "err_read": test_err_read();
        "err_write": test_err_write();
        "err_illegal": test_err_illegal();
        "abort_resume": test_abort_resume();
        "reset_traffic": test_reset_traffic();
        "perf_copy": test_perf_copy();
        "perf_fill": test_perf_fill();
        "perf_src_over": test_perf_src_over();
        "perf_fairness": test_perf_fairness();
        "perf_fairness_short": test_perf_fairness_short();
        "perf_rt_latency": test_perf_rt_latency();
        "perf_rotate": test_perf_rotate();
        "perf_rotate_unaligned": test_perf_rotate_unaligned();
        "clip_sparse": test_clip_sparse();
        default: begin
          bit known;
          run_src(name, known);
          if (!known) run_dst(name, known);
          if (!known) run_cov(name, known);
          if (!known) run_edge(name, known);
          if (!known) run_mut(name, known);
          if (!known) run_rb(name, known);
          if (!known) run_bound(name, known);
          if (!known) run_rep(name, known);
          if (!known) run_poly(name, known);
          if (!known) run_abort(name, known);
          if (!known) run_halt(name, known);
          if (!known) run_chk(name, known);
          if (!known) run_gl(name, known);
          if (!known) run_prefetch(name, known);
          if (!known) run_qos(name, known);
          if (!known) run_qos_mark(name, known);
          if (!known) run_grid(name, known);
          if (!known) run_drain(name, known);
          if (!known) run_charge(name, known);
          if (!known) run_fair(name, known);
          if (!known) tb_run::fail($sformatf("unknown test %s", name));
        end
      endcase
    endtask
  endclass

endpackage
