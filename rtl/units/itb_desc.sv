// Job lifecycle of the sixteen queues. Each queue owns two job tags, the oldest
// job and one prefetched behind it, and each tag owns one 256-byte slot of the
// descriptor store. One fetch engine reads descriptors and table bursts for all
// queues, one reader pulls a slot out of the store either for itb_desc_check or
// to build the job handed to the walker, itb_desc_tables loads and serves the
// tables, itb_desc_fault collects and reports faults, and completions and faults
// are retired per queue strictly in job order.
module itb_desc
  import itb_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  itb_qcfg_t   [QUEUES-1:0] i_qcfg,
    input  logic        [QUEUES-1:0] i_abort,
    input  logic        [QUEUES-1:0] i_resume,
    output itb_qstat_t  [QUEUES-1:0] o_qstat,
    output logic        [QUEUES-1:0] o_unwalked,
    output logic        [QUEUES-1:0] o_done,
    output logic                     o_fault_valid,
    output itb_fault_t               o_fault,
    output logic                     o_dreq_valid,
    input  logic                     i_dreq_ready,
    output itb_dreq_t                o_dreq,
    output logic        [QUEUES-1:0] o_id0_wait,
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
  localparam int unsigned SLOT_W = ADDR_W - 8;
  localparam int unsigned BURST_W = 5;
  localparam int unsigned OFFSET_W = BURST_W + 2;

  typedef logic [TAG_W-1:0] tag_index_t;

  // Per-tag job state
  itb_jstate_e [  TAGS-1:0]               state_r;
  itb_jstate_e [  TAGS-1:0]               state_nxt;
  itb_index_t  [  TAGS-1:0]               index_r;
  logic        [  TAGS-1:0][  SLOT_W-1:0] slot_r;
  itb_sid_t    [  TAGS-1:0]               sid_r;
  itb_prot_t   [  TAGS-1:0]               prot_r;
  logic        [  TAGS-1:0]               faulted_r;
  logic        [  TAGS-1:0]               handed_r;
  logic        [  TAGS-1:0]               handed_nxt;
  logic        [  TAGS-1:0]               aborted_r;
  logic        [  TAGS-1:0]               retire_wait_r;
  logic        [  TAGS-1:0]               retire_wait_nxt;
  logic        [  TAGS-1:0]               waive_r;
  logic        [  TAGS-1:0]               irq_r;
  itb_meets_t  [  TAGS-1:0]               overlap_r;
  logic        [  TAGS-1:0]               load_clut_r;
  logic        [  TAGS-1:0]               load_coef_r;
  logic        [  TAGS-1:0][  SLOT_W-1:0] tables_r;
  logic        [  TAGS-1:0]               load_started_r;

  // Per-queue state
  itb_index_t  [QUEUES-1:0]               head;
  itb_index_t  [QUEUES-1:0]               next;
  logic        [QUEUES-1:0]               oldest;
  logic        [QUEUES-1:0]               halted;
  logic        [QUEUES-1:0][LOADNO_W-1:0] load_no_r;
  logic        [QUEUES-1:0]               rt_r;

  function automatic tag_index_t tag_of(itb_queue_t queue, logic parity);
    return {queue, parity};
  endfunction

  // Queue views
  itb_jstate_e [QUEUES-1:0] old_state;
  itb_jstate_e [QUEUES-1:0] young_state;
  logic        [QUEUES-1:0] old_walked;

  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      old_state[q]   = state_r[tag_of(QUEUE_W'(q), oldest[q])];
      young_state[q] = state_r[tag_of(QUEUE_W'(q), !oldest[q])];
      old_walked[q]  = (old_state[q] == JS_DRAIN) || (old_state[q] == JS_RECORD);
    end
  end

  // Descriptor fetch
  logic       [  QUEUES-1:0] fetch_pending;
  logic       [  QUEUES-1:0] fetch_parity;
  logic       [  QUEUES-1:0] fetch_request_r;
  logic       [  QUEUES-1:0] fetch_parity_r;
  itb_index_t [  QUEUES-1:0] fetch_next;
  logic                      fetch_go;
  tag_index_t                fetch_go_tag;
  logic       [  QUEUES-1:0] fetch_wait;
  logic                      slot_valid;
  tag_index_t                slot_tag;
  logic       [  SLOT_W-1:0] slot;
  tag_index_t                beat_tag;
  logic       [  WORD_W-1:0] beat_pos;
  logic                      beat_error;
  itb_syn_e                  beat_syn;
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
          (old_state[q] != JS_HALT) && !faulted_r[tag_of(QUEUE_W'(q), oldest[q])];
      fetch_next[q] = next[q];
      fetch_pending[q] = i_qcfg[q].enable && !halted[q] && (fetch_next[q] != i_qcfg[q].tail) &&
          (none || one);
      fetch_parity[q] = none ? oldest[q] : !oldest[q];
    end
  end

  // Requests and the class are registered to keep the queue configuration off the
  // start path. A request seen a cycle late is harmless because the engine stays
  // busy for several cycles after a start. A request is not registered in a
  // cycle in which a job of its queue faults, because fetch_pending only sees the
  // fault flag a cycle later and no fetch may start once the halt is decided.
  logic [QUEUES-1:0] fault_now;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_request_r <= '0;
      rt_r <= '0;
    end else begin
      fetch_request_r <= fetch_pending & ~fault_now;
      for (int q = 0; q < QUEUES; q++) rt_r[q] <= i_qcfg[q].rt;
    end
  end

  always_ff @(posedge i_clk) fetch_parity_r <= fetch_parity;

  itb_desc_fetch u_fetch (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_qcfg       (i_qcfg),
      .i_rt         (rt_r),
      .i_pending    (fetch_request_r),
      .i_parity     (fetch_parity_r),
      .i_next       (fetch_next),
      .o_start      (fetch_go),
      .o_start_tag  (fetch_go_tag),
      .o_slot_valid (slot_valid),
      .o_slot_tag   (slot_tag),
      .o_slot       (slot),
      .o_dreq_valid (o_dreq_valid),
      .i_dreq_ready (i_dreq_ready),
      .o_dreq       (o_dreq),
      .o_fetch_wait (fetch_wait),
      .i_tload_valid(tload_valid),
      .o_tload_ready(tload_ready),
      .i_tload      (tload),
      .i_tload_burst(tload_burst),
      .i_tload_rt   (tload_rt),
      .i_tload_tag  (tag_of(tload_queue, oldest[tload_queue])),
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

  // Table loads and the table server
  logic       [QUEUES-1:0]             load_request;
  logic       [QUEUES-1:0]             load_request_r;
  logic       [QUEUES-1:0]             load_clut;
  logic       [QUEUES-1:0]             load_coef;
  logic       [QUEUES-1:0][SLOT_W-1:0] load_base;
  itb_sid_t   [QUEUES-1:0]             load_sid;
  itb_prot_t  [QUEUES-1:0]             load_prot;
  logic       [QUEUES-1:0]             load_stop;
  logic       [QUEUES-1:0]             load_busy;
  logic       [QUEUES-1:0]             load_wait;
  logic                                load_go;
  itb_queue_t                          load_go_queue;

  // Only the oldest job of a queue loads, so no tile of an earlier job can still copy
  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      tag_index_t old_tag;
      old_tag = tag_of(QUEUE_W'(q), oldest[q]);
      load_request[q] = (state_r[old_tag] == JS_LOAD) && !faulted_r[old_tag] &&
          !load_started_r[old_tag] && (load_clut_r[old_tag] || load_coef_r[old_tag]);
      load_clut[q] = load_clut_r[old_tag];
      load_coef[q] = load_coef_r[old_tag];
      load_base[q] = tables_r[old_tag];
      load_sid[q] = sid_r[old_tag];
      load_prot[q] = prot_r[old_tag];
      load_stop[q] = faulted_r[old_tag];
    end
  end

  // Registered for timing. A load that starts a cycle after its job faulted
  // issues no burst, because a faulted job stops the load engine at once. The
  // engine finds its job through the oldest tag, so a faulted job holds LOAD until
  // its request has left this register, and the halt cannot move that tag under
  // a load that is about to start.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) load_request_r <= '0;
    else load_request_r <= load_request;
  end

  itb_desc_tables u_tables (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_rt              (rt_r),
      .i_load_request    (load_request_r),
      .i_load_clut       (load_clut),
      .i_load_coef       (load_coef),
      .i_load_base       (load_base),
      .i_load_sid        (load_sid),
      .i_load_prot       (load_prot),
      .i_load_stop       (load_stop),
      .o_load_start      (load_go),
      .o_load_start_queue(load_go_queue),
      .o_load_busy       (load_busy),
      .o_load_wait       (load_wait),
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

  // Queues with ID 0 work to hand to itb_rdma, for QoS inheritance: a fetch due or
  // started, or a table load due or offering bursts. A request goes false in the
  // cycle after its start, when the engine's own term has taken over.
  logic [QUEUES-1:0] id0_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) id0_wait_r <= '0;
    else id0_wait_r <= fetch_pending | fetch_wait | load_request | load_wait;
  end

  assign o_id0_wait = id0_wait_r;

  // Descriptor store, reader, validation and the job handed to the walker
  logic                    store_we;
  logic       [QUEUES-1:0] hand_request;
  logic       [QUEUES-1:0] hand_parity;
  logic       [QUEUES-1:0] hand_rt;
  logic       [  TAGS-1:0] validating;
  logic                    hand_go;
  tag_index_t              hand_tag;
  logic                    check_result;
  tag_index_t              read_tag;
  itb_syn_e                check_syn;
  itb_meets_t              check_overlap;
  logic                    raw_waive;
  logic                    raw_irq;
  logic                    raw_load_clut;
  logic                    raw_load_coef;
  logic       [SLOT_W-1:0] raw_tables;
  logic                    job_accept;

  assign store_we = i_dbeat_valid && !beat_table;

  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      tag_index_t old_tag;
      tag_index_t young_tag;
      logic       old_ready;
      logic       young_ready;
      old_tag = tag_of(QUEUE_W'(q), oldest[q]);
      young_tag = tag_of(QUEUE_W'(q), !oldest[q]);
      old_ready = (state_r[old_tag] == JS_READY) && !handed_r[old_tag] && !faulted_r[old_tag];
      young_ready = (state_r[young_tag] == JS_READY) && !handed_r[young_tag] &&
          !faulted_r[young_tag] && old_walked[q];
      hand_request[q] = !halted[q] && (old_ready || young_ready);
      hand_parity[q] = old_ready ? oldest[q] : !oldest[q];
      hand_rt[q] = hand_request[q] && rt_r[q];
    end
    for (int t = 0; t < TAGS; t++) validating[t] = (state_r[t] == JS_VALIDATE);
  end

  itb_desc_read u_read (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_beat_we      (store_we),
      .i_beat_tag     (beat_tag),
      .i_beat_pos     (beat_pos),
      .i_beat_data    (i_dbeat.data),
      .i_hand_request (hand_request),
      .i_hand_parity  (hand_parity),
      .i_hand_rt      (hand_rt),
      .i_validating   (validating),
      .o_hand_go      (hand_go),
      .o_hand_tag     (hand_tag),
      .o_check_result (check_result),
      .o_read_tag     (read_tag),
      .o_check_syn    (check_syn),
      .o_check_overlap(check_overlap),
      .o_waive        (raw_waive),
      .o_irq          (raw_irq),
      .o_load_clut    (raw_load_clut),
      .o_load_coef    (raw_load_coef),
      .o_tables       (raw_tables),
      .i_index        (index_r),
      .i_slot         (slot_r),
      .i_sid          (sid_r),
      .i_prot         (prot_r),
      .i_overlap      (overlap_r),
      .i_load_no      (load_no_r),
      .o_job_valid    (o_job_valid),
      .i_job_ready    (i_job_ready),
      .o_job          (o_job),
      .o_job_accept   (job_accept)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int q = 0; q < QUEUES; q++) load_no_r[q] <= '0;
    end else begin
      if (load_go) load_no_r[load_go_queue] <= load_no_r[load_go_queue] + 1'b1;
    end
  end

  // Faults and their report
  logic       [  TAGS-1:0] fault_new;
  logic                    report_go;
  itb_queue_t              report_queue;
  logic       [QUEUES-1:0] halt_wait;

  // New faults per queue, a failed check included
  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      logic check_failed;
      check_failed = check_result && (read_tag[TAG_W-1:1] == QUEUE_W'(q)) &&
          (check_syn != SYN_NONE);
      fault_now[q] = fault_new[tag_of(QUEUE_W'(q), 1'b0)] || fault_new[tag_of(QUEUE_W'(q), 1'b1)] ||
          check_failed;
    end
  end

  // A halted queue must have nothing left on the bus, so the halt waits for a
  // younger job that is still fetching and for one the walker took and that has
  // faulted too, until its aborted bursts have retired
  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      tag_index_t young_tag;
      logic       young_walking;
      young_tag = tag_of(QUEUE_W'(q), !oldest[q]);
      young_walking = handed_r[young_tag] && faulted_r[young_tag] &&
          (young_state[q] inside {JS_READY, JS_RUN, JS_DRAIN});
      halt_wait[q] = (young_state[q] == JS_FETCH) || young_walking;
    end
  end

  itb_desc_fault u_fault (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_state       (state_r),
      .i_handed      (handed_r),
      .i_faulted     (faulted_r),
      .i_old         (oldest),
      .i_halt        (halted),
      .i_head        (head),
      .i_slot        (slot_r),
      .i_tables      (tables_r),
      .i_beat_error  (beat_error),
      .i_beat_tag    (beat_tag),
      .i_beat_table  (beat_table),
      .i_beat_half   (beat_pos[WORD_W-1]),
      .i_beat_burst  (beat_offset[OFFSET_W-1:2]),
      .i_beat_syn    (beat_syn),
      .i_rd_err_valid(i_rd_err_valid),
      .i_rd_err      (i_rd_err),
      .i_wr_err_valid(i_wr_err_valid),
      .i_wr_err      (i_wr_err),
      .i_abort       (i_abort),
      .i_record_valid(i_record_valid),
      .i_record_tag  (i_record_tag),
      .i_check_result(check_result),
      .i_check_tag   (read_tag),
      .i_check_syn   (check_syn),
      .i_halt_wait   (halt_wait),
      .o_fault_new   (fault_new),
      .o_report_go   (report_go),
      .o_report_queue(report_queue),
      .o_fault_valid (o_fault_valid),
      .o_fault       (o_fault)
  );

  // Per-tag lifecycle
  logic [QUEUES-1:0] record_go;
  logic [QUEUES-1:0] halt_go;
  logic [QUEUES-1:0] drop_go;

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
      record_go[q] = (old_state[q] == JS_RECORD) && retire_ok[tag_of(QUEUE_W'(q), oldest[q])];
      halt_go[q]   = report_go && (report_queue == QUEUE_W'(q));
      drop_go[q]   = halted[q] && (old_state[q] == JS_HALT);
    end
  end

  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      itb_queue_t queue;
      logic       is_old;
      logic       faulted;
      queue = QUEUE_W'(t >> 1);
      is_old = (oldest[queue] == t[0]);
      faulted = faulted_r[t] || fault_new[t];
      state_nxt[t] = state_r[t];
      handed_nxt[t] = handed_r[t] || (hand_go && (hand_tag == TAG_W'(t)));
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
            if (faulted) state_nxt[t] = JS_HALT;
            else state_nxt[t] = JS_VALIDATE;
          end
        end
        JS_VALIDATE: begin
          if (check_result && (read_tag == TAG_W'(t))) begin
            if (faulted || (check_syn != SYN_NONE)) state_nxt[t] = JS_HALT;
            else state_nxt[t] = JS_LOAD;
          end
        end
        JS_LOAD: begin
          if (faulted) begin
            if (!(is_old && (load_request[queue] || load_request_r[queue])) &&
                !(load_started_r[t] && load_busy[queue])) begin
              state_nxt[t] = JS_HALT;
            end
          end else if (load_clut_r[t] || load_coef_r[t]) begin
            if (load_started_r[t] && !load_busy[queue]) state_nxt[t] = JS_READY;
          end else if (is_old || (waive_r[t] && old_walked[queue])) begin
            state_nxt[t] = JS_READY;
          end
        end
        JS_READY: begin
          // A job faulted here halts a cycle later, from flops, because the
          // reader's hand-over decision is too late for this register
          if (faulted_r[t] && !handed_r[t]) state_nxt[t] = JS_HALT;
          else if (job_accept && (tag_index(o_job.tag) == TAG_W'(t))) state_nxt[t] = JS_RUN;
        end
        JS_RUN, JS_DRAIN: begin
          if (retire_failed[t]) begin
            if (faulted) state_nxt[t] = JS_HALT;
            else retire_wait_nxt[t] = 1'b1;
          end else if (i_record_valid && (tag_index(
                  i_record_tag
              ) == TAG_W'(t)) && !aborted_r[t]) begin
            // itb_wdma drops a record whose notice meets our abort level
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

      // The older job halts the queue, and a younger job the walker never saw is
      // dropped. Its fetch has ended by then, because the halt waits for it.
      if (halt_go[queue] && !is_old && !handed_r[t]) state_nxt[t] = JS_IDLE;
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
        retire_wait_r[t] <= 1'b0;
      end else begin
        state_r[t] <= state_nxt[t];
        handed_r[t] <= handed_nxt[t];
        retire_wait_r[t] <= retire_wait_nxt[t];

        if (fetch_go && (fetch_go_tag == TAG_W'(t))) load_started_r[t] <= 1'b0;
        else if (load_go && (tag_of(load_go_queue, oldest[load_go_queue]) == TAG_W'(t))) begin
          load_started_r[t] <= 1'b1;
        end

        if (fetch_go && (fetch_go_tag == TAG_W'(t))) faulted_r[t] <= 1'b0;
        else if (fault_new[t] || (check_result && (read_tag == TAG_W'(t)) &&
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
      if (check_result && (read_tag == TAG_W'(t))) begin
        waive_r[t]     <= raw_waive;
        irq_r[t]       <= raw_irq;
        overlap_r[t]   <= check_overlap;
        load_clut_r[t] <= raw_load_clut;
        load_coef_r[t] <= raw_load_coef;
        tables_r[t]    <= raw_tables;

        // Stream ID and PROT are latched as the job enters LOAD
        sid_r[t]       <= i_qcfg[queue].sid;
        prot_r[t]      <= i_qcfg[queue].prot;
      end
    end
  end

  // Ring pointers
  logic [QUEUES-1:0][RING_LOG2_W-1:0] ring_log2;
  logic [QUEUES-1:0]                  record_irq;
  logic [QUEUES-1:0]                  old_idle;

  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      ring_log2[q]  = i_qcfg[q].ring_log2;
      record_irq[q] = irq_r[tag_of(QUEUE_W'(q), oldest[q])];
      old_idle[q]   = old_state[q] == JS_IDLE;
    end
  end

  itb_desc_ring u_ring (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_ring_log2  (ring_log2),
      .i_fetch_go   (fetch_go),
      .i_fetch_queue(fetch_go_tag[TAG_W-1:1]),
      .i_record_go  (record_go),
      .i_record_irq (record_irq),
      .i_halt_go    (halt_go),
      .i_drop_go    (drop_go),
      .i_old_idle   (old_idle),
      .i_resume     (i_resume),
      .o_head       (head),
      .o_next       (next),
      .o_old        (oldest),
      .o_halt       (halted),
      .o_done       (o_done)
  );

  // Queue status leaves from flops, a cycle behind, because the state mux
  // missed the output budget. Software reads it through the register port only.
  itb_qstat_t [QUEUES-1:0] qstat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      qstat_r <= '0;
    end else begin
      for (int q = 0; q < QUEUES; q++) begin
        qstat_r[q].head <= head[q];
        if (halted[q]) qstat_r[q].state <= JS_HALT;
        else if ((old_state[q] == JS_HALT) && halt_wait[q]) qstat_r[q].state <= JS_DRAIN;
        else qstat_r[q].state <= old_state[q];
      end
    end
  end

  // Work the walker has not finished: a job not fetched yet, or a fetched one
  // before its end-of-job marker. It also leaves from flops, for the scheduler.
  logic [QUEUES-1:0] unwalked_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unwalked_r <= '0;
    end else begin
      for (int q = 0; q < QUEUES; q++) begin
        logic old_open;
        logic young_open;
        old_open   = (old_state[q] >= JS_FETCH) && (old_state[q] <= JS_RUN);
        young_open = (young_state[q] >= JS_FETCH) && (young_state[q] <= JS_RUN);
        unwalked_r[q] <= i_qcfg[q].enable && !halted[q] &&
            ((next[q] != i_qcfg[q].tail) || old_open || young_open);
      end
    end
  end

  assign o_qstat    = qstat_r;
  assign o_unwalked = unwalked_r;

  assign o_aborted  = i_rst_n ? aborted_r : '0;

`ifndef SYNTHESIS
  // Descriptor and table bursts of each queue between AR and the last beat
  localparam int unsigned OPEN_W = 5;

  logic [QUEUES-1:0][OPEN_W-1:0] port_open_r;

  always_ff @(posedge i_clk) begin
    for (int q = 0; q < QUEUES; q++) begin
      logic issued;
      logic ended;
      issued = o_dreq_valid && i_dreq_ready && (o_dreq.queue == QUEUE_W'(q));
      ended  = i_dbeat_valid && i_dbeat.last && (beat_tag[TAG_W-1:1] == QUEUE_W'(q));
      if (!i_rst_n) port_open_r[q] <= '0;
      else port_open_r[q] <= port_open_r[q] + OPEN_W'(issued) - OPEN_W'(ended);
    end
  end

  a_job_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_job_valid && !i_job_ready |=> o_job_valid && $stable(
      o_job
  ));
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
  a_table_beat_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dbeat_valid && beat_table |->
      (beat_tag[0] == oldest[beat_tag[TAG_W-1:1]]) && (state_r[beat_tag] == JS_LOAD));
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
        retire_wait_r[t] |->
        !faulted_r[t] && (state_r[t] inside {JS_RUN, JS_DRAIN, JS_RECORD}));
    a_halt_faulted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r[t] == JS_HALT |-> faulted_r[t]);
    a_job_context_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_job_valid && (tag_index(
        o_job.tag
    ) == TAG_W'(t)) |-> (state_r[t^1] != JS_RUN) && (state_r[t] == JS_READY));
  end
  for (genvar q = 0; q < QUEUES; q++) begin : g_queue_assert
    tag_index_t old_tag;
    assign old_tag = tag_of(QUEUE_W'(q), oldest[q]);

    a_young_behind_old :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        old_state[q] == JS_IDLE |-> young_state[q] == JS_IDLE);
    a_load_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        load_request_r[q] || load_busy[q] |-> (old_state[q] == JS_LOAD) && !halted[q]);
    a_halted_no_new_job :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        halted[q] |-> (old_state[q] inside {JS_IDLE, JS_RUN, JS_DRAIN, JS_RECORD, JS_HALT}) ||
        ((old_state[q] == JS_READY) && handed_r[old_tag]));
    a_halted_no_fetch :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        halted[q] |-> (old_state[q] != JS_FETCH) && (young_state[q] != JS_FETCH));
    a_halted_port_quiet :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        halted[q] |-> (port_open_r[q] == '0) && !fetch_wait[q] &&
        !(o_dreq_valid && (o_dreq.queue == QUEUE_W'(q))));
    a_halt_waited :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        halt_go[q] |-> !halt_wait[q] && (port_open_r[q] == '0) &&
        !(fetch_go && (fetch_go_tag[TAG_W-1:1] == QUEUE_W'(q))));
    a_no_fetch_after_fault :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        fetch_go && (fetch_go_tag[TAG_W-1:1] == QUEUE_W'(q)) |-> !halted[q] &&
        !(faulted_r[old_tag] && (old_state[q] != JS_IDLE)) &&
        !(faulted_r[old_tag^1] && (young_state[q] != JS_IDLE)));
    a_head_is_oldest :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !halted[q] && (old_state[q] != JS_IDLE) |->
        index_r[tag_of(
        QUEUE_W'(q), oldest[q]
    )] == head[q]);
  end
`endif

endmodule
