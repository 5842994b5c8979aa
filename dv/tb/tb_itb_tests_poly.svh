// Tests of polyphase precision on YUV sources, included in tb_tests

    // Polyphase on both axes of YUV422 and YUV420_2P sources, every CSC selection at
    // steps 0.5, 0.75, 1.5 and 2. The vertical step is the next one of the list. Every
    // case runs with the windowed sinc and with the sharpened sinc of DC gain 1.5, whose
    // taps near 2.0 multiply any error of the converted samples.
    function void poly_sweep_jobs(ref tb_desc list[$]);
      tb_desc d;
      int formats[2];
      bit [31:0] steps[4];
      formats = '{FMT_YUV422, FMT_YUV420_2P};
      steps = '{32'h0080_0000, 32'h00C0_0000, 32'h0180_0000, 32'h0200_0000};
      foreach (formats[f]) begin
        for (int code = CSC_NONE; code <= CSC_CUSTOM; code++) begin
          foreach (steps[i]) begin
            for (int kind = 1; kind <= 2; kind++) begin
              d = poly_job(formats[f], int'(tb_rng::range(14, 26)), int'(tb_rng::range(8, 14)), steps[i],
                           steps[(i+1)%4], 2'b11, kind);
              d.csc1 = 4'(code);
              list.push_back(d);
            end
          end
        end
      end
    endfunction

    task automatic test_poly_sweep();
      tb_desc list[$];
      setup(12);
      poly_sweep_jobs(list);
      run_poly_jobs(12, list);
    endtask

    // Jobs run on the engine, or with +REF_ONLY through the reference model alone. Then
    // each expected image is stored and dumped as if the engine had written it, so the
    // NumPy model judges the reference model before any RTL follows it.
    task automatic run_poly_jobs(int q, tb_desc list[$]);
      tb_desc d;
      tb_tables state;
      bit [31:0] expected[];
      bit [7:0] snapshot[];
      bit no_other[];
      longint unsigned lo;
      longint unsigned hi;
      longint unsigned addr;
      if (!$test$plusargs("REF_ONLY")) begin
        run_src_jobs(q, list);
        return;
      end

      state = new();
      foreach (list[i]) begin
        d = list[i];
        if (d.load_clut || d.load_coef) state = state.loaded(d.table_addr, d.load_clut, d.load_coef);
        d.tables = state;
        tb_ref::not_modelled = "";
        if (tb_itb_dump_pkg::tb_dump::active()) tb_itb_dump_pkg::tb_dump::capture(7000 + i, d);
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
                if (tb_itb_dump_pkg::tb_dump::active())
                  tb_itb_dump_pkg::tb_dump::wrote(7000 + i, addr, expected[y*d.dst.w+x][b*8+:8]);
              end
        if (tb_itb_dump_pkg::tb_dump::active())
          tb_itb_dump_pkg::tb_dump::finish(tb_run::test_name, tb_run::seed, 7000 + i, q, i, d, lo, snapshot,
                                           no_other);
      end
    endtask

    // Stripes of 0 and 255, three pixels wide, over the source rect of an ARGB8888 job
    function void argb_stripes(tb_desc d);
      tb_surf_t s;
      s = d.src1;
      for (int j = 0; j < s.h; j++)
        for (int i = 0; i < s.w; i++)
          tb_memory::wr32(s.base + 64'(s.y + j) * 64'(s.stride) + 64'(4 * (s.x + i)),
                          ((i / 3) % 2 == 0) ? 32'h0000_0000 : 32'hFFFF_FFFF);
    endfunction

    // The same on the luma of a YUV420_2P job, with grey chroma
    function void luma_stripes(tb_desc d);
      tb_surf_t s;
      s = d.src1;
      for (int j = 0; j < s.h; j++)
        for (int i = 0; i < s.w; i++)
          tb_memory::wr8(s.base + 64'(s.y + j) * 64'(s.stride) + 64'(s.x + i),
                         ((i / 3) % 2 == 0) ? 8'h00 : 8'hFF);
      for (int j = s.y >> 1; j <= (s.y + s.h - 1) >> 1; j++)
        for (int k = s.x >> 1; k <= (s.x + s.w - 1) >> 1; k++) begin
          tb_memory::wr8(s.base1 + 64'(j) * 64'(s.stride1) + 64'(2 * k), 8'h80);
          tb_memory::wr8(s.base1 + 64'(j) * 64'(s.stride1) + 64'(2 * k + 1), 8'h80);
        end
    endfunction

    // Worked examples of the quarter values: three rows of a BT709_LIMIT source
    // through the vertical taps (-64, 384, -64, 0), and an area pass at step 2.0
    task automatic poly_quarter_example();
      tb_desc d;
      bit [39:0] quarter[3];
      bit [39:0] column[];
      bit [39:0] filtered[];
      bit [31:0] line_in[];
      bit [39:0] area_out[];
      bit [31:0] rgb;
      int luma[3];
      int v8[3];
      int expected_r[3];
      int expected_q[3];
      luma = '{100, 102, 98};
      v8 = '{1203, 1207, 1199};
      expected_r = '{138, 141, 135};
      expected_q = '{552, 565, 539};
      d = new();
      foreach (luma[i]) begin
        rgb = tb_ref::csc_both(d, CSC_BT709_LIMIT, 8'hFF, 8'(luma[i]), 808, v8[i], quarter[i]);
        check_value($sformatf("R of row %0d", i), rgb[23:16], 32'(expected_r[i]));
        check_value($sformatf("R quarter of row %0d", i), quarter[i][29:20], 32'(expected_q[i]));
        check_value($sformatf("alpha quarter of row %0d", i), quarter[i][39:30], 1020);
      end

      d.tables = new();
      d.tables.coef_loaded = 1;
      for (int p = 0; p < PHASES; p++) d.tables.vcoef[p] = '{-64, 384, -64, 0};
      column = new[4];
      foreach (quarter[i]) column[i] = quarter[i];
      column[3] = quarter[2];
      tb_ref::poly_line(column, 4, STEP_ONE, d, 1'b1, 2, 1'b0, 1'b0, filtered);
      check_value("R of the vertical pass", 32'(filtered[1][29:20]), 4 * 144);
      tb_ref::poly_line(column, 4, STEP_ONE, d, 1'b1, 2, 1'b0, 1'b1, filtered);
      check_value("R quarter of the vertical pass", 32'(filtered[1][29:20]), 575);

      // Samples 10 and 13 at step 2.0, 11.5 as a quarter value
      line_in = new[2];
      line_in[0] = {4{8'd10}};
      line_in[1] = {4{8'd13}};
      tb_ref::area_pass(line_in, 2, 32'h0200_0000, 32'h0080_0000, 1, 1'b0, 2, area_out);
      for (int c = 0; c < 4; c++)
        check_value($sformatf("area quarter %0d at step 2.0", c), 32'(area_out[0][c*10+:10]), 46);
    endtask

    // Corner cases of the quarter values: each pass combination on YUV sources, NONE and
    // CUSTOM, alpha through the CSC, clamping inside the horizontal pass and sharpened taps
    // on ARGB8888, where only the quarter between the passes differs from 8 bits
    task automatic test_poly_quarter();
      tb_desc list[$];
      tb_desc d;
      setup(13);
      poly_quarter_example();

      // Horizontal copy, the CSC quarter straight into the vertical pass
      d = poly_job(FMT_YUV420_2P, 20, 12, STEP_ONE, 32'h00C0_0000, 2'b11, 2);
      d.csc1 = CSC_BT709_LIMIT;
      list.push_back(d);
      d = poly_job(FMT_YUV420_2P, 18, 10, STEP_ONE, 32'h0180_0000, 2'b10, 2);
      d.csc1 = 4'(tb_rng::range(CSC_BT601_FULL, CSC_BT2020_LIMIT));
      list.push_back(d);

      // Horizontal area, quarter values into the vertical pass
      d = poly_job(FMT_YUV422, 20, 12, 32'h0180_0000, 32'h00C0_0000, 2'b10, 2);
      d.csc1 = CSC_BT601_LIMIT;
      list.push_back(d);
      d = poly_job(FMT_YUV420_2P, 16, 12, 32'h0200_0000, 32'h0080_0000, 2'b10, 2);
      list.push_back(d);

      // Horizontal polyphase with a vertical copy and with vertical area
      d = poly_job(FMT_YUV420_2P, 22, 9, 32'h00C0_0000, STEP_ONE, 2'b11, 2);
      d.csc1 = CSC_BT2020_FULL;
      list.push_back(d);
      d = poly_job(FMT_YUV422, 22, 9, 32'h0180_0000, 32'h0200_0000, 2'b01, 2);
      list.push_back(d);

      // NONE and CUSTOM on both axes and on the vertical axis alone
      d = poly_job(FMT_YUV420_2P, 20, 12, 32'h0180_0000, 32'h00C0_0000, 2'b11, 2);
      d.csc1 = CSC_NONE;
      list.push_back(d);
      d = poly_job(FMT_YUV422, 20, 12, 32'h00C0_0000, 32'h0180_0000, 2'b11, 2);
      d.csc1 = CSC_CUSTOM;
      list.push_back(d);
      d = poly_job(FMT_YUV420_2P, 14, 12, STEP_ONE, 32'h0080_0000, 2'b10, 1);
      d.csc1 = CSC_CUSTOM;
      list.push_back(d);

      // Alpha of YUV444 beside converted colour, also rotated
      d = poly_job(FMT_YUV444, 20, 12, 32'h00C0_0000, 32'h0180_0000, 2'b11, 2);
      d.csc1 = CSC_BT709_FULL;
      list.push_back(d);
      d = poly_job(FMT_YUV444, 12, 20, 32'h0180_0000, 32'h0080_0000, 2'b11, 1, 1);
      d.csc1 = CSC_NONE;
      list.push_back(d);

      // Stripes that drive the horizontal pass past 0 and 255, into a vertical polyphase
      // pass (quarter clamp) and into a vertical copy (8-bit clamp)
      d = poly_job(FMT_ARGB8888, 24, 10, 32'h00C0_0000, 32'h0180_0000, 2'b11, 2);
      argb_stripes(d);
      d.src1.premul = 1;
      d.dst.premul = 1;
      list.push_back(d);
      d = poly_job(FMT_ARGB8888, 24, 6, 32'h0180_0000, STEP_ONE, 2'b11, 2);
      argb_stripes(d);
      d.src1.premul = 1;
      d.dst.premul = 1;
      list.push_back(d);
      d = poly_job(FMT_YUV420_2P, 24, 10, 32'h0080_0000, 32'h00C0_0000, 2'b11, 2);
      d.csc1 = CSC_BT601_FULL;
      luma_stripes(d);
      list.push_back(d);

      // Sharpened taps on ARGB8888, no CSC
      d = poly_job(FMT_ARGB8888, 24, 14, 32'h00C0_0000, 32'h0180_0000, 2'b11, 2);
      list.push_back(d);
      d = poly_job(FMT_ARGB8888, 20, 12, 32'h0200_0000, 32'h0080_0000, 2'b11, 2, int'(tb_rng::range(0, 7)));
      list.push_back(d);
      list.push_back(src_over(poly_job(FMT_ARGB8888, 20, 12, 32'h0180_0000, 32'h00C0_0000, 2'b11, 2)));
      run_poly_jobs(13, list);
    endtask

    task automatic run_poly(string name, output bit known);
      known = 1'b1;
      case (name)
        "poly_sweep": test_poly_sweep();
        "poly_quarter": test_poly_quarter();
        default: known = 1'b0;
      endcase
    endtask
