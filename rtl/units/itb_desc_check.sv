// Descriptor validation for itb_desc. The rule checks are computed in the start
// cycle, and the byte spans of both destination planes and then of every read
// plane are formed through one span unit and one shared multiplier, one product
// per cycle, so the overlap flag costs no divide and one multiply per stage. Each
// read span is compared with the kept destination spans as its addresses come
// out. The caller holds i_job stable from i_start until o_done.
module itb_desc_check
  import itb_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_start,
    input  itb_job_t   i_job,
    output logic       o_busy,
    output logic       o_done,
    output itb_syn_e   o_syndrome,
    output itb_meets_t o_overlap
);

  localparam int unsigned SURFACES = 4;
  localparam int unsigned SURF_SRC1 = 0;
  localparam int unsigned SURF_SRC2 = 1;
  localparam int unsigned SURF_MASK = 2;
  localparam int unsigned SURF_DST = 3;

  // Byte spans in product order, the destination planes first
  localparam int unsigned SPANS = 7;
  localparam int unsigned SPAN_DST = 0;
  localparam int unsigned SPAN_DST_C = 1;
  localparam int unsigned SPAN_SRC1 = 2;
  localparam int unsigned SPAN_SRC1_C = 3;
  localparam int unsigned SPAN_SRC2 = 4;
  localparam int unsigned SPAN_SRC2_C = 5;
  localparam int unsigned SPAN_MASK = 6;
  localparam int unsigned DST_SPANS = 2;
  localparam int unsigned PRODUCTS = 2 * SPANS;
  localparam int unsigned READ_SPAN_OF[3] = '{SPAN_SRC1, SPAN_SRC2, SPAN_MASK};
  localparam int unsigned PRODUCT_IW = $clog2(PRODUCTS);
  localparam int unsigned SPAN_IW = $clog2(SPANS);

  localparam int unsigned PRODUCT_W = COORD_W + STRIDE_W;
  localparam int unsigned XBYTES_W = COORD_W + 3;
  localparam int unsigned SUM_W = PRODUCT_W + 1;
  localparam int unsigned LOW_W = 20;
  localparam int unsigned HIGH_W = ADDR_W - LOW_W;
  localparam logic [STEP_W-1:0] STEP_MIN = STEP_W'(32'h0010_0000);
  localparam logic [STEP_W-1:0] STEP_MAX = STEP_W'(32'h1000_0000);
  localparam logic [STEP_W-1:0] STEP_POLY_MAX = STEP_W'(32'h0200_0000);
  localparam int unsigned PD_LAST = 12;
  localparam logic [1:0] OPKIND_RESERVED = 2'd3;

  // Rule helpers
  function automatic logic swizzle_ok(logic [7:0] swizzle);
    logic [3:0] seen;
    seen = '0;
    for (int c = 0; c < 4; c++) seen[swizzle[c*2+:2]] = 1'b1;
    return seen == 4'hF;
  endfunction

  function automatic logic swizzled(itb_fmt_e fmt);
    return (fmt == FMT_ARGB8888) || (fmt == FMT_YUV444) || (fmt == FMT_YUV422);
  endfunction

  function automatic logic is_yuv(itb_fmt_e fmt);
    return (fmt == FMT_YUV444) || (fmt == FMT_YUV422) || (fmt == FMT_YUV420_2P);
  endfunction

  function automatic logic fmt_bad(itb_fmt_e fmt);
    return 5'(fmt) > 5'(FMT_YUV420_2P);
  endfunction

  function automatic logic csc_bad(itb_csc_e csc);
    return 4'(csc) > 4'(CSC_CUSTOM);
  endfunction

  function automatic logic step_ok(logic [STEP_W-1:0] step);
    return (step >= STEP_MIN) && (step <= STEP_MAX);
  endfunction

  function automatic logic poly_bad(logic poly, logic [STEP_W-1:0] step);
    return poly && (step > STEP_POLY_MAX);
  endfunction

  function automatic logic rect_inside(itb_coord_t x, itb_coord_t y, itb_coord_t w, itb_coord_t h,
                                       itb_coord_t surf_w, itb_coord_t surf_h);
    logic [COORD_W:0] right;
    logic [COORD_W:0] bottom;
    right  = {1'b0, x} + {1'b0, w};
    bottom = {1'b0, y} + {1'b0, h};
    return (w != '0) && (h != '0) && (right <= {1'b0, surf_w}) && (bottom <= {1'b0, surf_h});
  endfunction

  // Base and stride of both planes must be multiples of the pixel size
  function automatic logic aligned(itb_fmt_e fmt, logic [1:0] plane0_low, logic plane1_odd);
    case (fmt)
      FMT_ARGB8888, FMT_YUV444: return plane0_low == 2'b00;
      FMT_RGB565, FMT_ARGB1555, FMT_ARGB4444, FMT_YUV422: return !plane0_low[0];
      FMT_YUV420_2P: return !plane1_odd;
      default: return 1'b1;
    endcase
  endfunction

  // Byte offsets in a row of plane 0: the first byte of pixel x, or one past the
  // last byte of pixel x - 1. Sub-byte pixels round outwards to whole bytes and
  // YUV422 to whole pair words.
  function automatic logic [XBYTES_W-1:0] row_bytes(logic [COORD_W:0] x, itb_fmt_e fmt,
                                                    logic to_end);
    logic [XBYTES_W-1:0] wide;
    logic [XBYTES_W-1:0] pair;
    wide = XBYTES_W'(x);
    pair = XBYTES_W'({x[COORD_W:1], 1'b0}) + (to_end && x[0] ? XBYTES_W'(2) : '0);
    case (fmt)
      FMT_ARGB8888, FMT_YUV444: return wide << 2;
      FMT_RGB888: return (wide << 1) + wide;
      FMT_RGB565, FMT_ARGB1555, FMT_ARGB4444: return wide << 1;
      FMT_YUV422: return pair << 1;
      FMT_A1, FMT_MONO1: return (wide + (to_end ? XBYTES_W'(7) : '0)) >> 3;
      FMT_MONO2: return (wide + (to_end ? XBYTES_W'(3) : '0)) >> 2;
      FMT_MONO4: return (wide + (to_end ? XBYTES_W'(1) : '0)) >> 1;
      default: return wide;
    endcase
  endfunction

  // Chroma plane of YUV420_2P: one U, V byte pair per two pixels
  function automatic logic [XBYTES_W-1:0] chroma_bytes(logic [COORD_W:0] x, logic to_end);
    return XBYTES_W'({x[COORD_W:1], 1'b0}) + (to_end && x[0] ? XBYTES_W'(2) : '0);
  endfunction

  // Surfaces. Checked surfaces are the present ones that are not solid, and the
  // destination read back counts as the destination.
  itb_surf_t  [SURFACES-1:0] surf;
  logic       [SURFACES-1:0] used;
  logic                      rop_uses_src;
  logic                      rop_uses_dst;
  logic                      dst_window;
  itb_coord_t                dst_right;
  itb_coord_t                dst_bottom;

  assign surf[SURF_SRC1] = i_job.src1;
  assign surf[SURF_SRC2] = i_job.src2;
  assign surf[SURF_MASK] = i_job.mask;
  assign surf[SURF_DST] = i_job.dst;
  assign used[SURF_SRC1] = i_job.src1_en && !i_job.src1.solid;
  assign used[SURF_SRC2] = i_job.src2_en && !i_job.src2_is_dst && !i_job.src2.solid;
  assign used[SURF_MASK] = i_job.mask_en && !i_job.mask.solid;
  assign used[SURF_DST] = 1'b1;

  // A ROP3 output bit is indexed by (P<<2)|(S<<1)|D
  assign rop_uses_src = |(((i_job.rop3 >> 2) ^ i_job.rop3) & 8'h33);
  assign rop_uses_dst = |(((i_job.rop3 >> 1) ^ i_job.rop3) & 8'h55);

  // Destination window: the rect clipped to the surface
  always_comb begin
    logic [COORD_W:0] right;
    logic [COORD_W:0] bottom;
    right = {1'b0, i_job.dst.x} + {1'b0, i_job.dst.w};
    bottom = {1'b0, i_job.dst.y} + {1'b0, i_job.dst.h};
    dst_right = (right > {1'b0, i_job.dst.surf_w}) ? i_job.dst.surf_w : right[COORD_W-1:0];
    dst_bottom = (bottom > {1'b0, i_job.dst.surf_h}) ? i_job.dst.surf_h : bottom[COORD_W-1:0];
    dst_window = (i_job.dst.x < dst_right) && (i_job.dst.y < dst_bottom);
  end

  // Rule checks
  logic bad_format;
  logic bad_dst_fmt;
  logic bad_op;
  logic bad_step;
  logic bad_polyphase;
  logic odd_edge;
  logic bad_geometry;
  logic bad_swizzle;
  logic bad_sources;
  logic bad_mask;
  logic [SURFACES-1:0] rect_ok;
  logic [SURFACES-1:0] aligned_ok;

  always_comb begin
    itb_fmt_e dst_fmt;
    itb_fmt_e mask_fmt;
    logic     readback;
    logic     bad_csc;
    logic     bad_code;
    logic     odd_x;
    logic     odd_y;
    dst_fmt = i_job.dst.fmt;
    mask_fmt = i_job.mask.fmt;
    readback = i_job.src2_en && i_job.src2_is_dst;

    bad_dst_fmt = (dst_fmt == FMT_A1) || (dst_fmt == FMT_MONO1) || (dst_fmt == FMT_MONO2) ||
        (dst_fmt == FMT_MONO4) || (dst_fmt == FMT_CLUT8);

    // A CSC code counts only on a YUV surface, and CSC2 also covers the read back
    bad_csc = (used[SURF_SRC1] && is_yuv(i_job.src1.fmt) && csc_bad(i_job.csc1)) ||
        (used[SURF_SRC2] && is_yuv(i_job.src2.fmt) && csc_bad(i_job.csc2)) ||
        (readback && is_yuv(dst_fmt) && csc_bad(i_job.csc2)) ||
        (is_yuv(dst_fmt) && csc_bad(i_job.cscd));

    bad_code = 1'b0;
    for (int s = 0; s < SURFACES; s++) bad_code = bad_code || (used[s] && fmt_bad(surf[s].fmt));
    bad_format = bad_csc || bad_code;

    bad_op = (2'(i_job.opkind) == OPKIND_RESERVED) ||
        ((i_job.opkind == OP_BLEND) && (4'(i_job.pd) > 4'(PD_LAST)));

    bad_step = (used[SURF_SRC1] && !(step_ok(i_job.s1_h.step) && step_ok(i_job.s1_v.step))) ||
        (used[SURF_SRC2] && !(step_ok(i_job.s2_h.step) && step_ok(i_job.s2_v.step)));

    bad_polyphase = (used[SURF_SRC1] && (poly_bad(i_job.s1_h.poly, i_job.s1_h.step) ||
                                         poly_bad(i_job.s1_v.poly, i_job.s1_v.step))) ||
        (used[SURF_SRC2] && (poly_bad(i_job.s2_h.poly, i_job.s2_h.step) ||
                             poly_bad(i_job.s2_v.poly, i_job.s2_v.step)));

    odd_x = i_job.dst.x[0] || i_job.dst.w[0] || i_job.dst.surf_w[0];
    odd_y = i_job.dst.y[0] || i_job.dst.h[0] || i_job.dst.surf_h[0];
    for (int k = 0; k < 4; k++) begin
      if (i_job.clip_en[k]) begin
        odd_x = odd_x || i_job.clip[k].x0[0] || i_job.clip[k].x1[0];
        odd_y = odd_y || i_job.clip[k].y0[0] || i_job.clip[k].y1[0];
      end
    end
    odd_edge = ((dst_fmt == FMT_YUV422) && odd_x) ||
        ((dst_fmt == FMT_YUV420_2P) && (odd_x || odd_y));

    // The destination rect may be empty or leave the surface, only its window is written
    for (int s = 0; s < SURFACES; s++) begin
      rect_ok[s] =
          rect_inside(surf[s].x, surf[s].y, surf[s].w, surf[s].h, surf[s].surf_w, surf[s].surf_h);
      aligned_ok[s] = aligned(surf[s].fmt, surf[s].base[1:0] | surf[s].stride[1:0],
                              surf[s].base1[0] | surf[s].stride1[0]);
    end
    bad_geometry = !aligned_ok[SURF_DST];
    for (int s = 0; s < SURF_DST; s++) begin
      bad_geometry = bad_geometry || (used[s] && !(rect_ok[s] && aligned_ok[s]));
    end

    bad_swizzle = !(swizzled(dst_fmt) ? swizzle_ok(i_job.dst.swizzle) : 1'b1);
    for (int s = 0; s < SURF_DST; s++) begin
      bad_swizzle = bad_swizzle ||
          (used[s] && swizzled(surf[s].fmt) && !swizzle_ok(surf[s].swizzle));
    end

    bad_sources = 1'b0;
    if (i_job.opkind == OP_BLEND) begin
      bad_sources = !i_job.src1_en ||
          (!i_job.src2_en && (i_job.pd != PD_CLEAR) && (i_job.pd != PD_SRC));
    end else if (i_job.opkind == OP_ROP) begin
      bad_sources = (rop_uses_src && !i_job.src1_en) || (rop_uses_dst && !i_job.src2_en);
    end

    bad_mask = used[SURF_MASK] && (mask_fmt != FMT_A8) && (mask_fmt != FMT_A1);
  end

  // Spans of the planes. The caller holds i_job, so the span unit selects the
  // fields of one product per cycle instead of keeping every span in flops.
  logic       [SPANS-1:0] span_active;
  itb_coord_t             dst_right_r;
  itb_coord_t             dst_last_row_r;
  logic       [SPANS-1:0] active_r;

  always_comb begin
    span_active[SPAN_DST]   = dst_window;
    span_active[SPAN_DST_C] = dst_window && (i_job.dst.fmt == FMT_YUV420_2P);
    for (int s = 0; s < SURF_DST; s++) begin
      span_active[READ_SPAN_OF[s]] = used[s] && (surf[s].w != '0) && (surf[s].h != '0);
      if (s != SURF_MASK) begin
        span_active[READ_SPAN_OF[s]+1] =
            span_active[READ_SPAN_OF[s]] && (surf[s].fmt == FMT_YUV420_2P);
      end
    end
  end

  // Control
  logic                      busy_r;
  logic                      issue_r;
  logic     [PRODUCT_IW-1:0] count_r;
  logic                      valid_a_r;
  logic                      valid_b_r;
  logic                      valid_c_r;
  logic                      valid_d_r;
  logic                      valid_e_r;
  logic                      valid_f_r;
  logic                      combine_r;
  logic                      done_r;
  itb_syn_e                  rule_syn_r;
  logic     [PRODUCT_IW-1:0] index_f_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r    <= 1'b0;
      issue_r   <= 1'b0;
      count_r   <= '0;
      valid_a_r <= 1'b0;
      valid_b_r <= 1'b0;
      valid_c_r <= 1'b0;
      valid_d_r <= 1'b0;
      valid_e_r <= 1'b0;
      valid_f_r <= 1'b0;
      combine_r <= 1'b0;
      done_r    <= 1'b0;
    end else begin
      if (i_start && !busy_r) begin
        busy_r  <= 1'b1;
        issue_r <= 1'b1;
        count_r <= '0;
      end else if (issue_r) begin
        count_r <= count_r + 1'b1;
        if (count_r == PRODUCT_IW'(PRODUCTS - 1)) issue_r <= 1'b0;
      end
      valid_a_r <= issue_r;
      valid_b_r <= valid_a_r;
      valid_c_r <= valid_b_r;
      valid_d_r <= valid_c_r;
      valid_e_r <= valid_d_r;
      valid_f_r <= valid_e_r;
      combine_r <= valid_f_r && (index_f_r == PRODUCT_IW'(PRODUCTS - 1));
      done_r    <= combine_r;
      if (combine_r) busy_r <= 1'b0;
    end
  end

  // Start: rules and the destination window
  always_ff @(posedge i_clk) begin
    if (i_start && !busy_r) begin
      if (bad_format) rule_syn_r <= SYN_BAD_FORMAT;
      else if (bad_dst_fmt) rule_syn_r <= SYN_BAD_DST_FMT;
      else if (bad_op) rule_syn_r <= SYN_BAD_OP;
      else if (bad_step) rule_syn_r <= SYN_BAD_STEP;
      else if (bad_polyphase) rule_syn_r <= SYN_BAD_POLYPHASE;
      else if (odd_edge) rule_syn_r <= SYN_ODD_EDGE;
      else if (bad_geometry) rule_syn_r <= SYN_BAD_GEOMETRY;
      else if (bad_swizzle) rule_syn_r <= SYN_BAD_SWIZZLE;
      else if (bad_sources) rule_syn_r <= SYN_BAD_SOURCES;
      else if (bad_mask) rule_syn_r <= SYN_BAD_MASK;
      else rule_syn_r <= SYN_NONE;

      active_r       <= span_active;
      dst_right_r    <= dst_right;
      dst_last_row_r <= dst_bottom - 1'b1;
    end
  end

  // Span unit: surface fields of the product, then its row and column
  logic       [PRODUCT_IW-1:0] index_a_r;
  itb_coord_t                  row_a_r;
  logic       [     COORD_W:0] column_a_r;
  itb_fmt_e                    fmt_a_r;
  logic                        chroma_a_r;
  logic       [  STRIDE_W-1:0] stride_a_r;
  itb_addr_t                   base_a_r;

  always_ff @(posedge i_clk) begin
    logic       [SPAN_IW-1:0] span;
    logic                     last;
    logic                     chroma;
    // verilator lint_off UNUSEDSIGNAL
    // Color, swizzle and flags of the plane play no part in its span
    itb_surf_t                plane;
    // verilator lint_on UNUSEDSIGNAL
    itb_coord_t               row;
    logic       [  COORD_W:0] column;
    span = count_r[PRODUCT_IW-1:1];
    last = count_r[0];
    chroma = (span == SPAN_IW'(SPAN_DST_C)) || (span == SPAN_IW'(SPAN_SRC1_C)) ||
        (span == SPAN_IW'(SPAN_SRC2_C));
    case (span)
      SPAN_IW'(SPAN_SRC1), SPAN_IW'(SPAN_SRC1_C): plane = i_job.src1;
      SPAN_IW'(SPAN_SRC2), SPAN_IW'(SPAN_SRC2_C): plane = i_job.src2;
      SPAN_IW'(SPAN_MASK): plane = i_job.mask;
      default: plane = i_job.dst;
    endcase

    // The destination spans cover its window only
    if (span <= SPAN_IW'(SPAN_DST_C)) begin
      row = last ? dst_last_row_r : plane.y;
      column = last ? {1'b0, dst_right_r} : {1'b0, plane.x};
    end else begin
      row = last ? plane.y + plane.h - 1'b1 : plane.y;
      column = {1'b0, plane.x} + (last ? {1'b0, plane.w} : '0);
    end

    index_a_r  <= count_r;
    row_a_r    <= chroma ? row >> 1 : row;
    column_a_r <= column;
    fmt_a_r    <= plane.fmt;
    chroma_a_r <= chroma;
    stride_a_r <= chroma ? plane.stride1 : plane.stride;
    base_a_r   <= chroma ? plane.base1 : plane.base;
  end

  // Address pipeline: even products are the first byte, odd ones one past the last
  logic      [ PRODUCT_IW-1:0] index_b_r;
  logic      [ PRODUCT_IW-1:0] index_c_r;
  logic      [ PRODUCT_IW-1:0] index_d_r;
  logic      [ PRODUCT_IW-1:0] index_e_r;
  logic      [   XBYTES_W-1:0] bytes_b_r;
  itb_addr_t                   base_b_r;
  itb_addr_t                   base_c_r;
  logic      [  PRODUCT_W-1:0] product_b_r;
  logic      [      SUM_W-1:0] sum_c_r;
  logic      [        LOW_W:0] low_d_r;
  logic      [SUM_W-LOW_W-1:0] sum_high_d_r;
  logic      [     HIGH_W-1:0] base_high_d_r;
  itb_addr_t                   addr_e_r;

  always_ff @(posedge i_clk) begin
    logic last;
    last = index_a_r[0];

    index_b_r <= index_a_r;
    product_b_r <= row_a_r * stride_a_r;
    bytes_b_r <= chroma_a_r ? chroma_bytes(column_a_r, last) : row_bytes(column_a_r, fmt_a_r, last);
    base_b_r <= base_a_r;

    index_c_r <= index_b_r;
    sum_c_r <= SUM_W'(product_b_r) + SUM_W'(bytes_b_r);
    base_c_r <= base_b_r;

    // The 40-bit add is split at bit 20 over two stages
    index_d_r <= index_c_r;
    low_d_r <= (LOW_W + 1)'(base_c_r[LOW_W-1:0]) + (LOW_W + 1)'(sum_c_r[LOW_W-1:0]);
    sum_high_d_r <= sum_c_r[SUM_W-1:LOW_W];
    base_high_d_r <= base_c_r[ADDR_W-1:LOW_W];

    index_e_r <= index_d_r;
    addr_e_r <= {
      base_high_d_r + HIGH_W'(sum_high_d_r) + HIGH_W'(low_d_r[LOW_W]), low_d_r[LOW_W-1:0]
    };
  end

  // Overlap. The destination spans come out first and are kept, and every read
  // span is compared with them as its two addresses pass: its start below the
  // destination end, then the destination start below its end. The compares
  // are split at bit 20 over two stages.
  itb_addr_t  [DST_SPANS-1:0]                dst_start_r;
  itb_addr_t  [DST_SPANS-1:0]                dst_end_r;
  logic       [DST_SPANS-1:0]                high_less_r;
  logic       [DST_SPANS-1:0]                high_equal_r;
  logic       [DST_SPANS-1:0]                low_less_r;
  logic       [DST_SPANS-1:0]                start_less_r;
  logic       [    SPANS-1:0][DST_SPANS-1:0] meet_r;
  itb_meets_t                                overlap_r;
  itb_syn_e                                  syndrome_r;

  always_ff @(posedge i_clk) begin
    logic [SPAN_IW-1:0] span_e;
    logic [SPAN_IW-1:0] span_f;
    span_e = index_e_r[PRODUCT_IW-1:1];
    span_f = index_f_r[PRODUCT_IW-1:1];

    if (valid_e_r && (span_e < SPAN_IW'(DST_SPANS))) begin
      if (index_e_r[0]) dst_end_r[span_e[0]] <= addr_e_r;
      else dst_start_r[span_e[0]] <= addr_e_r;
    end

    index_f_r <= index_e_r;
    for (int d = 0; d < DST_SPANS; d++) begin
      itb_addr_t left;
      itb_addr_t right;
      left  = index_e_r[0] ? dst_start_r[d] : addr_e_r;
      right = index_e_r[0] ? addr_e_r : dst_end_r[d];
      high_less_r[d]  <= left[ADDR_W-1:LOW_W] < right[ADDR_W-1:LOW_W];
      high_equal_r[d] <= left[ADDR_W-1:LOW_W] == right[ADDR_W-1:LOW_W];
      low_less_r[d]   <= left[LOW_W-1:0] < right[LOW_W-1:0];
    end

    if (i_start && !busy_r) meet_r <= '0;
    if (valid_f_r && (span_f >= SPAN_IW'(DST_SPANS))) begin
      logic [DST_SPANS-1:0] less;
      less = high_less_r | (high_equal_r & low_less_r);
      if (!index_f_r[0]) begin
        start_less_r <= less;
      end else begin
        for (int d = 0; d < DST_SPANS; d++) begin
          if (active_r[span_f] && active_r[d] && start_less_r[d] && less[d]) begin
            meet_r[span_f][d] <= 1'b1;
          end
        end
      end
    end
  end

  // Every source plane is compared with every destination plane. A source
  // meets through chroma when its chroma plane meets or its luma plane meets
  // the destination chroma plane, and it is same-plane when a pair that meets
  // has equal base and stride, which decides the walk directions.
  logic [1:0][1:0][DST_SPANS-1:0] plane_equal;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      for (int p = 0; p < 2; p++) begin
        for (int d = 0; d < DST_SPANS; d++) begin
          itb_addr_t                src_base;
          logic      [STRIDE_W-1:0] src_stride;
          itb_addr_t                dst_base;
          logic      [STRIDE_W-1:0] dst_stride;
          src_base = (p == 0) ? surf[s].base : surf[s].base1;
          src_stride = (p == 0) ? surf[s].stride : surf[s].stride1;
          dst_base = (d == SPAN_DST) ? i_job.dst.base : i_job.dst.base1;
          dst_stride = (d == SPAN_DST) ? i_job.dst.stride : i_job.dst.stride1;
          plane_equal[s][p][d] = (src_base == dst_base) && (src_stride == dst_stride);
        end
      end
    end
  end

  // A mask meeting the destination is a geometry fault, a source only flags the job
  always_ff @(posedge i_clk) begin
    if (combine_r) begin
      for (int s = 0; s < 2; s++) begin
        logic [DST_SPANS-1:0] luma;
        logic [DST_SPANS-1:0] chroma;
        luma   = meet_r[READ_SPAN_OF[s]];
        chroma = meet_r[READ_SPAN_OF[s]+1];
        overlap_r.source[s] <= (luma != '0) || (chroma != '0);
        overlap_r.chroma[s] <= (chroma != '0) || luma[SPAN_DST_C];
        overlap_r.same[s] <= ((luma & plane_equal[s][0]) != '0) ||
            ((chroma & plane_equal[s][1]) != '0);
      end
      if ((meet_r[SPAN_MASK] != '0) &&
          ((rule_syn_r == SYN_NONE) || (rule_syn_r > SYN_BAD_GEOMETRY))) begin
        syndrome_r <= SYN_BAD_GEOMETRY;
      end else begin
        syndrome_r <= rule_syn_r;
      end
    end
  end

  assign o_busy = busy_r;
  assign o_done = done_r;
  assign o_syndrome = syndrome_r;
  assign o_overlap = overlap_r;

`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r);
  a_job_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r && !i_start |-> $stable(i_job));
  a_done_ends_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) combine_r |=> !busy_r && done_r);
  a_done_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_r |=> !done_r);
  a_overlap_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_r |-> (o_overlap.chroma & ~o_overlap.source) == '0 &&
          (o_overlap.same & ~o_overlap.source) == '0);
`endif

endmodule
