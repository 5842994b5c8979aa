// Row extraction from the read-beat stream, shared by the source and mask unpackers.
// Beats of consecutive rows sit in a four-slot queue, and each output beat takes its
// lanes from the first two slots through a funnel shift that is fixed for the row.
// Lanes before the fetched pixels repeat the first pixel and lanes after them the last,
// and a row pops exactly the beats its offset and pixel count span.
module itb_unpack_window
  import itb_pkg::*;
#(
    parameter int unsigned LANE_W = 32,
    parameter int unsigned IN_LANES = 8,
    parameter int unsigned OUT_LANES = 8,
    parameter int unsigned SIDE_W = 1,
    localparam int unsigned OFFSET_W = $clog2(IN_LANES),
    localparam int unsigned COUNT_W = $clog2(OUT_LANES + 1)
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    // Row commands
    input  logic                                   i_row_valid,
    output logic                                   o_row_ready,
    input  logic [       OFFSET_W-1:0]             i_row_offset,
    input  logic [        ROWPX_W-1:0]             i_row_px,
    input  logic [                3:0]             i_row_rep_l,
    input  logic [        ROWPX_W-1:0]             i_row_rep_r,
    input  logic                                   i_row_solid,
    input  logic [         LANE_W-1:0]             i_row_color,
    input  logic                                   i_row_last,
    input  logic [         SIDE_W-1:0]             i_row_side,
    // Read beats
    input  logic                                   i_beat_valid,
    output logic                                   o_beat_ready,
    input  logic [IN_LANES*LANE_W-1:0]             i_beat_data,
    // Extracted lanes
    output logic                                   o_valid,
    input  logic                                   i_ready,
    output logic [      OUT_LANES-1:0][LANE_W-1:0] o_lanes,
    output logic [        COUNT_W-1:0]             o_n,
    output logic                                   o_eol,
    output logic                                   o_eot,
    output logic                                   o_solid,
    output logic [         SIDE_W-1:0]             o_side,
    output logic                                   o_row_done
);

  localparam int unsigned IN_SHIFT = $clog2(IN_LANES);
  localparam int unsigned OUT_SHIFT = $clog2(OUT_LANES);
  localparam int unsigned SLOT_CNT_W = 3;
  localparam int unsigned LEN_W = ROWPX_W + 2;
  localparam int unsigned BEATS_W = ROWPX_W + 1;
  localparam int unsigned REL_W = LEN_W + 1;
  localparam int unsigned WIN_IDX_W = IN_SHIFT + 1;
  localparam logic signed [REL_W-1:0] IN_LANES_S = REL_W'(IN_LANES);
  localparam logic signed [REL_W-1:0] OUT_LANES_S = REL_W'(OUT_LANES);
  localparam logic signed [REL_W-1:0] OUT_LAST_S = REL_W'(OUT_LANES - 1);

  typedef logic [IN_LANES-1:0][LANE_W-1:0] beat_t;

  // Row parameters, computed once when the row is taken
  typedef struct packed {
    logic [BEATS_W-1:0]      beats;
    logic [LEN_W-1:0]        out_beats;
    logic [COUNT_W-1:0]      last_n;
    logic [LEN_W-1:0]        first_end;
    logic [LEN_W-1:0]        last_start;
    logic signed [REL_W-1:0] rel0;
    logic [OFFSET_W-1:0]     first_lane;
    logic [OFFSET_W-1:0]     last_lane;
    logic                    solid;
    logic [LANE_W-1:0]       color;
    logic                    last;
    logic [SIDE_W-1:0]       side;
  } row_t;

  row_t                         row_in;
  // The start offset is read from the next-row copy only.
  // verilator lint_off UNUSEDSIGNAL
  row_t                         next_row;
  row_t                         act_r;
  // verilator lint_on UNUSEDSIGNAL
  logic                         act_valid_r;
  logic        [     LEN_W-1:0] out_pos_r;
  logic        [     LEN_W-1:0] out_beat_r;
  logic signed [     REL_W-1:0] rel_r;
  logic        [   BEATS_W-1:0] wb_r;

  logic        [SLOT_CNT_W-1:0] slot_count;

  logic                         act_load;
  logic                         out_ready;
  logic                         beats_ok;
  logic                         go;
  logic                         row_end;
  logic        [SLOT_CNT_W-1:0] pop_count;
  logic signed [     REL_W-1:0] rel_step;
  logic signed [     REL_W-1:0] high_slot;
  logic        [   BEATS_W-1:0] beats_left;

  // Row setup
  logic        [     LEN_W-1:0] out_len;
  logic        [     LEN_W-1:0] fetched_end;

  always_comb begin
    out_len = LEN_W'(i_row_rep_l) + LEN_W'(i_row_px) + LEN_W'(i_row_rep_r);
    fetched_end = LEN_W'(i_row_offset) + LEN_W'(i_row_px) - 1'b1;
    row_in = '0;
    row_in.beats = i_row_solid ? '0 : BEATS_W'((fetched_end >> IN_SHIFT) + 1'b1);
    row_in.out_beats = (out_len + LEN_W'(OUT_LANES - 1)) >> OUT_SHIFT;
    row_in.last_n = COUNT_W'(((out_len - 1'b1) & LEN_W'(OUT_LANES - 1)) + 1'b1);
    row_in.first_end = LEN_W'(i_row_rep_l);
    row_in.last_start = LEN_W'(i_row_rep_l) + LEN_W'(i_row_px);
    row_in.rel0 = REL_W'(i_row_offset) - REL_W'(i_row_rep_l);
    row_in.first_lane = i_row_offset;
    row_in.last_lane = fetched_end[OFFSET_W-1:0];
    row_in.solid = i_row_solid;
    row_in.color = i_row_color;
    row_in.last = i_row_last;
    row_in.side = i_row_side;
  end

  assign row_end = (out_beat_r == act_r.out_beats - 1'b1);

  itb_unpack_rows #(
      .T(row_t)
  ) u_rows (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_row_valid(i_row_valid),
      .o_row_ready(o_row_ready),
      .i_row      (row_in),
      .i_row_end  (go && row_end),
      .o_load     (act_load),
      .o_next     (next_row),
      .o_act_valid(act_valid_r),
      .o_act      (act_r)
  );

  // Beat readiness: the highest slot this output beat reads, clipped to the row
  assign beats_left = act_r.beats - wb_r;
  assign high_slot  = (rel_r + OUT_LAST_S) >>> IN_SHIFT;

  always_comb begin
    if (act_r.solid) begin
      beats_ok = 1'b1;
    end else if (high_slot >= 1 && beats_left > 1) begin
      beats_ok = (slot_count >= 2);
    end else begin
      beats_ok = (slot_count >= 1);
    end
  end

  assign out_ready = !o_valid || i_ready;
  assign go = act_valid_r && out_ready && beats_ok;

  // Beats leave at the end of the row, or once the next output beat starts past slot 0
  assign rel_step = rel_r + OUT_LANES_S;

  always_comb begin
    pop_count = '0;
    if (go) begin
      if (row_end) begin
        pop_count = act_r.solid ? '0 : (beats_left > 1) ? SLOT_CNT_W'(2'd2) : SLOT_CNT_W'(1'b1);
      end else if (rel_step >= IN_LANES_S && beats_left > 1) begin
        pop_count = SLOT_CNT_W'(1'b1);
      end
    end
  end

  // Active row walk
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_pos_r  <= '0;
      out_beat_r <= '0;
      rel_r      <= '0;
      wb_r       <= '0;
    end else if (act_load) begin
      out_pos_r  <= '0;
      out_beat_r <= '0;
      rel_r      <= next_row.rel0;
      wb_r       <= '0;
    end else if (go) begin
      out_pos_r  <= out_pos_r + LEN_W'(OUT_LANES);
      out_beat_r <= out_beat_r + 1'b1;
      if (pop_count != '0) begin
        rel_r <= rel_step - IN_LANES_S;
        wb_r  <= wb_r + 1'b1;
      end else begin
        rel_r <= rel_step;
      end
    end
  end

  // Beat queue
  beat_t first_beat;
  beat_t second_beat;

  itb_unpack_slots #(
      .T(beat_t)
  ) u_slots (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_beat_valid(i_beat_valid),
      .o_beat_ready(o_beat_ready),
      .i_beat_data (beat_t'(i_beat_data)),
      .i_pop       (pop_count),
      .o_count     (slot_count),
      .o_first     (first_beat),
      .o_second    (second_beat)
  );

  // Lane selection
  logic [2*IN_LANES-1:0][LANE_W-1:0] window;
  logic [LANE_W-1:0] first_px;
  logic [LANE_W-1:0] last_px;
  logic [OUT_LANES-1:0][LANE_W-1:0] lanes;

  assign window   = {second_beat, first_beat};
  assign first_px = first_beat[act_r.first_lane];
  assign last_px  = (beats_left > 1) ? second_beat[act_r.last_lane] : first_beat[act_r.last_lane];

  always_comb begin
    for (int unsigned lane = 0; lane < OUT_LANES; lane++) begin
      logic [LEN_W-1:0] pos;
      logic [WIN_IDX_W-1:0] index;
      pos   = out_pos_r + LEN_W'(lane);
      index = rel_r[WIN_IDX_W-1:0] + WIN_IDX_W'(lane);
      if (act_r.solid) begin
        lanes[lane] = act_r.color;
      end else if (pos < act_r.first_end) begin
        lanes[lane] = first_px;
      end else if (pos >= act_r.last_start) begin
        lanes[lane] = last_px;
      end else begin
        lanes[lane] = window[index];
      end
    end
  end

  // Output register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid    <= 1'b0;
      o_row_done <= 1'b0;
    end else begin
      o_row_done <= go && row_end && act_r.last;
      if (go) begin
        o_valid <= 1'b1;
      end else if (i_ready) begin
        o_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (go) begin
      o_lanes <= lanes;
      o_n     <= row_end ? act_r.last_n : COUNT_W'(OUT_LANES);
      o_eol   <= row_end;
      o_eot   <= row_end && act_r.last;
      o_solid <= act_r.solid;
      o_side  <= act_r.side;
    end
  end

`ifndef SYNTHESIS
  // Accounting
  logic [BEATS_W-1:0] row_pops_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || act_load) begin
      row_pops_r <= '0;
    end else begin
      row_pops_r <= row_pops_r + BEATS_W'(pop_count);
    end
  end

  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_lanes
  ) && $stable(
      o_n
  ) && $stable(
      o_eol
  ));
  a_row_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_row_valid && !o_row_ready |=> i_row_valid && $stable(
      i_row_px
  ) && $stable(
      i_row_offset
  ));
  a_row_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      go && row_end |-> row_pops_r + BEATS_W'(pop_count) == act_r.beats);
  a_n_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> o_n != '0 && o_n <= COUNT_W'(OUT_LANES));
  a_eot_with_eol :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && o_eot |-> o_eol);
  a_row_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_row_valid |-> i_row_solid || i_row_px != '0);
  a_row_end_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      go && row_end && !act_r.solid |-> beats_left <= 2);
  a_window_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      go && !act_r.solid |-> wb_r < act_r.beats);
`endif

endmodule
