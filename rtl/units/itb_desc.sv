// Job lifecycle of the sixteen queues. Each queue owns two job tags, the oldest
// job and one prefetched behind it, and each tag owns one 256-byte slot of the
// descriptor store. One fetch engine reads descriptors and table bursts for all
// queues, one reader pulls a slot out of the store either for itb_desc_check or
// to build the job handed to the walker, itb_desc_tables loads and serves the
// tables, and completions and faults are retired per queue strictly in job order.
module itb_desc
  import itb_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  itb_qcfg_t   [QUEUES-1:0] i_qcfg,
    input  logic        [QUEUES-1:0] i_abort,
    input  logic        [QUEUES-1:0] i_resume,
    output itb_qstat_t  [QUEUES-1:0] o_qstat,
    output logic        [QUEUES-1:0] o_done,
    output logic                     o_fault_valid,
    output itb_fault_t               o_fault,
    output logic                     o_dreq_valid,
    input  logic                     i_dreq_ready,
    output itb_dreq_t                o_dreq,
    input  logic                     i_dbeat_valid,
    input  itb_dbeat_t               i_dbeat,
    output logic                     o_job_valid,
    input  logic                     i_job_ready,
    output itb_job_t                 o_job,
    input  logic                     i_walk_done_valid,
    input  itb_tag_t                 i_walk_done_tag,
    output logic        [  TAGS-1:0] o_aborted,
    input  logic                     i_rd_err_valid,
    input  itb_buserr_t              i_rd_err,
    input  logic                     i_wr_err_valid,
    input  itb_buserr_t              i_wr_err,
    input  logic                     i_retire_valid,
    input  itb_retire_t              i_retire,
    input  logic                     i_record_valid,
    input  itb_tag_t                 i_record_tag,

    // Table store
    input  logic       [TBL_CLIENTS-1:0] i_treq_valid,
    output logic       [TBL_CLIENTS-1:0] o_treq_ready,
    input  itb_treq_t  [TBL_CLIENTS-1:0] i_treq,
    output logic       [TBL_CLIENTS-1:0] o_tbeat_valid,
    output itb_tbeat_t                   o_tbeat,
    output logic                         o_tinval_valid,
    output itb_queue_t                   o_tinval_queue
);

  localparam int unsigned WORDS = DESC_BYTES / BEAT_BYTES;
  localparam int unsigned WORD_W = $clog2(WORDS);
  localparam int unsigned STORE_DEPTH = TAGS * WORDS;
  localparam int unsigned STORE_ADDR_W = $clog2(STORE_DEPTH);
  localparam int unsigned DESC_BITS = DESC_BYTES * 8;
  localparam int unsigned SLOT_W = ADDR_W - 8;
  localparam int unsigned CTRL_WORD = 32'h80;
  localparam int unsigned BIT_WAIVE = 24;
  localparam int unsigned BIT_IRQ = 25;
  localparam int unsigned BIT_LOAD_CLUT = 27;
  localparam int unsigned BIT_LOAD_COEF = 28;
  localparam int unsigned TABLES_WORD = 32'h9C;
  localparam int unsigned BURST_W = 5;
  localparam int unsigned OFFSET_W = BURST_W + 2;

  typedef logic [TAG_W-1:0] tag_index_t;

  typedef enum logic [1:0] {
    READ_IDLE,
    READ_LOAD,
    READ_FINISH,
    READ_CHECK
  } read_state_e;

  // Helpers
  function automatic logic [TAG_W:0] pick_rr(logic [TAGS-1:0] request, tag_index_t pointer);
    logic [TAGS-1:0] upper;
    logic [ TAG_W:0] result;
    upper  = request & ~((TAGS'(1) << pointer) - 1'b1);
    result = '0;
    for (int i = TAGS - 1; i >= 0; i--) begin
      if (request[i]) result = {1'b1, TAG_W'(i)};
    end
    for (int i = TAGS - 1; i >= 0; i--) begin
      if (upper[i]) result = {1'b1, TAG_W'(i)};
    end
    return result;
  endfunction

  function automatic itb_index_t ring_mask(logic [RING_LOG2_W-1:0] log2);
    return ~(itb_index_t'('1) << log2);
  endfunction

  function automatic itb_index_t ring_next(itb_index_t index, logic [RING_LOG2_W-1:0] log2);
    return (index + 1'b1) & ring_mask(log2);
  endfunction

  function automatic logic [31:0] desc_word(logic [DESC_BITS-1:0] raw, int unsigned offset);
    return raw[offset*8+:32];
  endfunction

  // Reserved descriptor bits are not decoded, and the fence, interrupt and table
  // load bits are read from the control word directly
  // verilator lint_off UNUSEDSIGNAL
  function automatic itb_surf_t decode_surf(logic [DESC_BITS-1:0] raw, int unsigned offset);
    itb_surf_t surf;
    logic [31:0] format_word;
    format_word  = desc_word(raw, offset + 4);
    surf.base    = {format_word[7:0], desc_word(raw, offset)};
    surf.fmt     = itb_fmt_e'(format_word[12:8]);
    surf.premult = format_word[13];
    surf.solid   = format_word[14];
    surf.swizzle = format_word[23:16];
    surf.color   = desc_word(raw, offset);
    surf.stride  = desc_word(raw, offset + 8) [15:0];
    surf.stride1 = desc_word(raw, offset + 8) [31:16];
    surf.surf_w  = desc_word(raw, offset + 12) [COORD_W-1:0];
    surf.surf_h  = desc_word(raw, offset + 12) [16+:COORD_W];
    surf.x       = desc_word(raw, offset + 16) [COORD_W-1:0];
    surf.y       = desc_word(raw, offset + 16) [16+:COORD_W];
    surf.w       = desc_word(raw, offset + 20) [COORD_W-1:0];
    surf.h       = desc_word(raw, offset + 20) [16+:COORD_W];
    surf.base1   = {desc_word(raw, offset + 28) [7:0], desc_word(raw, offset + 24)};
    return surf;
  endfunction

  function automatic itb_axis_step_t decode_step(logic [DESC_BITS-1:0] raw, int unsigned offset,
                                                 logic poly);
    itb_axis_step_t axis;
    axis.step = desc_word(raw, offset) [STEP_W-1:0];
    axis.inv  = desc_word(raw, offset + 16);
    axis.poly = poly;
    return axis;
  endfunction

  // Job fields that come from the descriptor alone
  function automatic itb_job_t decode_job(logic [DESC_BITS-1:0] raw);
    itb_job_t job;
    logic [31:0] ctrl;
    logic [31:0] misc;
    ctrl            = desc_word(raw, CTRL_WORD);
    misc            = desc_word(raw, 32'h88);
    job             = '0;
    job.src1        = decode_surf(raw, 32'h00);
    job.src2        = decode_surf(raw, 32'h20);
    job.mask        = decode_surf(raw, 32'h40);
    job.dst         = decode_surf(raw, 32'h60);
    job.opkind      = itb_opkind_e'(ctrl[1:0]);
    job.pd          = itb_pd_e'(ctrl[7:4]);
    job.rop3        = ctrl[15:8];
    job.mode        = itb_mode_e'(ctrl[18:16]);
    job.src2_is_dst = ctrl[19];
    job.src1_en     = ctrl[20];
    job.src2_en     = ctrl[21];
    job.mask_en     = ctrl[22];
    job.repeat_en   = ctrl[23];
    job.dither      = ctrl[26];
    job.brush_org_y = ctrl[31:29];
    job.fill        = desc_word(raw, 32'h84);
    job.galpha      = misc[7:0];
    job.csc1        = itb_csc_e'(misc[11:8]);
    job.csc2        = itb_csc_e'(misc[15:12]);
    job.cscd        = itb_csc_e'(misc[19:16]);
    job.clip_en     = misc[23:20];
    job.brush_org_x = misc[30:28];
    job.brush_fg    = desc_word(raw, 32'h8C);
    job.brush_bg    = desc_word(raw, 32'h90);
    job.brush       = {desc_word(raw, 32'h98), desc_word(raw, 32'h94)};
    for (int k = 0; k < 4; k++) begin
      job.clip[k].x0 = desc_word(raw, 32'hA0 + 8 * k) [COORD_W-1:0];
      job.clip[k].y0 = desc_word(raw, 32'hA0 + 8 * k) [16+:COORD_W];
      job.clip[k].x1 = desc_word(raw, 32'hA4 + 8 * k) [COORD_W-1:0];
      job.clip[k].y1 = desc_word(raw, 32'hA4 + 8 * k) [16+:COORD_W];
    end
    job.s1_h = decode_step(raw, 32'hC0, misc[24]);
    job.s1_v = decode_step(raw, 32'hC4, misc[25]);
    job.s2_h = decode_step(raw, 32'hC8, misc[26]);
    job.s2_v = decode_step(raw, 32'hCC, misc[27]);
    return job;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Per-tag job state
  itb_jstate_e [  TAGS-1:0]               state_r;
  itb_jstate_e [  TAGS-1:0]               state_nxt;
  itb_index_t  [  TAGS-1:0]               index_r;
  logic        [  TAGS-1:0][  SLOT_W-1:0] slot_r;
  itb_syn_e    [  TAGS-1:0]               syn_r;
  itb_addr_t   [  TAGS-1:0]               fault_addr_r;
  itb_sid_t    [  TAGS-1:0]               sid_r;
  itb_prot_t   [  TAGS-1:0]               prot_r;
  logic        [  TAGS-1:0]               faulted_r;
  logic        [  TAGS-1:0]               handed_r;
  logic        [  TAGS-1:0]               handed_nxt;
  logic        [  TAGS-1:0]               aborted_r;
  logic        [  TAGS-1:0]               discard_r;
  logic        [  TAGS-1:0]               discard_nxt;
  logic        [  TAGS-1:0]               retire_wait_r;
  logic        [  TAGS-1:0]               retire_wait_nxt;
  logic        [  TAGS-1:0]               waive_r;
  logic        [  TAGS-1:0]               irq_r;
  logic        [  TAGS-1:0][         1:0] overlap_r;
  logic        [  TAGS-1:0]               load_clut_r;
  logic        [  TAGS-1:0]               load_coef_r;
  logic        [  TAGS-1:0][  SLOT_W-1:0] tables_r;
  logic        [  TAGS-1:0]               load_started_r;

  // Per-queue state
  itb_index_t  [QUEUES-1:0]               head_r;
  itb_index_t  [QUEUES-1:0]               next_r;
  logic        [QUEUES-1:0]               old_r;
  logic        [QUEUES-1:0]               halt_r;
  logic        [QUEUES-1:0][LOADNO_W-1:0] load_no_r;
  logic        [QUEUES-1:0]               done_r;
  logic        [QUEUES-1:0]               skip_r;
  logic        [QUEUES-1:0]               resume_r;

  function automatic tag_index_t tag_of(itb_queue_t queue, logic parity);
    return {queue, parity};
  endfunction

  function automatic logic walker_owns(itb_jstate_e state, logic handed);
    return handed && (state inside {JS_READY, JS_RUN, JS_DRAIN, JS_RECORD});
  endfunction

  // Queue views
  itb_jstate_e [QUEUES-1:0] old_state;
  itb_jstate_e [QUEUES-1:0] young_state;
  logic        [QUEUES-1:0] old_walked;

  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      old_state[q]   = state_r[tag_of(QUEUE_W'(q), old_r[q])];
      young_state[q] = state_r[tag_of(QUEUE_W'(q), !old_r[q])];
      old_walked[q]  = (old_state[q] == JS_DRAIN) || (old_state[q] == JS_RECORD);
    end
  end

  // Descriptor fetch
  logic       [  QUEUES-1:0] fetch_pending;
  logic       [  QUEUES-1:0] fetch_parity;
  itb_index_t [  QUEUES-1:0] fetch_next;
  logic                      fetch_go;
  tag_index_t                fetch_go_tag;
  logic                      slot_valid;
  tag_index_t                slot_tag;
  logic       [  SLOT_W-1:0] slot;
  tag_index_t                beat_tag;
  logic       [  WORD_W-1:0] beat_pos;
  logic                      beat_error;
  itb_syn_e                  beat_syn;
  itb_addr_t                 beat_addr;
  logic                      fetch_done;
  logic                      beat_table;
  logic       [OFFSET_W-1:0] beat_offset;
  logic                      tload_valid;
  logic                      tload_ready;
  itb_dreq_t                 tload;
  logic       [ BURST_W-1:0] tload_burst;
  logic                      tload_rt;
  itb_queue_t                tload_queue;

  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      logic none;
      logic one;
      none = (old_state[q] == JS_IDLE);
      one = !none && (young_state[q] == JS_IDLE) && (old_state[q] != JS_FETCH) &&
          (old_state[q] != JS_HALT) && !faulted_r[tag_of(QUEUE_W'(q), old_r[q])];
      fetch_next[q] = next_r[q] & ring_mask(i_qcfg[q].ring_log2);
      fetch_pending[q] = i_qcfg[q].enable && !halt_r[q] && (fetch_next[q] != i_qcfg[q].tail) &&
          (none || one);
      fetch_parity[q] = none ? old_r[q] : !old_r[q];
    end
  end

  itb_desc_fetch u_fetch (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_qcfg       (i_qcfg),
      .i_pending    (fetch_pending),
      .i_parity     (fetch_parity),
      .i_next       (fetch_next),
      .o_start      (fetch_go),
      .o_start_tag  (fetch_go_tag),
      .o_slot_valid (slot_valid),
      .o_slot_tag   (slot_tag),
      .o_slot       (slot),
      .o_dreq_valid (o_dreq_valid),
      .i_dreq_ready (i_dreq_ready),
      .o_dreq       (o_dreq),
      .i_tload_valid(tload_valid),
      .o_tload_ready(tload_ready),
      .i_tload      (tload),
      .i_tload_burst(tload_burst),
      .i_tload_rt   (tload_rt),
      .i_tload_tag  (tag_of(tload_queue, old_r[tload_queue])),
      .i_dbeat_valid(i_dbeat_valid),
      .i_dbeat_resp (i_dbeat.resp),
      .i_dbeat_last (i_dbeat.last),
      .o_beat_tag   (beat_tag),
      .o_beat_pos   (beat_pos),
      .o_beat_table (beat_table),
      .o_beat_offset(beat_offset),
      .o_beat_error (beat_error),
      .o_beat_syn   (beat_syn),
      .o_done       (fetch_done)
  );

  assign tload_queue = tload.queue;

  // A read fault reports the address of its burst
  always_comb begin
    if (beat_table) begin
      beat_addr = {tables_r[beat_tag], 8'h00} + ADDR_W'({beat_offset[OFFSET_W-1:2], 7'h00});
    end else begin
      beat_addr = {slot_r[beat_tag], beat_pos[WORD_W-1], 7'h00};
    end
  end

  // Table loads and the table server
  logic       [QUEUES-1:0]             load_request;
  logic       [QUEUES-1:0]             load_clut;
  logic       [QUEUES-1:0]             load_coef;
  logic       [QUEUES-1:0][SLOT_W-1:0] load_base;
  itb_sid_t   [QUEUES-1:0]             load_sid;
  itb_prot_t  [QUEUES-1:0]             load_prot;
  logic       [QUEUES-1:0]             load_stop;
  logic       [QUEUES-1:0]             load_busy;
  logic       [QUEUES-1:0]             queue_rt;
  logic                                load_go;
  itb_queue_t                          load_go_queue;

  // Only the oldest job of a queue loads, so no tile of an earlier job can still copy
  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      tag_index_t old_tag;
      old_tag = tag_of(QUEUE_W'(q), old_r[q]);
      load_request[q] = (state_r[old_tag] == JS_LOAD) && !faulted_r[old_tag] &&
          !load_started_r[old_tag] && (load_clut_r[old_tag] || load_coef_r[old_tag]);
      load_clut[q] = load_clut_r[old_tag];
      load_coef[q] = load_coef_r[old_tag];
      load_base[q] = tables_r[old_tag];
      load_sid[q] = sid_r[old_tag];
      load_prot[q] = prot_r[old_tag];
      load_stop[q] = faulted_r[old_tag];
      queue_rt[q] = i_qcfg[q].rt;
    end
  end

  itb_desc_tables u_tables (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_rt              (queue_rt),
      .i_load_request    (load_request),
      .i_load_clut       (load_clut),
      .i_load_coef       (load_coef),
      .i_load_base       (load_base),
      .i_load_sid        (load_sid),
      .i_load_prot       (load_prot),
      .i_load_stop       (load_stop),
      .o_load_start      (load_go),
      .o_load_start_queue(load_go_queue),
      .o_load_busy       (load_busy),
      .o_tload_valid     (tload_valid),
      .i_tload_ready     (tload_ready),
      .o_tload           (tload),
      .o_tload_burst     (tload_burst),
      .o_tload_rt        (tload_rt),
      .i_tdata_valid     (i_dbeat_valid && beat_table),
      .i_tdata_queue     (beat_tag[TAG_W-1:1]),
      .i_tdata_offset    (beat_offset),
      .i_tdata           (i_dbeat.data),
      .i_tdata_last      (i_dbeat.last),
      .i_treq_valid      (i_treq_valid),
      .o_treq_ready      (o_treq_ready),
      .i_treq            (i_treq),
      .o_tbeat_valid     (o_tbeat_valid),
      .o_tbeat           (o_tbeat),
      .o_tinval_valid    (o_tinval_valid),
      .o_tinval_queue    (o_tinval_queue)
  );

  // Descriptor store, beat writes always win the port
  logic                                       store_en;
  logic                                       store_we;
  logic        [STORE_ADDR_W-1:0]             store_addr;
  logic        [      BEAT_W-1:0]             store_rdata;
  read_state_e                                read_state_r;
  logic                                       read_handoff_r;
  tag_index_t                                 read_tag_r;
  logic        [        WORD_W:0]             read_issue_r;
  logic                                       read_pending_r;
  logic        [      WORD_W-1:0]             read_word_r;
  logic                                       read_live_r;
  logic        [       WORDS-1:0][BEAT_W-1:0] raw_r;
  logic                                       read_slot;

  assign read_slot  = (read_state_r == READ_LOAD) && !read_issue_r[WORD_W] && !store_we;
  assign store_en   = store_we || read_slot;
  assign store_we   = i_dbeat_valid && !beat_table;
  assign store_addr = store_we ? {beat_tag, beat_pos} : {read_tag_r, read_issue_r[WORD_W-1:0]};

  itb_ram_1p #(
      .DEPTH(STORE_DEPTH),
      .WIDTH(BEAT_W)
  ) u_store (
      .i_clk  (i_clk),
      .i_en   (store_en),
      .i_we   (store_we),
      .i_addr (store_addr),
      .i_wdata(i_dbeat.data),
      .o_rdata(store_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (read_pending_r) raw_r[read_word_r] <= store_rdata;
    if (read_slot) read_word_r <= read_issue_r[WORD_W-1:0];
  end

  // Decoded slot and its check
  itb_job_t        raw_job;
  logic     [31:0] raw_ctrl;
  logic            check_start;
  logic            check_busy;
  logic            check_done;
  itb_syn_e        check_syn;
  logic     [ 1:0] check_overlap;
  logic            check_result;

  assign raw_job = decode_job(raw_r);
  assign raw_ctrl = desc_word(raw_r, CTRL_WORD);
  assign check_start = (read_state_r == READ_FINISH) && !read_handoff_r && read_live_r;
  assign check_result = (read_state_r == READ_CHECK) && check_done && read_live_r &&
      (state_r[read_tag_r] == JS_VALIDATE);

  itb_desc_check u_check (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (check_start),
      .i_job     (raw_job),
      .o_busy    (check_busy),
      .o_done    (check_done),
      .o_syndrome(check_syn),
      .o_overlap (check_overlap)
  );

  // Reader selection: a job for the walker first, else a slot to validate
  logic       [QUEUES-1:0] hand_request;
  logic       [QUEUES-1:0] hand_parity;
  logic       [QUEUES-1:0] hand_rt;
  logic       [   TAG_W:0] hand_pick;
  tag_index_t              hand_pointer_r;
  logic                    hand_go;
  tag_index_t              hand_tag;
  logic       [  TAGS-1:0] validate_request;
  logic       [   TAG_W:0] validate_pick;
  tag_index_t              validate_pointer_r;
  logic                    validate_go;
  logic                    job_valid_r;
  itb_job_t                job_r;

  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      tag_index_t old_tag;
      tag_index_t young_tag;
      logic       old_ready;
      logic       young_ready;
      old_tag = tag_of(QUEUE_W'(q), old_r[q]);
      young_tag = tag_of(QUEUE_W'(q), !old_r[q]);
      old_ready = (state_r[old_tag] == JS_READY) && !handed_r[old_tag] && !faulted_r[old_tag];
      young_ready = (state_r[young_tag] == JS_READY) && !handed_r[young_tag] &&
          !faulted_r[young_tag] && old_walked[q];
      hand_request[q] = !halt_r[q] && (old_ready || young_ready);
      hand_parity[q] = old_ready ? old_r[q] : !old_r[q];
      hand_rt[q] = hand_request[q] && i_qcfg[q].rt;
    end
    for (int t = 0; t < TAGS; t++) validate_request[t] = (state_r[t] == JS_VALIDATE);
  end

  assign hand_pick = pick_rr(TAGS'((hand_rt != '0) ? hand_rt : hand_request), hand_pointer_r);
  assign validate_pick = pick_rr(validate_request, validate_pointer_r);
  assign hand_go = (read_state_r == READ_IDLE) && !check_busy && !job_valid_r && hand_pick[TAG_W];
  assign hand_tag = {hand_pick[QUEUE_W-1:0], hand_parity[hand_pick[QUEUE_W-1:0]]};
  assign validate_go = (read_state_r == READ_IDLE) && !check_busy && !hand_go &&
      validate_pick[TAG_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_state_r       <= READ_IDLE;
      read_handoff_r     <= 1'b0;
      read_issue_r       <= '0;
      read_pending_r     <= 1'b0;
      read_live_r        <= 1'b0;
      hand_pointer_r     <= '0;
      validate_pointer_r <= '0;
    end else begin
      read_pending_r <= read_slot;
      if (read_slot) read_issue_r <= read_issue_r + 1'b1;
      if (!read_handoff_r && (state_r[read_tag_r] != JS_VALIDATE)) read_live_r <= 1'b0;

      case (read_state_r)
        READ_IDLE: begin
          read_issue_r <= '0;
          if (hand_go) begin
            read_state_r   <= READ_LOAD;
            read_handoff_r <= 1'b1;
            hand_pointer_r <= TAG_W'(hand_pick[QUEUE_W-1:0]) + 1'b1;
          end else if (validate_go) begin
            read_state_r       <= READ_LOAD;
            read_handoff_r     <= 1'b0;
            read_live_r        <= 1'b1;
            validate_pointer_r <= validate_pick[TAG_W-1:0] + 1'b1;
          end
        end
        READ_LOAD: begin
          if (read_pending_r && (read_word_r == WORD_W'(WORDS - 1))) read_state_r <= READ_FINISH;
        end
        READ_FINISH: read_state_r <= (check_start ? READ_CHECK : READ_IDLE);
        READ_CHECK: if (check_done) read_state_r <= READ_IDLE;
        default: read_state_r <= READ_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (hand_go) read_tag_r <= hand_tag;
    else if (validate_go) read_tag_r <= validate_pick[TAG_W-1:0];
  end

  // Job handed to the walker
  logic handoff_done;
  logic job_accept;

  assign handoff_done = (read_state_r == READ_FINISH) && read_handoff_r;
  assign job_accept   = job_valid_r && i_job_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_valid_r <= 1'b0;
      for (int q = 0; q < QUEUES; q++) load_no_r[q] <= '0;
    end else begin
      if (job_accept) job_valid_r <= 1'b0;
      if (handoff_done) job_valid_r <= 1'b1;
      if (load_go) load_no_r[load_go_queue] <= load_no_r[load_go_queue] + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (handoff_done) begin
      itb_job_t   job;
      itb_queue_t queue;
      queue = read_tag_r[TAG_W-1:1];
      job = raw_job;
      job.tag = itb_tag_t'(read_tag_r);
      job.index = index_r[read_tag_r];
      job.rec_addr = {slot_r[read_tag_r], 8'(RECORD_OFFSET)};
      job.sid = sid_r[read_tag_r];
      job.prot = prot_r[read_tag_r];
      job.overlap = overlap_r[read_tag_r];
      job.load_no = load_no_r[queue];
      job_r <= job;
    end
  end

  assign o_job_valid = i_rst_n && job_valid_r;
  assign o_job = job_r;

  // Faults raised this cycle, first one per job
  logic      [TAGS-1:0] fault_new;
  itb_syn_e  [TAGS-1:0] fault_new_syn;
  itb_addr_t [TAGS-1:0] fault_new_addr;

  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      logic       in_walker;
      itb_queue_t queue;
      queue = QUEUE_W'(t >> 1);
      in_walker = walker_owns(state_r[t], handed_r[t]);
      fault_new[t] = 1'b0;
      fault_new_syn[t] = SYN_NONE;
      fault_new_addr[t] = '0;
      if (!faulted_r[t]) begin
        if (beat_error && (beat_tag == TAG_W'(t)) &&
            (state_r[t] == (beat_table ? JS_LOAD : JS_FETCH))) begin
          fault_new[t] = 1'b1;
          fault_new_syn[t] = beat_syn;
          fault_new_addr[t] = beat_addr;
        end else if (i_rd_err_valid && (tag_index(i_rd_err.tag) == TAG_W'(t)) && in_walker) begin
          fault_new[t] = 1'b1;
          fault_new_syn[t] = (i_rd_err.resp == RESP_DECERR) ? SYN_RD_DECERR : SYN_RD_SLVERR;
          fault_new_addr[t] = i_rd_err.addr;
        end else if (i_wr_err_valid && (tag_index(i_wr_err.tag) == TAG_W'(t)) && in_walker) begin
          fault_new[t] = 1'b1;
          fault_new_syn[t] = (i_wr_err.resp == RESP_DECERR) ? SYN_WR_DECERR : SYN_WR_SLVERR;
          fault_new_addr[t] = i_wr_err.addr;
        end else if (i_abort[queue] && !halt_r[queue] && (state_r[t] >= JS_FETCH) &&
                     (state_r[t] <= JS_DRAIN) &&
                     !(i_record_valid && (tag_index(
                i_record_tag
            ) == TAG_W'(t)))) begin
          fault_new[t] = 1'b1;
          fault_new_syn[t] = SYN_ABORT;
        end
      end
    end
  end

  // Fault report port, lowest queue first
  logic       [QUEUES-1:0] report_request;
  logic                    report_go;
  itb_queue_t              report_queue;
  logic                    fault_valid_r;
  itb_fault_t              fault_r;

  always_comb begin
    report_go = 1'b0;
    report_queue = '0;
    for (int q = 0; q < QUEUES; q++) report_request[q] = !halt_r[q] && (old_state[q] == JS_HALT);
    for (int q = QUEUES - 1; q >= 0; q--) begin
      if (report_request[q]) begin
        report_go = 1'b1;
        report_queue = QUEUE_W'(q);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fault_valid_r <= 1'b0;
    else fault_valid_r <= report_go;
  end

  always_ff @(posedge i_clk) begin
    if (report_go) begin
      tag_index_t tag;
      tag = tag_of(report_queue, old_r[report_queue]);
      fault_r.queue <= report_queue;
      fault_r.syndrome <= syn_r[tag];
      fault_r.addr <= fault_addr_r[tag];
      fault_r.index <= index_r[tag];
    end
  end

  assign o_fault_valid = i_rst_n && fault_valid_r;
  assign o_fault = fault_r;

  // Per-tag lifecycle
  logic [QUEUES-1:0] record_go;
  logic [QUEUES-1:0] halt_go;
  logic [QUEUES-1:0] drop_go;
  logic [QUEUES-1:0] resume_go;

  // Failed retirements. A record write error comes with its retirement or after
  // it, so a job that is not yet faulted waits in RECORD until its fault is taken.
  logic [  TAGS-1:0] retire_ok;
  logic [  TAGS-1:0] retire_failed;

  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      logic hit;
      hit = i_retire_valid && (tag_index(i_retire.tag) == TAG_W'(t));
      retire_ok[t] = hit && i_retire.ok;
      retire_failed[t] = (hit && !i_retire.ok) || retire_wait_r[t];
    end
  end

  // In HALT a younger job still finishes. A completion sets DONE and is skipped at
  // RESUME, and a fault is dropped so the job runs again. RESUME waits for it.
  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      record_go[q] = (old_state[q] == JS_RECORD) && retire_ok[tag_of(QUEUE_W'(q), old_r[q])];
      halt_go[q]   = report_go && (report_queue == QUEUE_W'(q));
      drop_go[q]   = halt_r[q] && (old_state[q] == JS_HALT);
      resume_go[q] = halt_r[q] && (resume_r[q] || i_resume[q]) && (old_state[q] == JS_IDLE);
    end
  end

  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      itb_queue_t queue;
      logic       is_old;
      logic       faulted;
      queue = QUEUE_W'(t >> 1);
      is_old = (old_r[queue] == t[0]);
      faulted = faulted_r[t] || fault_new[t];
      state_nxt[t] = state_r[t];
      handed_nxt[t] = handed_r[t] || (hand_go && (hand_tag == TAG_W'(t)));
      discard_nxt[t] = discard_r[t];
      retire_wait_nxt[t] = 1'b0;

      case (state_r[t])
        JS_IDLE: begin
          if (fetch_go && (fetch_go_tag == TAG_W'(t))) begin
            state_nxt[t]  = JS_FETCH;
            handed_nxt[t] = 1'b0;
          end
        end
        JS_FETCH: begin
          if (fetch_done && (beat_tag == TAG_W'(t))) begin
            if (discard_r[t]) state_nxt[t] = JS_IDLE;
            else if (faulted) state_nxt[t] = JS_HALT;
            else state_nxt[t] = JS_VALIDATE;
            discard_nxt[t] = 1'b0;
          end
        end
        JS_VALIDATE: begin
          if (check_result && (read_tag_r == TAG_W'(t))) begin
            if (faulted || (check_syn != SYN_NONE)) state_nxt[t] = JS_HALT;
            else state_nxt[t] = JS_LOAD;
          end
        end
        JS_LOAD: begin
          if (faulted) begin
            if (!(load_started_r[t] && load_busy[queue])) state_nxt[t] = JS_HALT;
          end else if (load_clut_r[t] || load_coef_r[t]) begin
            if (load_started_r[t] && !load_busy[queue]) state_nxt[t] = JS_READY;
          end else if (is_old || (waive_r[t] && old_walked[queue])) begin
            state_nxt[t] = JS_READY;
          end
        end
        JS_READY: begin
          if (faulted && !handed_nxt[t]) state_nxt[t] = JS_HALT;
          else if (job_accept && (tag_index(job_r.tag) == TAG_W'(t))) state_nxt[t] = JS_RUN;
        end
        JS_RUN, JS_DRAIN: begin
          if (retire_failed[t]) begin
            if (faulted) state_nxt[t] = JS_HALT;
            else retire_wait_nxt[t] = 1'b1;
          end else if (i_record_valid && (tag_index(i_record_tag) == TAG_W'(t))) begin
            state_nxt[t] = JS_RECORD;
          end else if (i_walk_done_valid && (tag_index(i_walk_done_tag) == TAG_W'(t))) begin
            state_nxt[t] = JS_DRAIN;
          end
        end
        JS_RECORD: begin
          if (record_go[queue] && is_old) begin
            state_nxt[t] = JS_IDLE;
          end else if (retire_failed[t]) begin
            if (faulted) state_nxt[t] = JS_HALT;
            else retire_wait_nxt[t] = 1'b1;
          end
        end
        JS_HALT: if ((halt_go[queue] || drop_go[queue]) && is_old) state_nxt[t] = JS_IDLE;
        default: state_nxt[t] = JS_IDLE;
      endcase

      // The older job halts the queue, and a younger job the walker never saw is dropped
      if (halt_go[queue] && !is_old && !handed_r[t] && (state_r[t] != JS_IDLE)) begin
        if ((state_r[t] == JS_FETCH) && !(fetch_done && (beat_tag == TAG_W'(t)))) begin
          discard_nxt[t] = 1'b1;
        end else begin
          state_nxt[t] = JS_IDLE;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < TAGS; t++) begin
      if (!i_rst_n) begin
        state_r[t] <= JS_IDLE;
        faulted_r[t] <= 1'b0;
        load_started_r[t] <= 1'b0;
        handed_r[t] <= 1'b0;
        aborted_r[t] <= 1'b0;
        discard_r[t] <= 1'b0;
        retire_wait_r[t] <= 1'b0;
      end else begin
        state_r[t] <= state_nxt[t];
        handed_r[t] <= handed_nxt[t];
        discard_r[t] <= discard_nxt[t];
        retire_wait_r[t] <= retire_wait_nxt[t];

        if (fetch_go && (fetch_go_tag == TAG_W'(t))) load_started_r[t] <= 1'b0;
        else if (load_go && (tag_of(load_go_queue, old_r[load_go_queue]) == TAG_W'(t))) begin
          load_started_r[t] <= 1'b1;
        end

        if (fetch_go && (fetch_go_tag == TAG_W'(t))) faulted_r[t] <= 1'b0;
        else if (fault_new[t] || (check_result && (read_tag_r == TAG_W'(t)) &&
                                  (check_syn != SYN_NONE))) begin
          faulted_r[t] <= 1'b1;
        end

        // A fault that lands after the walker took the job is reported as an abort
        // to it, unless wdma has retired the job already
        if (i_retire_valid && (tag_index(i_retire.tag) == TAG_W'(t))) begin
          aborted_r[t] <= 1'b0;
        end else if (fault_new[t] && handed_nxt[t] && (state_r[t] != JS_FETCH) &&
                     !retire_wait_r[t]) begin
          aborted_r[t] <= 1'b1;
        end
      end
    end
  end

  // Per-tag data
  always_ff @(posedge i_clk) begin
    for (int t = 0; t < TAGS; t++) begin
      itb_queue_t queue;
      queue = QUEUE_W'(t >> 1);
      if (fetch_go && (fetch_go_tag == TAG_W'(t))) begin
        index_r[t] <= fetch_next[queue];
      end
      if (slot_valid && (slot_tag == TAG_W'(t))) slot_r[t] <= slot;
      if (fault_new[t]) begin
        syn_r[t]        <= fault_new_syn[t];
        fault_addr_r[t] <= fault_new_addr[t];
      end else if (check_result && (read_tag_r == TAG_W'(t)) && !faulted_r[t]) begin
        syn_r[t]        <= check_syn;
        fault_addr_r[t] <= '0;
      end
      if (check_result && (read_tag_r == TAG_W'(t))) begin
        waive_r[t]     <= raw_ctrl[BIT_WAIVE];
        irq_r[t]       <= raw_ctrl[BIT_IRQ];
        overlap_r[t]   <= check_overlap;
        load_clut_r[t] <= raw_ctrl[BIT_LOAD_CLUT];
        load_coef_r[t] <= raw_ctrl[BIT_LOAD_COEF];
        tables_r[t]    <= desc_word(raw_r, TABLES_WORD);
      end

      // Table bursts already carry the job's stream ID and PROT
      if ((load_go && (tag_of(
              load_go_queue, old_r[load_go_queue]
          ) == TAG_W'(t))) ||
              ((state_r[t] == JS_LOAD) && (state_nxt[t] == JS_READY) && !load_started_r[t])) begin
        sid_r[t]  <= i_qcfg[queue].sid;
        prot_r[t] <= i_qcfg[queue].prot;
      end
    end
  end

  // Per-queue ring state
  always_ff @(posedge i_clk) begin
    for (int q = 0; q < QUEUES; q++) begin
      if (!i_rst_n) begin
        head_r[q] <= '0;
        next_r[q] <= '0;
        old_r[q] <= 1'b0;
        halt_r[q] <= 1'b0;
        done_r[q] <= 1'b0;
        skip_r[q] <= 1'b0;
        resume_r[q] <= 1'b0;
      end else begin
        logic [RING_LOG2_W-1:0] log2;
        log2 = i_qcfg[q].ring_log2;
        done_r[q] <= 1'b0;

        if (fetch_go && (fetch_go_tag[TAG_W-1:1] == QUEUE_W'(q))) begin
          next_r[q] <= ring_next(next_r[q], log2);
        end

        if (record_go[q]) begin
          if (halt_r[q]) skip_r[q] <= 1'b1;
          else head_r[q] <= ring_next(head_r[q], log2);
          old_r[q]  <= !old_r[q];
          done_r[q] <= irq_r[tag_of(QUEUE_W'(q), old_r[q])];
        end

        // HEAD stays on the failed descriptor until RESUME
        if (halt_go[q]) begin
          halt_r[q] <= 1'b1;
          old_r[q]  <= !old_r[q];
        end
        if (drop_go[q]) old_r[q] <= !old_r[q];

        if (halt_r[q] && i_resume[q]) resume_r[q] <= 1'b1;
        if (resume_go[q]) begin
          itb_index_t restart;
          restart = (head_r[q] + (skip_r[q] ? 12'd2 : 12'd1)) & ring_mask(log2);
          halt_r[q]   <= 1'b0;
          resume_r[q] <= 1'b0;
          skip_r[q]   <= 1'b0;
          head_r[q]   <= restart;
          next_r[q]   <= restart;
        end
      end
    end
  end

  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      o_qstat[q].head  = head_r[q] & ring_mask(i_qcfg[q].ring_log2);
      o_qstat[q].state = halt_r[q] ? JS_HALT : old_state[q];
    end
  end

  assign o_done = i_rst_n ? done_r : '0;
  assign o_aborted = i_rst_n ? aborted_r : '0;

`ifndef SYNTHESIS
  a_job_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_job_valid && !i_job_ready |=> o_job_valid && $stable(
      o_job
  ));
  a_fault_syndrome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fault_valid |-> o_fault.syndrome != SYN_NONE);
  a_retire_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_retire_valid |-> state_r[tag_index(
      i_retire.tag
  )] inside {JS_RUN, JS_DRAIN, JS_RECORD});
  a_retire_ok_recorded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_retire_valid && i_retire.ok |-> state_r[tag_index(
      i_retire.tag
  )] == JS_RECORD);
  a_record_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_record_valid |-> state_r[tag_index(
      i_record_tag
  )] inside {JS_RUN, JS_DRAIN});
  a_retire_not_ok_faulted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_retire_valid && !i_retire.ok |=> faulted_r[tag_index(
      $past(i_retire.tag)
  )] || retire_wait_r[tag_index(
      $past(i_retire.tag)
  )]);
  a_walk_done_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_walk_done_valid |-> state_r[tag_index(
      i_walk_done_tag
  )] == JS_RUN);
  for (genvar t = 0; t < TAGS; t++) begin : g_tag_assert
    a_state_legal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r[t] <= JS_HALT);
    a_aborted_handed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) aborted_r[t] |-> handed_r[t]);
    a_halt_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (state_r[t] != JS_HALT) && (state_nxt[t] == JS_HALT) |->
        (state_r[t] >= JS_FETCH) && (state_r[t] <= JS_RECORD));
    a_retire_wait_walker :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        retire_wait_r[t] |-> !faulted_r[t] && (state_r[t] inside {JS_RUN, JS_DRAIN, JS_RECORD}));
    a_halt_faulted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r[t] == JS_HALT |-> faulted_r[t]);
    a_job_context_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_job_valid && (tag_index(
        o_job.tag
    ) == TAG_W'(t)) |-> (state_r[t^1] != JS_RUN) && (state_r[t] == JS_READY));
  end
  for (genvar q = 0; q < QUEUES; q++) begin : g_queue_assert
    a_young_behind_old :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        old_state[q] == JS_IDLE |-> young_state[q] == JS_IDLE);
    a_head_is_oldest :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !halt_r[q] && (old_state[q] != JS_IDLE) |->
        index_r[tag_of(
        QUEUE_W'(q), old_r[q]
    )] == o_qstat[q].head);
  end
`endif

endmodule
