// Row segment sequence of one tile, with the rows of up to three streams interleaved.
// We step through the segments of row 0 of every stream, then row 1, and so on.
// A row is one segment, or for REPEAT the wrapped pieces of the rect row. A row
// that the plan marks as looped (i_loop, a rect of at most LOOP_MAX_PX pixels
// wrapping inside the row) is read once as a whole rect row, which the unpack
// replays. The chroma rows of a wrapping 4:2:0 row of up
// to ROW_MAX_PX pixels cover the whole rect (o_whole), so that every piece can use
// them. A wider rect wraps at most once inside the row, and its two pieces are
// split (o_split): each takes the chroma of its own pairs. Rows of a rotation or
// serialized tile (i_tile) are split already above TILE_SPLIT_PX. They are at most
// about 40 pixels long, and up to 28 whole chroma rows of a wider rect (a rect of
// four rows wraps every four tile rows) would take the tile past its read bound.
// Each stream keeps the address of its current row's left rect edge, which holds
// on rows clamped to the rect and jumps back across the rect when rows wrap.
module itb_walk_rows
  import itb_pkg::*;
#(
    parameter int unsigned ADDR_KEEP_W = ADDR_W,
    parameter int unsigned SKIP_W      = COORD_W + 3,
    parameter int unsigned DELTA_W     = COORD_W + 1 + STRIDE_W
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                                    i_load,
    input logic       [PIPES-1:0]                  i_en,
    input logic       [PIPES-1:0][  TILEDIM_W-1:0] i_rows,
    input logic       [PIPES-1:0][  TILEDIM_W-1:0] i_hold,
    input logic       [PIPES-1:0][  TILEDIM_W-1:0] i_adv,
    input logic       [PIPES-1:0][ADDR_KEEP_W-1:0] i_addr,
    input logic       [PIPES-1:0][     SKIP_W-1:0] i_skip,
    input logic       [PIPES-1:0][   STRIDE_W-1:0] i_stride,
    input logic       [PIPES-1:0]                  i_down,
    input logic       [PIPES-1:0]                  i_wrap,
    input itb_coord_t [PIPES-1:0]                  i_to_wrap,
    input itb_coord_t [PIPES-1:0]                  i_wrap_rows,
    input logic       [PIPES-1:0][    DELTA_W-1:0] i_wrap_delta,
    input logic       [PIPES-1:0][    ROWPX_W-1:0] i_first_px,
    input logic       [PIPES-1:0][ ROWBYTES_W-1:0] i_first_bytes,
    input logic       [PIPES-1:0][    ROWPX_W-1:0] i_row_px,
    input itb_coord_t [PIPES-1:0]                  i_wrap_px,
    input logic       [PIPES-1:0][ ROWBYTES_W-1:0] i_full_bytes,
    input logic       [PIPES-1:0][ ROWBYTES_W-1:0] i_tail_bytes,
    input logic       [PIPES-1:0]                  i_loop,
    input itb_coord_t [PIPES-1:0]                  i_y,
    input logic                                    i_defer_mask,
    input logic                                    i_tile,

    input  logic                          i_step,
    output logic                          o_busy,
    output logic        [            1:0] o_slot,
    output logic        [ADDR_KEEP_W-1:0] o_addr,
    output logic        [    ROWPX_W-1:0] o_px,
    output logic        [ ROWBYTES_W-1:0] o_bytes,
    output logic                          o_lead,
    output logic                          o_left,
    output logic                          o_whole,
    output logic                          o_split,
    output itb_uploop_t                   o_loop,
    output logic                          o_more,
    output logic                          o_full,
    output itb_coord_t  [      PIPES-1:0] o_y,
    output logic                          o_first,
    output logic                          o_last
);

  localparam int unsigned LO_W = (ADDR_KEEP_W > 24) ? 24 : ADDR_KEEP_W;
  localparam int unsigned HI_W = (ADDR_KEEP_W > LO_W) ? ADDR_KEEP_W - LO_W : 1;
  localparam int unsigned MASK_SLOT = 2;
  localparam logic [TILEDIM_W-1:0] ONE_ROW = {{(TILEDIM_W - 1) {1'b0}}, 1'b1};

  logic       [PIPES-1:0][ TILEDIM_W-1:0] left_r;
  logic       [PIPES-1:0][ TILEDIM_W-1:0] hold_r;
  logic       [PIPES-1:0][ TILEDIM_W-1:0] adv_r;
  logic       [PIPES-1:0][      LO_W-1:0] lo_r;
  logic       [PIPES-1:0][      HI_W-1:0] hi_r;
  logic       [PIPES-1:0]                 first_r;
  logic       [PIPES-1:0]                 lead_r;
  logic       [PIPES-1:0]                 loop_r;
  logic       [PIPES-1:0]                 whole_r;
  logic       [PIPES-1:0]                 split_r;
  logic       [PIPES-1:0][   ROWPX_W-1:0] rest_r;
  itb_coord_t [PIPES-1:0]                 to_wrap_r;
  itb_coord_t [PIPES-1:0]                 y_r;
  logic                                   defer_r;
  logic       [      1:0]                 slot_r;

  // Per-tile constants of each slot
  logic       [PIPES-1:0][    SKIP_W-1:0] skip_r;
  logic       [PIPES-1:0][  STRIDE_W-1:0] stride_r;
  logic       [PIPES-1:0]                 down_r;
  logic       [PIPES-1:0]                 wrap_r;
  itb_coord_t [PIPES-1:0]                 wrap_rows_r;
  logic       [PIPES-1:0][   DELTA_W-1:0] delta_r;
  logic       [PIPES-1:0][   ROWPX_W-1:0] first_px_r;
  logic       [PIPES-1:0][ROWBYTES_W-1:0] first_bytes_r;
  logic       [PIPES-1:0][   ROWPX_W-1:0] row_px_r;
  itb_coord_t [PIPES-1:0]                 wrap_px_r;
  logic       [PIPES-1:0][ROWBYTES_W-1:0] full_bytes_r;
  logic       [PIPES-1:0][ROWBYTES_W-1:0] tail_bytes_r;

  // Mask rows can wait for the source rows of the tile
  function automatic logic [1:0] pick_slot(logic [1:0] after, logic [PIPES-1:0] left, logic defer);
    logic [PIPES-1:0] allowed;
    logic [      1:0] slot;
    logic             found;
    allowed = left;
    if (defer && (left[0] || left[1])) allowed[MASK_SLOT] = 1'b0;
    slot  = after;
    found = 1'b0;
    for (int unsigned step = 1; step <= PIPES; step++) begin
      logic [2:0] sum;
      logic [1:0] candidate;
      sum = {1'b0, after} + 3'(step);
      candidate = (sum >= 3'(PIPES)) ? 2'(sum - 3'(PIPES)) : 2'(sum);
      if (allowed[candidate] && !found) begin
        slot  = candidate;
        found = 1'b1;
      end
    end
    return slot;
  endfunction

  // Current segment: the row's lead segment, then whole rect rows, then the tail.
  // A looped row is one whole rect row.
  logic [ROWPX_W-1:0] seg_px;
  logic [ROWPX_W-1:0] seg_rest;
  logic               seg_more;
  logic               seg_full;

  always_comb begin
    seg_full = 32'(rest_r[slot_r]) > 32'(wrap_px_r[slot_r]);
    if (loop_r[slot_r]) begin
      seg_full = 1'b1;
      seg_px   = ROWPX_W'(wrap_px_r[slot_r]);
      seg_rest = '0;
      o_bytes  = full_bytes_r[slot_r];
    end else if (lead_r[slot_r]) begin
      seg_px   = first_px_r[slot_r];
      seg_rest = row_px_r[slot_r] - first_px_r[slot_r];
      o_bytes  = first_bytes_r[slot_r];
    end else begin
      seg_px   = seg_full ? ROWPX_W'(wrap_px_r[slot_r]) : rest_r[slot_r];
      seg_rest = rest_r[slot_r] - seg_px;
      o_bytes  = seg_full ? full_bytes_r[slot_r] : tail_bytes_r[slot_r];
    end
    seg_more = seg_rest != '0;
  end

  // Slots with segments left, before and after this step
  logic [PIPES-1:0] load_left;
  logic [PIPES-1:0] left_after;

  for (genvar slot = 0; slot < PIPES; slot++) begin : g_left
    assign load_left[slot] = i_en[slot] && i_rows[slot] != '0;
    assign left_after[slot] = (left_r[slot] != '0) &&
        !(i_step && slot_r == 2'(slot) && left_r[slot] == ONE_ROW && !seg_more);
  end

  // Segment address: the lead segment starts skip bytes right of the rect edge
  logic [ADDR_KEEP_W-1:0] row_addr;

  if (ADDR_KEEP_W > LO_W) begin : g_wide
    assign row_addr = {hi_r[slot_r], lo_r[slot_r]};
  end else begin : g_narrow
    assign row_addr = lo_r[slot_r];
  end

  assign o_busy = left_r != '0;
  assign o_slot = slot_r;
  assign o_addr = row_addr + ((lead_r[slot_r] && !loop_r[slot_r]) ?
      ADDR_KEEP_W'(skip_r[slot_r]) : '0);
  assign o_px = seg_px;
  assign o_lead = lead_r[slot_r];
  assign o_left = !lead_r[slot_r] || loop_r[slot_r];
  assign o_whole = whole_r[slot_r];
  assign o_split = split_r[slot_r];
  assign o_more = seg_more;
  assign o_full = (!lead_r[slot_r] || loop_r[slot_r]) && seg_full;
  assign o_loop = '{
          en: loop_r[slot_r],
          skip: LOOP_SKIP_W'(wrap_px_r[slot_r] - itb_coord_t'(first_px_r[slot_r])),
          px: loop_r[slot_r] ? row_px_r[slot_r] : '0
      };
  assign o_y = y_r;
  assign o_first = first_r[slot_r];
  assign o_last = left_r[slot_r] == ONE_ROW && !seg_more;

  // Next row address: a stride on, or back across the rect when the rows wrap
  logic                   wrap_now;
  logic [         LO_W:0] lo_next;
  logic [       HI_W-1:0] hi_next;
  logic [ADDR_KEEP_W-1:0] wrap_addr;

  assign wrap_now = wrap_r[slot_r] && to_wrap_r[slot_r] == '0;

  always_comb begin
    if (down_r[slot_r]) begin
      lo_next   = {1'b0, lo_r[slot_r]} - (LO_W + 1)'(stride_r[slot_r]);
      hi_next   = lo_next[LO_W] ? hi_r[slot_r] - 1'b1 : hi_r[slot_r];
      wrap_addr = row_addr + ADDR_KEEP_W'(delta_r[slot_r]);
    end else begin
      lo_next   = {1'b0, lo_r[slot_r]} + (LO_W + 1)'(stride_r[slot_r]);
      hi_next   = lo_next[LO_W] ? hi_r[slot_r] + 1'b1 : hi_r[slot_r];
      wrap_addr = row_addr - ADDR_KEEP_W'(delta_r[slot_r]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      left_r <= '0;
      slot_r <= '0;
    end else if (i_load) begin
      for (int unsigned slot = 0; slot < PIPES; slot++) begin
        left_r[slot] <= load_left[slot] ? i_rows[slot] : '0;
      end
      slot_r <= pick_slot(2'(MASK_SLOT), load_left, i_defer_mask);
    end else if (i_step) begin
      if (!seg_more) left_r[slot_r] <= left_r[slot_r] - 1'b1;
      slot_r <= pick_slot(slot_r, left_after, defer_r);
    end
  end

  // Rects whose wrapped rows are split
  logic [PIPES-1:0] split_wide;

  for (genvar slot = 0; slot < PIPES; slot++) begin : g_split_wide
    assign split_wide[slot] = 32'(i_wrap_px[slot]) > (i_tile ? TILE_SPLIT_PX : ROW_MAX_PX);
  end

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      for (int unsigned slot = 0; slot < PIPES; slot++) begin
        hold_r[slot] <= i_hold[slot];
        adv_r[slot] <= i_adv[slot];
        lo_r[slot] <= i_addr[slot][LO_W-1:0];
        hi_r[slot] <= (ADDR_KEEP_W > LO_W) ? HI_W'(i_addr[slot] >> LO_W) : '0;
        first_r[slot] <= 1'b1;
        lead_r[slot] <= 1'b1;
        loop_r[slot] <= i_loop[slot];
        whole_r[slot] <= i_wrap[slot] && !split_wide[slot] && i_row_px[slot] > i_first_px[slot];
        split_r[slot] <= i_wrap[slot] && split_wide[slot] && i_row_px[slot] > i_first_px[slot];
        rest_r[slot] <= '0;
        to_wrap_r[slot] <= i_to_wrap[slot];
        y_r[slot] <= i_y[slot];
        skip_r[slot] <= i_skip[slot];
        stride_r[slot] <= i_stride[slot];
        down_r[slot] <= i_down[slot];
        wrap_r[slot] <= i_wrap[slot];
        wrap_rows_r[slot] <= i_wrap_rows[slot];
        delta_r[slot] <= i_wrap_delta[slot];
        first_px_r[slot] <= i_first_px[slot];
        first_bytes_r[slot] <= i_first_bytes[slot];
        row_px_r[slot] <= i_row_px[slot];
        wrap_px_r[slot] <= i_wrap_px[slot];
        full_bytes_r[slot] <= i_full_bytes[slot];
        tail_bytes_r[slot] <= i_tail_bytes[slot];
      end
      defer_r <= i_defer_mask;
    end else if (i_step) begin
      first_r[slot_r] <= 1'b0;
      lead_r[slot_r]  <= !seg_more;
      rest_r[slot_r]  <= seg_rest;

      // Row done: next row address
      if (!seg_more) begin
        if (wrap_r[slot_r]) begin
          if (wrap_now) begin
            y_r[slot_r] <= down_r[slot_r] ? y_r[slot_r] + wrap_rows_r[slot_r] :
                y_r[slot_r] - wrap_rows_r[slot_r];
            to_wrap_r[slot_r] <= wrap_rows_r[slot_r];
            lo_r[slot_r] <= wrap_addr[LO_W-1:0];
            if (ADDR_KEEP_W > LO_W) hi_r[slot_r] <= HI_W'(wrap_addr >> LO_W);
          end else begin
            to_wrap_r[slot_r] <= to_wrap_r[slot_r] - 1'b1;
            y_r[slot_r]       <= down_r[slot_r] ? y_r[slot_r] - 1'b1 : y_r[slot_r] + 1'b1;
            lo_r[slot_r]      <= lo_next[LO_W-1:0];
            hi_r[slot_r]      <= hi_next;
          end
        end else if (hold_r[slot_r] != '0) begin
          hold_r[slot_r] <= hold_r[slot_r] - 1'b1;
        end else if (adv_r[slot_r] != '0) begin
          adv_r[slot_r] <= adv_r[slot_r] - 1'b1;
          y_r[slot_r]   <= down_r[slot_r] ? y_r[slot_r] - 1'b1 : y_r[slot_r] + 1'b1;
          lo_r[slot_r]  <= lo_next[LO_W-1:0];
          hi_r[slot_r]  <= hi_next;
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_step_when_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_step |-> o_busy && !i_load);
  a_load_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> !o_busy);
  a_slot_has_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_busy |-> left_r[slot_r] != '0);
  a_loop_wraps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_busy && loop_r[slot_r] |-> wrap_r[slot_r] && 32'(wrap_px_r[slot_r]) <= LOOP_MAX_PX &&
          row_px_r[slot_r] > first_px_r[slot_r]);
  a_loop_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_busy && loop_r[slot_r] |-> whole_r[slot_r]);
  a_loop_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_busy && loop_r[slot_r] |-> lead_r[slot_r] && !seg_more);
  a_split_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_busy && split_r[slot_r] && !lead_r[slot_r] |-> !seg_full && !seg_more);
  a_rest_fits_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_busy && o_lead |-> first_px_r[slot_r] <= row_px_r[slot_r]);
`endif

endmodule
