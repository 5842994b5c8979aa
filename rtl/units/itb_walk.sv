// Tile walker. We keep one walk context per queue (itb_walk_ctx) and cut that
// queue's job into its next slice tile or rotation tile whenever the scheduler
// grants it. itb_walk_front finds the tile's destination rectangle and its
// intermediate tile, itb_walk_plan builds the unit commands, itb_walk_map maps
// each stream back into its source, and itb_walk_emit sends everything out in
// dispatch order.
// A serialized job sends a fence marker after each tile and waits for itb_wdma
// to report that marker before its next tile reads anything.
module itb_walk
  import itb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Jobs from itb_desc
    input  logic                i_job_valid,
    output logic                o_job_ready,
    input  itb_job_t            i_job,
    output logic                o_walk_done_valid,
    output itb_tag_t            o_walk_done_tag,
    input  logic     [TAGS-1:0] i_aborted,

    // Scheduler
    output logic        [QUEUES-1:0] o_backlog,
    output logic        [QUEUES-1:0] o_eligible,
    input  logic                     i_grant_valid,
    output logic                     o_grant_ready,
    input  itb_queue_t               i_grant_queue,
    output logic                     o_charge_valid,
    output itb_charge_t              o_charge,
    output logic        [QUEUES-1:0] o_fence_wait,
    output logic        [QUEUES-1:0] o_marker,
    input  logic        [ PIPES-1:0] i_tile_done,
    input  logic                     i_fence_valid,
    input  itb_tag_t                 i_fence_tag,

    // Read segments and row commands
    output logic                   o_rdseg_valid,
    input  logic                   i_rdseg_ready,
    output itb_rdseg_t             o_rdseg,
    output logic       [PIPES-1:0] o_uprow_valid,
    input  logic       [PIPES-1:0] i_uprow_ready,
    output itb_uprow_t [PIPES-1:0] o_uprow,

    // Tile commands
    output logic         [1:0] o_sccmd_valid,
    input  logic         [1:0] i_sccmd_ready,
    output itb_sccmd_t   [1:0] o_sccmd,
    output logic         [1:0] o_rotcmd_valid,
    input  logic         [1:0] i_rotcmd_ready,
    output itb_rotcmd_t  [1:0] o_rotcmd,
    output logic               o_compcmd_valid,
    input  logic               i_compcmd_ready,
    output itb_compcmd_t       o_compcmd,
    output logic               o_packcmd_valid,
    input  logic               i_packcmd_ready,
    output itb_packcmd_t       o_packcmd
);

  // Job intake
  logic           job_fire;
  logic           info_wen;
  itb_tag_t       in_tag;
  itb_walk_info_t win_info;
  logic           win_empty;

  itb_walk_intake #(
      .GRID_W   (WALK_GRID_W),
      .TW_LOG2_W(WALK_TW_LOG2_W),
      .TH_W     (WALK_TH_W)
  ) u_intake (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_job_valid (i_job_valid),
      .o_job_ready (o_job_ready),
      .i_job       (i_job),
      .o_accept    (job_fire),
      .o_info_valid(info_wen),
      .o_tag       (in_tag),
      .o_win       (win_info.win),
      .o_empty     (win_empty),
      .o_slice     (win_info.slice),
      .o_paired    (win_info.paired),
      .o_down      (win_info.down),
      .o_use1      (win_info.use1),
      .o_use2      (win_info.use2),
      .o_usem      (win_info.usem),
      .o_tw_log2   (win_info.tw_log2),
      .o_th        (win_info.th),
      .o_grid      (win_info.grid),
      .o_half_cut  (win_info.half_cut),
      .o_serial    (win_info.serial),
      .o_rev_x     (win_info.rev_x),
      .o_rev_y     (win_info.rev_y),
      .o_wprime    (win_info.wprime),
      .o_hprime    (win_info.hprime)
  );

  // Walk contexts
  logic           ctx_read;
  itb_coord_t     grant_pos_x;
  itb_coord_t     grant_pos_y;
  logic           grant_toggle;
  logic           grant_eoj;
  logic           grant_fence;
  // verilator lint_off UNUSEDSIGNAL
  // The context keeps the whole job, including fields the walker never reads.
  itb_job_t       job_rd;
  // verilator lint_on UNUSEDSIGNAL
  itb_walk_info_t info_rd;
  logic           progress_step;
  itb_queue_t     fe_queue;
  logic           fe_eoj;
  logic           fe_fence;
  logic           fe_toggle;
  itb_coord_t     x0;
  itb_coord_t     x1;
  itb_coord_t     y0;
  itb_coord_t     y1;
  logic           done_valid;
  itb_tag_t       done_tag;

  itb_walk_ctx u_ctx (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_job_valid      (job_fire),
      .i_job            (i_job),
      .i_info_valid     (info_wen),
      .i_tag            (in_tag),
      .i_info           (win_info),
      .i_empty          (win_empty),
      .i_grant_valid    (i_grant_valid),
      .i_grant_queue    (i_grant_queue),
      .i_read           (ctx_read),
      .i_queue          (fe_queue),
      .o_pos_x          (grant_pos_x),
      .o_pos_y          (grant_pos_y),
      .o_toggle         (grant_toggle),
      .o_eoj            (grant_eoj),
      .o_fence          (grant_fence),
      .o_job            (job_rd),
      .o_info           (info_rd),
      .i_progress       (progress_step),
      .i_fe_queue       (fe_queue),
      .i_fe_eoj         (fe_eoj),
      .i_fe_fence       (fe_fence),
      .i_x0             (x0),
      .i_x1             (x1),
      .i_y0             (y0),
      .i_y1             (y1),
      .i_done_valid     (done_valid),
      .i_done_tag       (done_tag),
      .o_walk_done_valid(o_walk_done_valid),
      .o_walk_done_tag  (o_walk_done_tag),
      .i_aborted        (i_aborted),
      .i_tile_done      (i_tile_done),
      .i_fence_valid    (i_fence_valid),
      .i_fence_tag      (i_fence_tag),
      .o_backlog        (o_backlog),
      .o_eligible       (o_eligible),
      .o_fence_wait     (o_fence_wait),
      .o_marker         (o_marker)
  );

  // Tile front end
  logic                           emit_room;
  logic                           emit_room_next;
  logic                           emit_entry;
  logic                           tile_valid;
  itb_coord_t                     pack_x0;
  logic       [    TILEDIM_W-1:0] tw;
  logic       [    TILEDIM_W-1:0] th;
  itb_coord_t                     dx0;
  itb_coord_t                     dy0;
  logic       [    TILEDIM_W-1:0] iw;
  logic       [    TILEDIM_W-1:0] ih;
  itb_coord_t                     u0;
  itb_coord_t                     v0;
  itb_addr_t                      pack_addr;
  itb_addr_t                      pack_addr1;
  logic       [WALK_CHARGE_W-1:0] pixels;
  logic       [              2:0] brush_x;
  logic       [              2:0] brush_y;
  logic                           map_in_valid;
  logic       [              1:0] map_in_slot;
  logic                           feed_entry;

  itb_walk_front u_front (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_grant_valid(i_grant_valid),
      .o_grant_ready(o_grant_ready),
      .i_grant_queue(i_grant_queue),
      .i_room       (emit_room),
      .i_room_next  (emit_room_next),
      .o_read       (ctx_read),
      .i_pos_x      (grant_pos_x),
      .i_pos_y      (grant_pos_y),
      .i_toggle     (grant_toggle),
      .i_eoj        (grant_eoj),
      .i_fence      (grant_fence),
      .i_job        (job_rd),
      .i_info       (info_rd),
      .o_progress   (progress_step),
      .o_queue      (fe_queue),
      .o_eoj        (fe_eoj),
      .o_fence      (fe_fence),
      .o_toggle     (fe_toggle),
      .o_x0         (x0),
      .o_x1         (x1),
      .o_y0         (y0),
      .o_y1         (y1),
      .o_tile_valid (tile_valid),
      .i_entry      (emit_entry),
      .o_pack_x0    (pack_x0),
      .o_tw         (tw),
      .o_th         (th),
      .o_dx0        (dx0),
      .o_dy0        (dy0),
      .o_iw         (iw),
      .o_ih         (ih),
      .o_u0         (u0),
      .o_v0         (v0),
      .o_pack_addr  (pack_addr),
      .o_pack_addr1 (pack_addr1),
      .o_pixels     (pixels),
      .o_brush_x    (brush_x),
      .o_brush_y    (brush_y),
      .o_feed_valid (map_in_valid),
      .o_feed_slot  (map_in_slot),
      .o_feed_entry (feed_entry)
  );

  // Tile plan and mapping feed
  logic         [WALK_CHARGE_W-1:0]               tile_bytes;
  logic         [              1:0]               tile_sc_en;
  itb_sccmd_t   [              1:0]               tile_sccmd;
  itb_rotcmd_t  [              1:0]               tile_rotcmd;
  itb_compcmd_t                                   tile_comp;
  itb_packcmd_t                                   tile_pack;
  logic         [        PIPES-1:0]               tile_row_en;
  itb_uprow_t   [        PIPES-1:0]               tile_uprow;
  itb_rdseg_t   [        PIPES-1:0]               tile_rdseg;
  logic         [        PIPES-1:0][STRIDE_W-1:0] tile_stride;
  logic         [        PIPES-1:0]               tile_down;
  logic                                           feed_valid;
  logic         [              1:0]               feed_slot;
  itb_coord_t                                     feed_u0;
  itb_coord_t                                     feed_v0;
  logic         [    TILEDIM_W-1:0]               feed_iw;
  logic         [    TILEDIM_W-1:0]               feed_ih;
  logic         [       STEP_W-1:0]               feed_step_h;
  logic         [       STEP_W-1:0]               feed_step_v;
  itb_rect_t                                      feed_rect;
  itb_addr_t                                      feed_base;
  logic         [     STRIDE_W-1:0]               feed_stride;
  itb_fmt_e                                       feed_fmt;
  logic                                           feed_poly_h;
  logic                                           feed_poly_v;
  logic                                           feed_down;
  logic                                           feed_repeat;
  itb_plane_t                                     feed_plane1;

  itb_walk_plan u_plan (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_job        (job_rd),
      .i_slice      (info_rd.slice),
      .i_paired     (info_rd.paired),
      .i_down       (info_rd.down),
      .i_use1       (info_rd.use1),
      .i_use2       (info_rd.use2),
      .i_usem       (info_rd.usem),
      .i_eoj        (fe_eoj),
      .i_fence      (fe_fence),
      .i_toggle     (fe_toggle),
      .i_x0         (pack_x0),
      .i_y0         (y0),
      .i_tw         (tw),
      .i_th         (th),
      .i_dx0        (dx0),
      .i_dy0        (dy0),
      .i_iw         (iw),
      .i_ih         (ih),
      .i_u0         (u0),
      .i_v0         (v0),
      .i_pack_addr  (pack_addr),
      .i_pack_addr1 (pack_addr1),
      .i_pixels     (pixels),
      .i_brush_x    (brush_x),
      .i_brush_y    (brush_y),
      .o_tile_bytes (tile_bytes),
      .o_tile_sc_en (tile_sc_en),
      .o_tile_sccmd (tile_sccmd),
      .o_tile_rotcmd(tile_rotcmd),
      .o_tile_comp  (tile_comp),
      .o_tile_pack  (tile_pack),
      .o_tile_row_en(tile_row_en),
      .o_tile_uprow (tile_uprow),
      .o_tile_rdseg (tile_rdseg),
      .o_tile_stride(tile_stride),
      .o_tile_down  (tile_down),
      .i_feed_valid (map_in_valid),
      .i_feed_slot  (map_in_slot),
      .o_feed_valid (feed_valid),
      .o_feed_slot  (feed_slot),
      .o_feed_u0    (feed_u0),
      .o_feed_v0    (feed_v0),
      .o_feed_iw    (feed_iw),
      .o_feed_ih    (feed_ih),
      .o_feed_step_h(feed_step_h),
      .o_feed_step_v(feed_step_v),
      .o_feed_rect  (feed_rect),
      .o_feed_base  (feed_base),
      .o_feed_stride(feed_stride),
      .o_feed_fmt   (feed_fmt),
      .o_feed_poly_h(feed_poly_h),
      .o_feed_poly_v(feed_poly_v),
      .o_feed_down  (feed_down),
      .o_feed_repeat(feed_repeat),
      .o_feed_plane1(feed_plane1)
  );

  // Stream fields into the mapping pipe
  itb_walk_feed_t map_feed;

  assign map_feed = '{
          u0: feed_u0,
          v0: feed_v0,
          iw: feed_iw,
          ih: feed_ih,
          step_h: feed_step_h,
          step_v: feed_step_v,
          carry: '{
              slot: feed_slot,
              entry: feed_entry,
              poly_h: feed_poly_h,
              poly_v: feed_poly_v,
              rect_x: feed_rect.x0,
              rect_y: feed_rect.y0,
              rect_w: feed_rect.x1,
              rect_h: feed_rect.y1,
              base: feed_base,
              stride: feed_stride,
              fmt: feed_fmt,
              down: feed_down,
              repeat_en: feed_repeat,
              plane1: feed_plane1
          }
      };

  logic                          map_valid;
  logic       [             1:0] map_slot;
  logic                          map_entry;
  itb_addr_t                     map_addr;
  logic       [  ROWBYTES_W-1:0] map_bytes;
  logic       [ WALK_SKIP_W-1:0] map_skip;
  logic       [     ROWPX_W-1:0] map_row_px;
  itb_coord_t                    map_wrap_px;
  logic       [  ROWBYTES_W-1:0] map_full_bytes;
  logic       [  ROWBYTES_W-1:0] map_tail_bytes;
  logic                          map_loop;
  logic       [             2:0] map_left_bitoff;
  logic                          map_left_odd;
  logic                          map_wrap;
  itb_coord_t                    map_to_wrap;
  itb_coord_t                    map_wrap_rows;
  logic       [WALK_DELTA_W-1:0] map_wrap_delta;
  itb_coord_t                    map_row_y;
  itb_addr_t                     map_c_addr;
  itb_addr_t                     map_c_edge;
  itb_coord_t                    map_c_top;
  itb_coord_t                    map_c_bottom;
  logic       [    STRIDE_W-1:0] map_c_stride;
  logic       [     ROWPX_W-1:0] map_full_pairs;
  logic                          map_full_pair_rep;
  logic       [     ROWPX_W-1:0] map_tail_pairs;
  logic                          map_tail_pair_rep;
  logic       [     ROWPX_W-1:0] map_px;
  logic       [     ROWPX_W-1:0] map_rep_r;
  logic       [             2:0] map_bitoff;
  logic       [             3:0] map_rep_l;
  logic                          map_odd;
  logic       [     ROWPX_W-1:0] map_pairs;
  logic                          map_pair_rep;
  logic       [   TILEDIM_W-1:0] map_in_w;
  logic       [   TILEDIM_W-1:0] map_in_h;
  logic       [      FRAC_W-1:0] map_h_phase;
  logic       [      FRAC_W-1:0] map_v_phase;
  logic       [   TILEDIM_W-1:0] map_hold;
  logic       [   TILEDIM_W-1:0] map_adv;

  itb_walk_map #(
      .SKIP_W  (WALK_SKIP_W),
      .ROWOFF_W(WALK_DELTA_W)
  ) u_map (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_valid        (feed_valid),
      .i_feed         (map_feed),
      .o_valid        (map_valid),
      .o_slot         (map_slot),
      .o_entry        (map_entry),
      .o_addr         (map_addr),
      .o_bytes        (map_bytes),
      .o_skip         (map_skip),
      .o_row_px       (map_row_px),
      .o_wrap_px      (map_wrap_px),
      .o_full_bytes   (map_full_bytes),
      .o_tail_bytes   (map_tail_bytes),
      .o_loop         (map_loop),
      .o_left_bitoff  (map_left_bitoff),
      .o_left_odd     (map_left_odd),
      .o_wrap         (map_wrap),
      .o_to_wrap      (map_to_wrap),
      .o_wrap_rows    (map_wrap_rows),
      .o_wrap_delta   (map_wrap_delta),
      .o_row_y        (map_row_y),
      .o_c_addr       (map_c_addr),
      .o_c_edge       (map_c_edge),
      .o_c_top        (map_c_top),
      .o_c_bottom     (map_c_bottom),
      .o_c_stride     (map_c_stride),
      .o_full_pairs   (map_full_pairs),
      .o_full_pair_rep(map_full_pair_rep),
      .o_tail_pairs   (map_tail_pairs),
      .o_tail_pair_rep(map_tail_pair_rep),
      .o_px           (map_px),
      .o_rep_r        (map_rep_r),
      .o_bitoff       (map_bitoff),
      .o_rep_l        (map_rep_l),
      .o_odd          (map_odd),
      .o_pairs        (map_pairs),
      .o_pair_rep     (map_pair_rep),
      .o_in_w         (map_in_w),
      .o_in_h         (map_in_h),
      .o_h_phase      (map_h_phase),
      .o_v_phase      (map_v_phase),
      .o_hold         (map_hold),
      .o_adv          (map_adv)
  );

  itb_walk_emit u_emit (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_tile_valid       (tile_valid),
      .o_tile_room        (emit_room),
      .o_tile_room_next   (emit_room_next),
      .o_tile_entry       (emit_entry),
      .i_tile_eoj         (fe_eoj),
      .i_tile_queue       (fe_queue),
      .i_tile_slice       (info_rd.slice),
      .i_tile_bytes       (tile_bytes),
      .i_tile_sc_en       (tile_sc_en),
      .i_tile_sccmd       (tile_sccmd),
      .i_tile_rotcmd      (tile_rotcmd),
      .i_tile_compcmd     (tile_comp),
      .i_tile_packcmd     (tile_pack),
      .i_tile_row_en      (tile_row_en),
      .i_tile_uprow       (tile_uprow),
      .i_tile_rdseg       (tile_rdseg),
      .i_tile_stride      (tile_stride),
      .i_tile_down        (tile_down),
      .i_map_valid        (map_valid),
      .i_map_slot         (map_slot),
      .i_map_entry        (map_entry),
      .i_map_addr         (map_addr),
      .i_map_bytes        (map_bytes),
      .i_map_skip         (map_skip),
      .i_map_row_px       (map_row_px),
      .i_map_wrap_px      (map_wrap_px),
      .i_map_full_bytes   (map_full_bytes),
      .i_map_tail_bytes   (map_tail_bytes),
      .i_map_loop         (map_loop),
      .i_map_left_bitoff  (map_left_bitoff),
      .i_map_left_odd     (map_left_odd),
      .i_map_wrap         (map_wrap),
      .i_map_to_wrap      (map_to_wrap),
      .i_map_wrap_rows    (map_wrap_rows),
      .i_map_wrap_delta   (map_wrap_delta),
      .i_map_row_y        (map_row_y),
      .i_map_c_addr       (map_c_addr),
      .i_map_c_edge       (map_c_edge),
      .i_map_c_top        (map_c_top),
      .i_map_c_bottom     (map_c_bottom),
      .i_map_c_stride     (map_c_stride),
      .i_map_full_pairs   (map_full_pairs),
      .i_map_full_pair_rep(map_full_pair_rep),
      .i_map_tail_pairs   (map_tail_pairs),
      .i_map_tail_pair_rep(map_tail_pair_rep),
      .i_map_px           (map_px),
      .i_map_rep_r        (map_rep_r),
      .i_map_bitoff       (map_bitoff),
      .i_map_rep_l        (map_rep_l),
      .i_map_odd          (map_odd),
      .i_map_pairs        (map_pairs),
      .i_map_pair_rep     (map_pair_rep),
      .i_map_in_w         (map_in_w),
      .i_map_in_h         (map_in_h),
      .i_map_h_phase      (map_h_phase),
      .i_map_v_phase      (map_v_phase),
      .i_map_hold         (map_hold),
      .i_map_adv          (map_adv),
      .o_done_valid       (done_valid),
      .o_done_tag         (done_tag),
      .o_charge_valid     (o_charge_valid),
      .o_charge           (o_charge),
      .o_rdseg_valid      (o_rdseg_valid),
      .i_rdseg_ready      (i_rdseg_ready),
      .o_rdseg            (o_rdseg),
      .o_uprow_valid      (o_uprow_valid),
      .i_uprow_ready      (i_uprow_ready),
      .o_uprow            (o_uprow),
      .o_sccmd_valid      (o_sccmd_valid),
      .i_sccmd_ready      (i_sccmd_ready),
      .o_sccmd            (o_sccmd),
      .o_rotcmd_valid     (o_rotcmd_valid),
      .i_rotcmd_ready     (i_rotcmd_ready),
      .o_rotcmd           (o_rotcmd),
      .o_compcmd_valid    (o_compcmd_valid),
      .i_compcmd_ready    (i_compcmd_ready),
      .o_compcmd          (o_compcmd),
      .o_packcmd_valid    (o_packcmd_valid),
      .i_packcmd_ready    (i_packcmd_ready),
      .o_packcmd          (o_packcmd)
  );

