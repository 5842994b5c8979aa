// Scaler of one source pipe: the horizontal pass first, then the vertical pass, each with
// its own copy of the tile command so the two can work on different tiles. Each pass has
// an area engine (which also copies unscaled axes) and a polyphase engine. A pass hands
// its next tile to the other engine only once the engine before it is idle, so pixels
// stay in order, the two engines of a pass share one multiplier bank, and the two
// vertical engines share the four line buffers. Pixels between the passes are quarter
// values, which only the vertical polyphase engine uses in full.
module itb_scale
  import itb_pkg::*;
  import itb_scale_pkg::*;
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
  localparam int unsigned COLS = V_ROW_MAX_W / LANES;
  localparam int unsigned COL_W = $clog2(COLS);
  localparam int unsigned BUF_W = LANES * QPX_W;
  localparam int unsigned AREA_BUF_W = LANES * PX_W;
  localparam int unsigned H_MULS = 2 * 4 * H_TAPS;
  localparam int unsigned V_MULS = 2 * 4 * V_TAPS;
  localparam int unsigned HA_MULS = 36;
  localparam int unsigned MUL_COEF_W = 12;
  localparam int unsigned MUL_PROD_W = MUL_COEF_W + QCHAN_W;
  localparam int unsigned AREA_PROD_W = MUL_COEF_W + CHAN_W;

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

  // Horizontal pass
  logic      [HA_MULS-1:0][ MUL_COEF_W-1:0] ha_mul_coef;
  logic      [HA_MULS-1:0][     CHAN_W-1:0] ha_mul_sample;
  logic      [HA_MULS-1:0][AREA_PROD_W-1:0] ha_mul_prod;
  logic      [ H_MULS-1:0][      TAP_W-1:0] hp_mul_coef;
  logic      [ H_MULS-1:0][    QCHAN_W-1:0] hp_mul_sample;
  logic      [ H_MULS-1:0][ MUL_COEF_W-1:0] h_mul_coef;
  logic      [ H_MULS-1:0][    QCHAN_W-1:0] h_mul_sample;
  logic      [ H_MULS-1:0][ MUL_PROD_W-1:0] h_mul_prod;
  logic                                     ha_cmd_valid;
  logic                                     ha_cmd_ready;
  logic                                     ha_idle;
  logic                                     hp_idle;
  logic                                     ha_px_valid;
  logic                                     ha_px_ready;
  logic                                     hp_px_valid;
  logic                                     hp_px_ready;
  logic                                     h_out_valid;
  logic                                     h_out_ready;
  itb_qpx4_t                                h_out_px;
  logic                                     ha_out_valid;
  logic                                     ha_out_ready;
  itb_qpx4_t                                ha_out_px;
  logic                                     hp_out_valid;
  logic                                     hp_out_ready;
  itb_qpx4_t                                hp_out_px;
  logic                                     h_sel;

  itb_scale_dispatch #(
      .VERTICAL (1'b0),
      .CMD_DEPTH(CMD_DEPTH),
      .OUT_T    (itb_qpx4_t)
  ) u_h_dispatch (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cmd_valid     (h_cmd_valid),
      .o_cmd_ready     (h_cmd_ready),
      .i_cmd           (h_cmd),
      .i_cmd_have      (h_have),
      .o_cmd_poly      (h_poly),
      .o_area_cmd_valid(ha_cmd_valid),
      .i_area_cmd_ready(ha_cmd_ready),
      .o_poly_cmd_valid(hp_cmd_valid),
      .i_poly_cmd_ready(hp_cmd_ready),
      .i_area_idle     (ha_idle),
      .i_poly_idle     (hp_idle),
      .i_px_valid      (i_px_valid),
      .i_px_eot        (i_px.eot),
      .o_px_ready      (o_px_ready),
      .o_area_px_valid (ha_px_valid),
      .i_area_px_ready (ha_px_ready),
      .o_poly_px_valid (hp_px_valid),
      .i_poly_px_ready (hp_px_ready),
      .i_area_out_valid(ha_out_valid),
      .i_area_out      (ha_out_px),
      .o_area_out_ready(ha_out_ready),
      .i_poly_out_valid(hp_out_valid),
      .i_poly_out      (hp_out_px),
      .o_poly_out_ready(hp_out_ready),
      .o_px_valid      (h_out_valid),
      .i_px_ready      (h_out_ready),
      .o_px            (h_out_px),
      .o_poly_sel      (h_sel)
  );

  itb_scale_h #(
      .COEF_W(MUL_COEF_W)
  ) u_h (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cmd_valid (ha_cmd_valid),
      .o_cmd_ready (ha_cmd_ready),
      .i_cmd       (h_cmd),
      .i_px_valid  (ha_px_valid),
      .o_px_ready  (ha_px_ready),
      .i_px        (i_px),
      .o_px_valid  (ha_out_valid),
      .i_px_ready  (ha_out_ready),
      .o_px        (ha_out_px),
      .o_mul_coef  (ha_mul_coef),
      .o_mul_sample(ha_mul_sample),
      .i_mul_prod  (ha_mul_prod),
      .o_idle      (ha_idle)
  );

  itb_scale_hpoly #(
      .PROD_W(MUL_PROD_W)
  ) u_hpoly (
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
      .i_px_ready  (hp_out_ready),
      .o_px        (hp_out_px),
      .o_coef_ren  (hp_coef_ren),
      .o_coef_bank (hp_coef_bank),
      .o_coef_phase(hp_coef_phase),
      .i_coef_taps (hp_coef_taps),
      .o_mul_coef  (hp_mul_coef),
      .o_mul_sample(hp_mul_sample),
      .i_mul_prod  (h_mul_prod),
      .o_idle      (hp_idle)
  );

  // Multiplier bank. The area engine takes the first slots while it is selected, and the
  // polyphase coefficients are sign-extended to the wider factor. The area samples are
  // 8-bit, so the low bits of their products are the whole product.
  always_comb begin
    for (int unsigned slot = 0; slot < H_MULS; slot++) begin
      h_mul_coef[slot]   = MUL_COEF_W'($signed(hp_mul_coef[slot]));
      h_mul_sample[slot] = hp_mul_sample[slot];
      if (slot < HA_MULS && !h_sel) begin
        h_mul_coef[slot]   = ha_mul_coef[slot];
        h_mul_sample[slot] = QCHAN_W'(ha_mul_sample[slot]);
      end
    end
    for (int unsigned slot = 0; slot < HA_MULS; slot++) begin
      ha_mul_prod[slot] = h_mul_prod[slot][AREA_PROD_W-1:0];
    end
  end

  itb_scale_mul #(
      .N     (H_MULS),
      .COEF_W(MUL_COEF_W)
  ) u_h_mul (
      .i_clk   (i_clk),
      .i_coef  (h_mul_coef),
      .i_sample(h_mul_sample),
      .o_prod  (h_mul_prod)
  );

  // Vertical pass. The area and polyphase engines share one multiplier bank, which takes
  // the operands of the selected engine.
  logic     [V_MULS-1:0][ MUL_COEF_W-1:0] va_mul_coef;
  logic     [V_MULS-1:0][     CHAN_W-1:0] va_mul_sample;
  logic     [V_MULS-1:0][AREA_PROD_W-1:0] va_mul_prod;
  logic     [V_MULS-1:0][      TAP_W-1:0] vp_mul_coef;
  logic     [V_MULS-1:0][    QCHAN_W-1:0] vp_mul_sample;
  logic     [V_MULS-1:0][ MUL_COEF_W-1:0] v_mul_coef;
  logic     [V_MULS-1:0][    QCHAN_W-1:0] v_mul_sample;
  logic     [V_MULS-1:0][ MUL_PROD_W-1:0] v_mul_prod;
  itb_px4_t                               va_in_px;
  logic                                   v_sel;
  logic                                   va_cmd_valid;
  logic                                   va_cmd_ready;
  logic                                   va_idle;
  logic                                   vp_idle;
  logic                                   va_px_valid;
  logic                                   va_px_ready;
  logic                                   vp_px_valid;
  logic                                   vp_px_ready;
  logic                                   va_out_valid;
  logic                                   va_out_ready;
  itb_px4_t                               va_out_px;
  logic                                   vp_out_valid;
  logic                                   vp_out_ready;
  itb_px4_t                               vp_out_px;

  itb_scale_dispatch #(
      .VERTICAL (1'b1),
      .CMD_DEPTH(CMD_DEPTH)
  ) u_v_dispatch (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cmd_valid     (v_cmd_valid),
      .o_cmd_ready     (v_cmd_ready),
      .i_cmd           (v_cmd),
      .i_cmd_have      (v_have),
      .o_cmd_poly      (v_poly),
      .o_area_cmd_valid(va_cmd_valid),
      .i_area_cmd_ready(va_cmd_ready),
      .o_poly_cmd_valid(vp_cmd_valid),
      .i_poly_cmd_ready(vp_cmd_ready),
      .i_area_idle     (va_idle),
      .i_poly_idle     (vp_idle),
      .i_px_valid      (h_out_valid),
      .i_px_eot        (h_out_px.eot),
      .o_px_ready      (h_out_ready),
      .o_area_px_valid (va_px_valid),
      .i_area_px_ready (va_px_ready),
      .o_poly_px_valid (vp_px_valid),
      .i_poly_px_ready (vp_px_ready),
      .i_area_out_valid(va_out_valid),
      .i_area_out      (va_out_px),
      .o_area_out_ready(va_out_ready),
      .i_poly_out_valid(vp_out_valid),
      .i_poly_out      (vp_out_px),
      .o_poly_out_ready(vp_out_ready),
      .o_px_valid      (o_px_valid),
      .i_px_ready      (i_px_ready),
      .o_px            (o_px),
      .o_poly_sel      (v_sel)
  );

  // The area engine works on 8-bit components, and the horizontal pass sends it four
  // times each component.
  always_comb begin
    va_in_px.n   = h_out_px.n;
    va_in_px.eol = h_out_px.eol;
    va_in_px.eot = h_out_px.eot;
    for (int unsigned lane = 0; lane < LANES; lane++)
    va_in_px.px[lane] = from_quarter(h_out_px.px[lane]);
  end

  // Line buffers: the area engine keeps its accumulators in buffers 0 and 1 and its
  // replay row in buffer 2, the polyphase engine uses one buffer per row. A buffer word
  // holds four pixels of quarter values, and the area engine uses the low 128 bits.
  logic                               va_acc_wen;
  logic [       COL_W-1:0]            va_acc_waddr;
  logic [2*AREA_BUF_W-1:0]            va_acc_wdata;
  logic                               va_acc_ren;
  logic [       COL_W-1:0]            va_acc_raddr;
  logic                               va_row_wen;
  logic [       COL_W-1:0]            va_row_waddr;
  logic [  AREA_BUF_W-1:0]            va_row_wdata;
  logic                               va_row_ren;
  logic [       COL_W-1:0]            va_row_raddr;
  logic [        BUFS-1:0]            vp_buf_wen;
  logic [       COL_W-1:0]            vp_buf_waddr;
  logic [       BUF_W-1:0]            vp_buf_wdata;
  logic                               vp_buf_ren;
  logic [       COL_W-1:0]            vp_buf_raddr;
  logic [        BUFS-1:0][BUF_W-1:0] buf_rdata;
  logic [        BUFS-1:0]            buf_wen;
  logic [        BUFS-1:0][COL_W-1:0] buf_waddr;
  logic [        BUFS-1:0][BUF_W-1:0] buf_wdata;
  logic [        BUFS-1:0]            buf_ren;
  logic [        BUFS-1:0][COL_W-1:0] buf_raddr;

  always_comb begin
    if (v_sel) begin
      buf_wen   = vp_buf_wen;
      buf_waddr = {BUFS{vp_buf_waddr}};
      buf_wdata = {BUFS{vp_buf_wdata}};
      buf_ren   = {BUFS{vp_buf_ren}};
      buf_raddr = {BUFS{vp_buf_raddr}};
    end else begin
      buf_wen = {1'b0, va_row_wen, va_acc_wen, va_acc_wen};
      buf_waddr = {va_row_waddr, va_row_waddr, va_acc_waddr, va_acc_waddr};
      buf_wdata = {
        BUF_W'(va_row_wdata),
        BUF_W'(va_row_wdata),
        BUF_W'(va_acc_wdata[AREA_BUF_W+:AREA_BUF_W]),
        BUF_W'(va_acc_wdata[AREA_BUF_W-1:0])
      };
      buf_ren = {1'b0, va_row_ren, va_acc_ren, va_acc_ren};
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

  itb_scale_v #(
      .COEF_W(MUL_COEF_W)
  ) u_v (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cmd_valid (va_cmd_valid),
      .o_cmd_ready (va_cmd_ready),
      .i_cmd       (v_cmd),
      .i_px_valid  (va_px_valid),
      .o_px_ready  (va_px_ready),
      .i_px        (va_in_px),
      .o_px_valid  (va_out_valid),
      .i_px_ready  (va_out_ready),
      .o_px        (va_out_px),
      .o_acc_wen   (va_acc_wen),
      .o_acc_waddr (va_acc_waddr),
      .o_acc_wdata (va_acc_wdata),
      .o_acc_ren   (va_acc_ren),
      .o_acc_raddr (va_acc_raddr),
      .i_acc_rdata ({buf_rdata[1][AREA_BUF_W-1:0], buf_rdata[0][AREA_BUF_W-1:0]}),
      .o_row_wen   (va_row_wen),
      .o_row_waddr (va_row_waddr),
      .o_row_wdata (va_row_wdata),
      .o_row_ren   (va_row_ren),
      .o_row_raddr (va_row_raddr),
      .i_row_rdata (buf_rdata[2][AREA_BUF_W-1:0]),
      .o_mul_coef  (va_mul_coef),
      .o_mul_sample(va_mul_sample),
      .i_mul_prod  (va_mul_prod),
      .o_idle      (va_idle)
  );

  itb_scale_vpoly #(
      .PROD_W(MUL_PROD_W)
  ) u_vpoly (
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
      .i_px_ready  (vp_out_ready),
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
      .o_mul_coef  (vp_mul_coef),
      .o_mul_sample(vp_mul_sample),
      .i_mul_prod  (v_mul_prod),
      .o_idle      (vp_idle)
  );

  // Multiplier bank
  always_comb begin
    for (int unsigned slot = 0; slot < V_MULS; slot++) begin
      v_mul_coef[slot]   = v_sel ? MUL_COEF_W'($signed(vp_mul_coef[slot])) : va_mul_coef[slot];
      v_mul_sample[slot] = v_sel ? vp_mul_sample[slot] : QCHAN_W'(va_mul_sample[slot]);
      va_mul_prod[slot]  = v_mul_prod[slot][AREA_PROD_W-1:0];
    end
  end

  itb_scale_mul #(
      .N     (V_MULS),
      .COEF_W(MUL_COEF_W)
  ) u_v_mul (
      .i_clk   (i_clk),
      .i_coef  (v_mul_coef),
      .i_sample(v_mul_sample),
      .o_prod  (v_mul_prod)
  );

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
  a_vertical_row_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid && !i_cmd.v_bypass |-> i_cmd.out_w <= TILEDIM_W'(V_ROW_MAX_W));
  a_bypass_in_equals_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid && i_cmd.h_bypass |-> i_cmd.in_w == i_cmd.out_w);
`endif

endmodule
