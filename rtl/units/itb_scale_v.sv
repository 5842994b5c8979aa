// Vertical area scaler. Each input row becomes one or more passes over the output
// columns, and per column a line buffer keeps the accumulator of the output row that is
// still open. A row that closes an output row also opens the next one with its
// remainder. When upscaling, the rows that fit inside one input row replay that row from
// a second line buffer, one pass per output row. The buffers sit outside, shared with the
// polyphase engine.
module itb_scale_v
  import itb_pkg::*, itb_scale_pkg::*;
#(
    localparam int unsigned MULS   = 32,
    parameter  int unsigned COEF_W = 12,
    localparam int unsigned PROD_W = COEF_W + CHAN_W
) (
    input  logic                                                 i_clk,
    input  logic                                                 i_rst_n,
    // Tile commands
    input  logic                                                 i_cmd_valid,
    output logic                                                 o_cmd_ready,
    input  itb_sccmd_t                                           i_cmd,
    // Horizontally scaled rows
    input  logic                                                 i_px_valid,
    output logic                                                 o_px_ready,
    input  itb_px4_t                                             i_px,
    // Output rows
    output logic                                                 o_px_valid,
    input  logic                                                 i_px_ready,
    output itb_px4_t                                             o_px,
    // Accumulator and replay row buffers
    output logic                                                 o_acc_wen,
    output logic       [$clog2(V_ROW_MAX_W / 4)-1:0]             o_acc_waddr,
    output logic       [                 4*4*16-1:0]             o_acc_wdata,
    output logic                                                 o_acc_ren,
    output logic       [$clog2(V_ROW_MAX_W / 4)-1:0]             o_acc_raddr,
    input  logic       [                 4*4*16-1:0]             i_acc_rdata,
    output logic                                                 o_row_wen,
    output logic       [$clog2(V_ROW_MAX_W / 4)-1:0]             o_row_waddr,
    output logic       [                 4*PX_W-1:0]             o_row_wdata,
    output logic                                                 o_row_ren,
    output logic       [$clog2(V_ROW_MAX_W / 4)-1:0]             o_row_raddr,
    input  logic       [                 4*PX_W-1:0]             i_row_rdata,
    // Multiplier bank of the axis
    output logic       [                   MULS-1:0][COEF_W-1:0] o_mul_coef,
    output logic       [                   MULS-1:0][CHAN_W-1:0] o_mul_sample,
    input  logic       [                   MULS-1:0][PROD_W-1:0] i_mul_prod,
    // Nothing in flight
    output logic                                                 o_idle
);

  localparam int unsigned LANES = 4;
  localparam int unsigned CHANS = 4;
  localparam int unsigned COLS = V_ROW_MAX_W / LANES;
  localparam int unsigned COL_W = $clog2(COLS);
  localparam int unsigned POS_INT_W = TILEDIM_W + 2;
  localparam int unsigned POS_W = POS_INT_W + FRAC_W;
  localparam int unsigned ACC_WORD_W = LANES * CHANS * ACC_W;
  localparam int unsigned ROW_WORD_W = LANES * PX_W;
  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned PASS_DEPTH = 4;
  localparam logic [FRAG_W-1:0] FRAG_ONE = FRAG_W'(1) << FRAC_W;

  typedef logic [LANES-1:0][CHANS-1:0][ACC_W-1:0] accs_t;

  // One pass over the columns of the tile
  typedef struct packed {
    logic                stream;
    logic                bypass;
    logic                emit;
    logic                from_ram;
    logic [FRAG_W-1:0]   w_emit;
    logic                write;
    logic                write_tail;
    logic [FRAG_W-1:0]   w_tail;
    logic                store_row;
    logic                eot;
    logic [COL_W-1:0]    last_col;
    logic [2:0]          last_n;
    logic [DOWN_W-1:0]   down;
    logic [GAIN_W-1:0]   gain;
    logic [FACTOR_W-1:0] factor;
  } pass_t;

  // Tile command
  typedef enum logic [1:0] {
    V_IDLE,
    V_SETUP,
    V_RUN
  } vstate_e;

  vstate_e                    state_r;
  // The horizontal half of the command belongs to the horizontal scaler.
  // verilator lint_off UNUSEDSIGNAL
  itb_sccmd_t                 cmd_r;
  // verilator lint_on UNUSEDSIGNAL
  logic       [POS_INT_W-1:0] row_r;
  logic       [TILEDIM_W-1:0] out_row_r;
  logic                       replay_r;
  logic       [    POS_W-1:0] lo_r;
  logic       [    POS_W-1:0] hi_r;
  logic       [    POS_W-1:0] hi2_r;
  logic                       gen_fire;
  logic                       gen_row_next;
  logic                       gen_last_row;
  logic                       pass_fifo_ready;
  pass_t                      gen_pass;

  assign o_cmd_ready = (state_r == V_IDLE);

  always_ff @(posedge i_clk) begin
    if (o_cmd_ready && i_cmd_valid) cmd_r <= i_cmd;
  end

  logic [  DOWN_W-1:0] down;
  logic [  GAIN_W-1:0] gain;
  logic [FACTOR_W-1:0] factor;

  itb_scale_norm u_norm (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_load  (state_r == V_SETUP && !cmd_r.v_bypass),
      .i_step  (cmd_r.v.step),
      .i_inv   (cmd_r.v.inv),
      .o_down  (down),
      .o_gain  (gain),
      .o_factor(factor)
  );

  // Pass generator. Positions are in input rows with 24 fraction bits: lo and hi are
  // the edges of the open output row and hi2 is the end of the one after it.
  logic [POS_INT_W-1:0] row_next;
  logic [POS_INT_W-1:0] lo_whole;
  logic [POS_INT_W-1:0] hi_whole;
  logic [POS_INT_W-1:0] hi2_whole;
  logic                 hi_inside;
  logic                 hi2_inside;
  logic                 from_ram;
  logic                 outputs_left;
  logic                 more_outputs;
  logic                 another;
  logic [   FRAG_W-1:0] hi_minus_row;
  logic [   FRAG_W-1:0] row_end_minus_hi;
  logic [   FRAG_W-1:0] row_end_minus_lo;
  logic [   FRAG_W-1:0] step_frag;

  assign row_next = row_r + 1'b1;
  assign lo_whole = lo_r[POS_W-1:FRAC_W];
  assign hi_whole = hi_r[POS_W-1:FRAC_W];
  assign hi2_whole = hi2_r[POS_W-1:FRAC_W];
  assign hi_inside = (hi_whole < row_next) || (hi_whole == row_next && hi_r[FRAC_W-1:0] == '0);
  assign hi2_inside = (hi2_whole < row_next) || (hi2_whole == row_next && hi2_r[FRAC_W-1:0] == '0);
  assign from_ram = lo_whole < row_r;
  assign outputs_left = out_row_r < cmd_r.out_h;
  assign more_outputs = (out_row_r + 1'b1) < cmd_r.out_h;
  assign another = more_outputs && hi2_inside;
  assign step_frag = FRAG_W'(cmd_r.v.step);

  // Only the low bits matter because each of these differences lies in [0, 1].
  assign hi_minus_row = {hi_r[FRAC_W], hi_r[FRAC_W-1:0]} - {row_r[0], FRAC_W'(0)};
  assign row_end_minus_hi = {row_next[0], FRAC_W'(0)} - {hi_r[FRAC_W], hi_r[FRAC_W-1:0]};
  assign row_end_minus_lo = {row_next[0], FRAC_W'(0)} - {lo_r[FRAC_W], lo_r[FRAC_W-1:0]};

  always_comb begin
    logic closes;
    gen_pass          = '0;
    gen_pass.last_col = COL_W'((cmd_r.out_w - 1'b1) >> 2);
    gen_pass.last_n   = 3'(((cmd_r.out_w - 1'b1) & TILEDIM_W'(LANES - 1)) + 1'b1);
    gen_pass.down     = down;
    gen_pass.gain     = gain;
    gen_pass.factor   = factor;
    gen_pass.eot      = (out_row_r == cmd_r.out_h - 1'b1);
    closes            = 1'b0;
    gen_row_next      = 1'b1;
    if (cmd_r.v_bypass) begin
      gen_pass.stream = 1'b1;
      gen_pass.bypass = 1'b1;
      gen_pass.emit   = 1'b1;
      gen_pass.eot    = (row_r == POS_INT_W'(cmd_r.in_h) - 1'b1);
    end else if (!outputs_left) begin
      gen_pass.stream = 1'b1;
    end else if (replay_r) begin
      closes          = 1'b1;
      gen_pass.emit   = 1'b1;
      gen_pass.w_emit = step_frag;
    end else if (hi_inside) begin
      closes             = 1'b1;
      gen_pass.stream    = 1'b1;
      gen_pass.emit      = 1'b1;
      gen_pass.from_ram  = from_ram;
      gen_pass.w_emit    = from_ram ? hi_minus_row : step_frag;
      gen_pass.store_row = another;
    end else begin
      gen_pass.stream = 1'b1;
      gen_pass.from_ram = from_ram;
      gen_pass.w_emit = from_ram ? FRAG_ONE : row_end_minus_lo;
      gen_pass.write = 1'b1;
    end
    if (closes) begin
      gen_row_next        = !another;
      gen_pass.write      = !another && more_outputs;
      gen_pass.write_tail = 1'b1;
      gen_pass.w_tail     = row_end_minus_hi;
    end
  end

  assign gen_fire = (state_r == V_RUN) && pass_fifo_ready;
  assign gen_last_row = (row_r == POS_INT_W'(cmd_r.in_h) - 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= V_IDLE;
      row_r     <= '0;
      out_row_r <= '0;
      replay_r  <= 1'b0;
    end else begin
      case (state_r)
        V_IDLE: begin
          if (i_cmd_valid) state_r <= V_SETUP;
          row_r     <= '0;
          out_row_r <= '0;
          replay_r  <= 1'b0;
        end
        V_SETUP: state_r <= V_RUN;
        V_RUN: begin
          if (gen_fire) begin
            if (gen_pass.emit && !cmd_r.v_bypass) out_row_r <= out_row_r + 1'b1;
            replay_r <= !gen_row_next;
            if (gen_row_next) begin
              row_r <= row_next;
              if (gen_last_row) state_r <= V_IDLE;
            end
          end
        end
        default: state_r <= V_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == V_SETUP) begin
      lo_r  <= POS_W'(cmd_r.v_phase);
      hi_r  <= POS_W'(cmd_r.v_phase) + POS_W'(cmd_r.v.step);
      hi2_r <= POS_W'(cmd_r.v_phase) + (POS_W'(cmd_r.v.step) << 1);
    end else if (gen_fire && gen_pass.emit && !cmd_r.v_bypass) begin
      lo_r  <= hi_r;
      hi_r  <= hi2_r;
      hi2_r <= hi2_r + POS_W'(cmd_r.v.step);
    end
  end

  logic pass_valid;
  logic pass_pop;
  pass_t pass;

  // Occupancy is not needed; the ready output is enough.
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(PASS_DEPTH + 1)-1:0] pass_count;
  // verilator lint_on UNUSEDSIGNAL

  itb_fifo #(
      .T    (pass_t),
      .DEPTH(PASS_DEPTH)
  ) u_pass_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(gen_fire),
      .o_ready(pass_fifo_ready),
      .i_data (gen_pass),
      .o_valid(pass_valid),
      .i_ready(pass_pop),
      .o_data (pass),
      .o_count(pass_count)
  );

  // Column issue
  logic  [     COL_W-1:0] col_r;
  logic                   last_col;
  logic  [           2:0] beat_n;
  logic                   hazard;
  logic                   credit_ok;
  logic                   issue_ok;
  logic                   issue;

  logic                   v1_valid_r;
  logic  [     COL_W-1:0] v1_col_r;
  // The column count of a pass is used at issue only.
  // verilator lint_off UNUSEDSIGNAL
  pass_t                  v1_pass_r;
  // verilator lint_on UNUSEDSIGNAL
  logic                   v1_eol_r;
  logic                   v1_eot_r;
  logic  [           2:0] v1_n_r;
  logic  [ROW_WORD_W-1:0] v1_px_r;

  logic                   v2_valid_r;
  logic  [     COL_W-1:0] v2_col_r;
  logic                   v2_write_r;
  logic                   v2_write_tail_r;

  // A column still being written by the pass before is read only after its write.
  assign hazard = pass.from_ram &&
      ((v1_valid_r && v1_pass_r.write && v1_col_r == col_r) ||
       (v2_valid_r && v2_write_r && v2_col_r == col_r));
  assign issue_ok = pass_valid && !hazard && (!pass.emit || credit_ok);
  assign issue = issue_ok && (!pass.stream || i_px_valid);
  assign o_px_ready = issue_ok && pass.stream;
  assign pass_pop = issue && last_col;

  // A bypass row can be a whole slice, wider than the buffers, so it ends on the beat's own
  // row end and leaves the column count at zero.
  always_comb begin
    if (pass.bypass) begin
      last_col = i_px.eol;
      beat_n   = i_px.n;
    end else begin
      last_col = (col_r == pass.last_col);
      beat_n   = last_col ? pass.last_n : 3'(LANES);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      col_r <= '0;
    end else if (issue && !pass.bypass) begin
      col_r <= last_col ? '0 : col_r + 1'b1;
    end
  end

  // Line buffers: accumulators of the open output row, and the input row for replays
  logic [ACC_WORD_W-1:0] acc_rdata;
  logic [ACC_WORD_W-1:0] acc_wdata;
  logic [ROW_WORD_W-1:0] row_rdata;

  assign o_acc_wen   = v2_valid_r && v2_write_r;
  assign o_acc_waddr = v2_col_r;
  assign o_acc_wdata = acc_wdata;
  assign o_acc_ren   = issue && pass.from_ram;
  assign o_acc_raddr = col_r;
  assign acc_rdata   = i_acc_rdata;
  assign o_row_wen   = issue && pass.store_row;
  assign o_row_waddr = col_r;
  assign o_row_wdata = i_px.px;
  assign o_row_ren   = issue && !pass.stream;
  assign o_row_raddr = col_r;
  assign row_rdata   = i_row_rdata;

  // Stage 1: fragments of the row
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v1_valid_r <= 1'b0;
    end else begin
      v1_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      v1_col_r  <= col_r;
      v1_pass_r <= pass;
      v1_eol_r  <= last_col;
      v1_eot_r  <= last_col && pass.eot;
      v1_n_r    <= beat_n;
      v1_px_r   <= i_px.px;
    end
  end

  // Fragment weights. The parts (p * w) >> (3 + d) take their products from the multiplier
  // bank one clock later.
  logic [WGT_W-1:0] v1_w_emit_r;
  logic [WGT_W-1:0] v1_w_tail_r;

  always_ff @(posedge i_clk) begin
    if (issue) begin
      v1_w_emit_r <= frag_weight(pass.w_emit, pass.gain);
      v1_w_tail_r <= frag_weight(pass.w_tail, pass.gain);
    end
  end

  logic  [LANES-1:0][PX_W-1:0] v1_p;
  accs_t                       v1_acc_in;

  assign v1_p      = v1_pass_r.stream ? v1_px_r : row_rdata;
  assign v1_acc_in = v1_pass_r.from_ram ? accs_t'(acc_rdata) : '0;

  // Fragment products, slot (lane * 4 + chan) * 2 for the emitted part and one more for the tail
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned chan = 0; chan < CHANS; chan++) begin
        o_mul_coef[(lane*CHANS+chan)*2]     = COEF_W'(v1_w_emit_r);
        o_mul_coef[(lane*CHANS+chan)*2+1]   = COEF_W'(v1_w_tail_r);
        o_mul_sample[(lane*CHANS+chan)*2]   = v1_p[lane][chan*CHAN_W+:CHAN_W];
        o_mul_sample[(lane*CHANS+chan)*2+1] = v1_p[lane][chan*CHAN_W+:CHAN_W];
      end
    end
  end

  logic                           v2_emit_r;
  logic                           v2_bypass_r;
  logic                           v2_eol_r;
  logic                           v2_eot_r;
  logic  [         2:0]           v2_n_r;
  logic  [FACTOR_W-1:0]           v2_factor_r;
  logic  [   LANES-1:0][PX_W-1:0] v2_p_r;
  accs_t                          v2_acc_in_r;
  logic  [  DOWN_W-1:0]           v2_down_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v2_valid_r <= 1'b0;
      v2_write_r <= 1'b0;
    end else begin
      v2_valid_r <= v1_valid_r;
      v2_write_r <= v1_valid_r && v1_pass_r.write;
    end
  end

  always_ff @(posedge i_clk) begin
    if (v1_valid_r) begin
      v2_col_r        <= v1_col_r;
      v2_write_tail_r <= v1_pass_r.write_tail;
      v2_emit_r       <= v1_pass_r.emit;
      v2_bypass_r     <= v1_pass_r.bypass;
      v2_eol_r        <= v1_eol_r;
      v2_eot_r        <= v1_eot_r;
      v2_n_r          <= v1_n_r;
      v2_factor_r     <= v1_pass_r.factor;
      v2_p_r          <= v1_p;
      v2_acc_in_r     <= v1_acc_in;
      v2_down_r       <= v1_pass_r.down;
    end
  end

  // Stage 2: accumulate and write back
  accs_t                                 v2_acc;
  logic  [LANES-1:0][CHANS-1:0][ACC_W:0] v2_acc_wide;
  accs_t                                 v2_tail;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned chan = 0; chan < CHANS; chan++) begin
        v2_acc_wide[lane][chan] = (ACC_W + 1)'(v2_acc_in_r[lane][chan]) +
            (ACC_W + 1)'(frag_part(i_mul_prod[(lane*CHANS+chan)*2][FRAG_PROD_W-1:0], v2_down_r));
        v2_acc[lane][chan] = v2_acc_wide[lane][chan][ACC_W-1:0];
        v2_tail[lane][chan] =
            ACC_W'(frag_part(i_mul_prod[(lane*CHANS+chan)*2+1][FRAG_PROD_W-1:0], v2_down_r));
      end
    end
  end

  assign acc_wdata = v2_write_tail_r ? v2_tail : v2_acc;

  logic                           v3_valid_r;
  logic                           v3_bypass_r;
  logic                           v3_eol_r;
  logic                           v3_eot_r;
  logic  [         2:0]           v3_n_r;
  logic  [FACTOR_W-1:0]           v3_factor_r;
  logic  [   LANES-1:0][PX_W-1:0] v3_p_r;
  accs_t                          v3_acc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v3_valid_r <= 1'b0;
    end else begin
      v3_valid_r <= v2_valid_r && v2_emit_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (v2_valid_r && v2_emit_r) begin
      v3_bypass_r <= v2_bypass_r;
      v3_eol_r    <= v2_eol_r;
      v3_eot_r    <= v2_eot_r;
      v3_n_r      <= v2_n_r;
      v3_factor_r <= v2_factor_r;
      v3_p_r      <= v2_p_r;
      v3_acc_r    <= v2_acc;
    end
  end

  // Stage 3: normalize by the inverse step and round
  logic                             v4_valid_r;
  logic                             v4_bypass_r;
  logic                             v4_eol_r;
  logic                             v4_eot_r;
  logic       [      2:0]           v4_n_r;
  logic       [LANES-1:0][PX_W-1:0] v4_p_r;
  itb_qargb_t [LANES-1:0]           area_quarter;
  logic       [LANES-1:0][PX_W-1:0] area_px;
  logic       [LANES-1:0][PX_W-1:0] out_px;
  logic                             out_idle;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v4_valid_r <= 1'b0;
    end else begin
      v4_valid_r <= v3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (v3_valid_r) begin
      v4_bypass_r <= v3_bypass_r;
      v4_eol_r    <= v3_eol_r;
      v4_eot_r    <= v3_eot_r;
      v4_n_r      <= v3_n_r;
      v4_p_r      <= v3_p_r;
    end
  end

  itb_scale_round u_round (
      .i_clk    (i_clk),
      .i_load   (v3_valid_r),
      .i_quarter(1'b0),
      .i_acc    (v3_acc_r),
      .i_factor (v3_factor_r),
      .o_px     (area_quarter)
  );

  // The vertical pass ends in 8-bit components, so it never rounds to quarters.
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++)
    area_px[lane] = from_quarter(area_quarter[lane]);
  end

  assign out_px = v4_bypass_r ? v4_p_r : area_px;

  // Every beat is whole, so the stored beat is never read.
  itb_scale_out #(
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_claim   (issue && pass.emit),
      .o_credit  (credit_ok),
      .i_lane_en ('1),
      .i_lane_px (out_px),
      .i_push    (v4_valid_r),
      .i_n       (v4_n_r),
      .i_eol     (v4_eol_r),
      .i_eot     (v4_eot_r),
      .o_px_valid(o_px_valid),
      .i_px_ready(i_px_ready),
      .o_px      (o_px),
      .o_idle    (out_idle)
  );

  assign o_idle = (state_r == V_IDLE) && !pass_valid && out_idle;

`ifndef SYNTHESIS
  a_in_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_px_valid && !o_px_ready |=> i_px_valid && $stable(
      i_px
  ));
  a_out_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid && o_cmd_ready |-> i_cmd.out_w != '0 &&
          i_cmd.out_w <= TILEDIM_W'(i_cmd.v_bypass ? SLICE_MAX_W : V_ROW_MAX_W));
  a_row_lines_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && pass.stream && !pass.bypass |-> i_px.eol == last_col);
  a_input_n :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && pass.stream |-> i_px.n == beat_n && (i_px.n == 3'(LANES) || last_col));
  a_col_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pass_valid |-> 32'(col_r) <= 32'(pass.last_col) && 32'(pass.last_col) < COLS);
  a_rows_cover_outputs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      gen_fire && gen_row_next && gen_last_row && !cmd_r.v_bypass |->
      out_row_r + TILEDIM_W'(gen_pass.emit) == cmd_r.out_h);
  for (genvar lane = 0; lane < LANES; lane++) begin : g_acc_range
    for (genvar chan = 0; chan < CHANS; chan++) begin : g_chan
      a_acc_16bit :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          v2_valid_r |-> !v2_acc_wide[lane][chan][ACC_W]);
    end
  end
`endif

endmodule
