// Mask expander: A8 and A1 rows from the mask read buffer become four alpha values per
// clock for the compositor. The fetch of the source pipes cuts each row into groups of
// eight pixels at any byte and bit offset, A1 bits widen to 0 or 255, and the row
// window adds the edge replication.
module itb_unpack_mask
  import itb_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    // Row commands
    input  logic       i_row_valid,
    output logic       o_row_ready,
    input  itb_uprow_t i_row,
    // Mask beats
    input  logic       i_beat_valid,
    output logic       o_beat_ready,
    input  itb_rbeat_t i_beat,
    // Alpha to the compositor
    output logic       o_px_valid,
    input  logic       i_px_ready,
    output itb_px4_t   o_px,
    output logic       o_tile_done
);

  localparam int unsigned ROW_DEPTH = 32;
  localparam int unsigned WIN_ROW_DEPTH = 8;
  localparam int unsigned GROUP_PX = 8;
  localparam int unsigned FETCH_BYTES = 8;
  localparam int unsigned OUT_LANES = 4;
  localparam int unsigned COUNT_W = $clog2(OUT_LANES + 1);

  // Queued row
  typedef struct packed {
    itb_fmt_e           fmt;
    logic               solid;
    logic [CHAN_W-1:0]  alpha;
    logic [4:0]         offset;
    logic [2:0]         bitoff;
    logic [ROWPX_W-1:0] px;
    logic [3:0]         rep_l;
    logic [ROWPX_W-1:0] rep_r;
    logic               last;
  } row_t;

  // Row replication for the window
  typedef struct packed {
    logic               solid;
    logic [CHAN_W-1:0]  alpha;
    logic [ROWPX_W-1:0] px;
    logic [3:0]         rep_l;
    logic [ROWPX_W-1:0] rep_r;
    logic               last;
  } win_row_t;

  // The remaining fields belong to the color pipes, and read errors to the write side.
  // verilator lint_off UNUSEDSIGNAL
  itb_uprow_t row_unused;
  logic       beat_err_unused;
  // verilator lint_on UNUSEDSIGNAL
  assign row_unused      = i_row;
  assign beat_err_unused = i_beat.err;

  row_t row_in;
  row_t row_head;
  // The walker keeps its own count of queued rows.
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(ROW_DEPTH+1)-1:0] row_count;
  logic [$clog2(WIN_ROW_DEPTH+1)-1:0] win_row_count;
  // verilator lint_on UNUSEDSIGNAL
  logic row_head_valid;
  logic row_head_ready;

  always_comb begin
    row_in = '{
        fmt: i_row.fmt,
        solid: i_row.solid,
        alpha: i_row.color[PX_W-1-:CHAN_W],
        offset: i_row.offset,
        bitoff: i_row.bitoff,
        px: i_row.px,
        rep_l: i_row.rep_l,
        rep_r: i_row.rep_r,
        last: i_row.last
    };
  end

  itb_fifo #(
      .T    (row_t),
      .DEPTH(ROW_DEPTH)
  ) u_row_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_row_valid),
      .o_ready(o_row_ready),
      .i_data (row_in),
      .o_valid(row_head_valid),
      .i_ready(row_head_ready),
      .o_data (row_head),
      .o_count(row_count)
  );

  // Intake: the row goes to the fetch and to the window
  logic     fetch_row_ready;
  logic     win_row_room;
  win_row_t win_row_in;

  assign row_head_ready = row_head_valid && win_row_room && (row_head.solid || fetch_row_ready);

  always_comb begin
    win_row_in = '{
        solid: row_head.solid,
        alpha: row_head.alpha,
        px: row_head.px,
        rep_l: row_head.rep_l,
        rep_r: row_head.rep_r,
        last: row_head.last
    };
  end

  // Fetch
  logic                                        fetch_valid;
  logic                                        fetch_ready;
  logic     [     FETCH_BYTES-1:0][CHAN_W-1:0] fetch_bytes;
  logic     [$bits(itb_fmt_e)-1:0]             fetch_side;
  itb_fmt_e                                    fetch_fmt;
  // Every group is eight pixels wide for the window, which counts pixels itself.
  // verilator lint_off UNUSEDSIGNAL
  logic     [                 3:0]             fetch_n;
  logic                                        fetch_eol;
  logic     [                 2:0]             fetch_pairs;
  logic     [$bits(itb_fmt_e)-1:0]             fetch_next_side;
  logic     [         ROWPX_W-1:0]             fetch_next_group;
  // verilator lint_on UNUSEDSIGNAL

  itb_unpack_fetch #(
      .OUT_BYTES(FETCH_BYTES),
      .SIDE_W   ($bits(itb_fmt_e))
  ) u_fetch (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_row_valid (row_head_valid && win_row_room && !row_head.solid),
      .o_row_ready (fetch_row_ready),
      .i_row_fmt   (row_head.fmt),
      .i_row_offset(row_head.offset),
      .i_row_bitoff(row_head.bitoff),
      .i_row_px    (row_head.px),
      .i_row_pairs ('0),
      .i_row_side  (row_head.fmt),
      .i_beat_valid(i_beat_valid),
      .o_beat_ready(o_beat_ready),
      .i_beat_data (i_beat.data),
      .o_valid     (fetch_valid),
      .i_ready     (fetch_ready),
      .o_bytes     (fetch_bytes),
      .o_n         (fetch_n),
      .o_eol       (fetch_eol),
      .o_pairs     (fetch_pairs),
      .o_side      (fetch_side),
      .o_next_side (fetch_next_side),
      .o_next_group(fetch_next_group),
      .i_hold      (1'b0)
  );

  // A1 bits widen to 0 or 255, most significant bit first
  assign fetch_fmt = itb_fmt_e'(fetch_side);

  logic [GROUP_PX-1:0][CHAN_W-1:0] alphas;

  always_comb begin
    for (int unsigned lane = 0; lane < GROUP_PX; lane++) begin
      alphas[lane] = (fetch_fmt == FMT_A1) ? {CHAN_W{fetch_bytes[0][7-lane]}} : fetch_bytes[lane];
    end
  end

  // Edge replication
  win_row_t                             win_row;
  logic                                 win_row_valid;
  logic                                 win_row_ready;
  logic                                 ext_valid;
  logic                                 ext_ready;
  logic     [OUT_LANES-1:0][CHAN_W-1:0] ext_lanes;
  logic     [  COUNT_W-1:0]             ext_n;
  logic                                 ext_eol;
  logic                                 ext_eot;
  // Solid lanes already carry the mask alpha, and the side band is not used.
  // verilator lint_off UNUSEDSIGNAL
  logic                                 ext_solid;
  logic                                 ext_side;
  // verilator lint_on UNUSEDSIGNAL

  itb_fifo #(
      .T    (win_row_t),
      .DEPTH(WIN_ROW_DEPTH)
  ) u_win_row_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(row_head_ready),
      .o_ready(win_row_room),
      .i_data (win_row_in),
      .o_valid(win_row_valid),
      .i_ready(win_row_ready),
      .o_data (win_row),
      .o_count(win_row_count)
  );

  itb_unpack_window #(
      .LANE_W   (CHAN_W),
      .IN_LANES (GROUP_PX),
      .OUT_LANES(OUT_LANES),
      .SIDE_W   (1)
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
      .i_row_color (win_row.alpha),
      .i_row_last  (win_row.last),
      .i_row_side  (1'b0),
      .i_beat_valid(fetch_valid),
      .o_beat_ready(fetch_ready),
      .i_beat_data (alphas),
      .o_valid     (ext_valid),
      .i_ready     (ext_ready),
      .o_lanes     (ext_lanes),
      .o_n         (ext_n),
      .o_eol       (ext_eol),
      .o_eot       (ext_eot),
      .o_solid     (ext_solid),
      .o_side      (ext_side),
      .o_row_done  (o_tile_done)
  );

  // Output register, alpha in the top byte
  assign ext_ready = !o_px_valid || i_px_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_px_valid <= 1'b0;
    end else if (ext_ready) begin
      o_px_valid <= ext_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ext_ready && ext_valid) begin
      for (int unsigned lane = 0; lane < OUT_LANES; lane++) begin
        o_px.px[lane] <= {ext_lanes[lane], {(PX_W - CHAN_W) {1'b0}}};
      end
      o_px.n   <= ext_n;
      o_px.eol <= ext_eol;
      o_px.eot <= ext_eot;
    end
  end

`ifndef SYNTHESIS
  a_px_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_px_valid && !i_px_ready |=> o_px_valid && $stable(
      o_px
  ));
  a_format_built :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_row_valid && !i_row.solid |-> i_row.fmt == FMT_A8 || i_row.fmt == FMT_A1);
  a_n_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_px_valid |-> o_px.n != '0 && o_px.n <= 3'(OUT_LANES));
  a_eot_with_eol :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_px_valid && o_px.eot |-> o_px.eol);
`endif

endmodule
