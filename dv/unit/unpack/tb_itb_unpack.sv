// Unit testbench of the source pipe unpack: format decode, mono expansion, CLUT and CSC
// tables, chroma of YUV422, edge replication, backpressure and reset in mid-traffic
module tb_itb_unpack;
  import itb_pkg::*;

  localparam int unsigned TIMEOUT = 3000000;
  localparam int unsigned PHASES = 12;
  localparam int unsigned TILES_PER_PHASE = 60;

  typedef struct packed {
    itb_argb_t [7:0] px;
    itb_qoff_t [7:0] qoff;
    logic [3:0]      n;
    logic            eol;
    logic            eot;
    logic [4:0]      fmt;
    logic            solid;
    logic [4:0]      offset;
    logic [2:0]      bitoff;
    logic [10:0]     row_px;
    logic [7:0]      swizzle;
    logic [3:0]      csc;
    logic            odd;
  } group_t;

  logic             clk;
  logic             rst_n;
  logic             row_valid;
  logic             row_ready;
  itb_uprow_t       row;
  logic       [1:0] beat_valid;
  logic       [1:0] beat_ready;
  itb_rbeat_t [1:0] beat;
  logic             treq_valid;
  logic             treq_ready;
  itb_treq_t        treq;
  logic             tbeat_valid;
  itb_tbeat_t       tbeat;
  logic             tinval_valid;
  itb_queue_t       tinval_queue;
  logic             px_valid;
  logic             px_ready;
  itb_px8_t         px;
  logic             tile_done;

  itb_unpack u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_row_valid   (row_valid),
      .o_row_ready   (row_ready),
      .i_row         (row),
      .i_beat_valid  (beat_valid),
      .o_beat_ready  (beat_ready),
      .i_beat        (beat),
      .o_treq_valid  (treq_valid),
      .i_treq_ready  (treq_ready),
      .o_treq        (treq),
      .i_tbeat_valid (tbeat_valid),
      .i_tbeat       (tbeat),
      .i_tinval_valid(tinval_valid),
      .i_tinval_queue(tinval_queue),
      .o_px_valid    (px_valid),
      .i_px_ready    (px_ready),
      .o_px          (px),
      .o_tile_done   (tile_done)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Traffic queues
  itb_uprow_t row_q[$];
  logic [255:0] beat_q[$];
  logic [255:0] beat1_q[$];
  group_t exp_q[$];

  int unsigned errors = 0;
  int unsigned cycle = 0;
  int unsigned groups_out = 0;
  int unsigned tiles_sent = 0;
  int unsigned tiles_done = 0;
  int unsigned copies = 0;
  int unsigned clut_copies[16];
  int unsigned row_gap_pct = 0;
  int unsigned beat_gap_pct = 0;
  int unsigned beat1_gap_pct = 0;
  int unsigned out_gap_pct = 0;
  int unsigned fmt_rows[15];
  int unsigned loop_rows = 0;
  int unsigned wide_rows = 0;
  int unsigned split_rows = 0;

  // Table store of the testbench, one image per queue
  logic [31:0] clut_img[16][256];
  logic [15:0] csc_img[16][15];
  logic [LOADNO_W-1:0] load_no[16];

  // CSC presets, YUV to RGB, as given in the specification
  int preset_m[7][9] = '{
      '{0, 0, 0, 0, 0, 0, 0, 0, 0},
      '{8192, 0, 11485, 8192, -2819, -5850, 8192, 14516, 0},
      '{9539, 0, 13075, 9539, -3209, -6660, 9539, 16525, 0},
      '{8192, 0, 12901, 8192, -1535, -3835, 8192, 15201, 0},
      '{9539, 0, 14686, 9539, -1747, -4366, 9539, 17305, 0},
      '{8192, 0, 12080, 8192, -1348, -4681, 8192, 15412, 0},
      '{9539, 0, 13752, 9539, -1535, -5328, 9539, 17545, 0}
  };

  // Reference model of the decoding rules
  function automatic int clamp255(longint value);
    return (value < 0) ? 0 : (value > 255) ? 255 : int'(value);
  endfunction

  function automatic int div255(int value);
    return ((value << 8) + value + 256) >> 16;
  endfunction

  function automatic int stream_bits(ref byte unsigned bytes[], input int first_bit,
                                     input int count);
    int value;
    value = 0;
    for (int bit_index = first_bit; bit_index < first_bit + count; bit_index++) begin
      value = (value << 1) | ((bytes[bit_index/8] >> (7 - bit_index % 8)) & 1);
    end
    return value;
  endfunction

  function automatic int widen(int value, int width);
    int wide;
    wide = 0;
    // Bit replication from the top
    for (int bit_index = 7; bit_index >= 0; bit_index--) begin
      wide |= ((value >> (width - 1 - ((7 - bit_index) % width))) & 1) << bit_index;
    end
    return wide;
  endfunction

  function automatic int argb(int a, int r, int g, int b);
    return (a << 24) | (r << 16) | (g << 8) | b;
  endfunction

  // A pixel whose quarter values are four times its components
  function automatic itb_qlane_t plain(int px);
    return '{qoff: '0, px: itb_argb_t'(px)};
  endfunction

  // U and V in eighths, as upsampled. The quarter value of a converted component is
  // clamp(((S + 8192) >> 14) + 4 * Q, 0, 1020), and the unpack gives it as an offset from
  // four times the 8-bit result.
  function automatic itb_qlane_t yuv_to_argb(int a, int y, int u, int v, int csc, int queue);
    longint m[9];
    longint p[3];
    longint q[3];
    int in[3];
    int out[3];
    int quarter[3];
    itb_qlane_t result;
    in = '{8 * y, u, v};
    if (csc == 0 || csc > 7) begin
      m = '{0, 0, 8192, 8192, 0, 0, 0, 8192, 0};
      p = '{0, 0, 0};
      q = '{0, 0, 0};
    end else if (csc == 7) begin
      for (int k = 0; k < 9; k++) m[k] = longint'($signed(csc_img[queue][k]));
      for (int k = 0; k < 3; k++) p[k] = longint'($signed(csc_img[queue][9+k]));
      for (int k = 0; k < 3; k++) q[k] = longint'($signed(csc_img[queue][12+k]));
    end else begin
      for (int k = 0; k < 9; k++) m[k] = preset_m[csc][k];
      p = '{(csc % 2 == 0) ? 16 : 0, 128, 128};
      q = '{0, 0, 0};
    end
    for (int comp = 0; comp < 3; comp++) begin
      longint sum = 0;
      longint value;
      for (int k = 0; k < 3; k++) sum += m[3*comp+k] * (in[k] - 8 * p[k]);
      out[comp] = clamp255(((sum + 32768) >>> 16) + q[comp]);
      value = ((sum + 8192) >>> 14) + 4 * q[comp];
      quarter[comp] = (value < 0) ? 0 : (value > 1020) ? 1020 : int'(value);
    end
    result.px   = itb_argb_t'(argb(a, out[0], out[1], out[2]));
    result.qoff = '0;
    for (int comp = 0; comp < 3; comp++) result.qoff[2-comp] = 3'(quarter[comp] - 4 * out[comp]);
    return result;
  endfunction

  function automatic itb_qlane_t decode(ref byte unsigned bytes[], input itb_uprow_t r,
                                        input int index);
    int start;
    int offset;
    int odd;
    int fetched;
    int a, red, green, blue, value, weight, bits;
    int sw[4];
    offset = r.offset;
    odd = r.odd;
    fetched = r.px;
    start = 8 * offset + int'(r.bitoff);
    sw = '{(r.swizzle >> 6) & 3, (r.swizzle >> 4) & 3, (r.swizzle >> 2) & 3, r.swizzle & 3};
    case (r.fmt)
      FMT_ARGB8888, FMT_YUV444: begin
        a = bytes[offset+4*index+sw[0]];
        red = bytes[offset+4*index+sw[1]];
        green = bytes[offset+4*index+sw[2]];
        blue = bytes[offset+4*index+sw[3]];
        if (r.fmt == FMT_YUV444)
          return yuv_to_argb(a, red, 8 * green, 8 * blue, r.csc, r.tag.queue);
        return plain(argb(a, red, green, blue));
      end
      FMT_RGB888: begin
        return plain(
            argb(255, bytes[offset+3*index+2], bytes[offset+3*index+1], bytes[offset+3*index]));
      end
      FMT_RGB565, FMT_ARGB1555, FMT_ARGB4444: begin
        value = {bytes[offset+2*index+1], bytes[offset+2*index]};
        if (r.fmt == FMT_RGB565) begin
          return plain(
              argb(255, widen(value >> 11, 5), widen((value >> 5) & 63, 6), widen(value & 31, 5)));
        end
        if (r.fmt == FMT_ARGB1555) begin
          return plain(
              argb(
                  (value >> 15) ? 255 : 0,
                  widen(
                      (value >> 10) & 31, 5
                  ),
                  widen(
                      (value >> 5) & 31, 5
                  ),
                  widen(
                      value & 31, 5))
          );
        end
        return plain(
            argb(
                widen(
                    value >> 12, 4
                ),
                widen(
                    (value >> 8) & 15, 4
                ),
                widen(
                    (value >> 4) & 15, 4
                ),
                widen(
                    value & 15, 4))
        );
      end
      FMT_A8: return plain(argb(bytes[offset+index], 0, 0, 0));
      FMT_A1: return plain(argb(stream_bits(bytes, start + index, 1) ? 255 : 0, 0, 0, 0));
      FMT_CLUT8: return plain(clut_img[r.tag.queue][bytes[offset+index]]);
      FMT_MONO1, FMT_MONO2, FMT_MONO4, FMT_MONO8: begin
        bits = (r.fmt == FMT_MONO1) ? 1 : (r.fmt == FMT_MONO2) ? 2 : (r.fmt == FMT_MONO4) ? 4 : 8;
        value = stream_bits(bytes, start + index * bits, bits);
        weight = value * 255 / ((1 << bits) - 1);
        a = div255(((r.fg >> 24) & 255) * weight + ((r.bg >> 24) & 255) * (255 - weight));
        red = div255(((r.fg >> 16) & 255) * weight + ((r.bg >> 16) & 255) * (255 - weight));
        green = div255(((r.fg >> 8) & 255) * weight + ((r.bg >> 8) & 255) * (255 - weight));
        blue = div255((r.fg & 255) * weight + (r.bg & 255) * (255 - weight));
        return plain(argb(a, red, green, blue));
      end
      FMT_YUV422: begin
        int x, pairs, base, y, u, v, neighbour;
        x = odd + index;
        pairs = r.c_pairs;
        base = offset + 4 * (x / 2);
        y = bytes[base+((x%2==1)?sw[2] : sw[0])];
        u = 8 * int'(bytes[base+sw[1]]);
        v = 8 * int'(bytes[base+sw[3]]);
        if (x % 2 == 1) begin
          neighbour = (x + 1) / 2;
          if (neighbour > pairs - 1) neighbour = pairs - 1;
          base = offset + 4 * neighbour;
          u = (u + 8 * int'(bytes[base+sw[1]])) >> 1;
          v = (v + 8 * int'(bytes[base+sw[3]])) >> 1;
        end
        return yuv_to_argb(255, y, u, v, r.csc, r.tag.queue);
      end
      default: return '0;
    endcase
  endfunction

  // Row geometry: bytes the row spans from its first beat
  function automatic int row_span(itb_uprow_t r);
    int bits;
    int offset;
    int fetched;
    offset  = r.offset;
    fetched = r.px;
    case (r.fmt)
      FMT_ARGB8888, FMT_YUV444: bits = 32;
      FMT_RGB888: bits = 24;
      FMT_RGB565, FMT_ARGB1555, FMT_ARGB4444: bits = 16;
      FMT_A1, FMT_MONO1: bits = 1;
      FMT_MONO2: bits = 2;
      FMT_MONO4: bits = 4;
      default: bits = 8;
    endcase
    if (r.fmt == FMT_YUV422) return offset + 4 * int'(r.c_pairs);
    return offset + (int'(r.bitoff) + fetched * bits + 7) / 8;
  endfunction

  // Tile generation
  function automatic logic [7:0] random_swizzle();
    int order[4];
    order = '{0, 1, 2, 3};
    order.shuffle();
    return 8'((order[0] << 6) | (order[1] << 4) | (order[2] << 2) | order[3]);
  endfunction

  // Expected groups of one output row
  task automatic push_groups(ref itb_qlane_t values[$], input logic eot, input itb_uprow_t r);
    group_t group;
    int out_px;
    out_px = 0;
    group  = '0;
    foreach (values[index]) begin
      group.px[out_px]   = values[index].px;
      group.qoff[out_px] = values[index].qoff;
      out_px++;
      if (out_px == 8 || index == values.size() - 1) begin
        group.n = 4'(out_px);
        group.eol = (index == values.size() - 1);
        group.eot = group.eol && eot;
        group.fmt = r.fmt;
        group.solid = r.solid;
        group.offset = r.offset;
        group.bitoff = r.bitoff;
        group.row_px = r.px;
        group.swizzle = r.swizzle;
        group.csc = r.csc;
        group.odd = r.odd;
        exp_q.push_back(group);
        group  = '0;
        out_px = 0;
      end
    end
  endtask

  // Beats of a byte image, in order
  task automatic push_beats(ref byte unsigned bytes[], input int plane);
    for (int beat_index = 0; beat_index < bytes.size() / 32; beat_index++) begin
      logic [255:0] data;
      for (int index = 0; index < 32; index++) data[8*index+:8] = bytes[32*beat_index+index];
      if (plane == 0) beat_q.push_back(data);
      else beat1_q.push_back(data);
    end
  endtask

  // Random geometry of one row segment
  task automatic random_segment(ref itb_uprow_t r);
    r.loop = '0;
    case (r.fmt)
      FMT_ARGB8888, FMT_YUV444: r.offset = 5'(4 * $urandom_range(0, 7));
      FMT_RGB565, FMT_ARGB1555, FMT_ARGB4444, FMT_YUV422: r.offset = 5'(2 * $urandom_range(0, 15));
      default: r.offset = 5'($urandom_range(0, 31));
    endcase
    case (r.fmt)
      FMT_A1, FMT_MONO1: r.bitoff = 3'($urandom_range(0, 7));
      FMT_MONO2: r.bitoff = 3'(2 * $urandom_range(0, 3));
      FMT_MONO4: r.bitoff = 3'(4 * $urandom_range(0, 1));
      default: r.bitoff = '0;
    endcase
    r.px = ROWPX_W'(($urandom_range(0, 9) == 0) ? $urandom_range(100, 600) : $urandom_range(1, 40));
    r.rep_l = 4'(($urandom_range(0, 2) == 0) ? $urandom_range(0, 15) : 0);
    r.rep_r = ROWPX_W'(($urandom_range(0, 2) == 0) ? $urandom_range(0, 20) : 0);
    r.odd = 1'b0;
    r.c_pairs = '0;
    r.c_rep_r = 1'b0;
    if (r.fmt == FMT_YUV422 || r.fmt == FMT_YUV420_2P) begin
      int fetched;
      r.odd   = 1'($urandom_range(0, 1));
      fetched = r.px;
      // The pair past the rect is replicated only behind an odd last pixel
      if ((int'(r.odd) + fetched) % 2 == 0) r.c_rep_r = 1'($urandom_range(0, 1));
      r.c_pairs = ROWPX_W'((int'(r.odd) + fetched) / 2 + 1 - int'(r.c_rep_r));
    end
    if (r.solid) begin
      r.offset = '0;
      r.bitoff = '0;
      r.px = '0;
      r.rep_r = ROWPX_W'($urandom_range(1, 40));
    end
  endtask

  // A whole narrow rect row, replayed from a random index
  task automatic loop_segment(ref itb_uprow_t r);
    r.px = ROWPX_W
        '(($urandom_range(0, 1) == 0) ? $urandom_range(1, 9) : $urandom_range(10, LOOP_MAX_PX));
    r.rep_l = '0;
    r.rep_r = '0;
    if (r.fmt == FMT_YUV422 || r.fmt == FMT_YUV420_2P) begin
      r.c_rep_r = ((int'(r.odd) + int'(r.px)) % 2 == 0) ? 1'($urandom_range(0, 1)) : 1'b0;
      r.c_pairs = ROWPX_W'((int'(r.odd) + int'(r.px)) / 2 + 1 - int'(r.c_rep_r));
    end
    r.loop.en = 1'b1;
    r.loop.skip = LOOP_SKIP_W'($urandom_range(0, int'(r.px) - 1));
    r.loop.px =
        ROWPX_W'(($urandom_range(0, 3) == 0) ? $urandom_range(1, 16) : $urandom_range(17, 700));
  endtask

  task automatic loop_row(ref itb_qlane_t values[$], ref itb_qlane_t row_values[$],
                          input itb_uprow_t r);
    int source;
    for (int index = 0; index < int'(r.loop.px); index++) begin
      source = (int'(r.loop.skip) + index) % int'(r.px);
      row_values.push_back(values[source]);
    end
  endtask

  // Pixels of a segment after replication
  task automatic replicate(ref itb_qlane_t values[$], ref itb_qlane_t row_values[$],
                           input itb_uprow_t r);
    int left;
    int fetched;
    int total;
    left = int'(r.rep_l);
    fetched = int'(r.px);
    total = left + fetched + int'(r.rep_r);
    for (int index = 0; index < total; index++) begin
      if (r.solid) row_values.push_back(plain(r.color));
      else if (index < left) row_values.push_back(values[0]);
      else if (index >= left + fetched) row_values.push_back(values[fetched-1]);
      else row_values.push_back(values[index-left]);
    end
  endtask

  // Four times the chroma after the vertical step
  function automatic int vertical(int near, int far);
    return 3 * near + far;
  endfunction

  // A 4:2:0 tile scanned top down, taking chroma rows the way the walker does
  task automatic make_tile_420(input itb_uprow_t base, input int rows);
    itb_uprow_t r;
    int first_y, chroma_min, chroma_max, older, newer, pairs;
    bit looped;
    byte unsigned older_data[];
    byte unsigned newer_data[];
    r = base;
    random_segment(r);
    looped = ($urandom_range(0, 3) == 0);
    if (looped) loop_segment(r);
    pairs = r.c_pairs;
    first_y = $urandom_range(0, 20);
    chroma_min = $urandom_range(0, first_y / 2);
    chroma_max = (first_y + rows - 1) / 2 + $urandom_range(0, 1);
    older = -1;
    newer = -1;
    for (int row_index = 0; row_index < rows; row_index++) begin
      int y, near, far, luma_offset, fetched, odd;
      int take_rows[$];
      byte unsigned luma[];
      byte unsigned near_data[];
      byte unsigned far_data[];
      itb_qlane_t values[$];
      itb_qlane_t row_values[$];
      y = first_y + row_index;
      near = y / 2;
      far = (y % 2 == 0) ? near - 1 : near + 1;
      if (far < chroma_min) far = chroma_min;
      if (far > chroma_max) far = chroma_max;
      take_rows = {};
      if (row_index == 0) begin
        if (far == near) take_rows.push_back(near);
        else if (far < near) take_rows = '{far, near};
        else take_rows = '{near, far};
      end else begin
        if (near != older && near != newer) take_rows.push_back(near);
        if (far != older && far != newer && far != near) take_rows.push_back(far);
        take_rows.sort();
      end
      r.c_take = 2'(take_rows.size());
      r.c_offset = '0;
      r.c_offset_next = '0;
      foreach (take_rows[take]) begin
        byte unsigned chroma[];
        int offset;
        offset = 2 * $urandom_range(0, 15);
        if (take == 0) r.c_offset = 5'(offset);
        else r.c_offset_next = 5'(offset);
        chroma = new[((offset + 2 * pairs + 31) / 32) * 32];
        foreach (chroma[index]) chroma[index] = 8'($urandom());
        push_beats(chroma, 1);
        older = newer;
        older_data = newer_data;
        newer = take_rows[take];
        newer_data = new[2 * pairs];
        for (int index = 0; index < 2 * pairs; index++) newer_data[index] = chroma[offset+index];
      end
      r.c_near = (near == newer) ? 2'd0 : 2'd1;
      r.c_far = (far == newer) ? 2'd0 : 2'd1;
      r.c_fill = 1'b0;
      near_data = (near == newer) ? newer_data : older_data;
      far_data = (far == newer) ? newer_data : older_data;
      r.offset = 5'($urandom_range(0, 31));
      r.first = (row_index == 0);
      r.last = (row_index == rows - 1);
      row_q.push_back(r);
      fmt_rows[FMT_YUV420_2P]++;
      if (looped) loop_rows++;

      luma_offset = r.offset;
      fetched = r.px;
      odd = r.odd;
      luma = new[((luma_offset + fetched + 31) / 32) * 32];
      foreach (luma[index]) luma[index] = 8'($urandom());
      push_beats(luma, 0);
      for (int index = 0; index < fetched; index++) begin
        int e, pair, right, first_chroma, second_chroma, u, v;
        e = odd + index;
        pair = e / 2;
        right = pair + 1;
        if (pair > pairs - 1) pair = pairs - 1;
        if (right > pairs - 1) right = pairs - 1;
        first_chroma  = 2 * vertical(near_data[2*pair], far_data[2*pair]);
        second_chroma = 2 * vertical(near_data[2*pair+1], far_data[2*pair+1]);
        if (e % 2 == 1) begin
          first_chroma  = first_chroma / 2 + vertical(near_data[2*right], far_data[2*right]);
          second_chroma = second_chroma / 2 + vertical(near_data[2*right+1], far_data[2*right+1]);
        end
        u = r.swizzle[0] ? second_chroma : first_chroma;
        v = r.swizzle[0] ? first_chroma : second_chroma;
        values.push_back(yuv_to_argb(255, luma[luma_offset+index], u, v, r.csc, r.tag.queue));
      end
      row_values = {};
      if (looped) loop_row(values, row_values, r);
      else replicate(values, row_values, r);
      push_groups(row_values, r.last, r);
    end
  endtask

  // Pixels of one piece of a wide 4:2:0 pattern row, chroma from the held pairs
  task automatic wide_values(ref itb_qlane_t row_values[$], ref byte unsigned luma[],
                             ref byte unsigned near_data[], ref byte unsigned far_data[],
                             input itb_uprow_t r, input int first_e, input int count,
                             input int pairs);
    int e, pair, right, first_chroma, second_chroma, u, v, luma_byte, luma_offset;
    luma_offset = r.offset;
    for (int index = 0; index < count; index++) begin
      e = first_e + index;
      pair = e / 2;
      right = pair + 1;
      if (pair > pairs - 1) pair = pairs - 1;
      if (right > pairs - 1) right = pairs - 1;
      first_chroma  = 2 * vertical(near_data[2*pair], far_data[2*pair]);
      second_chroma = 2 * vertical(near_data[2*pair+1], far_data[2*pair+1]);
      if (e % 2 == 1) begin
        first_chroma  = first_chroma / 2 + vertical(near_data[2*right], far_data[2*right]);
        second_chroma = second_chroma / 2 + vertical(near_data[2*right+1], far_data[2*right+1]);
      end
      u = r.swizzle[0] ? second_chroma : first_chroma;
      v = r.swizzle[0] ? first_chroma : second_chroma;
      luma_byte = luma[luma_offset+index];
      row_values.push_back(yuv_to_argb(255, luma_byte, u, v, r.csc, r.tag.queue));
    end
  endtask

  // A 4:2:0 REPEAT rect of 65, 80 or 100 pixels wrapping inside the tile row. The
  // held chroma rows cover the rect's pairs, the lead piece reads them from its own
  // pair on and the later pieces from the rect's left pair.
  task automatic make_tile_420_wide(input itb_uprow_t base, input int rows);
    itb_uprow_t r;
    int widths[3];
    int width, rect_odd, first_index, length, pairs, first_y, chroma_min, chroma_max;
    int older, newer, luma_offset;
    int starts[$];
    int counts[$];
    byte unsigned older_data[];
    byte unsigned newer_data[];
    widths = '{65, 80, 100};
    width = widths[$urandom_range(0, 2)];
    rect_odd = $urandom_range(0, 1);
    first_index = $urandom_range(0, width - 1);
    length = $urandom_range(width - first_index + 1, width - first_index + 2 * width + 20);
    pairs = (rect_odd + width - 1) / 2 + 1;
    starts = '{first_index};
    counts = '{width - first_index};
    for (int done = width - first_index; done < length; done += width) begin
      starts.push_back(0);
      counts.push_back((length - done < width) ? length - done : width);
    end
    first_y = $urandom_range(0, 20);
    chroma_min = $urandom_range(0, first_y / 2);
    chroma_max = (first_y + rows - 1) / 2 + $urandom_range(0, 1);
    older = -1;
    newer = -1;
    r = base;
    r.loop = '0;
    r.bitoff = '0;
    r.rep_l = '0;
    r.rep_r = '0;
    for (int row_index = 0; row_index < rows; row_index++) begin
      int y, near, far;
      int take_rows[$];
      byte unsigned near_data[];
      byte unsigned far_data[];
      itb_qlane_t row_values[$];
      y = first_y + row_index;
      near = y / 2;
      far = (y % 2 == 0) ? near - 1 : near + 1;
      if (far < chroma_min) far = chroma_min;
      if (far > chroma_max) far = chroma_max;
      take_rows = {};
      if (row_index == 0) begin
        if (far == near) take_rows.push_back(near);
        else if (far < near) take_rows = '{far, near};
        else take_rows = '{near, far};
      end else begin
        if (near != older && near != newer) take_rows.push_back(near);
        if (far != older && far != newer && far != near) take_rows.push_back(far);
        take_rows.sort();
      end
      r.c_offset = '0;
      r.c_offset_next = '0;
      foreach (take_rows[take]) begin
        byte unsigned chroma[];
        int offset;
        offset = 2 * $urandom_range(0, 15);
        if (take == 0) r.c_offset = 5'(offset);
        else r.c_offset_next = 5'(offset);
        chroma = new[((offset + 2 * pairs + 31) / 32) * 32];
        foreach (chroma[index]) chroma[index] = 8'($urandom());
        push_beats(chroma, 1);
        older = newer;
        older_data = newer_data;
        newer = take_rows[take];
        newer_data = new[2 * pairs];
        for (int index = 0; index < 2 * pairs; index++) newer_data[index] = chroma[offset+index];
      end
      r.c_near = (near == newer) ? 2'd0 : 2'd1;
      r.c_far = (far == newer) ? 2'd0 : 2'd1;
      r.c_fill = 1'b0;
      near_data = (near == newer) ? newer_data : older_data;
      far_data = (far == newer) ? newer_data : older_data;

      row_values = {};
      for (int piece = 0; piece < starts.size(); piece++) begin
        byte unsigned luma[];
        int first_pair, need_pair;
        first_pair = (rect_odd + starts[piece]) / 2;
        need_pair = (rect_odd + starts[piece] + counts[piece]) / 2;
        r.c_take = (piece == 0) ? 2'(take_rows.size()) : 2'd0;
        r.px = ROWPX_W'(counts[piece]);
        r.odd = 1'((rect_odd + starts[piece]) % 2);
        r.c_skip = ROWPX_W'(first_pair);
        r.c_rep_r = need_pair > pairs - 1;
        r.c_pairs = ROWPX_W'(((need_pair > pairs - 1) ? pairs - 1 : need_pair) - first_pair + 1);
        r.offset = 5'($urandom_range(0, 31));
        r.first = (row_index == 0 && piece == 0);
        r.last = (row_index == rows - 1 && piece == starts.size() - 1);
        r.more = (piece < starts.size() - 1);
        row_q.push_back(r);
        fmt_rows[FMT_YUV420_2P]++;
        wide_rows++;
        luma_offset = r.offset;
        luma = new[((luma_offset + counts[piece] + 31) / 32) * 32];
        foreach (luma[index]) luma[index] = 8'($urandom());
        push_beats(luma, 0);
        wide_values(row_values, luma, near_data, far_data, r, rect_odd + starts[piece],
                    counts[piece], pairs);
      end
      push_groups(row_values, r.last, r);
    end
  endtask

  // A 4:2:0 REPEAT rect wider than TILE_SPLIT_PX whose rows wrap once and wrap
  // vertically every few rows. Each row is a lead piece that takes the rows it
  // lacks for its own pairs, and a tail that takes the same rows again for its
  // pairs behind the lead's (c_fill). A rect of at most three chroma rows keeps
  // all three, so near and far may be the oldest row.
  function automatic int held_age(int held[$], int row);
    for (int index = 0; index < held.size(); index++)
      if (held[index] == row) return held.size() - 1 - index;
    return -1;
  endfunction

  task automatic make_tile_420_split(input itb_uprow_t base);
    itb_uprow_t r;
    int width, rect_odd, first_index, lead_px, tail_px, pairs, rect_y, rect_h, first_row, rows;
    int top, bottom, depth, lead_first, lead_need, lead_pairs, tail_need, tail_pairs, tail_from;
    int held[$];
    byte unsigned chroma_mem[int][];
    width = $urandom_range(TILE_SPLIT_PX + 1, 300);
    rect_odd = $urandom_range(0, 1);
    first_index = $urandom_range(1, width - 1);
    lead_px = width - first_index;
    tail_px = $urandom_range(1, 40);
    pairs = (rect_odd + width - 1) / 2 + 1;
    rect_y = $urandom_range(0, 9);
    rect_h = $urandom_range(1, 8);
    first_row = $urandom_range(0, rect_h - 1);
    rows = $urandom_range(2, 12);
    top = rect_y / 2;
    bottom = (rect_y + rect_h - 1) / 2;
    depth = (bottom - top < 3) ? 3 : 2;
    lead_first = (rect_odd + first_index) / 2;
    lead_need = (rect_odd + first_index + lead_px) / 2;
    lead_pairs = ((lead_need > pairs - 1) ? pairs - 1 : lead_need) - lead_first + 1;
    tail_need = (rect_odd + tail_px) / 2;
    tail_pairs = ((tail_need > pairs - 1) ? pairs - 1 : tail_need) + 1;
    tail_from = ((lead_pairs + 2 * CHROMA_FILL_ALIGN - 1) / CHROMA_FILL_ALIGN) * CHROMA_FILL_ALIGN;
    r = base;
    r.loop = '0;
    r.bitoff = '0;
    r.rep_l = '0;
    r.rep_r = '0;
    for (int row_index = 0; row_index < rows; row_index++) begin
      int y, near, far, lost;
      int take_rows[$];
      int offsets[$];
      itb_qlane_t row_values[$];
      y = rect_y + (first_row + row_index) % rect_h;
      near = y / 2;
      far = (y % 2 == 0) ? near - 1 : near + 1;
      if (far < top) far = top;
      if (far > bottom) far = bottom;

      // Rows the unpack lacks, in scan order; a take that would push out a row
      // the luma row needs takes both rows instead
      take_rows = {};
      if (far < near) begin
        if (held_age(held, far) < 0) take_rows.push_back(far);
        if (held_age(held, near) < 0) take_rows.push_back(near);
      end else begin
        if (held_age(held, near) < 0) take_rows.push_back(near);
        if (far != near && held_age(held, far) < 0) take_rows.push_back(far);
      end
      lost = held.size() + take_rows.size() - depth;
      for (int index = 0; index < lost; index++) begin
        if (held[index] == near || held[index] == far) begin
          take_rows = (far < near) ? '{far, near} : (far == near) ? '{near} : '{near, far};
          break;
        end
      end
      foreach (take_rows[take]) begin
        if (!chroma_mem.exists(take_rows[take])) begin
          chroma_mem[take_rows[take]] = new[2 * pairs];
          foreach (chroma_mem[take_rows[take]][index])
            chroma_mem[take_rows[take]][index] = 8'($urandom());
        end
        held.push_back(take_rows[take]);
        if (held.size() > depth) void'(held.pop_front());
      end

      for (int piece = 0; piece < 2; piece++) begin
        byte unsigned luma[];
        byte unsigned near_data[];
        byte unsigned far_data[];
        int first_e, count, from, piece_pairs;
        first_e = (piece == 0) ? rect_odd + first_index : rect_odd;
        count = (piece == 0) ? lead_px : tail_px;
        from = (piece == 0) ? lead_first : 0;
        piece_pairs = (piece == 0) ? lead_pairs : tail_pairs;
        r.c_take = 2'(take_rows.size());
        r.c_fill = (piece == 1);
        r.c_skip = (piece == 0) ? '0 : ROWPX_W'(tail_from);
        r.c_pairs = ROWPX_W'(piece_pairs);
        r.c_rep_r = (piece == 0) ? lead_need > pairs - 1 : tail_need > pairs - 1;
        r.odd = 1'(first_e % 2);
        r.px = ROWPX_W'(count);
        r.offset = 5'($urandom_range(0, 31));
        r.first = (row_index == 0 && piece == 0);
        r.last = (row_index == rows - 1 && piece == 1);
        r.more = (piece == 0);
        r.c_offset = '0;
        r.c_offset_next = '0;
        foreach (take_rows[take]) begin
          byte unsigned chroma[];
          int offset;
          offset = 2 * $urandom_range(0, 15);
          if (take == 0) r.c_offset = 5'(offset);
          else r.c_offset_next = 5'(offset);
          chroma = new[((offset + 2 * piece_pairs + 31) / 32) * 32];
          foreach (chroma[index]) chroma[index] = 8'($urandom());
          for (int index = 0; index < 2 * piece_pairs; index++)
            chroma[offset+index] = chroma_mem[take_rows[take]][2*from+index];
          push_beats(chroma, 1);
        end
        r.c_near = 2'(held_age(held, near));
        r.c_far = 2'(held_age(held, far));
        row_q.push_back(r);
        fmt_rows[FMT_YUV420_2P]++;
        split_rows++;
        luma = new[((int'(r.offset) + count + 31) / 32) * 32];
        foreach (luma[index]) luma[index] = 8'($urandom());
        push_beats(luma, 0);
        near_data = chroma_mem[near];
        far_data = chroma_mem[far];
        wide_values(row_values, luma, near_data, far_data, r, first_e, count, pairs);
      end
      push_groups(row_values, r.last, r);
    end
  endtask

  task automatic make_tile(input int force_fmt = -1, input int force_queue = -1);
    itb_fmt_e fmt;
    int rows;
    int queue;
    itb_uprow_t r;
    int pick;
    logic solid;
    pick = $urandom_range(0, 99);
    solid = (force_fmt < 0) && ($urandom_range(0, 19) == 0);
    fmt = itb_fmt_e'((force_fmt < 0) ? $urandom_range(0, 14) : force_fmt);
    queue = (force_queue < 0) ? $urandom_range(0, 3) : force_queue;
    rows = $urandom_range(1, 4);
    r = '0;
    r.tag.queue = itb_queue_t'(queue);
    r.fmt = fmt;
    r.swizzle = random_swizzle();
    r.premult = 1'($urandom_range(0, 1));
    r.solid = solid;
    r.color = $urandom();
    r.fg = $urandom();
    r.bg = $urandom();
    r.csc = itb_csc_e'($urandom_range(0, 7));
    r.load_no = load_no[queue];
    if (pick < 10) r.fg = 32'hFFFF_FFFF;
    if (pick >= 10 && pick < 20) r.bg = 32'h0;
    tiles_sent++;
    if (fmt == FMT_YUV420_2P && !solid && $urandom_range(0, 3) == 0) begin
      make_tile_420_split(r);
      return;
    end
    if (fmt == FMT_YUV420_2P && !solid && $urandom_range(0, 2) == 0) begin
      make_tile_420_wide(r, rows);
      return;
    end
    if (fmt == FMT_YUV420_2P && !solid) begin
      make_tile_420(r, rows);
      return;
    end
    for (int row_index = 0; row_index < rows; row_index++) begin
      int segments;
      bit looped;
      itb_qlane_t row_values[$];
      // A REPEAT row comes as several segments, or as one narrow rect row to replay
      looped = !solid && ($urandom_range(0, 7) == 0);
      segments = (!solid && !looped && $urandom_range(0, 7) == 0) ? $urandom_range(2, 3) : 1;
      row_values = {};
      for (int segment = 0; segment < segments; segment++) begin
        byte unsigned bytes [];
        itb_qlane_t   values[$ ];
        random_segment(r);
        if (looped) loop_segment(r);
        r.first = (row_index == 0 && segment == 0);
        r.last  = (row_index == rows - 1 && segment == segments - 1);
        r.more  = (segment < segments - 1);
        row_q.push_back(r);
        if (!solid) fmt_rows[fmt]++;
        if (looped) loop_rows++;
        values = {};
        if (!solid) begin
          bytes = new[((row_span(r) + 31) / 32) * 32 + 8];
          foreach (bytes[index]) bytes[index] = 8'($urandom());
          bytes = new[bytes.size() - 8] (bytes);
          push_beats(bytes, 0);
          for (int index = 0; index < r.px; index++) values.push_back(decode(bytes, r, index));
        end
        if (looped) loop_row(values, row_values, r);
        else replicate(values, row_values, r);
      end
      push_groups(row_values, r.last, r);
    end
  endtask

  // Row and beat drivers with random gaps
  always @(posedge clk) begin
    if (rst_n) begin
      if (row_valid && row_ready) void'(row_q.pop_front());
      if (beat_valid[0] && beat_ready[0]) void'(beat_q.pop_front());
      if (beat_valid[1] && beat_ready[1]) void'(beat1_q.pop_front());
    end
  end

  always_comb begin
    row = (row_q.size() != 0) ? row_q[0] : '0;
    beat[0].data = (beat_q.size() != 0) ? beat_q[0] : '0;
    beat[0].err = 1'b0;
    beat[1].data = (beat1_q.size() != 0) ? beat1_q[0] : '0;
    beat[1].err = 1'b0;
  end

  logic row_gap;
  logic beat_gap;
  logic beat1_gap;
  logic out_gap;
  logic treq_gap;

  always @(posedge clk) begin
    treq_gap  <= ($urandom_range(0, 3) == 0);
    row_gap   <= ($urandom_range(0, 99) < row_gap_pct);
    beat_gap  <= ($urandom_range(0, 99) < beat_gap_pct);
    beat1_gap <= ($urandom_range(0, 99) < beat1_gap_pct);
    out_gap   <= ($urandom_range(0, 99) < out_gap_pct);
  end

  // Valid holds once raised until taken, as the channel rules require
  logic row_hold;
  logic beat_hold;
  logic beat1_hold;
  logic beat1_valid_c;
  logic row_valid_c;
  logic beat_valid_c;

  always @(posedge clk) begin
    if (!rst_n) begin
      row_hold   <= 1'b0;
      beat_hold  <= 1'b0;
      beat1_hold <= 1'b0;
    end else begin
      row_hold   <= row_valid_c && !row_ready;
      beat_hold  <= beat_valid_c && !beat_ready[0];
      beat1_hold <= beat1_valid_c && !beat_ready[1];
    end
  end

  assign row_valid_c   = rst_n && (row_q.size() != 0) && (row_hold || !row_gap);
  assign beat_valid_c  = rst_n && (beat_q.size() != 0) && (beat_hold || !beat_gap);
  assign beat1_valid_c = rst_n && (beat1_q.size() != 0) && (beat1_hold || !beat1_gap);

  always_comb begin
    row_valid  = row_valid_c;
    beat_valid = {beat1_valid_c, beat_valid_c};
    px_ready   = !out_gap;
  end

  // Table store model: beats follow the request with random gaps, never back-pressured
  int unsigned tbl_left;
  int unsigned tbl_index;
  itb_treq_t   tbl_req;

  assign treq_ready = rst_n && (tbl_left == 0) && !treq_gap;

  always @(posedge clk) begin
    if (!rst_n) begin
      tbl_left <= 0;
      tbeat_valid <= 1'b0;
    end else begin
      tbeat_valid <= 1'b0;
      if (treq_valid && treq_ready) begin
        tbl_req   <= treq;
        tbl_left  <= (treq.kind == TBL_CLUT) ? TBL_CLUT_BEATS : TBL_CSC_BEATS;
        tbl_index <= 0;
        copies++;
        if (treq.kind == TBL_CLUT) clut_copies[treq.queue]++;
        if (treq.kind != TBL_CLUT && treq.kind != TBL_CSC) begin
          $display("ERROR: table request of kind %0d", treq.kind);
          errors++;
        end
      end else if (tbl_left != 0 && $urandom_range(0, 2) != 0) begin
        logic [255:0] data;
        data = '0;
        if (tbl_req.kind == TBL_CLUT) begin
          for (int entry = 0; entry < 8; entry++)
          data[32*entry+:32] = clut_img[tbl_req.queue][8*tbl_index+entry];
        end else begin
          for (int half = 0; half < 15; half++) data[16*half+:16] = csc_img[tbl_req.queue][half];
        end
        tbeat_valid <= 1'b1;
        tbeat.kind <= tbl_req.kind;
        tbeat.index <= TBL_INDEX_W'(tbl_index);
        tbeat.last <= (tbl_left == 1);
        tbeat.data <= data;
        tbl_left <= tbl_left - 1;
        tbl_index <= tbl_index + 1;
      end
    end
  end

  // Output check
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && tile_done) tiles_done++;
    if (rst_n && px_valid && px_ready) begin
      group_t expected;
      groups_out++;
      if (exp_q.size() == 0) begin
        $display("ERROR: output group with none expected at cycle %0d", cycle);
        errors++;
      end else begin
        expected = exp_q.pop_front();
        if (px.n != expected.n || px.eol != expected.eol || px.eot != expected.eot) begin
          $display("ERROR: group %0d n/eol/eot %0d/%0d/%0d, expected %0d/%0d/%0d", groups_out,
                   px.n, px.eol, px.eot, expected.n, expected.eol, expected.eot);
          errors++;
        end
        for (int lane = 0; lane < 8; lane++) begin
          if (lane < int'(expected.n) && px.px[lane] !== expected.px[lane]) begin
            $display("ERROR: group %0d lane %0d got %08h, expected %08h", groups_out, lane,
                     px.px[lane], expected.px[lane]);
            $display(
                "  format %0d solid %0d offset %0d bitoff %0d px %0d swizzle %02h csc %0d odd %0d",
                expected.fmt, expected.solid, expected.offset, expected.bitoff, expected.row_px,
                expected.swizzle, expected.csc, expected.odd);
            errors++;
          end
          if (lane < int'(expected.n) && px.qoff[lane] !== expected.qoff[lane]) begin
            $display("ERROR: group %0d lane %0d (%08h) quarter offsets %03h, expected %03h",
                     groups_out, lane, px.px[lane], px.qoff[lane], expected.qoff[lane]);
            $display("  format %0d csc %0d", expected.fmt, expected.csc);
            errors++;
          end
        end
      end
      if (errors > 20) begin
        $display("TEST FAILED (%0d errors)", errors);
        $finish;
      end
    end
  end

  // Table images and reloads
  task automatic reload(input int queue);
    for (int entry = 0; entry < 256; entry++) clut_img[queue][entry] = $urandom();
    for (int half = 0; half < 15; half++) begin
      // Moderate custom matrices most of the time, full 16-bit range otherwise
      csc_img[queue][half] = ($urandom_range(0, 3) == 0) ? 16'($urandom()) :
          16'($signed($urandom_range(0, 8191)) - 4096);
    end
    load_no[queue] = load_no[queue] + 1'b1;
  endtask

  task automatic wait_drain();
    int guard;
    guard = 0;
    while ((row_q.size() != 0 || beat_q.size() != 0 || beat1_q.size() != 0 || exp_q.size() != 0) &&
           guard < 200000) begin
      @(posedge clk);
      guard++;
    end
    repeat (20) @(posedge clk);
  endtask

  task automatic pulse_inval(input int queue);
    @(negedge clk);
    tinval_valid = 1'b1;
    tinval_queue = itb_queue_t'(queue);
    @(negedge clk);
    tinval_valid = 1'b0;
  endtask

  // Load number wrap: 16 reloads of queue 0 bring its load number back to a value
  // that one of its banks held, while queue 1 keeps its bank resident
  task automatic load_wrap();
    int unsigned copies_before;
    make_tile(FMT_CLUT8, 0);
    make_tile(FMT_CLUT8, 1);
    wait_drain();
    copies_before = copies;
    for (int count = 0; count < 16; count++) begin
      reload(0);
      pulse_inval(0);
    end
    make_tile(FMT_CLUT8, 0);
    wait_drain();
    make_tile(FMT_CLUT8, 1);
    wait_drain();
    if (copies != copies_before + 1) begin
      $display("ERROR: load number wrap took %0d table copies, expected 1", copies - copies_before);
      errors++;
    end
    tiles_sent = 0;
    tiles_done = 0;
  endtask

  // Reload during a copy: the table store of queue 2 is reloaded with the same block
  // while a CLUT8 tile of queue 2 copies its CLUT. The bank must stay unmatched, so the
  // tile copies once more before it runs. A reload with a new palette follows.
  task automatic reload_under_copy();
    int unsigned copies_start;
    int guard;
    wait_drain();
    reload(2);
    pulse_inval(2);
    copies_start = clut_copies[2];
    make_tile(FMT_CLUT8, 2);
    guard = 0;
    do begin
      @(posedge clk);
      guard++;
    end while (!(treq_valid && treq_ready && treq.kind == TBL_CLUT && treq.queue == 2) &&
               guard < 20000);
    pulse_inval(2);
    wait_drain();
    if (clut_copies[2] != copies_start + 2) begin
      $display("ERROR: reload during a copy: %0d CLUT copies of queue 2, expected 2",
               clut_copies[2] - copies_start);
      errors++;
    end

    copies_start = clut_copies[2];
    reload(2);
    pulse_inval(2);
    make_tile(FMT_CLUT8, 2);
    wait_drain();
    if (clut_copies[2] != copies_start + 1) begin
      $display("ERROR: tile after the reload: %0d CLUT copies of queue 2, expected 1",
               clut_copies[2] - copies_start);
      errors++;
    end
    if (tiles_done != tiles_sent) begin
      $display("ERROR: reload during a copy: %0d tiles sent, %0d tile-done pulses", tiles_sent,
               tiles_done);
      errors++;
    end
    tiles_sent = 0;
    tiles_done = 0;
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    tinval_valid = 1'b0;
    tinval_queue = '0;
    foreach (fmt_rows[index]) fmt_rows[index] = 0;
    foreach (clut_copies[queue]) clut_copies[queue] = 0;
    for (int queue = 0; queue < 16; queue++) begin
      load_no[queue] = '0;
      reload(queue);
    end
    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    for (int phase = 0; phase < PHASES; phase++) begin
      if (phase == 1) load_wrap();
      row_gap_pct   = (phase % 3 == 0) ? 0 : $urandom_range(0, 60);
      beat_gap_pct  = (phase % 3 == 0) ? 0 : $urandom_range(0, 60);
      // Slow chroma takes on some phases, so luma rows catch up with the words being written
      beat1_gap_pct = (phase % 3 == 2) ? 85 : beat_gap_pct;
      out_gap_pct   = (phase % 3 == 0) ? 0 : $urandom_range(0, 60);

      // Table reloads between phases, with the invalidate pulse of the table store
      if (phase != 0) begin
        for (int count = 0; count < 3; count++) begin
          int queue;
          queue = $urandom_range(0, 3);
          reload(queue);
          pulse_inval(queue);
        end
      end

      for (int tile = 0; tile < TILES_PER_PHASE; tile++) make_tile();

      // Reset in mid-traffic on some phases, then the phase is thrown away
      if (phase % 4 == 3) begin
        repeat ($urandom_range(200, 2000)) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b0;
        repeat (3) @(posedge clk);
        @(negedge clk);
        row_q.delete();
        beat_q.delete();
        beat1_q.delete();
        exp_q.delete();
        rst_n = 1'b1;
        tiles_sent = 0;
        tiles_done = 0;
        $display("reset in mid-traffic at cycle %0d", cycle);
      end else begin
        wait_drain();
        if (row_q.size() != 0 || exp_q.size() != 0) begin
          $display("ERROR: phase %0d did not drain: %0d rows, %0d beats, %0d groups left", phase,
                   row_q.size(), beat_q.size(), exp_q.size());
          errors++;
        end
        // One tile-done pulse per tile
        if (tiles_done != tiles_sent) begin
          $display("ERROR: phase %0d: %0d tiles sent, %0d tile-done pulses", phase, tiles_sent,
                   tiles_done);
          errors++;
        end
        tiles_sent = 0;
        tiles_done = 0;
      end
    end

    reload_under_copy();

    $display("groups %0d, table copies %0d", groups_out, copies);
    for (int fmt = 0; fmt < 15; fmt++) begin
      $display("  format %0d rows %0d", fmt, fmt_rows[fmt]);
      if (fmt_rows[fmt] == 0) begin
        $display("ERROR: format %0d never ran", fmt);
        errors++;
      end
    end
    $display("  looped rows %0d, wide 4:2:0 pieces %0d", loop_rows, wide_rows);
    if (wide_rows == 0) begin
      $display("ERROR: no wide 4:2:0 pattern row");
      errors++;
    end
    if (loop_rows == 0) begin
      $display("ERROR: no looped row");
      errors++;
    end
    $display("  split 4:2:0 pieces %0d", split_rows);
    if (split_rows == 0) begin
      $display("ERROR: no split 4:2:0 pattern row");
      errors++;
    end
    if (copies == 0) begin
      $display("ERROR: no table copy");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  initial begin
    #(2 * TIMEOUT);
    $display("TEST FAILED (time-out)");
    $finish;
  end

endmodule
