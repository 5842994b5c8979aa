// Destination packer. Tile pixels are converted to the destination format (color conversion,
// chroma downsampling, dither), marked for writing when they fall inside the window and the
// clips, and placed into 32-byte beats of one or two planes at their byte addresses. For
// subsampled destinations a tile may start with one extra column on its left, which only feeds
// the chroma filter, so nothing is kept from one tile to the next. Markers leave as single beats.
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
    output logic         o_treq_valid,
    input  logic         i_treq_ready,
    output itb_treq_t    o_treq,
    input  logic         i_tbeat_valid,
    input  itb_tbeat_t   i_tbeat,
    input  logic         i_tinval_valid,
    input  itb_queue_t   i_tinval_queue,
    output logic         o_beat_valid,
    input  logic         i_beat_ready,
    output itb_wbeat_t   o_beat
);

  localparam int unsigned LANES = PACK_LANES;
  localparam int unsigned CLIPS = 4;
  localparam int unsigned CONV_DEPTH = 32;
  localparam int unsigned CREDIT_W = $clog2(CONV_DEPTH + 1);
  localparam int unsigned HOLD = LANES - 1;

  function automatic logic in_rect(itb_rect_t rect, itb_coord_t x, itb_coord_t y);
    return (x >= rect.x0) && (x < rect.x1) && (y >= rect.y0) && (y < rect.y1);
  endfunction

  function automatic logic subsampled(itb_fmt_e fmt);
    return fmt == FMT_YUV422 || fmt == FMT_YUV420_2P;
  endfunction

  // Command queue; its depth is not needed
  // verilator lint_off UNUSEDSIGNAL
  logic         [1:0] cmd_count;
  // verilator lint_on UNUSEDSIGNAL
  logic               cmd_valid;
  logic               cmd_take;
  itb_packcmd_t       cmd;
  logic               cmd_marker;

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

  assign cmd_marker = cmd.eoj || cmd.fence;

  // Conversion matrix and custom banks
  logic           table_ready;
  itb_csc_mat_t   head_mat;
  itb_pack_bias_t head_bias;

  itb_pack_matrix u_matrix (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (cmd_valid),
      .i_take        (cmd_take),
      .i_marker      (cmd_marker),
      .i_queue       (cmd.tag.queue),
      .i_fmt         (cmd.fmt),
      .i_csc         (cmd.csc),
      .i_load        (cmd.load_no),
      .o_table_ready (table_ready),
      .o_mat         (head_mat),
      .o_bias        (head_bias),
      .o_treq_valid  (o_treq_valid),
      .i_treq_ready  (i_treq_ready),
      .o_treq        (o_treq),
      .i_tbeat_valid (i_tbeat_valid),
      .i_tbeat       (i_tbeat),
      .i_tinval_valid(i_tinval_valid),
      .i_tinval_queue(i_tinval_queue)
  );

  // Tile in progress and its row walk. The tile keeps the whole command, of which the
  // addresses, position and table fields are used at tile start only.
  // verilator lint_off UNUSEDSIGNAL
  itb_packcmd_t                           tile_r;
  // verilator lint_on UNUSEDSIGNAL
  itb_csc_mat_t                           mat_r;
  itb_pack_bias_t                         bias_r;
  logic                                   active_r;
  logic                                   lead_r;
  logic           [        TILEDIM_W-1:0] in_col_r;
  logic           [        TILEDIM_W-1:0] in_row_r;
  logic           [        TILEDIM_W-1:0] row_r;
  itb_coord_t                             x_r;
  itb_coord_t                             y_r;
  itb_coord_t                             x_start_r;
  itb_addr_t                              row_addr_r;
  itb_addr_t                              row_addr1_r;
  logic           [PACK_BEAT_INDEX_W-1:0] beat_r;
  logic                                   row_fresh_r;
  logic                                   tile_fresh_r;
  itb_argb_t      [             HOLD-1:0] hold_px_r;
  logic           [                  1:0] hold_n_r;
  logic                                   flush_r;
  logic                                   flush_tile_end_r;

  // Issue against credits for the conversion FIFO
  logic           [         CREDIT_W-1:0] credit_r;
  logic                                   credit_ok;
  logic                                   px_fire;
  logic                                   flush_fire;
  logic                                   marker_fire;
  logic                                   issue;
  logic                                   conv_pop;
  logic                                   lead_drop;

  logic           [        TILEDIM_W-1:0] in_left;
  logic                                   in_row_end;
  logic                                   in_tile_end;
  logic                                   first_in_beat;
  logic                                   needs_flush;
  logic                                   row_done;
  logic                                   tile_done;

  assign credit_ok = credit_r < CREDIT_W'(CONV_DEPTH);
  assign in_left = tile_r.w - in_col_r;
  assign in_row_end = in_left <= TILEDIM_W'(LANES);
  assign in_tile_end = in_row_end && (in_row_r == tile_r.h - 1'b1);
  assign first_in_beat = in_col_r == '0;
  assign o_px_ready = active_r && !flush_r && credit_ok;
  assign px_fire = i_px_valid && o_px_ready;
  assign flush_fire = flush_r && credit_ok;
  assign marker_fire = !active_r && cmd_valid && cmd_marker && credit_ok;
  assign issue = px_fire || flush_fire || marker_fire;

  // A lead row shifts every pixel one lane down and may end with one extra beat
  assign needs_flush = lead_r && in_row_end && (i_px.n > 3'd1);
  assign row_done = flush_fire || (px_fire && in_row_end && !needs_flush);
  assign tile_done = flush_fire ? flush_tile_end_r : (px_fire && in_tile_end && !needs_flush);
  assign cmd_take = cmd_valid && (cmd_marker ? marker_fire :
      (table_ready && (!active_r || tile_done)));

  // Beat into the conversion
  itb_pack_ctl_t             issue_ctl;
  itb_argb_t     [LANES-1:0] issue_px;
  logic                      issue_lead;

  always_comb begin
    issue_lead = px_fire && lead_r && first_in_beat;
    issue_px   = i_px.px;
    if (flush_fire) begin
      issue_px = '0;
      for (int unsigned lane = 0; lane < HOLD; lane++) issue_px[lane] = hold_px_r[lane];
    end else if (lead_r && !first_in_beat) begin
      for (int unsigned lane = 0; lane < HOLD; lane++) issue_px[lane] = hold_px_r[lane];
      issue_px[LANES-1] = i_px.px[0];
    end

    issue_ctl = '0;
    issue_ctl.meta = '{
        tag: tile_r.tag,
        sid: tile_r.sid,
        prot: tile_r.prot,
        index: tile_r.index
    };
    issue_ctl.fmt = tile_r.fmt;
    issue_ctl.swizzle = tile_r.swizzle;
    issue_ctl.dither = tile_r.dither;
    issue_ctl.lead = issue_lead;
    issue_ctl.tile_start = tile_fresh_r;
    issue_ctl.row_start = row_fresh_r && !issue_lead;
    issue_ctl.eol = !issue_lead && row_done;
    issue_ctl.x_lo = x_r[1:0];
    issue_ctl.y_lo = y_r[1:0];
    issue_ctl.pair_first = tile_r.fmt == FMT_YUV420_2P && !row_r[0];
    issue_ctl.pair_second = tile_r.fmt == FMT_YUV420_2P && row_r[0];
    issue_ctl.beat = beat_r;
    issue_ctl.addr = row_addr_r;
    issue_ctl.addr1 = row_addr1_r;
    if (issue_lead) issue_ctl.n = 3'd1;
    else if (flush_fire) issue_ctl.n = 3'(hold_n_r);
    else if (lead_r) issue_ctl.n = 3'(LANES);
    else issue_ctl.n = i_px.n;

    for (int unsigned lane = 0; lane < LANES; lane++) begin
      itb_coord_t x;
      logic clipped_in;
      x = x_r + COORD_W'(lane);
      clipped_in = 1'b0;
      for (int unsigned clip = 0; clip < CLIPS; clip++) begin
        if (tile_r.clip_en[clip] && in_rect(tile_r.clip[clip], x, y_r)) clipped_in = 1'b1;
      end
      issue_ctl.keep[lane] = !issue_lead && (3'(lane) < issue_ctl.n) &&
          in_rect(tile_r.win, x, y_r) && (tile_r.clip_en == '0 || clipped_in);
    end

    if (marker_fire) begin
      issue_ctl       = '0;
      issue_ctl.eoj   = cmd.eoj;
      issue_ctl.fence = !cmd.eoj;
      issue_ctl.meta  = '{tag: cmd.tag, sid: cmd.sid, prot: cmd.prot, index: cmd.index};
      issue_ctl.addr  = cmd.addr;
    end
  end

  // Row walk
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r         <= 1'b0;
      flush_r          <= 1'b0;
      flush_tile_end_r <= 1'b0;
      hold_n_r         <= '0;
      in_col_r         <= '0;
      in_row_r         <= '0;
      row_r            <= '0;
      beat_r           <= '0;
      row_fresh_r      <= 1'b0;
      tile_fresh_r     <= 1'b0;
    end else begin
      if (px_fire) begin
        in_col_r <= in_row_end ? '0 : in_col_r + TILEDIM_W'(LANES);
        if (in_row_end) in_row_r <= in_row_r + 1'b1;
        hold_n_r <= 2'(i_px.n - 1'b1);
        if (needs_flush) begin
          flush_r          <= 1'b1;
          flush_tile_end_r <= in_tile_end;
        end
      end
      if (flush_fire) flush_r <= 1'b0;

      if (px_fire || flush_fire) begin
        tile_fresh_r <= 1'b0;
        if (!issue_lead) row_fresh_r <= 1'b0;
        beat_r <= issue_lead ? '0 : beat_r + 1'b1;
        if (row_done) begin
          row_r       <= row_r + 1'b1;
          beat_r      <= '0;
          row_fresh_r <= 1'b1;
        end
      end

      if (tile_done) active_r <= 1'b0;
      if (cmd_take && !cmd_marker) begin
        active_r     <= 1'b1;
        in_col_r     <= '0;
        in_row_r     <= '0;
        row_r        <= '0;
        beat_r       <= '0;
        row_fresh_r  <= 1'b1;
        tile_fresh_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (px_fire) begin
      for (int unsigned lane = 0; lane < HOLD; lane++) hold_px_r[lane] <= i_px.px[lane+1];
    end

    if ((px_fire || flush_fire) && !issue_lead) begin
      if (row_done) begin
        x_r <= x_start_r;
        y_r <= tile_r.yrev ? y_r - 1'b1 : y_r + 1'b1;
        row_addr_r <= tile_r.yrev ? row_addr_r - ADDR_W'(tile_r.stride) :
            row_addr_r + ADDR_W'(tile_r.stride);
        if (row_r[0]) begin
          row_addr1_r <= tile_r.yrev ? row_addr1_r - ADDR_W'(tile_r.stride1) :
              row_addr1_r + ADDR_W'(tile_r.stride1);
        end
      end else begin
        x_r <= x_r + COORD_W'(LANES);
      end
    end

    if (cmd_take && !cmd_marker) begin
      logic lead;
      lead = subsampled(cmd.fmt) && cmd.x0[0];
      tile_r      <= cmd;
      lead_r      <= lead;
      x_r         <= cmd.x0 + COORD_W'(lead);
      x_start_r   <= cmd.x0 + COORD_W'(lead);
      y_r         <= cmd.y0;
      row_addr_r  <= cmd.addr;
      row_addr1_r <= cmd.addr1;
      mat_r       <= head_mat;
      bias_r      <= head_bias;
    end
  end

  // Conversion
  logic                                 csc_valid;
  itb_pack_ctl_t                        csc_ctl;
  logic           [LANES-1:0][PX_W-1:0] csc_px;
  logic                                 fmt_valid;
  logic                                 fmt_lead;
  itb_pack_conv_t                       fmt_entry;

  itb_pack_csc u_csc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(issue),
      .i_ctl  (issue_ctl),
      .i_mat  (mat_r),
      .i_bias (bias_r),
      .i_px   (issue_px),
      .o_valid(csc_valid),
      .o_ctl  (csc_ctl),
      .o_px   (csc_px)
  );

  itb_pack_fmt u_fmt (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(csc_valid),
      .i_ctl  (csc_ctl),
      .i_px   (csc_px),
      .o_valid(fmt_valid),
      .o_lead (fmt_lead),
      .o_entry(fmt_entry)
  );

  // Conversion FIFO sized to the credits; lead beats return theirs at once
  logic                           conv_ready;
  logic                           conv_valid;
  itb_pack_conv_t                 conv_head;
  logic            [CREDIT_W-1:0] conv_count;
  logic                           plane0_ready;
  logic                           plane1_ready;
  itb_pack_bytes_t                plane0;
  itb_pack_bytes_t                plane1;

  assign lead_drop = fmt_valid && fmt_lead;

  itb_pack_conv #(
      .DEPTH(CONV_DEPTH)
  ) u_conv_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(fmt_valid && !fmt_lead),
      .o_ready(conv_ready),
      .i_entry(fmt_entry),
      .o_valid(conv_valid),
      .i_ready(conv_pop),
      .o_entry(conv_head),
      .o_count(conv_count)
  );

  assign conv_pop = conv_valid && plane0_ready && (!conv_head.chroma_valid || plane1_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) credit_r <= '0;
    else credit_r <= credit_r + CREDIT_W'(issue) - CREDIT_W'(conv_pop) - CREDIT_W'(lead_drop);
  end

  // Plane views of the head entry
  always_comb begin
    plane0 = '{
        eoj: conv_head.eoj,
        fence: conv_head.fence,
        meta: conv_head.meta,
        addr: conv_head.addr,
        row_start: conv_head.row_start,
        tile_start: conv_head.tile_start,
        eol: conv_head.eol,
        data: conv_head.data,
        strb: conv_head.strb,
        bytes: conv_head.bytes
    };
    plane1 = plane0;
    plane1.addr = conv_head.addr1;
    plane1.data = (PACK_BYTES * 8)'(conv_head.chroma);
    plane1.strb = PACK_BYTES'(conv_head.chroma_strb);
  end

  // Beat assembly per plane, then bursts
  logic           asm0_valid;
  logic           asm0_ready;
  itb_pack_beat_t asm0_beat;
  // Plane 0 never waits for its own drain
  // verilator lint_off UNUSEDSIGNAL
  logic           asm0_idle;
  // verilator lint_on UNUSEDSIGNAL
  logic           asm1_valid;
  logic           asm1_ready;
  itb_pack_beat_t asm1_beat;
  logic           asm1_idle;

  itb_pack_beat #(
      .PLANE(1'b0)
  ) u_beat0 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(conv_valid && (!conv_head.chroma_valid || plane1_ready)),
      .o_ready(plane0_ready),
      .i_entry(plane0),
      .o_valid(asm0_valid),
      .i_ready(asm0_ready),
      .o_beat (asm0_beat),
      .o_idle (asm0_idle)
  );

  itb_pack_beat #(
      .PLANE(1'b1)
  ) u_beat1 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(conv_valid && conv_head.chroma_valid && plane0_ready),
      .o_ready(plane1_ready),
      .i_entry(plane1),
      .o_valid(asm1_valid),
      .i_ready(asm1_ready),
      .o_beat (asm1_beat),
      .o_idle (asm1_idle)
  );

  itb_pack_burst u_burst (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_plane0_valid(asm0_valid),
      .o_plane0_ready(asm0_ready),
      .i_plane0      (asm0_beat),
      .i_plane1_valid(asm1_valid),
      .o_plane1_ready(asm1_ready),
      .i_plane1      (asm1_beat),
      .i_plane1_idle (asm1_idle),
      .o_beat_valid  (o_beat_valid),
      .i_beat_ready  (i_beat_ready),
      .o_beat        (o_beat)
  );

