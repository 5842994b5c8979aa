// Tile front end of the walker. On a grant we read the queue's context and
// work out, one step per cycle, the tile's edges on the grid, its cut by the
// window, its size and destination offsets, the pack address and the
// intermediate tile through the mode, and beside those steps the pixels that
// the tile writes inside the clips, for its charge. The tile plan then goes to
// the emitter and its three streams into the mapping pipe, one per cycle. The
// granted queue is registered before the context is read, and the walk
// position is registered as read before anything is added to it, so the queue
// select only drives the context multiplexers.
module itb_walk_front
  import itb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Grant, and the context read a cycle later
    input  logic       i_grant_valid,
    output logic       o_grant_ready,
    input  itb_queue_t i_grant_queue,
    input  logic       i_room,
    input  logic       i_room_next,
    output logic       o_read,

    // Context of the queue being read
    input itb_coord_t     i_pos_x,
    input itb_coord_t     i_pos_y,
    input logic           i_toggle,
    input logic           i_eoj,
    input logic           i_fence,
    // verilator lint_off UNUSEDSIGNAL
    // The front end reads only the job's destination, mode and brush and the walk geometry.
    input itb_job_t       i_job,
    input itb_walk_info_t i_info,
    // verilator lint_on UNUSEDSIGNAL

    // Tile in progress
    output logic       o_progress,
    output itb_queue_t o_queue,
    output logic       o_eoj,
    output logic       o_fence,
    output logic       o_toggle,
    output itb_coord_t o_x0,
    output itb_coord_t o_x1,
    output itb_coord_t o_y0,
    output itb_coord_t o_y1,

    // Tile geometry for the plan
    output logic                           o_tile_valid,
    input  logic                           i_entry,
    output itb_coord_t                     o_pack_x0,
    output logic       [    TILEDIM_W-1:0] o_tw,
    output logic       [    TILEDIM_W-1:0] o_th,
    output itb_coord_t                     o_dx0,
    output itb_coord_t                     o_dy0,
    output logic       [    TILEDIM_W-1:0] o_iw,
    output logic       [    TILEDIM_W-1:0] o_ih,
    output itb_coord_t                     o_u0,
    output itb_coord_t                     o_v0,
    output itb_addr_t                      o_pack_addr,
    output itb_addr_t                      o_pack_addr1,
    output logic       [WALK_CHARGE_W-1:0] o_pixels,
    output logic       [              2:0] o_brush_x,
    output logic       [              2:0] o_brush_y,

    // Mapping feed
    output logic       o_feed_valid,
    output logic [1:0] o_feed_slot,
    output logic       o_feed_entry
);

  localparam int unsigned GRID_W = WALK_GRID_W;
  localparam int unsigned TH_W = WALK_TH_W;
  localparam int unsigned SPAN_W = COORD_W + 1;
  localparam int unsigned PACKOFF_W = COORD_W + STRIDE_W + 1;
  localparam int unsigned ADDR_LO_W = 24;
  localparam int unsigned ADDR_HI_W = ADDR_W - ADDR_LO_W;

  typedef enum logic [3:0] {
    FE_IDLE,
    FE_READ,
    FE_NEAR,
    FE_RAM,
    FE_CUT,
    FE_EDGE,
    FE_GRID,
    FE_CLIP,
    FE_MAP,
    FE_FEED0,
    FE_FEED1,
    FE_FEED2
  } front_state_e;

  front_state_e fe_state_r;
  itb_queue_t   fe_queue_r;
  itb_coord_t   fe_pos_x_r;
  itb_coord_t   fe_pos_y_r;
  itb_coord_t   fe_near_x_r;
  itb_coord_t   fe_near_y_r;
  logic         fe_toggle_r;
  logic         fe_eoj_r;
  logic         fe_fence_r;
  logic         act;
  logic         read;

  // The grant ready is a flop, set a cycle ahead when we will be idle with room
  // for a tile plan. It needs no eligibility check, because the scheduler
  // offers only queues whose registered eligible bit is set.
  logic         open_nxt;
  logic         open_r;

  assign open_nxt      = ((fe_state_r == FE_IDLE && !act) || fe_state_r == FE_FEED2) && i_room_next;
  assign o_grant_ready = open_r;
  assign act           = i_grant_valid && o_grant_ready;
  assign read          = (fe_state_r == FE_READ);
  assign o_read        = read;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) open_r <= 1'b0;
    else open_r <= open_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fe_state_r <= FE_IDLE;
    end else begin
      case (fe_state_r)
        FE_IDLE:  if (act) fe_state_r <= FE_READ;
        FE_READ:  fe_state_r <= FE_NEAR;
        FE_NEAR:  fe_state_r <= FE_RAM;
        FE_RAM:   fe_state_r <= FE_CUT;
        FE_CUT:   fe_state_r <= FE_EDGE;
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

  // The queue's end-of-job and fence state is sampled with the context read,
  // in the same cycle that its pipes are counted in flight, because an abort
  // may arrive in between.
  always_ff @(posedge i_clk) begin
    if (act) fe_queue_r <= i_grant_queue;
  end

  always_ff @(posedge i_clk) begin
    if (read) begin
      fe_pos_x_r  <= i_pos_x;
      fe_pos_y_r  <= i_pos_y;
      fe_toggle_r <= i_toggle;
      fe_eoj_r    <= i_eoj;
      fe_fence_r  <= i_fence;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fe_state_r == FE_NEAR) begin
      fe_near_x_r <= fe_pos_x_r - COORD_W'(i_info.rev_x);
      fe_near_y_r <= fe_pos_y_r - COORD_W'(i_info.rev_y);
    end
  end

  // Tile edges. The walk position is the tile's near edge on each axis, its
  // left or top edge when walking forward and its right or bottom edge when
  // walking back, and the near pixel is the first one inside the tile. The far
  // edge is the next grid line, cut by the window.
  //
  // A last column a few pixels wide would leave each of its slices waiting out
  // the read latency. So when less than half a column of the window lies past
  // the far grid line, the tile runs to the window edge if the rest fits in one
  // column, or else stops half a column early if that leaves it no narrower
  // than the rest. The cut must fall on a 128-byte line (half_cut).
  logic signed [SPAN_W:0] lim_x_r;
  logic signed [SPAN_W:0] lim_y_r;
  logic signed [SPAN_W:0] reach_r;
  logic signed [SPAN_W:0] even_r;
  logic signed [SPAN_W:0] half_r;
  itb_coord_t             x0_r;
  itb_coord_t             x1_r;
  itb_coord_t             y0_r;
  itb_coord_t             y1_r;
  logic signed [SPAN_W:0] win_x0;
  logic signed [SPAN_W:0] win_x1;
  logic                   beyond;
  logic                   fits;
  logic                   even;

  assign win_x0 = (SPAN_W + 1)'(i_info.win.x0);
  assign win_x1 = (SPAN_W + 1)'(i_info.win.x1);
  assign beyond = i_info.half_cut &&
      (i_info.rev_x ? lim_x_r > win_x0 && lim_x_r - half_r < win_x0 :
                      lim_x_r < win_x1 && lim_x_r + half_r > win_x1);
  assign fits = i_info.rev_x ? win_x0 >= reach_r : win_x1 <= reach_r;
  assign even = i_info.rev_x ? win_x0 >= even_r : win_x1 <= even_r;

  always_ff @(posedge i_clk) begin
    logic [  GRID_W:0] tile_w;
    logic [  GRID_W:0] half_w;
    logic [GRID_W-1:0] grid_off;
    logic [  TH_W-1:0] row_off;
    tile_w   = {{GRID_W{1'b0}}, 1'b1} << i_info.tw_log2;
    half_w   = tile_w >> 1;
    grid_off = (i_info.grid + fe_near_x_r[GRID_W-1:0]) & GRID_W'(tile_w - 1'b1);
    if (i_info.serial) row_off = fe_near_y_r[TH_W-1:0] & (i_info.th - 1'b1);
    else row_off = i_info.rev_y ? i_info.th - 1'b1 : '0;
    if (fe_state_r == FE_RAM) begin
      half_r <= (SPAN_W + 1)'(half_w);
      if (i_info.rev_x) begin
        lim_x_r <= (SPAN_W + 1)'(fe_near_x_r) - (SPAN_W + 1)'(grid_off);
        reach_r <= (SPAN_W + 1)'(fe_near_x_r) + 1'b1 - (SPAN_W + 1)'(tile_w);
        even_r  <= (SPAN_W + 1)'(fe_near_x_r) + (SPAN_W + 1)'(half_w) - 1'b1 -
            ((SPAN_W + 1)'(grid_off) << 1);
      end else begin
        lim_x_r <= (SPAN_W + 1)'(fe_near_x_r) + (SPAN_W + 1)'(tile_w) - (SPAN_W + 1)'(grid_off);
        reach_r <= (SPAN_W + 1)'(fe_near_x_r) + (SPAN_W + 1)'(tile_w);
        even_r  <= (SPAN_W + 1)'(fe_near_x_r) + (SPAN_W + 1)'(tile_w) + (SPAN_W + 1)'(half_w) -
            ((SPAN_W + 1)'(grid_off) << 1);
      end
      if (i_info.rev_y) lim_y_r <= (SPAN_W + 1)'(fe_near_y_r) - (SPAN_W + 1)'(row_off);
      else begin
        lim_y_r <= (SPAN_W + 1)'(fe_near_y_r) + (SPAN_W + 1)'(i_info.th) - (SPAN_W + 1)'(row_off);
      end
    end

    // Narrow last column
    if (fe_state_r == FE_CUT && beyond) begin
      if (fits) lim_x_r <= i_info.rev_x ? win_x0 : win_x1;
      else if (even) lim_x_r <= i_info.rev_x ? lim_x_r + half_r : lim_x_r - half_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fe_state_r == FE_EDGE) begin
      if (i_info.rev_x) begin
        x0_r <= (lim_x_r > $signed(
            (SPAN_W + 1)'(i_info.win.x0)
        )) ? COORD_W'(lim_x_r) : i_info.win.x0;
        x1_r <= fe_pos_x_r;
      end else begin
        x0_r <= fe_pos_x_r;
        x1_r <= (lim_x_r < $signed(
            (SPAN_W + 1)'(i_info.win.x1)
        )) ? COORD_W'(lim_x_r) : i_info.win.x1;
      end
      if (i_info.rev_y) begin
        y0_r <= (lim_y_r > $signed(
            (SPAN_W + 1)'(i_info.win.y0)
        )) ? COORD_W'(lim_y_r) : i_info.win.y0;
        y1_r <= fe_pos_y_r;
      end else begin
        y0_r <= fe_pos_y_r;
        y1_r <= (lim_y_r < $signed(
            (SPAN_W + 1)'(i_info.win.y1)
        )) ? COORD_W'(lim_y_r) : i_info.win.y1;
      end
    end
  end

  // Row and column offsets of the pack address
  logic [          2:0] dst_bpp;
  logic [PACKOFF_W-1:0] rowoff_r;
  logic [PACKOFF_W-1:0] rowoff1_r;
  logic [  COORD_W+2:0] coloff_r;

  assign dst_bpp = fmt_bpp(i_job.dst.fmt);

  always_ff @(posedge i_clk) begin
    if (fe_state_r == FE_GRID) begin
      rowoff_r  <= PACKOFF_W'(y0_r) * PACKOFF_W'(i_job.dst.stride);
      rowoff1_r <= PACKOFF_W'(y0_r >> 1) * PACKOFF_W'(i_job.dst.stride1);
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
  // of it as the left chroma neighbour, which itb_pack never writes. A tile of a
  // serialized job is subsampled as if it were the window and takes the column
  // only where the clip box cuts it off its grid line, because that column lies
  // in the same tile and has not been written yet.
  logic       [TILEDIM_W-1:0] tw_r;
  logic       [TILEDIM_W-1:0] th_r;
  itb_coord_t                 dx0_r;
  itb_coord_t                 dy0_r;
  logic       [PACKOFF_W-1:0] packoff_r;
  logic       [PACKOFF_W-1:0] packoff1_r;
  logic                       extra_r;
  logic                       extra_col;
  itb_coord_t                 grid_mask;
  logic                       off_grid;

  assign grid_mask = (COORD_W'(1) << i_info.tw_log2) - COORD_W'(1);
  assign off_grid = (x0_r & grid_mask) != '0;
  assign extra_col = i_job.dst.fmt inside {FMT_YUV422, FMT_YUV420_2P} && x0_r > i_job.dst.x &&
      (!i_info.serial || off_grid);

  always_ff @(posedge i_clk) begin
    if (fe_state_r == FE_CLIP) begin
      tw_r       <= TILEDIM_W'(x1_r - x0_r) + TILEDIM_W'(extra_col);
      th_r       <= TILEDIM_W'(y1_r - y0_r);
      dx0_r      <= x0_r - i_job.dst.x - COORD_W'(extra_col);
      dy0_r      <= y0_r - i_job.dst.y;
      packoff_r  <= rowoff_r + PACKOFF_W'(coloff_r);
      packoff1_r <= rowoff1_r + PACKOFF_W'(x0_r);
      extra_r    <= extra_col;
    end
  end

  // Intermediate tile through the mode, pack address with both carries
  logic                       mode_t;
  logic                       mode_mu;
  logic                       mode_mv;
  logic       [TILEDIM_W-1:0] iw_r;
  logic       [TILEDIM_W-1:0] ih_r;
  itb_coord_t                 u0_r;
  itb_coord_t                 v0_r;
  logic       [  ADDR_LO_W:0] pack_lo_r;
  logic       [  ADDR_LO_W:0] pack1_lo_r;
  logic       [ADDR_HI_W-1:0] pack_hi_r;
  logic       [ADDR_HI_W-1:0] pack_hi_inc_r;
  logic       [ADDR_HI_W-1:0] pack1_hi_r;
  logic       [ADDR_HI_W-1:0] pack1_hi_inc_r;
  logic       [          2:0] brush_x_r;
  logic       [          2:0] brush_y_r;

  assign mode_t  = i_job.mode inside {MODE_ROT90, MODE_ROT270, MODE_ROT90_MX, MODE_ROT90_MY};
  assign mode_mu = i_job.mode inside {MODE_ROT180, MODE_ROT270, MODE_HMIRROR, MODE_ROT90_MX};
  assign mode_mv = i_job.mode inside {MODE_ROT90, MODE_ROT180, MODE_VFLIP, MODE_ROT90_MX};

  always_ff @(posedge i_clk) begin
    logic       [TILEDIM_W-1:0] iw;
    logic       [TILEDIM_W-1:0] ih;
    itb_coord_t                 a0;
    itb_coord_t                 b0;
    logic       [ADDR_HI_W-1:0] hi;
    logic       [ADDR_HI_W-1:0] hi1;
    hi  = i_job.dst.base[ADDR_W-1:ADDR_LO_W] + ADDR_HI_W'(packoff_r[PACKOFF_W-1:ADDR_LO_W]);
    hi1 = i_job.dst.base1[ADDR_W-1:ADDR_LO_W] + ADDR_HI_W'(packoff1_r[PACKOFF_W-1:ADDR_LO_W]);
    iw  = mode_t ? th_r : tw_r;
    ih  = mode_t ? tw_r : th_r;
    a0  = mode_t ? dy0_r : dx0_r;
    b0  = mode_t ? dx0_r : dy0_r;
    if (fe_state_r == FE_MAP) begin
      iw_r           <= iw;
      ih_r           <= ih;
      u0_r           <= mode_mu ? i_info.wprime - a0 - COORD_W'(iw) : a0;
      v0_r           <= mode_mv ? i_info.hprime - b0 - COORD_W'(ih) : b0;
      pack_lo_r      <= {1'b0, i_job.dst.base[ADDR_LO_W-1:0]} + {1'b0, packoff_r[ADDR_LO_W-1:0]};
      pack1_lo_r     <= {1'b0, i_job.dst.base1[ADDR_LO_W-1:0]} + {1'b0, packoff1_r[ADDR_LO_W-1:0]};
      pack_hi_r      <= hi;
      pack_hi_inc_r  <= hi + 1'b1;
      pack1_hi_r     <= hi1;
      pack1_hi_inc_r <= hi1 + 1'b1;
      brush_x_r      <= x0_r[2:0] - 3'(extra_r) + i_job.brush_org_x;
      brush_y_r      <= y0_r[2:0] + i_job.brush_org_y;
    end
  end

  // Charge: the tile's pixels inside the clips, formed beside the steps above
  itb_walk_area u_area (
      .i_clk        (i_clk),
      .i_subset_step(fe_state_r == FE_CUT),
      .i_cut_step   (fe_state_r == FE_EDGE),
      .i_mul_step   (fe_state_r == FE_GRID),
      .i_group_step (fe_state_r == FE_CLIP),
      .i_sum_step   (fe_state_r == FE_MAP),
      .i_clip_en    (i_job.clip_en),
      .i_clip       (i_job.clip),
      .i_win        (i_info.win),
      .i_rev_x      (i_info.rev_x),
      .i_rev_y      (i_info.rev_y),
      .i_pos_x      (fe_pos_x_r),
      .i_pos_y      (fe_pos_y_r),
      .i_lim_x      (lim_x_r),
      .i_lim_y      (lim_y_r),
      .o_pixels     (o_pixels)
  );

  // Tile plan and mapping feed
  logic map_entry_r;

  assign o_tile_valid = (fe_state_r == FE_FEED0);
  assign o_pack_addr1 = {
    pack1_lo_r[ADDR_LO_W] ? pack1_hi_inc_r : pack1_hi_r, pack1_lo_r[ADDR_LO_W-1:0]
  };
  assign o_pack_addr = {pack_lo_r[ADDR_LO_W] ? pack_hi_inc_r : pack_hi_r, pack_lo_r[ADDR_LO_W-1:0]};

  always_comb begin
    case (fe_state_r)
      FE_FEED1: o_feed_slot = 2'd1;
      FE_FEED2: o_feed_slot = 2'd2;
      default:  o_feed_slot = 2'd0;
    endcase
  end

  assign o_feed_valid = fe_state_r inside {FE_FEED0, FE_FEED1, FE_FEED2};
  assign o_feed_entry = map_entry_r;

  always_ff @(posedge i_clk) begin
    if (o_tile_valid) map_entry_r <= i_entry;
  end

  // Tile in progress
  assign o_progress = (fe_state_r == FE_CLIP);
  assign o_queue    = fe_queue_r;
  assign o_eoj      = fe_eoj_r;
  assign o_fence    = fe_fence_r;
  assign o_toggle   = fe_toggle_r;
  assign o_x0       = x0_r;
  assign o_x1       = x1_r;
  assign o_y0       = y0_r;
  assign o_y1       = y1_r;
  assign o_pack_x0  = x0_r - COORD_W'(extra_r);
  assign o_tw       = tw_r;
  assign o_th       = th_r;
  assign o_dx0      = dx0_r;
  assign o_dy0      = dy0_r;
  assign o_iw       = iw_r;
  assign o_ih       = ih_r;
  assign o_u0       = u0_r;
  assign o_v0       = v0_r;
  assign o_brush_x  = brush_x_r;
  assign o_brush_y  = brush_y_r;

`ifndef SYNTHESIS
  a_front_end_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) act |-> fe_state_r == FE_IDLE);
  // The ready stays low in the first cycle after reset, when no queue is eligible yet
  a_ready_when_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> o_grant_ready == (fe_state_r == FE_IDLE && i_room));
  a_fence_serial :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_progress && fe_fence_r |-> i_info.serial && !fe_eoj_r);

  // Tiles stay inside the window and within the read limits
  a_tile_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fe_state_r == FE_MAP && !fe_eoj_r && !fe_fence_r |->
          x0_r >= i_info.win.x0 && x1_r <= i_info.win.x1 && x1_r > x0_r &&
          y0_r >= i_info.win.y0 && y1_r <= i_info.win.y1 && y1_r > y0_r);
  a_serial_tile_on_grid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fe_state_r == FE_MAP && !fe_eoj_r && !fe_fence_r && i_info.serial |->
          ((x0_r ^ (x1_r - 1'b1)) >> i_info.tw_log2) == '0 &&
          ((y0_r ^ (y1_r - 1'b1)) & ~(COORD_W'(i_info.th) - 1'b1)) == '0);
  // Columns: at most one grid column wide, and under the last-column rule none
  // narrower than half a column less one line, or than a quarter column,
  // unless the whole window is
  function automatic int unsigned line_pixels(itb_fmt_e fmt);
    case (fmt_bpp(
        fmt
    ))
      3'd4: return 32;
      3'd2: return 64;
      default: return 128;
    endcase
  endfunction

  logic [COORD_W:0] tile_width;
  logic [COORD_W:0] win_width;
  logic [COORD_W:0] half_width;

  assign tile_width = (COORD_W + 1)'(x1_r) - (COORD_W + 1)'(x0_r);
  assign win_width  = (COORD_W + 1)'(i_info.win.x1) - (COORD_W + 1)'(i_info.win.x0);
  assign half_width = (COORD_W + 1)'(1) << (i_info.tw_log2 - 1'b1);

  a_column_in_grid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fe_state_r == FE_MAP && !fe_eoj_r && !fe_fence_r && !i_info.serial |->
          tile_width <= (COORD_W + 1)'(1) << i_info.tw_log2);
  a_no_narrow_column :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fe_state_r == FE_MAP && !fe_eoj_r && !fe_fence_r && i_info.half_cut |->
          tile_width == win_width ||
          (tile_width > half_width >> 1 &&
           32'(tile_width) + line_pixels(
      i_job.dst.fmt
  ) > 32'(half_width)));
  a_tile_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fe_state_r == FE_MAP && !fe_eoj_r && !fe_fence_r && !i_info.slice |->
          tw_r <= TILEDIM_W'(TILE_DIM) && th_r <= TILEDIM_W'(TILE_DIM));
`endif

endmodule
