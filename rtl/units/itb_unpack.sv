// Source pipe front end: row commands from the walker, beats from the read buffer, eight
// internal ARGB pixels per clock to the scaler. Rows are queued ahead of their data, the
// window extracts and replicates pixels at any offset, and a decode stage turns the
// stored format into internal ARGB. Only ARGB8888 is decoded so far, so the plane-1 port
// is connected but never read.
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
    // Pixels to the scaler
    output logic             o_px_valid,
    input  logic             i_px_ready,
    output itb_px8_t         o_px,
    output logic             o_tile_done
);

  localparam int unsigned ROW_DEPTH = 32;
  localparam int unsigned LANES = 8;
  localparam int unsigned OFFSET_W = $clog2(LANES);
  localparam int unsigned COUNT_W = $clog2(LANES + 1);
  localparam int unsigned BYTE_OFFSET_W = 5;
  localparam int unsigned SIDE_W = $bits(itb_fmt_e) + 8;

  // Queued row: the fields the built formats use
  typedef struct packed {
    itb_fmt_e                 fmt;
    logic [7:0]               swizzle;
    logic                     solid;
    itb_argb_t                color;
    logic [BYTE_OFFSET_W-1:0] offset;
    logic [ROWPX_W-1:0]       px;
    logic [3:0]               rep_l;
    logic [ROWPX_W-1:0]       rep_r;
    logic                     last;
  } row_t;

  // The tag travels with the walker's own commands, and the remaining fields belong to
  // formats that are not decoded yet.
  // verilator lint_off UNUSEDSIGNAL
  itb_uprow_t row_unused;
  // verilator lint_on UNUSEDSIGNAL
  assign row_unused = i_row;

  row_t row_in;
  row_t row_head;
  // The walker keeps its own count of queued rows.
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(ROW_DEPTH+1)-1:0] row_count;
  // verilator lint_on UNUSEDSIGNAL
  logic row_head_valid;
  logic row_head_ready;

  always_comb begin
    row_in.fmt     = i_row.fmt;
    row_in.swizzle = i_row.swizzle;
    row_in.solid   = i_row.solid;
    row_in.color   = i_row.color;
    row_in.offset  = i_row.offset;
    row_in.px      = i_row.px;
    row_in.rep_l   = i_row.rep_l;
    row_in.rep_r   = i_row.rep_r;
    row_in.last    = i_row.last;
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
  logic                               ext_valid;
  logic                               ext_ready;
  logic       [  LANES-1:0][PX_W-1:0] ext_lanes;
  logic       [COUNT_W-1:0]           ext_n;
  logic                               ext_eol;
  logic                               ext_eot;
  logic                               ext_solid;
  logic       [ SIDE_W-1:0]           ext_side;

  // Plane-1 data is not consumed until two-plane formats are decoded.
  // verilator lint_off UNUSEDSIGNAL
  itb_rbeat_t                         plane1_unused;
  logic                               plane0_err_unused;
  // verilator lint_on UNUSEDSIGNAL
  assign plane1_unused = i_beat[1];
  assign plane0_err_unused = i_beat[0].err;
  assign o_beat_ready[1] = 1'b0;

  itb_unpack_window #(
      .LANE_W   (PX_W),
      .IN_LANES (LANES),
      .OUT_LANES(LANES),
      .SIDE_W   (SIDE_W)
  ) u_window (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_row_valid (row_head_valid),
      .o_row_ready (row_head_ready),
      .i_row_offset(row_head.offset[BYTE_OFFSET_W-1-:OFFSET_W]),
      .i_row_px    (row_head.px),
      .i_row_rep_l (row_head.rep_l),
      .i_row_rep_r (row_head.rep_r),
      .i_row_solid (row_head.solid),
      .i_row_color (row_head.color),
      .i_row_last  (row_head.last),
      .i_row_side  ({row_head.fmt, row_head.swizzle}),
      .i_beat_valid(i_beat_valid[0]),
      .o_beat_ready(o_beat_ready[0]),
      .i_beat_data (i_beat[0].data),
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

  // Decode
  itb_fmt_e       ext_fmt;
  logic     [7:0] ext_swizzle;
  itb_px8_t       dec_px;

  assign ext_fmt     = itb_fmt_e'(ext_side[SIDE_W-1-:$bits(itb_fmt_e)]);
  assign ext_swizzle = ext_side[7:0];

  function automatic itb_argb_t swizzle_argb(logic [PX_W-1:0] word, logic [7:0] swizzle);
    logic [3:0][CHAN_W-1:0] bytes;
    bytes = word;
    return {bytes[swizzle[7:6]], bytes[swizzle[5:4]], bytes[swizzle[3:2]], bytes[swizzle[1:0]]};
  endfunction

  always_comb begin
    dec_px.n   = ext_n;
    dec_px.eol = ext_eol;
    dec_px.eot = ext_eot;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (ext_solid) begin
        dec_px.px[lane] = ext_lanes[lane];
      end else begin
        // Validation admits ARGB8888 only, so every other format takes the same path.
        case (ext_fmt)
          FMT_ARGB8888: dec_px.px[lane] = swizzle_argb(ext_lanes[lane], ext_swizzle);
          default: dec_px.px[lane] = swizzle_argb(ext_lanes[lane], ext_swizzle);
        endcase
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
    if (ext_ready && ext_valid) o_px <= dec_px;
  end

`ifndef SYNTHESIS
  a_px_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_px_valid && !i_px_ready |=> o_px_valid && $stable(
      o_px
  ));
  a_no_plane1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_beat_valid[1]);
  a_offset_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_row_valid && !i_row.solid |-> i_row.offset[1:0] == 2'b00);
  a_format_built :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_row_valid && !i_row.solid |-> i_row.fmt == FMT_ARGB8888);
  a_n_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_px_valid |-> o_px.n != '0 && o_px.n <= 4'(LANES));
  a_eot_with_eol :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_px_valid && o_px.eot |-> o_px.eol);
  a_full_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_px_valid && !o_px.eol |-> o_px.n == 4'(LANES));
`endif

endmodule
