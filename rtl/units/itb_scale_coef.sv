// Polyphase coefficient banks of one scaler. Each axis keeps two banks tagged with queue
// and load number. While a tile runs on one bank, the table of the next tile in the
// command queue is copied from the table store into the other bank, so a tile only waits
// when the copy is slower than the tile before it.
module itb_scale_coef
  import itb_pkg::*;
#(
    localparam int unsigned H_TAPS  = 8,
    localparam int unsigned V_TAPS  = 4,
    localparam int unsigned TAP_W   = 10,
    localparam int unsigned PHASE_W = 6,
    localparam int unsigned H_PORTS = 2
) (
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    // Table bus
    output logic                                              o_treq_valid,
    input  logic                                              i_treq_ready,
    output itb_treq_t                                         o_treq,
    input  logic                                              i_tbeat_valid,
    input  itb_tbeat_t                                        i_tbeat,
    input  logic                                              i_tinval_valid,
    input  itb_queue_t                                        i_tinval_queue,
    // Horizontal table of the next tile
    input  logic                                              i_h_want,
    input  itb_queue_t                                        i_h_queue,
    input  logic       [LOADNO_W-1:0]                         i_h_load_no,
    output logic                                              o_h_have,
    output logic                                              o_h_bank,
    input  logic                                              i_h_take,
    // Horizontal reads, two phases per clock
    input  logic       [ H_PORTS-1:0]                         i_h_ren,
    input  logic                                              i_h_rbank,
    input  logic       [ H_PORTS-1:0][PHASE_W-1:0]            i_h_rphase,
    output logic       [ H_PORTS-1:0][ H_TAPS-1:0][TAP_W-1:0] o_h_taps,
    // Vertical table of the next tile
    input  logic                                              i_v_want,
    input  itb_queue_t                                        i_v_queue,
    input  logic       [LOADNO_W-1:0]                         i_v_load_no,
    output logic                                              o_v_have,
    output logic                                              o_v_bank,
    input  logic                                              i_v_take,
    // Vertical read, one phase
    input  logic                                              i_v_ren,
    input  logic                                              i_v_rbank,
    input  logic       [ PHASE_W-1:0]                         i_v_rphase,
    output logic       [  V_TAPS-1:0][  TAP_W-1:0]            o_v_taps
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned HALF_W = 16;
  localparam int unsigned H_PER_BEAT = BEAT_W / (HALF_W * H_TAPS);
  localparam int unsigned V_PER_BEAT = BEAT_W / (HALF_W * V_TAPS);
  localparam int unsigned H_PHASE_BITS = H_TAPS * TAP_W;
  localparam int unsigned V_PHASE_BITS = V_TAPS * TAP_W;
  localparam int unsigned H_WORD_W = H_PER_BEAT * H_PHASE_BITS;
  localparam int unsigned V_WORD_W = V_PER_BEAT * V_PHASE_BITS;
  localparam int unsigned H_WORDS = TBL_HCOEF_BEATS;
  localparam int unsigned V_WORDS = TBL_VCOEF_BEATS;
  localparam int unsigned H_IDX_W = $clog2(H_WORDS);
  localparam int unsigned V_IDX_W = $clog2(V_WORDS);
  localparam int unsigned H_SEL_W = $clog2(H_PER_BEAT);
  localparam int unsigned V_SEL_W = $clog2(V_PER_BEAT);
  localparam int unsigned KINDS = 2;
  localparam int unsigned KIND_H = 0;
  localparam int unsigned KIND_V = 1;

  typedef struct packed {
    logic                valid;
    itb_queue_t          owner;
    logic [LOADNO_W-1:0] load_no;
  } bank_tag_t;

  // Bank tags and the bank of the running tile, per axis
  bank_tag_t  [KINDS-1:0][   BANKS-1:0] tag_r;
  logic       [KINDS-1:0]               held_r;
  logic       [KINDS-1:0]               held_valid_r;
  logic       [KINDS-1:0]               want;
  itb_queue_t [KINDS-1:0]               want_queue;
  logic       [KINDS-1:0][LOADNO_W-1:0] want_load_no;
  logic       [KINDS-1:0]               have;
  logic       [KINDS-1:0]               have_bank;
  logic       [KINDS-1:0]               take;

  assign want         = {i_v_want, i_h_want};
  assign want_queue   = {i_v_queue, i_h_queue};
  assign want_load_no = {i_v_load_no, i_h_load_no};
  assign take         = {i_v_take, i_h_take};

  always_comb begin
    for (int unsigned kind = 0; kind < KINDS; kind++) begin
      logic [BANKS-1:0] match;
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        match[bank] = tag_r[kind][bank].valid && tag_r[kind][bank].owner == want_queue[kind] &&
            tag_r[kind][bank].load_no == want_load_no[kind];
      end
      have[kind]      = match != '0;
      have_bank[kind] = match[1];
    end
  end

  assign o_h_have = have[KIND_H];
  assign o_h_bank = have_bank[KIND_H];
  assign o_v_have = have[KIND_V];
  assign o_v_bank = have_bank[KIND_V];

  // Copy requests, one in flight
  typedef enum logic [1:0] {
    C_IDLE,
    C_REQ,
    C_COPY,
    C_FILL
  } copy_state_e;

  copy_state_e             copy_state_r;
  logic                    copy_kind_r;
  logic                    copy_bank_r;
  itb_queue_t              copy_queue_r;
  logic                    copy_stale_r;
  logic                    prefer_v_r;
  logic        [KINDS-1:0] need;
  logic                    start;
  logic                    start_kind;
  logic                    target;
  logic                    last_beat;

  always_comb begin
    for (int unsigned kind = 0; kind < KINDS; kind++) need[kind] = want[kind] && !have[kind];
    start      = (copy_state_r == C_IDLE) && need != '0;
    start_kind = need[KIND_V] && (!need[KIND_H] || prefer_v_r);
    // The copy goes to the bank the running tile does not hold, else to an empty one.
    if (held_valid_r[start_kind]) target = !held_r[start_kind];
    else target = tag_r[start_kind][0].valid && !tag_r[start_kind][1].valid;
  end

  assign last_beat    = (copy_state_r == C_COPY) && i_tbeat_valid && i_tbeat.last;
  assign o_treq_valid = (copy_state_r == C_REQ);
  assign o_treq.queue = copy_queue_r;
  assign o_treq.kind  = copy_kind_r ? TBL_VCOEF : TBL_HCOEF;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy_state_r <= C_IDLE;
      prefer_v_r   <= 1'b0;
      copy_stale_r <= 1'b0;
    end else begin
      case (copy_state_r)
        C_IDLE: begin
          if (start) begin
            copy_state_r <= C_REQ;
            prefer_v_r   <= !start_kind;
            copy_stale_r <= 1'b0;
          end
        end
        C_REQ:   if (i_treq_ready) copy_state_r <= C_COPY;
        C_COPY:  if (last_beat) copy_state_r <= C_FILL;
        C_FILL:  copy_state_r <= C_IDLE;
        default: copy_state_r <= C_IDLE;
      endcase
      if (i_tinval_valid && copy_state_r != C_IDLE && i_tinval_queue == copy_queue_r) begin
        copy_stale_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      copy_kind_r  <= start_kind;
      copy_bank_r  <= target;
      copy_queue_r <= want_queue[start_kind];
    end
  end

  // Tags: a bank is emptied when its copy starts and filled once its last beat is written
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_r        <= '0;
      held_r       <= '0;
      held_valid_r <= '0;
    end else begin
      for (int unsigned kind = 0; kind < KINDS; kind++) begin
        for (int unsigned bank = 0; bank < BANKS; bank++) begin
          if (i_tinval_valid && tag_r[kind][bank].owner == i_tinval_queue) begin
            tag_r[kind][bank].valid <= 1'b0;
          end
        end
        if (take[kind]) begin
          held_r[kind]       <= have_bank[kind];
          held_valid_r[kind] <= 1'b1;
        end
      end
      if (start) begin
        tag_r[start_kind][target].valid   <= 1'b0;
        tag_r[start_kind][target].owner   <= want_queue[start_kind];
        tag_r[start_kind][target].load_no <= want_load_no[start_kind];
      end
      if (copy_state_r == C_FILL && !copy_stale_r &&
          !(i_tinval_valid && i_tinval_queue == copy_queue_r)) begin
        tag_r[copy_kind_r][copy_bank_r].valid <= 1'b1;
      end
    end
  end

  // Beat to RAM word: bits [9:0] of every halfword, phases in index order. The word is
  // registered before the RAMs, so a table beat never goes straight from the input to a
  // macro pin, and the bank turns valid in C_FILL once the last word is written.
  logic [H_WORD_W-1:0] h_wdata_r;
  logic [V_WORD_W-1:0] v_wdata_r;
  logic [   H_IDX_W:0] h_waddr_r;
  logic [   V_IDX_W:0] v_waddr_r;
  logic                h_wen_r;
  logic                v_wen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      h_wen_r <= 1'b0;
      v_wen_r <= 1'b0;
    end else begin
      h_wen_r <= (copy_state_r == C_COPY) && i_tbeat_valid && !copy_kind_r;
      v_wen_r <= (copy_state_r == C_COPY) && i_tbeat_valid && copy_kind_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_tbeat_valid) begin
      for (int unsigned half = 0; half < H_PER_BEAT * H_TAPS; half++) begin
        h_wdata_r[half*TAP_W+:TAP_W] <= i_tbeat.data[half*HALF_W+:TAP_W];
      end
      for (int unsigned half = 0; half < V_PER_BEAT * V_TAPS; half++) begin
        v_wdata_r[half*TAP_W+:TAP_W] <= i_tbeat.data[half*HALF_W+:TAP_W];
      end
      h_waddr_r <= {copy_bank_r, i_tbeat.index[H_IDX_W-1:0]};
      v_waddr_r <= {copy_bank_r, i_tbeat.index[V_IDX_W-1:0]};
    end
  end

  // Horizontal banks, one copy per read port
  for (genvar port = 0; port < H_PORTS; port++) begin : g_h_port
    logic [H_WORD_W-1:0] rdata;
    logic [ H_SEL_W-1:0] sel_r;

    itb_ram_1r1w #(
        .DEPTH(BANKS * H_WORDS),
        .WIDTH(H_WORD_W)
    ) u_h_ram (
        .i_clk  (i_clk),
        .i_wen  (h_wen_r),
        .i_waddr(h_waddr_r),
        .i_wdata(h_wdata_r),
        .i_ren  (i_h_ren[port]),
        .i_raddr({i_h_rbank, i_h_rphase[port][PHASE_W-1:H_SEL_W]}),
        .o_rdata(rdata)
    );

    always_ff @(posedge i_clk) begin
      if (i_h_ren[port]) sel_r <= i_h_rphase[port][H_SEL_W-1:0];
    end

    assign o_h_taps[port] = rdata[sel_r*H_PHASE_BITS+:H_PHASE_BITS];
  end

  // Vertical banks
  logic [V_WORD_W-1:0] v_rdata;
  logic [ V_SEL_W-1:0] v_sel_r;

  itb_ram_1r1w #(
      .DEPTH(BANKS * V_WORDS),
      .WIDTH(V_WORD_W)
  ) u_v_ram (
      .i_clk  (i_clk),
      .i_wen  (v_wen_r),
      .i_waddr(v_waddr_r),
      .i_wdata(v_wdata_r),
      .i_ren  (i_v_ren),
      .i_raddr({i_v_rbank, i_v_rphase[PHASE_W-1:V_SEL_W]}),
      .o_rdata(v_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (i_v_ren) v_sel_r <= i_v_rphase[V_SEL_W-1:0];
  end

  assign o_v_taps = v_rdata[v_sel_r*V_PHASE_BITS+:V_PHASE_BITS];

`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_treq_valid && !i_treq_ready |=> o_treq_valid && $stable(
      o_treq
  ));
  a_beat_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tbeat_valid |-> copy_state_r == C_COPY);
  a_beat_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tbeat_valid |-> i_tbeat.kind == o_treq.kind);
  a_beat_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tbeat_valid |-> 32'(i_tbeat.index) < (copy_kind_r ? V_WORDS : H_WORDS));
  a_last_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tbeat_valid && i_tbeat.last |->
      32'(i_tbeat.index) == (copy_kind_r ? V_WORDS : H_WORDS) - 1);
  a_take_has_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_h_take |-> o_h_have) and (i_v_take |-> o_v_have));
  a_copy_misses_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start && held_valid_r[start_kind] |-> target != held_r[start_kind]);
  a_no_reload_under_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tinval_valid && (copy_state_r == C_REQ || copy_state_r == C_COPY) |->
      i_tinval_queue != copy_queue_r);
`endif

endmodule
