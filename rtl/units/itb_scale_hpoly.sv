// Horizontal polyphase scaler, two outputs per clock. Each output needs eight neighbouring
// input pixels from a window of four input beats and one phase of the coefficient bank.
// Input pixels enter the window as quarter values. The 8 products per channel are summed
// in a three-level tree over three stages, and pairs of outputs are gathered into
// four-pixel beats, in quarter values when the vertical pass is polyphase too.
module itb_scale_hpoly
  import itb_pkg::*;
  import itb_scale_pkg::*;
#(
    localparam int unsigned TAPS    = 8,
    localparam int unsigned TAP_W   = 10,
    localparam int unsigned PHASE_W = 6,
    localparam int unsigned PAIR    = 2,
    localparam int unsigned MULS    = PAIR * 4 * TAPS,
    parameter  int unsigned PROD_W  = TAP_W + QCHAN_W
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    // Tile commands
    input  logic                                          i_cmd_valid,
    output logic                                          o_cmd_ready,
    input  itb_sccmd_t                                    i_cmd,
    input  logic                                          i_cmd_bank,
    // Input rows, eight pixels per beat
    input  logic                                          i_px_valid,
    output logic                                          o_px_ready,
    input  itb_px8_t                                      i_px,
    // Scaled rows, four pixels per beat
    output logic                                          o_px_valid,
    input  logic                                          i_px_ready,
    output itb_qpx4_t                                     o_px,
    // Coefficient reads, one phase per output
    output logic       [PAIR-1:0]                         o_coef_ren,
    output logic                                          o_coef_bank,
    output logic       [PAIR-1:0][PHASE_W-1:0]            o_coef_phase,
    input  logic       [PAIR-1:0][   TAPS-1:0][TAP_W-1:0] i_coef_taps,
    // Multiplier bank of the axis
    output logic       [MULS-1:0][  TAP_W-1:0]            o_mul_coef,
    output logic       [MULS-1:0][QCHAN_W-1:0]            o_mul_sample,
    input  logic       [MULS-1:0][ PROD_W-1:0]            i_mul_prod,
    // Nothing in flight
    output logic                                          o_idle
);

  localparam int unsigned LANES = 4;
  localparam int unsigned IN_LANES = 8;
  localparam int unsigned SLOTS = 4;
  localparam int unsigned WIN_PX = SLOTS * IN_LANES;
  localparam int unsigned SEL_PX = TAPS + PAIR;
  localparam int unsigned POS_INT_W = TILEDIM_W + 2;
  localparam int unsigned POS_W = POS_INT_W + FRAC_W;
  localparam int unsigned BEAT_IDX_W = POS_INT_W - 3;
  localparam int unsigned OUT_DEPTH = 8;

  typedef logic [POS_INT_W-1:0] index_t;

  // Sideband of one output pair
  typedef struct packed {
    logic       second;
    logic       upper;
    logic       emit;
    logic [2:0] n;
    logic       eol;
    logic       eot;
  } pair_info_t;

  // Tile command
  typedef enum logic [1:0] {
    P_IDLE,
    P_SETUP,
    P_RUN
  } pstate_e;

  pstate_e                state_r;
  // The vertical half of the command belongs to the vertical scaler.
  // verilator lint_off UNUSEDSIGNAL
  itb_sccmd_t             cmd_r;
  // verilator lint_on UNUSEDSIGNAL
  logic                   bank_r;
  logic                   quarter_r;
  logic       [POS_W-1:0] two_steps_r;
  logic       [POS_W-1:0] start1_r;

  assign o_cmd_ready = (state_r == P_IDLE);

  always_ff @(posedge i_clk) begin
    if (o_cmd_ready && i_cmd_valid) begin
      cmd_r  <= i_cmd;
      bank_r <= i_cmd_bank;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == P_SETUP) begin
      quarter_r   <= cmd_r.v.poly && !cmd_r.v_bypass;
      two_steps_r <= POS_W'(cmd_r.h.step) << 1;
      start1_r    <= POS_W'(cmd_r.h_phase) + POS_W'(cmd_r.h.step);
    end
  end

  // Input skid
  logic     in_valid;
  logic     in_ready;
  logic     skid_ready;
  // The tile end is counted from the command rather than taken from the beat.
  // verilator lint_off UNUSEDSIGNAL
  itb_px8_t in_px;
  // verilator lint_on UNUSEDSIGNAL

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

  // Output positions of the pair and the input window
  logic       [     POS_W-1:0]               pos0_r;
  logic       [     POS_W-1:0]               pos1_r;
  logic       [ TILEDIM_W-1:0]               out_x_r;
  logic       [ TILEDIM_W-1:0]               row_r;
  logic                                      row_issued_r;
  logic       [     SLOTS-1:0]               win_valid_r;
  itb_qargb_t [     SLOTS-1:0][IN_LANES-1:0] win_px_r;
  logic       [BEAT_IDX_W-1:0]               win_beat_r;
  logic                                      row_in_done_r;
  logic       [           2:0]               win_count;
  index_t                                    first_tap;
  index_t                                    second_tap;
  index_t                                    last_tap;
  logic                                      pair_second;
  logic                                      row_last_pair;
  logic                                      last_row;
  logic                                      data_ok;
  logic                                      near;
  logic                                      credit_ok;
  logic                                      issue;
  logic                                      win_shift;
  logic                                      row_done;
  logic                                      win_take;
  logic                                      run;

  assign run = (state_r == P_RUN);
  assign win_count = 3'(win_valid_r[0]) + 3'(win_valid_r[1]) + 3'(win_valid_r[2]) +
      3'(win_valid_r[3]);
  assign first_tap = pos0_r[POS_W-1:FRAC_W];
  assign second_tap = pos1_r[POS_W-1:FRAC_W];
  assign pair_second = (out_x_r + 1'b1) < cmd_r.out_w;
  assign last_tap = (pair_second ? second_tap : first_tap) + index_t'(TAPS - 1);
  assign row_last_pair = (out_x_r + TILEDIM_W'(PAIR)) >= cmd_r.out_w;
  assign last_row = (row_r == cmd_r.in_h - 1'b1);
  assign data_ok = 32'(last_tap >> 3) < 32'(win_beat_r) + 32'(win_count);
  assign near = 32'(first_tap >> 3) < 32'(win_beat_r) + 2;
  assign issue = run && !row_issued_r && data_ok && near && credit_ok;
  assign win_shift = run && !row_issued_r && win_valid_r[0] &&
      32'(first_tap >> 3) > 32'(win_beat_r);
  assign row_done = run && row_in_done_r && ((issue && row_last_pair) || row_issued_r);

  // A beat enters a free slot, is dropped once the row's outputs are issued, or opens
  // the next row in the cycle the window clears.
  always_comb begin
    logic [2:0] free_count;
    free_count = win_count - 3'(win_shift);
    win_take   = 1'b0;
    if (run && in_valid) begin
      if (row_done) win_take = !last_row;
      else if (!row_in_done_r) win_take = row_issued_r || (free_count < 3'(SLOTS));
    end
  end

  assign in_ready = win_take;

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
      state_r       <= P_IDLE;
      win_valid_r   <= '0;
      row_in_done_r <= 1'b0;
      row_issued_r  <= 1'b0;
    end else begin
      logic [SLOTS-1:0] valid;
      valid = win_valid_r;
      case (state_r)
        P_IDLE:  if (i_cmd_valid) state_r <= P_SETUP;
        P_SETUP: state_r <= P_RUN;
        P_RUN:   if (row_done && last_row) state_r <= P_IDLE;
        default: state_r <= P_IDLE;
      endcase
      if (state_r == P_SETUP || row_done) begin
        valid = '0;
        row_issued_r  <= 1'b0;
        row_in_done_r <= 1'b0;
      end else begin
        if (win_shift) valid = {1'b0, valid[SLOTS-1:1]};
        if (issue && row_last_pair) row_issued_r <= 1'b1;
      end
      if (win_take) begin
        row_in_done_r <= in_px.eol;
        if (row_done || !row_issued_r) valid[2'($countones(valid))] = 1'b1;
      end
      win_valid_r <= valid;
    end
  end

  // Positions of the next pair
  logic [POS_W-1:0] pos0_nxt;
  logic [POS_W-1:0] pos1_nxt;

  always_comb begin
    pos0_nxt = pos0_r;
    pos1_nxt = pos1_r;
    if (state_r == P_SETUP || row_done) begin
      pos0_nxt = POS_W'(cmd_r.h_phase);
      pos1_nxt = (state_r == P_SETUP) ? POS_W'(cmd_r.h_phase) + POS_W'(cmd_r.h.step) : start1_r;
    end else if (issue) begin
      pos0_nxt = pos0_r + two_steps_r;
      pos1_nxt = pos1_r + two_steps_r;
    end
  end

  always_ff @(posedge i_clk) begin
    logic [1:0] fill_slot;
    fill_slot = (state_r == P_SETUP || row_done) ? '0 : 2'(win_count - 3'(win_shift));
    pos0_r <= pos0_nxt;
    pos1_r <= pos1_nxt;
    if (state_r == P_SETUP || row_done) begin
      win_beat_r <= '0;
      out_x_r    <= '0;
    end else begin
      if (win_shift) begin
        win_beat_r <= win_beat_r + 1'b1;
        for (int unsigned slot = 0; slot < SLOTS - 1; slot++) win_px_r[slot] <= win_px_r[slot+1];
      end
      if (issue) out_x_r <= out_x_r + TILEDIM_W'(PAIR);
    end
    if (win_take && (row_done || !row_issued_r)) begin
      for (int unsigned lane = 0; lane < IN_LANES; lane++) begin
        win_px_r[fill_slot][lane] <= to_quarter(in_px.px[lane], in_px.qoff[lane]);
      end
    end
    if (state_r == P_SETUP) row_r <= '0;
    else if (row_done) row_r <= row_r + 1'b1;
  end

  // Stage 0: taps and coefficient reads
  itb_qargb_t [SEL_PX-1:0] sel_px;
  logic       [       3:0] offset;
  logic       [       1:0] spread;
  pair_info_t              issue_info;

  always_comb begin
    itb_qargb_t [WIN_PX-1:0] flat;
    flat   = win_px_r;
    offset = 4'(first_tap - (index_t'(win_beat_r) << 3));
    spread = 2'(second_tap - first_tap);
    for (int unsigned px = 0; px < SEL_PX; px++) sel_px[px] = flat[32'(offset)+px];
    issue_info.second = pair_second;
    issue_info.upper = out_x_r[1];
    issue_info.emit = out_x_r[1] || row_last_pair;
    issue_info.n      = row_last_pair ? 3'(((cmd_r.out_w - 1'b1) & TILEDIM_W'(LANES - 1)) + 1'b1) :
        3'(LANES);
    issue_info.eol = row_last_pair;
    issue_info.eot = row_last_pair && last_row;
  end

  // The coefficients of a pair are read a clock ahead, at the positions the pair will
  // hold, and registered in stage 1 beside its pixels. The RAM macro's clock to output
  // and the multiply together do not fit in one clock.
  assign o_coef_ren      = {PAIR{state_r == P_SETUP || run}};
  assign o_coef_bank     = bank_r;
  assign o_coef_phase[0] = pos0_nxt[FRAC_W-1-:PHASE_W];
  assign o_coef_phase[1] = pos1_nxt[FRAC_W-1-:PHASE_W];

  // Stage 1: pixels and coefficients of every tap
  logic                                       p1_valid_r;
  pair_info_t                                 p1_info_r;
  logic                                       p1_quarter_r;
  itb_qargb_t [PAIR-1:0][TAPS-1:0]            p1_px_r;
  logic       [PAIR-1:0][TAPS-1:0][TAP_W-1:0] p1_coef_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) p1_valid_r <= 1'b0;
    else p1_valid_r <= issue;
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      p1_info_r    <= issue_info;
      p1_quarter_r <= quarter_r;
    end
  end

  // The tap registers load every clock, because an enable from the issue decision on
  // all 640 of them costs a buffer tree on the slowest control net. Only a valid pair
  // is multiplied.
  always_ff @(posedge i_clk) begin
    for (int unsigned tap = 0; tap < TAPS; tap++) begin
      p1_px_r[0][tap] <= sel_px[tap];
      p1_px_r[1][tap] <= sel_px[32'(spread)+tap];
    end
    p1_coef_r <= i_coef_taps;
  end

  // Stages 2 to 5: products and adder tree
  logic                  p5_valid_r;
  pair_info_t            p5_info_r;
  itb_qargb_t [PAIR-1:0] p5_px_r;

  itb_scale_fir #(
      .OUTS  (PAIR),
      .TAPS  (TAPS),
      .TAP_W (TAP_W),
      .PROD_W(PROD_W),
      .INFO_T(pair_info_t)
  ) u_fir (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(p1_valid_r),
      .i_info (p1_info_r),
      .i_quarter(p1_quarter_r),
      .i_px   (p1_px_r),
      .i_coef (p1_coef_r),
      .o_mul_coef  (o_mul_coef),
      .o_mul_sample(o_mul_sample),
      .i_mul_prod  (i_mul_prod),
      .o_valid(p5_valid_r),
      .o_info (p5_info_r),
      .o_px   (p5_px_r)
  );

  // Output beats
  logic [LANES-1:0] lane_en;
  logic             out_idle;

  always_comb begin
    lane_en = '0;
    if (p5_valid_r) begin
      lane_en[2*32'(p5_info_r.upper)]   = 1'b1;
      lane_en[2*32'(p5_info_r.upper)+1] = p5_info_r.second;
    end
  end

  itb_scale_out #(
      .DEPTH (OUT_DEPTH),
      .LANE_W(QPX_W),
      .BEAT_T(itb_qpx4_t)
  ) u_out (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_claim   (issue && issue_info.emit),
      .o_credit  (credit_ok),
      .i_lane_en (lane_en),
      .i_lane_px ({p5_px_r, p5_px_r}),
      .i_push    (p5_valid_r && p5_info_r.emit),
      .i_n       (p5_info_r.n),
      .i_eol     (p5_info_r.eol),
      .i_eot     (p5_info_r.eot),
      .o_px_valid(o_px_valid),
      .i_px_ready(i_px_ready),
      .o_px      (o_px),
      .o_idle    (out_idle)
  );

  assign o_idle = (state_r == P_IDLE) && out_idle;

`ifndef SYNTHESIS
  a_ready_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_px_ready == skid_ready);
  a_window_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      run && !row_issued_r && win_valid_r[0] |-> 32'(first_tap >> 3) >= 32'(win_beat_r));
  a_taps_inside_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue |-> 32'(last_tap) < 32'(cmd_r.in_w));
  a_row_has_taps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      run && !row_issued_r && row_in_done_r |-> data_ok);
  a_in_n_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_valid |-> in_px.n != '0 && in_px.n <= 4'(IN_LANES));
`endif

endmodule
