// Vertical polyphase scaler. Input row i goes to line buffer i mod 4. An output row whose
// last tap is row i is computed while row i streams in, from the three buffers before it
// and the stream. Further output rows with the same last tap replay all four buffers.
// Emitting passes take two clocks per column word (two pixels per clock), rows that only
// fill a buffer take one. Rows arrive and are kept as quarter values.
module itb_scale_vpoly
  import itb_pkg::*;
  import itb_scale_pkg::*;
#(
    localparam int unsigned TAPS    = 4,
    localparam int unsigned TAP_W   = 10,
    localparam int unsigned PHASE_W = 6,
    localparam int unsigned LANES   = 4,
    localparam int unsigned COLS    = V_ROW_MAX_W / LANES,
    localparam int unsigned COL_W   = $clog2(COLS),
    localparam int unsigned BUFS    = 4,
    localparam int unsigned BUF_W   = LANES * QPX_W,
    localparam int unsigned MULS    = 2 * 4 * TAPS,
    parameter  int unsigned PROD_W  = TAP_W + QCHAN_W
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    // Tile commands
    input  logic                                  i_cmd_valid,
    output logic                                  o_cmd_ready,
    input  itb_sccmd_t                            i_cmd,
    input  logic                                  i_cmd_bank,
    // Horizontally scaled rows
    input  logic                                  i_px_valid,
    output logic                                  o_px_ready,
    // The tile end is counted from the command rather than taken from the beat.
    // verilator lint_off UNUSEDSIGNAL
    input  itb_qpx4_t                             i_px,
    // verilator lint_on UNUSEDSIGNAL
    // Output rows
    output logic                                  o_px_valid,
    input  logic                                  i_px_ready,
    output itb_px4_t                              o_px,
    // Coefficient read, one phase per output row
    output logic                                  o_coef_ren,
    output logic                                  o_coef_bank,
    output logic       [PHASE_W-1:0]              o_coef_phase,
    input  logic       [   TAPS-1:0][  TAP_W-1:0] i_coef_taps,
    // Multiplier bank of the axis
    output logic       [   MULS-1:0][  TAP_W-1:0] o_mul_coef,
    output logic       [   MULS-1:0][QCHAN_W-1:0] o_mul_sample,
    input  logic       [   MULS-1:0][ PROD_W-1:0] i_mul_prod,
    // Line buffers
    output logic       [   BUFS-1:0]              o_buf_wen,
    output logic       [  COL_W-1:0]              o_buf_waddr,
    output logic       [  BUF_W-1:0]              o_buf_wdata,
    output logic                                  o_buf_ren,
    output logic       [  COL_W-1:0]              o_buf_raddr,
    input  logic       [   BUFS-1:0][  BUF_W-1:0] i_buf_rdata,
    // Nothing in flight
    output logic                                  o_idle
);

  localparam int unsigned HALF = 2;
  localparam int unsigned POS_INT_W = TILEDIM_W + 2;
  localparam int unsigned POS_W = POS_INT_W + FRAC_W;
  localparam int unsigned PASS_DEPTH = 2;
  localparam int unsigned OUT_DEPTH = 8;

  // One pass over the columns: a streamed row, an output row, or both
  typedef struct packed {
    logic                       stream;
    logic                       emit;
    logic [1:0]                 row_buf;
    logic [TAPS-1:0][TAP_W-1:0] coef;
    logic                       eot;
    logic [COL_W-1:0]           last_col;
    logic [2:0]                 last_n;
  } pass_t;

  // Tile command
  typedef enum logic [1:0] {
    G_IDLE,
    G_SETUP,
    G_READ,
    G_PUSH
  } gstate_e;

  gstate_e                    state_r;
  // The horizontal half of the command belongs to the horizontal scaler.
  // verilator lint_off UNUSEDSIGNAL
  itb_sccmd_t                 cmd_r;
  // verilator lint_on UNUSEDSIGNAL
  logic                       bank_r;
  logic       [    POS_W-1:0] pos_r;
  logic       [TILEDIM_W-1:0] row_r;
  logic       [TILEDIM_W-1:0] out_row_r;
  logic                       streamed_r;
  logic                       pass_fifo_ready;
  logic                       gen_push;
  pass_t                      gen_pass;

  assign o_cmd_ready = (state_r == G_IDLE);

  always_ff @(posedge i_clk) begin
    if (o_cmd_ready && i_cmd_valid) begin
      cmd_r  <= i_cmd;
      bank_r <= i_cmd_bank;
    end
  end

  // Pass generator. The output row at pos has its last tap on row floor(pos) + 3. A pass
  // reads the phase of that row in G_READ and is pushed with its taps in G_PUSH.
  logic [POS_INT_W-1:0] last_tap;
  logic                 outputs_left;
  logic                 out_here;
  logic                 last_row;

  assign last_tap     = pos_r[POS_W-1:FRAC_W] + POS_INT_W'(TAPS - 1);
  assign outputs_left = out_row_r < cmd_r.out_h;
  assign out_here     = outputs_left && (last_tap == POS_INT_W'(row_r));
  assign last_row     = (row_r == cmd_r.in_h - 1'b1);

  assign o_coef_ren   = (state_r == G_READ);
  assign o_coef_bank  = bank_r;
  assign o_coef_phase = pos_r[FRAC_W-1-:PHASE_W];

  always_comb begin
    gen_pass          = '0;
    gen_pass.stream   = !streamed_r;
    gen_pass.emit     = out_here;
    gen_pass.row_buf  = row_r[1:0];
    gen_pass.coef     = i_coef_taps;
    gen_pass.eot      = out_row_r == cmd_r.out_h - 1'b1;
    gen_pass.last_col = COL_W'((cmd_r.out_w - 1'b1) >> 2);
    gen_pass.last_n   = 3'(((cmd_r.out_w - 1'b1) & TILEDIM_W'(LANES - 1)) + 1'b1);
  end

  // A row with no output left only advances once it is streamed.
  assign gen_push = (state_r == G_PUSH) && pass_fifo_ready && (out_here || !streamed_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= G_IDLE;
    end else begin
      case (state_r)
        G_IDLE:  if (i_cmd_valid) state_r <= G_SETUP;
        G_SETUP: state_r <= G_READ;
        G_READ:  state_r <= G_PUSH;
        G_PUSH: begin
          if (gen_push || (streamed_r && !out_here)) begin
            if (!out_here && last_row) state_r <= G_IDLE;
            else state_r <= G_READ;
          end
        end
        default: state_r <= G_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == G_SETUP) begin
      pos_r      <= POS_W'(cmd_r.v_phase);
      row_r      <= '0;
      out_row_r  <= '0;
      streamed_r <= 1'b0;
    end else if (state_r == G_PUSH) begin
      if (gen_push && out_here) begin
        pos_r      <= pos_r + POS_W'(cmd_r.v.step);
        out_row_r  <= out_row_r + 1'b1;
        streamed_r <= 1'b1;
      end else if (!out_here && (gen_push || streamed_r)) begin
        row_r      <= row_r + 1'b1;
        streamed_r <= 1'b0;
      end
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
      .i_valid(gen_push),
      .o_ready(pass_fifo_ready),
      .i_data (gen_pass),
      .o_valid(pass_valid),
      .i_ready(pass_pop),
      .o_data (pass),
      .o_count(pass_count)
  );

  // Column issue, two halves per column word when emitting
  logic [COL_W-1:0] col_r;
  logic             half_r;
  logic             last_col;
  logic             last_half;
  logic             credit_ok;
  logic             issue;
  logic             take;
  logic             emit_beat;

  assign last_col   = (col_r == pass.last_col);
  assign last_half  = !pass.emit || half_r || (last_col && pass.last_n <= 3'(HALF));
  assign emit_beat  = pass.emit && last_half;
  assign issue      = pass_valid && (!pass.stream || i_px_valid) && (!emit_beat || credit_ok);
  assign take       = issue && pass.stream && last_half;
  assign o_px_ready = take;
  assign pass_pop   = issue && last_half && last_col;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      col_r  <= '0;
      half_r <= 1'b0;
    end else if (issue) begin
      half_r <= !last_half;
      if (last_half) col_r <= last_col ? '0 : col_r + 1'b1;
    end
  end

  always_comb begin
    for (int unsigned buffer = 0; buffer < BUFS; buffer++) begin
      o_buf_wen[buffer] = take && (pass.row_buf == 2'(buffer));
    end
  end

  assign o_buf_waddr = col_r;
  assign o_buf_wdata = i_px.px;
  assign o_buf_ren   = issue && pass.emit;
  assign o_buf_raddr = col_r;

  // Stage 1: taps of the two pixels of this half. Tap k lies in row (last - 3 + k), which
  // is buffer (row_buf + 1 + k) mod 4, and the last tap of a streamed pass is the stream.
  logic                              v1_valid_r;
  logic                              v1_half_r;
  logic                              v1_stream_r;
  logic       [      1:0]            v1_row_buf_r;
  logic       [ TAPS-1:0][TAP_W-1:0] v1_coef_r;
  itb_qargb_t [LANES-1:0]            v1_stream_px_r;
  logic                              v1_emit_r;
  logic       [      2:0]            v1_n_r;
  logic                              v1_eol_r;
  logic                              v1_eot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) v1_valid_r <= 1'b0;
    else v1_valid_r <= issue && pass.emit;
  end

  always_ff @(posedge i_clk) begin
    if (issue && pass.emit) begin
      v1_half_r      <= half_r;
      v1_stream_r    <= pass.stream;
      v1_row_buf_r   <= pass.row_buf;
      v1_coef_r      <= pass.coef;
      v1_stream_px_r <= i_px.px;
      v1_emit_r      <= emit_beat;
      v1_n_r         <= last_col ? pass.last_n : 3'(LANES);
      v1_eol_r       <= last_col;
      v1_eot_r       <= last_col && pass.eot;
    end
  end

  itb_qargb_t [HALF-1:0][TAPS-1:0] v1_taps_by_lane;

  always_comb begin
    for (int unsigned tap = 0; tap < TAPS; tap++) begin
      logic [1:0] buffer;
      itb_qargb_t [LANES-1:0] word;
      buffer = v1_row_buf_r + 2'(1 + tap);
      word   = i_buf_rdata[buffer];
      if (tap == TAPS - 1 && v1_stream_r) word = v1_stream_px_r;
      for (int unsigned lane = 0; lane < HALF; lane++) begin
        v1_taps_by_lane[lane][tap] = word[HALF*32'(v1_half_r)+lane];
      end
    end
  end

  typedef struct packed {
    logic       half;
    logic       emit;
    logic [2:0] n;
    logic       eol;
    logic       eot;
  } half_info_t;

  half_info_t v1_info;

  assign v1_info = '{
          half: v1_half_r,
          emit: v1_emit_r,
          n: v1_n_r,
          eol: v1_eol_r,
          eot: v1_eot_r
      };

  // Stage 2: selected taps. The buffer and half select ahead of a 12 x 10 multiply does not
  // fit one clock, so the taps are registered and the multiplier bank starts from flops.
  logic                             v2_valid_r;
  half_info_t                       v2_info_r;
  logic       [TAPS-1:0][TAP_W-1:0] v2_coef_r;
  itb_qargb_t [HALF-1:0][ TAPS-1:0] v2_taps_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) v2_valid_r <= 1'b0;
    else v2_valid_r <= v1_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (v1_valid_r) begin
      v2_info_r <= v1_info;
      v2_coef_r <= v1_coef_r;
    end
  end

  // The tap registers load every clock to keep an enable mux off the select path. Only a
  // valid half is multiplied.
  always_ff @(posedge i_clk) begin
    v2_taps_r <= v1_taps_by_lane;
  end

  // Stages 3 to 5: products and adder tree
  logic                  v5_valid_r;
  half_info_t            v5_info_r;
  itb_qargb_t [HALF-1:0] v5_px_r;
  itb_argb_t  [HALF-1:0] v5_out_px;

  itb_scale_fir #(
      .OUTS  (HALF),
      .TAPS  (TAPS),
      .TAP_W (TAP_W),
      .PROD_W(PROD_W),
      .INFO_T(half_info_t)
  ) u_fir (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(v2_valid_r),
      .i_info (v2_info_r),
      .i_quarter(1'b0),
      .i_px   (v2_taps_r),
      .i_coef ({v2_coef_r, v2_coef_r}),
      .o_mul_coef  (o_mul_coef),
      .o_mul_sample(o_mul_sample),
      .i_mul_prod  (i_mul_prod),
      .o_valid(v5_valid_r),
      .o_info (v5_info_r),
      .o_px   (v5_px_r)
  );

  // Output beats
  logic out_idle;

  always_comb begin
    for (int unsigned lane = 0; lane < HALF; lane++) v5_out_px[lane] = from_quarter(v5_px_r[lane]);
  end

  itb_scale_out #(
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_claim   (issue && emit_beat),
      .o_credit  (credit_ok),
      .i_lane_en (v5_valid_r ? (v5_info_r.half ? 4'b1100 : 4'b0011) : 4'b0000),
      .i_lane_px ({v5_out_px, v5_out_px}),
      .i_push    (v5_valid_r && v5_info_r.emit),
      .i_n       (v5_info_r.n),
      .i_eol     (v5_info_r.eol),
      .i_eot     (v5_info_r.eot),
      .o_px_valid(o_px_valid),
      .i_px_ready(i_px_ready),
      .o_px      (o_px),
      .o_idle    (out_idle)
  );

  assign o_idle = (state_r == G_IDLE) && !pass_valid && out_idle;

`ifndef SYNTHESIS
  a_out_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid && o_cmd_ready |-> i_cmd.out_w != '0 && i_cmd.out_w <= TILEDIM_W'(V_ROW_MAX_W));
  a_no_row_skipped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == G_PUSH && outputs_left |-> last_tap >= POS_INT_W'(row_r));
  a_taps_inside_tile :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == G_PUSH && out_here |-> 32'(last_tap) < 32'(cmd_r.in_h));
  a_row_lines_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> i_px.eol == last_col);
  a_input_n :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take |-> i_px.n == (last_col ? pass.last_n : 3'(LANES)));
`endif

endmodule
