// Scaler of one source pipe: the horizontal pass first, then the vertical pass, each with
// its own copy of the tile command so the two can work on different tiles. Each pass has
// an area engine (which also copies unscaled axes) and a polyphase engine. A pass hands
// its next tile to the other engine only once the engine before it is idle, so pixels
// stay in order, and the two vertical engines share the four line buffers.
module itb_scale
  import itb_pkg::*;
#(
    parameter int unsigned TBL_CLIENT = TBL_CLIENT_SCALE1
) (
    input  logic       i_clk,
    input  logic       i_rst_n,
    // Tile commands
    input  logic       i_cmd_valid,
    output logic       o_cmd_ready,
    input  itb_sccmd_t i_cmd,
    // Unpacked pixels
    input  logic       i_px_valid,
    output logic       o_px_ready,
    input  itb_px8_t   i_px,
    // Scaled pixels
    output logic       o_px_valid,
    input  logic       i_px_ready,
    output itb_px4_t   o_px,
    // Coefficient tables
    output logic       o_treq_valid,
    input  logic       i_treq_ready,
    output itb_treq_t  o_treq,
    input  logic       i_tbeat_valid,
    input  itb_tbeat_t i_tbeat,
    input  logic       i_tinval_valid,
    input  itb_queue_t i_tinval_queue
);

  localparam int unsigned CMD_DEPTH = 2;
  localparam int unsigned LANES = 4;
  localparam int unsigned H_TAPS = 8;
  localparam int unsigned V_TAPS = 4;
  localparam int unsigned TAP_W = 10;
  localparam int unsigned PHASE_W = 6;
  localparam int unsigned BUFS = 4;
  localparam int unsigned COLS = SLICE_MAX_W / LANES;
  localparam int unsigned COL_W = $clog2(COLS);
  localparam int unsigned BUF_W = LANES * PX_W;
  localparam int unsigned TILES_W = 3;

  // Command copies
  logic       h_cmd_in_ready;
  logic       v_cmd_in_ready;
  logic       cmd_push;
  logic       h_cmd_valid;
  logic       h_cmd_ready;
  itb_sccmd_t h_cmd;
  logic       v_cmd_valid;
  logic       v_cmd_ready;
  itb_sccmd_t v_cmd;

  assign o_cmd_ready = h_cmd_in_ready && v_cmd_in_ready;
  assign cmd_push    = i_cmd_valid && o_cmd_ready;

  // Occupancy is not needed; the ready output is enough.
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(CMD_DEPTH + 1)-1:0] h_cmd_count;
  logic [$clog2(CMD_DEPTH + 1)-1:0] v_cmd_count;
  // verilator lint_on UNUSEDSIGNAL

  itb_fifo #(
      .T    (itb_sccmd_t),
      .DEPTH(CMD_DEPTH)
  ) u_h_cmd_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(cmd_push),
      .o_ready(h_cmd_in_ready),
      .i_data (i_cmd),
      .o_valid(h_cmd_valid),
      .i_ready(h_cmd_ready),
      .o_data (h_cmd),
      .o_count(h_cmd_count)
  );

  itb_fifo #(
      .T    (itb_sccmd_t),
      .DEPTH(CMD_DEPTH)
  ) u_v_cmd_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(cmd_push),
      .o_ready(v_cmd_in_ready),
      .i_data (i_cmd),
      .o_valid(v_cmd_valid),
      .i_ready(v_cmd_ready),
      .o_data (v_cmd),
      .o_count(v_cmd_count)
  );

  // Coefficient banks
  logic                                       h_poly;
  logic                                       v_poly;
  logic                                       h_have;
  logic                                       h_bank;
  logic                                       v_have;
  logic                                       v_bank;
  logic                                       hp_cmd_valid;
  logic                                       hp_cmd_ready;
  logic                                       vp_cmd_valid;
  logic                                       vp_cmd_ready;
  logic [        1:0]                         hp_coef_ren;
  logic                                       hp_coef_bank;
  logic [        1:0][PHASE_W-1:0]            hp_coef_phase;
  logic [        1:0][ H_TAPS-1:0][TAP_W-1:0] hp_coef_taps;
  logic                                       vp_coef_ren;
  logic                                       vp_coef_bank;
  logic [PHASE_W-1:0]                         vp_coef_phase;
  logic [ V_TAPS-1:0][  TAP_W-1:0]            vp_coef_taps;

  assign h_poly = h_cmd.h.poly && !h_cmd.h_bypass;
  assign v_poly = v_cmd.v.poly && !v_cmd.v_bypass;

  itb_scale_coef u_coef (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .o_treq_valid  (o_treq_valid),
      .i_treq_ready  (i_treq_ready),
      .o_treq        (o_treq),
      .i_tbeat_valid (i_tbeat_valid),
      .i_tbeat       (i_tbeat),
      .i_tinval_valid(i_tinval_valid),
      .i_tinval_queue(i_tinval_queue),
      .i_h_want      (h_cmd_valid && h_poly),
      .i_h_queue     (h_cmd.tag.queue),
      .i_h_load_no   (h_cmd.load_no),
      .o_h_have      (h_have),
      .o_h_bank      (h_bank),
      .i_h_take      (hp_cmd_valid && hp_cmd_ready),
      .i_h_ren       (hp_coef_ren),
      .i_h_rbank     (hp_coef_bank),
      .i_h_rphase    (hp_coef_phase),
      .o_h_taps      (hp_coef_taps),
      .i_v_want      (v_cmd_valid && v_poly),
      .i_v_queue     (v_cmd.tag.queue),
      .i_v_load_no   (v_cmd.load_no),
      .o_v_have      (v_have),
      .o_v_bank      (v_bank),
      .i_v_take      (vp_cmd_valid && vp_cmd_ready),
      .i_v_ren       (vp_coef_ren),
      .i_v_rbank     (vp_coef_bank),
      .i_v_rphase    (vp_coef_phase),
      .o_v_taps      (vp_coef_taps)
  );

  // Horizontal dispatch. Input beats go to the engine of the tile they belong to, which
  // is the selected one while tiles with input outstanding are counted.
  logic                   h_sel_r;
  logic                   h_switch_ok;
  logic                   ha_cmd_valid;
  logic                   ha_cmd_ready;
  logic                   ha_idle;
  logic                   hp_idle;
  logic     [TILES_W-1:0] h_in_tiles_r;
  logic                   h_in_open;
  logic                   ha_px_valid;
  logic                   ha_px_ready;
  logic                   hp_px_valid;
  logic                   hp_px_ready;
  logic                   h_in_take;
  logic                   h_out_valid;
  logic                   h_out_ready;
  itb_px4_t               h_out_px;
  logic                   ha_out_valid;
  itb_px4_t               ha_out_px;
  logic                   hp_out_valid;
  itb_px4_t               hp_out_px;

  assign h_switch_ok  = (h_poly == h_sel_r) || (h_poly ? ha_idle : hp_idle);
  assign ha_cmd_valid = h_cmd_valid && !h_poly && h_switch_ok;
  assign hp_cmd_valid = h_cmd_valid && h_poly && h_switch_ok && h_have;
  assign h_cmd_ready  = (ha_cmd_valid && ha_cmd_ready) || (hp_cmd_valid && hp_cmd_ready);
  assign h_in_open    = h_in_tiles_r != '0;
  assign ha_px_valid  = i_px_valid && h_in_open && !h_sel_r;
  assign hp_px_valid  = i_px_valid && h_in_open && h_sel_r;
  assign o_px_ready   = h_in_open && (h_sel_r ? hp_px_ready : ha_px_ready);
  assign h_in_take    = i_px_valid && o_px_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      h_sel_r      <= 1'b0;
      h_in_tiles_r <= '0;
    end else begin
      if (h_cmd_ready) h_sel_r <= h_poly;
      h_in_tiles_r <= h_in_tiles_r + TILES_W'(h_cmd_ready) - TILES_W'(h_in_take && i_px.eot);
    end
  end

  itb_scale_h u_h (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_cmd_valid(ha_cmd_valid),
      .o_cmd_ready(ha_cmd_ready),
      .i_cmd      (h_cmd),
      .i_px_valid (ha_px_valid),
      .o_px_ready (ha_px_ready),
      .i_px       (i_px),
      .o_px_valid (ha_out_valid),
      .i_px_ready (h_out_ready && !h_sel_r),
      .o_px       (ha_out_px),
      .o_idle     (ha_idle)
  );

  itb_scale_hpoly u_hpoly (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cmd_valid (hp_cmd_valid),
      .o_cmd_ready (hp_cmd_ready),
      .i_cmd       (h_cmd),
      .i_cmd_bank  (h_bank),
      .i_px_valid  (hp_px_valid),
      .o_px_ready  (hp_px_ready),
      .i_px        (i_px),
      .o_px_valid  (hp_out_valid),
      .i_px_ready  (h_out_ready && h_sel_r),
      .o_px        (hp_out_px),
      .o_coef_ren  (hp_coef_ren),
      .o_coef_bank (hp_coef_bank),
      .o_coef_phase(hp_coef_phase),
      .i_coef_taps (hp_coef_taps),
      .o_idle      (hp_idle)
  );

  assign h_out_valid = h_sel_r ? hp_out_valid : ha_out_valid;
  assign h_out_px    = h_sel_r ? hp_out_px : ha_out_px;

  // Vertical dispatch, the same way
  logic                   v_sel_r;
  logic                   v_switch_ok;
  logic                   va_cmd_valid;
  logic                   va_cmd_ready;
  logic                   va_idle;
  logic                   vp_idle;
  logic     [TILES_W-1:0] v_in_tiles_r;
  logic                   v_in_open;
  logic                   va_px_valid;
  logic                   va_px_ready;
  logic                   vp_px_valid;
  logic                   vp_px_ready;
  logic                   v_in_take;
  logic                   va_out_valid;
  itb_px4_t               va_out_px;
  logic                   vp_out_valid;
  itb_px4_t               vp_out_px;

  assign v_switch_ok  = (v_poly == v_sel_r) || (v_poly ? va_idle : vp_idle);
  assign va_cmd_valid = v_cmd_valid && !v_poly && v_switch_ok;
  assign vp_cmd_valid = v_cmd_valid && v_poly && v_switch_ok && v_have;
  assign v_cmd_ready  = (va_cmd_valid && va_cmd_ready) || (vp_cmd_valid && vp_cmd_ready);
  assign v_in_open    = v_in_tiles_r != '0;
  assign va_px_valid  = h_out_valid && v_in_open && !v_sel_r;
  assign vp_px_valid  = h_out_valid && v_in_open && v_sel_r;
  assign h_out_ready  = v_in_open && (v_sel_r ? vp_px_ready : va_px_ready);
  assign v_in_take    = h_out_valid && h_out_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v_sel_r      <= 1'b0;
      v_in_tiles_r <= '0;
    end else begin
      if (v_cmd_ready) v_sel_r <= v_poly;
      v_in_tiles_r <= v_in_tiles_r + TILES_W'(v_cmd_ready) - TILES_W'(v_in_take && h_out_px.eot);
    end
  end

  // Line buffers: the area engine keeps its accumulators in buffers 0 and 1 and its
  // replay row in buffer 2, the polyphase engine uses one buffer per row.
  logic                          va_acc_wen;
  logic [  COL_W-1:0]            va_acc_waddr;
  logic [2*BUF_W-1:0]            va_acc_wdata;
  logic                          va_acc_ren;
  logic [  COL_W-1:0]            va_acc_raddr;
  logic                          va_row_wen;
  logic [  COL_W-1:0]            va_row_waddr;
  logic [  BUF_W-1:0]            va_row_wdata;
  logic                          va_row_ren;
  logic [  COL_W-1:0]            va_row_raddr;
  logic [   BUFS-1:0]            vp_buf_wen;
  logic [  COL_W-1:0]            vp_buf_waddr;
  logic [  BUF_W-1:0]            vp_buf_wdata;
  logic                          vp_buf_ren;
  logic [  COL_W-1:0]            vp_buf_raddr;
  logic [   BUFS-1:0][BUF_W-1:0] buf_rdata;
  logic [   BUFS-1:0]            buf_wen;
  logic [   BUFS-1:0][COL_W-1:0] buf_waddr;
  logic [   BUFS-1:0][BUF_W-1:0] buf_wdata;
  logic [   BUFS-1:0]            buf_ren;
  logic [   BUFS-1:0][COL_W-1:0] buf_raddr;

  always_comb begin
    if (v_sel_r) begin
      buf_wen   = vp_buf_wen;
      buf_waddr = {BUFS{vp_buf_waddr}};
      buf_wdata = {BUFS{vp_buf_wdata}};
      buf_ren   = {BUFS{vp_buf_ren}};
      buf_raddr = {BUFS{vp_buf_raddr}};
    end else begin
      buf_wen   = {1'b0, va_row_wen, va_acc_wen, va_acc_wen};
      buf_waddr = {va_row_waddr, va_row_waddr, va_acc_waddr, va_acc_waddr};
      buf_wdata = {va_row_wdata, va_row_wdata, va_acc_wdata};
      buf_ren   = {1'b0, va_row_ren, va_acc_ren, va_acc_ren};
      buf_raddr = {va_row_raddr, va_row_raddr, va_acc_raddr, va_acc_raddr};
    end
  end

  for (genvar buffer = 0; buffer < BUFS; buffer++) begin : g_buf
    itb_ram_1r1w #(
        .DEPTH(COLS),
        .WIDTH(BUF_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_wen  (buf_wen[buffer]),
        .i_waddr(buf_waddr[buffer]),
        .i_wdata(buf_wdata[buffer]),
        .i_ren  (buf_ren[buffer]),
        .i_raddr(buf_raddr[buffer]),
        .o_rdata(buf_rdata[buffer])
    );
  end

  itb_scale_v u_v (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_cmd_valid(va_cmd_valid),
      .o_cmd_ready(va_cmd_ready),
      .i_cmd      (v_cmd),
      .i_px_valid (va_px_valid),
      .o_px_ready (va_px_ready),
      .i_px       (h_out_px),
      .o_px_valid (va_out_valid),
      .i_px_ready (i_px_ready && !v_sel_r),
      .o_px       (va_out_px),
      .o_acc_wen  (va_acc_wen),
      .o_acc_waddr(va_acc_waddr),
      .o_acc_wdata(va_acc_wdata),
      .o_acc_ren  (va_acc_ren),
      .o_acc_raddr(va_acc_raddr),
      .i_acc_rdata({buf_rdata[1], buf_rdata[0]}),
      .o_row_wen  (va_row_wen),
      .o_row_waddr(va_row_waddr),
      .o_row_wdata(va_row_wdata),
      .o_row_ren  (va_row_ren),
      .o_row_raddr(va_row_raddr),
      .i_row_rdata(buf_rdata[2]),
      .o_idle     (va_idle)
  );

  itb_scale_vpoly u_vpoly (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cmd_valid (vp_cmd_valid),
      .o_cmd_ready (vp_cmd_ready),
      .i_cmd       (v_cmd),
      .i_cmd_bank  (v_bank),
      .i_px_valid  (vp_px_valid),
      .o_px_ready  (vp_px_ready),
      .i_px        (h_out_px),
      .o_px_valid  (vp_out_valid),
      .i_px_ready  (i_px_ready && v_sel_r),
      .o_px        (vp_out_px),
      .o_coef_ren  (vp_coef_ren),
      .o_coef_bank (vp_coef_bank),
      .o_coef_phase(vp_coef_phase),
      .i_coef_taps (vp_coef_taps),
      .o_buf_wen   (vp_buf_wen),
      .o_buf_waddr (vp_buf_waddr),
      .o_buf_wdata (vp_buf_wdata),
      .o_buf_ren   (vp_buf_ren),
      .o_buf_raddr (vp_buf_raddr),
      .i_buf_rdata (buf_rdata),
      .o_idle      (vp_idle)
  );

  assign o_px_valid = v_sel_r ? vp_out_valid : va_out_valid;
  assign o_px       = v_sel_r ? vp_out_px : va_out_px;

`ifndef SYNTHESIS
  if (TBL_CLIENT != TBL_CLIENT_SCALE1 && TBL_CLIENT != TBL_CLIENT_SCALE2) begin : g_bad_client
    $error("itb_scale is a scaler table client");
  end

  a_cmd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid && !o_cmd_ready |=> i_cmd_valid && $stable(
      i_cmd
  ));
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_px_valid && !i_px_ready |=> o_px_valid && $stable(
      o_px
  ));
  a_poly_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid |-> (!i_cmd.h.poly || i_cmd.h_bypass || i_cmd.h.step <= STEP_W'(2 << FRAC_W)) &&
      (!i_cmd.v.poly || i_cmd.v_bypass || i_cmd.v.step <= STEP_W'(2 << FRAC_W)));
  a_bypass_in_equals_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid && i_cmd.h_bypass |-> i_cmd.in_w == i_cmd.out_w);
  a_h_input_routed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_px_valid && !h_in_open |-> !o_px_ready);
  a_h_one_engine_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ha_out_valid && hp_out_valid));
  a_v_one_engine_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(va_out_valid && vp_out_valid));
  a_tile_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      h_in_tiles_r <= TILES_W'(CMD_DEPTH + 1) && v_in_tiles_r <= TILES_W'(CMD_DEPTH + 1));
`endif

endmodule