`ifndef SYNTHESIS
  // Output handshakes hold until taken
  a_rdseg_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rdseg_valid && !i_rdseg_ready |=> o_rdseg_valid && $stable(
      o_rdseg
  ));
  a_compcmd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_compcmd_valid && !i_compcmd_ready |=> o_compcmd_valid && $stable(
      o_compcmd
  ));
  a_packcmd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_packcmd_valid && !i_packcmd_ready |=> o_packcmd_valid && $stable(
      o_packcmd
  ));

  for (genvar pipe = 0; pipe < PIPES; pipe++) begin : g_pipe_checks
    a_uprow_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_uprow_valid[pipe] && !i_uprow_ready[pipe] |=> o_uprow_valid[pipe] && $stable(
        o_uprow[pipe]
    ));
  end

  for (genvar pipe = 0; pipe < 2; pipe++) begin : g_cmd_checks
    a_sccmd_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_sccmd_valid[pipe] && !i_sccmd_ready[pipe] |=> o_sccmd_valid[pipe] && $stable(
        o_sccmd[pipe]
    ));
    a_rotcmd_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_rotcmd_valid[pipe] && !i_rotcmd_ready[pipe] |=> o_rotcmd_valid[pipe] && $stable(
        o_rotcmd[pipe]
    ));
  end
`endif

endmodule
