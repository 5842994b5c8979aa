// Destination packer. Pixels are converted to the destination format and marked for writing
// when they fall inside the window and the clips, then placed into 32-byte beats at their byte
// addresses, one row at a time. A one-beat look-ahead cuts bursts at row ends, at 128-byte
// lines and around beats with no strobe, which are dropped. Nothing is kept from one tile to
// the next, and an end-of-job marker leaves as a single beat.
module itb_pack
  import itb_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_cmd_valid,
    output logic         o_cmd_ready,
    input  itb_packcmd_t i_cmd,
    input  logic         i_px_valid,
    output logic         o_px_ready,
    input  itb_px4_t     i_px,
    output logic         o_beat_valid,
    input  logic         i_beat_ready,
    output itb_wbeat_t   o_beat
);

  localparam int unsigned LANES = 4;
  localparam int unsigned PX_BYTES = PX_W / 8;
  localparam int unsigned LANE_BYTES = LANES * PX_BYTES;
  localparam int unsigned POS_W = $clog2(BEAT_BYTES);
  localparam int unsigned END_W = POS_W + 1;
  localparam int unsigned ACC_BYTES = 2 * BEAT_BYTES;
  localparam int unsigned LINE_BEAT_W = $clog2(BURST_BEATS);
  localparam int unsigned BEAT_QUEUE_DEPTH = 2;
  localparam int unsigned CLIPS = 4;

  // Per-tile fields that travel with every beat
  typedef struct packed {
    itb_tag_t   tag;
    itb_sid_t   sid;
    itb_prot_t  prot;
    itb_index_t index;
  } meta_t;

  // Converted beat of four pixels
  typedef struct packed {
    logic                        eoj;
    logic                        fence;
    meta_t                       meta;
    itb_addr_t                   addr;
    logic                        row_start;
    logic                        tile_start;
    logic                        eol;
    logic [LANES-1:0][PX_W-1:0]  data;
    logic [LANES-1:0]            keep;
    logic [$clog2(LANE_BYTES):0] bytes;
  } conv_t;

  // Assembled 32-byte beat
  typedef struct packed {
    logic                  eoj;
    logic                  fence;
    logic                  row_last;
    meta_t                 meta;
    itb_addr_t             addr;
    logic [BEAT_W-1:0]     data;
    logic [BEAT_BYTES-1:0] strb;
  } asm_t;

  function automatic logic in_rect(itb_rect_t rect, itb_coord_t x, itb_coord_t y);
    return (x >= rect.x0) && (x < rect.x1) && (y >= rect.y0) && (y < rect.y1);
  endfunction

  // ARGB to the destination word; other formats and the color conversion go here
  function automatic logic [PX_W-1:0] convert(itb_argb_t px, logic [7:0] swizzle);
    logic [PX_W-1:0] word;
    for (int unsigned byte_index = 0; byte_index < PX_BYTES; byte_index++) begin
      if (swizzle[7:6] == 2'(byte_index)) word[byte_index*8+:8] = px[31:24];
      else if (swizzle[5:4] == 2'(byte_index)) word[byte_index*8+:8] = px[23:16];
      else if (swizzle[3:2] == 2'(byte_index)) word[byte_index*8+:8] = px[15:8];
      else if (swizzle[1:0] == 2'(byte_index)) word[byte_index*8+:8] = px[7:0];
      else word[byte_index*8+:8] = '0;
    end
    return word;
  endfunction

  // Queue depths are not needed
  // verilator lint_off UNUSEDSIGNAL
  logic         [          1:0] cmd_count;
  logic         [          1:0] queue_count;
  // verilator lint_on UNUSEDSIGNAL

  // Command queue and the tile in progress
  logic                         cmd_valid;
  logic                         cmd_take;
  itb_packcmd_t                 cmd;
  // verilator lint_off UNUSEDSIGNAL
  // Only ARGB8888 is packed for now, so format, dither and CSC are not read yet.
  itb_packcmd_t                 tile_r;
  // verilator lint_on UNUSEDSIGNAL
  logic                         active_r;
  logic                         first_beat_r;
  logic         [TILEDIM_W-1:0] col_r;
  logic         [TILEDIM_W-1:0] row_r;
  itb_coord_t                   x_r;
  itb_coord_t                   y_r;
  itb_addr_t                    row_addr_r;

  itb_fifo #(
      .T    (itb_packcmd_t),
      .DEPTH(2)
  ) u_cmd_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_cmd_valid),
      .o_ready(o_cmd_ready),
      .i_data (i_cmd),
      .o_valid(cmd_valid),
      .i_ready(cmd_take),
      .o_data (cmd),
      .o_count(cmd_count)
  );

  // Convert stage
  logic                  conv_valid_r;
  conv_t                 conv_r;
  logic                  conv_free;
  logic                  asm_take;
  logic                  px_fire;
  logic                  marker_fire;
  logic                  cmd_marker;
  logic  [TILEDIM_W-1:0] left;
  logic                  row_end;
  logic                  tile_end;
  logic  [    LANES-1:0] keep;
  meta_t                 cmd_meta;
  meta_t                 tile_meta;

  assign conv_free = !conv_valid_r || asm_take;
  assign left = tile_r.w - col_r;
  assign row_end = left <= TILEDIM_W'(LANES);
  assign tile_end = row_end && (row_r == tile_r.h - 1'b1);
  assign o_px_ready = active_r && conv_free;
  assign px_fire = i_px_valid && o_px_ready;
  assign cmd_marker = cmd.eoj || cmd.fence;
  assign marker_fire = !active_r && cmd_valid && cmd_marker && conv_free;
  assign cmd_take = cmd_valid && (cmd_marker ? marker_fire : (!active_r || (px_fire && tile_end)));

  assign cmd_meta = '{tag: cmd.tag, sid: cmd.sid, prot: cmd.prot, index: cmd.index};
  assign tile_meta = '{
          tag: tile_r.tag,
          sid: tile_r.sid,
          prot: tile_r.prot,
          index: tile_r.index
      };

  always_comb begin
    logic clipped_in;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      itb_coord_t x;
      x = x_r + COORD_W'(lane);
      clipped_in = 1'b0;
      for (int unsigned clip = 0; clip < CLIPS; clip++) begin
        if (tile_r.clip_en[clip] && in_rect(tile_r.clip[clip], x, y_r)) clipped_in = 1'b1;
      end
      keep[lane] = (TILEDIM_W'(lane) < left) && in_rect(tile_r.win, x, y_r) &&
          (tile_r.clip_en == '0 || clipped_in);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r     <= 1'b0;
      first_beat_r <= 1'b0;
      col_r        <= '0;
      row_r        <= '0;
      x_r          <= '0;
      y_r          <= '0;
      row_addr_r   <= '0;
    end else begin
      if (px_fire) begin
        first_beat_r <= 1'b0;
        if (row_end) begin
          col_r <= '0;
          row_r <= row_r + 1'b1;
          x_r <= tile_r.x0;
          y_r <= tile_r.yrev ? y_r - 1'b1 : y_r + 1'b1;
          row_addr_r <= tile_r.yrev ? row_addr_r - ADDR_W'(tile_r.stride) :
              row_addr_r + ADDR_W'(tile_r.stride);
        end else begin
          col_r <= col_r + TILEDIM_W'(LANES);
          x_r   <= x_r + COORD_W'(LANES);
        end
      end

      if (cmd_take && !cmd_marker) begin
        active_r     <= 1'b1;
        first_beat_r <= 1'b1;
        col_r        <= '0;
        row_r        <= '0;
        x_r          <= cmd.x0;
        y_r          <= cmd.y0;
        row_addr_r   <= cmd.addr;
      end else if (px_fire && tile_end) begin
        active_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (cmd_take && !cmd_marker) tile_r <= cmd;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      conv_valid_r <= 1'b0;
    end else if (conv_free) begin
      conv_valid_r <= px_fire || marker_fire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (marker_fire) begin
      conv_r       <= '0;
      conv_r.eoj   <= cmd.eoj;
      conv_r.fence <= !cmd.eoj;
      conv_r.meta  <= cmd_meta;
      conv_r.addr  <= cmd.addr;
    end else if (px_fire) begin
      conv_r.eoj <= 1'b0;
      conv_r.fence <= 1'b0;
      conv_r.meta <= tile_meta;
      conv_r.addr <= row_addr_r;
      conv_r.row_start <= col_r == '0;
      conv_r.tile_start <= first_beat_r;
      conv_r.eol <= row_end;
      conv_r.keep <= keep;
      conv_r.bytes <= row_end ? ($clog2(
          LANE_BYTES
      ) + 1)'(left * PX_BYTES) : ($clog2(
          LANE_BYTES
      ) + 1)'(LANE_BYTES);
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        conv_r.data[lane] <= convert(i_px.px[lane], tile_r.swizzle);
      end
    end
  end

  // Assemble stage: place the bytes at their offset inside a two-beat window
  logic                       queue_ready;
  logic                       queue_push;
  asm_t                       queue_in;
  logic                       pend_r;
  asm_t                       pend_beat_r;
  logic      [  2*BEAT_W-1:0] acc_data_r;
  logic      [ ACC_BYTES-1:0] acc_strb_r;
  itb_addr_t                  acc_addr_r;
  logic      [     POS_W-1:0] pos_r;
  logic      [  2*BEAT_W-1:0] placed_data;
  logic      [ ACC_BYTES-1:0] placed_strb;
  logic      [  2*BEAT_W-1:0] merged_data;
  logic      [ ACC_BYTES-1:0] merged_strb;
  logic      [     POS_W-1:0] start_pos;
  itb_addr_t                  start_addr;
  logic      [       END_W:0] end_pos;
  logic      [LANE_BYTES-1:0] lane_strb;
  logic                       conv_marker;

  assign conv_marker = conv_r.eoj || conv_r.fence;
  assign asm_take   = conv_valid_r && queue_ready && !pend_r;
  assign start_pos  = conv_r.row_start ? conv_r.addr[POS_W-1:0] : pos_r;
  assign start_addr = conv_r.row_start ? {conv_r.addr[ADDR_W-1:POS_W], POS_W'(0)} : acc_addr_r;
  assign end_pos    = (END_W + 1)'(start_pos) + (END_W + 1)'(conv_r.bytes);

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      lane_strb[lane*PX_BYTES+:PX_BYTES] = {PX_BYTES{conv_r.keep[lane]}};
    end
    placed_data = (2 * BEAT_W)'(conv_r.data) << {start_pos, 3'b000};
    placed_strb = ACC_BYTES'(lane_strb) << start_pos;
    merged_data = placed_data | (conv_r.row_start ? '0 : acc_data_r);
    merged_strb = placed_strb | (conv_r.row_start ? '0 : acc_strb_r);
  end

  always_comb begin
    queue_push = 1'b0;
    queue_in   = '0;
    if (pend_r) begin
      queue_push = 1'b1;
      queue_in   = pend_beat_r;
    end else if (conv_valid_r && conv_marker) begin
      queue_push     = 1'b1;
      queue_in.eoj   = conv_r.eoj;
      queue_in.fence = conv_r.fence;
      queue_in.meta  = conv_r.meta;
      queue_in.addr  = conv_r.addr;
    end else if (conv_valid_r && (conv_r.eol || end_pos >= (END_W + 1)'(BEAT_BYTES))) begin
      queue_push        = 1'b1;
      queue_in.row_last = conv_r.eol && end_pos <= (END_W + 1)'(BEAT_BYTES);
      queue_in.meta     = conv_r.meta;
      queue_in.addr     = start_addr;
      queue_in.data     = merged_data[BEAT_W-1:0];
      queue_in.strb     = merged_strb[BEAT_BYTES-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r     <= 1'b0;
      acc_strb_r <= '0;
      pos_r      <= '0;
    end else if (pend_r) begin
      if (queue_ready) pend_r <= 1'b0;
    end else if (asm_take && !conv_marker) begin
      if (conv_r.eol) begin
        pend_r     <= end_pos > (END_W + 1)'(BEAT_BYTES);
        acc_strb_r <= '0;
        pos_r      <= '0;
      end else if (end_pos >= (END_W + 1)'(BEAT_BYTES)) begin
        acc_strb_r <= merged_strb >> BEAT_BYTES;
        pos_r      <= POS_W'(end_pos - (END_W + 1)'(BEAT_BYTES));
      end else begin
        acc_strb_r <= merged_strb;
        pos_r      <= POS_W'(end_pos);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (asm_take && !conv_marker) begin
      if (end_pos >= (END_W + 1)'(BEAT_BYTES)) begin
        acc_data_r <= merged_data >> BEAT_W;
        acc_addr_r <= start_addr + ADDR_W'(BEAT_BYTES);
      end else begin
        acc_data_r <= merged_data;
        acc_addr_r <= start_addr;
      end
      pend_beat_r.eoj      <= 1'b0;
      pend_beat_r.fence    <= 1'b0;
      pend_beat_r.row_last <= 1'b1;
      pend_beat_r.meta     <= conv_r.meta;
      pend_beat_r.addr     <= start_addr + ADDR_W'(BEAT_BYTES);
      pend_beat_r.data     <= merged_data[2*BEAT_W-1:BEAT_W];
      pend_beat_r.strb     <= merged_strb[ACC_BYTES-1:BEAT_BYTES];
    end
  end

  logic queue_valid;
  logic queue_pop;
  asm_t queue_head;

  itb_fifo #(
      .T    (asm_t),
      .DEPTH(BEAT_QUEUE_DEPTH)
  ) u_beat_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(queue_push && queue_ready),
      .o_ready(queue_ready),
      .i_data (queue_in),
      .o_valid(queue_valid),
      .i_ready(queue_pop),
      .o_data (queue_head),
      .o_count(queue_count)
  );

  // Burst stage: a beat is held until the next one shows whether its burst ends
  logic       hold_valid_r;
  asm_t       hold_r;
  logic       out_valid_r;
  itb_wbeat_t out_r;
  logic       out_free;
  logic       head_empty;
  logic       hold_alone;
  logic       release_hold;
  logic       hold_last;

  assign out_free = !out_valid_r || i_beat_ready;
  assign head_empty = !queue_head.eoj && !queue_head.fence && queue_head.strb == '0;
  assign hold_alone = hold_r.eoj || hold_r.fence || hold_r.row_last;
  assign release_hold = hold_valid_r && out_free && (hold_alone || queue_valid);
  assign queue_pop = queue_valid && (!hold_valid_r || release_hold);
  // A 128-byte line holds four beats, so the line end also bounds the burst length
  assign hold_last = hold_alone || (hold_r.addr[POS_W+:LINE_BEAT_W] == '1) || head_empty;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= 1'b0;
      out_valid_r  <= 1'b0;
    end else begin
      if (queue_pop) hold_valid_r <= !head_empty;
      else if (release_hold) hold_valid_r <= 1'b0;

      if (out_free) out_valid_r <= release_hold;
    end
  end

  always_ff @(posedge i_clk) begin
    if (queue_pop) hold_r <= queue_head;
    if (release_hold) begin
      out_r.tag   <= hold_r.meta.tag;
      out_r.eoj   <= hold_r.eoj;
      out_r.fence <= hold_r.fence;
      out_r.last  <= hold_last;
      out_r.addr  <= hold_r.addr;
      out_r.data  <= hold_r.data;
      out_r.strb  <= hold_r.strb;
      out_r.sid   <= hold_r.meta.sid;
      out_r.prot  <= hold_r.meta.prot;
      out_r.index <= hold_r.meta.index;
    end
  end

  assign o_beat_valid = out_valid_r;
  assign o_beat = out_r;

`ifndef SYNTHESIS
  logic out_marker;

  assign out_marker = o_beat.eoj || o_beat.fence;

  // Row in assembly
  logic row_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) row_open_r <= 1'b0;
    else if (asm_take && !conv_marker) row_open_r <= !conv_r.eol;
  end

  // Output burst tracking
  logic            burst_open_r;
  itb_addr_t       burst_next_r;
  logic      [2:0] burst_beats_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      burst_open_r  <= 1'b0;
      burst_beats_r <= '0;
    end else if (o_beat_valid && i_beat_ready && !out_marker) begin
      burst_open_r  <= !o_beat.last;
      burst_next_r  <= o_beat.addr + ADDR_W'(BEAT_BYTES);
      burst_beats_r <= o_beat.last ? '0 : burst_beats_r + 1'b1;
    end
  end

  function automatic logic allowed(itb_rect_t win, logic [CLIPS-1:0] clip_en,
                                   itb_rect_t [CLIPS-1:0] clip, itb_coord_t x, itb_coord_t y);
    logic any_clip;
    any_clip = 1'b0;
    for (int unsigned k = 0; k < CLIPS; k++) begin
      any_clip |= clip_en[k] && x >= clip[k].x0 && x < clip[k].x1 && y >= clip[k].y0 &&
          y < clip[k].y1;
    end
    return x >= win.x0 && x < win.x1 && y >= win.y0 && y < win.y1 && (clip_en == '0 || any_clip);
  endfunction

  for (genvar lane = 0; lane < LANES; lane++) begin : g_keep_check
    a_keep_inside :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) px_fire && keep[lane] |-> allowed(
        tile_r.win, tile_r.clip_en, tile_r.clip, x_r + COORD_W'(lane), y_r
    ));
  end

  a_burst_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beat_valid && !out_marker && burst_open_r |-> o_beat.addr == burst_next_r);
  a_burst_in_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beat_valid && !out_marker && burst_open_r |-> o_beat.addr[POS_W+:LINE_BEAT_W] != '0);
  a_burst_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beat_valid && !out_marker && burst_beats_r == 3'(BURST_BEATS - 1) |-> o_beat.last);
  a_eoj_after_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beat_valid && out_marker |-> !burst_open_r);
  a_marker_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beat_valid && out_marker |-> o_beat.strb == '0 && o_beat.last && !(o_beat.eoj && o_beat.fence));
  // Markers in flight: each command marker leaves as exactly one beat
  logic [2:0] markers_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) markers_r <= '0;
    else markers_r <= markers_r + 3'(marker_fire) - 3'(o_beat_valid && i_beat_ready && out_marker);
  end

  a_marker_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beat_valid && out_marker |-> markers_r != '0 || marker_fire);
  a_marker_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) markers_r <= 3'd4);
  a_marker_between_tiles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) marker_fire |-> !active_r && !px_fire);
  a_beat_has_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beat_valid && !out_marker |-> o_beat.strb != '0);
  a_beat_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beat_valid && !out_marker |-> o_beat.addr[POS_W-1:0] == '0);
  a_tile_starts_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      asm_take && conv_r.tile_start |-> !row_open_r && acc_strb_r == '0 && !pend_r);
  a_row_starts_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      asm_take && !conv_marker |-> conv_r.row_start == !row_open_r);
  a_beat_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      px_fire |-> i_px.n == (row_end ? 3'(left) : 3'(LANES)) && i_px.eol == row_end &&
      i_px.eot == tile_end);
  a_tile_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_take && !cmd_marker |-> cmd.w != '0 && cmd.h != '0 && cmd.fmt == FMT_ARGB8888);
  a_cmd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid && !o_cmd_ready |=> i_cmd_valid && $stable(
      i_cmd
  ));
  a_in_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_px_valid && !o_px_ready |=> i_px_valid && $stable(
      i_px
  ));
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beat_valid && !i_beat_ready |=> o_beat_valid && $stable(
      o_beat
  ));
`endif

endmodule
