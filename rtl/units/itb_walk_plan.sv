// Builds the commands and row templates of one tile, and the mapping-pipe
// input of each stream. We pick the source of every slot (pipe 1, pipe 2,
// mask) from the job and the paired-mode toggle, then fill in the scaler,
// rotation, compositor and packer commands from the job and the tile geometry.
module itb_walk_plan
  import itb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Job, walk constants and tile geometry
    // verilator lint_off UNUSEDSIGNAL
    // The job arrives whole from the context RAM. Table and CSC fields are not tile fields.
    input itb_job_t                    i_job,
    // verilator lint_on UNUSEDSIGNAL
    input logic                        i_slice,
    input logic                        i_paired,
    input logic                        i_down,
    input logic                        i_use1,
    input logic                        i_use2,
    input logic                        i_usem,
    input logic                        i_eoj,
    input logic                        i_fence,
    input logic                        i_toggle,
    input itb_coord_t                  i_x0,
    input itb_coord_t                  i_y0,
    input logic       [ TILEDIM_W-1:0] i_tw,
    input logic       [ TILEDIM_W-1:0] i_th,
    input itb_coord_t                  i_dx0,
    input itb_coord_t                  i_dy0,
    input logic       [ TILEDIM_W-1:0] i_iw,
    input logic       [ TILEDIM_W-1:0] i_ih,
    input itb_coord_t                  i_u0,
    input itb_coord_t                  i_v0,
    input itb_addr_t                   i_pack_addr,
    input itb_addr_t                   i_pack_addr1,
    input logic       [TILE_BYTES_W:0] i_pixels,
    input logic       [           2:0] i_brush_x,
    input logic       [           2:0] i_brush_y,

    // Tile plan
    output logic         [TILE_BYTES_W:0]               o_tile_bytes,
    output logic         [           1:0]               o_tile_sc_en,
    output itb_sccmd_t   [           1:0]               o_tile_sccmd,
    output itb_rotcmd_t  [           1:0]               o_tile_rotcmd,
    output itb_compcmd_t                                o_tile_comp,
    output itb_packcmd_t                                o_tile_pack,
    output logic         [     PIPES-1:0]               o_tile_row_en,
    output itb_uprow_t   [     PIPES-1:0]               o_tile_uprow,
    output itb_rdseg_t   [     PIPES-1:0]               o_tile_rdseg,
    output logic         [     PIPES-1:0][STRIDE_W-1:0] o_tile_stride,
    output logic         [     PIPES-1:0]               o_tile_down,

    // Mapping feed
    input  logic                       i_feed_valid,
    input  logic       [          1:0] i_feed_slot,
    output logic                       o_feed_valid,
    output logic       [          1:0] o_feed_slot,
    output itb_coord_t                 o_feed_u0,
    output itb_coord_t                 o_feed_v0,
    output logic       [TILEDIM_W-1:0] o_feed_iw,
    output logic       [TILEDIM_W-1:0] o_feed_ih,
    output logic       [   STEP_W-1:0] o_feed_step_h,
    output logic       [   STEP_W-1:0] o_feed_step_v,
    output itb_rect_t                  o_feed_rect,
    output itb_addr_t                  o_feed_base,
    output logic       [ STRIDE_W-1:0] o_feed_stride,
    output itb_fmt_e                   o_feed_fmt,
    output logic                       o_feed_poly_h,
    output logic                       o_feed_poly_v,
    output logic                       o_feed_down,
    output logic                       o_feed_repeat,
    output itb_plane_t                 o_feed_plane1
);

  localparam logic [STEP_W-1:0] STEP_ONE = STEP_W'(1) << FRAC_W;
  localparam logic [INV_W-1:0] INV_ONE = {{(INV_W - FRAC_W - 1) {1'b0}}, 1'b1, {FRAC_W{1'b0}}};
  localparam itb_axis_step_t UNIT_STEP = '{step: STEP_ONE, inv: INV_ONE, poly: 1'b0};

  // Source of each slot
  typedef enum logic [2:0] {
    SEL_NONE,
    SEL_SRC1,
    SEL_SRC2,
    SEL_DST,
    SEL_MASK
  } slot_sel_e;

  // Slot sources
  slot_sel_e [PIPES-1:0] sel;
  logic                  on_pipe2;
  logic                  marker;

  assign on_pipe2 = i_paired && i_toggle;
  assign marker   = i_eoj || i_fence;

  always_comb begin
    sel[0] = (i_use1 && !on_pipe2) ? SEL_SRC1 : SEL_NONE;
    if (i_use2) sel[1] = i_job.src2_is_dst ? SEL_DST : SEL_SRC2;
    else sel[1] = on_pipe2 ? SEL_SRC1 : SEL_NONE;
    sel[2] = i_usem ? SEL_MASK : SEL_NONE;
    if (marker) begin
      for (int unsigned slot = 0; slot < PIPES; slot++) sel[slot] = SEL_NONE;
    end
  end

  // Per-slot surface, steps and intermediate tile
  itb_surf_t      [PIPES-1:0]                slot_surf;
  logic           [PIPES-1:0]                slot_read;
  logic           [PIPES-1:0]                slot_solid;
  itb_axis_step_t [PIPES-1:0]                slot_h;
  itb_axis_step_t [PIPES-1:0]                slot_v;
  itb_coord_t     [PIPES-1:0]                slot_u0;
  itb_coord_t     [PIPES-1:0]                slot_v0;
  logic           [PIPES-1:0][TILEDIM_W-1:0] slot_iw;
  logic           [PIPES-1:0][TILEDIM_W-1:0] slot_ih;
  logic           [PIPES-1:0]                slot_down;
  itb_csc_e       [PIPES-1:0]                slot_csc;

  always_comb begin
    for (int unsigned slot = 0; slot < PIPES; slot++) begin
      slot_surf[slot]  = i_job.src1;
      slot_h[slot]     = i_job.s1_h;
      slot_v[slot]     = i_job.s1_v;
      slot_u0[slot]    = i_u0;
      slot_v0[slot]    = i_v0;
      slot_iw[slot]    = i_iw;
      slot_ih[slot]    = i_ih;
      slot_down[slot]  = i_down;
      slot_solid[slot] = 1'b0;
      slot_csc[slot]   = i_job.csc1;
      case (sel[slot])
        SEL_SRC1: slot_solid[slot] = i_job.src1.solid;
        SEL_SRC2: begin
          slot_csc[slot]   = i_job.csc2;
          slot_surf[slot]  = i_job.src2;
          slot_h[slot]     = i_job.s2_h;
          slot_v[slot]     = i_job.s2_v;
          slot_solid[slot] = i_job.src2.solid;
        end
        SEL_DST, SEL_MASK: begin
          slot_surf[slot]  = (sel[slot] == SEL_DST) ? i_job.dst : i_job.mask;
          slot_csc[slot]   = (sel[slot] == SEL_DST) ? i_job.csc2 : CSC_NONE;
          slot_solid[slot] = (sel[slot] == SEL_MASK) && i_job.mask.solid;
          slot_h[slot]     = UNIT_STEP;
          slot_v[slot]     = UNIT_STEP;
          slot_u0[slot]    = i_dx0;
          slot_v0[slot]    = i_dy0;
          slot_iw[slot]    = i_tw;
          slot_ih[slot]    = i_th;
          slot_down[slot]  = 1'b0;
        end
        default: begin
          slot_h[slot]    = UNIT_STEP;
          slot_v[slot]    = UNIT_STEP;
          slot_down[slot] = 1'b0;
          slot_u0[slot]   = '0;
          slot_v0[slot] = '0;
          slot_iw[slot] = TILEDIM_W'(1);
          slot_ih[slot] = TILEDIM_W'(1);
        end
      endcase
      slot_read[slot] = sel[slot] != SEL_NONE && !slot_solid[slot];
      if (slot_solid[slot]) begin
        slot_h[slot] = UNIT_STEP;
        slot_v[slot] = UNIT_STEP;
      end

      // A unit step is a plain copy whatever its filter bit says
      if (slot_h[slot].step == STEP_ONE) slot_h[slot].poly = 1'b0;
      if (slot_v[slot].step == STEP_ONE) slot_v[slot].poly = 1'b0;
    end
  end

  // The packer gets the window without the clip box, because pixels outside the
  // clips are still chroma neighbours of a subsampled destination
  itb_rect_t dst_win;
  logic [COORD_W:0] dst_x1;
  logic [COORD_W:0] dst_y1;

  always_comb begin
    dst_x1 = {1'b0, i_job.dst.x} + {1'b0, i_job.dst.w};
    dst_y1 = {1'b0, i_job.dst.y} + {1'b0, i_job.dst.h};
    dst_win.x0 = i_job.dst.x;
    dst_win.y0 = i_job.dst.y;
    dst_win.x1 = (dst_x1 > (COORD_W + 1)'(i_job.dst.surf_w)) ? i_job.dst.surf_w : COORD_W'(dst_x1);
    dst_win.y1 = (dst_y1 > (COORD_W + 1)'(i_job.dst.surf_h)) ? i_job.dst.surf_h : COORD_W'(dst_y1);
  end

  // Destination bytes of the tile, and the per-slot templates
  logic [2:0] dst_bpp;
  assign dst_bpp = fmt_bpp(i_job.dst.fmt);

  always_comb begin
    case (dst_bpp)
      3'd4: o_tile_bytes = i_pixels << 2;
      3'd3: o_tile_bytes = (i_pixels << 1) + i_pixels;
      3'd2: o_tile_bytes = i_pixels << 1;
      default: o_tile_bytes = i_pixels;
    endcase
    // Plane 1 of a 4:2:0 destination adds two bytes per four pixels
    if (i_job.dst.fmt == FMT_YUV420_2P) o_tile_bytes = o_tile_bytes + (i_pixels >> 1);
    if (marker) o_tile_bytes = '0;

    for (int unsigned slot = 0; slot < PIPES; slot++) begin
      o_tile_row_en[slot] = sel[slot] != SEL_NONE;
      o_tile_stride[slot] = slot_surf[slot].stride;
      o_tile_down[slot] = slot_down[slot];
      o_tile_uprow[slot] = '{
          tag: i_job.tag,
          fmt: slot_surf[slot].fmt,
          swizzle: slot_surf[slot].swizzle,
          premult: slot_surf[slot].premult,
          solid: slot_solid[slot],
          color: slot_surf[slot].color,
          fg: i_job.brush_fg,
          bg: i_job.brush_bg,
          csc: slot_csc[slot],
          load_no: i_job.load_no,
          default: '0
      };
      o_tile_rdseg[slot] = '{
          stream: (slot == 0) ? STR_P1_Y : (slot == 1) ? STR_P2_Y : STR_MASK,
          tag: i_job.tag,
          sid: i_job.sid,
          prot: i_job.prot,
          default: '0
      };
    end

    for (int unsigned pipe = 0; pipe < 2; pipe++) begin
      o_tile_sc_en[pipe] = sel[pipe] != SEL_NONE;
      o_tile_sccmd[pipe] = '{
          tag: i_job.tag,
          out_w: slot_iw[pipe],
          out_h: slot_ih[pipe],
          h: slot_h[pipe],
          v: slot_v[pipe],
          h_bypass: slot_h[pipe].step == STEP_ONE,
          v_bypass: slot_v[pipe].step == STEP_ONE,
          load_no: i_job.load_no,
          default: '0
      };
      o_tile_rotcmd[pipe] = '{
          tag: i_job.tag,
          mode: (sel[pipe] == SEL_DST) ? MODE_IDENTITY : i_job.mode,
          pass: i_slice,
          w: slot_iw[pipe],
          h: slot_ih[pipe]
      };
    end

    o_tile_comp = '{
        tag: i_job.tag,
        eoj: i_eoj,
        fence: i_fence,
        opkind: i_job.opkind,
        pd: i_job.pd,
        rop3: i_job.rop3,
        s_en: i_use1 && !marker,
        s_pipe: on_pipe2,
        d_en: i_use2 && !marker,
        m_en: i_usem && !marker,
        s_premult: i_job.src1.premult,
        d_premult: i_job.src2_is_dst ? i_job.dst.premult : i_job.src2.premult,
        o_premult: i_job.dst.premult,
        fill: i_job.fill,
        galpha: i_job.galpha,
        brush_fg: i_job.brush_fg,
        brush_bg: i_job.brush_bg,
        brush: i_job.brush,
        brush_x: i_brush_x,
        brush_y: i_brush_y,
        w: marker ? '0 : i_tw,
        h: marker ? '0 : i_th
    };

    o_tile_pack = '{
        tag: i_job.tag,
        eoj: i_eoj,
        fence: i_fence,
        fmt: i_job.dst.fmt,
        swizzle: i_job.dst.swizzle,
        dither: i_job.dither,
        csc: i_job.cscd,
        sid: i_job.sid,
        prot: i_job.prot,
        addr: marker ? i_job.rec_addr : i_pack_addr,
        stride: i_job.dst.stride,
        yrev: 1'b0,
        x0: i_x0,
        y0: i_y0,
        w: marker ? '0 : i_tw,
        h: marker ? '0 : i_th,
        win: dst_win,
        clip_en: i_job.clip_en,
        clip: i_job.clip,
        index: i_job.index,
        addr1: i_pack_addr1,
        stride1: i_job.dst.stride1,
        load_no: i_job.load_no
    };
  end

  // Mapping feed, one slot per cycle, registered in front of the multipliers
  // verilator lint_off UNUSEDSIGNAL
  // Only the geometry of the selected surface feeds the mapping pipe.
  itb_surf_t map_surf;
  // verilator lint_on UNUSEDSIGNAL
  itb_rect_t map_rect;

  assign map_surf = slot_surf[i_feed_slot];

  // The rect goes as x, y, width and height. Slots that read nothing map a
  // one-pixel tile onto a one-pixel rectangle. The destination read back maps
  // onto the window instead of the rect, so the chroma neighbours of a
  // subsampled destination never reach past the surface.
  always_comb begin
    if (slot_read[i_feed_slot] && sel[i_feed_slot] == SEL_DST) begin
      map_rect = '{
          x0: dst_win.x0,
          y0: dst_win.y0,
          x1: (dst_win.x1 > dst_win.x0) ? dst_win.x1 - dst_win.x0 : COORD_W'(1),
          y1: (dst_win.y1 > dst_win.y0) ? dst_win.y1 - dst_win.y0 : COORD_W'(1)
      };
    end else if (slot_read[i_feed_slot]) begin
      map_rect = '{x0: map_surf.x, y0: map_surf.y, x1: map_surf.w, y1: map_surf.h};
    end else begin
      map_rect = '{x0: '0, y0: '0, x1: COORD_W'(1), y1: COORD_W'(1)};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_feed_valid <= 1'b0;
    end else begin
      o_feed_valid <= i_feed_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_feed_valid) begin
      o_feed_slot <= i_feed_slot;
      o_feed_u0 <= slot_u0[i_feed_slot];
      o_feed_v0 <= slot_v0[i_feed_slot];
      o_feed_iw <= slot_iw[i_feed_slot];
      o_feed_ih <= slot_ih[i_feed_slot];
      o_feed_step_h <= slot_h[i_feed_slot].step;
      o_feed_step_v <= slot_v[i_feed_slot].step;
      o_feed_rect <= map_rect;
      o_feed_base <= slot_read[i_feed_slot] ? map_surf.base : '0;
      o_feed_stride <= map_surf.stride;
      o_feed_fmt <= map_surf.fmt;
      o_feed_poly_h <= slot_h[i_feed_slot].poly;
      o_feed_poly_v <= slot_v[i_feed_slot].poly;
      o_feed_down <= slot_down[i_feed_slot];
      o_feed_plane1 <= '{base: map_surf.base1, stride: map_surf.stride1};
      o_feed_repeat <= i_job.repeat_en && slot_read[i_feed_slot] &&
          sel[i_feed_slot] inside {SEL_SRC1, SEL_SRC2};
    end
  end

`ifndef SYNTHESIS
  a_feed_slot_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_feed_valid |-> i_feed_slot < 2'(PIPES));
  a_pipe2_single_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_feed_valid && !marker && i_paired |-> !i_use2);
  a_one_marker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_feed_valid |-> !(i_eoj && i_fence));
  a_dst_readback_unscaled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_feed_valid && o_feed_slot == 2'd1 && i_job.src2_is_dst && i_use2 |->
          o_feed_step_h == STEP_ONE && o_feed_step_v == STEP_ONE && !o_feed_down);
`endif

endmodule