`ifndef SYNTHESIS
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
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        issue && !marker_fire && issue_ctl.keep[lane] |-> allowed(
        tile_r.win, tile_r.clip_en, tile_r.clip, x_r + COORD_W'(lane), y_r
    ));
  end

  // Markers in flight: each command marker leaves as exactly one beat
  // Bound: the conversion FIFO, the plane 0 beat queue, the held beat and the output register
  localparam int unsigned MARKERS_MAX = CONV_DEPTH + 6;
  localparam int unsigned MARKERS_W = $clog2(MARKERS_MAX + 1);
  logic [MARKERS_W-1:0] markers_r;
  logic                 out_marker;

  assign out_marker = o_beat.eoj || o_beat.fence;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) markers_r <= '0;
    else
      markers_r <= markers_r + MARKERS_W'(marker_fire) -
          MARKERS_W'(o_beat_valid && i_beat_ready && out_marker);
  end

  a_marker_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beat_valid && out_marker |-> markers_r != '0);
  a_marker_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) markers_r <= MARKERS_W'(MARKERS_MAX));
  a_marker_between_tiles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) marker_fire |-> !active_r && !px_fire);
  a_credits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      credit_r >= conv_count && (!(fmt_valid && !fmt_lead) || conv_ready));
  a_beat_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      px_fire |-> i_px.n == (in_row_end ? 3'(in_left) : 3'(LANES)) && i_px.eol == in_row_end &&
      i_px.eot == in_tile_end);
  // The 4:2:0 chroma bytes of an entry take as many bytes as its luma
  a_chroma_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      conv_valid && conv_head.chroma_valid |-> 32'(conv_head.bytes) <= PACK_CHROMA_BYTES);
  a_tile_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_take && !cmd_marker |-> cmd.w != '0 && cmd.h != '0);
  // Subsampled tiles start on a chroma pair or one column before it, with whole pairs of rows
  a_tile_even :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_take && !cmd_marker && subsampled(
      cmd.fmt
  ) |-> cmd.w[0] == cmd.x0[0] &&
      (cmd.fmt != FMT_YUV420_2P || (cmd.h[0] == 1'b0 && cmd.y0[0] == cmd.yrev)));
  // Nothing of a tile survives it: the next tile starts with an empty row walk
  a_tile_starts_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_take && !cmd_marker |-> (!flush_r || flush_fire) && (!active_r || tile_done));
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
`endif

endmodule
