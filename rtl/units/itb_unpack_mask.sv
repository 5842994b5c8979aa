// Mask expander: A8 rows from the mask read buffer become four alpha values per clock
// for the compositor. It shares the row window of the source pipes with byte lanes, so
// any byte offset and the edge replication work the same way.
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
  localparam int unsigned IN_LANES = BEAT_BYTES;
  localparam int unsigned OUT_LANES = 4;
  localparam int unsigned OFFSET_W = $clog2(IN_LANES);
  localparam int unsigned COUNT_W = $clog2(OUT_LANES + 1);
  localparam int unsigned SIDE_W = $bits(itb_fmt_e);

  // Queued row
  typedef struct packed {
    itb_fmt_e            fmt;
    logic                solid;
    logic [CHAN_W-1:0]   alpha;
    logic [OFFSET_W-1:0] offset;
    logic [ROWPX_W-1:0]  px;
    logic [3:0]          rep_l;
    logic [ROWPX_W-1:0]  rep_r;
    logic                last;
  } row_t;

  // The remaining fields belong to A1 or to the color pipes.
  // verilator lint_off UNUSEDSIGNAL
  itb_uprow_t row_unused;
  logic       beat_err_unused;
  // verilator lint_on UNUSEDSIGNAL
  assign row_unused = i_row;
  assign beat_err_unused = i_beat.err;

  row_t row_in;
  row_t row_head;
  // The walker keeps its own count of queued rows.
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(ROW_DEPTH+1)-1:0] row_count;
  // verilator lint_on UNUSEDSIGNAL
  logic row_head_valid;
  logic row_head_ready;

  always_comb begin
    row_in.fmt    = i_row.fmt;
    row_in.solid  = i_row.solid;
    row_in.alpha  = i_row.color[PX_W-1-:CHAN_W];
    row_in.offset = i_row.offset;
    row_in.px     = i_row.px;
    row_in.rep_l  = i_row.rep_l;
    row_in.rep_r  = i_row.rep_r;
    row_in.last   = i_row.last;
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

  // Extraction
  logic                             ext_valid;
  logic                             ext_ready;
  logic [OUT_LANES-1:0][CHAN_W-1:0] ext_lanes;
  logic [  COUNT_W-1:0]             ext_n;
  logic                             ext_eol;
  logic                             ext_eot;
  logic                             ext_solid;
  logic [   SIDE_W-1:0]             ext_side;

  itb_unpack_window #(
      .LANE_W   (CHAN_W),
      .IN_LANES (IN_LANES),
      .OUT_LANES(OUT_LANES),
      .SIDE_W   (SIDE_W)
  ) u_window (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_row_valid (row_head_valid),
      .o_row_ready (row_head_ready),
      .i_row_offset(row_head.offset),
      .i_row_px    (row_head.px),
      .i_row_rep_l (row_head.rep_l),
      .i_row_rep_r (row_head.rep_r),
      .i_row_solid (row_head.solid),
      .i_row_color (row_head.alpha),
      .i_row_last  (row_head.last),
      .i_row_side  (row_head.fmt),
      .i_beat_valid(i_beat_valid),
      .o_beat_ready(o_beat_ready),
      .i_beat_data (i_beat.data),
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

  // Expansion to alpha in the top byte
  itb_px4_t exp_px;
  itb_fmt_e ext_fmt;

  assign ext_fmt = itb_fmt_e'(ext_side);

  always_comb begin
    exp_px.n   = ext_n;
    exp_px.eol = ext_eol;
    exp_px.eot = ext_eot;
    for (int unsigned lane = 0; lane < OUT_LANES; lane++) begin
      exp_px.px[lane] = '0;
      // A solid row passes its alpha through whatever its format field holds
      if (ext_solid || (ext_fmt == FMT_A8)) begin
        exp_px.px[lane][PX_W-1-:CHAN_W] = ext_lanes[lane];
      end
    end
  end

  assign ext_ready = !o_px_valid || i_px_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_px_valid <= 1'b0;
    end else if (ext_ready) begin
      o_px_valid <= ext_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ext_ready && ext_valid) o_px <= exp_px;
  end

`ifndef SYNTHESIS
  a_px_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_px_valid && !i_px_ready |=> o_px_valid && $stable(
      o_px
  ));
  a_format_built :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_row_valid && !i_row.solid |-> i_row.fmt == FMT_A8);
  a_n_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_px_valid |-> o_px.n != '0 && o_px.n <= 3'(OUT_LANES));
  a_eot_with_eol :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_px_valid && o_px.eot |-> o_px.eol);
`endif

endmodule
