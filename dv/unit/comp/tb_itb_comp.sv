// Unit testbench of the compositor
module tb_itb_comp;
  import itb_pkg::*;

  localparam int unsigned TIMEOUT = 2000000;
  localparam int unsigned RANDOM_TILES = 400;

  logic         clk;
  logic         rst_n;
  logic         cmd_valid;
  logic         cmd_ready;
  itb_compcmd_t cmd;
  logic         p1_valid;
  logic         p1_ready;
  itb_px4_t     p1;
  logic         p2_valid;
  logic         p2_ready;
  itb_px4_t     p2;
  logic         mask_valid;
  logic         mask_ready;
  itb_px4_t     mask;
  logic         out_valid;
  logic         out_ready;
  itb_px4_t     out_px;

  itb_comp u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_cmd_valid (cmd_valid),
      .o_cmd_ready (cmd_ready),
      .i_cmd       (cmd),
      .i_p1_valid  (p1_valid),
      .o_p1_ready  (p1_ready),
      .i_p1        (p1),
      .i_p2_valid  (p2_valid),
      .o_p2_ready  (p2_ready),
      .i_p2        (p2),
      .i_mask_valid(mask_valid),
      .o_mask_ready(mask_ready),
      .i_mask      (mask),
      .o_px_valid  (out_valid),
      .i_px_ready  (out_ready),
      .o_px        (out_px)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  itb_compcmd_t cmd_q           [$];
  itb_px4_t     p1_q            [$];
  itb_px4_t     p2_q            [$];
  itb_px4_t     mask_q          [$];
  itb_px4_t     exp_q           [$];

  int unsigned  errors = 0;
  int unsigned  cycle = 0;
  int unsigned  beats_out = 0;
  int unsigned  gap_pct = 0;
  int unsigned  out_gap_pct = 0;

  // Reference numerics
  localparam int ONE = 'hFF00;

  // Inputs stay below 2**24, so 64-bit intermediates are ample
  function automatic int div255(int value);
    longint v;
    v = longint'(value);
    return int'(((v << 8) + v + 256) >> 16);
  endfunction

  function automatic int recip(int alpha);
    return (255 * 65536 + alpha / 2) / alpha;
  endfunction

  function automatic int min255(int value);
    return (value > 255) ? 255 : value;
  endfunction

  function automatic itb_argb_t expected_pixel(itb_compcmd_t c, itb_argb_t s_in, itb_argb_t d_in,
                                               itb_argb_t m_in, int unsigned x, int unsigned y);
    int s[4];
    int d[4];
    int o[4];
    int fs;
    int fd;
    int as;
    int ad;
    int m;
    itb_argb_t src;
    itb_argb_t dst;
    itb_argb_t result;

    src = c.s_en ? s_in : '0;
    dst = c.d_en ? d_in : '0;
    if (c.opkind == OP_FILL) return c.fill;

    if (c.opkind == OP_ROP) begin
      itb_argb_t pattern;
      int bit_index;
      bit_index = int'(((y + 32'(c.brush_y)) & 7) * 8 + ((x + 32'(c.brush_x)) & 7));
      pattern   = c.brush[bit_index] ? c.brush_fg : c.brush_bg;
      for (int b = 0; b < 32; b++) result[b] = c.rop3[{pattern[b], src[b], dst[b]}];
      return result;
    end

    // Wide components, 256 times the 8-bit value; channel 3 is alpha, 0 is blue
    for (int ch = 0; ch < 4; ch++) begin
      s[ch] = int'(src[ch*8+:8]) << 8;
      d[ch] = int'(dst[ch*8+:8]) << 8;
    end
    if (!c.s_premult)
      for (int ch = 0; ch < 3; ch++) s[ch] = div255((int'(src[ch*8+:8]) * int'(src[31:24])) << 8);
    if (!c.d_premult)
      for (int ch = 0; ch < 3; ch++) d[ch] = div255((int'(dst[ch*8+:8]) * int'(dst[31:24])) << 8);
    for (int ch = 0; ch < 4; ch++) s[ch] = div255(s[ch] * int'(c.galpha));
    m = c.m_en ? int'(m_in[31:24]) : 255;
    for (int ch = 0; ch < 4; ch++) s[ch] = div255(s[ch] * m);
    as = s[3];
    ad = d[3];
    case (c.pd)
      PD_CLEAR: begin
        fs = 0;
        fd = 0;
      end
      PD_SRC: begin
        fs = ONE;
        fd = 0;
      end
      PD_DST: begin
        fs = 0;
        fd = ONE;
      end
      PD_SRC_OVER: begin
        fs = ONE;
        fd = ONE - as;
      end
      PD_DST_OVER: begin
        fs = ONE - ad;
        fd = ONE;
      end
      PD_SRC_IN: begin
        fs = ad;
        fd = 0;
      end
      PD_DST_IN: begin
        fs = 0;
        fd = as;
      end
      PD_SRC_OUT: begin
        fs = ONE - ad;
        fd = 0;
      end
      PD_DST_OUT: begin
        fs = 0;
        fd = ONE - as;
      end
      PD_SRC_ATOP: begin
        fs = ad;
        fd = ONE - as;
      end
      PD_DST_ATOP: begin
        fs = ONE - ad;
        fd = as;
      end
      PD_XOR: begin
        fs = ONE - ad;
        fd = ONE - as;
      end
      default: begin
        fs = ONE;
        fd = ONE;
      end
    endcase
    for (int ch = 0; ch < 4; ch++) begin
      longint unsigned ts;
      longint unsigned td;
      ts = (longint'(s[ch]) * longint'(fs)) >> 8;
      td = (longint'(d[ch]) * longint'(fd)) >> 8;
      o[ch] = min255((div255(int'(ts)) + div255(int'(td)) + 128) >> 8);
    end
    if (!c.o_premult) begin
      for (int ch = 0; ch < 3; ch++) begin
        o[ch] = (o[3] == 0) ? 0 : min255((o[ch] * recip(o[3]) + 32768) >> 16);
      end
    end
    for (int ch = 0; ch < 4; ch++) result[ch*8+:8] = 8'(o[ch]);
    return result;
  endfunction

  // Operand generators: plain random, premultiplied-valid, or extremes
  function automatic itb_argb_t random_pixel(bit premult);
    itb_argb_t value;
    int pick;
    value = $urandom();
    pick  = $urandom_range(9);
    if (pick == 0) value[31:24] = 8'h00;
    else if (pick == 1) value[31:24] = 8'hFF;
    if (premult && $urandom_range(3) != 0) begin
      for (int ch = 0; ch < 3; ch++) begin
        value[ch*8+:8] = 8'($urandom_range(int'(value[31:24])));
      end
    end
    return value;
  endfunction

  task automatic add_tile(itb_compcmd_t c);
    int unsigned w;
    int unsigned h;
    bit use_p1;
    bit use_p2;
    w = int'(c.w);
    h = int'(c.h);
    cmd_q.push_back(c);
    if (c.eoj || c.fence) return;
    use_p1 = c.s_en && !c.s_pipe;
    use_p2 = (c.s_en && c.s_pipe) || c.d_en;
    for (int unsigned y = 0; y < h; y++) begin
      for (int unsigned x = 0; x < w; x += 4) begin
        itb_px4_t s_beat;
        itb_px4_t d_beat;
        itb_px4_t m_beat;
        itb_px4_t p2_beat;
        itb_px4_t want;
        want.n   = 3'((w - x) >= 4 ? 4 : (w - x));
        want.eol = (x + 4 >= w);
        want.eot = want.eol && (y == h - 1);
        s_beat   = want;
        d_beat   = want;
        m_beat   = want;
        for (int lane = 0; lane < 4; lane++) begin
          s_beat.px[lane] = random_pixel(c.s_premult);
          d_beat.px[lane] = random_pixel(c.d_premult);
          m_beat.px[lane] = $urandom();
          if ($urandom_range(7) == 0) m_beat.px[lane][31:24] = 8'hFF;
          else if ($urandom_range(7) == 0) m_beat.px[lane][31:24] = 8'h00;
          // With S taken from pipe 2 the same beat is also D
          if (c.s_pipe) d_beat.px[lane] = s_beat.px[lane];
          want.px[lane] = (x + lane < w) ? expected_pixel(c, s_beat.px[lane], d_beat.px[lane],
                                                          m_beat.px[lane], x + lane, y) : '0;
        end
        p2_beat = c.s_pipe ? s_beat : d_beat;
        if (use_p1) p1_q.push_back(s_beat);
        if (use_p2) p2_q.push_back(p2_beat);
        if (c.m_en) mask_q.push_back(m_beat);
        exp_q.push_back(want);
      end
    end
  endtask

  function automatic itb_compcmd_t random_cmd(itb_opkind_e kind, int unsigned w, int unsigned h);
    itb_compcmd_t c;
    c = '0;
    c.tag = '{queue: QUEUE_W'($urandom()), parity: 1'($urandom())};
    c.opkind = kind;
    c.pd = itb_pd_e'($urandom_range(12));
    c.rop3 = 8'($urandom());
    c.s_en = (kind != OP_FILL) && ($urandom_range(7) != 0);
    c.s_pipe = c.s_en && ($urandom_range(5) == 0);
    c.d_en = (kind != OP_FILL) && !c.s_pipe && ($urandom_range(7) != 0);
    c.m_en = (kind == OP_BLEND) && ($urandom_range(1) == 1);
    c.s_premult = 1'($urandom());
    c.d_premult = 1'($urandom());
    c.o_premult = 1'($urandom());
    c.fill = $urandom();
    c.galpha = ($urandom_range(3) == 0) ? 8'hFF : 8'($urandom());
    c.brush_fg = $urandom();
    c.brush_bg = $urandom();
    c.brush = {$urandom(), $urandom()};
    c.brush_x = 3'($urandom());
    c.brush_y = 3'($urandom());
    c.w = TILEDIM_W'(w);
    c.h = TILEDIM_W'(h);
    return c;
  endfunction

  // End-of-job or fence marker, neither with pixels
  function automatic itb_compcmd_t eoj_cmd();
    itb_compcmd_t c;
    c = random_cmd(OP_BLEND, 1, 1);
    if ($urandom_range(1) == 0) c.eoj = 1'b1;
    else c.fence = 1'b1;
    return c;
  endfunction

  function automatic int unsigned random_dim();
    return ($urandom_range(3) == 0) ? TILE_DIM : $urandom_range(TILE_DIM, 1);
  endfunction

  // Drivers and monitor, all sampled on the rising edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      cmd_valid  <= 1'b0;
      p1_valid   <= 1'b0;
      p2_valid   <= 1'b0;
      mask_valid <= 1'b0;
      out_ready  <= 1'b0;
    end else begin
      if (!cmd_valid || cmd_ready) begin
        cmd_valid <= 1'b0;
        if (cmd_q.size() != 0 && $urandom_range(99) >= gap_pct) begin
          cmd_valid <= 1'b1;
          cmd <= cmd_q.pop_front();
        end
      end
      if (!p1_valid || p1_ready) begin
        p1_valid <= 1'b0;
        if (p1_q.size() != 0 && $urandom_range(99) >= gap_pct) begin
          p1_valid <= 1'b1;
          p1 <= p1_q.pop_front();
        end
      end
      if (!p2_valid || p2_ready) begin
        p2_valid <= 1'b0;
        if (p2_q.size() != 0 && $urandom_range(99) >= gap_pct) begin
          p2_valid <= 1'b1;
          p2 <= p2_q.pop_front();
        end
      end
      if (!mask_valid || mask_ready) begin
        mask_valid <= 1'b0;
        if (mask_q.size() != 0 && $urandom_range(99) >= gap_pct) begin
          mask_valid <= 1'b1;
          mask <= mask_q.pop_front();
        end
      end

      if (out_valid && out_ready) begin
        beats_out++;
        if (exp_q.size() == 0) begin
          $display("ERROR: unexpected output beat at cycle %0d", cycle);
          errors++;
        end else begin
          itb_px4_t want;
          want = exp_q.pop_front();
          if (out_px.n != want.n || out_px.eol != want.eol || out_px.eot != want.eot) begin
            if (errors < 20) begin
              $display("ERROR: beat shape n=%0d eol=%0d eot=%0d, expected n=%0d eol=%0d eot=%0d",
                       out_px.n, out_px.eol, out_px.eot, want.n, want.eol, want.eot);
            end
            errors++;
          end
          for (int lane = 0; lane < int'(want.n); lane++) begin
            if (out_px.px[lane] != want.px[lane]) begin
              if (errors < 20) begin
                $display("ERROR: cycle %0d lane %0d got %08x expected %08x", cycle, lane,
                         out_px.px[lane], want.px[lane]);
              end
              errors++;
            end
          end
        end
      end
      out_ready <= ($urandom_range(99) >= out_gap_pct);
    end
  end

  task automatic run_phase(string name);
    int unsigned start;
    start = cycle;
    while ((cmd_q.size() != 0 || exp_q.size() != 0) && cycle - start < TIMEOUT) @(posedge clk);
    if (exp_q.size() != 0) begin
      $display("ERROR: phase %s timed out with %0d output beats left", name, exp_q.size());
      errors++;
      cmd_q.delete();
      p1_q.delete();
      p2_q.delete();
      mask_q.delete();
      exp_q.delete();
    end
    repeat (20) @(posedge clk);
    if (p1_q.size() != 0 || p2_q.size() != 0 || mask_q.size() != 0 || p1_valid || p2_valid ||
        mask_valid) begin
      $display("ERROR: phase %s left input beats unconsumed", name);
      errors++;
    end
    $display("phase %s done at cycle %0d, errors %0d", name, cycle, errors);
  endtask

  initial begin
    itb_compcmd_t c;
    int unsigned start_cycle;
    int unsigned start_beats;
    real rate;

    // Worked example of the BLEND section
    c = random_cmd(OP_BLEND, 1, 1);
    c.pd = PD_SRC_OVER;
    c.s_en = 1'b1;
    c.d_en = 1'b1;
    c.m_en = 1'b1;
    {c.s_premult, c.d_premult, c.o_premult} = 3'b011;
    c.galpha = 8'd160;
    if (expected_pixel(c, 32'hC8B45A1E, 32'hFF2878DC, 32'hC8000000, 0, 0) != 32'hFF5E6C93) begin
      $display("ERROR: model gives %08x for the worked example", expected_pixel(
               c, 32'hC8B45A1E, 32'hFF2878DC, 32'hC8000000, 0, 0));
      errors++;
    end

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Every Porter-Duff rule on every premultiplied and straight combination
    gap_pct = 20;
    out_gap_pct = 20;
    for (int rule = 0; rule < 13; rule++) begin
      for (int flags = 0; flags < 8; flags++) begin
        c = random_cmd(OP_BLEND, random_dim(), $urandom_range(4, 1));
        c.pd = itb_pd_e'(rule);
        c.s_en = 1'b1;
        c.s_pipe = 1'b0;
        c.d_en = 1'b1;
        {c.s_premult, c.d_premult, c.o_premult} = 3'(flags);
        add_tile(c);
        if ($urandom_range(3) == 0) add_tile(eoj_cmd());
      end
    end
    run_phase("porter-duff");

    // ROP3 codes with brushes and phases
    for (int tile = 0; tile < 64; tile++) begin
      add_tile(random_cmd(OP_ROP, random_dim(), random_dim()));
      if ($urandom_range(3) == 0) add_tile(eoj_cmd());
    end
    run_phase("rop3");

    // Fill and paired source
    for (int tile = 0; tile < 16; tile++) add_tile(random_cmd(OP_FILL, random_dim(), random_dim()));
    for (int tile = 0; tile < 16; tile++) begin
      c = random_cmd(OP_BLEND, random_dim(), random_dim());
      c.s_en = 1'b1;
      c.s_pipe = 1'b1;
      c.d_en = 1'b0;
      add_tile(c);
    end
    run_phase("fill and paired");

    // Random mix with end-of-job markers and heavy back-pressure
    for (int tile = 0; tile < RANDOM_TILES; tile++) begin
      int pick;
      pick = $urandom_range(9);
      if (pick == 0) add_tile(eoj_cmd());
      else if (pick == 1) add_tile(random_cmd(OP_FILL, random_dim(), random_dim()));
      else if (pick == 2) add_tile(random_cmd(OP_ROP, random_dim(), random_dim()));
      else if (pick == 3) add_tile(random_cmd(OP_BLEND, $urandom_range(SLICE_MAX_W, 1), 2));
      else add_tile(random_cmd(OP_BLEND, random_dim(), random_dim()));
      gap_pct = $urandom_range(60);
      out_gap_pct = $urandom_range(60);
    end
    gap_pct = 40;
    out_gap_pct = 40;
    run_phase("random");

    // Reset in mid-traffic, then fresh tiles
    for (int round = 0; round < 3; round++) begin
      for (int tile = 0; tile < 30; tile++)
      add_tile(random_cmd(OP_BLEND, random_dim(), random_dim()));
      repeat ($urandom_range(1500, 100)) @(posedge clk);
      rst_n <= 1'b0;
      repeat (2) @(posedge clk);
      cmd_q.delete();
      p1_q.delete();
      p2_q.delete();
      mask_q.delete();
      exp_q.delete();
      repeat (2) @(posedge clk);
      rst_n <= 1'b1;
      for (int tile = 0; tile < 30; tile++) begin
        add_tile(random_cmd(itb_opkind_e'($urandom_range(2)), random_dim(), random_dim()));
      end
      run_phase("after reset");
    end

    // Rate of SRC_OVER with mask on full tiles, no back-pressure
    gap_pct = 0;
    out_gap_pct = 0;
    for (int tile = 0; tile < 24; tile++) begin
      c = random_cmd(OP_BLEND, TILE_DIM, TILE_DIM);
      c.pd = PD_SRC_OVER;
      c.s_en = 1'b1;
      c.s_pipe = 1'b0;
      c.d_en = 1'b1;
      c.m_en = 1'b1;
      add_tile(c);
    end
    repeat (400) @(posedge clk);
    start_cycle = cycle;
    start_beats = beats_out;
    repeat (4000) @(posedge clk);
    rate = 4.0 * real'(beats_out - start_beats) / real'(cycle - start_cycle);
    $display("PERF comp src_over with mask %.3f px/clk", rate);
    if (rate < 3.9) begin
      $display("ERROR: rate below 3.9 px/clk");
      errors++;
    end
    run_phase("rate");

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
