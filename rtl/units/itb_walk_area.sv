// Destination pixels of a tile that its clip rects let through, for the
// scheduler charge. We take the area of the union of the enabled rects by
// inclusion and exclusion: each of the 15 subsets of rects is intersected
// with the window once per tile, cut by the tile, and its area is added or
// taken off by the parity of its size. A job without clips counts the window
// as its only rect, so the whole tile is charged.
module itb_walk_area
  import itb_pkg::*;
(
    input logic i_clk,

    // Front end steps
    input logic i_subset_step,
    input logic i_cut_step,
    input logic i_mul_step,
    input logic i_group_step,
    input logic i_sum_step,

    // Job clips and window
    input logic      [3:0] i_clip_en,
    input itb_rect_t [3:0] i_clip,
    input itb_rect_t       i_win,

    // Tile edge inputs, as the front end cuts them in the same step
    input logic                      i_rev_x,
    input logic                      i_rev_y,
    input itb_coord_t                i_pos_x,
    input itb_coord_t                i_pos_y,
    input logic signed [COORD_W+1:0] i_lim_x,
    input logic signed [COORD_W+1:0] i_lim_y,

    output logic [WALK_CHARGE_W-1:0] o_pixels
);

  localparam int unsigned RECTS = 4;
  localparam int unsigned SUBSETS = (1 << RECTS) - 1;
  localparam int unsigned LIM_W = COORD_W + 2;
  localparam int unsigned SPAN_X_W = $clog2(SLICE_MAX_W) + 1;
  localparam int unsigned SPAN_Y_W = WALK_TH_W;
  localparam int unsigned PRODUCT_W = SPAN_X_W + SPAN_Y_W;
  localparam int unsigned GROUP_W = PRODUCT_W + 2;
  localparam int unsigned SUM_W = GROUP_W + 2;
  localparam int unsigned GROUPS = 5;

  // Subset rects, each the intersection of its members and the window
  itb_rect_t [SUBSETS:1] subset_r;
  logic      [SUBSETS:1] subset_en_r;

  always_ff @(posedge i_clk) begin
    logic      [RECTS-1:0] enabled;
    itb_rect_t [RECTS-1:0] rect;
    itb_rect_t             meet;
    enabled = i_clip_en;
    rect    = i_clip;
    if (i_clip_en == '0) begin
      enabled = RECTS'(1);
      rect[0] = i_win;
    end
    if (i_subset_step) begin
      for (int unsigned subset = 1; subset <= SUBSETS; subset++) begin
        meet = i_win;
        for (int unsigned member = 0; member < RECTS; member++) begin
          if (subset[member]) begin
            if (rect[member].x0 > meet.x0) meet.x0 = rect[member].x0;
            if (rect[member].y0 > meet.y0) meet.y0 = rect[member].y0;
            if (rect[member].x1 < meet.x1) meet.x1 = rect[member].x1;
            if (rect[member].y1 < meet.y1) meet.y1 = rect[member].y1;
          end
        end
        subset_r[subset]    <= meet;
        subset_en_r[subset] <= (enabled & RECTS'(subset)) == RECTS'(subset);
      end
    end
  end

  // Cut by the tile. The tile's near edge is the walk position and its far
  // edge the grid limit, and the subset already lies in the window, so the
  // cut takes the limit as it is.
  logic [SUBSETS:1][SPAN_X_W-1:0] span_x_r;
  logic [SUBSETS:1][SPAN_Y_W-1:0] span_y_r;

  always_ff @(posedge i_clk) begin
    logic signed [LIM_W-1:0] lo;
    logic signed [LIM_W-1:0] hi;
    logic signed [LIM_W-1:0] edge_lo;
    logic signed [LIM_W-1:0] edge_hi;
    logic signed [LIM_W-1:0] side_lo;
    logic signed [LIM_W-1:0] side_hi;
    if (i_cut_step) begin
      for (int unsigned subset = 1; subset <= SUBSETS; subset++) begin
        edge_lo = i_rev_x ? i_lim_x : $signed(LIM_W'(i_pos_x));
        edge_hi = i_rev_x ? $signed(LIM_W'(i_pos_x)) : i_lim_x;
        side_lo = $signed(LIM_W'(subset_r[subset].x0));
        side_hi = $signed(LIM_W'(subset_r[subset].x1));
        lo = (edge_lo > side_lo) ? edge_lo : side_lo;
        hi = (edge_hi < side_hi) ? edge_hi : side_hi;
        span_x_r[subset] <= (subset_en_r[subset] && hi > lo) ? SPAN_X_W'(hi - lo) : '0;

        edge_lo = i_rev_y ? i_lim_y : $signed(LIM_W'(i_pos_y));
        edge_hi = i_rev_y ? $signed(LIM_W'(i_pos_y)) : i_lim_y;
        side_lo = $signed(LIM_W'(subset_r[subset].y0));
        side_hi = $signed(LIM_W'(subset_r[subset].y1));
        lo = (edge_lo > side_lo) ? edge_lo : side_lo;
        hi = (edge_hi < side_hi) ? edge_hi : side_hi;
        span_y_r[subset] <= (subset_en_r[subset] && hi > lo) ? SPAN_Y_W'(hi - lo) : '0;
      end
    end
  end

  // Subset areas
  logic [SUBSETS:1][PRODUCT_W-1:0] area_r;

  always_ff @(posedge i_clk) begin
    if (i_mul_step) begin
      for (int unsigned subset = 1; subset <= SUBSETS; subset++) begin
        area_r[subset] <= PRODUCT_W'(span_x_r[subset]) * PRODUCT_W'(span_y_r[subset]);
      end
    end
  end

  // Sums by subset size: singles, the pairs in two halves, triples, all four
  logic [GROUPS-1:0][GROUP_W-1:0] group_r;

  always_ff @(posedge i_clk) begin
    if (i_group_step) begin
      group_r[0] <= GROUP_W'(area_r[1]) + GROUP_W'(area_r[2]) + GROUP_W'(area_r[4]) +
          GROUP_W'(area_r[8]);
      group_r[1] <= GROUP_W'(area_r[3]) + GROUP_W'(area_r[5]) + GROUP_W'(area_r[6]);
      group_r[2] <= GROUP_W'(area_r[9]) + GROUP_W'(area_r[10]) + GROUP_W'(area_r[12]);
      group_r[3] <= GROUP_W'(area_r[7]) + GROUP_W'(area_r[11]) + GROUP_W'(area_r[13]) +
          GROUP_W'(area_r[14]);
      group_r[4] <= GROUP_W'(area_r[15]);
    end
  end

  // Union area
  logic signed [SUM_W-1:0] union_area;
  logic [WALK_CHARGE_W-1:0] pixels_r;

  assign union_area = $signed(
      SUM_W'(group_r[0])
  ) - $signed(
      SUM_W'(group_r[1])
  ) - $signed(
      SUM_W'(group_r[2])
  ) + $signed(
      SUM_W'(group_r[3])
  ) - $signed(
      SUM_W'(group_r[4])
  );

  always_ff @(posedge i_clk) begin
    if (i_sum_step) pixels_r <= WALK_CHARGE_W'(union_area);
  end

  assign o_pixels = pixels_r;

`ifndef SYNTHESIS
  // Tiles fit the span widths, and the union never exceeds its tile
  logic [LIM_W-1:0] tile_w;
  logic [LIM_W-1:0] tile_h;

  assign tile_w = i_rev_x ? LIM_W'(i_pos_x) - i_lim_x : i_lim_x - LIM_W'(i_pos_x);
  assign tile_h = i_rev_y ? LIM_W'(i_pos_y) - i_lim_y : i_lim_y - LIM_W'(i_pos_y);

  a_span_x_fits :
  assert property (@(posedge i_clk) i_cut_step |-> $signed(
      tile_w
  ) < $signed(
      LIM_W'(1 << SPAN_X_W)
  ));
  a_span_y_fits :
  assert property (@(posedge i_clk) i_cut_step |-> $signed(
      tile_h
  ) < $signed(
      LIM_W'(1 << SPAN_Y_W)
  ));
  a_union_in_range :
  assert property (@(posedge i_clk) i_sum_step |-> union_area >= 0 && union_area <= $signed(
      SUM_W'(group_r[0])
  ));
  a_steps_one_hot :
  assert property (@(posedge i_clk) $onehot0(
      {i_subset_step, i_cut_step, i_mul_step, i_group_step, i_sum_step}
  ));
`endif

endmodule
