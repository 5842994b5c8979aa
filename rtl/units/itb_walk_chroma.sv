// Chroma rows of two-plane 4:2:0 streams, one tracker per source slot.
// As the caller registers a luma row (i_row) we work out its near and far
// chroma rows and clamp the far row to the rect's chroma rows. When the row is
// at hand we compare them with the rows the unpack already holds, so each
// chroma row is taken once per tile in scan order. The unpack holds the two
// rows taken last, or all three rows of a rect of at most three chroma rows,
// so a rect that wraps every few rows stops taking once it has them. Taken
// rows are always next to the newest held row, next to the first luma row's
// near row at tile start, or next to the edge row where REPEAT rows wrap back
// across the rect, so their addresses are picked from registers that already
// hold the neighbours one stride away. The tail piece of a split row (i_fill)
// takes the rows its lead took, for its own pairs, so it repeats the lead's
// answer and changes nothing. With LATE_NEIGHBOURS those neighbours are worked
// out a cycle after the row they surround is set, which keeps the wide adders
// out of the take decision, so the caller must not ask about a slot in the
// cycle after its load or its last take.
module itb_walk_chroma
  import itb_pkg::*;
#(
    parameter int unsigned ADDR_KEEP_W = ADDR_W,
    parameter int unsigned SLOTS = 2,
    parameter bit LATE_NEIGHBOURS = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Tile start
    input logic                                    i_load,
    input logic       [SLOTS-1:0]                  i_en,
    input logic       [SLOTS-1:0][ADDR_KEEP_W-1:0] i_addr,
    input logic       [SLOTS-1:0][ADDR_KEEP_W-1:0] i_edge,
    input itb_coord_t [SLOTS-1:0]                  i_near,
    input itb_coord_t [SLOTS-1:0]                  i_top,
    input itb_coord_t [SLOTS-1:0]                  i_bottom,
    input logic       [SLOTS-1:0][   STRIDE_W-1:0] i_stride,
    input logic       [SLOTS-1:0]                  i_down,

    // Luma row as the caller registers it, then the row at hand
    input  logic                         i_row,
    input  logic       [            1:0] i_row_slot,
    input  itb_coord_t [      SLOTS-1:0] i_row_y,
    input  logic                         i_valid,
    input  logic                         i_step,
    input  logic                         i_fill,
    output logic       [            1:0] o_take,
    output logic       [ADDR_KEEP_W-1:0] o_addr0,
    output logic       [ADDR_KEEP_W-1:0] o_addr1,
    output logic       [            1:0] o_near,
    output logic       [            1:0] o_far
);

  // Rows a rect may have for the unpack to hold all of them
  localparam int unsigned HOLD_ALL_ROWS = 3;

  logic       [SLOTS-1:0]                  en_r;
  logic       [SLOTS-1:0][            1:0] held_r;
  logic       [SLOTS-1:0]                  hold_all_r;
  itb_coord_t [SLOTS-1:0]                  oldest_r;
  itb_coord_t [SLOTS-1:0]                  older_r;
  itb_coord_t [SLOTS-1:0]                  newer_r;
  logic       [SLOTS-1:0][            1:0] last_take_r;
  logic       [SLOTS-1:0][ADDR_KEEP_W-1:0] last_addr0_r;
  logic       [SLOTS-1:0][ADDR_KEEP_W-1:0] last_addr1_r;
  logic       [SLOTS-1:0][            1:0] last_near_r;
  logic       [SLOTS-1:0][            1:0] last_far_r;
  logic       [SLOTS-1:0][ADDR_KEEP_W-1:0] newer_addr_r;
  logic       [SLOTS-1:0][ADDR_KEEP_W-1:0] near_addr_r;
  logic       [SLOTS-1:0][ADDR_KEEP_W-1:0] near_below_r;
  logic       [SLOTS-1:0][ADDR_KEEP_W-1:0] near_above_r;
  logic       [SLOTS-1:0][ADDR_KEEP_W-1:0] newer_below_r;
  logic       [SLOTS-1:0][ADDR_KEEP_W-1:0] newer_above_r;
  logic       [SLOTS-1:0][ADDR_KEEP_W-1:0] edge_addr_r;
  logic       [SLOTS-1:0][ADDR_KEEP_W-1:0] edge_below_r;
  logic       [SLOTS-1:0][ADDR_KEEP_W-1:0] edge_above_r;
  itb_coord_t [SLOTS-1:0]                  near_r;
  itb_coord_t [SLOTS-1:0]                  top_r;
  itb_coord_t [SLOTS-1:0]                  edge_row_r;
  itb_coord_t [SLOTS-1:0]                  bottom_r;
  logic       [SLOTS-1:0][   STRIDE_W-1:0] stride_r;
  logic       [SLOTS-1:0]                  down_r;

  // Rows a luma row needs, in scan order, worked out for every slot from its own
  // current row as the caller registers the row, so the slot select comes last.
  // A far row is the near row or one of its neighbours, so the neighbours and
  // the orders against the tile's near row and the edge row follow from one
  // offset and one subtraction each, with no compare behind an increment.
  typedef logic signed [COORD_W:0] diff_t;

  // Near row and its neighbours two up and two down
  localparam int unsigned AROUND = 5;

  function automatic logic [2:0] around_index(logic signed [1:0] offset, int step);
    return 3'(int'(offset) + step + 2);
  endfunction

  // Order of row near + offset against a reference row, from near minus the reference
  function automatic logic [1:0] offset_order(diff_t diff, logic signed [1:0] offset);
    diff_t sum;
    sum = diff + diff_t'(offset);
    return {sum > 0, sum < 0};
  endfunction

  function automatic itb_walk_crow_t row_rows(itb_coord_t y, itb_coord_t top, itb_coord_t bottom,
                                              logic down, itb_coord_t near_row,
                                              itb_coord_t edge_row);
    itb_walk_crow_t              rows;
    logic                        far_first;
    logic signed    [       1:0] far_offset;
    logic signed    [       1:0] offset0;
    logic signed    [       1:0] offset1;
    diff_t                       near_diff;
    diff_t                       edge_diff;
    itb_coord_t     [AROUND-1:0] around;
    rows.near = y >> 1;
    rows.same = y[0] ? (rows.near >= bottom) : (rows.near <= top);
    for (int unsigned k = 0; k < AROUND; k++) around[k] = rows.near + COORD_W'(k) - COORD_W'(2);
    far_offset = rows.same ? 2'sd0 : y[0] ? 2'sd1 : -2'sd1;
    far_first = down == (y[0] && !rows.same);
    offset0 = far_first ? far_offset : 2'sd0;
    offset1 = far_first ? 2'sd0 : far_offset;
    rows.far = around[around_index(far_offset, 0)];
    rows.need0 = around[around_index(offset0, 0)];
    rows.need1 = around[around_index(offset1, 0)];
    rows.need0_up = around[around_index(offset0, 1)];
    rows.need0_down = around[around_index(offset0, -1)];
    rows.need1_up = around[around_index(offset1, 1)];
    rows.need1_down = around[around_index(offset1, -1)];
    rows.edge_row = edge_row;
    near_diff = diff_t'({1'b0, rows.near}) - diff_t'({1'b0, near_row});
    edge_diff = diff_t'({1'b0, rows.near}) - diff_t'({1'b0, edge_row});
    rows.need0_near = offset_order(near_diff, offset0);
    rows.need1_near = offset_order(near_diff, offset1);
    rows.need0_edge = offset_order(edge_diff, offset0);
    rows.need1_edge = offset_order(edge_diff, offset1);
    return rows;
  endfunction

  itb_walk_crow_t [SLOTS-1:0] slot_rows;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_rows
    assign slot_rows[slot] = row_rows(
        i_row_y[slot], top_r[slot], bottom_r[slot], down_r[slot], near_r[slot], edge_row_r[slot]
    );
  end

  // Registered row of the slot the caller names
  logic           row_ok_nxt;
  logic           row_sel_nxt;
  logic           row_ok_r;
  logic           row_sel_r;
  itb_walk_crow_t row_r;

  assign row_ok_nxt  = i_row_slot < 2'(SLOTS);
  assign row_sel_nxt = row_ok_nxt ? i_row_slot[0] : 1'b0;

  always_ff @(posedge i_clk) begin
    if (i_row) begin
      row_ok_r  <= row_ok_nxt;
      row_sel_r <= row_sel_nxt;
      row_r     <= slot_rows[row_sel_nxt];
    end
  end

  logic       slot_ok;
  logic       sel;
  itb_coord_t near;
  itb_coord_t far;
  itb_coord_t need0;
  itb_coord_t need1;
  itb_coord_t edge_row;
  logic       row_same;

  assign slot_ok  = row_ok_r;
  assign sel      = row_sel_r;
  assign near     = row_r.near;
  assign far      = row_r.far;
  assign need0    = row_r.need0;
  assign need1    = row_r.need1;
  assign edge_row = row_r.edge_row;
  assign row_same = row_r.same;

  // Order of a row against a reference row, as {after, before}
  function automatic logic [1:0] order(itb_coord_t from, itb_coord_t to);
    return {to > from, to < from};
  endfunction

  // Age of a row among the rows held after the take
  function automatic logic [1:0] age(itb_coord_t row, itb_coord_t newest, itb_coord_t middle);
    if (row == newest) return 2'd0;
    if (row == middle) return 2'd1;
    return 2'd2;
  endfunction

  // Take of the row at hand
  itb_coord_t                   ref_row;
  logic       [ADDR_KEEP_W-1:0] take0_addr;
  logic       [ADDR_KEEP_W-1:0] addr1;
  logic       [            1:0] take;
  itb_coord_t                   take0_row;
  itb_coord_t                   newer_after;
  itb_coord_t                   older_after;
  itb_coord_t                   newer;
  logic                         hold_all;
  logic                         has0;
  logic                         has1;
  logic                         take_far;
  logic                         by_newer;
  logic                         near_newer;
  logic       [            1:0] need0_newer;
  logic       [            1:0] need1_newer;
  logic       [            1:0] take0_order;
  logic       [            1:0] need1_order;

  // Neighbour one row up or down, or the row itself
  function automatic logic [ADDR_KEEP_W-1:0] pick(
      logic [1:0] to_order, logic [ADDR_KEEP_W-1:0] below, logic [ADDR_KEEP_W-1:0] same,
      logic [ADDR_KEEP_W-1:0] above);
    if (to_order[1]) return above;
    if (to_order[0]) return below;
    return same;
  endfunction

  always_comb begin
    newer = newer_r[sel];
    hold_all = hold_all_r[sel];
    need0_newer = order(newer, need0);
    need1_newer = order(newer, need1);

    // Rows held among the three of a short rect
    has0 = (held_r[sel] != '0 && need0 == newer) || (held_r[sel] >= 2'd2 && need0 == older_r[sel]) ||
        (held_r[sel] == 2'd3 && need0 == oldest_r[sel]);
    has1 = (held_r[sel] != '0 && need1 == newer) || (held_r[sel] >= 2'd2 && need1 == older_r[sel]) ||
        (held_r[sel] == 2'd3 && need1 == oldest_r[sel]);

    // What the unpack holds decides the take
    if (hold_all) take = 2'(!has0) + 2'(!has1 && !row_same);
    else if (row_same) take = (held_r[sel] != '0 && newer == near) ? 2'd0 : 2'd1;
    else if (held_r[sel] == 2'd2 && older_r[sel] == need0 && newer == need1) take = 2'd0;
    else if (held_r[sel] != '0 && newer == need0) take = 2'd1;
    else take = 2'd2;

    // First row taken, next to the newest held row, to the tile's near row, or
    // to the edge row after the rows wrapped. A second row is taken at tile
    // start, next to the near row as well, or after a wrap, next to the edge row.
    take_far = hold_all ? !has0 : (take == 2'd2 || row_same);
    take0_row = take_far ? need0 : need1;
    near_newer = need1 == newer || row_r.need1_down == newer || row_r.need1_up == newer;
    by_newer = take_far ? (need0 == newer || row_r.need0_down == newer || row_r.need0_up == newer) :
        near_newer;
    if (held_r[sel] == '0) begin
      ref_row = near_r[sel];
      take0_order = take_far ? row_r.need0_near : row_r.need1_near;
      need1_order = row_r.need1_near;
      take0_addr = pick(take0_order, near_below_r[sel], near_addr_r[sel], near_above_r[sel]);
      addr1 = pick(need1_order, near_below_r[sel], near_addr_r[sel], near_above_r[sel]);
    end else if (by_newer) begin
      ref_row = newer;
      take0_order = take_far ? need0_newer : need1_newer;
      need1_order = row_r.need1_edge;
      take0_addr = pick(take0_order, newer_below_r[sel], newer_addr_r[sel], newer_above_r[sel]);
      addr1 = pick(need1_order, edge_below_r[sel], edge_addr_r[sel], edge_above_r[sel]);
    end else begin
      ref_row = edge_row;
      take0_order = take_far ? row_r.need0_edge : row_r.need1_edge;
      need1_order = row_r.need1_edge;
      take0_addr = pick(take0_order, edge_below_r[sel], edge_addr_r[sel], edge_above_r[sel]);
      addr1 = pick(need1_order, edge_below_r[sel], edge_addr_r[sel], edge_above_r[sel]);
    end

    if (take == 2'd0) begin
      newer_after = newer;
      older_after = older_r[sel];
    end else if (take == 2'd1) begin
      newer_after = take0_row;
      older_after = newer;
    end else begin
      newer_after = need1;
      older_after = need0;
    end

    // The tail of a split row repeats its lead
    if (i_fill) begin
      o_take  = last_take_r[sel];
      o_addr0 = last_addr0_r[sel];
      o_addr1 = last_addr1_r[sel];
      o_near  = last_near_r[sel];
      o_far   = last_far_r[sel];
    end else begin
      o_take  = take;
      o_addr0 = take0_addr;
      o_addr1 = addr1;
      o_near  = age(near, newer_after, older_after);
      o_far   = age(far, newer_after, older_after);
    end
  end

  logic       take_now;
  logic [1:0] held_most;

  assign take_now  = i_valid && i_step && slot_ok && en_r[sel] && !i_fill;
  assign held_most = hold_all ? 2'd3 : 2'd2;

  // Held rows after the take
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
      en_r   <= '0;
    end else if (i_load) begin
      held_r <= '0;
      en_r   <= i_en;
    end else if (take_now) begin
      case (take)
        2'd1: held_r[sel] <= (held_r[sel] == held_most) ? held_most : held_r[sel] + 2'd1;
        2'd2: held_r[sel] <= (held_r[sel] == 2'd0) ? 2'd2 : held_most;
        default: ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        near_r[slot]      <= i_near[slot];
        near_addr_r[slot] <= i_addr[slot];
        edge_addr_r[slot] <= i_edge[slot];
        top_r[slot]       <= i_top[slot];
        hold_all_r[slot]  <= i_bottom[slot] - i_top[slot] < COORD_W'(HOLD_ALL_ROWS);
        edge_row_r[slot]  <= i_down[slot] ? i_bottom[slot] : i_top[slot];
        bottom_r[slot]    <= i_bottom[slot];
        stride_r[slot]    <= i_stride[slot];
        down_r[slot]      <= i_down[slot];
      end
    end else if (take_now) begin
      last_take_r[sel]  <= take;
      last_addr0_r[sel] <= take0_addr;
      last_addr1_r[sel] <= addr1;
      last_near_r[sel]  <= o_near;
      last_far_r[sel]   <= o_far;
      if (take == 2'd1) begin
        oldest_r[sel]     <= older_r[sel];
        older_r[sel]      <= newer_r[sel];
        newer_r[sel]      <= take0_row;
        newer_addr_r[sel] <= take0_addr;
      end else if (take == 2'd2) begin
        oldest_r[sel]     <= newer_r[sel];
        older_r[sel]      <= need0;
        newer_r[sel]      <= need1;
        newer_addr_r[sel] <= addr1;
      end
    end
  end

  // Rows one stride up and down
  if (LATE_NEIGHBOURS) begin : g_late
    always_ff @(posedge i_clk) begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        near_below_r[slot]  <= near_addr_r[slot] - ADDR_KEEP_W'(stride_r[slot]);
        near_above_r[slot]  <= near_addr_r[slot] + ADDR_KEEP_W'(stride_r[slot]);
        newer_below_r[slot] <= newer_addr_r[slot] - ADDR_KEEP_W'(stride_r[slot]);
        newer_above_r[slot] <= newer_addr_r[slot] + ADDR_KEEP_W'(stride_r[slot]);
        edge_below_r[slot]  <= edge_addr_r[slot] - ADDR_KEEP_W'(stride_r[slot]);
        edge_above_r[slot]  <= edge_addr_r[slot] + ADDR_KEEP_W'(stride_r[slot]);
      end
    end
  end else begin : g_early
    always_ff @(posedge i_clk) begin
      if (i_load) begin
        for (int unsigned slot = 0; slot < SLOTS; slot++) begin
          near_below_r[slot] <= i_addr[slot] - ADDR_KEEP_W'(i_stride[slot]);
          near_above_r[slot] <= i_addr[slot] + ADDR_KEEP_W'(i_stride[slot]);
          edge_below_r[slot] <= i_edge[slot] - ADDR_KEEP_W'(i_stride[slot]);
          edge_above_r[slot] <= i_edge[slot] + ADDR_KEEP_W'(i_stride[slot]);
        end
      end else if (take_now) begin
        if (take == 2'd1) begin
          newer_below_r[sel] <= take0_addr - ADDR_KEEP_W'(stride_r[sel]);
          newer_above_r[sel] <= take0_addr + ADDR_KEEP_W'(stride_r[sel]);
        end else if (take == 2'd2) begin
          newer_below_r[sel] <= addr1 - ADDR_KEEP_W'(stride_r[sel]);
          newer_above_r[sel] <= addr1 + ADDR_KEEP_W'(stride_r[sel]);
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Late neighbours are ready a cycle after a load or a take of their slot
  if (LATE_NEIGHBOURS) begin : g_late_check
    logic             load_seen_r;
    logic [SLOTS-1:0] taken_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        load_seen_r <= 1'b0;
        taken_r     <= '0;
      end else begin
        load_seen_r <= i_load;
        taken_r     <= '0;
        if (take_now && take != 2'd0) taken_r[sel] <= 1'b1;
      end
    end

    a_neighbours_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_valid && slot_ok && en_r[sel] && !i_fill |-> !load_seen_r && !taken_r[sel]);
  end

  a_rows_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_step && slot_ok && en_r[sel] |->
          near >= top_r[sel] && near <= bottom_r[sel] && far >= top_r[sel] &&
          far <= bottom_r[sel]);
  a_take_next_to_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_now && take != 2'd0 |->
          (take0_row == ref_row || take0_row == ref_row + 1'b1 ||
           take0_row + 1'b1 == ref_row));
  a_second_next_to_edge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_now && take == 2'd2 && held_r[sel] != '0 |->
          (need1 == edge_row || need1 == edge_row + 1'b1 || need1 + 1'b1 == edge_row));

  // Near and far are among the rows held after the take, the third only for a short rect
  a_rows_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_now |-> (o_near != 2'd2 || (hold_all && 3'(held_r[sel]) + 3'(take) > 3'd2)) &&
          (o_far != 2'd2 || (hold_all && 3'(held_r[sel]) + 3'(take) > 3'd2)) &&
          (o_near == 2'd2 || near == (o_near == 2'd0 ? newer_after : older_after)) &&
          (o_far == 2'd2 || far == (o_far == 2'd0 ? newer_after : older_after)));

  // The row's order against the rect's rows is taken from the registers of the last load
  a_row_apart_from_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_row |-> !i_load);

  // Every caller takes the outputs only on a step of a chroma row and asks then with a
  // source slot, so the fallback select of an unknown slot never reaches a result.
  a_slot_given :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_step |-> slot_ok);
`endif

endmodule
