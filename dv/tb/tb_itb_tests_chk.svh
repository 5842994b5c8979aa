// Jobs dumped for the NumPy and ffmpeg checks, included in tb_tests

    // Serialized same-surface jobs on every destination format

    // A surface of the format with its chroma plane, every byte random and premultiplied
    function tb_surf_t chk_surface(int fmt, int w, int h, bit [7:0] swz);
      tb_surf_t s;
      s = dst_surface(fmt, w, h, swz);
      s.premul = 1;
      return s;
    endfunction

    // Copy of a rect of the surface onto a rect one pixel beside it. A mode other than 0 or the 2:1
    // step keeps it from being a translation, so it runs as tiles that read what earlier tiles wrote.
    function tb_desc chk_serial_copy(int fmt, bit [7:0] swz, int mode, bit scaled);
      tb_desc d;
      tb_surf_t s;
      s = chk_surface(fmt, 72, 56, swz);
      if (scaled) begin
        d = copy_job(with_rect(s, 9, 7, 60, 40), with_rect(s, 10, 8, 30, 20), mode);
        d.hstep1 = 32'h0200_0000;
        d.vstep1 = 32'h0200_0000;
        d.fix_inverses();
      end else begin
        d = copy_job(with_rect(s, 9, 7, 40, 40), with_rect(s, 10, 8, 40, 40), mode);
      end
      d.brush_fg = tb_rng::word();
      d.brush_bg = tb_rng::word();
      return d;
    endfunction

    // YUV sources and destinations through the presets that ffmpeg also has

    // Unscaled copy of a YUV422 or YUV420_2P source rect at an odd or even offset
    function tb_desc chk_yuv_source(int fmt, int preset, int mode);
      tb_desc d;
      d = src_job(fmt, mode, int'(tb_rng::range(12, 40)), int'(tb_rng::range(5, 18)));
      d.src1.premul = 1;
      d.dst.premul = 1;
      d.csc1 = 4'(preset);
      return d;
    endfunction

    // Fill or unscaled ARGB8888 copy onto a YUV destination, whose window has even edges
    function tb_desc chk_yuv_destination(int fmt, int preset, bit fill);
      tb_desc d;
      tb_surf_t dst;
      int w;
      int h;
      w = 2 * int'(tb_rng::range(6, 20));
      h = 2 * int'(tb_rng::range(2, 8));
      dst = chk_surface(fmt, w + 6, h + 4, src_swizzle(fmt));
      dst = with_rect(dst, 2 * int'(tb_rng::range(0, 3)), 2 * int'(tb_rng::range(0, 2)), w, h);
      if (fill) begin
        d = fill_job(dst, tb_rng::word());
      end else begin
        d = copy_job(source_for(0, w, h, any_swizzle()), dst);
        d.src1.premul = 1;
      end
      d.cscd = 4'(preset);
      return d;
    endfunction

    // Jobs that only the dumped checks need: serialized jobs onto every destination format
    // but ARGB8888, and YUV conversions in both directions for every preset ffmpeg has
    task automatic test_model_jobs();
      tb_desc list[$];
      tb_desc d;
      int formats[9];
      int yuv[3];
      formats = '{FMT_RGB888, FMT_RGB565, FMT_ARGB1555, FMT_ARGB4444, FMT_A8, FMT_MONO8, FMT_YUV444,
                  FMT_YUV422, FMT_YUV420_2P};
      yuv = '{FMT_YUV444, FMT_YUV422, FMT_YUV420_2P};
      setup(6);
      foreach (formats[f]) begin
        d = chk_serial_copy(formats[f], src_swizzle(formats[f]), 1 + 2 * (f % 2), 1'b0);
        d.dither = (f % 3 == 1);
        d.csc1 = 4'(1 + f % 6);
        d.cscd = d.csc1;
        list.push_back(d);
      end

      // Scaled serialized jobs, and a blend onto the read back beside an overlapping source
      d = chk_serial_copy(FMT_YUV422, 8'h1B, 0, 1'b1);
      d.csc1 = 4'(CSC_BT709_LIMIT);
      d.cscd = 4'(CSC_BT709_LIMIT);
      list.push_back(d);
      d = chk_serial_copy(FMT_YUV420_2P, 8'h01, 5, 1'b1);
      d.csc1 = 4'(CSC_BT2020_FULL);
      d.cscd = 4'(CSC_BT2020_FULL);
      list.push_back(d);
      d = chk_serial_copy(FMT_RGB565, 8'h00, 2, 1'b0);
      d.rule = PD_SRC_OVER;
      d.src2_en = 1;
      d.src2_is_dst = 1;
      d.galpha = 8'd150;
      d.dither = 1;
      list.push_back(d);

      for (int preset = 1; preset <= 6; preset++) begin
        list.push_back(chk_yuv_source(FMT_YUV422, preset, (preset % 2 != 0) ? 0 : preset));
        list.push_back(chk_yuv_source(FMT_YUV420_2P, preset, (preset % 2 != 0) ? preset : 0));
        foreach (yuv[f]) list.push_back(chk_yuv_destination(yuv[f], preset, (preset + f) % 2 == 0));
      end
      run_src_jobs(6, list);
    endtask

    task automatic run_chk(string name, output bit known);
      known = 1'b1;
      case (name)
        "model_jobs": test_model_jobs();
        default: known = 1'b0;
      endcase
    endtask
