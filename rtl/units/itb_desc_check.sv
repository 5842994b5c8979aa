// Descriptor validation for itb_desc. The rule checks are computed in the start
// cycle and the byte ranges of every read plane and of the destination are then
// formed through one shared multiplier, eight products in a row, so the overlap
// flag costs no divide and one multiply per stage. The caller holds i_job stable
// from i_start until o_done.
module itb_desc_check
  import itb_pkg::*;
(
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  logic           i_start,
    input  itb_job_t       i_job,
    output logic           o_busy,
    output logic           o_done,
    output itb_syn_e       o_syndrome,
    output logic     [1:0] o_overlap
);

  localparam int unsigned SURFACES = 4;
  localparam int unsigned SURF_SRC1 = 0;
  localparam int unsigned SURF_SRC2 = 1;
  localparam int unsigned SURF_MASK = 2;
  localparam int unsigned SURF_DST = 3;
  localparam int unsigned PRODUCTS = 2 * SURFACES;
  localparam int unsigned PRODUCT_W = COORD_W + STRIDE_W;
  localparam int unsigned XBYTES_W = COORD_W + 3;
  localparam int unsigned SUM_W = PRODUCT_W + 1;
  localparam int unsigned LOW_W = 20;
  localparam int unsigned HIGH_W = ADDR_W - LOW_W;
  localparam logic [STEP_W-1:0] STEP_MIN = STEP_W'(32'h0010_0000);
  localparam logic [STEP_W-1:0] STEP_MAX = STEP_W'(32'h1000_0000);
  localparam logic [STEP_W-1:0] STEP_ONE = STEP_W'(32'h0100_0000);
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

  function automatic logic csc_bad(itb_csc_e csc);
    return 4'(csc) > 4'(CSC_CUSTOM);
  endfunction

  function automatic logic step_ok(logic [STEP_W-1:0] step);
    return (step >= STEP_MIN) && (step <= STEP_MAX);
  endfunction

  function automatic logic poly_on(logic poly, logic [STEP_W-1:0] step);
    return poly && (step != STEP_ONE);
  endfunction

  function automatic logic rect_inside(itb_coord_t x, itb_coord_t y, itb_coord_t w, itb_coord_t h,
                                       itb_coord_t surf_w, itb_coord_t surf_h);
    logic [COORD_W:0] right;
    logic [COORD_W:0] bottom;
    right  = {1'b0, x} + {1'b0, w};
    bottom = {1'b0, y} + {1'b0, h};
    return (w != '0) && (h != '0) && (right <= {1'b0, surf_w}) && (bottom <= {1'b0, surf_h});
  endfunction

  function automatic logic aligned(itb_fmt_e fmt, logic [1:0] base_low, logic [1:0] stride_low);
    return (fmt != FMT_ARGB8888) || ((base_low == 2'b00) && (stride_low == 2'b00));
  endfunction

  function automatic logic [XBYTES_W-1:0] to_bytes(logic [COORD_W:0] x, itb_fmt_e fmt);
    logic [2:0] bpp;
    logic [XBYTES_W-1:0] wide;
    bpp  = fmt_bpp(fmt);
    wide = XBYTES_W'(x);
    return (bpp[2] ? wide << 2 : '0) + (bpp[1] ? wide << 1 : '0) + (bpp[0] ? wide : '0);
  endfunction

  // Surfaces in product order. Checked surfaces are the present ones that are not
  // solid, and the destination read back counts as the destination.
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
  assign used[SURF_DST] = dst_window;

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

    // Only ARGB8888 surfaces and the A8 mask are built so far
    bad_format = bad_csc || ((dst_fmt != FMT_ARGB8888) && !bad_dst_fmt) ||
        (used[SURF_SRC1] && (i_job.src1.fmt != FMT_ARGB8888)) ||
        (used[SURF_SRC2] && (i_job.src2.fmt != FMT_ARGB8888)) ||
        (used[SURF_MASK] && ((mask_fmt == FMT_A1) || (5'(mask_fmt) > 5'(FMT_YUV420_2P))));

    bad_op = (2'(i_job.opkind) == OPKIND_RESERVED) ||
        ((i_job.opkind == OP_BLEND) && (4'(i_job.pd) > 4'(PD_LAST)));

    bad_step = (used[SURF_SRC1] && !(step_ok(i_job.s1_h.step) && step_ok(i_job.s1_v.step))) ||
        (used[SURF_SRC2] && !(step_ok(i_job.s2_h.step) && step_ok(i_job.s2_v.step)));

    // Polyphase is not built yet. An axis at step 1.0 is a plain copy whatever its filter bit.
    bad_polyphase = (used[SURF_SRC1] && (poly_on(i_job.s1_h.poly, i_job.s1_h.step) ||
                                         poly_on(i_job.s1_v.poly, i_job.s1_v.step))) ||
        (used[SURF_SRC2] &&
         (poly_on(i_job.s2_h.poly, i_job.s2_h.step) || poly_on(i_job.s2_v.poly, i_job.s2_v.step)));

    // The destination rect may be empty or leave the surface, only its window is written
    for (int i = 0; i < SURFACES; i++) begin
      rect_ok[i] =
          rect_inside(surf[i].x, surf[i].y, surf[i].w, surf[i].h, surf[i].surf_w, surf[i].surf_h);
      aligned_ok[i] = aligned(surf[i].fmt, surf[i].base[1:0], surf[i].stride[1:0]);
    end
    bad_geometry = (used[SURF_SRC1] && !(rect_ok[SURF_SRC1] && aligned_ok[SURF_SRC1])) ||
        (used[SURF_SRC2] && !(rect_ok[SURF_SRC2] && aligned_ok[SURF_SRC2])) ||
        (used[SURF_MASK] && !rect_ok[SURF_MASK]) || !aligned_ok[SURF_DST];

    bad_swizzle = (used[SURF_SRC1] && swizzled(i_job.src1.fmt) && !swizzle_ok(i_job.src1.swizzle))
        || (used[SURF_SRC2] && swizzled(i_job.src2.fmt) && !swizzle_ok(i_job.src2.swizzle)) ||
        (swizzled(dst_fmt) && !swizzle_ok(i_job.dst.swizzle));

    bad_sources = 1'b0;
    if (i_job.opkind == OP_BLEND) begin
      bad_sources = !i_job.src1_en ||
          (!i_job.src2_en && (i_job.pd != PD_CLEAR) && (i_job.pd != PD_SRC));
    end else if (i_job.opkind == OP_ROP) begin
      bad_sources = (rop_uses_src && !i_job.src1_en) || (rop_uses_dst && !i_job.src2_en);
    end

    bad_mask = used[SURF_MASK] && (mask_fmt != FMT_A8) && (mask_fmt != FMT_A1);
  end

  // Control
  logic                                            busy_r;
  logic                                            issue_r;
  logic       [$clog2(PRODUCTS)-1:0]               count_r;
  logic                                            valid_a_r;
  logic                                            valid_b_r;
  logic                                            valid_c_r;
  logic                                            valid_d_r;
  logic                                            compare_r;
  logic                                            combine_r;
  logic                                            done_r;

  // Rule results and per-surface operands
  itb_syn_e                                        rule_syn_r;
  logic       [        SURFACES-1:0]               active_r;
  itb_coord_t [        SURFACES-1:0]               row_last_r;
  logic       [        SURFACES-1:0][XBYTES_W-1:0] first_bytes_r;
  logic       [        SURFACES-1:0][XBYTES_W-1:0] end_bytes_r;

  // Address pipeline
  logic       [$clog2(PRODUCTS)-1:0]               index_a_r;
  logic       [$clog2(PRODUCTS)-1:0]               index_b_r;
  logic       [$clog2(PRODUCTS)-1:0]               index_c_r;
  logic       [$clog2(PRODUCTS)-1:0]               index_d_r;
  itb_coord_t                                      row_a_r;
  logic       [        STRIDE_W-1:0]               stride_a_r;
  logic       [        XBYTES_W-1:0]               bytes_a_r;
  logic       [        XBYTES_W-1:0]               bytes_b_r;
  itb_addr_t                                       base_a_r;
  itb_addr_t                                       base_b_r;
  itb_addr_t                                       base_c_r;
  logic       [       PRODUCT_W-1:0]               product_b_r;
  logic       [           SUM_W-1:0]               sum_c_r;
  logic       [             LOW_W:0]               low_d_r;
  logic       [     SUM_W-LOW_W-1:0]               sum_high_d_r;
  logic       [          HIGH_W-1:0]               base_high_d_r;
  itb_addr_t  [        PRODUCTS-1:0]               addr_r;

  // Compare results, two per read plane
  logic       [      2*SURF_DST-1:0]               high_less_r;
  logic       [      2*SURF_DST-1:0]               high_equal_r;
  logic       [      2*SURF_DST-1:0]               low_less_r;
  logic       [                 1:0]               overlap_r;
  itb_syn_e                                        syndrome_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r    <= 1'b0;
      issue_r   <= 1'b0;
      count_r   <= '0;
      valid_a_r <= 1'b0;
      valid_b_r <= 1'b0;
      valid_c_r <= 1'b0;
      valid_d_r <= 1'b0;
      compare_r <= 1'b0;
      combine_r <= 1'b0;
      done_r    <= 1'b0;
    end else begin
      if (i_start && !busy_r) begin
        busy_r  <= 1'b1;
        issue_r <= 1'b1;
        count_r <= '0;
      end else if (issue_r) begin
        count_r <= count_r + 1'b1;
        if (count_r == $clog2(PRODUCTS)'(PRODUCTS - 1)) issue_r <= 1'b0;
      end
      valid_a_r <= issue_r;
      valid_b_r <= valid_a_r;
      valid_c_r <= valid_b_r;
      valid_d_r <= valid_c_r;
      compare_r <= valid_d_r && (index_d_r == $clog2(PRODUCTS)'(PRODUCTS - 1));
      combine_r <= compare_r;
      done_r    <= combine_r;
      if (combine_r) busy_r <= 1'b0;
    end
  end

  // Start: rules and surface extents
  always_ff @(posedge i_clk) begin
    if (i_start && !busy_r) begin
      if (bad_format) rule_syn_r <= SYN_BAD_FORMAT;
      else if (bad_dst_fmt) rule_syn_r <= SYN_BAD_DST_FMT;
      else if (bad_op) rule_syn_r <= SYN_BAD_OP;
      else if (bad_step) rule_syn_r <= SYN_BAD_STEP;
      else if (bad_polyphase) rule_syn_r <= SYN_BAD_POLYPHASE;
      else if (bad_geometry) rule_syn_r <= SYN_BAD_GEOMETRY;
      else if (bad_swizzle) rule_syn_r <= SYN_BAD_SWIZZLE;
      else if (bad_sources) rule_syn_r <= SYN_BAD_SOURCES;
      else if (bad_mask) rule_syn_r <= SYN_BAD_MASK;
      else rule_syn_r <= SYN_NONE;

      for (int s = 0; s < SURF_DST; s++) begin
        active_r[s]      <= used[s] && (surf[s].w != '0) && (surf[s].h != '0);
        row_last_r[s]    <= surf[s].y + surf[s].h - 1'b1;
        first_bytes_r[s] <= to_bytes({1'b0, surf[s].x}, surf[s].fmt);
        end_bytes_r[s]   <= to_bytes({1'b0, surf[s].x} + {1'b0, surf[s].w}, surf[s].fmt);
      end

      // The destination span covers its window only
      active_r[SURF_DST]      <= dst_window;
      row_last_r[SURF_DST]    <= dst_bottom - 1'b1;
      first_bytes_r[SURF_DST] <= to_bytes({1'b0, i_job.dst.x}, i_job.dst.fmt);
      end_bytes_r[SURF_DST]   <= to_bytes({1'b0, dst_right}, i_job.dst.fmt);
    end
  end

  // Products: even entries are the first byte, odd entries one past the last byte
  always_ff @(posedge i_clk) begin
    logic [1:0] surface;
    logic       last;
    surface = count_r[2:1];
    last    = count_r[0];

    index_a_r     <= count_r;
    row_a_r       <= last ? row_last_r[surface] : surf[surface].y;
    stride_a_r    <= surf[surface].stride;
    bytes_a_r     <= last ? end_bytes_r[surface] : first_bytes_r[surface];
    base_a_r      <= surf[surface].base;

    index_b_r     <= index_a_r;
    product_b_r   <= row_a_r * stride_a_r;
    bytes_b_r     <= bytes_a_r;
    base_b_r      <= base_a_r;

    index_c_r     <= index_b_r;
    sum_c_r       <= SUM_W'(product_b_r) + SUM_W'(bytes_b_r);
    base_c_r      <= base_b_r;

    // The 40-bit add is split at bit 20 over two stages
    index_d_r     <= index_c_r;
    low_d_r       <= (LOW_W + 1)'(base_c_r[LOW_W-1:0]) + (LOW_W + 1)'(sum_c_r[LOW_W-1:0]);
    sum_high_d_r  <= sum_c_r[SUM_W-1:LOW_W];
    base_high_d_r <= base_c_r[ADDR_W-1:LOW_W];

    if (valid_d_r) begin
      addr_r[index_d_r] <= {
        base_high_d_r + HIGH_W'(sum_high_d_r) + HIGH_W'(low_d_r[LOW_W]), low_d_r[LOW_W-1:0]
      };
    end
  end

  // Overlap: start of a plane below the destination end and the reverse
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SURF_DST; s++) begin
      itb_addr_t plane_start;
      itb_addr_t plane_end;
      itb_addr_t dst_start;
      itb_addr_t dst_end;
      plane_start = addr_r[2*s];
      plane_end = addr_r[2*s+1];
      dst_start = addr_r[2*SURF_DST];
      dst_end = addr_r[2*SURF_DST+1];

      high_less_r[2*s] <= plane_start[ADDR_W-1:LOW_W] < dst_end[ADDR_W-1:LOW_W];
      high_equal_r[2*s] <= plane_start[ADDR_W-1:LOW_W] == dst_end[ADDR_W-1:LOW_W];
      low_less_r[2*s] <= plane_start[LOW_W-1:0] < dst_end[LOW_W-1:0];
      high_less_r[2*s+1] <= dst_start[ADDR_W-1:LOW_W] < plane_end[ADDR_W-1:LOW_W];
      high_equal_r[2*s+1] <= dst_start[ADDR_W-1:LOW_W] == plane_end[ADDR_W-1:LOW_W];
      low_less_r[2*s+1] <= dst_start[LOW_W-1:0] < plane_end[LOW_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (combine_r) begin
      logic [2*SURF_DST-1:0] less;
      logic [  SURF_DST-1:0] meet;
      less = high_less_r | (high_equal_r & low_less_r);
      meet = '0;
      for (int s = 0; s < SURF_DST; s++) meet[s] = active_r[s] && less[2*s] && less[2*s+1];

      // A mask meeting the destination is a geometry fault, a source only flags the job
      overlap_r <= {meet[SURF_SRC2], meet[SURF_SRC1]} & {2{active_r[SURF_DST]}};
      if (active_r[SURF_DST] && meet[SURF_MASK] &&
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
`endif

endmodule
