// Horizontal area scaler. Every output pixel ends at a boundary, and a boundary needs only
// the pixel it falls in and the running pixel sum up to it: the right fragment of one
// output and the left fragment of the next come from that pixel, and the whole pixels in
// between are a difference of running sums. A generator lays out four boundaries per
// clock, and a three-beat window of the input row serves every boundary that falls in it.
// Output pixels are quarter values. When the vertical pass is polyphase, an unscaled row
// passes the quarter offsets of the unpack on and an area result is rounded to a quarter
// of a level. Every other output is four times an 8-bit component.
module itb_scale_h
  import itb_pkg::*, itb_scale_pkg::*;
#(
    localparam int unsigned MULS   = 36,
    parameter  int unsigned COEF_W = 12,
    localparam int unsigned PROD_W = COEF_W + CHAN_W
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    // Tile commands
    input  logic                              i_cmd_valid,
    output logic                              o_cmd_ready,
    input  itb_sccmd_t                        i_cmd,
    // Input rows, eight pixels per beat
    input  logic                              i_px_valid,
    output logic                              o_px_ready,
    input  itb_px8_t                          i_px,
    // Horizontally scaled rows, four pixels per beat
    output logic                              o_px_valid,
    input  logic                              i_px_ready,
    output itb_qpx4_t                         o_px,
    // Multiplier bank of the axis
    output logic       [MULS-1:0][COEF_W-1:0] o_mul_coef,
    output logic       [MULS-1:0][CHAN_W-1:0] o_mul_sample,
    input  logic       [MULS-1:0][PROD_W-1:0] i_mul_prod,
    // Nothing in flight
    output logic                              o_idle
);

  localparam int unsigned LANES = 4;
  localparam int unsigned IN_LANES = 8;
  localparam int unsigned CHANS = 4;
  localparam int unsigned SLOTS = 3;
  localparam int unsigned POS_INT_W = TILEDIM_W + 2;
  localparam int unsigned SUM_W = 12;
  localparam int unsigned BEAT_IDX_W = TILEDIM_W - 2;
  localparam int unsigned OUT_DEPTH = 8;

  typedef logic signed [POS_INT_W-1:0] index_t;
  typedef logic [CHANS-1:0][SUM_W-1:0] sums_t;
  typedef logic [CHANS-1:0][PART_W-1:0] parts_t;

  // Tile command and setup
  typedef enum logic [1:0] {
    H_IDLE,
    H_SETUP,
    H_RUN
  } hstate_e;

  hstate_e                   state_r;
  // The vertical half of the command belongs to the vertical scaler.
  // verilator lint_off UNUSEDSIGNAL
  itb_sccmd_t                cmd_r;
  // verilator lint_on UNUSEDSIGNAL
  logic                      tile_done;
  logic       [  DOWN_W-1:0] down;
  logic       [  GAIN_W-1:0] gain;
  logic       [FACTOR_W-1:0] factor;
  logic                      v_quarter;

  assign o_cmd_ready = (state_r == H_IDLE);
  assign v_quarter   = cmd_r.v.poly && !cmd_r.v_bypass;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= H_IDLE;
    end else begin
      case (state_r)
        H_IDLE:  if (i_cmd_valid) state_r <= H_SETUP;
        H_SETUP: state_r <= H_RUN;
        H_RUN:   if (tile_done) state_r <= H_IDLE;
        default: state_r <= H_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_cmd_ready && i_cmd_valid) cmd_r <= i_cmd;
  end

  itb_scale_norm u_norm (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_load  (state_r == H_SETUP && !cmd_r.h_bypass),
      .i_step  (cmd_r.h.step),
      .i_inv   (cmd_r.h.inv),
      .o_down  (down),
      .o_gain  (gain),
      .o_factor(factor)
  );

  // Boundary groups
  logic                             gen_start;
  logic                             group_valid;
  logic                             group_pop;
  logic                             gen_row_start;
  logic                             gen_start_pix;
  logic [FRAG_W-1:0]                gen_start_wn;
  logic [ LANES-1:0]                gen_valid_lanes;
  logic [ LANES-1:0][POS_INT_W-1:0] gen_k;
  logic [ LANES-1:0][   FRAG_W-1:0] gen_f;
  logic [ LANES-1:0][   FRAG_W-1:0] gen_wn;
  logic [ LANES-1:0]                gen_single;
  logic [       2:0]                gen_n;
  logic                             gen_row_end;
  logic                             gen_tile_end;

  assign gen_start = (state_r == H_SETUP) && !cmd_r.h_bypass;

  itb_scale_hgen u_gen (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (gen_start),
      .i_step      (cmd_r.h.step),
      .i_phase     (cmd_r.h_phase),
      .i_out_w     (cmd_r.out_w),
      .i_in_h      (cmd_r.in_h),
      .o_valid     (group_valid),
      .i_ready     (group_pop),
      .o_start     (gen_row_start),
      .o_start_pix (gen_start_pix),
      .o_start_wn  (gen_start_wn),
      .o_lane_valid(gen_valid_lanes),
      .o_k         (gen_k),
      .o_f         (gen_f),
      .o_wn        (gen_wn),
      .o_single    (gen_single),
      .o_n         (gen_n),
      .o_row_end   (gen_row_end),
      .o_tile_end  (gen_tile_end)
  );

  // Input stage: running sums inside the beat
  logic                                          in_valid;
  logic                                          in_ready;
  logic                                          skid_ready;
  itb_px8_t                                      in_px;
  logic                                          pre_valid_r;
  // The tile end is counted from the command rather than taken from the beat.
  // verilator lint_off UNUSEDSIGNAL
  itb_px8_t                                      pre_px_r;
  // verilator lint_on UNUSEDSIGNAL
  logic     [IN_LANES-1:0][CHANS-1:0][SUM_W-1:0] pre_sum_r;
  sums_t                                         pre_total_r;
  logic                                          pre_take;
  logic                                          pre_advance;

  itb_skid #(
      .T(itb_px8_t)
  ) u_in_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_px_valid),
      .o_ready(skid_ready),
      .i_data (i_px),
      .o_valid(in_valid),
      .i_ready(in_ready),
      .o_data (in_px)
  );

  assign pre_advance = !pre_valid_r || pre_take;
  assign in_ready    = pre_advance;

  // The skid's ready flop also enables its data flops, and the buffer tree behind it took
  // most of the driver's budget at the port. The port takes a copy of it instead, with
  // the skid's own next state.
  logic in_ready_copy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) in_ready_copy_r <= 1'b1;
    else in_ready_copy_r <= !(in_valid && !in_ready && (i_px_valid || !in_ready_copy_r));
  end

  assign o_px_ready = i_rst_n && in_ready_copy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pre_valid_r <= 1'b0;
    end else if (pre_advance) begin
      pre_valid_r <= in_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pre_advance && in_valid) begin
      pre_px_r <= in_px;
      for (int unsigned chan = 0; chan < CHANS; chan++) begin
        logic [SUM_W-1:0] sum;
        sum = '0;
        for (int unsigned lane = 0; lane < IN_LANES; lane++) begin
          pre_sum_r[lane][chan] <= sum;
          sum = sum + SUM_W'(in_px.px[lane][chan*CHAN_W+:CHAN_W]);
        end
        pre_total_r[chan] <= sum;
      end
    end
  end

  // Row window: three beats with their running sums
  logic  [     SLOTS-1:0][IN_LANES-1:0][ PX_W-1:0]            win_px_r;
  logic  [     SLOTS-1:0][IN_LANES-1:0][CHANS-1:0][SUM_W-1:0] win_sum_r;
  logic  [     SLOTS-1:0]                                     win_valid_r;
  logic  [BEAT_IDX_W-1:0]                                     win_beat_r;
  sums_t                                                      next_base_r;
  logic  [           1:0]                                     win_count;
  logic                                                       row_in_done_r;
  logic                                                       win_shift;
  logic                                                       win_clear;
  logic                                                       win_take;

  assign win_count = 2'(win_valid_r[0]) + 2'(win_valid_r[1]) + 2'(win_valid_r[2]);

  // Output credit
  logic               byp_take;
  logic               credit_ok;
  logic               out_quiet;
  logic               s0_emit;

  // Lane selection
  logic               area_run;
  logic   [LANES-1:0] done_r;
  logic   [LANES-1:0] ready_lane;
  logic   [LANES-1:0] take_lane;
  logic               start_done_r;
  logic               start_ready;
  logic               take_start;
  logic               start_clear;
  logic               group_complete;
  logic               proc_en;
  index_t             group_last_k;

  assign area_run = (state_r == H_RUN) && !cmd_r.h_bypass;
  assign proc_en  = area_run && group_valid && credit_ok;

  always_comb begin
    group_last_k = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      index_t k;
      logic [POS_INT_W-1:0] beat;
      k = gen_k[lane];
      beat = POS_INT_W'(k >>> 3);
      ready_lane[lane] = (k < 0) || (beat < POS_INT_W'(win_beat_r) + POS_INT_W'(win_count));
      if (gen_valid_lanes[lane]) group_last_k = k;
    end
    // The row start goes first, and it needs beat 0 unless the phase is zero.
    start_ready = !gen_start_pix || win_valid_r[0];
    take_start = proc_en && gen_row_start && !start_done_r && start_ready;
    start_clear = !gen_row_start || start_done_r || take_start;
    take_lane = (proc_en && start_clear) ? (gen_valid_lanes & ~done_r & ready_lane) : '0;
    group_complete = proc_en && start_clear && ((gen_valid_lanes & ~(done_r | ready_lane)) == '0)
                     && (!gen_row_end || row_in_done_r);
  end

  assign group_pop = group_complete;
  assign s0_emit   = group_complete;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r       <= '0;
      start_done_r <= 1'b0;
    end else if (group_complete) begin
      done_r       <= '0;
      start_done_r <= 1'b0;
    end else begin
      done_r       <= done_r | take_lane;
      start_done_r <= start_done_r || take_start;
    end
  end

  // Window movement. Slot 0 may go once every later boundary lies past it.
  assign win_clear = group_complete && gen_row_end;
  always_comb begin
    win_shift = 1'b0;
    if (proc_en && win_valid_r[0] && !win_clear) begin
      if (!group_complete) begin
        win_shift = 1'b1;
      end else begin
        win_shift = (group_last_k >= 0) &&
            (POS_INT_W'(group_last_k >>> 3) > POS_INT_W'(win_beat_r));
      end
    end
  end

  // A beat may enter while the window clears only when it belongs to the same tile.
  assign win_take = pre_valid_r && area_run &&
      ((win_clear && !gen_tile_end) || (!row_in_done_r && (!win_valid_r[2] || win_shift)));
  assign pre_take = win_take || byp_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_valid_r   <= '0;
      win_beat_r    <= '0;
      next_base_r   <= '0;
      row_in_done_r <= 1'b0;
    end else begin
      logic [SLOTS-1:0] valid;
      logic [1:0] count;
      valid = win_valid_r;
      if (win_clear) begin
        valid = '0;
        win_beat_r <= '0;
        next_base_r <= '0;
        row_in_done_r <= 1'b0;
      end else if (win_shift) begin
        valid = {1'b0, valid[SLOTS-1:1]};
        win_beat_r <= win_beat_r + 1'b1;
      end
      count = 2'(valid[0]) + 2'(valid[1]) + 2'(valid[2]);
      if (win_take) begin
        valid[count] = 1'b1;
        row_in_done_r <= pre_px_r.eol;
        for (int unsigned chan = 0; chan < CHANS; chan++) begin
          next_base_r[chan] <= (win_clear ? '0 : next_base_r[chan]) + pre_total_r[chan];
        end
      end
      win_valid_r <= valid;
    end
  end

  always_ff @(posedge i_clk) begin
    logic [1:0] count;
    count = win_clear ? '0 : win_shift ? win_count - 1'b1 : win_count;
    if (win_shift) begin
      for (int unsigned slot = 0; slot < SLOTS - 1; slot++) begin
        win_px_r[slot]  <= win_px_r[slot+1];
        win_sum_r[slot] <= win_sum_r[slot+1];
      end
    end
    if (win_take) begin
      win_px_r[count] <= pre_px_r.px;
      for (int unsigned lane = 0; lane < IN_LANES; lane++) begin
        for (int unsigned chan = 0; chan < CHANS; chan++) begin
          win_sum_r[count][lane][chan] <= pre_sum_r[lane][chan] +
              (win_clear ? '0 : next_base_r[chan]);
        end
      end
    end
  end

  // Stage 1 registers: selected pixels
  logic                                      s1_valid_r;
  logic                                      s1_start_r;
  logic [    PX_W-1:0]                       s1_start_px_r;
  logic [   WGT_W-1:0]                       s1_start_wn_r;
  logic [   LANES-1:0]                       s1_lane_r;
  logic [   LANES-1:0]                       s1_single_r;
  logic [   LANES-1:0][ PX_W-1:0]            s1_px_r;
  logic [   LANES-1:0][CHANS-1:0][SUM_W-1:0] s1_sum_r;
  logic [   LANES-1:0][WGT_W-1:0]            s1_f_r;
  logic [   LANES-1:0][WGT_W-1:0]            s1_wn_r;
  logic                                      s1_emit_r;
  logic [         2:0]                       s1_n_r;
  logic                                      s1_eol_r;
  logic                                      s1_eot_r;
  logic [  DOWN_W-1:0]                       s1_down_r;
  logic [FACTOR_W-1:0]                       s1_factor_r;
  logic                                      s1_quarter_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_emit_r  <= 1'b0;
    end else begin
      s1_valid_r <= take_start || take_lane != '0 || group_complete;
      s1_emit_r  <= s0_emit;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_start_r    <= take_start;
    s1_start_px_r <= gen_start_pix ? win_px_r[0][0] : '0;
    s1_start_wn_r <= frag_weight(gen_start_wn, gain);
    s1_lane_r     <= take_lane;
    s1_single_r   <= gen_single;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      s1_f_r[lane]  <= frag_weight(gen_f[lane], gain);
      s1_wn_r[lane] <= frag_weight(gen_wn[lane], gain);
    end
    s1_n_r       <= gen_n;
    s1_eol_r     <= gen_row_end;
    s1_eot_r     <= gen_tile_end;
    s1_down_r    <= down;
    s1_factor_r  <= factor;
    s1_quarter_r <= v_quarter;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      index_t k;
      logic [1:0] slot;
      logic [2:0] pos;
      k = gen_k[lane];
      slot = 2'(POS_INT_W'(k >>> 3) - POS_INT_W'(win_beat_r));
      pos = k[2:0];
      if (k < 0) begin
        s1_px_r[lane]  <= '0;
        s1_sum_r[lane] <= '0;
      end else begin
        s1_px_r[lane]  <= win_px_r[slot][pos];
        s1_sum_r[lane] <= win_sum_r[slot][pos];
      end
    end
  end

  // Stage 2: fragments of the pixel at each boundary, (p * w) >> (3 + d). The products
  // p * w come from the multiplier bank, slot (lane * 4 + chan) * 2 for the right fragment
  // and one more for the next, then slot 32 + chan for the row start.
  localparam int unsigned START_SLOT = 2 * LANES * CHANS;

  always_comb begin
    for (int unsigned chan = 0; chan < CHANS; chan++) begin
      o_mul_coef[START_SLOT+chan]   = COEF_W'(s1_start_wn_r);
      o_mul_sample[START_SLOT+chan] = s1_start_px_r[chan*CHAN_W+:CHAN_W];
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        o_mul_coef[(lane*CHANS+chan)*2]     = COEF_W'(s1_f_r[lane]);
        o_mul_coef[(lane*CHANS+chan)*2+1]   = COEF_W'(s1_wn_r[lane]);
        o_mul_sample[(lane*CHANS+chan)*2]   = s1_px_r[lane][chan*CHAN_W+:CHAN_W];
        o_mul_sample[(lane*CHANS+chan)*2+1] = s1_px_r[lane][chan*CHAN_W+:CHAN_W];
      end
    end
  end

  logic                                         s2_valid_r;
  logic                                         s2_start_r;
  parts_t                                       s2_start_next;
  sums_t                                        s2_start_sum_r;
  logic   [   LANES-1:0]                        s2_lane_r;
  logic   [   LANES-1:0]                        s2_single_r;
  logic   [   LANES-1:0][CHANS-1:0][ SUM_W-1:0] s2_sum_r;
  logic   [   LANES-1:0][CHANS-1:0][ SUM_W-1:0] s2_sum_next_r;
  logic   [   LANES-1:0][CHANS-1:0][PART_W-1:0] s2_right;
  logic   [   LANES-1:0][CHANS-1:0][PART_W-1:0] s2_next;
  logic                                         s2_emit_r;
  logic   [         2:0]                        s2_n_r;
  logic                                         s2_eol_r;
  logic                                         s2_eot_r;
  logic   [  DOWN_W-1:0]                        s2_down_r;
  logic   [FACTOR_W-1:0]                        s2_factor_r;
  logic                                         s2_quarter_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s2_emit_r  <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
      s2_emit_r  <= s1_emit_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_start_r <= s1_start_r;
    s2_lane_r  <= s1_lane_r;
    for (int unsigned chan = 0; chan < CHANS; chan++) begin
      s2_start_sum_r[chan] <= SUM_W'(s1_start_px_r[chan*CHAN_W+:CHAN_W]);
    end
    s2_single_r  <= s1_single_r;
    s2_n_r       <= s1_n_r;
    s2_eol_r     <= s1_eol_r;
    s2_eot_r     <= s1_eot_r;
    s2_down_r    <= s1_down_r;
    s2_factor_r  <= s1_factor_r;
    s2_quarter_r <= s1_quarter_r;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned chan = 0; chan < CHANS; chan++) begin
        logic [CHAN_W-1:0] p;
        p = s1_px_r[lane][chan*CHAN_W+:CHAN_W];
        s2_sum_r[lane][chan]      <= s1_sum_r[lane][chan];
        s2_sum_next_r[lane][chan] <= s1_sum_r[lane][chan] + SUM_W'(p);
      end
    end
  end

  // Stage 3: output accumulators. The previous boundary is the lane below, or the
  // last boundary of an earlier cycle.
  parts_t                                      carry_next_r;
  sums_t                                       carry_sum_r;
  logic                                        s3_valid_r;
  logic   [   LANES-1:0]                       s3_out_r;
  logic   [   LANES-1:0][CHANS-1:0][ACC_W-1:0] s3_acc_r;
  logic                                        s3_emit_r;
  logic   [         2:0]                       s3_n_r;
  logic                                        s3_eol_r;
  logic                                        s3_eot_r;
  logic   [FACTOR_W-1:0]                       s3_factor_r;
  logic                                        s3_quarter_r;
  logic   [   LANES-1:0][CHANS-1:0][ACC_W-1:0] s2_acc;
  logic   [   LANES-1:0][CHANS-1:0][ACC_W+1:0] s2_acc_wide;
  parts_t                                      s2_last_next;
  sums_t                                       s2_last_sum;

  always_comb begin
    for (int unsigned chan = 0; chan < CHANS; chan++) begin
      s2_start_next[chan] = frag_part(i_mul_prod[START_SLOT+chan][FRAG_PROD_W-1:0], s2_down_r);
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        s2_right[lane][chan] =
            frag_part(i_mul_prod[(lane*CHANS+chan)*2][FRAG_PROD_W-1:0], s2_down_r);
        s2_next[lane][chan] =
            frag_part(i_mul_prod[(lane*CHANS+chan)*2+1][FRAG_PROD_W-1:0], s2_down_r);
      end
    end
  end

  always_comb begin
    parts_t prev_next;
    sums_t  prev_sum;
    prev_next = s2_start_r ? s2_start_next : carry_next_r;
    prev_sum  = s2_start_r ? s2_start_sum_r : carry_sum_r;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned chan = 0; chan < CHANS; chan++) begin
        logic [SUM_W-1:0] middle;
        middle = s2_sum_r[lane][chan] - prev_sum[chan];
        s2_acc_wide[lane][chan] = (ACC_W + 2)'(prev_next[chan]) +
            ((ACC_W + 2)'(middle) << (ACC_FRAC_W - 32'(s2_down_r))) +
            (ACC_W + 2)'(s2_right[lane][chan]);
        s2_acc[lane][chan] = s2_single_r[lane] ? ACC_W'(prev_next[chan]) :
            s2_acc_wide[lane][chan][ACC_W-1:0];
      end
      if (s2_lane_r[lane]) begin
        prev_next = s2_next[lane];
        prev_sum  = s2_sum_next_r[lane];
      end
    end
    s2_last_next = prev_next;
    s2_last_sum  = prev_sum;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      carry_next_r <= '0;
      carry_sum_r  <= '0;
      s3_valid_r   <= 1'b0;
      s3_emit_r    <= 1'b0;
    end else begin
      if (s2_valid_r) begin
        carry_next_r <= s2_last_next;
        carry_sum_r  <= s2_last_sum;
      end
      s3_valid_r <= s2_valid_r;
      s3_emit_r  <= s2_emit_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s3_out_r <= s2_lane_r;
    s3_acc_r <= s2_acc;
    s3_n_r <= s2_n_r;
    s3_eol_r <= s2_eol_r;
    s3_eot_r <= s2_eot_r;
    s3_factor_r <= s2_factor_r;
    s3_quarter_r <= s2_quarter_r;
  end

  // Stage 4: normalize by the inverse step and round
  logic                   s4_valid_r;
  logic       [LANES-1:0] s4_out_r;
  itb_qargb_t [LANES-1:0] area_px;
  logic                   s4_emit_r;
  logic       [      2:0] s4_n_r;
  logic                   s4_eol_r;
  logic                   s4_eot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r <= 1'b0;
      s4_emit_r  <= 1'b0;
    end else begin
      s4_valid_r <= s3_valid_r;
      s4_emit_r  <= s3_emit_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s4_out_r <= s3_out_r;
    s4_n_r   <= s3_n_r;
    s4_eol_r <= s3_eol_r;
    s4_eot_r <= s3_eot_r;
  end

  itb_scale_round u_round (
      .i_clk    (i_clk),
      .i_load   (s3_valid_r),
      .i_quarter(s3_quarter_r),
      .i_acc    (s3_acc_r),
      .i_factor (s3_factor_r),
      .o_px     (area_px)
  );

  // Bypass: each input beat leaves as two halves
  logic                      byp_run;
  logic                      byp_half_r;
  logic                      byp_go;
  logic                      byp_upper;
  logic      [TILEDIM_W-1:0] byp_row_r;
  itb_qpx4_t                 byp_px;
  logic                      byp_last_row;

  assign byp_run = (state_r == H_RUN) && cmd_r.h_bypass;
  assign out_quiet = !(s1_emit_r || s2_emit_r || s3_emit_r || s4_emit_r);
  assign byp_go = byp_run && pre_valid_r && credit_ok && out_quiet;
  assign byp_upper = byp_half_r;
  assign byp_last_row = (byp_row_r == cmd_r.in_h - 1'b1);

  always_comb begin
    logic last_half;
    last_half = byp_upper || (pre_px_r.n <= 4'(LANES));
    byp_take  = byp_go && last_half;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic [2:0] src;
      src = {byp_upper, 2'(lane)};
      byp_px.px[lane] = v_quarter ? to_quarter(pre_px_r.px[src], pre_px_r.qoff[src]) :
          times_four(pre_px_r.px[src]);
    end
    byp_px.n = byp_upper ? 3'(pre_px_r.n - 4'(LANES)) :
        (pre_px_r.n >= 4'(LANES)) ? 3'(LANES) : 3'(pre_px_r.n);
    byp_px.eol = last_half && pre_px_r.eol;
    byp_px.eot = last_half && pre_px_r.eol && byp_last_row;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      byp_half_r <= 1'b0;
      byp_row_r  <= '0;
    end else begin
      if (byp_go) byp_half_r <= !byp_take;
      if (state_r == H_SETUP) begin
        byp_row_r <= '0;
      end else if (byp_take && pre_px_r.eol) begin
        byp_row_r <= byp_row_r + 1'b1;
      end
    end
  end

  assign tile_done = (byp_take && pre_px_r.eol && byp_last_row) || (group_complete && gen_tile_end);

  // Output queue
  logic out_idle;

  itb_scale_out #(
      .DEPTH (OUT_DEPTH),
      .LANE_W(QPX_W),
      .BEAT_T(itb_qpx4_t)
  ) u_out (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_claim   (s0_emit || byp_go),
      .o_credit  (credit_ok),
      .i_lane_en (byp_go ? '1 : s4_valid_r ? s4_out_r : '0),
      .i_lane_px (byp_go ? byp_px.px : area_px),
      .i_push    (s4_emit_r || byp_go),
      .i_n       (byp_go ? byp_px.n : s4_n_r),
      .i_eol     (byp_go ? byp_px.eol : s4_eol_r),
      .i_eot     (byp_go ? byp_px.eot : s4_eot_r),
      .o_px_valid(o_px_valid),
      .i_px_ready(i_px_ready),
      .o_px      (o_px),
      .o_idle    (out_idle)
  );

  assign o_idle = (state_r == H_IDLE) && out_idle;

`ifndef SYNTHESIS
  a_ready_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_px_ready == skid_ready);
  a_in_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_px_valid && !o_px_ready |=> i_px_valid && $stable(
      i_px
  ));
  a_full_input_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_px_valid |-> i_px.eol || i_px.n == 4'(IN_LANES));
  a_input_n_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_px_valid |-> i_px.n != '0 && i_px.n <= 4'(IN_LANES));
  a_one_pusher :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(s4_emit_r && byp_go));
  // Pixels received in the current row
  logic [TILEDIM_W-1:0] row_px_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_px_r <= '0;
    end else if (win_take) begin
      row_px_r <= pre_px_r.eol ? '0 : row_px_r + TILEDIM_W'(pre_px_r.n);
    end
  end

  a_row_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      win_take && pre_px_r.eol |-> row_px_r + TILEDIM_W'(pre_px_r.n) == cmd_r.in_w);
  for (genvar lane = 0; lane < LANES; lane++) begin : g_window_behind
    a_window_behind :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        proc_en && gen_valid_lanes[lane] && !done_r[lane] && $signed(
        gen_k[lane]
    ) >= 0 |-> POS_INT_W'($signed(
        gen_k[lane]
    ) >>> 3) >= POS_INT_W'(win_beat_r));
  end
  for (genvar lane = 0; lane < LANES; lane++) begin : g_acc_range
    for (genvar chan = 0; chan < CHANS; chan++) begin : g_chan
      a_acc_16bit :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          s2_valid_r && s2_lane_r[lane] && !s2_single_r[lane] |->
          s2_acc_wide[lane][chan] < (ACC_W + 2)'(1 << ACC_W));
    end
  end
`endif

endmodule
