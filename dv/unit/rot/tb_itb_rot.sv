// Unit testbench of the rotation tile buffer
module tb_itb_rot;
  import itb_pkg::*;

  localparam int unsigned PAIR_TILES = 128;
  localparam int unsigned RANDOM_TILES = 600;
  localparam int unsigned RATE_TILES = 40;
  localparam int unsigned RATE_FIRST = 8;
  localparam int unsigned RATE_LAST = 31;
  localparam int unsigned TIMEOUT = 400000;

  typedef struct {
    int unsigned id;
    itb_mode_e   mode;
    bit          pass;
    int unsigned w;
    int unsigned h;
  } tile_t;

  logic        clk;
  logic        rst_n;
  logic        cmd_valid;
  logic        cmd_ready;
  itb_rotcmd_t cmd;
  logic        in_valid;
  logic        in_ready;
  itb_px4_t    in_px;
  logic        out_valid;
  logic        out_ready;
  itb_px4_t    out_px;

  itb_rot u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_cmd_valid(cmd_valid),
      .o_cmd_ready(cmd_ready),
      .i_cmd      (cmd),
      .i_px_valid (in_valid),
      .o_px_ready (in_ready),
      .i_px       (in_px),
      .o_px_valid (out_valid),
      .i_px_ready (out_ready),
      .o_px       (out_px)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Port ready against the input skid's own
  always @(posedge clk) begin
    if (rst_n && in_ready !== u_dut.skid_ready) begin
      $display("ERROR: port ready %0b, input skid ready %0b at cycle %0d", in_ready,
               u_dut.skid_ready, cycle);
      errors++;
    end
  end

  // Stimulus and expectation queues
  itb_rotcmd_t cmd_q[$];
  itb_px4_t    in_q[$];
  itb_px4_t    exp_q[$];
  int unsigned exp_tile_q[$];
  int unsigned in_tile_q[$];

  int unsigned errors = 0;
  int unsigned cycle = 0;
  int unsigned tile_count = 0;
  int unsigned in_gap_pct = 0;
  int unsigned out_gap_pct = 0;
  int unsigned cmd_gap_pct = 0;

  // Rate window: cycles and pixels between the first beat of one tile and the last of another
  int unsigned in_first_cycle;
  int unsigned in_last_cycle;
  int unsigned in_window_px;
  int unsigned out_first_cycle;
  int unsigned out_last_cycle;
  int unsigned out_window_px;
  int unsigned rate_base;

  // Pixel of an input tile, unique per tile and position
  function automatic itb_argb_t pixel(int unsigned id, int unsigned x, int unsigned y);
    return {id[11:0], y[9:0], x[9:0]};
  endfunction

  // Output position to input position, with W' = w and H' = h
  function automatic void source_of(itb_mode_e mode, int unsigned w, int unsigned h, int unsigned x,
                                    int unsigned y, output int unsigned sx, output int unsigned sy);
    case (mode)
      MODE_IDENTITY: begin
        sx = x;
        sy = y;
      end
      MODE_ROT90: begin
        sx = y;
        sy = h - 1 - x;
      end
      MODE_ROT180: begin
        sx = w - 1 - x;
        sy = h - 1 - y;
      end
      MODE_ROT270: begin
        sx = w - 1 - y;
        sy = x;
      end
      MODE_VFLIP: begin
        sx = x;
        sy = h - 1 - y;
      end
      MODE_HMIRROR: begin
        sx = w - 1 - x;
        sy = y;
      end
      MODE_ROT90_MX: begin
        sx = w - 1 - y;
        sy = h - 1 - x;
      end
      default: begin
        sx = y;
        sy = x;
      end
    endcase
  endfunction

  function automatic bit swaps(itb_mode_e mode);
    return mode inside {MODE_ROT90, MODE_ROT270, MODE_ROT90_MX, MODE_ROT90_MY};
  endfunction

  // Rows of w pixels in beats of four
  function automatic void add_rows(ref itb_px4_t q[$], ref int unsigned tq[$],
                                   input int unsigned id, input int unsigned w,
                                   input int unsigned h, input itb_argb_t values[]);
    for (int unsigned y = 0; y < h; y++) begin
      for (int unsigned x = 0; x < w; x += 4) begin
        itb_px4_t beat;
        beat.n = 3'((w - x) >= 4 ? 4 : (w - x));
        for (int unsigned lane = 0; lane < 4; lane++) begin
          beat.px[lane] = (x + lane < w) ? values[y*w+x+lane] : $urandom();
        end
        beat.eol = (x + 4 >= w);
        beat.eot = beat.eol && (y == h - 1);
        q.push_back(beat);
        tq.push_back(id);
      end
    end
  endfunction

  task automatic add_tile(tile_t tile);
    itb_rotcmd_t c;
    itb_argb_t   in_values [];
    itb_argb_t   out_values[];
    int unsigned out_w;
    int unsigned out_h;
    int unsigned sx;
    int unsigned sy;

    c = '0;
    c.tag = '{queue: QUEUE_W'(tile.id), parity: tile.id[4]};
    c.mode = tile.mode;
    c.pass = tile.pass;
    c.w = TILEDIM_W'(tile.w);
    c.h = TILEDIM_W'(tile.h);
    cmd_q.push_back(c);

    in_values = new[tile.w * tile.h];
    for (int unsigned y = 0; y < tile.h; y++) begin
      for (int unsigned x = 0; x < tile.w; x++) in_values[y*tile.w+x] = pixel(tile.id, x, y);
    end
    add_rows(in_q, in_tile_q, tile.id, tile.w, tile.h, in_values);

    if (tile.pass) begin
      out_w = tile.w;
      out_h = tile.h;
      out_values = in_values;
    end else begin
      out_w = swaps(tile.mode) ? tile.h : tile.w;
      out_h = swaps(tile.mode) ? tile.w : tile.h;
      out_values = new[out_w * out_h];
      for (int unsigned y = 0; y < out_h; y++) begin
        for (int unsigned x = 0; x < out_w; x++) begin
          source_of(tile.mode, tile.w, tile.h, x, y, sx, sy);
          out_values[y*out_w+x] = pixel(tile.id, sx, sy);
        end
      end
    end
    add_rows(exp_q, exp_tile_q, tile.id, out_w, out_h, out_values);
  endtask

  function automatic tile_t make_tile(itb_mode_e mode, bit pass, int unsigned w, int unsigned h);
    tile_t tile;
    tile.id = tile_count;
    tile.mode = mode;
    tile.pass = pass;
    tile.w = w;
    tile.h = h;
    tile_count++;
    return tile;
  endfunction

  // Drivers and monitor, all sampled on the rising edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      cmd_valid <= 1'b0;
      in_valid  <= 1'b0;
      out_ready <= 1'b0;
    end else begin
      if (!cmd_valid || cmd_ready) begin
        if (cmd_q.size() != 0 && $urandom_range(99) >= cmd_gap_pct) begin
          cmd_valid <= 1'b1;
          cmd <= cmd_q.pop_front();
        end else begin
          cmd_valid <= 1'b0;
        end
      end

      if (in_valid && in_ready) begin
        int unsigned tile_id;
        tile_id = in_tile_q.pop_front();
        if (tile_id == rate_base + RATE_FIRST && in_first_cycle == 0) in_first_cycle = cycle;
        if (tile_id >= rate_base + RATE_FIRST && tile_id <= rate_base + RATE_LAST) begin
          in_window_px += int'(in_px.n);
          in_last_cycle = cycle;
        end
      end
      if (!in_valid || in_ready) begin
        if (in_q.size() != 0 && $urandom_range(99) >= in_gap_pct) begin
          in_valid <= 1'b1;
          in_px <= in_q.pop_front();
        end else begin
          in_valid <= 1'b0;
        end
      end

      if (out_valid && out_ready) begin
        if (exp_q.size() == 0) begin
          $display("ERROR: unexpected output beat at cycle %0d", cycle);
          errors++;
        end else begin
          itb_px4_t    want;
          int unsigned tile_id;
          want = exp_q.pop_front();
          tile_id = exp_tile_q.pop_front();
          if (tile_id == rate_base + RATE_FIRST && out_first_cycle == 0) out_first_cycle = cycle;
          if (tile_id >= rate_base + RATE_FIRST && tile_id <= rate_base + RATE_LAST) begin
            out_window_px += int'(out_px.n);
            out_last_cycle = cycle;
          end
          if (out_px.n != want.n || out_px.eol != want.eol || out_px.eot != want.eot) begin
            if (errors < 20) begin
              $display(
                  "ERROR: tile %0d shape n=%0d eol=%0d eot=%0d, expected n=%0d eol=%0d eot=%0d",
                  tile_id, out_px.n, out_px.eol, out_px.eot, want.n, want.eol, want.eot);
            end
            errors++;
          end
          for (int lane = 0; lane < int'(want.n); lane++) begin
            if (out_px.px[lane] != want.px[lane]) begin
              if (errors < 20) begin
                $display("ERROR: tile %0d lane %0d got %08x expected %08x", tile_id, lane,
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
    while ((cmd_q.size() != 0 || in_q.size() != 0 || exp_q.size() != 0) && cycle - start < TIMEOUT) begin
      @(posedge clk);
    end
    if (exp_q.size() != 0 || in_q.size() != 0) begin
      $display("ERROR: phase %s timed out with %0d input and %0d output beats left", name,
               in_q.size(), exp_q.size());
      errors++;
      cmd_q.delete();
      in_q.delete();
      in_tile_q.delete();
      exp_q.delete();
      exp_tile_q.delete();
    end
    repeat (10) @(posedge clk);
    $display("phase %s done at cycle %0d, errors %0d", name, cycle, errors);
  endtask

  function automatic int unsigned random_size();
    int unsigned pick;
    pick = $urandom_range(9);
    if (pick < 3) return TILE_DIM;
    return $urandom_range(TILE_DIM, 1);
  endfunction

  initial begin
    itb_mode_e mode;
    real       in_rate;
    real       out_rate;

    rst_n = 1'b0;
    in_first_cycle = 0;
    out_first_cycle = 0;
    rate_base = 32'hFFFF_0000;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Every ordered pair of modes back to back, full tiles
    in_gap_pct  = 20;
    out_gap_pct = 20;
    cmd_gap_pct = 10;
    for (int first = 0; first < 8; first++) begin
      for (int second = 0; second < 8; second++) begin
        add_tile(make_tile(itb_mode_e'(first), 1'b0, TILE_DIM, TILE_DIM));
        add_tile(make_tile(itb_mode_e'(second), 1'b0, TILE_DIM, TILE_DIM));
      end
    end
    run_phase("mode pairs");

    // Every ordered pair again on partial tiles
    for (int first = 0; first < 8; first++) begin
      for (int second = 0; second < 8; second++) begin
        add_tile(make_tile(itb_mode_e'(first), 1'b0, random_size(), random_size()));
        add_tile(make_tile(itb_mode_e'(second), 1'b0, random_size(), random_size()));
      end
    end
    run_phase("mode pairs, partial tiles");

    // Serialized overlaps: square tiles of every side from 32 down to 2, and
    // even edge tiles cut from them, in every mode
    for (int side = TILE_DIM; side >= 2; side = side / 2) begin
      for (int m = 0; m < 8; m++) begin
        add_tile(make_tile(itb_mode_e'(m), 1'b0, side, side));
        add_tile(make_tile(itb_mode_e'(m), 1'b0, 2 * $urandom_range(side / 2, 1),
                           2 * $urandom_range(side / 2, 1)));
      end
    end
    run_phase("serialized squares");

    // Random sequences with pass tiles and random back-pressure
    for (int unsigned tile = 0; tile < RANDOM_TILES; tile++) begin
      in_gap_pct  = $urandom_range(50);
      out_gap_pct = $urandom_range(50);
      if ($urandom_range(9) == 0) begin
        add_tile(make_tile(MODE_IDENTITY, 1'b1, $urandom_range(SLICE_MAX_W, 1), $urandom_range(4, 1)
                 ));
      end else begin
        add_tile(make_tile(itb_mode_e'($urandom_range(7)), 1'b0, random_size(), random_size()));
      end
    end
    in_gap_pct  = 30;
    out_gap_pct = 30;
    run_phase("random");

    // Reset in mid-traffic, then a fresh sequence from a clean buffer
    for (int round = 0; round < 3; round++) begin
      for (int unsigned tile = 0; tile < 40; tile++) begin
        add_tile(make_tile(itb_mode_e'($urandom_range(7)), 1'b0, random_size(), random_size()));
      end
      repeat ($urandom_range(2000, 200)) @(posedge clk);
      rst_n <= 1'b0;
      repeat (2) @(posedge clk);
      cmd_q.delete();
      in_q.delete();
      in_tile_q.delete();
      exp_q.delete();
      exp_tile_q.delete();
      repeat (2) @(posedge clk);
      rst_n <= 1'b1;
      for (int unsigned tile = 0; tile < 40; tile++) begin
        add_tile(make_tile(itb_mode_e'($urandom_range(7)), 1'b0, random_size(), random_size()));
      end
      run_phase("after reset");
    end

    // Steady-state rate per mode, no back-pressure
    in_gap_pct  = 0;
    out_gap_pct = 0;
    cmd_gap_pct = 0;
    for (int m = 0; m < 9; m++) begin
      in_first_cycle = 0;
      out_first_cycle = 0;
      in_window_px = 0;
      out_window_px = 0;
      rate_base = tile_count;
      for (int unsigned tile = 0; tile < RATE_TILES; tile++) begin
        if (m == 8) begin
          add_tile(make_tile(MODE_IDENTITY, 1'b1, SLICE_MAX_W, 2));
        end else begin
          add_tile(make_tile(itb_mode_e'(m), 1'b0, TILE_DIM, TILE_DIM));
        end
      end
      run_phase("rate");
      in_rate  = real'(in_window_px) / real'(in_last_cycle - in_first_cycle + 1);
      out_rate = real'(out_window_px) / real'(out_last_cycle - out_first_cycle + 1);
      if (m == 8) begin
        $display("PERF rot pass in %.3f px/clk out %.3f px/clk", in_rate, out_rate);
      end else begin
        mode = itb_mode_e'(m);
        $display("PERF rot mode %0d (%s) in %.3f px/clk out %.3f px/clk", m, mode.name(), in_rate,
                 out_rate);
      end
      if (in_rate < 3.99 || out_rate < 3.99) begin
        $display("ERROR: rate below 3.99 px/clk");
        errors++;
      end
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
