// Unit testbench of the scaler
module tb_itb_scale;
  import itb_pkg::*;

  localparam int unsigned ONE = 1 << FRAC_W;
  localparam int unsigned TIMEOUT = 2000000;
  localparam int unsigned RANDOM_TILES = 60;

  // One tile: command, input pixels and the expected output
  class tile_c;
    string              name;
    itb_sccmd_t         cmd;
    int unsigned        in_w;
    int unsigned        in_h;
    int unsigned        out_w;
    int unsigned        out_h;
    bit          [31:0] in_px [];
    bit          [31:0] exp_px[];
  endclass

  logic       clk;
  logic       rst_n;
  logic       cmd_valid;
  logic       cmd_ready;
  itb_sccmd_t cmd;
  logic       in_valid;
  logic       in_ready;
  itb_px8_t   in_px;
  logic       out_valid;
  logic       out_ready;
  itb_px4_t   out_px;

  itb_scale u_dut (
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
  always #5 clk = ~clk;

  int unsigned errors = 0;
  int unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Reference model of one axis, written from the area-mode formulas
  function automatic void scale_axis(input bit [7:0] src[], input int unsigned out_n,
                                     input longint unsigned step, input longint unsigned inv,
                                     input longint unsigned phase, input bit bypass,
                                     output bit [7:0] dst[]);
    int e = 0;
    int unsigned d;
    int unsigned g;
    longint unsigned n;
    dst = new[out_n];
    if (bypass) begin
      for (int unsigned j = 0; j < out_n; j++) dst[j] = src[j];
      return;
    end
    // Octave of the step: downscale shift d and upscale gain g
    while ((step >> (FRAC_W + e + 1)) != 0) e++;
    while ((step >> (FRAC_W + e)) == 0) e--;
    d = (e > 0) ? e : 0;
    g = (e < -1) ? -e - 1 : 0;
    n = ((inv << d) + (longint'(1) << (13 + g))) >> (14 + g);
    if (n > 4095) n = 4095;
    for (int unsigned j = 0; j < out_n; j++) begin
      longint unsigned lo_edge = phase + longint'(j) * step;
      longint unsigned hi_edge = lo_edge + step;
      longint unsigned acc = 0;
      longint unsigned value;
      for (longint unsigned k = lo_edge >> FRAC_W; (k << FRAC_W) < hi_edge; k++) begin
        longint unsigned left = (lo_edge > (k << FRAC_W)) ? lo_edge : (k << FRAC_W);
        longint unsigned right = (hi_edge < ((k + 1) << FRAC_W)) ? hi_edge : ((k + 1) << FRAC_W);
        longint unsigned weight;
        if (k >= src.size()) begin
          $display("ERROR model reads pixel %0d of %0d", k, src.size());
          errors++;
          break;
        end
        weight = (((right - left) << g) + (1 << 13)) >> 14;
        acc += (longint'(src[k]) * weight) >> (3 + d);
      end
      if (acc >= 65536) begin
        $display("ERROR model accumulator %0d overflows", acc);
        errors++;
      end
      value  = (acc * n + 65536) >> 17;
      dst[j] = (value > 255) ? 8'd255 : value[7:0];
    end
  endfunction

  function automatic void model_tile(tile_c tile);
    bit [7:0] line[];
    bit [7:0] scaled[];
    bit [31:0] mid[];
    tile.exp_px = new[tile.out_w * tile.out_h];
    mid = new[tile.out_w * tile.in_h];
    for (int chan = 0; chan < 4; chan++) begin
      for (int unsigned y = 0; y < tile.in_h; y++) begin
        line = new[tile.in_w];
        for (int unsigned x = 0; x < tile.in_w; x++) line[x] = tile.in_px[y*tile.in_w+x][chan*8+:8];
        scale_axis(line, tile.out_w, tile.cmd.h.step, tile.cmd.h.inv, tile.cmd.h_phase,
                   tile.cmd.h_bypass, scaled);
        for (int unsigned x = 0; x < tile.out_w; x++) mid[y*tile.out_w+x][chan*8+:8] = scaled[x];
      end
      for (int unsigned x = 0; x < tile.out_w; x++) begin
        line = new[tile.in_h];
        for (int unsigned y = 0; y < tile.in_h; y++) line[y] = mid[y*tile.out_w+x][chan*8+:8];
        scale_axis(line, tile.out_h, tile.cmd.v.step, tile.cmd.v.inv, tile.cmd.v_phase,
                   tile.cmd.v_bypass, scaled);
        for (int unsigned y = 0; y < tile.out_h; y++) begin
          tile.exp_px[y*tile.out_w+x][chan*8+:8] = scaled[y];
        end
      end
    end
  endfunction

  // Input extent: ceil(phase + out * step)
  function automatic int unsigned extent(int unsigned out_n, longint unsigned step,
                                         longint unsigned phase, bit bypass);
    longint unsigned end_pos = phase + longint'(out_n) * step;
    if (bypass) return out_n;
    return int'((end_pos + ONE - 1) >> FRAC_W);
  endfunction

  function automatic longint unsigned inverse(longint unsigned step);
    return ((longint'(1) << 48) + step / 2) / step;
  endfunction

  // Pattern: 0 random, 1 flat, 2 horizontal ramp, 3 saturated
  function automatic tile_c make_tile(
      string name, int unsigned out_w, int unsigned out_h, longint unsigned h_step,
      longint unsigned v_step, longint unsigned h_phase, longint unsigned v_phase, int pattern = 0);
    tile_c tile = new();
    tile.name = name;
    tile.cmd = '0;
    tile.cmd.tag = '0;
    tile.cmd.h.step = STEP_W'(h_step);
    tile.cmd.v.step = STEP_W'(v_step);
    tile.cmd.h.inv = INV_W'(inverse(h_step));
    tile.cmd.v.inv = INV_W'(inverse(v_step));
    tile.cmd.h_bypass = (h_step == ONE);
    tile.cmd.v_bypass = (v_step == ONE);
    tile.cmd.h_phase = tile.cmd.h_bypass ? '0 : FRAC_W'(h_phase);
    tile.cmd.v_phase = tile.cmd.v_bypass ? '0 : FRAC_W'(v_phase);
    tile.out_w = out_w;
    tile.out_h = out_h;
    tile.in_w = extent(out_w, h_step, tile.cmd.h_phase, tile.cmd.h_bypass);
    tile.in_h = extent(out_h, v_step, tile.cmd.v_phase, tile.cmd.v_bypass);
    tile.cmd.in_w = TILEDIM_W'(tile.in_w);
    tile.cmd.in_h = TILEDIM_W'(tile.in_h);
    tile.cmd.out_w = TILEDIM_W'(out_w);
    tile.cmd.out_h = TILEDIM_W'(out_h);
    tile.in_px = new[tile.in_w * tile.in_h];
    for (int unsigned i = 0; i < tile.in_w * tile.in_h; i++) begin
      case (pattern)
        1: tile.in_px[i] = 32'hC0_80_40_FF;
        2: tile.in_px[i] = {8'(i), 8'(i * 3), 8'(255 - i), 8'(i % tile.in_w)};
        3: tile.in_px[i] = 32'hFFFF_FFFF;
        default: tile.in_px[i] = $urandom;
      endcase
    end
    model_tile(tile);
    return tile;
  endfunction

  tile_c tiles[$];
  bit cmd_at_reset = 1'b0;
  int unsigned in_bp = 0;
  int unsigned out_bp = 0;
  int unsigned in_count;
  int unsigned out_count;
  int unsigned in_first;
  int unsigned in_last;
  int unsigned out_first;
  int unsigned out_last;

  // Drivers change inputs at the falling edge and sample the handshake just after it, so
  // a transfer seen here is the one the design takes at the next rising edge.
  task automatic drive_cmds();
    foreach (tiles[t]) begin
      if (t != 0 || !cmd_at_reset) @(negedge clk);
      cmd_valid = 1'b1;
      cmd = tiles[t].cmd;
      #1;
      while (!cmd_ready) begin
        @(negedge clk);
        #1;
      end
    end
    @(negedge clk);
    cmd_valid = 1'b0;
  endtask

  task automatic drive_pixels();
    foreach (tiles[t]) begin
      tile_c tile = tiles[t];
      for (int unsigned y = 0; y < tile.in_h; y++) begin
        for (int unsigned x = 0; x < tile.in_w; x += 8) begin
          itb_px8_t beat;
          int unsigned n = (tile.in_w - x >= 8) ? 8 : tile.in_w - x;
          beat = '0;
          for (int unsigned lane = 0; lane < n; lane++)
          beat.px[lane] = tile.in_px[y*tile.in_w+x+lane];
          for (int unsigned lane = n; lane < 8; lane++) beat.px[lane] = $urandom;
          beat.n   = 4'(n);
          beat.eol = (x + 8 >= tile.in_w);
          beat.eot = beat.eol && (y == tile.in_h - 1);
          @(negedge clk);
          while (in_bp != 0 && ($urandom % 100) < in_bp) begin
            in_valid = 1'b0;
            @(negedge clk);
          end
          in_valid = 1'b1;
          in_px = beat;
          #1;
          while (!in_ready) begin
            @(negedge clk);
            #1;
          end
          if (in_count == 0) in_first = cycle;
          in_count += n;
          in_last = cycle;
        end
      end
    end
    @(negedge clk);
    in_valid = 1'b0;
  endtask

  task automatic check_pixels();
    foreach (tiles[t]) begin
      tile_c tile = tiles[t];
      int unsigned tile_errors = 0;
      for (int unsigned y = 0; y < tile.out_h; y++) begin
        for (int unsigned x = 0; x < tile.out_w; x += 4) begin
          int unsigned n = (tile.out_w - x >= 4) ? 4 : tile.out_w - x;
          bit eol = (x + 4 >= tile.out_w);
          bit eot = eol && (y == tile.out_h - 1);
          do begin
            @(negedge clk);
            out_ready = (out_bp == 0) || (($urandom % 100) >= out_bp);
            #1;
          end while (!(out_valid && out_ready));
          if (out_count == 0) out_first = cycle;
          out_count += n;
          out_last = cycle;
          if (out_px.n != 3'(n) || out_px.eol != eol || out_px.eot != eot) begin
            if (tile_errors < 5) begin
              $display("ERROR %s (%0d,%0d): n %0d eol %0d eot %0d, expected %0d %0d %0d",
                       tile.name, x, y, out_px.n, out_px.eol, out_px.eot, n, eol, eot);
            end
            tile_errors++;
          end
          for (int unsigned lane = 0; lane < n; lane++) begin
            if (out_px.px[lane] !== tile.exp_px[y*tile.out_w+x+lane]) begin
              if (tile_errors < 5) begin
                $display("ERROR %s pixel (%0d,%0d): %08x, expected %08x", tile.name, x + lane, y,
                         out_px.px[lane], tile.exp_px[y*tile.out_w+x+lane]);
              end
              tile_errors++;
            end
          end
        end
      end
      errors += tile_errors;
    end
  endtask

  // Runs the queued tiles with a watchdog
  task automatic run_set(string label, int unsigned in_pressure, int unsigned out_pressure,
                         bit report = 1'b0);
    int unsigned start = cycle;
    bit finished = 1'b0;
    in_bp = in_pressure;
    out_bp = out_pressure;
    in_count = 0;
    out_count = 0;
    fork
      begin
        fork
          drive_cmds();
          drive_pixels();
          check_pixels();
        join
        finished = 1'b1;
      end
      begin
        while (!finished && cycle - start < TIMEOUT) @(posedge clk);
      end
    join_any
    disable fork;
    if (!finished) begin
      $display("ERROR %s: timeout after %0d cycles, %0d pixels in, %0d out", label, TIMEOUT,
               in_count, out_count);
      errors++;
      $display("TEST FAILED");
      $finish;
    end
    if (report) begin
      real in_rate = real'(in_count) / real'(in_last - in_first + 1);
      real out_rate = real'(out_count) / real'(out_last - out_first + 1);
      $display("PERF scale %-28s in %5.2f px/clk out %5.2f px/clk", label, in_rate, out_rate);
    end
    @(negedge clk);
    out_ready = 1'b0;
    $display("%-34s done, %0d errors so far", label, errors);
    tiles.delete();
  endtask

  // Runs the queued tiles for a while, then resets the design in mid-tile. Reset ends at a
  // falling edge, so a command presented with it meets the first cycle out of reset.
  task automatic run_reset(string label, int unsigned cycles);
    fork
      begin
        fork
          drive_cmds();
          drive_pixels();
          check_pixels();
        join
      end
      begin
        repeat (cycles) @(posedge clk);
      end
    join_any
    disable fork;
    @(negedge clk);
    rst_n = 1'b0;
    cmd_valid = 1'b0;
    in_valid = 1'b0;
    out_ready = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    $display("%-34s reset after %0d cycles", label, cycles);
    tiles.delete();
  endtask

  localparam longint unsigned STEP_3_7 = 64'h3B3_3333;

  initial begin
    cmd_valid = 1'b0;
    in_valid = 1'b0;
    out_ready = 1'b0;
    cmd = '0;
    in_px = '0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Directed steps
    tiles.push_back(make_tile("bypass 37x5", 37, 5, ONE, ONE, 0, 0));
    tiles.push_back(make_tile("down 2 32x32", 32, 32, 2 * ONE, 2 * ONE, 0, 0));
    tiles.push_back(make_tile(
                    "down 3.7 phased 20x9", 20, 9, STEP_3_7, STEP_3_7, 24'h40_0000, 24'hA0_0000));
    tiles.push_back(make_tile("down 16 3x2", 3, 2, 16 * ONE, 16 * ONE, 24'h80_0000, 24'h12_3456));
    tiles.push_back(make_tile("up 2 31x17", 31, 17, ONE / 2, ONE / 2, 24'h20_0000, 24'hF0_0000));
    tiles.push_back(make_tile("up 16 32x32", 32, 32, ONE / 16, ONE / 16, 24'h08_0000, 24'h01_0000));
    tiles.push_back(make_tile(
                    "step 1 area phased", 13, 6, ONE + 1, ONE - 1, 24'h55_5555, 24'hAA_AAAA));
    tiles.push_back(make_tile("saturated 3.7", 9, 4, STEP_3_7, STEP_3_7, 0, 0, 3));
    run_set("directed steps", 0, 0);

    // One pixel wide and one line
    tiles.push_back(make_tile("one column up 16", 16, 5, ONE / 16, ONE, 0, 0));
    tiles.push_back(make_tile("one line up 16", 7, 16, ONE, ONE / 16, 0, 0));
    tiles.push_back(make_tile("one pixel up 16", 16, 16, ONE / 16, ONE / 16, 0, 0));
    tiles.push_back(make_tile("one column down 16", 1, 3, 16 * ONE, ONE, 24'hFF_FFFF, 0));
    tiles.push_back(make_tile("one line down 16", 5, 1, ONE, 16 * ONE, 0, 24'h7F_FFFF));
    tiles.push_back(make_tile("one pixel out", 1, 1, STEP_3_7, 2 * ONE, 24'h33_3333, 24'h11_1111));
    tiles.push_back(make_tile("one pixel bypass", 1, 1, ONE, ONE, 0, 0));
    run_set("narrow tiles", 0, 0);

    // Slice-like tiles up to 512 wide
    tiles.push_back(make_tile("slice 512 down 2", 512, 6, 2 * ONE, 2 * ONE, 24'h80_0000, 0));
    tiles.push_back(make_tile("slice 512 up 2", 512, 5, ONE / 2, ONE / 2, 0, 24'h80_0000));
    tiles.push_back(make_tile("slice 509 bypass", 509, 4, ONE, ONE, 0, 0));
    tiles.push_back(make_tile("slice 300 h 3.7 v 1", 300, 3, STEP_3_7, ONE, 24'h12_0000, 0));
    tiles.push_back(make_tile("slice 64 h 1 v 16", 64, 2, ONE, 16 * ONE, 0, 24'hC0_0000));
    run_set("slices", 0, 0);

    // The same under back-pressure on both sides
    tiles.push_back(make_tile("bp down 3.7", 45, 11, STEP_3_7, STEP_3_7, 24'h40_0000, 24'h40_0000));
    tiles.push_back(make_tile("bp up 16", 24, 24, ONE / 16, ONE / 16, 24'h10_0000, 24'h30_0000));
    tiles.push_back(make_tile("bp bypass", 33, 7, ONE, ONE, 0, 0));
    tiles.push_back(make_tile("bp down 16", 2, 2, 16 * ONE, 16 * ONE, 0, 0));
    tiles.push_back(make_tile("bp mixed", 19, 13, ONE / 2, 2 * ONE, 24'h80_0000, 24'h80_0000));
    run_set("back-pressure", 40, 40);

    // Reset in mid-tile, then a command in the first cycle after it
    tiles.push_back(make_tile("reset victim", 40, 20, STEP_3_7, ONE / 2, 24'h10_0000, 0));
    tiles.push_back(make_tile("reset victim 2", 64, 8, ONE, ONE, 0, 0));
    run_reset("mid-tile reset", 300);
    cmd_at_reset = 1'b1;
    tiles.push_back(make_tile("after reset", 21, 13, 2 * ONE + 5, ONE / 3, 24'h77_7777, 24'h01_0101
                    ));
    tiles.push_back(make_tile("after reset bypass", 17, 3, ONE, ONE, 0, 0));
    run_set("first cycle after reset", 10, 10);
    cmd_at_reset = 1'b0;

    // Random commands back to back
    for (int i = 0; i < RANDOM_TILES; i++) begin
      int unsigned kind_h = $urandom % 6;
      int unsigned kind_v = $urandom % 6;
      longint unsigned h_step;
      longint unsigned v_step;
      int unsigned out_w;
      int unsigned out_h;
      case (kind_h)
        0: h_step = ONE;
        1: h_step = ONE / 16 + ($urandom % (ONE - ONE / 16));
        2: h_step = ONE + ($urandom % ONE);
        3: h_step = 2 * ONE + ($urandom % (14 * ONE));
        4: h_step = (1 + $urandom % 16) * ONE;
        default: h_step = ONE / (1 + $urandom % 16);
      endcase
      case (kind_v)
        0: v_step = ONE;
        1: v_step = ONE / 16 + ($urandom % (ONE - ONE / 16));
        2: v_step = ONE + ($urandom % ONE);
        3: v_step = 2 * ONE + ($urandom % (14 * ONE));
        4: v_step = (1 + $urandom % 16) * ONE;
        default: v_step = ONE / (1 + $urandom % 16);
      endcase
      out_w = 1 + $urandom % ((h_step > 4 * ONE) ? 24 : 64);
      out_h = 1 + $urandom % ((v_step > 4 * ONE) ? 6 : 20);
      tiles.push_back(
          make_tile(
          $sformatf("random %0d", i), out_w, out_h, h_step, v_step, $urandom % ONE, $urandom % ONE
          ));
    end
    run_set("random tiles", 25, 25);

    // Rates without back-pressure
    tiles.push_back(make_tile("rate bypass", 512, 16, ONE, ONE, 0, 0));
    run_set("bypass 512x16", 0, 0, 1'b1);
    tiles.push_back(make_tile("rate down 2", 512, 16, 2 * ONE, 2 * ONE, 0, 0));
    run_set("down 2 512x16", 0, 0, 1'b1);
    for (int i = 0; i < 4; i++)
    tiles.push_back(make_tile("rate tile down 2", 32, 32, 2 * ONE, 2 * ONE, 0, 0));
    run_set("down 2 tiles 32x32", 0, 0, 1'b1);
    tiles.push_back(make_tile("rate down 3.7", 256, 8, STEP_3_7, STEP_3_7, 24'h40_0000, 0));
    run_set("down 3.7 256x8", 0, 0, 1'b1);
    tiles.push_back(make_tile("rate down 16", 64, 2, 16 * ONE, 16 * ONE, 0, 0));
    run_set("down 16 64x2", 0, 0, 1'b1);
    tiles.push_back(make_tile("rate up 2", 512, 16, ONE / 2, ONE / 2, 0, 0));
    run_set("up 2 512x16", 0, 0, 1'b1);
    tiles.push_back(make_tile("rate up 16", 512, 32, ONE / 16, ONE / 16, 0, 0));
    run_set("up 16 512x32", 0, 0, 1'b1);
    tiles.push_back(make_tile("rate h 1.5 v 1", 512, 16, 3 * ONE / 2, ONE, 0, 0));
    run_set("h 1.5 v 1 512x16", 0, 0, 1'b1);

    repeat (20) @(posedge clk);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
