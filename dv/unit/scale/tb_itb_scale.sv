// Unit testbench of the scaler
module tb_itb_scale;
  import itb_pkg::*;

  localparam int unsigned ONE = 1 << FRAC_W;
  localparam int unsigned TIMEOUT = 2000000;
  localparam int unsigned RANDOM_TILES = 60;
  localparam int unsigned QUEUES = 16;
  localparam int unsigned PHASES = 64;
  localparam int unsigned H_TAPS = 8;
  localparam int unsigned V_TAPS = 4;
  // Scaled rows come in tiles of at most TILE_DIM a side, unscaled ones in slices
  localparam int unsigned TILE_MAX_W = TILE_DIM;

  // One tile: command, input pixels and the expected output
  class tile_c;
    string              name;
    itb_sccmd_t         cmd;
    int unsigned        in_w;
    int unsigned        in_h;
    int unsigned        out_w;
    int unsigned        out_h;
    bit          [31:0] in_px  [];
    bit          [11:0] in_qoff[];
    bit          [31:0] exp_px [];
  endclass

  // Quarter offsets of a pixel, -2 to +2 per component, whose quarter values stay in 0..1020
  function automatic bit [11:0] random_qoff(bit [31:0] px);
    bit [11:0] qoff;
    for (int chan = 0; chan < 4; chan++) begin
      int offset = int'($urandom % 5) - 2;
      if (px[chan*8+:8] == 8'd0 && offset < 0) offset = -offset;
      if (px[chan*8+:8] == 8'd255 && offset > 0) offset = -offset;
      qoff[chan*3+:3] = 3'(offset);
    end
    return qoff;
  endfunction

  function automatic int quarter_of(bit [31:0] px, bit [11:0] qoff, int chan);
    return 4 * int'(px[chan*8+:8]) + int'($signed(qoff[chan*3+:3]));
  endfunction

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
  logic       treq_valid;
  logic       treq_ready;
  itb_treq_t  treq;
  logic       tbeat_valid;
  itb_tbeat_t tbeat;
  logic       tinval_valid;
  itb_queue_t tinval_queue;

  itb_scale #(
      .TBL_CLIENT(TBL_CLIENT_SCALE2)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cmd_valid   (cmd_valid),
      .o_cmd_ready   (cmd_ready),
      .i_cmd         (cmd),
      .i_px_valid    (in_valid),
      .o_px_ready    (in_ready),
      .i_px          (in_px),
      .o_px_valid    (out_valid),
      .i_px_ready    (out_ready),
      .o_px          (out_px),
      .o_treq_valid  (treq_valid),
      .i_treq_ready  (treq_ready),
      .o_treq        (treq),
      .i_tbeat_valid (tbeat_valid),
      .i_tbeat       (tbeat),
      .i_tinval_valid(tinval_valid),
      .i_tinval_queue(tinval_queue)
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
    tile.in_qoff = new[tile.in_w * tile.in_h];
    foreach (tile.in_qoff[i]) tile.in_qoff[i] = random_qoff(tile.in_px[i]);
    model_tile(tile);
    return tile;
  endfunction

  // Table store model: halfwords as the table block holds them, bits [15:10] random
  bit          [15:0] tbl_h      [QUEUES] [PHASES][H_TAPS];
  bit          [15:0] tbl_v      [QUEUES] [PHASES][V_TAPS];
  int unsigned        load_no    [QUEUES];
  int unsigned        copies = 0;

  function automatic int tap_value(bit [15:0] half);
    return int'($signed(half[9:0]));
  endfunction

  function automatic bit [15:0] tap_half(int value);
    return {6'($urandom), 10'(value)};
  endfunction

  // Coefficient sets: 0 identity, 1 ringing (windowed sinc), 2 random over the full range
  function automatic void fill_table(int unsigned queue, int unsigned set);
    for (int unsigned ph = 0; ph < PHASES; ph++) begin
      for (int unsigned axis = 0; axis < 2; axis++) begin
        int unsigned taps = (axis == 0) ? H_TAPS : V_TAPS;
        int centre = (axis == 0) ? 3 : 1;
        int value[8];
        int sum = 0;
        for (int unsigned k = 0; k < taps; k++) begin
          real d = real'(int'(k) - centre) - real'(ph) / 64.0;
          real x;
          case (set)
            0: value[k] = (int'(k) == centre) ? 256 : 0;
            1: begin
              x = 3.14159265358979 * d;
              value[k] = (d == 0.0) ? 256 :
                  int'(256.0 * 1.25 * $sin(x) / x * $cos(x / (2.0 * real'(taps) / 2.0 + 1.0)));
            end
            default: value[k] = int'($urandom % 1024) - 512;
          endcase
          sum += value[k];
        end
        if (set == 1) begin
          value[centre] += 256 - sum;
          for (int unsigned k = 0; k < taps; k++) begin
            if (value[k] > 511) value[k] = 511;
            if (value[k] < -512) value[k] = -512;
          end
        end
        for (int unsigned k = 0; k < taps; k++) begin
          if (axis == 0) tbl_h[queue][ph][k] = tap_half(value[k]);
          else tbl_v[queue][ph][k] = tap_half(value[k]);
        end
      end
    end
  endfunction

  // A new load of one queue's tables, announced like the table store does
  task automatic load_table(int unsigned queue, int unsigned set);
    fill_table(queue, set);
    load_no[queue] = (load_no[queue] + 1) % 16;
    @(negedge clk);
    tinval_valid = 1'b1;
    tinval_queue = QUEUE_W'(queue);
    @(negedge clk);
    tinval_valid = 1'b0;
  endtask

  // Serves copy requests with random ready and gaps between beats
  task automatic table_server();
    forever begin
      @(negedge clk);
      tbeat_valid = 1'b0;
      treq_ready  = rst_n && (($urandom % 3) == 0);
      #1;
      if (rst_n && treq_valid && treq_ready) begin
        itb_treq_t   req = treq;
        int unsigned beats = (req.kind == TBL_HCOEF) ? TBL_HCOEF_BEATS : TBL_VCOEF_BEATS;
        copies++;
        @(negedge clk);
        treq_ready = 1'b0;
        for (int unsigned beat = 0; beat < beats && rst_n; beat++) begin
          while (($urandom % 4) == 0 && rst_n) @(negedge clk);
          tbeat_valid = rst_n;
          tbeat.kind  = req.kind;
          tbeat.index = TBL_INDEX_W'(beat);
          tbeat.last  = (beat == beats - 1);
          for (int unsigned half = 0; half < 16; half++) begin
            if (req.kind == TBL_HCOEF) begin
              tbeat.data[half*16+:16] = tbl_h[req.queue][2*beat+half/8][half%8];
            end else begin
              tbeat.data[half*16+:16] = tbl_v[req.queue][4*beat+half/4][half%4];
            end
          end
          @(negedge clk);
          tbeat_valid = 1'b0;
        end
      end
    end
  endtask

  // One area or copy axis in source coordinates, from the Scaling formulas. Sample
  // indexes outside the line are clamped, as the walker replicates edges. Beside the 8-bit
  // result, dst_q holds the area result in quarter values, min(1020, (acc * n + 2**14) >> 15).
  function automatic void scale_axis_abs(input bit [7:0] src[], input longint start,
                                         input int unsigned out_n, input longint unsigned step,
                                         input longint unsigned inv, output bit [7:0] dst[],
                                         output int dst_q[]);
    int e = 0;
    int unsigned d;
    int unsigned g;
    longint unsigned n;
    int last = src.size() - 1;
    dst   = new[out_n];
    dst_q = new[out_n];
    while ((step >> (FRAC_W + e + 1)) != 0) e++;
    while ((step >> (FRAC_W + e)) == 0) e--;
    d = (e > 0) ? e : 0;
    g = (e < -1) ? -e - 1 : 0;
    n = ((inv << d) + (longint'(1) << (13 + g))) >> (14 + g);
    if (n > 4095) n = 4095;
    for (int unsigned j = 0; j < out_n; j++) begin
      longint u = start + longint'(j);
      if (step == ONE) begin
        dst[j]   = src[(u>last)?last : u];
        dst_q[j] = 4 * int'(dst[j]);
      end else begin
        longint unsigned lo_edge = longint'(u) * step;
        longint unsigned hi_edge = lo_edge + step;
        longint unsigned acc = 0;
        longint unsigned value;
        for (longint unsigned k = lo_edge >> FRAC_W; (k << FRAC_W) < hi_edge; k++) begin
          longint unsigned left = (lo_edge > (k << FRAC_W)) ? lo_edge : (k << FRAC_W);
          longint unsigned right = (hi_edge < ((k + 1) << FRAC_W)) ? hi_edge : ((k + 1) << FRAC_W);
          longint unsigned weight = (((right - left) << g) + (1 << 13)) >> 14;
          longint unsigned index = (k > last) ? last : k;
          acc += (longint'(src[index]) * weight) >> (3 + d);
        end
        value    = (acc * n + 65536) >> 17;
        dst[j]   = (value > 255) ? 8'd255 : value[7:0];
        value    = (acc * n + 16384) >> 15;
        dst_q[j] = (value > 1020) ? 1020 : int'(value);
      end
    end
  endfunction

  // One polyphase axis in source coordinates on quarter values. The result is in quarter
  // values when quarter_out is set and in 8-bit components otherwise.
  function automatic void poly_axis_abs(
      input int src[], input longint start, input int unsigned out_n, input longint unsigned step,
      input int coef[PHASES][8], input int taps, input bit quarter_out, output int dst[]);
    int last = src.size() - 1;
    dst = new[out_n];
    for (int unsigned j = 0; j < out_n; j++) begin
      longint u = start + longint'(j);
      longint pos = u * longint'(step) + longint'(step >> 1) - (longint'(1) << 23);
      longint i = pos >>> 24;
      int unsigned ph = int'((pos >>> 18) & 63);
      longint sum = 0;
      longint value;
      for (int k = 0; k < taps; k++) begin
        longint index = i - (taps / 2 - 1) + k;
        if (index < 0) index = 0;
        if (index > last) index = last;
        sum += longint'(coef[ph][k]) * longint'(src[index]);
      end
      if (quarter_out) begin
        value  = (sum + 128) >>> 8;
        dst[j] = (value < 0) ? 0 : (value > 1020) ? 1020 : int'(value);
      end else begin
        value  = (sum + 512) >>> 10;
        dst[j] = (value < 0) ? 0 : (value > 255) ? 255 : int'(value);
      end
    end
  endfunction

  // Tile command fields of one axis as the itb_sccmd_t comment places them: first source
  // index, phase and input count of outputs start .. start + out_n - 1
  function automatic void axis_plan(input longint start, input int unsigned out_n,
                                    input longint unsigned step, input bit poly, input int taps,
                                    output longint first, output longint unsigned phase,
                                    output int unsigned in_n);
    if (step == ONE) begin
      first = start;
      phase = 0;
      in_n  = out_n;
    end else if (poly) begin
      longint pos0 = start * longint'(step) + longint'(step >> 1) - (longint'(1) << 23);
      longint pos1 = (start + out_n - 1) * longint'(step) + longint'(step >> 1) -
          (longint'(1) << 23);
      first = (pos0 >>> 24) - (taps / 2 - 1);
      phase = pos0 & (ONE - 1);
      in_n  = int'((pos1 >>> 24) - (taps / 2 - 1) + taps - first);
    end else begin
      longint unsigned a0 = longint'(start) * step;
      first = a0 >> FRAC_W;
      phase = a0 & (ONE - 1);
      in_n  = extent(out_n, step, phase, 1'b0);
    end
  endfunction

  // A tile of a src_w x src_h source image at output (x0, y0), either axis area or
  // polyphase, with the queue's current tables
  function automatic tile_c make_tile_abs(
      string name, int unsigned src_w, int unsigned src_h, int unsigned x0, int unsigned y0,
      int unsigned out_w, int unsigned out_h, longint unsigned h_step, longint unsigned v_step,
      bit h_poly, bit v_poly, int unsigned queue, bit saturated = 1'b0);
    tile_c tile = new();
    bit [31:0] src[];
    bit [11:0] src_qoff[];
    bit [7:0] line[];
    bit [7:0] scaled[];
    bit [31:0] mid[];
    int line_q[];
    int scaled_q[];
    int mid_q[];
    bit v_quarter = v_poly && (v_step != ONE);
    int h_coef[PHASES][8];
    int v_coef[PHASES][8];
    longint h_first;
    longint v_first;
    longint unsigned h_phase;
    longint unsigned v_phase;
    tile.name = name;
    src = new[src_w * src_h];
    foreach (src[i]) src[i] = saturated ? 32'hFFFF_FFFF : $urandom;
    src_qoff = new[src_w * src_h];
    foreach (src_qoff[i]) src_qoff[i] = random_qoff(src[i]);
    for (int ph = 0; ph < PHASES; ph++) begin
      for (int k = 0; k < 8; k++) begin
        h_coef[ph][k] = tap_value(tbl_h[queue][ph][k]);
        v_coef[ph][k] = (k < V_TAPS) ? tap_value(tbl_v[queue][ph][k]) : 0;
      end
    end
    axis_plan(x0, out_w, h_step, h_poly, H_TAPS, h_first, h_phase, tile.in_w);
    axis_plan(y0, out_h, v_step, v_poly, V_TAPS, v_first, v_phase, tile.in_h);
    tile.cmd = '0;
    tile.cmd.tag.queue = QUEUE_W'(queue);
    tile.cmd.load_no = LOADNO_W'(load_no[queue]);
    tile.cmd.h.step = STEP_W'(h_step);
    tile.cmd.v.step = STEP_W'(v_step);
    tile.cmd.h.inv = INV_W'(inverse(h_step));
    tile.cmd.v.inv = INV_W'(inverse(v_step));
    tile.cmd.h.poly = h_poly;
    tile.cmd.v.poly = v_poly;
    tile.cmd.h_bypass = (h_step == ONE);
    tile.cmd.v_bypass = (v_step == ONE);
    tile.cmd.h_phase = FRAC_W'(h_phase);
    tile.cmd.v_phase = FRAC_W'(v_phase);
    tile.out_w = out_w;
    tile.out_h = out_h;
    tile.cmd.in_w = TILEDIM_W'(tile.in_w);
    tile.cmd.in_h = TILEDIM_W'(tile.in_h);
    tile.cmd.out_w = TILEDIM_W'(out_w);
    tile.cmd.out_h = TILEDIM_W'(out_h);
    tile.in_px = new[tile.in_w * tile.in_h];
    tile.in_qoff = new[tile.in_w * tile.in_h];
    for (int unsigned y = 0; y < tile.in_h; y++) begin
      for (int unsigned x = 0; x < tile.in_w; x++) begin
        longint sx = h_first + x;
        longint sy = v_first + y;
        sx = (sx < 0) ? 0 : (sx >= src_w) ? src_w - 1 : sx;
        sy = (sy < 0) ? 0 : (sy >= src_h) ? src_h - 1 : sy;
        tile.in_px[y*tile.in_w+x] = src[sy*src_w+sx];
        tile.in_qoff[y*tile.in_w+x] = src_qoff[sy*src_w+sx];
      end
    end
    tile.exp_px = new[out_w * out_h];
    mid = new[out_w * src_h];
    mid_q = new[out_w * src_h];
    // Between the passes: when the vertical pass is polyphase, the horizontal polyphase or
    // area result in quarter values or the source quarter values of a copy, and otherwise
    // four times an 8-bit result
    for (int chan = 0; chan < 4; chan++) begin
      for (int unsigned y = 0; y < src_h; y++) begin
        line   = new[src_w];
        line_q = new[src_w];
        for (int unsigned x = 0; x < src_w; x++) begin
          line[x]   = src[y*src_w+x][chan*8+:8];
          line_q[x] = quarter_of(src[y*src_w+x], src_qoff[y*src_w+x], chan);
        end
        if (h_poly && h_step != ONE) begin
          poly_axis_abs(line_q, x0, out_w, h_step, h_coef, H_TAPS, v_quarter, scaled_q);
          for (int unsigned x = 0; x < out_w; x++) begin
            mid_q[y*out_w+x] = v_quarter ? scaled_q[x] : 4 * scaled_q[x];
            mid[y*out_w+x][chan*8+:8] = v_quarter ? 8'd0 : 8'(scaled_q[x]);
          end
        end else begin
          scale_axis_abs(line, x0, out_w, h_step, inverse(h_step), scaled, scaled_q);
          for (int unsigned x = 0; x < out_w; x++) begin
            longint u = longint'(x0) + longint'(x);
            mid[y*out_w+x][chan*8+:8] = scaled[x];
            mid_q[y*out_w+x] = (h_step == ONE) ? line_q[(u>src_w-1)?src_w-1 : u] :
                v_quarter ? scaled_q[x] : 4 * scaled[x];
          end
        end
      end
      for (int unsigned x = 0; x < out_w; x++) begin
        line   = new[src_h];
        line_q = new[src_h];
        for (int unsigned y = 0; y < src_h; y++) begin
          line[y]   = mid[y*out_w+x][chan*8+:8];
          line_q[y] = mid_q[y*out_w+x];
        end
        if (v_quarter) begin
          poly_axis_abs(line_q, y0, out_h, v_step, v_coef, V_TAPS, 1'b0, scaled_q);
          for (int unsigned y = 0; y < out_h; y++)
          tile.exp_px[y*out_w+x][chan*8+:8] = 8'(scaled_q[y]);
        end else begin
          scale_axis_abs(line, y0, out_h, v_step, inverse(v_step), scaled, scaled_q);
          for (int unsigned y = 0; y < out_h; y++) tile.exp_px[y*out_w+x][chan*8+:8] = scaled[y];
        end
      end
    end
    return tile;
  endfunction

  // The table store runs apart from the test sequence, whose tasks end their own forks.
  initial table_server();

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
          for (int unsigned lane = 0; lane < n; lane++) begin
            beat.px[lane]   = tile.in_px[y*tile.in_w+x+lane];
            beat.qoff[lane] = tile.in_qoff[y*tile.in_w+x+lane];
          end
          for (int unsigned lane = n; lane < 8; lane++) begin
            beat.px[lane]   = $urandom;
            beat.qoff[lane] = $urandom;
          end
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
      $display("ERROR %s: timeout after %0d cycles, %0d pixels in, %0d out, %0d table copies",
               label, TIMEOUT, in_count, out_count, copies);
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
    treq_ready = 1'b0;
    tbeat_valid = 1'b0;
    tbeat = '0;
    tinval_valid = 1'b0;
    tinval_queue = '0;
    for (int unsigned queue = 0; queue < QUEUES; queue++) begin
      fill_table(queue, 2);
      load_no[queue] = queue;
    end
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

    // Unscaled slices up to 512 wide beside the widest scaled tiles
    tiles.push_back(make_tile("slice 512 bypass", SLICE_MAX_W, 8, ONE, ONE, 0, 0));
    tiles.push_back(make_tile("tile 32 down 2", TILE_MAX_W, 6, 2 * ONE, 2 * ONE, 24'h80_0000, 0));
    tiles.push_back(make_tile("slice 509 bypass", 509, 4, ONE, ONE, 0, 0));
    tiles.push_back(make_tile("tile 32 up 2", TILE_MAX_W, 5, ONE / 2, ONE / 2, 0, 24'h80_0000));
    tiles.push_back(make_tile("tile 32 h 3.7 v 1", TILE_MAX_W, 3, STEP_3_7, ONE, 24'h12_0000, 0));
    tiles.push_back(make_tile("tile 32 h 1 v 16", TILE_MAX_W, 2, ONE, 16 * ONE, 0, 24'hC0_0000));
    tiles.push_back(make_tile("slice 129 bypass", 129, 8, ONE, ONE, 0, 0));
    run_set("slices and widest tiles", 0, 0);

    // The same under back-pressure on both sides
    tiles.push_back(make_tile(
                    "bp down 3.7", TILE_MAX_W, 11, STEP_3_7, STEP_3_7, 24'h40_0000, 24'h40_0000));
    tiles.push_back(make_tile("bp up 16", 24, 24, ONE / 16, ONE / 16, 24'h10_0000, 24'h30_0000));
    tiles.push_back(make_tile("bp bypass", 33, 7, ONE, ONE, 0, 0));
    tiles.push_back(make_tile("bp down 16", 2, 2, 16 * ONE, 16 * ONE, 0, 0));
    tiles.push_back(make_tile("bp mixed", 19, 13, ONE / 2, 2 * ONE, 24'h80_0000, 24'h80_0000));
    run_set("back-pressure", 40, 40);

    // Reset in mid-tile, then a command in the first cycle after it
    tiles.push_back(make_tile("reset victim", TILE_MAX_W, 20, STEP_3_7, ONE / 2, 24'h10_0000, 0));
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
      out_w = 1 + $urandom % ((h_step > 4 * ONE) ? 24 : TILE_MAX_W);
      out_h = 1 + $urandom % ((v_step > 4 * ONE) ? 6 : 20);
      tiles.push_back(
          make_tile(
          $sformatf("random %0d", i), out_w, out_h, h_step, v_step, $urandom % ONE, $urandom % ONE
          ));
    end
    run_set("random tiles", 25, 25);

    // Polyphase with identity taps: steps 1/2, 1.5, 2 and 1 + 1/64, which visits every phase
    load_table(3, 0);
    tiles.push_back(make_tile_abs("poly id h 1/2", 40, 8, 0, 0, 32, 8, ONE / 2, ONE, 1, 0, 3));
    tiles.push_back(make_tile_abs("poly id h 1.5", 60, 6, 3, 0, 32, 6, 3 * ONE / 2, ONE, 1, 0, 3));
    tiles.push_back(make_tile_abs("poly id h 2", 80, 5, 0, 0, 32, 5, 2 * ONE, ONE, 1, 0, 3));
    tiles.push_back(make_tile_abs("poly id v 1/2", 9, 30, 0, 0, 9, 32, ONE, ONE / 2, 0, 1, 3));
    tiles.push_back(make_tile_abs("poly id v 2", 6, 70, 0, 0, 6, 32, ONE, 2 * ONE, 0, 1, 3));
    for (int i = 0; i < 2; i++)
    tiles.push_back(
        make_tile_abs(
        "poly id hv phases", 90, 90, 32 * i, 32 * i, 32, 32, ONE + ONE / 64, ONE + ONE / 64, 1, 1, 3
        ));
    run_set("polyphase identity", 0, 0);

    // Ringing taps that overshoot and clamp, on both axes and mixed with area
    load_table(5, 1);
    tiles.push_back(make_tile_abs(
                    "poly ring hv 1/2", 20, 20, 0, 0, 32, 32, ONE / 2, ONE / 2, 1, 1, 5));
    tiles.push_back(make_tile_abs(
                    "poly ring hv 1.5", 60, 60, 7, 5, 32, 32, 3 * ONE / 2, 3 * ONE / 2, 1, 1, 5));
    tiles.push_back(make_tile_abs("poly ring hv 2", 70, 70, 0, 0, 32, 32, 2 * ONE, 2 * ONE, 1, 1, 5
                    ));
    tiles.push_back(make_tile_abs(
                    "poly ring h area v", 50, 50, 1, 2, 29, 13, ONE - ONE / 64, 3 * ONE, 1, 0, 5));
    tiles.push_back(make_tile_abs(
                    "area h poly v", 50, 50, 2, 1, 13, 29, 3 * ONE + 5, ONE / 2 + ONE / 64, 0, 1, 5
                    ));
    tiles.push_back(make_tile_abs("poly step 1 copies", 20, 20, 0, 0, 17, 9, ONE, ONE, 1, 1, 5));
    run_set("polyphase ringing", 0, 0);

    // Area rows in quarter values into a vertical polyphase pass, through identity taps
    // that show the quarters and ringing taps that amplify them
    tiles.push_back(make_tile_abs(
                    "area h 2 id v 1/2", 64, 20, 0, 0, 32, 32, 2 * ONE, ONE / 2, 0, 1, 3));
    tiles.push_back(make_tile_abs(
                    "area h 2 ring v 1/2", 64, 20, 0, 3, 32, 32, 2 * ONE, ONE / 2, 0, 1, 5));
    tiles.push_back(make_tile_abs(
                    "area h 3.7 ring v 1.5", 200, 60, 5, 7, 32, 32, STEP_3_7, 3 * ONE / 2, 0, 1, 5
                    ));
    tiles.push_back(make_tile_abs(
                    "area h 16 id v 2", 600, 70, 0, 0, 32, 32, 16 * ONE, 2 * ONE, 0, 1, 3));
    tiles.push_back(make_tile_abs(
                    "area h 1/3 ring v 3/4", 20, 40, 1, 0, 32, 32, ONE / 3, 3 * ONE / 4, 0, 1, 5));
    tiles.push_back(make_tile_abs(
                    "area h 1/16 id v 2", 4, 70, 0, 0, 32, 32, ONE / 16, 2 * ONE, 0, 1, 3));
    tiles.push_back(make_tile_abs(
                    "area h 2 v 1 quarter off", 64, 20, 0, 0, 32, 20, 2 * ONE, ONE, 0, 1, 5));
    tiles.push_back(
        make_tile_abs(
        "saturated area h 2 id v 1/2", 64, 20, 0, 0, 32, 32, 2 * ONE, ONE / 2, 0, 1, 3, 1'b1));
    tiles.push_back(
        make_tile_abs(
        "saturated area h 3.7 ring v 1/2", 120, 20, 0, 0, 32, 32, STEP_3_7, ONE / 2, 0, 1, 5, 1'b1
        ));
    run_set("area into polyphase", 0, 0);
    for (int i = 0; i < 4; i++)
    tiles.push_back(make_tile_abs(
                    "area h 2 bp", 64, 20, i, i, 1 + 8 * i, 32 - 5 * i, 2 * ONE, ONE / 2, 0, 1, 5));
    run_set("area into polyphase back-pressure", 40, 40);

    // Tile edges: replicated left, right, top and bottom taps
    tiles.push_back(make_tile_abs(
                    "poly right edge", 40, 40, 24, 30, 16, 10, ONE / 2 + 7, ONE / 2 + 7, 1, 1, 5));
    tiles.push_back(make_tile_abs(
                    "poly bottom right", 33, 21, 30, 35, 32, 20, 3 * ONE / 4, 5 * ONE / 8, 1, 1, 5
                    ));
    tiles.push_back(make_tile_abs("poly one pixel", 1, 1, 0, 0, 1, 1, ONE / 2, 2 * ONE, 1, 1, 5));
    tiles.push_back(make_tile_abs(
                    "poly one column", 1, 40, 0, 3, 1, 32, 2 * ONE, 2 * ONE - 1, 1, 1, 5));
    tiles.push_back(make_tile_abs(
                    "poly tile 32", 20, 12, 0, 0, TILE_MAX_W, 6, ONE / 2 + 99, 2 * ONE - 99, 1, 1, 5
                    ));
    tiles.push_back(
        make_tile_abs(
        "poly tile 32 at 1001", 2000, 12, 1001, 3, TILE_MAX_W, 4, 3 * ONE / 2, ONE / 3, 1, 1, 5));
    run_set("polyphase edges", 0, 0);

    // Random taps on several queues interleaved, so banks switch and copies overlap tiles
    load_table(7, 2);
    for (int i = 0; i < 24; i++) begin
      int unsigned queue = (i % 3 == 0) ? 3 : (i % 3 == 1) ? 5 : 7;
      longint unsigned h_step = ONE / 2 + ($urandom % (3 * ONE / 2 + 1));
      longint unsigned v_step = ONE / 2 + ($urandom % (3 * ONE / 2 + 1));
      bit h_poly = ($urandom % 4) != 0;
      bit v_poly = ($urandom % 4) != 0;
      if ($urandom % 8 == 0) h_step = ONE;
      tiles.push_back(make_tile_abs(
                      $sformatf(
                          "poly random %0d", i
                      ),
                      80,
                      80,
                      $urandom % 20,
                      $urandom % 20,
                      1 + $urandom % TILE_MAX_W,
                      1 + $urandom % 24,
                      h_step,
                      v_step,
                      h_poly,
                      v_poly,
                      queue
                      ));
    end
    run_set("polyphase random queues", 0, 0);

    // A new load of a queue invalidates its banks
    load_table(3, 1);
    load_table(5, 2);
    for (int i = 0; i < 6; i++) begin
      tiles.push_back(make_tile_abs(
                      $sformatf(
                          "reloaded %0d", i
                      ),
                      40,
                      40,
                      0,
                      0,
                      24,
                      16,
                      3 * ONE / 4,
                      5 * ONE / 4,
                      1,
                      1,
                      (i % 2 == 0) ? 3 : 5
                      ));
    end
    run_set("polyphase after reload", 0, 0);

    // Seventeen loads of one queue, so its load number wraps, while another queue's
    // banks stay resident and are never copied again
    tiles.push_back(make_tile_abs("resident before", 40, 40, 0, 0, 16, 8, ONE / 2, ONE / 2, 1, 1, 5
                    ));
    run_set("resident queue", 0, 0);
    begin
      int unsigned copies_before;
      copies_before = copies;
      for (int i = 0; i < 17; i++) begin
        load_table(3, (i % 2 == 0) ? 2 : 1);
        tiles.push_back(
            make_tile_abs(
            $sformatf("wrap load %0d", i), 30, 30, 0, 0, 12, 6, 3 * ONE / 4, 3 * ONE / 2, 1, 1, 3));
        tiles.push_back(make_tile_abs(
                        $sformatf("resident %0d", i), 30, 30, 0, 0, 12, 6, ONE / 2, ONE / 2, 1, 1, 5
                        ));
        run_set($sformatf("load number wrap %0d", i), 0, 0);
      end
      if (copies - copies_before != 2 * 17) begin
        $display("ERROR %0d table copies over 17 loads, expected 34", copies - copies_before);
        errors++;
      end
    end

    // Back-pressure on both sides
    for (int i = 0; i < 8; i++) begin
      tiles.push_back(make_tile_abs(
                      $sformatf(
                          "poly bp %0d", i
                      ),
                      60,
                      60,
                      $urandom % 8,
                      $urandom % 8,
                      1 + $urandom % TILE_MAX_W,
                      1 + $urandom % 20,
                      ONE / 2 + ($urandom % (3 * ONE / 2)),
                      ONE / 2 + ($urandom % (3 * ONE / 2)),
                      1,
                      i % 3 != 0,
                      (i % 2 == 0) ? 3 : 7
                      ));
    end
    run_set("polyphase back-pressure", 40, 40);

    // Reset during polyphase tiles and copies, then the tables of a fresh load
    load_table(9, 1);
    tiles.push_back(make_tile_abs(
                    "poly reset victim", 60, 60, 0, 0, 32, 30, ONE / 2, ONE / 2, 1, 1, 9));
    run_reset("polyphase mid-tile reset", 200);
    tiles.push_back(make_tile_abs(
                    "poly after reset", 60, 60, 0, 0, 32, 20, 3 * ONE / 2, 3 * ONE / 4, 1, 1, 9));
    run_set("polyphase after reset", 10, 10);

    // Rates without back-pressure, on tiles of the shape the walker gives each step and on
    // unscaled slices
    for (int i = 0; i < 4; i++)
    tiles.push_back(make_tile_abs("rate poly h 1/2", 40, 40, 0, 0, 32, 32, ONE / 2, ONE, 1, 0, 9));
    run_set("poly h 1/2 tiles 32x32", 0, 0, 1'b1);
    for (int i = 0; i < 8; i++)
    tiles.push_back(make_tile_abs("rate poly 2", 60, 60, 0, 0, 16, 16, 2 * ONE, 2 * ONE, 1, 1, 9));
    run_set("poly 2 tiles 16x16", 0, 0, 1'b1);
    for (int i = 0; i < 4; i++)
    tiles.push_back(make_tile_abs("rate poly 1/2", 40, 40, 0, 0, 32, 32, ONE / 2, ONE / 2, 1, 1, 9
                    ));
    run_set("poly 1/2 tiles 32x32", 0, 0, 1'b1);
    for (int i = 0; i < 4; i++)
    tiles.push_back(make_tile_abs(
                    "rate poly tile", 40, 40, 0, 0, 32, 32, 3 * ONE / 4, 3 * ONE / 4, 1, 1, 9));
    run_set("poly 3/4 tiles 32x32", 0, 0, 1'b1);

    for (int i = 0; i < 2; i++) tiles.push_back(make_tile("rate bypass", 512, 8, ONE, ONE, 0, 0));
    run_set("bypass slices 512x8", 0, 0, 1'b1);
    for (int i = 0; i < 4; i++)
    tiles.push_back(make_tile("rate tile down 2", 32, 32, 2 * ONE, 2 * ONE, 0, 0));
    run_set("down 2 tiles 32x32", 0, 0, 1'b1);
    for (int i = 0; i < 8; i++)
    tiles.push_back(make_tile("rate tile down 2", 16, 16, 2 * ONE, 2 * ONE, 0, 0));
    run_set("down 2 tiles 16x16", 0, 0, 1'b1);
    for (int i = 0; i < 16; i++)
    tiles.push_back(make_tile("rate down 3.7", 8, 8, STEP_3_7, STEP_3_7, 24'h40_0000, 0));
    run_set("down 3.7 tiles 8x8", 0, 0, 1'b1);
    for (int i = 0; i < 64; i++)
    tiles.push_back(make_tile("rate down 16", 2, 2, 16 * ONE, 16 * ONE, 0, 0));
    run_set("down 16 tiles 2x2", 0, 0, 1'b1);
    for (int i = 0; i < 4; i++)
    tiles.push_back(make_tile("rate up 2", 32, 32, ONE / 2, ONE / 2, 0, 0));
    run_set("up 2 tiles 32x32", 0, 0, 1'b1);
    for (int i = 0; i < 4; i++)
    tiles.push_back(make_tile("rate up 16", 32, 32, ONE / 16, ONE / 16, 0, 0));
    run_set("up 16 tiles 32x32", 0, 0, 1'b1);
    for (int i = 0; i < 8; i++)
    tiles.push_back(make_tile("rate h 1.5 v 1", 16, 32, 3 * ONE / 2, ONE, 0, 0));
    run_set("h 1.5 v 1 tiles 16x32", 0, 0, 1'b1);

    repeat (20) @(posedge clk);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
