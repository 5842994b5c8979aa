// Tile walker. We keep one walk context per queue and cut that queue's job
// into its next slice tile or rotation tile whenever the scheduler grants it.
// The front end finds the tile's destination rectangle and its intermediate
// tile, itb_walk_plan builds the unit commands, itb_walk_map maps each stream
// back into its source, and itb_walk_emit sends everything out in dispatch order.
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

  localparam int unsigned JOB_W = $bits(itb_job_t);
  localparam int unsigned GRID_W = 9;
  localparam int unsigned TW_LOG2_W = 4;
  localparam int unsigned TH_W = 6;
  localparam int unsigned SPAN_W = COORD_W + 1;
  localparam int unsigned PACKOFF_W = COORD_W + STRIDE_W + 1;
  localparam int unsigned ADDR_LO_W = 24;
  localparam int unsigned ADDR_HI_W = ADDR_W - ADDR_LO_W;
  localparam int unsigned CHARGE_W = TILE_BYTES_W + 1;
  localparam int unsigned INFLIGHT_MAX = 2;
  localparam int unsigned SKIP_W = COORD_W + 3;
  localparam int unsigned DELTA_W = COORD_W + 1 + STRIDE_W;

  // Job constants worked out at intake
  typedef struct packed {
    itb_rect_t            win;
    logic                 slice;
    logic                 paired;
    logic                 down;
    logic                 use1;
    logic                 use2;
    logic                 usem;
    logic [TW_LOG2_W-1:0] tw_log2;
    logic [TH_W-1:0]      th;
    logic [GRID_W-1:0]    grid;
    logic                 serial;
    logic                 rev_x;
    logic                 rev_y;
    itb_coord_t           wprime;
    itb_coord_t           hprime;
  } walk_info_t;

  localparam int unsigned INFO_W = $bits(walk_info_t);

  typedef enum logic [3:0] {
    FE_IDLE,
    FE_RAM,
    FE_EDGE,
    FE_GRID,
    FE_CLIP,
    FE_MAP,
    FE_FEED0,
    FE_FEED1,
    FE_FEED2
  } front_state_e;

  // ---------------------------------------------------------------------------
  // Job intake
  // ---------------------------------------------------------------------------

  logic       job_fire;
  logic       info_wen;
  itb_tag_t   in_tag;
  walk_info_t win_info;
  logic       win_empty;

  itb_walk_intake #(
      .GRID_W   (GRID_W),
      .TW_LOG2_W(TW_LOG2_W),
      .TH_W     (TH_W)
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
      .o_serial    (win_info.serial),
      .o_rev_x     (win_info.rev_x),
      .o_rev_y     (win_info.rev_y),
      .o_wprime    (win_info.wprime),
      .o_hprime    (win_info.hprime)
  );

  // ---------------------------------------------------------------------------
  // Context RAMs and per-queue progress
  // ---------------------------------------------------------------------------

  logic       ram_ren;
  itb_queue_t ram_raddr;
  // verilator lint_off UNUSEDSIGNAL
  // The context keeps the whole job, including fields the walker never reads.
  itb_job_t   job_rd;
  // verilator lint_on UNUSEDSIGNAL
  walk_info_t info_rd;

  itb_ram_1r1w #(
      .DEPTH(QUEUES),
      .WIDTH(JOB_W)
  ) u_job_ram (
      .i_clk  (i_clk),
      .i_wen  (job_fire),
      .i_waddr(i_job.tag.queue),
      .i_wdata(i_job),
      .i_ren  (ram_ren),
      .i_raddr(ram_raddr),
      .o_rdata(job_rd)
  );

  itb_ram_1r1w #(
      .DEPTH(QUEUES),
      .WIDTH(INFO_W)
  ) u_info_ram (
      .i_clk  (i_clk),
      .i_wen  (info_wen),
      .i_waddr(in_tag.queue),
      .i_wdata(win_info),
      .i_ren  (ram_ren),
      .i_raddr(ram_raddr),
      .o_rdata(info_rd)
  );

  logic       [QUEUES-1:0]            busy_r;
  logic       [QUEUES-1:0]            live_r;
  logic       [QUEUES-1:0]            last_r;
  logic       [QUEUES-1:0]            parity_r;
  logic       [QUEUES-1:0]            toggle_r;
  logic       [QUEUES-1:0]            paired_r;
  logic       [QUEUES-1:0][PIPES-1:0] pipes_r;
  itb_coord_t [QUEUES-1:0]            pos_x_r;
  itb_coord_t [QUEUES-1:0]            pos_y_r;
  logic       [ PIPES-1:0][      1:0] inflight_r;
  logic       [QUEUES-1:0]            rev_x_r;
  logic       [QUEUES-1:0]            rev_y_r;
  logic       [QUEUES-1:0]            fence_due_r;
  logic       [QUEUES-1:0]            fence_wait_r;

  // Eligibility
  logic       [QUEUES-1:0]            eoj_next;
  logic       [QUEUES-1:0][PIPES-1:0] needs;
  logic       [ PIPES-1:0]            pipe_full;
  logic       [QUEUES-1:0]            eligible;
  logic                               grant_fire;
  logic                               act;

  for (genvar pipe = 0; pipe < PIPES; pipe++) begin : g_full
    assign pipe_full[pipe] = inflight_r[pipe] >= 2'(INFLIGHT_MAX);
  end

  // A queue's next step is its fence marker, its end-of-job marker or a tile
  for (genvar queue = 0; queue < QUEUES; queue++) begin : g_queue
    assign eoj_next[queue] = last_r[queue] || i_aborted[{QUEUE_W'(queue), parity_r[queue]}];
    assign needs[queue] = (eoj_next[queue] || fence_due_r[queue]) ? '0 :
        pipes_r[queue] | (paired_r[queue] ? (toggle_r[queue] ? 3'b010 : 3'b001) : 3'b000);
    assign eligible[queue] = live_r[queue] && !fence_wait_r[queue] &&
        ((needs[queue] & pipe_full) == '0);
  end

  // The scheduler sees eligibility a cycle late to keep its arbitration off this
  // path. A grant is taken only if its queue is still eligible, so every grant
  // taken leads to exactly one charge.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_backlog    <= '0;
      o_eligible   <= '0;
      o_fence_wait <= '0;
    end else begin
      o_backlog    <= live_r;
      o_eligible   <= eligible;
      o_fence_wait <= fence_wait_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Tile front end
  // ---------------------------------------------------------------------------

  front_state_e fe_state_r;
  itb_queue_t   fe_queue_r;
  itb_coord_t   fe_pos_x_r;
  itb_coord_t   fe_pos_y_r;
  itb_coord_t   fe_near_x_r;
  itb_coord_t   fe_near_y_r;
  logic         fe_toggle_r;
  logic         fe_eoj_r;
  logic         fe_fence_r;
  logic         emit_room;
  logic         emit_entry;

  assign o_grant_ready = (fe_state_r == FE_IDLE) && emit_room && eligible[i_grant_queue];
  assign grant_fire    = i_grant_valid && o_grant_ready;
  assign act           = grant_fire;
  assign ram_ren       = act;
  assign ram_raddr     = i_grant_queue;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fe_state_r <= FE_IDLE;
    end else begin
      case (fe_state_r)
        FE_IDLE:  if (act) fe_state_r <= FE_RAM;
        FE_RAM:   fe_state_r <= FE_EDGE;
        FE_EDGE:  fe_state_r <= FE_GRID;
        FE_GRID:  fe_state_r <= FE_CLIP;
        FE_CLIP:  fe_state_r <= FE_MAP;
        FE_MAP:   fe_state_r <= FE_FEED0;
        FE_FEED0: fe_state_r <= FE_FEED1;
        FE_FEED1: fe_state_r <= FE_FEED2;
        default:  fe_state_r <= FE_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (act) begin
      fe_queue_r  <= i_grant_queue;
      fe_pos_x_r  <= pos_x_r[i_grant_queue];
      fe_pos_y_r  <= pos_y_r[i_grant_queue];
      fe_near_x_r <= pos_x_r[i_grant_queue] - COORD_W'(rev_x_r[i_grant_queue]);
      fe_near_y_r <= pos_y_r[i_grant_queue] - COORD_W'(rev_y_r[i_grant_queue]);
      fe_toggle_r <= toggle_r[i_grant_queue];
      fe_eoj_r    <= eoj_next[i_grant_queue] && !fence_due_r[i_grant_queue];
      fe_fence_r  <= fence_due_r[i_grant_queue];
    end
  end

  // Tile edges. The walk position is the tile's near edge on each axis, its
  // left or top edge when walking forward and its right or bottom edge when
  // walking back, and the near pixel is the first one inside the tile. The far
  // edge is the next grid line, cut by the window.
  logic signed [SPAN_W:0] lim_x_r;
  logic signed [SPAN_W:0] lim_y_r;
  itb_coord_t             x0_r;
  itb_coord_t             x1_r;
  itb_coord_t             y0_r;
  itb_coord_t             y1_r;

  always_ff @(posedge i_clk) begin
    logic [  GRID_W:0] tile_w;
    logic [GRID_W-1:0] grid_off;
    logic [  TH_W-1:0] row_off;
    tile_w   = {{GRID_W{1'b0}}, 1'b1} << info_rd.tw_log2;
    grid_off = (info_rd.grid + fe_near_x_r[GRID_W-1:0]) & GRID_W'(tile_w - 1'b1);
    if (info_rd.serial) row_off = fe_near_y_r[TH_W-1:0] & (info_rd.th - 1'b1);
    else row_off = info_rd.rev_y ? info_rd.th - 1'b1 : '0;
    if (fe_state_r == FE_RAM) begin
      if (info_rd.rev_x) lim_x_r <= (SPAN_W + 1)'(fe_near_x_r) - (SPAN_W + 1)'(grid_off);
      else begin
        lim_x_r <= (SPAN_W + 1)'(fe_near_x_r) + (SPAN_W + 1)'(tile_w) - (SPAN_W + 1)'(grid_off);
      end
      if (info_rd.rev_y) lim_y_r <= (SPAN_W + 1)'(fe_near_y_r) - (SPAN_W + 1)'(row_off);
      else begin
        lim_y_r <= (SPAN_W + 1)'(fe_near_y_r) + (SPAN_W + 1)'(info_rd.th) - (SPAN_W + 1)'(row_off);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fe_state_r == FE_EDGE) begin
      if (info_rd.rev_x) begin
        x0_r <= (lim_x_r > $signed(
            (SPAN_W + 1)'(info_rd.win.x0)
        )) ? COORD_W'(lim_x_r) : info_rd.win.x0;
        x1_r <= fe_pos_x_r;
      end else begin
        x0_r <= fe_pos_x_r;
        x1_r <= (lim_x_r < $signed(
            (SPAN_W + 1)'(info_rd.win.x1)
        )) ? COORD_W'(lim_x_r) : info_rd.win.x1;
      end
      if (info_rd.rev_y) begin
        y0_r <= (lim_y_r > $signed(
            (SPAN_W + 1)'(info_rd.win.y0)
        )) ? COORD_W'(lim_y_r) : info_rd.win.y0;
        y1_r <= fe_pos_y_r;
      end else begin
        y0_r <= fe_pos_y_r;
        y1_r <= (lim_y_r < $signed(
            (SPAN_W + 1)'(info_rd.win.y1)
        )) ? COORD_W'(lim_y_r) : info_rd.win.y1;
      end
    end
  end

  // Row and column offsets of the pack address
  logic [          2:0] dst_bpp;
  logic [PACKOFF_W-1:0] rowoff_r;
  logic [PACKOFF_W-1:0] rowoff1_r;
  logic [  COORD_W+2:0] coloff_r;

  assign dst_bpp = fmt_bpp(job_rd.dst.fmt);

  always_ff @(posedge i_clk) begin
    if (fe_state_r == FE_GRID) begin
      rowoff_r  <= PACKOFF_W'(y0_r) * PACKOFF_W'(job_rd.dst.stride);
      rowoff1_r <= PACKOFF_W'(y0_r >> 1) * PACKOFF_W'(job_rd.dst.stride1);
      case (dst_bpp)
        3'd4: coloff_r <= (COORD_W + 3)'(x0_r) << 2;
        3'd3: coloff_r <= ((COORD_W + 3)'(x0_r) << 1) + (COORD_W + 3)'(x0_r);
        3'd2: coloff_r <= (COORD_W + 3)'(x0_r) << 1;
        default: coloff_r <= (COORD_W + 3)'(x0_r);
      endcase
    end
  end

  // Tile size, offsets in the destination rectangle, pack offset. A subsampled
  // destination tile right of the window edge takes the pixel column in front
  // of it as the left chroma neighbour, which itb_pack never writes.
  logic       [TILEDIM_W-1:0] tw_r;
  logic       [TILEDIM_W-1:0] th_r;
  itb_coord_t                 dx0_r;
  itb_coord_t                 dy0_r;
  logic       [PACKOFF_W-1:0] packoff_r;
  logic       [PACKOFF_W-1:0] packoff1_r;
  logic                       extra_r;
  logic                       extra_col;

  assign extra_col = job_rd.dst.fmt inside {FMT_YUV422, FMT_YUV420_2P} && x0_r > job_rd.dst.x;

  always_ff @(posedge i_clk) begin
    if (fe_state_r == FE_CLIP) begin
      tw_r       <= TILEDIM_W'(x1_r - x0_r) + TILEDIM_W'(extra_col);
      th_r       <= TILEDIM_W'(y1_r - y0_r);
      dx0_r      <= x0_r - job_rd.dst.x - COORD_W'(extra_col);
      dy0_r      <= y0_r - job_rd.dst.y;
      packoff_r  <= rowoff_r + PACKOFF_W'(coloff_r);
      packoff1_r <= rowoff1_r + PACKOFF_W'(x0_r);
      extra_r    <= extra_col;
    end
  end

  // Intermediate tile through the mode, pack address low half, charge
  logic                       mode_t;
  logic                       mode_mu;
  logic                       mode_mv;
  logic       [TILEDIM_W-1:0] iw_r;
  logic       [TILEDIM_W-1:0] ih_r;
  itb_coord_t                 u0_r;
  itb_coord_t                 v0_r;
  logic       [  ADDR_LO_W:0] pack_lo_r;
  logic       [  ADDR_LO_W:0] pack1_lo_r;
  logic       [ CHARGE_W-1:0] pixels_r;
  logic       [          2:0] brush_x_r;
  logic       [          2:0] brush_y_r;

  assign mode_t  = job_rd.mode inside {MODE_ROT90, MODE_ROT270, MODE_ROT90_MX, MODE_ROT90_MY};
  assign mode_mu = job_rd.mode inside {MODE_ROT180, MODE_ROT270, MODE_HMIRROR, MODE_ROT90_MX};
  assign mode_mv = job_rd.mode inside {MODE_ROT90, MODE_ROT180, MODE_VFLIP, MODE_ROT90_MX};

  always_ff @(posedge i_clk) begin
    logic       [TILEDIM_W-1:0] iw;
    logic       [TILEDIM_W-1:0] ih;
    itb_coord_t                 a0;
    itb_coord_t                 b0;
    iw = mode_t ? th_r : tw_r;
    ih = mode_t ? tw_r : th_r;
    a0 = mode_t ? dy0_r : dx0_r;
    b0 = mode_t ? dx0_r : dy0_r;
    if (fe_state_r == FE_MAP) begin
      iw_r       <= iw;
      ih_r       <= ih;
      u0_r       <= mode_mu ? info_rd.wprime - a0 - COORD_W'(iw) : a0;
      v0_r       <= mode_mv ? info_rd.hprime - b0 - COORD_W'(ih) : b0;
      pack_lo_r  <= {1'b0, job_rd.dst.base[ADDR_LO_W-1:0]} + {1'b0, packoff_r[ADDR_LO_W-1:0]};
      pack1_lo_r <= {1'b0, job_rd.dst.base1[ADDR_LO_W-1:0]} + {1'b0, packoff1_r[ADDR_LO_W-1:0]};
      pixels_r   <= CHARGE_W'(tw_r - TILEDIM_W'(extra_r)) * CHARGE_W'(th_r);
      brush_x_r  <= x0_r[2:0] - 3'(extra_r) + job_rd.brush_org_x;
      brush_y_r  <= y0_r[2:0] + job_rd.brush_org_y;
    end
  end

  // Tile plan and mapping feed
  logic                                       tile_valid;
  logic         [ CHARGE_W-1:0]               tile_bytes;
  logic         [          1:0]               tile_sc_en;
  itb_sccmd_t   [          1:0]               tile_sccmd;
  itb_rotcmd_t  [          1:0]               tile_rotcmd;
  itb_compcmd_t                               tile_comp;
  itb_packcmd_t                               tile_pack;
  logic         [    PIPES-1:0]               tile_row_en;
  itb_uprow_t   [    PIPES-1:0]               tile_uprow;
  itb_rdseg_t   [    PIPES-1:0]               tile_rdseg;
  logic         [    PIPES-1:0][STRIDE_W-1:0] tile_stride;
  logic         [    PIPES-1:0]               tile_down;
  itb_addr_t                                  pack_addr;
  itb_addr_t                                  pack_addr1;
  logic                                       map_in_valid;
  logic         [          1:0]               map_in_slot;
  logic                                       map_entry_r;
  logic                                       feed_valid;
  logic         [          1:0]               feed_slot;
  itb_coord_t                                 feed_u0;
  itb_coord_t                                 feed_v0;
  logic         [TILEDIM_W-1:0]               feed_iw;
  logic         [TILEDIM_W-1:0]               feed_ih;
  logic         [   STEP_W-1:0]               feed_step_h;
  logic         [   STEP_W-1:0]               feed_step_v;
  itb_rect_t                                  feed_rect;
  itb_addr_t                                  feed_base;
  logic         [ STRIDE_W-1:0]               feed_stride;
  itb_fmt_e                                   feed_fmt;
  logic                                       feed_poly_h;
  logic                                       feed_poly_v;
  logic                                       feed_down;
  logic                                       feed_repeat;
  itb_plane_t                                 feed_plane1;

  assign tile_valid = (fe_state_r == FE_FEED0);
  assign pack_addr1 = {
    job_rd.dst.base1[ADDR_W-1:ADDR_LO_W] + ADDR_HI_W'(packoff1_r[PACKOFF_W-1:ADDR_LO_W]) +
        ADDR_HI_W'(pack1_lo_r[ADDR_LO_W]),
    pack1_lo_r[ADDR_LO_W-1:0]
  };
  assign pack_addr = {
    job_rd.dst.base[ADDR_W-1:ADDR_LO_W] + ADDR_HI_W'(packoff_r[PACKOFF_W-1:ADDR_LO_W]) +
        ADDR_HI_W'(pack_lo_r[ADDR_LO_W]),
    pack_lo_r[ADDR_LO_W-1:0]
  };

  always_comb begin
    case (fe_state_r)
      FE_FEED1: map_in_slot = 2'd1;
      FE_FEED2: map_in_slot = 2'd2;
      default:  map_in_slot = 2'd0;
    endcase
  end

  assign map_in_valid = fe_state_r inside {FE_FEED0, FE_FEED1, FE_FEED2};

  always_ff @(posedge i_clk) begin
    if (tile_valid) map_entry_r <= emit_entry;
  end

  itb_walk_plan u_plan (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_job        (job_rd),
      .i_win        (info_rd.win),
      .i_slice      (info_rd.slice),
      .i_paired     (info_rd.paired),
      .i_down       (info_rd.down),
      .i_use1       (info_rd.use1),
      .i_use2       (info_rd.use2),
      .i_usem       (info_rd.usem),
      .i_eoj        (fe_eoj_r),
      .i_fence      (fe_fence_r),
      .i_toggle     (fe_toggle_r),
      .i_x0         (x0_r - COORD_W'(extra_r)),
      .i_y0         (y0_r),
      .i_tw         (tw_r),
      .i_th         (th_r),
      .i_dx0        (dx0_r),
      .i_dy0        (dy0_r),
      .i_iw         (iw_r),
      .i_ih         (ih_r),
      .i_u0         (u0_r),
      .i_v0         (v0_r),
      .i_pack_addr  (pack_addr),
      .i_pack_addr1 (pack_addr1),
      .i_pixels     (pixels_r),
      .i_brush_x    (brush_x_r),
      .i_brush_y    (brush_y_r),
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

  logic                        map_valid;
  logic       [           1:0] map_slot;
  logic                        map_entry;
  itb_addr_t                   map_addr;
  logic       [ROWBYTES_W-1:0] map_bytes;
  logic       [    SKIP_W-1:0] map_skip;
  logic       [   ROWPX_W-1:0] map_row_px;
  itb_coord_t                  map_wrap_px;
  logic       [ROWBYTES_W-1:0] map_full_bytes;
  logic       [ROWBYTES_W-1:0] map_tail_bytes;
  logic       [           2:0] map_left_bitoff;
  logic                        map_left_odd;
  logic                        map_wrap;
  itb_coord_t                  map_to_wrap;
  itb_coord_t                  map_wrap_rows;
  logic       [   DELTA_W-1:0] map_wrap_delta;
  itb_coord_t                  map_row_y;
  itb_addr_t                   map_c_addr;
  itb_coord_t                  map_c_top;
  itb_coord_t                  map_c_bottom;
  logic       [  STRIDE_W-1:0] map_c_stride;
  logic       [   ROWPX_W-1:0] map_full_pairs;
  logic                        map_full_pair_rep;
  logic       [   ROWPX_W-1:0] map_tail_pairs;
  logic                        map_tail_pair_rep;
  logic       [   ROWPX_W-1:0] map_px;
  logic       [   ROWPX_W-1:0] map_rep_r;
  logic       [           2:0] map_bitoff;
  logic       [           3:0] map_rep_l;
  logic                        map_odd;
  logic       [   ROWPX_W-1:0] map_pairs;
  logic                        map_pair_rep;
  logic       [ TILEDIM_W-1:0] map_in_w;
  logic       [ TILEDIM_W-1:0] map_in_h;
  logic       [    FRAC_W-1:0] map_h_phase;
  logic       [    FRAC_W-1:0] map_v_phase;
  logic       [ TILEDIM_W-1:0] map_hold;
  logic       [ TILEDIM_W-1:0] map_adv;

  itb_walk_map #(
      .SKIP_W  (SKIP_W),
      .ROWOFF_W(DELTA_W)
  ) u_map (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_valid        (feed_valid),
      .i_slot         (feed_slot),
      .i_entry        (map_entry_r),
      .i_u0           (feed_u0),
      .i_v0           (feed_v0),
      .i_iw           (feed_iw),
      .i_ih           (feed_ih),
      .i_step_h       (feed_step_h),
      .i_step_v       (feed_step_v),
      .i_poly_h       (feed_poly_h),
      .i_poly_v       (feed_poly_v),
      .i_rect_x       (feed_rect.x0),
      .i_rect_y       (feed_rect.y0),
      .i_rect_w       (feed_rect.x1),
      .i_rect_h       (feed_rect.y1),
      .i_base         (feed_base),
      .i_stride       (feed_stride),
      .i_fmt          (feed_fmt),
      .i_down         (feed_down),
      .i_repeat       (feed_repeat),
      .i_plane1       (feed_plane1),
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
      .o_left_bitoff  (map_left_bitoff),
      .o_left_odd     (map_left_odd),
      .o_wrap         (map_wrap),
      .o_to_wrap      (map_to_wrap),
      .o_wrap_rows    (map_wrap_rows),
      .o_wrap_delta   (map_wrap_delta),
      .o_row_y        (map_row_y),
      .o_c_addr       (map_c_addr),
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

  itb_walk_emit #(
      .SKIP_W (SKIP_W),
      .DELTA_W(DELTA_W)
  ) u_emit (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_tile_valid       (tile_valid),
      .o_tile_room        (emit_room),
      .o_tile_entry       (emit_entry),
      .i_tile_eoj         (fe_eoj_r),
      .i_tile_queue       (fe_queue_r),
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
      .i_map_left_bitoff  (map_left_bitoff),
      .i_map_left_odd     (map_left_odd),
      .i_map_wrap         (map_wrap),
      .i_map_to_wrap      (map_to_wrap),
      .i_map_wrap_rows    (map_wrap_rows),
      .i_map_wrap_delta   (map_wrap_delta),
      .i_map_row_y        (map_row_y),
      .i_map_c_addr       (map_c_addr),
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
      .o_walk_done_valid  (o_walk_done_valid),
      .o_walk_done_tag    (o_walk_done_tag),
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

  // ---------------------------------------------------------------------------
  // Progress and tiles in flight
  // ---------------------------------------------------------------------------

  logic       progress_step;
  logic       tile_step;
  logic       end_x;
  logic       end_y;
  logic       end_inner;
  itb_coord_t next_x;
  itb_coord_t next_y;
  itb_coord_t start_x;
  itb_coord_t start_y;

  assign progress_step = (fe_state_r == FE_CLIP);
  assign tile_step     = progress_step && !fe_eoj_r && !fe_fence_r;

  // Serialized jobs walk rows of tiles, the others walk columns
  assign end_x         = info_rd.rev_x ? x0_r == info_rd.win.x0 : x1_r == info_rd.win.x1;
  assign end_y         = info_rd.rev_y ? y0_r == info_rd.win.y0 : y1_r == info_rd.win.y1;
  assign end_inner     = info_rd.serial ? end_x : end_y;
  assign next_x        = info_rd.rev_x ? x0_r : x1_r;
  assign next_y        = info_rd.rev_y ? y0_r : y1_r;
  assign start_x       = info_rd.rev_x ? info_rd.win.x1 : info_rd.win.x0;
  assign start_y       = info_rd.rev_y ? info_rd.win.y1 : info_rd.win.y0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r     <= '0;
      live_r     <= '0;
      last_r     <= '0;
      inflight_r <= '0;
    end else begin
      // New job
      if (info_wen) begin
        busy_r[in_tag.queue] <= 1'b1;
        live_r[in_tag.queue] <= 1'b1;
        last_r[in_tag.queue] <= win_empty;
      end

      if (progress_step && fe_eoj_r) live_r[fe_queue_r] <= 1'b0;
      if (tile_step && end_x && end_y) last_r[fe_queue_r] <= 1'b1;

      if (o_walk_done_valid) busy_r[o_walk_done_tag.queue] <= 1'b0;

      for (int unsigned pipe = 0; pipe < PIPES; pipe++) begin
        inflight_r[pipe] <= inflight_r[pipe] + 2'(act && needs[i_grant_queue][pipe]) -
            2'(i_tile_done[pipe]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      toggle_r <= '0;
    end else begin
      if (info_wen) toggle_r[in_tag.queue] <= 1'b0;
      if (tile_step && info_rd.paired) begin
        toggle_r[fe_queue_r] <= !toggle_r[fe_queue_r];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      parity_r <= '0;
      paired_r <= '0;
      pipes_r  <= '0;
      rev_x_r  <= '0;
      rev_y_r  <= '0;
    end else if (info_wen) begin
      parity_r[in_tag.queue] <= in_tag.parity;
      rev_x_r[in_tag.queue]  <= win_info.rev_x;
      rev_y_r[in_tag.queue]  <= win_info.rev_y;
      paired_r[in_tag.queue] <= win_info.paired;
      pipes_r[in_tag.queue]  <= {win_info.usem, win_info.use2, win_info.use1 && !win_info.paired};
    end
  end

  always_ff @(posedge i_clk) begin
    if (info_wen) begin
      pos_x_r[in_tag.queue] <= win_info.rev_x ? win_info.win.x1 : win_info.win.x0;
      pos_y_r[in_tag.queue] <= win_info.rev_y ? win_info.win.y1 : win_info.win.y0;
    end
    if (tile_step) begin
      if (!end_inner) begin
        if (info_rd.serial) pos_x_r[fe_queue_r] <= next_x;
        else pos_y_r[fe_queue_r] <= next_y;
      end else if (info_rd.serial) begin
        pos_x_r[fe_queue_r] <= start_x;
        pos_y_r[fe_queue_r] <= next_y;
      end else begin
        pos_x_r[fe_queue_r] <= next_x;
        pos_y_r[fe_queue_r] <= start_y;
      end
    end
  end

  // Tile fence of a serialized job: the marker follows each tile, and the queue
  // then waits until itb_wdma reports every write before the marker answered.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fence_due_r  <= '0;
      fence_wait_r <= '0;
    end else begin
      if (info_wen) fence_due_r[in_tag.queue] <= 1'b0;
      if (tile_step && info_rd.serial) fence_due_r[fe_queue_r] <= 1'b1;
      if (progress_step && fe_fence_r) fence_due_r[fe_queue_r] <= 1'b0;
      if (act && fence_due_r[i_grant_queue]) fence_wait_r[i_grant_queue] <= 1'b1;
      if (i_fence_valid) fence_wait_r[i_fence_tag.queue] <= 1'b0;
    end
  end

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
    a_inflight_at_dispatch :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        act && needs[i_grant_queue][pipe] |-> inflight_r[pipe] < 2'(INFLIGHT_MAX));
    a_tile_done_has_tile :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_tile_done[pipe] |-> inflight_r[pipe] != '0);
    a_inflight_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) inflight_r[pipe] <= 2'(INFLIGHT_MAX));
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

  // Grants act only on backlogged queues, one tile at a time
  a_grant_backlog :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) act |-> live_r[i_grant_queue]);
  a_front_end_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) act |-> fe_state_r == FE_IDLE);

  // One end-of-job marker per job
  a_eoj_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      progress_step && fe_eoj_r |-> live_r[fe_queue_r] && busy_r[fe_queue_r]);
  a_walk_done_after_eoj :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_walk_done_valid |-> busy_r[o_walk_done_tag.queue] && !live_r[o_walk_done_tag.queue] &&
          o_walk_done_tag.parity == parity_r[o_walk_done_tag.queue]);
  a_tile_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tile_step |-> !last_r[fe_queue_r]);

  // Fences: one marker per serialized tile, answered once, nothing dispatched meanwhile
  a_fence_serial :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      progress_step && fe_fence_r |-> info_rd.serial && !fe_eoj_r);
  a_fence_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fence_valid |-> fence_wait_r[i_fence_tag.queue] && busy_r[i_fence_tag.queue] &&
          i_fence_tag.parity == parity_r[i_fence_tag.queue]);
  a_fence_holds_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) act |-> !fence_wait_r[i_grant_queue]);
  a_fence_before_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      progress_step && fe_eoj_r |-> !fence_due_r[fe_queue_r] && !fence_wait_r[fe_queue_r]);
  a_fence_clear_at_intake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      info_wen |-> !fence_wait_r[in_tag.queue]);

  // Context RAM ordering
  a_job_to_free_context :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_fire |-> !busy_r[i_job.tag.queue]);
  a_job_ram_no_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      job_fire && ram_ren |-> i_job.tag.queue != ram_raddr);
  a_info_ram_no_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      info_wen && ram_ren |-> in_tag.queue != ram_raddr);
  a_read_live_context :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_ren |-> busy_r[ram_raddr]);
  a_intake_no_progress_clash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      info_wen && progress_step |-> in_tag.queue != fe_queue_r);

  // Tiles stay inside the window and within the read limits
  a_tile_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fe_state_r == FE_MAP && !fe_eoj_r && !fe_fence_r |->
          x0_r >= info_rd.win.x0 && x1_r <= info_rd.win.x1 && x1_r > x0_r &&
          y0_r >= info_rd.win.y0 && y1_r <= info_rd.win.y1 && y1_r > y0_r);
  a_serial_tile_on_grid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fe_state_r == FE_MAP && !fe_eoj_r && !fe_fence_r && info_rd.serial |->
          ((x0_r ^ (x1_r - 1'b1)) >> info_rd.tw_log2) == '0 &&
          ((y0_r ^ (y1_r - 1'b1)) & ~(COORD_W'(info_rd.th) - 1'b1)) == '0);
  a_tile_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fe_state_r == FE_MAP && !fe_eoj_r && !fe_fence_r && !info_rd.slice |->
          tw_r <= TILEDIM_W'(TILE_DIM) && th_r <= TILEDIM_W'(TILE_DIM));
`endif

endmodule
