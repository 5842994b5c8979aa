// Source pipe front end: row commands from the walker and beats from the read buffer
// become eight internal ARGB pixels per clock for the scaler (four for CLUT8). Rows wait
// at intake until their tile's CLUT or custom CSC sits in a local bank and, for 4:2:0,
// until the chroma rows they take are written. The fetch cuts each row into groups of
// bytes, the decode and CSC stages turn a group into ARGB, and the window at the end
// adds the edge replication. Everything from the fetch output to the window input
// advances together on one enable.
module itb_unpack
  import itb_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    // Row commands
    input  logic             i_row_valid,
    output logic             o_row_ready,
    input  itb_uprow_t       i_row,
    // Plane 0 and plane 1 beats
    input  logic       [1:0] i_beat_valid,
    output logic       [1:0] o_beat_ready,
    input  itb_rbeat_t [1:0] i_beat,
    // Table bus
    output logic             o_treq_valid,
    input  logic             i_treq_ready,
    output itb_treq_t        o_treq,
    input  logic             i_tbeat_valid,
    input  itb_tbeat_t       i_tbeat,
    input  logic             i_tinval_valid,
    input  itb_queue_t       i_tinval_queue,
    // Pixels to the scaler
    output logic             o_px_valid,
    input  logic             i_px_ready,
    output itb_px8_t         o_px,
    output logic             o_tile_done
);

  localparam int unsigned ROW_DEPTH = 32;
  localparam int unsigned WIN_ROW_DEPTH = 16;
  localparam int unsigned LANES = 8;
  localparam int unsigned CLUT_LANES = 4;
  localparam int unsigned CLUT_ADDR_W = 6;
  localparam int unsigned FETCH_BYTES = 32;
  localparam int unsigned COUNT_W = $clog2(LANES + 1);

  // Queued row
  typedef struct packed {
    itb_queue_t          table_queue;
    itb_fmt_e            fmt;
    logic [7:0]          swizzle;
    logic                solid;
    itb_argb_t           color;
    itb_argb_t           fg;
    itb_argb_t           bg;
    logic [4:0]          offset;
    logic [2:0]          bitoff;
    logic [ROWPX_W-1:0]  px;
    logic [3:0]          rep_l;
    logic [ROWPX_W-1:0]  rep_r;
    logic                first;
    logic                last;
    logic                more;
    itb_csc_e            csc;
    logic [LOADNO_W-1:0] load_no;
    logic                odd;
    logic [1:0]          c_take;
    logic [1:0]          c_near;
    logic [1:0]          c_far;
    logic                c_fill;
    logic [4:0]          c_offset;
    logic [4:0]          c_offset_next;
    logic [ROWPX_W-1:0]  c_pairs;
    logic [ROWPX_W-1:0]  c_skip;
    itb_uploop_t         loop;
  } row_t;

  // Row replication for the window
  typedef struct packed {
    logic               solid;
    itb_argb_t          color;
    logic [ROWPX_W-1:0] px;
    logic [3:0]         rep_l;
    logic [ROWPX_W-1:0] rep_r;
    logic               last;
    logic               more;
    itb_uploop_t        loop;
  } win_row_t;

  // Premultiplication belongs to the compositor, the right chroma replication is already
  // in c_pairs, and read errors are the write side's to act on.
  // verilator lint_off UNUSEDSIGNAL
  itb_uprow_t row_unused;
  logic [1:0] beat_err_unused;
  // verilator lint_on UNUSEDSIGNAL
  assign row_unused      = i_row;
  assign beat_err_unused = {i_beat[1].err, i_beat[0].err};

  row_t row_in;
  row_t row_head;
  logic row_head_valid;
  logic row_head_ready;

  always_comb begin
    row_in = '{
        table_queue: i_row.tag.queue,
        fmt: i_row.fmt,
        swizzle: i_row.swizzle,
        solid: i_row.solid,
        color: i_row.color,
        fg: i_row.fg,
        bg: i_row.bg,
        offset: i_row.offset,
        bitoff: i_row.bitoff,
        px: i_row.px,
        rep_l: i_row.rep_l,
        rep_r: i_row.rep_r,
        first: i_row.first,
        last: i_row.last,
        more: i_row.more,
        csc: i_row.csc,
        load_no: i_row.load_no,
        odd: i_row.odd,
        c_take: i_row.c_take,
        c_near: i_row.c_near,
        c_far: i_row.c_far,
        c_fill: i_row.c_fill,
        c_offset: i_row.c_offset,
        c_offset_next: i_row.c_offset_next,
        c_pairs: i_row.c_pairs,
        c_skip: i_row.c_skip,
        loop: i_row.loop
    };
  end

  itb_unpack_rowq #(
      .T    (row_t),
      .DEPTH(ROW_DEPTH)
  ) u_row_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_row_valid),
      .o_ready(o_row_ready),
      .i_data (row_in),
      .o_valid(row_head_valid),
      .i_ready(row_head_ready),
      .o_data (row_head)
  );

  // Intake: tables at a tile's first row, chroma takes of a 4:2:0 row
  logic              head_yuv;
  logic              head_clut;
  logic              head_custom;
  logic              head_chroma;
  logic              head_need;
  logic              need_ready;
  logic              need_bank;
  logic              tile_bank_r;
  logic              row_bank;
  logic              fetch_row_ready;
  logic              win_row_room;
  logic              intake;
  logic        [1:0] takes_r;
  logic              take_valid;
  logic              take_ready;
  logic              chroma_busy;
  logic              chroma_early;
  logic        [1:0] chroma_newer;
  logic        [1:0] chroma_older;
  logic        [1:0] chroma_oldest;
  logic        [1:0] near_slot;
  logic        [1:0] far_slot;
  itb_upattr_t       head_attr;
  win_row_t          head_win;

  assign head_yuv = (row_head.fmt == FMT_YUV444) || (row_head.fmt == FMT_YUV422) ||
      (row_head.fmt == FMT_YUV420_2P);
  assign head_clut = !row_head.solid && (row_head.fmt == FMT_CLUT8);
  assign head_custom = !row_head.solid && head_yuv && (row_head.csc == CSC_CUSTOM);
  assign head_chroma = !row_head.solid && (row_head.fmt == FMT_YUV420_2P);
  assign head_need = row_head_valid && row_head.first && (head_clut || head_custom);
  assign row_bank = row_head.first ? need_bank : tile_bank_r;

  // The takes go out one by one, and the row follows once they are written
  assign take_valid = row_head_valid && head_chroma && (takes_r < row_head.c_take);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      takes_r <= '0;
    end else if (intake) begin
      takes_r <= '0;
    end else if (take_valid && take_ready) begin
      takes_r <= takes_r + 1'b1;
    end
  end

  assign intake = row_head_valid && win_row_room && (row_head.solid || fetch_row_ready) &&
      (!head_need || need_ready) &&
      (!head_chroma || (takes_r == row_head.c_take && (!chroma_busy || chroma_early)));
  assign row_head_ready = intake;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tile_bank_r <= 1'b0;
    end else if (intake && row_head.first) begin
      tile_bank_r <= need_bank;
    end
  end

  // Held chroma rows by age
  function automatic logic [1:0] age_slot(logic [1:0] age, logic [1:0] newer, logic [1:0] older,
                                          logic [1:0] oldest);
    if (age == 2'd0) return newer;
    if (age == 2'd1) return older;
    return oldest;
  endfunction

  assign chroma_oldest = 2'd3 - chroma_newer - chroma_older;
  assign near_slot = age_slot(row_head.c_near, chroma_newer, chroma_older, chroma_oldest);
  assign far_slot = age_slot(row_head.c_far, chroma_newer, chroma_older, chroma_oldest);

  always_comb begin
    head_attr = '{
        fmt: row_head.fmt,
        swizzle: row_head.swizzle,
        odd: row_head.odd,
        near: near_slot,
        far: far_slot,
        c_skip: row_head.c_skip,
        last: row_head.last,
        csc: row_head.csc,
        bank: row_bank,
        fg: row_head.fg,
        bg: row_head.bg
    };
    head_win = '{
        solid: row_head.solid,
        color: row_head.color,
        px: row_head.px,
        rep_l: row_head.rep_l,
        rep_r: row_head.rep_r,
        last: row_head.last,
        more: row_head.more,
        loop: row_head.loop
    };
  end

  // Local tables
  logic                                           en;
  logic                                           fetch_valid;
  logic        [FETCH_BYTES-1:0][     CHAN_W-1:0] fetch_bytes;
  logic        [            3:0]                  fetch_n;
  logic                                           fetch_eol;
  logic        [            2:0]                  fetch_pairs;
  itb_upattr_t                                    fetch_attr;
  logic                                           clut_ren;
  logic        [ CLUT_LANES-1:0][CLUT_ADDR_W-1:0] clut_raddr;
  logic        [ CLUT_LANES-1:0][     BEAT_W-1:0] clut_rdata;
  itb_cscm_t   [            1:0]                  custom;
  logic                                           dec_valid;
  itb_argb_t   [      LANES-1:0]                  dec_px;
  itb_uvfrac_t [      LANES-1:0]                  dec_uv_frac;
  logic        [            3:0]                  dec_n;
  logic                                           dec_eol;
  logic                                           dec_yuv;
  itb_fmt_e                                       dec_fmt;
  itb_csc_e                                       dec_csc;
  logic                                           dec_bank;

  itb_unpack_table u_table (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_need_valid    (head_need),
      .i_need_kind     (head_clut ? TBL_CLUT : TBL_CSC),
      .i_need_queue    (row_head.table_queue),
      .i_need_load     (row_head.load_no),
      .o_need_ready    (need_ready),
      .o_need_bank     (need_bank),
      .i_need_take     (intake && head_need),
      .i_row_take      (intake && (head_clut || head_custom)),
      .i_row_take_kind (head_clut ? TBL_CLUT : TBL_CSC),
      .i_row_take_bank (row_bank),
      .i_clut_done     (en && fetch_valid && fetch_eol && fetch_attr.fmt == FMT_CLUT8),
      .i_clut_done_bank(fetch_attr.bank),
      .i_csc_done      (en && dec_valid && dec_eol && dec_yuv && dec_csc == CSC_CUSTOM),
      .i_csc_done_bank (dec_bank),
      .o_treq_valid    (o_treq_valid),
      .i_treq_ready    (i_treq_ready),
      .o_treq          (o_treq),
      .i_tbeat_valid   (i_tbeat_valid),
      .i_tbeat         (i_tbeat),
      .i_tinval_valid  (i_tinval_valid),
      .i_tinval_queue  (i_tinval_queue),
      .i_clut_ren      (clut_ren),
      .i_clut_raddr    (clut_raddr),
      .o_clut_rdata    (clut_rdata),
      .o_custom        (custom)
  );

  // Chroma rows of 4:2:0. A group of a row admitted while its take still writes waits
  // until the two words it reads are in.
  // Only the format and the chroma slots of the next row are looked at.
  // verilator lint_off UNUSEDSIGNAL
  itb_upattr_t               fetch_next_attr;
  // verilator lint_on UNUSEDSIGNAL
  logic        [ROWPX_W-1:0] fetch_next_group;
  logic                      chroma_writing;
  logic        [        1:0] chroma_write_slot;
  logic        [ROWPX_W-1:0] chroma_write_words;
  logic                      chroma_hold;

  assign chroma_hold = chroma_writing && fetch_next_attr.fmt == FMT_YUV420_2P &&
      (fetch_next_attr.near == chroma_write_slot || fetch_next_attr.far == chroma_write_slot) &&
      fetch_next_group + (fetch_next_attr.c_skip >> 2) + 1'b1 >= chroma_write_words;

  // Fetch
  itb_unpack_fetch #(
      .OUT_BYTES(FETCH_BYTES),
      .SIDE_W   ($bits(itb_upattr_t))
  ) u_fetch (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_row_valid (intake && !row_head.solid),
      .o_row_ready (fetch_row_ready),
      .i_row_fmt   (row_head.fmt),
      .i_row_offset(row_head.offset),
      .i_row_bitoff(row_head.bitoff),
      .i_row_px    (row_head.px),
      .i_row_pairs (row_head.c_pairs),
      .i_row_side  (head_attr),
      .i_beat_valid(i_beat_valid[0]),
      .o_beat_ready(o_beat_ready[0]),
      .i_beat_data (i_beat[0].data),
      .o_valid     (fetch_valid),
      .i_ready     (en),
      .o_bytes     (fetch_bytes),
      .o_n         (fetch_n),
      .o_eol       (fetch_eol),
      .o_pairs     (fetch_pairs),
      .o_side      (fetch_attr),
      .o_next_side (fetch_next_attr),
      .o_next_group(fetch_next_group),
      .i_hold      (chroma_hold)
  );


  logic        [LANES-1:0][2*CHAN_W-1:0] chroma_uv;
  itb_uvfrac_t [LANES-1:0]               chroma_uv_frac;

  itb_unpack_chroma u_chroma (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_take_valid (take_valid),
      .o_take_ready (take_ready),
      .i_take_offset(takes_r == '0 ? row_head.c_offset : row_head.c_offset_next),
      .i_take_pairs (row_head.c_fill ? row_head.c_pairs : row_head.c_skip + row_head.c_pairs),
      .i_take_fill  (row_head.c_fill),
      .i_take_older (row_head.c_take == 2'd2 && takes_r == '0),
      .i_take_from  (row_head.c_skip),
      .o_busy       (chroma_busy),
      .o_newer      (chroma_newer),
      .o_older      (chroma_older),
      .o_early      (chroma_early),
      .o_writing    (chroma_writing),
      .o_write_slot (chroma_write_slot),
      .o_write_words(chroma_write_words),
      .i_row_take   (intake && head_chroma),
      .i_row_near   (near_slot),
      .i_row_far    (far_slot),
      .i_beat_valid (i_beat_valid[1]),
      .o_beat_ready (o_beat_ready[1]),
      .i_beat_data  (i_beat[1].data),
      .i_en         (en),
      .i_valid      (fetch_valid && fetch_attr.fmt == FMT_YUV420_2P),
      .i_eol        (fetch_eol),
      .i_near       (fetch_attr.near),
      .i_far        (fetch_attr.far),
      .i_odd        (fetch_attr.odd),
      .i_skip       (fetch_attr.c_skip),
      .i_swap       (fetch_attr.swizzle[0]),
      .i_limit      (fetch_pairs),
      .o_uv         (chroma_uv),
      .o_uv_frac    (chroma_uv_frac)
  );

  // Decode
  itb_unpack_decode #(
      .IN_BYTES(FETCH_BYTES)
  ) u_decode (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_en        (en),
      .i_valid     (fetch_valid),
      .i_bytes     (fetch_bytes),
      .i_n         (fetch_n),
      .i_eol       (fetch_eol),
      .i_pairs     (fetch_pairs),
      .i_attr      (fetch_attr),
      .i_uv        (chroma_uv),
      .i_uv_frac   (chroma_uv_frac),
      .o_clut_ren  (clut_ren),
      .o_clut_raddr(clut_raddr),
      .i_clut_rdata(clut_rdata),
      .o_valid     (dec_valid),
      .o_px        (dec_px),
      .o_uv_frac   (dec_uv_frac),
      .o_n         (dec_n),
      .o_eol       (dec_eol),
      .o_yuv       (dec_yuv),
      .o_fmt       (dec_fmt),
      .o_csc       (dec_csc),
      .o_bank      (dec_bank)
  );

  // Color space conversion
  logic                  csc_valid;
  itb_argb_t [LANES-1:0] csc_px;
  itb_qoff_t [LANES-1:0] csc_qoff;
  logic      [      3:0] csc_n;
  logic                  csc_eol;
  itb_fmt_e              csc_fmt;

  itb_unpack_csc u_csc (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_en     (en),
      .i_custom (custom),
      .i_valid  (dec_valid),
      .i_px     (dec_px),
      .i_uv_frac(dec_uv_frac),
      .i_n      (dec_n),
      .i_eol    (dec_eol),
      .i_yuv    (dec_yuv),
      .i_fmt    (dec_fmt),
      .i_csc    (dec_csc),
      .i_bank   (dec_bank),
      .o_valid  (csc_valid),
      .o_px     (csc_px),
      .o_qoff   (csc_qoff),
      .o_n      (csc_n),
      .o_eol    (csc_eol),
      .o_fmt    (csc_fmt)
  );

  // Gather: CLUT8 groups of four pair up into groups of eight
  logic                   gather_valid_r;
  logic                   gather_half_r;
  itb_qlane_t [LANES-1:0] gather_px_r;
  logic                   win_beat_ready;

  assign en = !gather_valid_r || win_beat_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gather_valid_r <= 1'b0;
      gather_half_r  <= 1'b0;
    end else if (en) begin
      if (!csc_valid) begin
        gather_valid_r <= 1'b0;
      end else if (csc_fmt == FMT_CLUT8 && !gather_half_r && !csc_eol) begin
        gather_valid_r <= 1'b0;
        gather_half_r  <= 1'b1;
      end else begin
        gather_valid_r <= 1'b1;
        gather_half_r  <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (en && csc_valid) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (!gather_half_r) begin
          gather_px_r[lane] <= '{qoff: csc_qoff[lane], px: csc_px[lane]};
        end else if (lane >= CLUT_LANES) begin
          gather_px_r[lane] <= '{qoff: '0, px: csc_px[lane-CLUT_LANES]};
        end
      end
    end
  end

  // Edge replication
  win_row_t                                  win_row;
  logic                                      win_row_valid;
  logic                                      win_row_ready;
  logic                                      ext_valid;
  logic                                      ext_ready;
  itb_qlane_t  [                  LANES-1:0] ext_lanes;
  logic        [                COUNT_W-1:0] ext_n;
  logic                                      ext_eol;
  logic                                      ext_eot;
  logic                                      ext_more;
  itb_uploop_t                               ext_loop;
  // The window passes solid lanes as they are, so its solid flag goes unread, and the
  // tile is reported done before it reaches the window.
  // verilator lint_off UNUSEDSIGNAL
  logic                                      ext_solid;
  logic        [$clog2(WIN_ROW_DEPTH+1)-1:0] win_row_count;
  logic                                      win_tile_done;
  // verilator lint_on UNUSEDSIGNAL

  itb_fifo #(
      .T    (win_row_t),
      .DEPTH(WIN_ROW_DEPTH)
  ) u_win_row_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(intake),
      .o_ready(win_row_room),
      .i_data (head_win),
      .o_valid(win_row_valid),
      .i_ready(win_row_ready),
      .o_data (win_row),
      .o_count(win_row_count)
  );

  itb_unpack_window #(
      .LANE_W   ($bits(itb_qlane_t)),
      .IN_LANES (LANES),
      .OUT_LANES(LANES),
      .SIDE_W   (1 + $bits(itb_uploop_t))
  ) u_window (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_row_valid (win_row_valid),
      .o_row_ready (win_row_ready),
      .i_row_offset('0),
      .i_row_px    (win_row.px),
      .i_row_rep_l (win_row.rep_l),
      .i_row_rep_r (win_row.rep_r),
      .i_row_solid (win_row.solid),
      .i_row_color ({itb_qoff_t'('0), win_row.color}),
      .i_row_last  (win_row.last),
      .i_row_side  ({win_row.more, win_row.loop}),
      .i_beat_valid(gather_valid_r),
      .o_beat_ready(win_beat_ready),
      .i_beat_data (gather_px_r),
      .o_valid     (ext_valid),
      .i_ready     (ext_ready),
      .o_lanes     (ext_lanes),
      .o_n         (ext_n),
      .o_eol       (ext_eol),
      .o_eot       (ext_eot),
      .o_solid     (ext_solid),
      .o_side      ({ext_more, ext_loop}),
      .o_row_done  (win_tile_done)
  );

  // A tile is done once its last row has left the read buffer, which is at the fetch
  // output, or at intake for a solid row. Both can happen in one cycle.
  logic [1:0] done_pending_r;
  logic       fetch_done;
  logic       solid_done;

  assign fetch_done  = en && fetch_valid && fetch_eol && fetch_attr.last;
  assign solid_done  = intake && row_head.solid && row_head.last;
  assign o_tile_done = (done_pending_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_pending_r <= '0;
    end else begin
      done_pending_r <= done_pending_r + 2'(fetch_done) + 2'(solid_done) - 2'(o_tile_done);
    end
  end

  // Narrow REPEAT rows replayed across the tile row
  logic                     loop_valid;
  logic                     loop_ready;
  itb_qlane_t [  LANES-1:0] loop_lanes;
  logic       [COUNT_W-1:0] loop_n;
  logic                     loop_eol;
  logic                     loop_eot;
  logic                     loop_more;

  itb_unpack_loop u_loop (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(ext_valid),
      .o_ready(ext_ready),
      .i_lanes(ext_lanes),
      .i_n    (ext_n),
      .i_eol  (ext_eol),
      .i_eot  (ext_eot),
      .i_more (ext_more),
      .i_loop (ext_loop),
      .o_valid(loop_valid),
      .i_ready(loop_ready),
      .o_lanes(loop_lanes),
      .o_n    (loop_n),
      .o_eol  (loop_eol),
      .o_eot  (loop_eot),
      .o_more (loop_more)
  );

  // Segments of a row joined into full groups
  itb_unpack_join u_join (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(loop_valid),
      .o_ready(loop_ready),
      .i_lanes(loop_lanes),
      .i_n    (loop_n),
      .i_eol  (loop_eol),
      .i_eot  (loop_eot),
      .i_more (loop_more),
      .o_valid(o_px_valid),
      .i_ready(i_px_ready),
      .o_px   (o_px)
  );

`ifndef SYNTHESIS
  a_px_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_px_valid && !i_px_ready |=> o_px_valid && $stable(
      o_px
  ));
  a_n_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_px_valid |-> o_px.n != '0 && o_px.n <= 4'(LANES));
  a_eot_with_eol :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_px_valid && o_px.eot |-> o_px.eol);
  a_full_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_px_valid && !o_px.eol |-> o_px.n == 4'(LANES));
  a_gather_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(gather_valid_r && gather_half_r));
  a_clut_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      en && csc_valid && gather_half_r |-> csc_fmt == FMT_CLUT8);
  a_clut_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      csc_valid && csc_fmt == FMT_CLUT8 |-> csc_n <= 4'(CLUT_LANES));
  a_takes_only_420 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      row_head_valid && row_head.c_take != '0 |-> row_head.fmt == FMT_YUV420_2P || row_head.solid);
  a_pairs_cover_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      row_head_valid && !row_head.solid && (row_head.fmt == FMT_YUV422 ||
      row_head.fmt == FMT_YUV420_2P) |->
      row_head.c_pairs >= ROWPX_W'(((ROWPX_W+1)'(row_head.odd) + (ROWPX_W+1)'(row_head.px) + 1'b1) >> 1));
`endif

endmodule
