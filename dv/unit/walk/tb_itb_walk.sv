// Walker bench: source geometry of every row segment against the sampling rules, and tile charges
module tb_itb_walk;
  import itb_pkg::*;

  localparam logic [31:0] STEP_ONE = 32'h0100_0000;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // DUT ports
  logic                      job_valid;
  logic                      job_ready;
  itb_job_t                  job;
  logic                      walk_done_valid;
  itb_tag_t                  walk_done_tag;
  logic         [QUEUES-1:0] backlog;
  logic         [QUEUES-1:0] eligible;
  logic                      grant_valid;
  logic                      grant_ready;
  itb_queue_t                grant_queue;
  logic                      charge_valid;
  itb_charge_t               charge;
  logic         [ PIPES-1:0] tile_done;
  logic                      rdseg_valid;
  itb_rdseg_t                rdseg;
  logic         [ PIPES-1:0] uprow_valid;
  logic         [ PIPES-1:0] uprow_ready;
  itb_uprow_t   [ PIPES-1:0] uprow;
  logic         [       1:0] sccmd_valid;
  itb_sccmd_t   [       1:0] sccmd;
  logic         [       1:0] rotcmd_valid;
  itb_rotcmd_t  [       1:0] rotcmd;
  logic                      compcmd_valid;
  itb_compcmd_t              compcmd;
  logic                      packcmd_valid;
  itb_packcmd_t              packcmd;
  logic                      fence_valid;
  itb_tag_t                  fence_tag;
  logic         [       1:0] sccmd_ready;
  logic         [       1:0] rotcmd_ready;
  logic                      compcmd_ready;
  logic                      packcmd_ready;
  logic         [  TAGS-1:0] aborted;

  itb_walk dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_job_valid      (job_valid),
      .o_job_ready      (job_ready),
      .i_job            (job),
      .o_walk_done_valid(walk_done_valid),
      .o_walk_done_tag  (walk_done_tag),
      .i_aborted        (aborted),
      .o_backlog        (backlog),
      .o_eligible       (eligible),
      .i_grant_valid    (grant_valid),
      .o_grant_ready    (grant_ready),
      .i_grant_queue    (grant_queue),
      .o_charge_valid   (charge_valid),
      .o_charge         (charge),
      .o_fence_wait     (),
      .i_tile_done      (tile_done),
      .i_fence_valid    (fence_valid),
      .i_fence_tag      (fence_tag),
      .o_rdseg_valid    (rdseg_valid),
      .i_rdseg_ready    (1'b1),
      .o_rdseg          (rdseg),
      .o_uprow_valid    (uprow_valid),
      .i_uprow_ready    (uprow_ready),
      .o_uprow          (uprow),
      .o_sccmd_valid    (sccmd_valid),
      .i_sccmd_ready    (sccmd_ready),
      .o_sccmd          (sccmd),
      .o_rotcmd_valid   (rotcmd_valid),
      .i_rotcmd_ready   (rotcmd_ready),
      .o_rotcmd         (rotcmd),
      .o_compcmd_valid  (compcmd_valid),
      .i_compcmd_ready  (compcmd_ready),
      .o_compcmd        (compcmd),
      .o_packcmd_valid  (packcmd_valid),
      .i_packcmd_ready  (packcmd_ready),
      .o_packcmd        (packcmd)
  );

  int errors = 0;
  int tiles_checked = 0;
  int rows_checked = 0;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR [%0t] %s", $time, what);
  endtask

  // Bits per pixel of a format (sub-byte as 1, 2, 4; bytes times 8)
  function automatic int bits_per_px(itb_fmt_e fmt);
    case (fmt)
      FMT_ARGB8888, FMT_YUV444: return 32;
      FMT_RGB888: return 24;
      FMT_RGB565, FMT_ARGB1555, FMT_ARGB4444, FMT_YUV422: return 16;
      FMT_A1, FMT_MONO1: return 1;
      FMT_MONO2: return 2;
      FMT_MONO4: return 4;
      default: return 8;
    endcase
  endfunction

  // Spec sampling: input indexes of one axis for a tile of n outputs from u0
  function automatic void axis_span(longint u0, longint n, longint step, bit poly, int taps,
                                    output longint first, output longint count,
                                    output longint phase);
    longint a, b, p0, p1;
    if (step == STEP_ONE) begin
      first = u0;
      count = n;
      phase = 0;
    end else if (!poly) begin
      a = u0 * step;
      b = (u0 + n) * step;
      first = a >>> 24;
      count = ((b + (1 << 24) - 1) >>> 24) - first;
      phase = a & 64'hFF_FFFF;
    end else begin
      p0 = u0 * step + (step >>> 1) - (1 << 23);
      p1 = (u0 + n - 1) * step + (step >>> 1) - (1 << 23);
      first = (p0 >>> 24) - taps;
      count = (p1 >>> 24) - (p0 >>> 24) + 2 * taps + 2;
      phase = p0 & 64'hFF_FFFF;
    end
  endfunction

  function automatic longint rect_index(longint index, longint size, bit wrap);
    longint r;
    if (wrap) begin
      r = index % size;
      if (r < 0) r += size;
      return r;
    end
    if (index < 0) return 0;
    if (index > size - 1) return size - 1;
    return index;
  endfunction

  // Expected source columns and rows of a tile, surface coordinates
  typedef struct {
    longint xs[$];
    longint ys[$];
    longint in_w;
    longint in_h;
    longint h_phase;
    longint v_phase;
  } expect_t;

  function automatic expect_t tile_expect(itb_job_t j, itb_packcmd_t p, bit down);
    expect_t e;
    longint dx0, dy0, w, h, wp, hp, u0, v0, iw, ih, first, count, phase;
    bit transposed;
    dx0 = longint'(p.x0) - longint'(j.dst.x);
    dy0 = longint'(p.y0) - longint'(j.dst.y);
    w = p.w;
    h = p.h;
    transposed = j.mode inside {MODE_ROT90, MODE_ROT270, MODE_ROT90_MX, MODE_ROT90_MY};
    wp = transposed ? j.dst.h : j.dst.w;
    hp = transposed ? j.dst.w : j.dst.h;
    // Intermediate pixels covered by the tile, from the mode table
    case (j.mode)
      MODE_IDENTITY, MODE_VFLIP: begin
        u0 = dx0;
        iw = w;
        ih = h;
        v0 = (j.mode == MODE_VFLIP) ? hp - dy0 - h : dy0;
      end
      MODE_HMIRROR: begin
        u0 = wp - dx0 - w;
        v0 = dy0;
        iw = w;
        ih = h;
      end
      MODE_ROT180: begin
        u0 = wp - dx0 - w;
        v0 = hp - dy0 - h;
        iw = w;
        ih = h;
      end
      MODE_ROT90: begin
        u0 = dy0;
        v0 = hp - dx0 - w;
        iw = h;
        ih = w;
      end
      MODE_ROT270: begin
        u0 = wp - dy0 - h;
        v0 = dx0;
        iw = h;
        ih = w;
      end
      MODE_ROT90_MX: begin
        u0 = wp - dy0 - h;
        v0 = hp - dx0 - w;
        iw = h;
        ih = w;
      end
      default: begin
        u0 = dy0;
        v0 = dx0;
        iw = h;
        ih = w;
      end
    endcase
    axis_span(u0, iw, longint'(j.s1_h.step), j.s1_h.poly && j.s1_h.step != STEP_ONE, 3, first,
              count, phase);
    e.in_w = count;
    e.h_phase = phase;
    for (longint k = first; k < first + count; k++)
    e.xs.push_back(longint'(j.src1.x) + rect_index(k, j.src1.w, j.repeat_en));
    axis_span(v0, ih, longint'(j.s1_v.step), j.s1_v.poly && j.s1_v.step != STEP_ONE, 1, first,
              count, phase);
    e.in_h = count;
    e.v_phase = phase;
    for (longint k = first; k < first + count; k++)
    e.ys.push_back(longint'(j.src1.y) + rect_index(k, j.src1.h, j.repeat_en));
    if (down) e.ys.reverse();
    return e;
  endfunction

  // Column of the first pixel of a segment, from its address
  function automatic void decode(itb_surf_t s, itb_rdseg_t seg, itb_uprow_t row, output longint x,
                                 output longint y);
    longint offset, in_row;
    int bits;
    bits = bits_per_px(s.fmt);
    offset = longint'(seg.addr) - longint'(s.base);
    y = offset / longint'(s.stride);
    in_row = offset % longint'(s.stride);
    if (s.fmt == FMT_YUV422) x = (in_row / 4) * 2 + row.odd;
    else if (bits < 8) x = (in_row * 8 + row.bitoff) / bits;
    else x = in_row * 8 / bits;
  endfunction

  function automatic longint seg_bytes(itb_fmt_e fmt, longint x, longint px, itb_uprow_t row);
    int bits;
    bits = bits_per_px(fmt);
    if (fmt == FMT_YUV422) return 4 * longint'(row.c_pairs);
    if (bits < 8) return (longint'(row.bitoff) + px * bits + 7) / 8;
    return px * bits / 8;
  endfunction

  // Tile and row state per slot
  itb_job_t     cur_job;
  itb_packcmd_t tile_q           [    $];
  bit           slice_q          [    $];
  bit           cur_slice;
  itb_rdseg_t   seg_q            [PIPES] [$];
  itb_rdseg_t   chroma_q         [    2] [$];
  longint       held             [    2] [$];
  longint       lead_rows        [    2] [$];
  longint       lead_pairs       [    2];
  int           lead_near        [    2];
  int           lead_far         [    2];
  bit           taken            [    2] [longint];
  itb_sccmd_t   sc_q             [    2] [$];
  longint       row_xs           [PIPES] [$];
  longint       tile_ys          [PIPES] [$];
  longint       tile_beats       [PIPES];
  longint       tile_px          [PIPES];
  bit           in_row           [PIPES];
  int           tile_id;
  int           row_tile         [PIPES];
  bit           row_slice        [PIPES];
  int           done_count;

  string        cur_name;
  bit           cur_serial;
  longint       cur_side;
  longint       cur_clip_x0;
  longint       cur_clip_y0;
  int           serial_tiles = 0;
  int           wide_leads = 0;
  int           wide_pieces = 0;
  int           split_pieces = 0;
  itb_tag_t     fence_q          [    $];
  int           fence_delay;
  longint       slice_rows_seen;

  // Write fence: answer every fence marker a few cycles after it leaves
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fence_valid <= 1'b0;
      fence_delay <= 0;
    end else begin
      fence_valid <= 1'b0;
      if (fence_q.size() != 0) begin
        if (fence_delay >= 12) begin
          fence_valid <= 1'b1;
          fence_tag   <= fence_q.pop_front();
          fence_delay <= 0;
        end else begin
          fence_delay <= fence_delay + 1;
        end
      end
    end
  end

  // Scheduler: grant the job's queue whenever it may take a tile
  assign grant_valid = backlog[cur_job.tag.queue] && eligible[cur_job.tag.queue];
  assign grant_queue = cur_job.tag.queue;

  // Abort against the grants. The bench raises an abort between two clock
  // edges, so the cycle it rises in is the one that ends at the next edge. A
  // context read that finds the abort must give the end-of-job marker, and the
  // cases of an abort one cycle before its queue's grant and in the grant's
  // own cycle are counted.
  longint cycle_count;
  longint abort_cycle;
  longint grant_cycle;
  int     abort_before_grant = 0;
  int     abort_at_grant = 0;
  int     tiles_after_abort = 0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_count <= 0;
      abort_cycle <= -1;
      grant_cycle <= -1;
    end else begin
      cycle_count <= cycle_count + 1;
      if (aborted == '0) abort_cycle <= -1;
      else if (abort_cycle < 0) abort_cycle <= cycle_count;
      if (grant_valid && grant_ready) grant_cycle <= cycle_count;
      if (dut.ctx_read && aborted[{cur_job.tag.queue, cur_job.tag.parity}]) begin
        if (!dut.grant_eoj && !dut.grant_fence) fail("context read after the abort gives a tile");
        if (abort_cycle >= 0 && grant_cycle == abort_cycle + 1) abort_before_grant++;
        if (abort_cycle >= 0 && grant_cycle == abort_cycle) abort_at_grant++;
      end
      if (dut.progress_step && !dut.fe_eoj && !dut.fe_fence && aborted != '0) begin
        tiles_after_abort++;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) uprow_ready <= '1;
    else uprow_ready <= PIPES'($urandom) | PIPES'($urandom);
  end

  // Units take their tile commands with random stalls
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sccmd_ready   <= '1;
      rotcmd_ready  <= '1;
      compcmd_ready <= 1'b1;
      packcmd_ready <= 1'b1;
    end else begin
      sccmd_ready   <= 2'($urandom) | 2'($urandom);
      // Rotate commands are taken at once, so the slice flag of a tile is
      // known when its packer command leaves
      rotcmd_ready  <= 2'b11;
      compcmd_ready <= 1'($urandom) | 1'($urandom);
      packcmd_ready <= 1'($urandom) | 1'($urandom);
    end
  end

  // Tile done when a pipe takes the last row of its tile
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tile_done <= '0;
    end else begin
      for (int p = 0; p < PIPES; p++)
      tile_done[p] <= uprow_valid[p] && uprow_ready[p] && uprow[p].last;
    end
  end

  // Check a finished row of slot p against the tile's expected columns
  task automatic close_row(int p, expect_t e);
    if (row_xs[p].size() != e.xs.size()) begin
      fail($sformatf(
           "tile %0d slot %0d row has %0d pixels, expected %0d",
           row_tile[p],
           p,
           row_xs[p].size(),
           e.xs.size()
           ));
    end else begin
      foreach (e.xs[k]) begin
        if (row_xs[p][k] != e.xs[k]) begin
          fail($sformatf(
               "tile %0d slot %0d pixel %0d at column %0d, expected %0d",
               row_tile[p],
               p,
               k,
               row_xs[p][k],
               e.xs[k]
               ));
          break;
        end
      end
    end
    rows_checked++;
    row_xs[p].delete();
  endtask

  task automatic close_tile(int p, expect_t e);
    if (tile_ys[p].size() != e.ys.size()) begin
      fail($sformatf(
           "tile %0d slot %0d has %0d rows, expected %0d",
           row_tile[p],
           p,
           tile_ys[p].size(),
           e.ys.size()
           ));
    end else begin
      foreach (e.ys[k]) begin
        if (tile_ys[p][k] != e.ys[k]) begin
          fail($sformatf(
               "tile %0d slot %0d row %0d at %0d, expected %0d",
               tile_id,
               p,
               k,
               tile_ys[p][k],
               e.ys[k]
               ));
          break;
        end
      end
    end
    if (tile_px[p] > TILE_MAX_SRC_PX)
      fail($sformatf("tile %0d slot %0d reads %0d pixels", tile_id, p, tile_px[p]));
    if (tile_beats[p] > TILE_MAX_READ_BYTES / 32 ||
        tile_beats[0] + tile_beats[1] + tile_beats[2] > TILE_MAX_READ_BYTES / 32)
      fail($sformatf(
           "tile %0d reads %0d beats", tile_id, tile_beats[0] + tile_beats[1] + tile_beats[2]));
    tiles_checked++;
    tile_ys[p].delete();
    tile_px[p] = 0;
    tile_beats[p] = 0;
  endtask

  expect_t cur_expect[PIPES];
  itb_packcmd_t mask_q[$];

  // Mask pixels of a tile: destination coordinates clamped to the mask rect
  function automatic expect_t mask_expect(itb_job_t j, itb_packcmd_t p);
    expect_t e;
    longint dx0, dy0, k;
    dx0 = longint'(p.x0) - longint'(j.dst.x);
    dy0 = longint'(p.y0) - longint'(j.dst.y);
    for (k = 0; k < p.w; k++)
    e.xs.push_back(longint'(j.mask.x) + ((dx0 + k > j.mask.w - 1) ? j.mask.w - 1 : dx0 + k));
    for (k = 0; k < p.h; k++)
    e.ys.push_back(longint'(j.mask.y) + ((dy0 + k > j.mask.h - 1) ? j.mask.h - 1 : dy0 + k));
    e.in_w = p.w;
    e.in_h = p.h;
    return e;
  endfunction

  // Packer tile: even edges and the extra chroma column of subsampled
  // destinations, address of the first written pixel
  task automatic check_pack(itb_packcmd_t p);
    longint first, want, bpp;
    bit pair_dst;
    pair_dst = cur_job.dst.fmt inside {FMT_YUV422, FMT_YUV420_2P};
    first = longint'(p.x0) + (pair_dst ? longint'(p.x0[0]) : 0);
    if (cur_serial) begin
      // Serialized tiles: TS x TS on the grid of TS. Only a tile that the clip box
      // cuts off its grid line carries an extra column.
      if (p.x0 / cur_side != (longint'(p.x0) + p.w - 1) / cur_side ||
          p.y0 / cur_side != (longint'(p.y0) + p.h - 1) / cur_side)
        fail($sformatf(
             "serialized tile at (%0d, %0d) size %0dx%0d leaves its %0d grid cell",
             p.x0,
             p.y0,
             p.w,
             p.h,
             cur_side
             ));
      if ((first % cur_side != 0 && first != longint'(cur_job.dst.x) && first != cur_clip_x0) ||
          (p.y0 % cur_side != 0 && longint'(p.y0) != longint'(cur_job.dst.y) &&
           longint'(p.y0) != cur_clip_y0))
        fail($sformatf("serialized tile at (%0d, %0d) does not start on the grid", p.x0, p.y0));
      if (pair_dst && p.x0[0] != (first % cur_side != 0 && first > longint'(cur_job.dst.x)))
        fail($sformatf("serialized tile at x0 %0d: extra chroma column %0d", p.x0, p.x0[0]));
      serial_tiles++;
    end else if (pair_dst) begin
      if (p.x0[0] != (first > longint'(cur_job.dst.x)))
        fail($sformatf("tile at x0 %0d: extra chroma column %0d", p.x0, p.x0[0]));
    end
    if (pair_dst) begin
      if (first[0] || ((longint'(p.x0) + p.w) % 2) != 0)
        fail($sformatf("tile at x0 %0d width %0d has an odd edge", p.x0, p.w));
      if (!cur_slice && p.w > TILE_DIM) fail($sformatf("tile width %0d", p.w));
    end
    if (longint'(p.win.x0) != cur_job.dst.x || longint'(p.win.y0) != cur_job.dst.y ||
        longint'(p.win.x1) != longint'(cur_job.dst.x) + cur_job.dst.w ||
        longint'(p.win.y1) != longint'(cur_job.dst.y) + cur_job.dst.h)
      fail("packer window is not the destination rect");
    if (p.clip_en != cur_job.clip_en || p.clip != cur_job.clip)
      fail("packer clips are not the job's");
    bpp = bits_per_px(cur_job.dst.fmt) / 8;
    want = longint'(cur_job.dst.base) + longint'(p.y0) * longint'(cur_job.dst.stride) + first * bpp;
    if (longint'(p.addr) != want) fail($sformatf("packer address %h, expected %h", p.addr, want));
    if (cur_job.dst.fmt == FMT_YUV420_2P) begin
      if (p.y0[0] || ((longint'(p.y0) + p.h) % 2) != 0)
        fail($sformatf("4:2:0 tile at y0 %0d height %0d has an odd edge", p.y0, p.h));
      want = longint'(cur_job.dst.base1) + longint'(p.y0 / 2) * longint'(cur_job.dst.stride1) + first;
      if (longint'(p.addr1) != want)
        fail($sformatf("plane 1 address %h, expected %h", p.addr1, want));
    end
  endtask

  // Chroma rows of a 4:2:0 luma row: what is taken, and near and far after it
  task automatic check_chroma(int p, itb_uprow_t r, longint x, longint y);
    longint n, f, top, bottom, j, pair, kmax, need, near_row, far_row, start, skip;
    itb_rdseg_t c;
    longint offset;
    bit whole;
    bit split;
    bit wide;
    bit fill;
    int hold_rows;
    int near_index;
    int far_index;
    top = longint'(cur_job.src1.y) / 2;
    bottom = (longint'(cur_job.src1.y) + cur_job.src1.h - 1) / 2;
    n = y / 2;
    f = y[0] ? n + 1 : n - 1;
    if (f < top) f = top;
    if (f > bottom) f = bottom;
    kmax = (longint'(cur_job.src1.x) + cur_job.src1.w - 1) / 2;
    need = (x + r.px) / 2;
    if (longint'(r.c_pairs) != (need > kmax ? kmax : need) - x / 2 + 1 || r.c_rep_r != (need > kmax))
      fail($sformatf(
           "4:2:0 pairs %0d rep %0d at column %0d of %0d px", r.c_pairs, r.c_rep_r, x, r.px));
    if (r.odd != x[0]) fail("4:2:0 odd flag");

    // A row that wraps inside the tile row holds chroma from the rect's left pair.
    // Wider rects split the row, and every piece takes chroma for its own pairs.
    // Rotation and serialized tiles split rects above TILE_SPLIT_PX already.
    wide  = cur_job.src1.w > (row_slice[p] ? ROW_MAX_PX : TILE_SPLIT_PX);
    whole = cur_job.repeat_en && (r.loop.en || r.more) && !wide;
    split = cur_job.repeat_en && (r.more || in_row[p]) && wide;
    start = whole ? longint'(cur_job.src1.x) / 2 : x / 2;
    skip  = in_row[p] ? 0 : x / 2 - start;

    // The tail of a split row takes its lead's rows again for its own pairs and
    // holds them behind the lead's pairs
    fill  = split && in_row[p];
    if (fill)
      skip = ((lead_pairs[p] + 2 * CHROMA_FILL_ALIGN - 1) / CHROMA_FILL_ALIGN) * CHROMA_FILL_ALIGN;
    if (longint'(r.c_skip) != skip)
      fail($sformatf("4:2:0 pair skip %0d at column %0d, expected %0d", r.c_skip, x, skip));
    if (r.c_fill != fill) fail($sformatf("4:2:0 fill flag %0d at column %0d", r.c_fill, x));
    if (in_row[p] && !split && r.c_take != 0) fail("a later piece of a wrapped row takes chroma");
    if (fill && r.c_take != lead_rows[p].size()) fail("the tail of a split row takes other rows");
    if (fill && (r.c_near != lead_near[p] || r.c_far != lead_far[p]))
      fail("the tail of a split row reads other held rows than its lead");
    if (whole && !r.loop.en && !in_row[p]) wide_leads++;
    if (in_row[p] && !split) wide_pieces++;
    if (in_row[p] && split) split_pieces++;
    if (!in_row[p]) begin
      lead_rows[p].delete();
      lead_pairs[p] = r.c_pairs;
      lead_near[p]  = r.c_near;
      lead_far[p]   = r.c_far;
    end
    hold_rows = (bottom - top < 3) ? 3 : 2;
    for (int k = 0; k < r.c_take; k++) begin
      if (chroma_q[p].size() == 0) begin
        fail($sformatf("tile %0d slot %0d takes a chroma row that was not read", row_tile[p], p));
        return;
      end
      c = chroma_q[p].pop_front();
      tile_beats[p] += (longint'(c.addr[4:0]) + c.bytes + 31) / 32;
      offset = longint'(c.addr) - longint'(cur_job.src1.base1);
      j = offset / longint'(cur_job.src1.stride1);
      pair = (offset % longint'(cur_job.src1.stride1)) / 2;
      if (pair != start)
        fail($sformatf("chroma row %0d starts at pair %0d, expected %0d", j, pair, start));
      if (longint'(c.bytes) != 2 * ((fill ? 0 : skip) + longint'(r.c_pairs)))
        fail("chroma segment bytes");
      if (longint'(k == 0 ? r.c_offset : r.c_offset_next) != longint'(c.addr[4:0]))
        fail("chroma offset field differs from its segment");
      if (j < top || j > bottom) fail($sformatf("chroma row %0d outside the rect's rows", j));
      if (taken[p].exists(j) && !cur_job.repeat_en)
        fail($sformatf("tile %0d slot %0d reads chroma row %0d twice", row_tile[p], p, j));
      if (fill) begin
        if (k >= lead_rows[p].size() || lead_rows[p][k] != j)
          fail($sformatf("tail of a split row takes chroma row %0d its lead did not", j));
        continue;
      end
      if (split) lead_rows[p].push_back(j);
      if (taken[p].exists(j) && bottom - top < 3)
        fail($sformatf(
             "tile %0d slot %0d takes chroma row %0d of a short rect again", row_tile[p], p, j));
      taken[p][j] = 1;
      held[p].push_back(j);
      if (held[p].size() > hold_rows) void'(held[p].pop_front());
    end
    if (r.c_near >= held[p].size() || r.c_far >= held[p].size()) begin
      fail($sformatf(
           "near age %0d or far age %0d past the %0d rows held", r.c_near, r.c_far, held[p].size()
           ));
      return;
    end
    near_index = held[p].size() - 1 - int'(r.c_near);
    far_index = held[p].size() - 1 - int'(r.c_far);
    near_row = held[p][near_index];
    far_row = held[p][far_index];
    if (near_row != n || far_row != f)
      fail($sformatf(
           "tile %0d luma row %0d: near %0d far %0d, expected %0d and %0d",
           row_tile[p],
           y,
           near_row,
           far_row,
           n,
           f
           ));
  endtask

  // Unpack rows of each slot waiting for their read segments
  itb_uprow_t pending[PIPES][$];

  function automatic bit row_ready_to_check(int p, itb_uprow_t r);
    // The first row of a tile also waits for the tile's commands, which the
    // units may take later than the rows
    if (r.first && p < 2 && (tile_q.size() == 0 || sc_q[p].size() == 0)) return 0;
    if (r.first && p == 2 && mask_q.size() == 0) return 0;
    if (r.solid) return 1;
    if (seg_q[p].size() == 0) return 0;
    if (cur_job.src1.fmt == FMT_YUV420_2P && chroma_q[p].size() < r.c_take) return 0;
    return 1;
  endfunction

  task automatic process_row(int p, itb_uprow_t row);
    itb_uprow_t r;
    itb_rdseg_t s;
    itb_sccmd_t c;
    longint x, y, got_bytes, want_bytes;
    r = row;
    if ($test$plusargs("trace"))
      $display(
          "%0t row %0d off %0d px %0d take %0d near %0d far %0d co %0d %0d first %0d last %0d",
          $time,
          p,
          r.offset,
          r.px,
          r.c_take,
          r.c_near,
          r.c_far,
          r.c_offset,
          r.c_offset_next,
          r.first,
          r.last
      );
    if (r.first && p < 2) begin
      held[p].delete();
      taken[p].delete();
      if (tile_q.size() == 0) begin
        fail("rows without a packer command");
      end else begin
        tile_id++;
        row_tile[p] = tile_id;
        row_slice[p] = slice_q.pop_front();
        cur_expect[p] =
            tile_expect(cur_job, tile_q.pop_front(), row_slice[p] && cur_job.mode == MODE_VFLIP);
      end
      if (sc_q[p].size() == 0) begin
        fail("row without a scaler command");
      end else begin
        c = sc_q[p].pop_front();
        if (longint'(c.in_w) != cur_expect[p].in_w || longint'(c.in_h) != cur_expect[p].in_h)
          fail($sformatf(
               "tile %0d scaler input %0dx%0d, expected %0dx%0d",
               tile_id,
               c.in_w,
               c.in_h,
               cur_expect[p].in_w,
               cur_expect[p].in_h
               ));
        if (longint'(c.h_phase) != cur_expect[p].h_phase ||
                  longint'(c.v_phase) != cur_expect[p].v_phase)
          fail($sformatf(
               "tile %0d phases %h %h, expected %h %h",
               tile_id,
               c.h_phase,
               c.v_phase,
               cur_expect[p].h_phase,
               cur_expect[p].v_phase
               ));
      end
    end
    if (r.first && p == 2) begin
      if (mask_q.size() == 0) fail("mask rows without a packer command");
      else cur_expect[2] = mask_expect(cur_job, mask_q.pop_front());
      row_tile[2] = tile_id;
    end
    if (p == 2 && !r.solid) begin
      if (seg_q[2].size() == 0) begin
        fail("mask row without a read segment");
      end else begin
        s = seg_q[2].pop_front();
        if (r.offset != s.addr[4:0]) fail("mask row offset differs from its segment");
        decode(cur_job.mask, s, r, x, y);
        tile_ys[2].push_back(y);
        for (longint k = 0; k < r.px; k++) row_xs[2].push_back(x + k);
        repeat (r.rep_r) row_xs[2].push_back(x + r.px - 1);
        if (longint'(s.bytes) != seg_bytes(cur_job.mask.fmt, x, r.px, r))
          fail($sformatf("mask segment of %0d px has %0d bytes", r.px, s.bytes));
        tile_beats[2] += (longint'(s.addr[4:0]) + s.bytes + 31) / 32;
        close_row(2, cur_expect[2]);
      end
      if (r.last) close_tile(2, cur_expect[2]);
    end
    if (p < 2 && !r.solid) begin
      if (seg_q[p].size() == 0) begin
        fail($sformatf("slot %0d row without a read segment", p));
      end else begin
        s = seg_q[p].pop_front();
        if (r.offset != s.addr[4:0]) fail("row offset differs from its segment");
        decode(cur_job.src1, s, r, x, y);
        if (!in_row[p]) tile_ys[p].push_back(y);
        if (!in_row[p]) repeat (r.rep_l) row_xs[p].push_back(x);
        if (r.loop.en) begin
          if (r.more || r.rep_l != 0 || r.rep_r != 0 || longint'(r.loop.skip) >= r.px)
            fail($sformatf("tile %0d slot %0d looped row fields", tile_id, p));
          for (longint k = 0; k < r.loop.px; k++)
          row_xs[p].push_back(x + (longint'(r.loop.skip) + k) % longint'(r.px));
        end else begin
          for (longint k = 0; k < r.px; k++) row_xs[p].push_back(x + k);
        end
        if (!r.more) repeat (r.rep_r) row_xs[p].push_back(x + r.px - 1);
        got_bytes  = s.bytes;
        want_bytes = seg_bytes(cur_job.src1.fmt, x, r.px, r);
        if (got_bytes != want_bytes)
          fail($sformatf(
               "tile %0d slot %0d segment at column %0d of %0d px has %0d bytes, expected %0d",
               tile_id,
               p,
               x,
               r.px,
               got_bytes,
               want_bytes
               ));
        tile_beats[p] += (longint'(s.addr[4:0]) + got_bytes + 31) / 32;
        tile_px[p] += r.px;
        if (cur_job.src1.fmt == FMT_YUV422) begin
          longint xb, kmax, need;
          xb   = x + r.px;
          kmax = (longint'(cur_job.src1.x) + cur_job.src1.w - 1) / 2;
          need = xb / 2;
          if (r.odd != x[0]) fail("odd flag");
          if (longint'(r.c_pairs) != (need > kmax ? kmax : need) - x / 2 + 1 ||
                    r.c_rep_r != (need > kmax))
            fail($sformatf(
                 "pairs %0d rep %0d at column %0d of %0d px", r.c_pairs, r.c_rep_r, x, r.px));
        end
        if (cur_job.src1.fmt == FMT_YUV420_2P) check_chroma(p, r, x, y);
        in_row[p] = r.more;
        if (!r.more) close_row(p, cur_expect[p]);
      end
    end
    if (r.last && p < 2 && !r.solid) close_tile(p, cur_expect[p]);
  endtask

  int plan_tiles = 0;
  int charge_tile_errors = 0;
  int charge_job_errors = 0;

  always @(posedge clk) begin
    longint want_written, tile_px_written;
    if (rst_n) begin
      // Read segments in stream order
      if (rdseg_valid && $test$plusargs("trace"))
        $display(
            "%0t seg stream %0d addr %h bytes %0d", $time, rdseg.stream, rdseg.addr, rdseg.bytes
        );
      if (rdseg_valid) begin
        job_read += ((longint'(rdseg.addr[4:0]) + rdseg.bytes + 31) / 32) * 32;
        case (rdseg.stream)
          STR_P1_Y: seg_q[0].push_back(rdseg);
          STR_P2_Y: seg_q[1].push_back(rdseg);
          STR_MASK: seg_q[2].push_back(rdseg);
          STR_P1_C: chroma_q[0].push_back(rdseg);
          STR_P2_C: chroma_q[1].push_back(rdseg);
          default:  fail($sformatf("segment on stream %0d", rdseg.stream));
        endcase
        if (rdseg.bytes == 0 || rdseg.bytes > 4096)
          fail($sformatf("segment of %0d bytes", rdseg.bytes));
      end

      // Tile commands
      for (int p = 0; p < 2; p++) begin
        if (sccmd_valid[p] && sccmd_ready[p]) sc_q[p].push_back(sccmd[p]);
        if (rotcmd_valid[p] && rotcmd_ready[p]) cur_slice = rotcmd[p].pass;
      end
      if (packcmd_valid && packcmd_ready && packcmd.fence) fence_q.push_back(packcmd.tag);
      if (packcmd_valid && packcmd_ready && !packcmd.eoj && !packcmd.fence) begin
        tile_q.push_back(packcmd);
        if (!job_packed) first_pack = packcmd;
        job_packed = 1'b1;
        slice_q.push_back(cur_slice);
        if (cur_slice && longint'(packcmd.h) > slice_rows_seen)
          slice_rows_seen = longint'(packcmd.h);
        check_pack(packcmd);
        if (check_cols) note_column(packcmd);
        if (cur_job.mask_en && !cur_job.mask.solid) mask_q.push_back(packcmd);
        job_written += tile_written(cur_job, packcmd, tile_px_written);
        mark_written(packcmd);
      end

      // Destination part of each tile's charge, as the plan leaves the front end
      if (dut.tile_valid && !dut.tile_pack.eoj && !dut.tile_pack.fence) begin
        want_written = tile_written(cur_job, dut.tile_pack, tile_px_written);
        plan_tiles++;
        if (longint'(dut.tile_bytes) != want_written) begin
          charge_tile_errors++;
          fail($sformatf(
               "job %s tile at (%0d, %0d) size %0dx%0d charged %0d destination bytes, expected %0d",
               cur_name,
               dut.tile_pack.x0,
               dut.tile_pack.y0,
               dut.tile_pack.w,
               dut.tile_pack.h,
               dut.tile_bytes,
               want_written
               ));
        end
      end

      // Rows wait until their segments have been seen, because the read
      // segments of a 4:2:0 row trail its unpack row by the chroma segments
      for (int p = 0; p < PIPES; p++) begin
        if (uprow_valid[p] && uprow_ready[p]) pending[p].push_back(uprow[p]);
        while (pending[p].size() != 0 && row_ready_to_check(
            p, pending[p][0]
        ))
        process_row(p, pending[p].pop_front());
      end
      if (walk_done_valid) done_count++;
      if (charge_valid) job_charged += charge.bytes;
    end
  end

  // Column grid of slice jobs. The columns are worked out here as a plain
  // partition of the window on the grid of TW pixels through the first
  // 128-byte line start at or left of the window (at or right of it when the
  // walk runs right to left), after which the last two columns are fixed up:
  // a last column narrower than TW / 2 joins the one before if both fit in
  // TW, or else takes TW / 2 from it if that leaves it at least as wide as
  // the last column. The fix-up applies only where TW / 2 is whole lines.
  bit     check_cols;
  longint col_seen          [longint];
  int     column_jobs = 0;
  int     column_fixups = 0;

  task automatic note_column(itb_packcmd_t p);
    longint first, last;
    first = longint'(p.x0) + ((cur_job.dst.fmt inside {FMT_YUV422, FMT_YUV420_2P}) ? p.x0[0] : 0);
    last  = longint'(p.x0) + longint'(p.w);
    if (col_seen.exists(first) && col_seen[first] != last)
      fail($sformatf("column from %0d ends at %0d and at %0d", first, col_seen[first], last));
    col_seen[first] = last;
  endtask

  // A destination pixel x starts a 128-byte line
  function automatic bit line_start(itb_surf_t d, longint x);
    longint bytes;
    bytes = bits_per_px(d.fmt) / 8;
    return (longint'(d.base[6:0]) + x * bytes) % 128 == 0;
  endfunction

  function automatic longint line_pixels(itb_fmt_e fmt);
    return (bits_per_px(fmt) == 24) ? 128 : 1024 / bits_per_px(fmt);
  endfunction

  task automatic check_columns(string name);
    longint x0, x1, tw, half, anchor, grid_edge, a, r, lines;
    longint cols[$];
    bit back;
    x0 = longint'(cur_job.dst.x);
    x1 = longint'(cur_job.dst.x) + longint'(cur_job.dst.w);
    if (x1 > longint'(cur_job.dst.surf_w)) x1 = longint'(cur_job.dst.surf_w);
    if (cur_job.clip_en[0]) begin
      if (longint'(cur_job.clip[0].x0) > x0) x0 = longint'(cur_job.clip[0].x0);
      if (longint'(cur_job.clip[0].x1) < x1) x1 = longint'(cur_job.clip[0].x1);
    end
    back = cur_job.overlap.same[0] && cur_job.dst.x > cur_job.src1.x;
    tw = (cur_job.dst.fmt inside {FMT_YUV422, FMT_YUV420_2P}) ? 256 : 512;
    half = tw / 2;
    lines = line_pixels(cur_job.dst.fmt);

    // Plain grid partition, edges listed left to right
    if (!back) begin
      anchor = x0;
      while (!line_start(cur_job.dst, anchor)) anchor--;
      cols.push_back(x0);
      for (grid_edge = anchor + tw; grid_edge < x1; grid_edge += tw) cols.push_back(grid_edge);
      cols.push_back(x1);
    end else begin
      anchor = x1;
      while (!line_start(cur_job.dst, anchor)) anchor++;
      cols.push_back(x1);
      for (grid_edge = anchor - tw; grid_edge > x0; grid_edge -= tw) cols.push_front(grid_edge);
      cols.push_front(x0);
    end

    // Fix-up at the far end: cols holds the edges, the far end is the right
    // end forward and the left end backward
    if (cols.size() >= 3 && half % lines == 0) begin
      if (!back) begin
        a = cols[cols.size()-2] - cols[cols.size()-3];
        r = cols[cols.size()-1] - cols[cols.size()-2];
        if (r < half) begin
          column_fixups++;
          if (a + r <= tw) cols.delete(cols.size() - 2);
          else if (a - half >= r) cols[cols.size()-2] -= half;
        end
      end else begin
        r = cols[1] - cols[0];
        a = cols[2] - cols[1];
        if (r < half) begin
          column_fixups++;
          if (a + r <= tw) cols.delete(1);
          else if (a - half >= r) cols[1] += half;
        end
      end
    end

    // Every column is checked against the computed edges, the line grid and its width
    if (col_seen.size() != cols.size() - 1)
      fail($sformatf("job %s has %0d columns, expected %0d", name, col_seen.size(), cols.size() - 1
           ));
    for (int k = 0; k + 1 < cols.size(); k++) begin
      if (!col_seen.exists(cols[k]) || col_seen[cols[k]] != cols[k+1]) begin
        fail($sformatf("job %s: expected a column from %0d to %0d", name, cols[k], cols[k+1]));
        continue;
      end
      if (cols[k+1] - cols[k] > tw)
        fail($sformatf("job %s: column at %0d wider than %0d", name, cols[k], tw));
      if (k != 0 && !line_start(cur_job.dst, cols[k]))
        fail($sformatf("job %s: column edge %0d is not on a 128-byte line", name, cols[k]));
      if (half % lines == 0 && cols.size() > 2 &&
          (cols[k+1] - cols[k] <= half / 2 || cols[k+1] - cols[k] + lines <= half))
        fail($sformatf("job %s: column from %0d to %0d is narrow", name, cols[k], cols[k+1]));
    end
    column_jobs++;
  endtask

  // Surfaces and jobs
  function automatic itb_surf_t surface(itb_fmt_e fmt, int sw, int sh, int stride, int x, int y,
                                        int w, int h);
    itb_surf_t s;
    s = '0;
    s.base = 40'h10_0000;
    s.base1 = 40'h40_0000;
    s.stride1 = 16'(((stride + 1) / 2) * 2 + 6);
    s.fmt = fmt;
    s.swizzle = 8'hE4;
    s.stride = 16'(stride);
    s.surf_w = 14'(sw);
    s.surf_h = 14'(sh);
    s.x = 14'(x);
    s.y = 14'(y);
    s.w = 14'(w);
    s.h = 14'(h);
    return s;
  endfunction

  function automatic itb_axis_step_t axis(logic [31:0] step, bit poly);
    itb_axis_step_t a;
    a.step = STEP_W'(step);
    a.inv  = 32'((64'h1 << 48) / step);
    a.poly = poly;
    return a;
  endfunction

  int job_count = 0;
  bit job_packed;
  itb_packcmd_t first_pack;
  longint job_read = 0;
  longint job_written = 0;
  longint job_charged = 0;

  // Destination pixel written by a job: inside the window and, with any
  // clip enabled, inside at least one enabled clip rect
  function automatic bit dst_written(itb_job_t j, longint x, longint y);
    longint x1, y1;
    x1 = longint'(j.dst.x) + longint'(j.dst.w);
    y1 = longint'(j.dst.y) + longint'(j.dst.h);
    if (x1 > longint'(j.dst.surf_w)) x1 = longint'(j.dst.surf_w);
    if (y1 > longint'(j.dst.surf_h)) y1 = longint'(j.dst.surf_h);
    if (x < longint'(j.dst.x) || x >= x1 || y < longint'(j.dst.y) || y >= y1) return 0;
    if (j.clip_en == '0) return 1;
    for (int k = 0; k < 4; k++) begin
      if (j.clip_en[k] && x >= longint'(j.clip[k].x0) && x < longint'(j.clip[k].x1) &&
          y >= longint'(j.clip[k].y0) && y < longint'(j.clip[k].y1))
        return 1;
    end
    return 0;
  endfunction

  // Columns and first row of a packer tile, without the extra chroma column
  function automatic void tile_span(itb_job_t j, itb_packcmd_t p, output longint first,
                                    output longint last, output longint top);
    first = longint'(p.x0) + ((j.dst.fmt inside {FMT_YUV422, FMT_YUV420_2P}) ? longint'(p.x0[0]) : 0);
    last = longint'(p.x0) + longint'(p.w);
    top = p.yrev ? longint'(p.y0) - longint'(p.h) + 1 : longint'(p.y0);
  endfunction

  function automatic bit quad_written(itb_job_t j, longint x, longint y);
    return dst_written(j, x, y) && dst_written(j, x + 1, y) && dst_written(j, x, y + 1) &&
        dst_written(j, x + 1, y + 1);
  endfunction

  // Destination bytes the packer writes for a tile, pixel by pixel, and its
  // written pixels. A 4:2:0 quad adds its chroma pair when all four of its
  // pixels are written.
  function automatic longint tile_written(itb_job_t j, itb_packcmd_t p, output longint px);
    longint first, last, top, bottom, quads;
    bit corner;
    tile_span(j, p, first, last, top);
    bottom = top + longint'(p.h);
    px = 0;
    quads = 0;
    for (longint y = top; y < bottom; y++) begin
      for (longint x = first; x < last; x++) begin
        if (!dst_written(j, x, y)) continue;
        px++;
        corner = j.dst.fmt == FMT_YUV420_2P && x % 2 == 0 && y % 2 == 0;
        if (corner && x + 1 < last && y + 1 < bottom && quad_written(j, x, y)) quads++;
      end
    end
    return px * (bits_per_px(j.dst.fmt) / 8) + 2 * quads;
  endfunction

  // Written pixels of the packer tiles so far, each of which must be new
  bit px_seen[longint];

  task automatic mark_written(itb_packcmd_t p);
    longint first, last, top, key;
    int twice;
    tile_span(cur_job, p, first, last, top);
    twice = 0;
    for (longint y = top; y < top + longint'(p.h); y++) begin
      for (longint x = first; x < last; x++) begin
        if (!dst_written(cur_job, x, y)) continue;
        key = (y << COORD_W) + x;
        if (px_seen.exists(key)) twice++;
        px_seen[key] = 1'b1;
      end
    end
    if (twice != 0)
      fail($sformatf(
           "job %s tile at (%0d, %0d) size %0dx%0d writes %0d pixels again",
           cur_name,
           p.x0,
           p.y0,
           p.w,
           p.h,
           twice
           ));
  endtask

  // Pixels a job writes, counted over its window
  function automatic longint job_pixels(itb_job_t j);
    longint n;
    n = 0;
    for (longint y = longint'(j.dst.y); y < longint'(j.dst.y) + longint'(j.dst.h); y++)
    for (longint x = longint'(j.dst.x); x < longint'(j.dst.x) + longint'(j.dst.w); x++)
    if (dst_written(j, x, y)) n++;
    return n;
  endfunction

  // Read bytes per pixel of a source: sub-byte formats count one, 4:2:0 two
  function automatic int read_load(itb_fmt_e fmt);
    if (fmt == FMT_YUV420_2P) return 2;
    if (bits_per_px(fmt) < 8) return 1;
    return bits_per_px(fmt) / 8;
  endfunction

  // Slice rows of an unscaled single-source job without REPEAT whose window is
  // its whole destination rect: the most rows, up to eight, for which a row of 512 (or
  // 256 for a rect at most 256 wide) pixels at the read load plus 186 bytes of
  // partial beats stays within 16 KB, and one row above a load of 16
  function automatic int spec_slice_rows(itb_job_t j);
    int load, width, rows;
    load = read_load(j.src1.fmt);
    if (j.mask_en && !j.mask.solid) load += read_load(j.mask.fmt);
    if (load > 16) return 1;
    width = (j.dst.w <= 256) ? 256 : 512;
    rows  = 8;
    while (rows > 1 && rows * (width * load + 186) > 16384) rows--;
    return rows;
  endfunction

  task automatic run_job(
      itb_surf_t src, int dw, int dh, itb_mode_e mode, logic [31:0] hstep, logic [31:0] vstep,
      bit poly, bit wrap, string name, itb_fmt_e dst_fmt = FMT_ARGB8888, int dx = 0, int dy = 0,
      itb_fmt_e mask_fmt = FMT_A8, int mask_w = 0, int mask_h = 0, bit serial = 0,
      bit same_base = 0, int empty = 0, int abort_after = -1, bit same_queue = 0,
      bit check_rows = 0, bit src2_off = 0, int dst_offset = 0, int clip_left = 0,
      int clip_right = 0, bit columns = 0, logic [3:0] clip_en = '0, itb_rect_t [3:0] clip = '0);
    itb_job_t j;
    int tiles_before;
    int waited;
    logic [31:0] largest;
    j = '0;
    j.tag.queue = 4'(job_count % QUEUES);
    j.tag.parity = 1'b0;
    // The next job of the last job's queue, with the tag parity toggled
    if (same_queue) begin
      j.tag.queue  = cur_job.tag.queue;
      j.tag.parity = !cur_job.tag.parity;
    end
    j.src1 = src;
    j.dst = surface(dst_fmt, dx + dw + 8, dy + dh + 8, (dx + dw + 8) * 4, dx, dy, dw, dh);
    j.dst.base = 40'h80_0000 + 40'(dst_offset);
    j.opkind = OP_BLEND;
    j.pd = PD_SRC;
    j.mode = mode;
    j.src1_en = 1'b1;
    j.repeat_en = wrap;
    if (mask_w != 0) begin
      j.mask_en = 1'b1;
      j.mask = surface(mask_fmt, mask_w + 9, mask_h + 2, (mask_w + 9 + 7) / 8 * 8 + 13, 5, 1,
                       mask_w, mask_h);
      j.mask.base = 40'h60_0003;
    end
    j.s1_h = axis(hstep, poly);
    j.s1_v = axis(vstep, poly);
    j.s2_h = axis(STEP_ONE, 1'b0);
    j.s2_v = axis(STEP_ONE, 1'b0);

    // A second source that is described but not enabled, which must add
    // nothing to the read load
    if (src2_off) begin
      j.src2 = surface(FMT_ARGB8888, 64, 64, 256, 0, 0, 64, 64);
      j.src2.base = 40'h50_0000;
    end

    // A flagged job on another base is never a translation, so it runs serialized
    if (serial) begin
      j.overlap.source = 2'b01;
      j.overlap.chroma = {1'b0, src.fmt == FMT_YUV420_2P || dst_fmt == FMT_YUV420_2P};
      if (same_base) begin
        // A source rect row longer than the shared stride would run into the
        // next row, and the row check would then decode its bytes as the next
        // row's, so the stride grows to hold it
        if ((int'(src.x) + int'(src.w)) * bits_per_px(src.fmt) > 8 * int'(j.dst.stride)) begin
          j.dst.stride =
              STRIDE_W'(((int'(src.x) + int'(src.w)) * bits_per_px(src.fmt) + 31) / 32 * 4);
        end
        j.src1.base = j.dst.base;
        j.src1.stride = j.dst.stride;
        j.overlap.same = 2'b01;
      end
    end
    largest = (hstep > vstep) ? hstep : vstep;
    cur_serial = serial && !(same_base && mode == MODE_IDENTITY && largest == STEP_ONE &&
                             bits_per_px(src.fmt) == bits_per_px(dst_fmt) &&
        src.fmt != FMT_YUV420_2P && dst_fmt != FMT_YUV420_2P);
    if (largest <= STEP_ONE) cur_side = 32;
    else if (largest <= 32'h0200_0000) cur_side = 16;
    else if (largest <= 32'h0400_0000) cur_side = 8;
    else if (largest <= 32'h0800_0000) cur_side = 4;
    else cur_side = 2;
    if (wrap) cur_side = cur_side / 2;
    if (cur_side < 2 && dst_fmt inside {FMT_YUV422, FMT_YUV420_2P}) cur_side = 2;

    j.clip_en = clip_en;
    j.clip = clip;

    // Zero-area windows: no width, no height, a rect beyond the surface, a
    // clip beside the rect. Kind 5 is no zero-area window but a clip that starts
    // three pairs into the rect.
    case (empty)
      1: j.dst.w = '0;
      2: j.dst.h = '0;
      3: j.dst.x = j.dst.surf_w + 14'd2;
      4: begin
        j.clip_en = 4'b0001;
        j.clip[0] = '{x0: j.dst.x + j.dst.w, y0: '0, x1: j.dst.surf_w, y1: j.dst.surf_h};
      end
      5: begin
        j.clip_en = 4'b0001;
        j.clip[0] = '{x0: j.dst.x + 14'd6, y0: '0, x1: j.dst.surf_w, y1: j.dst.surf_h};
      end
      default: ;
    endcase
    if (clip_left != 0 || clip_right != 0) begin
      j.clip_en = 4'b0001;
      j.clip[0] = '{
          x0: j.dst.x + 14'(clip_left),
          y0: '0,
          x1: j.dst.x + j.dst.w - 14'(clip_right),
          y1: j.dst.surf_h
      };
    end

    // Near corner of the box around the enabled clips, where a serialized
    // tile may start off the grid
    cur_clip_x0 = -1;
    cur_clip_y0 = -1;
    for (int k = 0; k < 4; k++) begin
      if (j.clip_en[k] && (cur_clip_x0 < 0 || longint'(j.clip[k].x0) < cur_clip_x0))
        cur_clip_x0 = longint'(j.clip[k].x0);
      if (j.clip_en[k] && (cur_clip_y0 < 0 || longint'(j.clip[k].y0) < cur_clip_y0))
        cur_clip_y0 = longint'(j.clip[k].y0);
    end
    job_count++;
    cur_job  = j;
    cur_name = name;
    px_seen.delete();
    job_packed = 1'b0;
    check_cols = columns;
    col_seen.delete();
    done_count = 0;
    job_read = 0;
    job_written = 0;
    job_charged = 0;
    slice_rows_seen = 0;
    @(negedge clk);
    job_valid = 1'b1;
    job = j;
    while (!job_ready) @(negedge clk);
    @(negedge clk);
    job_valid = 1'b0;
    waited = 0;
    tiles_before = tiles_after_abort;
    while (done_count == 0 && waited < 400000) begin
      if (waited == abort_after) aborted[{j.tag.queue, j.tag.parity}] = 1'b1;
      @(negedge clk);
      waited++;
    end
    if (done_count == 0) fail($sformatf("job %s never finished", name));
    if (tiles_after_abort - tiles_before > 1)
      fail($sformatf(
           "job %s went on for %0d tiles after its abort", name, tiles_after_abort - tiles_before));
    if (empty inside {[1 : 4]} && (job_read != 0 || job_written != 0 || tile_q.size() != 0))
      fail($sformatf("empty job %s read %0d and wrote %0d bytes", name, job_read, job_written));
    repeat (20) @(negedge clk);
    aborted = '0;
    if (check_rows && slice_rows_seen != spec_slice_rows(j))
      fail($sformatf(
           "job %s slices of %0d rows, expected %0d", name, slice_rows_seen, spec_slice_rows(j)));
    if (abort_after < 0 && px_seen.size() != job_pixels(j))
      fail($sformatf("job %s wrote %0d pixels, expected %0d", name, px_seen.size(), job_pixels(j)));
    if (job_charged != job_read + job_written) begin
      charge_job_errors++;
      fail($sformatf(
           "job %s charged %0d bytes, moved %0d read and %0d written",
           name,
           job_charged,
           job_read,
           job_written
           ));
    end
    for (int p = 0; p < PIPES; p++) begin
      if (seg_q[p].size() != 0)
        fail($sformatf("job %s left %0d segments on slot %0d", name, seg_q[p].size(), p));
      if (pending[p].size() != 0)
        fail($sformatf("job %s left %0d rows unchecked", name, pending[p].size()));
      pending[p].delete();
      seg_q[p].delete();
      mask_q.delete();
      if (p < 2 && chroma_q[p].size() != 0)
        fail($sformatf("job %s left %0d chroma segments", name, chroma_q[p].size()));
      if (p < 2) chroma_q[p].delete();
      row_xs[p].delete();
      tile_ys[p].delete();
      in_row[p] = 0;
    end
    if (columns) check_columns(name);
    check_cols = 0;
    $display("job %-28s tiles %0d rows %0d errors %0d", name, tiles_checked, rows_checked, errors);
  endtask

  // Clip jobs: walks, and rect sets built on eighths of the window
  typedef enum int {
    CLIP_SLICE,
    CLIP_ROT90,
    CLIP_BACK,
    CLIP_SERIAL
  } clip_walk_e;

  localparam int COORD_TOP = (1 << COORD_W) - 1;
  int clip_back_jobs = 0;

  function automatic itb_rect_t make_rect(int x0, int y0, int x1, int y1);
    itb_rect_t r;
    r.x0 = COORD_W'((x0 < 0) ? 0 : (x0 > COORD_TOP) ? COORD_TOP : x0);
    r.y0 = COORD_W'((y0 < 0) ? 0 : (y0 > COORD_TOP) ? COORD_TOP : y0);
    r.x1 = COORD_W'((x1 < 0) ? 0 : (x1 > COORD_TOP) ? COORD_TOP : x1);
    r.y1 = COORD_W'((y1 < 0) ? 0 : (y1 > COORD_TOP) ? COORD_TOP : y1);
    return r;
  endfunction

  // Even edges where the destination needs them, rounded down
  function automatic itb_rect_t even_rect(itb_rect_t r, bit pair, bit quad);
    if (pair) begin
      r.x0[0] = 1'b0;
      r.x1[0] = 1'b0;
    end
    if (quad) begin
      r.y0[0] = 1'b0;
      r.y1[0] = 1'b0;
    end
    return r;
  endfunction

  function automatic int eighth(int origin, int size, int k);
    return origin + size * k / 8;
  endfunction

  task automatic clip_shape(int shape, int dx, int dy, int dw, int dh, output string name,
                            output logic [3:0] en, output itb_rect_t [3:0] r);
    int ex[9], ey[9];
    for (int k = 0; k <= 8; k++) begin
      ex[k] = eighth(dx, dw, k);
      ey[k] = eighth(dy, dh, k);
    end
    r = '0;
    case (shape)
      0: begin
        name = "gap";
        en   = 4'b0011;
        r[0] = make_rect(ex[0], ey[0], ex[2], ey[8]);
        r[1] = make_rect(ex[6], ey[0], ex[8], ey[8]);
      end
      1: begin
        name = "overlap";
        en   = 4'b0011;
        r[0] = make_rect(ex[1], ey[1], ex[5], ey[5]);
        r[1] = make_rect(ex[3], ey[3], ex[7], ey[7]);
      end
      2: begin
        name = "nested";
        en   = 4'b0111;
        r[0] = make_rect(ex[1], ey[0], ex[7], ey[8]);
        r[1] = make_rect(ex[2], ey[2], ex[5], ey[5]);
        r[2] = make_rect(ex[3], ey[3], ex[4], ey[4]);
      end
      3: begin
        name = "identical";
        en   = 4'b1101;
        r[0] = make_rect(ex[1], ey[1], ex[6], ey[7]);
        r[2] = r[0];
        r[3] = r[0];
      end
      4: begin
        name = "cross";
        en   = 4'b1111;
        r[0] = make_rect(ex[3], ey[0], ex[5], ey[5]);
        r[1] = make_rect(ex[3], ey[3], ex[5], ey[8]);
        r[2] = make_rect(ex[0], ey[3], ex[5], ey[5]);
        r[3] = make_rect(ex[3], ey[3], ex[8], ey[5]);
      end
      5: begin
        name = "corners";
        en   = 4'b0111;
        r[0] = make_rect(ex[0], ey[0], ex[3], ey[4]);
        r[1] = make_rect(ex[3], ey[4], ex[6], ey[8]);
        r[2] = make_rect(ex[6], ey[0], ex[8], ey[4]);
      end
      6: begin
        name = "outside";
        en   = 4'b1111;
        r[0] = make_rect(dx - 20, 0, ex[3], ey[4]);
        r[1] = make_rect(ex[5], ey[6], dx + dw + 40, dy + dh + 20);
        r[2] = make_rect(dx + dw + 10, ey[2], dx + dw + 30, ey[6]);
        r[3] = make_rect(ex[2], 0, ex[4], dy + dh + 100);
      end
      7: begin
        name = "all empty";
        en   = 4'b1111;
        r[0] = make_rect(ex[2], ey[2], ex[2], ey[6]);
        r[1] = make_rect(ex[5], ey[1], ex[3], ey[6]);
        r[2] = make_rect(ex[1], ey[4], ex[6], ey[4]);
        r[3] = make_rect(ex[1], ey[5], ex[6], ey[2]);
      end
      8: begin
        name = "empty and one";
        en   = 4'b0111;
        r[0] = make_rect(ex[1], ey[1], ex[4], ey[6]);
        r[1] = make_rect(ex[6], ey[2], ex[6], ey[7]);
        r[2] = make_rect(0, 0, 0, COORD_TOP);
      end
      9: begin
        name = "enables off";
        en   = 4'b0101;
        r[0] = make_rect(ex[1], ey[1], ex[4], ey[4]);
        r[1] = make_rect(0, 0, COORD_TOP, COORD_TOP);
        r[2] = make_rect(ex[5], ey[3], ex[7], ey[8]);
        r[3] = make_rect(16001, 9001, 3, 1);
      end
      10: begin
        name = "none enabled";
        en   = 4'b0000;
        r[0] = make_rect(ex[2], ey[2], ex[3], ey[3]);
        r[1] = make_rect(16001, 9001, 3, 1);
        r[2] = make_rect(0, 0, 1, 1);
        r[3] = make_rect(ex[4], ey[0], ex[4], ey[8]);
      end
      default: begin
        name = "band";
        en   = 4'b1000;
        r[0] = make_rect(1, 1, 1, 1);
        r[1] = make_rect(ex[2], ey[2], ex[3], ey[3]);
        r[3] = make_rect(ex[0], ey[2], ex[8], ey[6]);
      end
    endcase
  endtask

  // A clip job onto a destination rect at (dx, dy), from an ARGB8888 source
  // except when walking back, which needs a translation on the destination's
  // own plane. A YUV420_2P translation never walks back, so that walk is
  // serialized instead.
  task automatic run_clip_job(string name, itb_fmt_e fmt, clip_walk_e walk, int dx, int dy, int dw,
                              int dh, logic [3:0] en, itb_rect_t [3:0] clip);
    bit pair, quad;
    itb_surf_t src;
    int x1, y1, box_x1, box_y1;
    pair = fmt inside {FMT_YUV422, FMT_YUV420_2P};
    quad = fmt == FMT_YUV420_2P;
    for (int k = 0; k < 4; k++) if (en[k]) clip[k] = even_rect(clip[k], pair, quad);
    if (walk == CLIP_BACK && quad) walk = CLIP_SERIAL;
    case (walk)
      CLIP_ROT90: begin
        src = surface(FMT_ARGB8888, dh + 9, dw + 5, (dh + 9) * 4, 3, 1, dh, dw);
        run_job(src, dw, dh, MODE_ROT90, STEP_ONE, STEP_ONE, 0, 0, name, fmt, dx, dy, FMT_A8, 0, 0,
                0, 0, 0, -1, 0, 0, 0, 0, 0, 0, 0, en, clip);
      end
      CLIP_BACK: begin
        src = surface(fmt, dx + dw + 8, dy + dh + 8, (dx + dw + 8) * 4, dx - 2, dy - 2, dw, dh);
        run_job(src, dw, dh, MODE_IDENTITY, STEP_ONE, STEP_ONE, 0, 0, name, fmt, dx, dy, FMT_A8, 0,
                0, 1, 1, 0, -1, 0, 0, 0, 0, 0, 0, 0, en, clip);

        // The walk starts at the bottom right of the window cut by the clip box
        x1 = dx + dw;
        y1 = dy + dh;
        box_x1 = 0;
        box_y1 = 0;
        for (int k = 0; k < 4; k++) begin
          if (en[k] && int'(clip[k].x1) > box_x1) box_x1 = int'(clip[k].x1);
          if (en[k] && int'(clip[k].y1) > box_y1) box_y1 = int'(clip[k].y1);
        end
        if (en != '0 && box_x1 < x1) x1 = box_x1;
        if (en != '0 && box_y1 < y1) y1 = box_y1;
        if (job_packed && (int'(first_pack.x0) + int'(first_pack.w) != x1 ||
                           int'(first_pack.y0) + int'(first_pack.h) != y1))
          fail($sformatf(
               "job %s walks back from (%0d, %0d), not from (%0d, %0d)",
               name,
               int'(first_pack.x0) + int'(first_pack.w),
               int'(first_pack.y0) + int'(first_pack.h),
               x1,
               y1
               ));
        if (job_packed) clip_back_jobs++;
      end
      CLIP_SERIAL: begin
        src = surface(FMT_ARGB8888, 2 * dw + 9, 2 * dh + 5, (2 * dw + 9) * 4, 3, 1, 2 * dw, 2 * dh);
        run_job(src, dw, dh, MODE_IDENTITY, 32'h0200_0000, 32'h0200_0000, 0, 0, name, fmt, dx, dy,
                FMT_A8, 0, 0, 1, 0, 0, -1, 0, 0, 0, 0, 0, 0, 0, en, clip);
      end
      default: begin
        src = surface(FMT_ARGB8888, dw + 9, dh + 5, (dw + 9) * 4, 3, 1, dw, dh);
        run_job(src, dw, dh, MODE_IDENTITY, STEP_ONE, STEP_ONE, 0, 0, name, fmt, dx, dy, FMT_A8, 0,
                0, 0, 0, 0, -1, 0, 0, 0, 0, 0, 0, 0, en, clip);
      end
    endcase
  endtask

  initial begin
    itb_surf_t s;
    rst_n = 1'b0;
    aborted = '0;
    job_valid = 1'b0;
    job = '0;
    cur_job = '0;
    tile_id = 0;
    for (int p = 0; p < PIPES; p++) begin
      tile_beats[p] = 0;
      tile_px[p] = 0;
      in_row[p] = 0;
    end
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    // Byte formats at odd offsets, slice and tile modes
    s = surface(FMT_ARGB8888, 40, 30, 160, 3, 2, 16, 16);
    run_job(s, 100, 50, MODE_IDENTITY, STEP_ONE, STEP_ONE, 0, 0, "argb clamp");
    run_job(s, 100, 50, MODE_IDENTITY, STEP_ONE, STEP_ONE, 0, 1, "argb repeat");
    run_job(s, 60, 33, MODE_ROT90, STEP_ONE, STEP_ONE, 0, 1, "argb repeat rot90");
    run_job(s, 40, 30, MODE_VFLIP, STEP_ONE, STEP_ONE, 0, 1, "argb repeat vflip");
    run_job(s, 40, 30, MODE_IDENTITY, 32'h0200_0000, 32'h0200_0000, 0, 1, "argb repeat 2:1");
    run_job(surface(FMT_ARGB8888, 40, 30, 160, 0, 0, 5, 3), 40, 30, MODE_IDENTITY, 32'h0080_0000,
            32'h0080_0000, 0, 1, "argb repeat 1:2");
    run_job(surface(FMT_RGB888, 50, 20, 151, 7, 3, 29, 11), 64, 20, MODE_IDENTITY, STEP_ONE,
            STEP_ONE, 0, 0, "rgb888");
    run_job(surface(FMT_RGB565, 50, 20, 102, 5, 1, 33, 9), 48, 16, MODE_ROT270, STEP_ONE, STEP_ONE,
            0, 0, "rgb565 rot270");
    run_job(surface(FMT_CLUT8, 90, 20, 97, 13, 1, 61, 9), 70, 12, MODE_HMIRROR, STEP_ONE, STEP_ONE,
            0, 0, "clut8 mirror");

    // Full-width slices from an unaligned source, against the 16 KB tile limit
    run_job(surface(FMT_ARGB8888, 700, 30, 2812, 3, 1, 600, 20), 600, 20, MODE_IDENTITY, STEP_ONE,
            STEP_ONE, 0, 0, "wide slice");
    run_job(surface(FMT_RGB888, 700, 30, 2111, 5, 1, 600, 20), 600, 20, MODE_VFLIP, STEP_ONE,
            STEP_ONE, 0, 0, "wide slice rgb888 vflip");

    // Sub-byte formats at bit offsets, strides off the 32-byte grid
    run_job(surface(FMT_MONO1, 120, 20, 19, 3, 2, 37, 9), 60, 20, MODE_IDENTITY, STEP_ONE, STEP_ONE,
            0, 0, "mono1 offset");
    run_job(surface(FMT_MONO2, 120, 20, 35, 5, 2, 50, 9), 60, 20, MODE_ROT90, STEP_ONE, STEP_ONE, 0,
            0, "mono2 rot90");
    run_job(surface(FMT_MONO4, 120, 20, 61, 7, 1, 41, 9), 60, 20, MODE_IDENTITY, STEP_ONE, STEP_ONE,
            0, 1, "mono4 repeat");
    run_job(surface(FMT_A1, 120, 20, 17, 1, 1, 101, 9), 130, 12, MODE_IDENTITY, STEP_ONE, STEP_ONE,
            0, 0, "a1 offset");

    // Pair format with odd starts and ends
    run_job(surface(FMT_YUV422, 60, 20, 124, 3, 1, 21, 9), 40, 12, MODE_IDENTITY, STEP_ONE,
            STEP_ONE, 0, 0, "yuv422 odd");
    run_job(surface(FMT_YUV422, 60, 20, 124, 4, 1, 21, 9), 40, 12, MODE_ROT90, STEP_ONE, STEP_ONE,
            0, 0, "yuv422 rot90");
    run_job(surface(FMT_YUV422, 60, 20, 124, 3, 1, 7, 5), 40, 12, MODE_IDENTITY, STEP_ONE, STEP_ONE,
            0, 1, "yuv422 repeat odd");
    run_job(surface(FMT_YUV422, 60, 20, 124, 4, 1, 6, 5), 40, 12, MODE_ROT90, STEP_ONE, STEP_ONE, 0,
            1, "yuv422 repeat rot90");

    // Two-plane 4:2:0 at odd offsets, flipped, rotated and scaled
    run_job(surface(FMT_YUV420_2P, 80, 40, 83, 3, 3, 37, 21), 60, 30, MODE_IDENTITY, STEP_ONE,
            STEP_ONE, 0, 0, "420 odd");
    run_job(surface(FMT_YUV420_2P, 80, 40, 83, 4, 2, 36, 20), 40, 24, MODE_IDENTITY, STEP_ONE,
            STEP_ONE, 0, 0, "420 even");
    run_job(surface(FMT_YUV420_2P, 80, 40, 83, 3, 3, 37, 21), 37, 21, MODE_VFLIP, STEP_ONE,
            STEP_ONE, 0, 0, "420 vflip");
    run_job(surface(FMT_YUV420_2P, 80, 40, 83, 3, 3, 37, 21), 21, 37, MODE_ROT90, STEP_ONE,
            STEP_ONE, 0, 0, "420 rot90");
    run_job(surface(FMT_YUV420_2P, 80, 40, 83, 1, 1, 61, 33), 30, 16, MODE_ROT270, 32'h0200_0000,
            32'h0200_0000, 0, 0, "420 2:1 rot270");
    run_job(surface(FMT_YUV420_2P, 80, 40, 83, 5, 7, 27, 13), 54, 26, MODE_IDENTITY, 32'h0080_0000,
            32'h0080_0000, 1, 0, "420 poly 2x");
    run_job(surface(FMT_YUV420_2P, 1100, 40, 1101, 1, 3, 1030, 9), 1030, 9, MODE_IDENTITY, STEP_ONE,
            STEP_ONE, 0, 0, "420 slice split");
    run_job(surface(FMT_YUV420_2P, 300, 200, 301, 5, 3, 260, 140), 70, 130, MODE_ROT90,
            32'h0200_0000, 32'h0200_0000, 0, 0, "420 2:1 rot90 large tiles");
    run_job(surface(FMT_YUV420_2P, 300, 200, 301, 5, 3, 201, 131), 87, 134, MODE_ROT90,
            32'h0180_0000, 32'h0180_0000, 0, 0, "420 3:2 rot90 large tiles");
    run_job(surface(FMT_YUV420_2P, 300, 200, 301, 5, 3, 260, 140), 70, 130, MODE_ROT90,
            32'h0200_0000, 32'h0200_0000, 1, 0, "420 poly 2:1 rot90");
    run_job(surface(FMT_YUV420_2P, 300, 200, 301, 5, 3, 260, 140), 72, 134, MODE_ROT270,
            32'h01F0_0000, 32'h01F0_0000, 0, 0, "420 31:16 rot270 large tiles");
    run_job(surface(FMT_YUV420_2P, 300, 200, 301, 7, 1, 280, 190), 48, 71, MODE_ROT90,
            32'h03E0_0000, 32'h03E0_0000, 0, 0, "420 31:8 rot90 large tiles");

    // Polyphase reach at the rect edges
    run_job(surface(FMT_ARGB8888, 64, 64, 256, 2, 3, 40, 30), 80, 60, MODE_IDENTITY, 32'h0080_0000,
            32'h0080_0000, 1, 0, "poly 2x");
    run_job(surface(FMT_ARGB8888, 64, 64, 256, 2, 3, 40, 30), 20, 15, MODE_ROT90, 32'h0200_0000,
            32'h0200_0000, 1, 0, "poly 2:1 rot90");
    run_job(surface(FMT_ARGB8888, 64, 64, 256, 2, 3, 17, 13), 50, 40, MODE_IDENTITY, 32'h00C0_0000,
            32'h0155_5555, 1, 1, "poly repeat");

    // Serialized overlaps onto subsampled destinations: square tiles on the grid
    run_job(surface(FMT_YUV422, 120, 60, 480, 3, 1, 100, 40), 50, 20, MODE_IDENTITY, 32'h0200_0000,
            32'h0200_0000, 0, 0, "serial 422 2:1", FMT_YUV422, 2, 1, FMT_A8, 0, 0, 1, 1);
    run_job(surface(FMT_YUV422, 120, 60, 480, 1, 0, 40, 70), 70, 40, MODE_ROT90, STEP_ONE, STEP_ONE,
            0, 0, "serial 422 rot90", FMT_YUV422, 2, 0, FMT_A8, 0, 0, 1, 1);
    run_job(surface(FMT_ARGB8888, 120, 60, 480, 1, 1, 80, 40), 80, 40, MODE_HMIRROR, STEP_ONE,
            STEP_ONE, 0, 0, "serial argb mirror to 422", FMT_YUV422, 0, 0, FMT_A8, 0, 0, 1, 1);
    run_job(surface(FMT_YUV420_2P, 120, 60, 120, 1, 1, 70, 40), 70, 40, MODE_VFLIP, STEP_ONE,
            STEP_ONE, 0, 0, "serial 420 vflip", FMT_YUV420_2P, 0, 2, FMT_A8, 0, 0, 1, 1);
    run_job(surface(FMT_YUV420_2P, 120, 60, 120, 3, 1, 90, 50), 24, 44, MODE_ROT270, 32'h0200_0000,
            32'h0200_0000, 0, 0, "serial 420 2:1 rot270", FMT_YUV420_2P, 2, 2, FMT_A8, 0, 0, 1, 1);
    run_job(surface(FMT_YUV420_2P, 120, 60, 120, 0, 0, 70, 50), 66, 46, MODE_ROT180, STEP_ONE,
            STEP_ONE, 0, 0, "serial 420 rot180 other base", FMT_YUV420_2P, 2, 2, FMT_A8, 0, 0, 1,
            0);
    run_job(surface(FMT_YUV422, 120, 60, 480, 3, 1, 100, 40), 50, 20, MODE_IDENTITY, 32'h0200_0000,
            32'h0200_0000, 0, 0, "serial 422 2:1 clipped", FMT_YUV422, 2, 1, FMT_A8, 0, 0, 1, 1, 5);
    run_job(surface(FMT_YUV420_2P, 120, 60, 120, 0, 0, 70, 50), 66, 46, MODE_VFLIP, STEP_ONE,
            STEP_ONE, 0, 0, "serial 420 vflip clipped", FMT_YUV420_2P, 2, 2, FMT_A8, 0, 0, 1, 1, 5);
    if (serial_tiles == 0) fail("no serialized tile seen");

    // Zero-area windows complete with nothing read or written
    for (int kind = 1; kind <= 4; kind++) begin
      run_job(surface(FMT_ARGB8888, 64, 64, 256, 2, 3, 40, 30), 40, 30,
              kind[0] ? MODE_ROT90 : MODE_IDENTITY, STEP_ONE, STEP_ONE, 0, 0, $sformatf(
              "zero area %0d", kind), FMT_YUV420_2P, 4, 2, FMT_A8, 20, 20, 0, 0, kind);
    end

    // One pixel wide and one line sources at 16x and 1/16
    run_job(surface(FMT_ARGB8888, 64, 64, 256, 9, 3, 1, 40), 16, 40, MODE_IDENTITY, 32'h0010_0000,
            STEP_ONE, 0, 0, "1 wide 16x");
    run_job(surface(FMT_ARGB8888, 64, 64, 256, 9, 3, 1, 40), 16, 40, MODE_IDENTITY, 32'h0010_0000,
            STEP_ONE, 1, 0, "1 wide 16x poly");
    run_job(surface(FMT_ARGB8888, 1100, 4, 4400, 9, 1, 1024, 1), 64, 1, MODE_IDENTITY,
            32'h1000_0000, STEP_ONE, 0, 0, "1 line 1/16");
    run_job(surface(FMT_ARGB8888, 64, 64, 256, 9, 3, 1, 2), 64, 40, MODE_ROT90, STEP_ONE,
            32'h0010_0000, 0, 1, "1 wide repeat rot90");
    run_job(surface(FMT_ARGB8888, 64, 64, 256, 9, 3, 1, 1), 200, 40, MODE_IDENTITY, STEP_ONE,
            STEP_ONE, 0, 1, "1x1 repeat");

    // Narrow patterns replayed by the unpack, and the widest pieces that are not
    run_job(surface(FMT_ARGB8888, 80, 20, 320, 2, 3, 1, 12), 600, 20, MODE_IDENTITY, STEP_ONE,
            STEP_ONE, 0, 1, "argb repeat 1 wide");
    run_job(surface(FMT_ARGB8888, 80, 20, 320, 2, 3, 3, 12), 600, 20, MODE_IDENTITY, STEP_ONE,
            STEP_ONE, 0, 1, "argb repeat 3 wide");
    run_job(surface(FMT_ARGB8888, 80, 20, 320, 5, 3, 9, 12), 300, 40, MODE_ROT90, STEP_ONE,
            STEP_ONE, 0, 1, "argb repeat 9 wide rot90");
    run_job(surface(FMT_ARGB8888, 80, 20, 320, 3, 3, 64, 12), 600, 20, MODE_VFLIP, STEP_ONE,
            STEP_ONE, 0, 1, "argb repeat 64 wide vflip");
    run_job(surface(FMT_ARGB8888, 80, 20, 320, 3, 3, 65, 12), 600, 20, MODE_IDENTITY, STEP_ONE,
            STEP_ONE, 0, 1, "argb repeat 65 wide");
    run_job(surface(FMT_CLUT8, 80, 20, 97, 3, 3, 5, 12), 300, 20, MODE_HMIRROR, 32'h0200_0000,
            STEP_ONE, 0, 1, "clut8 repeat 5 wide 2:1");

    // Two-plane 4:2:0 and 4:2:2 patterns wrapping inside a tile
    for (int n = 0; n < 24; n++) begin
      int sizes[4];
      logic [31:0] steps[3];
      int rw, rh, rx, ry;
      logic [31:0] hs, vs;
      itb_fmt_e fmt;
      sizes = '{1, 2, 3, 9};
      steps = '{STEP_ONE, 32'h0200_0000, 32'h0080_0000};
      rw = sizes[n%4];
      rh = sizes[(n/4)%4];
      rx = $urandom_range(0, 5);
      ry = $urandom_range(0, 5);
      hs = steps[$urandom_range(2)];
      vs = steps[$urandom_range(2)];
      fmt = (n % 3 == 2) ? FMT_YUV422 : FMT_YUV420_2P;
      run_job(surface(fmt, rx + rw + 3, ry + rh + 3, 4 * (rx + rw + 3) + 4, rx, ry, rw, rh),
              $urandom_range(40, 120), $urandom_range(20, 70), itb_mode_e'(n % 8), hs, vs,
              1'($urandom_range(1)), 1'b1, $sformatf(
              "pattern %0dx%0d fmt %0d mode %0d", rw, rh, fmt, n % 8));
    end

    // 4:2:0 rects wider than the replay that wrap inside tile rows, at odd and
    // even corners, in every mode and scaled 2:1 and 1:2
    for (int n = 0; n < 12; n++) begin
      int widths[3];
      logic [31:0] steps[3];
      int rw, rh, rx, ry;
      logic [31:0] hs, vs;
      widths = '{65, 80, 100};
      steps = '{STEP_ONE, 32'h0200_0000, 32'h0080_0000};
      rw = widths[n%3];
      rh = 5 + n;
      rx = n % 2 + 2 * (n % 5);
      ry = (n / 2) % 2 + n % 3;
      hs = steps[(n/3)%3];
      vs = steps[n%3];
      run_job(surface(FMT_YUV420_2P, rx + rw + 5, ry + rh + 3, rx + rw + 9, rx, ry, rw, rh),
              300 - 7 * n, 40 + n, itb_mode_e'(n % 8), hs, vs, 1'(n % 5 == 4), 1'b1, $sformatf(
              "420 repeat %0d wide at %0d,%0d mode %0d", rw, rx, ry, n % 8));
    end

    // The widest rects whose chroma rows are held whole, under tall rotation tiles
    run_job(surface(FMT_YUV420_2P, 1040, 80, 1041, 3, 1, 1024, 70), 120, 90, MODE_ROT90,
            32'h0200_0000, 32'h0200_0000, 0, 1, "420 repeat 1024 wide rot90 2:1");
    run_job(surface(FMT_YUV420_2P, 1040, 80, 1041, 2, 2, 1000, 60), 300, 70, MODE_ROT270, STEP_ONE,
            STEP_ONE, 0, 1, "420 repeat 1000 wide rot270");
    run_job(surface(FMT_YUV420_2P, 1040, 80, 1041, 1, 1, 1024, 9), 1100, 20, MODE_IDENTITY,
            STEP_ONE, STEP_ONE, 0, 1, "420 repeat 1024 wide slices");

    // Wider rects, whose wrapped rows are split, down and up the rect
    run_job(surface(FMT_YUV420_2P, 1110, 20, 1111, 3, 1, 1100, 7), 1920, 10, MODE_IDENTITY,
            STEP_ONE, STEP_ONE, 0, 1, "420 repeat 1100 wide slices");
    run_job(surface(FMT_YUV420_2P, 1290, 20, 1291, 2, 2, 1279, 5), 1500, 12, MODE_VFLIP,
            32'h0200_0000, 32'h0200_0000, 0, 1, "420 repeat 1279 wide vflip 2:1");
    run_job(surface(FMT_YUV420_2P, 1030, 20, 1031, 1, 3, 1025, 8), 14, 1300, MODE_ROT90, STEP_ONE,
            STEP_ONE, 0, 1, "420 repeat 1025 wide rot90");
    run_job(surface(FMT_YUV420_2P, 1210, 20, 1211, 5, 2, 1200, 6), 2600, 14, MODE_ROT180,
            32'h0080_0000, 32'h0080_0000, 0, 1, "420 repeat 1200 wide rot180 1:2");
    run_job(surface(FMT_YUV420_2P, 1210, 20, 1211, 4, 1, 1101, 5), 2400, 12, MODE_IDENTITY,
            32'h0080_0000, 32'h0080_0000, 1, 1, "420 repeat 1101 wide polyphase 1:2");
    // Rects of four rows at an odd y, whose three chroma rows stay held, whole and split
    run_job(surface(FMT_YUV420_2P, 140, 20, 160, 2, 1, 127, 4), 40, 300, MODE_ROT90, STEP_ONE,
            STEP_ONE, 0, 1, "420 repeat 127x4 rot90");
    run_job(surface(FMT_YUV420_2P, 720, 20, 721, 3, 3, 700, 4), 30, 900, MODE_ROT90, STEP_ONE,
            STEP_ONE, 0, 1, "420 repeat 700x4 split rot90");
    run_job(surface(FMT_YUV420_2P, 720, 20, 721, 3, 3, 700, 6), 40, 760, MODE_ROT270, STEP_ONE,
            STEP_ONE, 0, 1, "420 repeat 700x6 split rot270");
    // Tiles at the 16 KB read bound: wide 4:2:0 chroma rows and a 64-pixel
    // pattern 16 bytes into a beat under rotation tiles, and 4:2:0 area steps
    // that are not powers of two
    run_job(surface(FMT_YUV420_2P, 1040, 80, 1041, 2, 2, 1000, 60), 40, 1100, MODE_ROT90, STEP_ONE,
            STEP_ONE, 0, 1, "420 repeat 1000 wide rot90 wrapping");
    run_job(surface(FMT_YUV420_2P, 1040, 80, 1041, 2, 2, 600, 60), 1300, 40, MODE_IDENTITY,
            32'h0200_0000, STEP_ONE, 0, 1, "420 repeat 600 wide 2:1 wrapping");
    run_job(surface(FMT_ARGB8888, 80, 40, 320, 4, 2, 64, 30), 96, 96, MODE_ROT90, STEP_ONE,
            STEP_ONE, 0, 1, "argb repeat 64 wide rot90 mask", FMT_ARGB8888, 0, 0, FMT_A8, 96, 96);
    run_job(surface(FMT_YUV420_2P, 200, 200, 201, 3, 1, 180, 180), 46, 46, MODE_ROT90,
            32'h03E6_6666, 32'h03E6_6666, 0, 0, "420 step 3.9 rot90");
    run_job(surface(FMT_YUV420_2P, 400, 400, 401, 3, 1, 380, 380), 25, 25, MODE_IDENTITY,
            32'h0FFD_70A4, 32'h0FFD_70A4, 0, 0, "420 step 15.99");

    // Random geometry on the seed
    for (int n = 0; n < 60; n++) begin
      itb_fmt_e fmts[15];
      logic [31:0] steps[8];
      itb_fmt_e fmt;
      itb_fmt_e dfmt;
      int bits, rx, ry, rw, rh, sw, stride, dw, dh, dx, dy;
      logic [31:0] hs, vs;
      bit poly, wrap, serial;
      itb_mode_e mode;
      fmts = '{
          FMT_ARGB8888,
          FMT_RGB888,
          FMT_RGB565,
          FMT_ARGB1555,
          FMT_ARGB4444,
          FMT_A8,
          FMT_A1,
          FMT_MONO1,
          FMT_MONO2,
          FMT_MONO4,
          FMT_MONO8,
          FMT_CLUT8,
          FMT_YUV444,
          FMT_YUV422,
          FMT_YUV420_2P
      };
      steps = '{
          STEP_ONE,
          STEP_ONE,
          32'h0200_0000,
          32'h0080_0000,
          32'h0180_0000,
          32'h00C0_0000,
          32'h0010_0000,
          32'h1000_0000
      };
      fmt = fmts[$urandom_range(14)];
      bits = bits_per_px(fmt);
      rw = $urandom_range(1, 90);
      rh = $urandom_range(1, 40);
      rx = $urandom_range(0, 21);
      ry = $urandom_range(0, 9);
      sw = rx + rw + $urandom_range(0, 5);
      stride = (sw * bits + 7) / 8 + $urandom_range(0, 40);
      if (bits >= 16) stride = ((stride + 3) / 4) * 4;
      hs   = steps[$urandom_range(7)];
      vs   = steps[$urandom_range(7)];
      poly = (hs <= 32'h0200_0000 && vs <= 32'h0200_0000) ? 1'($urandom_range(1)) : 1'b0;
      wrap = (fmt == FMT_YUV420_2P && rw > LOOP_MAX_PX) ? 1'b0 : 1'($urandom_range(1));
      mode = itb_mode_e'($urandom_range(7));
      case ($urandom_range(
          5
      ))
        0: dfmt = FMT_YUV422;
        1: dfmt = FMT_YUV420_2P;
        2: dfmt = FMT_RGB888;
        default: dfmt = FMT_ARGB8888;
      endcase
      dw = $urandom_range(1, 100);
      dh = $urandom_range(1, 50);
      dx = $urandom_range(0, 40);
      dy = $urandom_range(0, 7);
      if (dfmt inside {FMT_YUV422, FMT_YUV420_2P}) begin
        dw = (dw + 1) & ~1;
        dx = dx & ~1;
      end
      if (dfmt == FMT_YUV420_2P) begin
        dh = (dh + 1) & ~1;
        dy = dy & ~1;
      end
      serial = !wrap && $urandom_range(3) == 0;
      run_job(surface(fmt, sw, ry + rh + 2, stride, rx, ry, rw, rh), dw, dh, mode, hs, vs, poly,
              wrap, $sformatf("random %0d fmt %0d mode %0d", n, fmt, mode), dfmt, dx, dy,
              $urandom_range(1) ? FMT_A1 : FMT_A8, $urandom_range(2) == 0 ? 0 : $urandom_range(1, 70
              ), $urandom_range(1, 30), serial, serial && $urandom_range(1));
    end

    // Abort in every cycle of the first 120 of a rotated job
    for (int delay = 0; delay < 120; delay++) begin
      run_job(surface(FMT_ARGB8888, 64, 64, 256, 2, 3, 60, 40), 100, 64, MODE_ROT90, STEP_ONE,
              STEP_ONE, 0, 0, $sformatf("abort after %0d", delay), FMT_ARGB8888, 0, 0, FMT_A8, 0, 0,
              0, 0, 0, delay);
    end
    $display("abort one cycle before its grant %0d times, in the grant's cycle %0d times",
             abort_before_grant, abort_at_grant);
    if (abort_before_grant == 0 || abort_at_grant == 0) fail("abort next to a grant not reached");

    // Slice rows by read load, full width and narrow, with a second source that
    // is described but not enabled
    run_job(surface(FMT_ARGB8888, 700, 30, 2812, 3, 1, 600, 24), 600, 24, MODE_IDENTITY, STEP_ONE,
            STEP_ONE, 0, 0, "rows argb wide", FMT_ARGB8888, 0, 0, FMT_A8, 0, 0, 0, 0, 0, -1, 0, 1,
            1);
    run_job(surface(FMT_ARGB8888, 300, 30, 1212, 3, 1, 200, 24), 200, 24, MODE_IDENTITY, STEP_ONE,
            STEP_ONE, 0, 0, "rows argb narrow", FMT_ARGB8888, 0, 0, FMT_A8, 0, 0, 0, 0, 0, -1, 0, 1,
            1);
    run_job(surface(FMT_RGB565, 700, 30, 1404, 3, 1, 600, 24), 600, 24, MODE_IDENTITY, STEP_ONE,
            STEP_ONE, 0, 0, "rows rgb565 wide", FMT_ARGB8888, 0, 0, FMT_A8, 0, 0, 0, 0, 0, -1, 0, 1,
            1);
    run_job(surface(FMT_RGB888, 700, 30, 2103, 3, 1, 600, 24), 600, 24, MODE_IDENTITY, STEP_ONE,
            STEP_ONE, 0, 0, "rows rgb888 wide", FMT_ARGB8888, 0, 0, FMT_A8, 0, 0, 0, 0, 0, -1, 0,
            1);

    // Two jobs in a row on one queue, the second after the first one's walk done
    run_job(surface(FMT_ARGB8888, 64, 64, 256, 2, 3, 40, 30), 40, 30, MODE_IDENTITY, STEP_ONE,
            STEP_ONE, 0, 0, "queue reuse first");
    run_job(surface(FMT_ARGB8888, 64, 64, 256, 2, 3, 40, 30), 40, 30, MODE_ROT90, STEP_ONE,
            STEP_ONE, 0, 0, "queue reuse second", FMT_ARGB8888, 0, 0, FMT_A8, 0, 0, 0, 0, 0, -1, 1);

    // Serialized mirror on its own base with source rows longer than the destination stride
    run_job(surface(FMT_ARGB1555, 49, 40, 112, 18, 6, 27, 32), 6, 33, MODE_HMIRROR, 32'h1000_0000,
            32'h0010_0000, 0, 0, "serial mirror long rows", FMT_ARGB8888, 3, 3, FMT_A8, 38, 17, 1,
            1);

    // Serialized REPEAT above a step of 8: one-pixel tiles, and 2x2 on a subsampled destination
    run_job(surface(FMT_ARGB8888, 80, 60, 320, 3, 1, 64, 40), 10, 6, MODE_IDENTITY, 32'h0FFD_70A4,
            32'h0FFD_70A4, 0, 1, "serial repeat 1/16", FMT_ARGB8888, 1, 1, FMT_A8, 0, 0, 1, 0);
    run_job(surface(FMT_YUV420_2P, 120, 60, 120, 1, 1, 100, 40), 12, 6, MODE_ROT90, 32'h0FFD_70A4,
            32'h0FFD_70A4, 0, 1, "serial repeat 1/16 rot90 to 422", FMT_YUV422, 2, 0, FMT_A8, 0, 0,
            1, 0);

    // Column grid of slices: windows at every offset in a line, widths around
    // multiples of half a column, both walk directions, clipped and not
    for (int f = 0; f < 6; f++) begin
      itb_fmt_e col_fmts[6];
      itb_fmt_e fmt;
      int widths[$];
      int tw, pair, w, dx, sx, cl, cr, offsets[3];
      col_fmts = '{FMT_ARGB8888, FMT_RGB888, FMT_RGB565, FMT_A8, FMT_YUV422, FMT_YUV420_2P};
      offsets = '{-1, 0, 1};
      fmt = col_fmts[f];
      pair = fmt inside {FMT_YUV422, FMT_YUV420_2P};
      tw = pair ? 256 : 512;
      widths = '{1, 2, 3, 1099, 1100};
      for (int k = 1; k <= 8; k++) begin
        foreach (offsets[d]) begin
          w = k * tw / 2 + offsets[d];
          if (w >= 1 && w <= 1100) widths.push_back(w);
          w = k * tw / 2 + 31 * offsets[d];
          if (w >= 1 && w <= 1100) widths.push_back(w);
        end
      end
      for (int back = 0; back < 2; back++) begin
        // A translation of a YUV420_2P plane meets its chroma plane, so it never walks back
        if (back == 1 && fmt == FMT_YUV420_2P) continue;
        for (int line_off = 0; line_off < 32; line_off++) begin
          for (int pick = 0; pick < 2; pick++) begin
            w = (pick == 0) ? widths[(line_off+7*f+3*back)%widths.size()] : $urandom_range(1, 1100);
            if (pair) w = (w + 1) & ~1;
            dx = back ? $urandom_range(2, 40) : $urandom_range(0, 40);
            if (pair) dx = dx & ~1;
            sx = back ? $urandom_range(0, dx - 1) : 3;
            cl = 0;
            cr = 0;
            if ((line_off + pick) % 4 == 3 && w > 100) begin
              cl = $urandom_range(1, 40);
              cr = $urandom_range(1, 40);
              if (pair) begin
                cl = cl & ~1;
                cr = cr & ~1;
              end
            end
            run_job(surface(back ? fmt : FMT_ARGB8888, sx + w + 8, 6, (sx + w + 8) * 4, sx, 0, w, 2
                    ), w, 2, MODE_IDENTITY, STEP_ONE, STEP_ONE, 0, 0, $sformatf(
                    "columns fmt %0d back %0d at %0d width %0d", fmt, back, 4 * line_off, w), fmt,
                    dx, back ? 2 : 0, FMT_A8, 0, 0, 1'(back), 1'(back), 0, -1, 0, 0, 0,
                    4 * line_off, cl, cr, 1);
          end
        end
      end
    end
    $display("column grid of %0d jobs checked, %0d with a narrow last column", column_jobs,
             column_fixups);
    if (column_fixups == 0) fail("no narrow last column met");

    // Clip rect sets on every destination format and walk
    for (int f = 0; f < 6; f++) begin
      itb_fmt_e clip_fmts[6];
      clip_walk_e walks[4];
      string shape_name;
      logic [3:0] en;
      itb_rect_t [3:0] rects;
      clip_fmts = '{FMT_ARGB8888, FMT_RGB565, FMT_RGB888, FMT_A8, FMT_YUV422, FMT_YUV420_2P};
      walks = '{CLIP_SLICE, CLIP_ROT90, CLIP_BACK, CLIP_SERIAL};
      for (int shape = 0; shape < 12; shape++) begin
        foreach (walks[w]) begin
          clip_shape(shape, 4, 2, 128, 48, shape_name, en, rects);
          run_clip_job($sformatf("clip %s fmt %0d walk %0d", shape_name, clip_fmts[f], walks[w]),
                       clip_fmts[f], walks[w], 4, 2, 128, 48, en, rects);
        end

        // Windows of two slice columns, forward and back
        for (int w = 0; w < 2; w++) begin
          clip_shape(shape, 4, 2, 560, 12, shape_name, en, rects);
          run_clip_job($sformatf(
                       "clip %s 560 wide fmt %0d walk %0d", shape_name, clip_fmts[f], walks[2*w]),
                       clip_fmts[f], walks[2*w], 4, 2, 560, 12, en, rects);
        end
      end
    end

    // Left and right 160 columns of a 1280-wide rect, in slice columns both ways
    begin
      itb_rect_t [3:0] rects;
      rects = '0;
      rects[0] = make_rect(0, 0, 164, 30);
      rects[1] = make_rect(1124, 0, 1284, 30);
      run_clip_job("clip sides 1280", FMT_ARGB8888, CLIP_SLICE, 4, 2, 1280, 16, 4'b0011, rects);
      run_clip_job("clip sides 1280 back", FMT_ARGB8888, CLIP_BACK, 4, 2, 1280, 16, 4'b0011, rects);
      run_clip_job("clip sides 1280 yuv422", FMT_YUV422, CLIP_SLICE, 4, 2, 1280, 16, 4'b0011,
                   rects);
    end

    // Random rect sets over random windows
    for (int n = 0; n < 200; n++) begin
      itb_fmt_e clip_fmts[6];
      itb_fmt_e fmt;
      clip_walk_e walk;
      logic [3:0] en;
      itb_rect_t [3:0] rects;
      int used, dx, dy, dw, dh, x0, y0;
      bit pair, quad;
      clip_fmts = '{FMT_ARGB8888, FMT_RGB565, FMT_RGB888, FMT_A8, FMT_YUV422, FMT_YUV420_2P};
      fmt = clip_fmts[$urandom_range(5)];
      pair = fmt inside {FMT_YUV422, FMT_YUV420_2P};
      quad = fmt == FMT_YUV420_2P;
      walk = clip_walk_e'($urandom_range(3));
      dw = $urandom_range(2, 300);
      dh = $urandom_range(2, 70);
      dx = $urandom_range(2, 40);
      dy = $urandom_range(2, 9);
      if (pair) begin
        dw = (dw + 1) & ~1;
        dx = dx & ~1;
      end
      if (quad) begin
        dh = (dh + 1) & ~1;
        dy = dy & ~1;
      end
      used = $urandom_range(1, 4);
      en   = '0;
      for (int k = 0; k < 4; k++) begin
        if (k < used) begin
          x0 = dx + $urandom_range(0, dw + 20) - 20;
          y0 = dy + $urandom_range(0, dh + 10) - 10;
          if ($urandom_range(7) == 0)
            rects[k] = make_rect(x0, y0, x0 - $urandom_range(0, 8), y0 + $urandom_range(0, dh));
          else if ($urandom_range(7) == 0)
            rects[k] = make_rect(x0, y0, x0 + $urandom_range(0, dw), y0 - $urandom_range(0, 8));
          else
            rects[k] = make_rect(
                x0, y0, x0 + $urandom_range(1, dw + 20), y0 + $urandom_range(1, dh + 10)
            );
          en[k] = $urandom_range(3) != 0;
        end else begin
          rects[k] = '{
              x0: COORD_W'($urandom),
              y0: COORD_W'($urandom),
              x1: COORD_W'($urandom),
              y1: COORD_W'($urandom)
          };
        end
      end
      run_clip_job($sformatf(
                   "clip random %0d fmt %0d walk %0d rects %0d en %b", n, fmt, walk, used, en), fmt,
                   walk, dx, dy, dw, dh, en, rects);
    end

    if (tiles_checked == 0) fail("no tile checked");
    $display("%0d tile charges checked, %0d tiles and %0d jobs charged wrongly", plan_tiles,
             charge_tile_errors, charge_job_errors);
    $display("%0d clip jobs walked back, %0d serialized tiles", clip_back_jobs, serial_tiles);
    if (clip_back_jobs == 0) fail("no clip job walked back");
    $display("%0d tiles, %0d rows checked", tiles_checked, rows_checked);
    $display("wide 4:2:0 pattern rows %0d, later pieces %0d", wide_leads, wide_pieces);
    if (wide_leads == 0 || wide_pieces == 0) fail("no wide 4:2:0 pattern row wrapped");
    $display("split 4:2:0 pattern pieces %0d", split_pieces);
    if (split_pieces == 0) fail("no 4:2:0 pattern row split");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
