// Mutant M50: original and mutated itb_scale_coef side by side on the same inputs
module itb_mut_m50_miter
  import itb_pkg::*;
(
    input logic                           i_clk,
    input logic                           i_rst_n,
    input logic                           i_treq_ready,
    input logic                           i_tbeat_valid,
    input itb_tbeat_t                     i_tbeat,
    input logic                           i_tinval_valid,
    input itb_queue_t                     i_tinval_queue,
    input logic                           i_h_want,
    input itb_queue_t                     i_h_queue,
    input logic       [LOADNO_W-1:0]      i_h_load_no,
    input logic                           i_h_take,
    input logic       [         1:0]      i_h_ren,
    input logic                           i_h_rbank,
    input logic       [         1:0][5:0] i_h_rphase,
    input logic                           i_v_want,
    input itb_queue_t                     i_v_queue,
    input logic       [LOADNO_W-1:0]      i_v_load_no,
    input logic                           i_v_take,
    input logic                           i_v_ren,
    input logic                           i_v_rbank,
    input logic       [         5:0]      i_v_rphase
);

  localparam int unsigned V_WORDS = TBL_VCOEF_BEATS;
  localparam int unsigned H_WORDS = TBL_HCOEF_BEATS;
  localparam int unsigned WORDS = 2 * V_WORDS;
  localparam int unsigned COLS = 4;
  // States of the copy, as in itb_scale_coef
  localparam logic [1:0] COPY_REQ = 2'd1;
  localparam logic [1:0] COPY_BEATS = 2'd2;
  localparam logic [1:0] COPY_FILL = 2'd3;

  logic treq_valid[2];
  itb_treq_t treq[2];
  logic h_have[2];
  logic h_bank[2];
  logic v_have[2];
  logic v_bank[2];
  logic [1:0][7:0][9:0] h_taps[2];
  logic [3:0][9:0] v_taps[2];

  itb_scale_coef gold (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .o_treq_valid  (treq_valid[0]),
      .i_treq_ready  (i_treq_ready),
      .o_treq        (treq[0]),
      .i_tbeat_valid (i_tbeat_valid),
      .i_tbeat       (i_tbeat),
      .i_tinval_valid(i_tinval_valid),
      .i_tinval_queue(i_tinval_queue),
      .i_h_want      (i_h_want),
      .i_h_queue     (i_h_queue),
      .i_h_load_no   (i_h_load_no),
      .o_h_have      (h_have[0]),
      .o_h_bank      (h_bank[0]),
      .i_h_take      (i_h_take),
      .i_h_ren       (i_h_ren),
      .i_h_rbank     (i_h_rbank),
      .i_h_rphase    (i_h_rphase),
      .o_h_taps      (h_taps[0]),
      .i_v_want      (i_v_want),
      .i_v_queue     (i_v_queue),
      .i_v_load_no   (i_v_load_no),
      .o_v_have      (v_have[0]),
      .o_v_bank      (v_bank[0]),
      .i_v_take      (i_v_take),
      .i_v_ren       (i_v_ren),
      .i_v_rbank     (i_v_rbank),
      .i_v_rphase    (i_v_rphase),
      .o_v_taps      (v_taps[0])
  );

  itb_scale_coef_gate gate (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .o_treq_valid  (treq_valid[1]),
      .i_treq_ready  (i_treq_ready),
      .o_treq        (treq[1]),
      .i_tbeat_valid (i_tbeat_valid),
      .i_tbeat       (i_tbeat),
      .i_tinval_valid(i_tinval_valid),
      .i_tinval_queue(i_tinval_queue),
      .i_h_want      (i_h_want),
      .i_h_queue     (i_h_queue),
      .i_h_load_no   (i_h_load_no),
      .o_h_have      (h_have[1]),
      .o_h_bank      (h_bank[1]),
      .i_h_take      (i_h_take),
      .i_h_ren       (i_h_ren),
      .i_h_rbank     (i_h_rbank),
      .i_h_rphase    (i_h_rphase),
      .o_h_taps      (h_taps[1]),
      .i_v_want      (i_v_want),
      .i_v_queue     (i_v_queue),
      .i_v_load_no   (i_v_load_no),
      .o_v_have      (v_have[1]),
      .o_v_bank      (v_bank[1]),
      .i_v_take      (i_v_take),
      .i_v_ren       (i_v_ren),
      .i_v_rbank     (i_v_rbank),
      .i_v_rphase    (i_v_rphase),
      .o_v_taps      (v_taps[1])
  );

  // Common start, reset in the first cycle
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  // Table server contract: beats only during a copy, of the requested kind, in
  // index order from 0, the last one with the last index of the kind
  logic [5:0] beat_index_r;
  logic       in_copy;

  assign in_copy = gold.copy_state_r == COPY_BEATS;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || gold.copy_state_r == COPY_REQ) beat_index_r <= '0;
    else if (i_tbeat_valid) beat_index_r <= beat_index_r + 1'b1;
  end

  // Scaler contract: a take only of a table that is there, and vertical reads
  // only of the bank taken last
  logic taken_r = 1'b0;
  logic taken_bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_r <= 1'b0;
    end else if (i_v_take) begin
      taken_r      <= 1'b1;
      taken_bank_r <= v_bank[0];
    end
  end

  always_comb begin
    if (first_r) assume (!i_rst_n);
    if (i_tbeat_valid) begin
      assume (in_copy);
      assume (i_tbeat.kind == treq[0].kind);
      assume (32'(i_tbeat.index) == 32'(beat_index_r));
      assume (i_tbeat.last == (32'(i_tbeat.index) == (gold.copy_kind_r ? V_WORDS : H_WORDS) - 1));
    end
    if (i_h_take) assume (h_have[0]);
    if (i_v_take) assume (v_have[0]);
    if (i_v_ren) assume (taken_r && i_v_rbank == taken_bank_r);
  end

  // Words of the vertical RAM that only the mutant wrote since
  logic [WORDS-1:0] dirty_r = '0;
  logic             rst_prev_r = 1'b0;

  always_ff @(posedge i_clk) begin
    rst_prev_r <= !i_rst_n;
    if (gate.v_wen_r) dirty_r[gold.v_waddr_r] <= !gold.v_wen_r;
  end

  logic [WORDS-1:0][COLS-1:0] v_col_same;
  logic [WORDS-1:0]           word_same;

  for (genvar word = 0; word < WORDS; word++) begin : g_v_word
    for (genvar col = 0; col < COLS; col++) begin : g_v_col
      assign v_col_same[word][col] =
          gold.u_v_ram.g_macro.g_row[0].g_col[col].g_32x46.u_macro.mem[word] ==
          gate.u_v_ram.g_macro.g_row[0].g_col[col].g_32x46.u_macro.mem[word];
    end
    assign word_same[word] = v_col_same[word] == '1;
  end

  // Everything but the vertical write enable, RAM and read data is the same.
  // The horizontal RAMs are left out, with their taps, because their write
  // registers are in the list and their reads come from the inputs, so both
  // copies give them the same pins from the common start.
  logic state_same;

  assign state_same = gold.tag_r == gate.tag_r && gold.held_r == gate.held_r &&
      gold.held_valid_r == gate.held_valid_r && gold.copy_state_r == gate.copy_state_r &&
      gold.copy_kind_r == gate.copy_kind_r && gold.copy_bank_r == gate.copy_bank_r &&
      gold.copy_queue_r == gate.copy_queue_r && gold.copy_stale_r == gate.copy_stale_r &&
      gold.prefer_v_r == gate.prefer_v_r && gold.h_wdata_r == gate.h_wdata_r &&
      gold.v_wdata_r == gate.v_wdata_r && gold.h_waddr_r == gate.h_waddr_r &&
      gold.v_waddr_r == gate.v_waddr_r && gold.h_wen_r == gate.h_wen_r &&
      gold.g_h_port[0].sel_r == gate.g_h_port[0].sel_r &&
      gold.g_h_port[1].sel_r == gate.g_h_port[1].sel_r && gold.v_sel_r == gate.v_sel_r &&
      gold.g_h_port[0].u_h_ram.g_macro.rrow_r == gate.g_h_port[0].u_h_ram.g_macro.rrow_r &&
      gold.g_h_port[1].u_h_ram.g_macro.rrow_r == gate.g_h_port[1].u_h_ram.g_macro.rrow_r &&
      gold.u_v_ram.g_macro.rrow_r == gate.u_v_ram.g_macro.rrow_r;

  // A word is covered when it is clean or the write in flight cleans it
  function automatic logic covered(int unsigned word);
    return !dirty_r[word] || (gold.v_wen_r && 32'(gold.v_waddr_r) == word);
  endfunction

  // Taps are used in the cycle after their read
  logic ren_prev_r = 1'b0;

  always_ff @(posedge i_clk) ren_prev_r <= i_v_ren;

  always_comb begin
    if (first_r) begin
      assume (state_same && gold.v_wen_r == gate.v_wen_r && dirty_r == '0);
      for (int unsigned word = 0; word < WORDS; word++) assume (word_same[word]);
    end
    assert (state_same);
    assert (gate.v_wen_r == (gold.v_wen_r || rst_prev_r));
    for (int unsigned word = 0; word < WORDS; word++) begin
      if (!dirty_r[word]) assert (word_same[word]);
    end

    // A valid or held vertical bank holds no word that only the mutant wrote
    for (int unsigned bank = 0; bank < 2; bank++) begin
      for (int unsigned index = 0; index < V_WORDS; index++) begin
        if (gold.tag_r[1][bank].valid) assert (!dirty_r[bank*V_WORDS+index]);
        if (gold.held_valid_r[1] && gold.held_r[1] == bank) assert (!dirty_r[bank*V_WORDS+index]);
      end
    end
    if (taken_r) assert (gold.held_valid_r[1] && gold.held_r[1] == taken_bank_r);

    // During a vertical copy the words already sent are covered
    if (!rst_prev_r && gold.copy_kind_r && (in_copy || gold.copy_state_r == COPY_FILL)) begin
      for (int unsigned index = 0; index < V_WORDS; index++) begin
        if (index < 32'(beat_index_r) || gold.copy_state_r == COPY_FILL) begin
          assert (covered(32'(gold.copy_bank_r) * V_WORDS + index));
        end
      end
    end

    // Every other output, the vertical taps right after a read
    assert (treq_valid[0] == treq_valid[1] && treq[0] == treq[1]);
    assert (h_have[0] == h_have[1] && h_bank[0] == h_bank[1]);

    assert (v_have[0] == v_have[1] && v_bank[0] == v_bank[1]);
    if (ren_prev_r) assert (v_taps[0] == v_taps[1]);
  end

endmodule
