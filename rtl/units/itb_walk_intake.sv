// Job intake of the tile walker. We take one job every four cycles and work out
// its window (destination rectangle cut by the surface and by the box around
// the enabled clip rectangles), whether it walks slices or rotation tiles, and
// the tile shape, with a small table instead of a divide. A job that overlaps
// its own source also gets its walk directions here, and is either a
// translation, which runs at full speed, or serialized on square tiles.
module itb_walk_intake
  import itb_pkg::*;
#(
    parameter int unsigned GRID_W = 9,
    parameter int unsigned TW_LOG2_W = 4,
    parameter int unsigned TH_W = 6
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic     i_job_valid,
    output logic     o_job_ready,
    // verilator lint_off UNUSEDSIGNAL
    // Only geometry, modes and steps are read here. The context RAM takes the whole job.
    input  itb_job_t i_job,
    // verilator lint_on UNUSEDSIGNAL
    output logic     o_accept,

    output logic                       o_info_valid,
    output itb_tag_t                   o_tag,
    output itb_rect_t                  o_win,
    output logic                       o_empty,
    output logic                       o_slice,
    output logic                       o_paired,
    output logic                       o_down,
    output logic                       o_use1,
    output logic                       o_use2,
    output logic                       o_usem,
    output logic       [TW_LOG2_W-1:0] o_tw_log2,
    output logic       [     TH_W-1:0] o_th,
    output logic       [   GRID_W-1:0] o_grid,
    output logic                       o_half_cut,
    output logic                       o_serial,
    output logic                       o_rev_x,
    output logic                       o_rev_y,
    output itb_coord_t                 o_wprime,
    output itb_coord_t                 o_hprime
);

  localparam int unsigned SLICE_LOG2 = $clog2(SLICE_MAX_W);
  localparam int unsigned TILE_LOG2 = $clog2(TILE_DIM);
  localparam int unsigned SPAN_W = COORD_W + 1;
  localparam logic [STEP_W-1:0] STEP_ONE = STEP_W'(1) << FRAC_W;
  localparam int unsigned LINE_BYTES = 128;
  localparam int unsigned LINE_W = $clog2(LINE_BYTES);

  typedef enum logic [1:0] {
    IN_IDLE,
    IN_BOX,
    IN_WIN,
    IN_WRITE
  } intake_state_e;

  // Extra read cost per pixel of a wrapped source, in bytes. A rect row of at
  // most LOOP_MAX_PX pixels is read once per tile row and replayed by the unpack.
  // Under a slice row it costs nothing extra, but a rotation tile row of 32
  // pixels may read a whole rect row of 64, so there it counts its bytes per
  // pixel twice. A wider rect is read in pieces of more than 64 pixels, each of
  // which may start and end in a partial beat, which is below one byte per pixel,
  // and four bytes more cover the partial pieces at the row ends. The chroma rows
  // of a wrapped 4:2:0 row in a slice cover the whole rect, so a rect above 512
  // pixels counts two bytes more. A rotation tile splits the wrapped rows of a
  // rect above TILE_SPLIT_PX, and each piece takes its two chroma rows again,
  // which costs as much, so that rect also counts two bytes more and its tile
  // rows are halved.
  function automatic logic [3:0] wrap_cost(itb_coord_t width, logic yuv420, logic [2:0] bpp,
                                           logic tile);
    if (32'(width) <= LOOP_MAX_PX) return tile ? 4'(bpp) : 4'd0;
    if (yuv420 && 32'(width) > (tile ? TILE_SPLIT_PX : SLICE_MAX_W)) return 4'd7;
    return 4'd5;
  endfunction

  // Read bytes per source pixel: sub-byte formats count as one byte, and a
  // 4:2:0 source adds up to one byte of chroma rows per luma pixel
  function automatic logic [2:0] src_load(itb_fmt_e fmt);
    if (fmt == FMT_YUV420_2P) return 3'd2;
    if (fmt_bpp(fmt) == 3'd0) return 3'd1;
    return fmt_bpp(fmt);
  endfunction

  // Slice rows by width class and read load: the most rows, up to eight, for
  // which a row of 512 (full) or 256 (narrow) pixels at the load plus 62 bytes
  // of partial beats for each of three streams stays within 16 KB, so
  // rows * (512 * load + 186) <= 16384 or rows * (256 * load + 186) <= 16384.
  // Loads above 16 take one row and narrower slices.
  localparam int unsigned LOAD_CLASSES = 18;
  localparam logic [3:0] SLICE_ROWS[2][LOAD_CLASSES] = '{
      '{8, 8, 8, 8, 7, 5, 5, 4, 3, 3, 3, 2, 2, 2, 2, 2, 1, 1},
      '{8, 8, 8, 8, 8, 8, 8, 8, 7, 6, 5, 5, 5, 4, 4, 4, 3, 1}
  };

  function automatic logic [5:0] slice_rows(logic narrow, logic [7:0] load);
    logic [4:0] index;
    index = (load >= 8'(LOAD_CLASSES - 1)) ? 5'(LOAD_CLASSES - 1) : 5'(load);
    return 6'(SLICE_ROWS[narrow][index]);
  endfunction

  // Step exponent, ceil(log2(step)) above one
  function automatic logic [2:0] step_exp(logic [STEP_W-1:0] step);
    logic [STEP_W-1:0] below;
    below = step - 1'b1;
    if (step <= STEP_ONE) return 3'd0;
    if (below[FRAC_W+4]) return 3'd5;
    if (below[FRAC_W+3]) return 3'd4;
    if (below[FRAC_W+2]) return 3'd3;
    if (below[FRAC_W+1]) return 3'd2;
    return 3'd1;
  endfunction

  // Steps within 1/64 below a power of two, 2**e * 63 / 64 < step < 2**e. An
  // area tile of 64 >> e output pixels then covers more than 63 source pixels,
  // which a fractional start spreads over 65.
  function automatic logic below_power(logic [STEP_W-1:0] step);
    logic below;
    below = 1'b0;
    for (int unsigned e = 1; e <= 4; e++) begin
      if (step > (STEP_W'(1) << (FRAC_W + e)) - (STEP_W'(1) << (FRAC_W + e - 6)) &&
          step < (STEP_W'(1) << (FRAC_W + e)))
        below = 1'b1;
    end
    return below;
  endfunction

  // Pixel phase of the destination base in its 128-byte line. An RGB888 row
  // meets a line start on a pixel edge once every 128 pixels, at the x with
  // 3 * x = -base (mod 128), so we take 43 times the base, 43 being the inverse
  // of 3 modulo 128. Subsampled destinations round the phase to even, which
  // keeps every column edge on a pair.
  function automatic logic [LINE_W-1:0] line_phase(itb_fmt_e fmt, logic [LINE_W-1:0] base);
    logic [LINE_W-1:0] phase;
    case (fmt_bpp(
        fmt
    ))
      3'd4: phase = LINE_W'(base[LINE_W-1:2]);
      3'd3: phase = (base << 5) + (base << 3) + (base << 1) + base;
      3'd2: phase = LINE_W'(base[LINE_W-1:1]);
      default: phase = base;
    endcase
    if (fmt inside {FMT_YUV422, FMT_YUV420_2P}) phase[0] = 1'b0;
    return phase;
  endfunction

  // Destination pixels per 128-byte line, as a mask
  function automatic logic [LINE_W-1:0] line_mask(itb_fmt_e fmt);
    case (fmt_bpp(
        fmt
    ))
      3'd4: return LINE_W'(LINE_BYTES / 4 - 1);
      3'd2: return LINE_W'(LINE_BYTES / 2 - 1);
      default: return LINE_W'(LINE_BYTES - 1);
    endcase
  endfunction

  function automatic itb_coord_t min_coord(itb_coord_t a, itb_coord_t b);
    return (a < b) ? a : b;
  endfunction

  function automatic itb_coord_t max_coord(itb_coord_t a, itb_coord_t b);
    return (a > b) ? a : b;
  endfunction

  intake_state_e              in_state_r;
  itb_tag_t                   in_tag_r;
  itb_rect_t                  in_dst_r;
  itb_coord_t                 in_surf_w_r;
  itb_coord_t                 in_surf_h_r;
  logic          [LINE_W-1:0] in_line_phase_r;
  logic          [LINE_W-1:0] in_line_mask_r;
  logic                       in_pair_dst_r;
  logic                       in_repeat_r;
  itb_coord_t                 in_w1_r;
  itb_coord_t                 in_w2_r;
  logic          [       3:0] in_clip_en_r;
  itb_rect_t     [       3:0] in_clip_r;
  itb_mode_e                  in_mode_r;
  logic                       in_use1_r;
  logic                       in_area420_r;
  logic                       in_yuv1_r;
  logic                       in_yuv2_r;
  logic                       in_use2_r;
  logic                       in_usem_r;
  logic          [       1:0] in_overlap_r;
  itb_coord_t                 in_plane_x_r;
  itb_coord_t                 in_plane_y_r;
  logic                       in_same_r;
  logic                       in_bpp_same_r;
  logic                       in_plane_unit_r;
  logic                       in_dst_pairs_r;
  logic                       in_read_back_pairs_r;
  logic                       in_read1_r;
  logic                       in_read2_r;
  logic                       in_readm_r;
  logic          [       2:0] in_bpp1_r;
  logic          [       2:0] in_bpp2_r;
  logic          [       2:0] in_bppm_r;
  logic                       in_scale1_r;
  logic                       in_scale2_r;
  logic          [STEP_W-1:0] in_s1_h_r;
  logic          [STEP_W-1:0] in_s1_v_r;
  logic          [STEP_W-1:0] in_s2_h_r;
  logic          [STEP_W-1:0] in_s2_v_r;
  logic                       job_fire;

  assign o_job_ready = (in_state_r == IN_IDLE);
  assign job_fire    = i_job_valid && o_job_ready;
  assign o_accept    = job_fire;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_state_r <= IN_IDLE;
    end else begin
      case (in_state_r)
        IN_IDLE: if (job_fire) in_state_r <= IN_BOX;
        IN_BOX:  in_state_r <= IN_WIN;
        IN_WIN:  in_state_r <= IN_WRITE;
        default: in_state_r <= IN_IDLE;
      endcase
    end
  end

  // Fields the intake needs. They load in every idle cycle, the last time with
  // the accepted job, so the valid input drives only the state and the RAM write.
  always_ff @(posedge i_clk) begin
    if (o_job_ready) begin
      in_tag_r <= i_job.tag;
      in_dst_r <= '{x0: i_job.dst.x, y0: i_job.dst.y, x1: i_job.dst.w, y1: i_job.dst.h};
      in_surf_w_r <= i_job.dst.surf_w;
      in_surf_h_r <= i_job.dst.surf_h;
      in_line_phase_r <= line_phase(i_job.dst.fmt, i_job.dst.base[LINE_W-1:0]);
      in_line_mask_r <= line_mask(i_job.dst.fmt);
      in_pair_dst_r <= i_job.dst.fmt inside {FMT_YUV422, FMT_YUV420_2P};
      in_repeat_r <= i_job.repeat_en;
      in_w1_r <= i_job.src1.w;
      in_w2_r <= i_job.src2.w;
      in_clip_en_r <= i_job.clip_en;
      in_clip_r <= i_job.clip;
      in_mode_r <= i_job.mode;
      in_use1_r <= i_job.opkind != OP_FILL && i_job.src1_en;
      in_area420_r <= i_job.src1.fmt == FMT_YUV420_2P && !i_job.s1_h.poly && !i_job.s1_v.poly;
      in_yuv1_r <= i_job.src1.fmt == FMT_YUV420_2P;
      in_yuv2_r <= i_job.src2.fmt == FMT_YUV420_2P;
      in_use2_r <= i_job.opkind != OP_FILL && i_job.src2_en;
      in_usem_r <= i_job.opkind != OP_FILL && i_job.mask_en;
      in_overlap_r <= i_job.overlap.source & {
        i_job.opkind != OP_FILL && i_job.src2_en && !i_job.src2_is_dst && !i_job.src2.solid,
        i_job.opkind != OP_FILL && i_job.src1_en && !i_job.src1.solid
      };
      in_dst_pairs_r <= i_job.dst.fmt == FMT_YUV420_2P;
      in_read_back_pairs_r <= i_job.opkind != OP_FILL && i_job.src2_en && i_job.src2_is_dst &&
          i_job.dst.fmt inside {FMT_YUV422, FMT_YUV420_2P};

      // Source 2 decides when both sources overlap. VALIDATE tells whether the
      // planes that meet have the destination plane's base and stride, which
      // sets the directions, and whether a chroma plane takes part, which rules
      // out a translation. A translation also needs plane 0 to match the
      // destination plane 0 in base, stride and pixel size.
      if (i_job.overlap.source[1]) begin
        in_plane_x_r <= i_job.src2.x;
        in_plane_y_r <= i_job.src2.y;
        in_same_r <= i_job.overlap.same[1];
        in_bpp_same_r <= fmt_bpp(
            i_job.src2.fmt
        ) == fmt_bpp(
            i_job.dst.fmt
        ) && !i_job.overlap.chroma[1] && i_job.src2.base == i_job.dst.base &&
            i_job.src2.stride == i_job.dst.stride;
        in_plane_unit_r <= i_job.s2_h.step == STEP_ONE && i_job.s2_v.step == STEP_ONE;
      end else begin
        in_plane_x_r <= i_job.src1.x;
        in_plane_y_r <= i_job.src1.y;
        in_same_r <= i_job.overlap.same[0];
        in_bpp_same_r <= fmt_bpp(
            i_job.src1.fmt
        ) == fmt_bpp(
            i_job.dst.fmt
        ) && !i_job.overlap.chroma[0] && i_job.src1.base == i_job.dst.base &&
            i_job.src1.stride == i_job.dst.stride;
        in_plane_unit_r <= i_job.s1_h.step == STEP_ONE && i_job.s1_v.step == STEP_ONE;
      end
      in_read1_r  <= !i_job.src1.solid;
      in_read2_r  <= i_job.src2_is_dst || !i_job.src2.solid;
      in_readm_r  <= !i_job.mask.solid;
      in_bpp1_r   <= src_load(i_job.src1.fmt);
      in_bpp2_r   <= i_job.src2_is_dst ? fmt_bpp(i_job.dst.fmt) : src_load(i_job.src2.fmt);
      in_bppm_r   <= fmt_bpp(i_job.mask.fmt);
      in_scale1_r <= !i_job.src1.solid;
      in_scale2_r <= !i_job.src2_is_dst && !i_job.src2.solid;
      in_s1_h_r   <= i_job.s1_h.step;
      in_s1_v_r   <= i_job.s1_v.step;
      in_s2_h_r   <= i_job.s2_h.step;
      in_s2_v_r   <= i_job.s2_v.step;
    end
  end

  // Clip bounding box, destination extent, scaling and read load
  itb_rect_t        box_clip_r;
  itb_coord_t       box_dst_x1_r;
  itb_coord_t       box_dst_y1_r;
  logic             box_unscaled_r;
  logic       [2:0] box_exp_h_r;
  logic       [2:0] box_exp_v_r;
  logic             box_wide_h_r;
  logic             box_wide_v_r;
  logic       [7:0] box_load_r;
  logic       [7:0] box_tile_load_r;
  logic             box_flagged_r;
  logic             box_translation_r;
  logic             box_rev_x_r;
  logic             box_rev_y_r;
  logic             box_row_clash_r;
  itb_coord_t       box_dy_r;
  logic             box_narrow_r;

  always_ff @(posedge i_clk) begin
    itb_rect_t              clip_box;
    logic      [SPAN_W-1:0] dst_x1;
    logic      [SPAN_W-1:0] dst_y1;
    logic                   scaled1;
    logic                   scaled2;
    logic      [       2:0] mask_bpp;
    logic      [       2:0] exp1_h;
    logic      [       2:0] exp1_v;
    logic      [       2:0] exp2_h;
    logic      [       2:0] exp2_v;
    logic      [       7:0] load1;
    logic      [       7:0] load2;
    logic      [       7:0] loadm;
    logic      [       7:0] tile1;
    logic      [       7:0] tile2;
    logic                   wrap1;
    logic                   wrap2;

    mask_bpp = (in_bppm_r == 3'd0) ? 3'd1 : in_bppm_r;
    clip_box = '{x0: '1, y0: '1, x1: '0, y1: '0};
    for (int unsigned rect = 0; rect < 4; rect++) begin
      if (in_clip_en_r[rect]) begin
        clip_box.x0 = min_coord(clip_box.x0, in_clip_r[rect].x0);
        clip_box.y0 = min_coord(clip_box.y0, in_clip_r[rect].y0);
        clip_box.x1 = max_coord(clip_box.x1, in_clip_r[rect].x1);
        clip_box.y1 = max_coord(clip_box.y1, in_clip_r[rect].y1);
      end
    end
    if (in_clip_en_r == '0) clip_box = '{x0: '0, y0: '0, x1: '1, y1: '1};
    box_clip_r <= clip_box;

    dst_x1 = {1'b0, in_dst_r.x0} + {1'b0, in_dst_r.x1};
    dst_y1 = {1'b0, in_dst_r.y0} + {1'b0, in_dst_r.y1};
    box_dst_x1_r <= (dst_x1 > SPAN_W'(in_surf_w_r)) ? in_surf_w_r : COORD_W'(dst_x1);
    box_dst_y1_r <= (dst_y1 > SPAN_W'(in_surf_h_r)) ? in_surf_h_r : COORD_W'(dst_y1);

    scaled1 = in_use1_r && in_scale1_r && (in_s1_h_r != STEP_ONE || in_s1_v_r != STEP_ONE);
    scaled2 = in_use2_r && in_scale2_r && (in_s2_h_r != STEP_ONE || in_s2_v_r != STEP_ONE);
    box_unscaled_r <= !scaled1 && !scaled2;

    exp1_h = (in_use1_r && in_scale1_r) ? step_exp(in_s1_h_r) : 3'd0;
    exp1_v = (in_use1_r && in_scale1_r) ? step_exp(in_s1_v_r) : 3'd0;
    exp2_h = (in_use2_r && in_scale2_r) ? step_exp(in_s2_h_r) : 3'd0;
    exp2_v = (in_use2_r && in_scale2_r) ? step_exp(in_s2_v_r) : 3'd0;
    box_exp_h_r <= (exp1_h > exp2_h) ? exp1_h : exp2_h;
    box_exp_v_r <= (exp1_v > exp2_v) ? exp1_v : exp2_v;
    box_wide_h_r <= !below_power(in_s1_h_r);
    box_wide_v_r <= !below_power(in_s1_v_r);

    // Overlap: directions from the overlapping plane, translation test. A read
    // back of a subsampled destination is serialized even when its source is a
    // translation, because the chroma at a tile edge is filtered from pixels
    // that the neighbouring tile writes, and a column walked right to left would
    // read the pair that the column on its right has already rewritten.
    box_flagged_r <= (in_overlap_r != '0) || in_read_back_pairs_r;
    box_translation_r <= (in_overlap_r == 2'b01 || in_overlap_r == 2'b10) &&
        in_mode_r == MODE_IDENTITY && in_plane_unit_r && !in_repeat_r && in_same_r &&
        in_bpp_same_r && !in_read_back_pairs_r;
    box_rev_x_r <= in_same_r && in_dst_r.x0 > in_plane_x_r;
    box_rev_y_r <= in_same_r && in_dst_r.y0 > in_plane_y_r;
    box_row_clash_r <= in_dst_r.y0 == in_plane_y_r && in_dst_r.x0 > in_plane_x_r;
    box_dy_r <= in_dst_r.y0 - in_plane_y_r;
    box_narrow_r <= in_dst_r.x1 <= itb_coord_t'(SLICE_MAX_W / 2);

    // Mask formats below a byte count as one byte per pixel. A wrapped source
    // adds the cost of its pieces, which differs between slices and rotation tiles.
    load1 = (in_use1_r && in_read1_r) ? 8'(in_bpp1_r) : 8'd0;
    load2 = (in_use2_r && in_read2_r) ? 8'(in_bpp2_r) : 8'd0;
    loadm = (in_usem_r && in_readm_r) ? 8'(mask_bpp) : 8'd0;
    wrap1 = in_repeat_r && in_use1_r && in_read1_r && in_scale1_r;
    wrap2 = in_repeat_r && in_use2_r && in_read2_r && in_scale2_r;
    tile1 = load1;
    tile2 = load2;
    if (wrap1) begin
      load1 += 8'(wrap_cost(in_w1_r, in_yuv1_r, in_bpp1_r, 1'b0));
      tile1 += 8'(wrap_cost(in_w1_r, in_yuv1_r, in_bpp1_r, 1'b1));
    end
    if (wrap2) begin
      load2 += 8'(wrap_cost(in_w2_r, in_yuv2_r, in_bpp2_r, 1'b0));
      tile2 += 8'(wrap_cost(in_w2_r, in_yuv2_r, in_bpp2_r, 1'b1));
    end
    box_load_r <= load1 + load2 + loadm;
    box_tile_load_r <= tile1 + tile2 + loadm;
  end

  // Serialized and right-to-left walks, shared by the tile shape and the column grid
  logic box_serial;
  logic box_walk_back;

  assign box_serial    = box_flagged_r && !box_translation_r;
  assign box_walk_back = box_flagged_r && box_rev_x_r;

  // Window, walk mode and tile shape
  always_ff @(posedge i_clk) begin
    itb_rect_t        win;
    logic             transposed;
    logic             slice;
    logic             serial;
    logic             slice_safe;
    logic             short_rise;
    logic       [2:0] exp_w;
    logic       [2:0] exp_h;
    logic       [2:0] exp_max;
    logic       [2:0] shrink;
    logic       [2:0] shrink_rows;
    logic       [2:0] shrink_cols;
    logic       [2:0] serial_log2;
    logic       [2:0] serial_limit;
    logic       [3:0] tw_log2;
    logic       [5:0] th;
    logic       [5:0] slice_th;
    itb_coord_t       rise;

    win.x0 = max_coord(in_dst_r.x0, box_clip_r.x0);
    win.y0 = max_coord(in_dst_r.y0, box_clip_r.y0);
    win.x1 = min_coord(box_dst_x1_r, box_clip_r.x1);
    win.y1 = min_coord(box_dst_y1_r, box_clip_r.y1);
    o_win   <= win;
    o_empty <= (win.x0 >= win.x1) || (win.y0 >= win.y1);

    // Slice rows keep each stream under 4,096 pixels and the tile under 16 KB
    // A row may start and end in partial beats, up to 62 bytes per stream, so
    // full-width slices take one row fewer than a power of two. A destination
    // at most 256 pixels wide never fills a slice row, so it takes the rows of
    // half a slice. That keeps a 256x64 ARGB8888 job at eight slices of 8 rows,
    // where 7 rows left a one-row slice that could not cover the read latency
    // of the tile behind it. Subsampled destinations keep whole row pairs.
    slice_th = slice_rows(box_narrow_r, box_load_r);
    if (in_pair_dst_r) slice_th = (slice_th == 6'd1) ? 6'd2 : (slice_th & ~6'd1);

    // A translation that runs bottom up reads each row before it is overwritten
    // only if no slice tile is taller than the shift, so the tile height is cut to
    // the shift (kept even for 4:2:0). A shift to the right within one row is left
    // to the rotation buffer, which holds the whole tile before writing any of it.
    rise = in_dst_pairs_r ? {box_dy_r[COORD_W-1:1], 1'b0} : box_dy_r;
    short_rise = box_rev_y_r && rise < itb_coord_t'(slice_th);
    slice_safe = !box_row_clash_r && !(short_rise && rise == '0);
    if (short_rise) slice_th = 6'(rise);

    transposed = in_mode_r inside {MODE_ROT90, MODE_ROT270, MODE_ROT90_MX, MODE_ROT90_MY};
    serial = box_serial;
    slice = (!in_use1_r && !in_use2_r) ||
        (box_unscaled_r && in_mode_r inside {MODE_IDENTITY, MODE_VFLIP} &&
         (!box_flagged_r || (box_translation_r && slice_safe)));
    o_slice  <= slice;
    o_serial <= serial;
    o_rev_x  <= box_walk_back;
    o_rev_y  <= box_flagged_r && box_rev_y_r;
    o_paired <= !slice && in_use1_r && !in_use2_r;
    o_down   <= slice && in_mode_r == MODE_VFLIP;
    o_use1   <= in_use1_r;
    o_use2   <= in_use2_r;
    o_usem   <= in_usem_r;

    // Slice rows keep each stream under 4,096 pixels and the tile under 16 KB.
    // Subsampled destinations halve the width to make room for the extra chroma
    // column and keep every tile edge even. A wrapped source shrinks the tile
    // by its read load, source rows first, because a looped row and the chroma
    // rows of a wrapped 4:2:0 row cost the whole rect row however short the
    // tile row is. Under a rotation the source rows run along the tile width.
    exp_w   = transposed ? box_exp_v_r : box_exp_h_r;
    exp_h   = transposed ? box_exp_h_r : box_exp_v_r;
    exp_max = (box_exp_h_r > box_exp_v_r) ? box_exp_h_r : box_exp_v_r;
    if (box_tile_load_r <= 8'd8) shrink = 3'd0;
    else if (box_tile_load_r <= 8'd16) shrink = 3'd1;
    else if (box_tile_load_r <= 8'd32) shrink = 3'd2;
    else if (box_tile_load_r <= 8'd64) shrink = 3'd3;
    else if (box_tile_load_r <= 8'd128) shrink = 3'd4;
    else shrink = 3'd5;
    if (!in_repeat_r) shrink = 3'd0;
    shrink_rows = (shrink + 3'd1) >> 1;
    shrink_cols = shrink >> 1;
    // An area-scaled 4:2:0 source read alone keeps up to 64 pixels a side, twice
    // the rows and row length of the general rule, because its 32-byte rows cost
    // one read burst each and the outstanding-burst cap then limits the rate.
    // An axis whose step lies just below a power of two keeps the general rule.
    if (in_area420_r && in_use1_r && in_read1_r && box_load_r == 8'd2 && !in_repeat_r) begin
      if (exp_w != 3'd0 && (transposed ? box_wide_v_r : box_wide_h_r)) exp_w = exp_w - 3'd1;
      if (exp_h != 3'd0 && (transposed ? box_wide_h_r : box_wide_v_r)) exp_h = exp_h - 3'd1;
    end
    if (slice) begin
      tw_log2 = 4'(SLICE_LOG2) - 4'(in_pair_dst_r);
      th = slice_th;
      if (box_load_r > 8'd128) tw_log2 = tw_log2 - 4'd4;
      else if (box_load_r > 8'd64) tw_log2 = tw_log2 - 4'd3;
      else if (box_load_r > 8'd32) tw_log2 = tw_log2 - 4'd2;
      else if (box_load_r > 8'd16) tw_log2 = tw_log2 - 4'd1;
    end else if (serial) begin
      // Square tiles sized by the largest step, on the grid of the tile side.
      // A subsampled destination takes no extra chroma column on the grid line,
      // because every serialized tile is subsampled on its own. Only a tile that
      // the clip box cuts takes it, and that tile is narrower than the side.
      // REPEAT halves the side, because a looped row reads its whole rect row.
      // It goes down to 1 above a step of 8, where a side of 2 would cover 33
      // source rows of each source, but a subsampled destination keeps 2 so
      // that every pair and 2x2 quad lies in one tile.
      serial_log2  = exp_max + 3'(in_repeat_r);
      serial_limit = (in_repeat_r && !in_pair_dst_r) ? 3'(TILE_LOG2) : 3'(TILE_LOG2 - 1);
      if (serial_log2 > serial_limit) serial_log2 = serial_limit;
      tw_log2 = 4'(TILE_LOG2) - 4'(serial_log2);
      th = 6'(TILE_DIM) >> serial_log2;
    end else begin
      tw_log2 = 4'(TILE_LOG2) - 4'(exp_w) - 4'(in_pair_dst_r) -
          4'(transposed ? shrink_rows : shrink_cols);
      th = 6'(TILE_DIM) >> (4'(exp_h) + 4'(transposed ? shrink_cols : shrink_rows));
      if (tw_log2 > 4'(TILE_LOG2) || tw_log2 < 4'(in_pair_dst_r)) tw_log2 = 4'(in_pair_dst_r);
    end
    if (th == 6'd0 || (in_pair_dst_r && th < 6'd2)) th = in_pair_dst_r ? 6'd2 : 6'd1;
    o_tw_log2  <= TW_LOG2_W'(tw_log2);
    o_th       <= TH_W'(th);

    // The last-column rule cuts half a column early, which must leave the cut
    // on a 128-byte line. RGB888 lines start a pixel every 128 pixels.
    o_half_cut <= !serial && ((32'd1 << tw_log2) >> 1) > 32'(in_line_mask_r);

    o_wprime   <= transposed ? in_dst_r.y1 : in_dst_r.x1;
    o_hprime   <= transposed ? in_dst_r.x1 : in_dst_r.y1;
  end

  // Column grid. Column edges fall on 128-byte lines of the destination, and
  // the grid starts at the line that holds the window's first pixel, or ends at
  // the line end after its last pixel when the columns run right to left, so
  // the first column is short by less than one line. The window edge is the
  // rect edge or the clip edge, and both sums are formed while the two are
  // compared. Serialized tiles keep the grid of multiples of their side.
  logic [GRID_W-1:0] box_line_end_r;

  always_ff @(posedge i_clk) begin
    box_line_end_r <= GRID_W'(in_line_phase_r) + GRID_W'(in_line_mask_r);
  end

  always_ff @(posedge i_clk) begin
    logic              clip_edge;
    logic [GRID_W-1:0] line_lead;
    logic [GRID_W-1:0] line_rect;
    logic [GRID_W-1:0] line_clip;
    logic [GRID_W-1:0] line;

    clip_edge = box_walk_back ? box_clip_r.x1 < box_dst_x1_r : box_clip_r.x0 > in_dst_r.x0;
    line_lead = box_walk_back ? box_line_end_r : GRID_W'(in_line_phase_r);
    line_rect = line_lead + GRID_W'(box_walk_back ? box_dst_x1_r : in_dst_r.x0);
    line_clip = line_lead + GRID_W'(box_walk_back ? box_clip_r.x1 : box_clip_r.x0);
    line = clip_edge ? line_clip : line_rect;
    if (box_serial) o_grid <= '0;
    else o_grid <= GRID_W'(in_line_phase_r) - (line & ~GRID_W'(in_line_mask_r));
  end

  assign o_info_valid = (in_state_r == IN_WRITE);
  assign o_tag        = in_tag_r;

`ifndef SYNTHESIS
  a_one_job_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_fire |-> in_state_r == IN_IDLE);
  a_slice_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_info_valid && o_slice |->
          32'(o_th) * (((box_narrow_r && o_tw_log2 > TW_LOG2_W'(SLICE_LOG2 - 1)) ?
          32'(SLICE_MAX_W / 2) : (32'd1 << o_tw_log2)) * 32'(box_load_r) + 32'd186) <=
          TILE_MAX_READ_BYTES);
  a_slice_most_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_info_valid && o_slice && !in_pair_dst_r && !box_rev_y_r && box_load_r <= 8'd16 |->
          o_th == TH_W'(8) ||
          32'(o_th + 1'b1) * (32'd512 * 32'(box_load_r) + 32'd186) > TILE_MAX_READ_BYTES);
  // Serialized tiles of a subsampled destination keep whole pairs and 2x2 quads
  a_serial_pair_side :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_info_valid && o_serial && in_pair_dst_r |-> o_tw_log2 != '0 && o_th >= TH_W'(2));
  // A read back of a subsampled destination is never a translation
  a_read_back_pairs_serial :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_info_valid && in_read_back_pairs_r |-> o_serial && !o_slice);
  // The window's near edge lies less than one 128-byte line inside its column
  a_first_column :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_info_valid && !o_serial |->
          ((o_rev_x ? GRID_W'(0) - o_grid - GRID_W'(o_win.x1) : o_grid + GRID_W'(o_win.x0)) &
          GRID_W'((32'd1 << o_tw_log2) - 32'd1)) <= GRID_W'(in_line_mask_r));
  a_info_after_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_fire |-> ##3 o_info_valid);
`endif

endmodule
