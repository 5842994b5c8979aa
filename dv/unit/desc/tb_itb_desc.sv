// Unit testbench of itb_desc, from table loads to halts around a younger job
module tb_itb_desc;
  import itb_pkg::*;

  localparam int unsigned JOBS_PER_QUEUE = 8;
  localparam int unsigned RING_LOG2 = 4;
  localparam logic [ADDR_W-1:0] RING_AREA = 40'h00_0100_0000;
  localparam logic [ADDR_W-1:0] TABLE_AREA = 40'h00_2000_0000;
  localparam logic [ADDR_W-1:0] ERR_BASE = 40'h00_4000_0000;
  localparam logic [ADDR_W-1:0] ERR_SPAN = 40'h1000;
  localparam int unsigned FAULT_QUEUE = 5;
  localparam int unsigned FAULT_INDEX = 2;
  localparam logic [ADDR_W-1:0] FAULT_TABLES = ERR_BASE - 40'h600;
  localparam int unsigned WALK_CYCLES = 400;
  localparam int unsigned TIMEOUT = 400_000;
  localparam int unsigned MAX_REPORTS = 20;

  int unsigned queues_used[4] = '{1, 2, 5, 12};

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // Device under test
  itb_qcfg_t   [     QUEUES-1:0] qcfg;
  logic        [     QUEUES-1:0] sw_abort;
  logic        [     QUEUES-1:0] sw_resume;
  itb_qstat_t  [     QUEUES-1:0] qstat;
  logic        [     QUEUES-1:0] done;
  logic                          fault_valid;
  itb_fault_t                    fault;
  logic                          dreq_valid;
  logic                          dreq_ready;
  itb_dreq_t                     dreq;
  logic                          dbeat_valid;
  itb_dbeat_t                    dbeat;
  logic                          job_valid;
  logic                          job_ready;
  itb_job_t                      job;
  logic                          walk_done_valid;
  itb_tag_t                      walk_done_tag;
  logic        [       TAGS-1:0] aborted;
  logic                          retire_valid;
  logic                          record_valid;
  itb_tag_t                      record_tag;
  itb_retire_t                   retire;
  logic        [TBL_CLIENTS-1:0] treq_valid;
  logic        [TBL_CLIENTS-1:0] treq_ready;
  itb_treq_t   [TBL_CLIENTS-1:0] treq;
  logic        [TBL_CLIENTS-1:0] tbeat_valid;
  itb_tbeat_t                    tbeat;
  logic                          tinval_valid;
  itb_queue_t                    tinval_queue;

  itb_desc u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_qcfg           (qcfg),
      .i_abort          (sw_abort),
      .i_resume         (sw_resume),
      .o_qstat          (qstat),
      .o_unwalked       (),
      .o_done           (done),
      .o_fault_valid    (fault_valid),
      .o_fault          (fault),
      .o_dreq_valid     (dreq_valid),
      .i_dreq_ready     (dreq_ready),
      .o_dreq           (dreq),
      .i_dbeat_valid    (dbeat_valid),
      .i_dbeat          (dbeat),
      .o_job_valid      (job_valid),
      .i_job_ready      (job_ready),
      .o_job            (job),
      .i_walk_done_valid(walk_done_valid),
      .i_walk_done_tag  (walk_done_tag),
      .o_aborted        (aborted),
      .i_rd_err_valid   (1'b0),
      .i_rd_err         ('0),
      .i_wr_err_valid   (1'b0),
      .i_wr_err         ('0),
      .i_retire_valid   (retire_valid),
      .i_retire         (retire),
      .i_record_valid   (record_valid),
      .i_record_tag     (record_tag),
      .i_treq_valid     (treq_valid),
      .o_treq_ready     (treq_ready),
      .i_treq           (treq),
      .o_tbeat_valid    (tbeat_valid),
      .o_tbeat          (tbeat),
      .o_tinval_valid   (tinval_valid),
      .o_tinval_queue   (tinval_queue)
  );

  longint unsigned cycle = 0;
  longint unsigned last_event_at[QUEUES] = '{default: 0};
  bit trace = 1'b0;
  int unsigned errors = 0;
  int unsigned beats_checked = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // Memory: descriptor slots, and a pattern everywhere else
  logic [DESC_BYTES*8-1:0] slots[logic [ADDR_W-1:0]];

  function automatic logic [BEAT_W-1:0] pattern(logic [ADDR_W-1:0] beat_addr);
    logic [BEAT_W-1:0] data;
    for (int word = 0; word < 8; word++) begin
      data[32*word+:32] = (beat_addr[31:0] + 32'(4 * word)) ^ 32'h5A3C_0000;
    end
    return data;
  endfunction

  function automatic logic [BEAT_W-1:0] memory_beat(logic [ADDR_W-1:0] beat_addr);
    logic [ADDR_W-1:0] slot;
    slot = {beat_addr[ADDR_W-1:8], 8'h00};
    if (slots.exists(slot)) return slots[slot][beat_addr[7:5]*BEAT_W+:BEAT_W];
    return pattern(beat_addr);
  endfunction

  // Descriptor: a small legal FILL with the table flags under test
  function automatic logic [DESC_BYTES*8-1:0] make_desc(bit clut, bit coef,
                                                        logic [ADDR_W-1:0] tables);
    logic [DESC_BYTES*8-1:0] d;
    d = '0;
    d[32*(8'h60/4)+:32] = 32'h1000_0000;
    d[32*(8'h64/4)+:32] = {8'h00, 8'hE4, 16'h0000};
    d[32*(8'h68/4)+:32] = 32'd256;
    d[32*(8'h6C/4)+:32] = {16'd16, 16'd64};
    d[32*(8'h74/4)+:32] = {16'd16, 16'd64};
    d[32*(8'h80/4)+:32] = {3'b000, coef, clut, 1'b0, 1'b1, 25'd0};
    d[32*(8'h9C/4)+:32] = tables[39:8];
    return d;
  endfunction

  // Jobs expected per queue, in ring order
  typedef struct {
    bit                clut;
    bit                coef;
    logic [ADDR_W-1:0] tables;
    bit                faults;
  } job_t;

  job_t                     plan        [QUEUES] [$];
  int unsigned              accepted    [QUEUES];
  int unsigned              loads       [QUEUES];
  int unsigned              inval_seen  [QUEUES];
  logic        [ADDR_W-1:0] clut_base   [QUEUES];
  logic        [ADDR_W-1:0] coef_base   [QUEUES];
  bit                       coef_known  [QUEUES];
  bit                       clut_known  [QUEUES];
  logic        [ADDR_W-1:0] table_reads [QUEUES] [$];
  bit                       faulted_seen[QUEUES];

  // Read port: bursts answered in order after a random latency
  typedef struct {
    logic [ADDR_W-1:0] addr;
    int unsigned       beats;
    longint unsigned   due;
  } burst_t;

  burst_t      bursts            [$];
  int unsigned beat_in_burst = 0;

  // Fixed latency and no stalls in the abort sweeps, so that every run after a
  // reset follows the same cycles. The younger slot of the sweep queue can be
  // made to answer SLVERR.
  localparam int unsigned STEADY_LATENCY = 24;

  bit                       steady = 1'b0;
  int unsigned              steady_latency = STEADY_LATENCY;
  bit                       young_error = 1'b0;
  logic        [ADDR_W-1:0] young_slot;

  always @(posedge clk) begin
    if (rst_n && dreq_valid && dreq_ready) begin
      logic [ADDR_W-1:0] slot;
      slot = {dreq.addr[ADDR_W-1:8], 8'h00};
      bursts.push_back('{addr: dreq.addr, beats: int'(dreq.len) + 1,
                       due: cycle + (steady ? steady_latency : 20 + $urandom % 80)});
      if (!slots.exists(slot)) begin
        for (int b = 0; b <= int'(dreq.len); b++) begin
          table_reads[dreq.queue].push_back(dreq.addr + ADDR_W'(32 * b));
        end
      end
      if (int'(dreq.addr[6:0]) + 32 * (int'(dreq.len) + 1) > 128)
        fail("burst crosses a 128-byte line");
    end
  end

  always @(posedge clk) begin
    dreq_ready  <= steady || (($urandom % 100) < 80);
    dbeat_valid <= 1'b0;
    if (rst_n && bursts.size() > 0 && bursts[0].due <= cycle &&
        (steady || (($urandom % 100) < 85))) begin
      logic [ADDR_W-1:0] beat_addr;
      beat_addr = bursts[0].addr + ADDR_W'(32 * beat_in_burst);
      dbeat_valid <= 1'b1;
      dbeat.data <= memory_beat(beat_addr);
      dbeat.resp <= ((beat_addr >= ERR_BASE && beat_addr < ERR_BASE + ERR_SPAN) ||
                     (young_error && (beat_addr[ADDR_W-1:8] == young_slot[ADDR_W-1:8]))) ?
          RESP_SLVERR : RESP_OKAY;
      dbeat.last <= beat_in_burst + 1 == bursts[0].beats;
      if (beat_in_burst + 1 == bursts[0].beats) begin
        beat_in_burst = 0;
        void'(bursts.pop_front());
      end else begin
        beat_in_burst++;
      end
    end
  end

  // Expected table reads of a job: every beat of the block's ranges, once
  task automatic check_table_reads(int unsigned q, job_t j);
    logic [ADDR_W-1:0] expected[$];
    logic [ADDR_W-1:0] seen[$];
    if (j.clut) for (int b = 0; b < 32; b++) expected.push_back(j.tables + ADDR_W'(32 * b));
    if (j.coef) for (int b = 32; b < 81; b++) expected.push_back(j.tables + ADDR_W'(32 * b));
    seen = table_reads[q];
    table_reads[q].delete();
    seen.sort();
    if (seen.size() != expected.size()) begin
      fail($sformatf(
           "queue %0d job %0d: %0d table beats read, %0d expected",
           q,
           accepted[q],
           seen.size(),
           expected.size()
           ));
      return;
    end
    foreach (expected[i]) begin
      if (seen[i] != expected[i]) begin
        fail($sformatf(
             "queue %0d job %0d: table beat 0x%0h read, 0x%0h expected",
             q,
             accepted[q],
             seen[i],
             expected[i]
             ));
        return;
      end
    end
  endtask

  // Walker: takes jobs, finishes them after a while and retires them
  typedef struct {
    longint unsigned due;
    itb_tag_t        tag;
    int unsigned     step;
  } event_t;

  event_t events           [$];
  bit     event_gap = 1'b0;

  localparam int unsigned STEP_WALKED = 0;
  localparam int unsigned STEP_RECORD = 1;
  localparam int unsigned STEP_RETIRE = 2;
  localparam int unsigned STEP_FAIL = 3;

  // In the walker sweep every job is taken at once and the sweep task places the
  // events itself
  bit       walk_manual = 1'b0;
  itb_tag_t walk_taken         [$];

  // Abort sweeps. After each reset one queue runs a job that loads tables, and
  // ABORT is placed in one cycle of a window around the job's entry into LOAD. A
  // reference run finds that entry from STATUS, which shows the state a cycle
  // late, and aborts well inside the load. The younger-fetch sweeps place ABORT
  // around a TAIL write that lets the queue fetch a younger job while its older
  // job waits in READY, which it does because another queue's job holds the
  // walker port. The walker takes no job in these sweeps. The illegal-job sweep
  // places the TAIL write around the first job's validation failure instead,
  // and the walker sweep lets a fence-waived younger job run beside the aborted
  // older one.
  localparam int unsigned SWEEP_QUEUE = 9;
  localparam int unsigned HOLD_QUEUE = 3;
  localparam int SWEEP_FIRST = -4;
  localparam int SWEEP_LAST = 8;
  localparam int unsigned SWEEP_QUIET = 200;
  localparam int unsigned SWEEP_TIMEOUT = 5000;
  localparam int unsigned RESUME_TIMEOUT = 500;
  localparam logic [ADDR_W-1:0] SWEEP_RING = RING_AREA + ADDR_W'(SWEEP_QUEUE * 'h10000);
  localparam logic [ADDR_W-1:0] HOLD_RING = RING_AREA + ADDR_W'(HOLD_QUEUE * 'h10000);
  localparam logic [ADDR_W-1:0] SWEEP_TABLES = TABLE_AREA + 40'h0080_0000;

  // Outstanding bursts in the sweep monitor
  localparam int unsigned OPEN_OTHER = 0;
  localparam int unsigned OPEN_OURS = 1;
  localparam int unsigned OPEN_YOUNG_LAST = 2;

  bit          sweep_reference;
  longint      sweep_abort_at = -1;
  longint      sweep_resume_at = -1;
  longint      sweep_entry;
  longint      sweep_halt_at;
  longint      sweep_report_at;
  longint      sweep_first_late;
  longint      sweep_young_ar       [2];
  longint      sweep_young_end;
  longint      sweep_retire_at;
  int unsigned sweep_outstanding;
  int unsigned sweep_open           [$];
  int unsigned sweep_late_reads;
  int unsigned sweep_open_at_report;
  int unsigned sweep_reports;
  itb_fault_t  sweep_fault;

  // Table copies for the clients, each checked beat by beat
  typedef struct {
    bit                busy;
    itb_tbl_e          kind;
    logic [ADDR_W-1:0] base;
    int unsigned       next;
  } copy_t;

  copy_t                   copies    [TBL_CLIENTS];
  itb_tbl_e                want_kind [TBL_CLIENTS] [$];
  itb_queue_t              want_queue[TBL_CLIENTS] [$];
  logic       [ADDR_W-1:0] want_base [TBL_CLIENTS] [$];

  function automatic int unsigned kind_beats(itb_tbl_e kind);
    case (kind)
      TBL_CLUT:  return 32;
      TBL_HCOEF: return 32;
      TBL_VCOEF: return 16;
      default:   return 1;
    endcase
  endfunction

  function automatic int unsigned kind_offset(itb_tbl_e kind);
    case (kind)
      TBL_CLUT:  return 'h000;
      TBL_HCOEF: return 'h400;
      TBL_VCOEF: return 'h800;
      default:   return 'hA00;
    endcase
  endfunction

  task automatic ask(int unsigned c, itb_queue_t q, itb_tbl_e kind, logic [ADDR_W-1:0] block);
    want_kind[c].push_back(kind);
    want_queue[c].push_back(q);
    want_base[c].push_back(block + ADDR_W'(kind_offset(kind)));
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      treq_valid <= '0;
    end else begin
      for (int c = 0; c < TBL_CLIENTS; c++) begin
        if (treq_valid[c] && treq_ready[c]) treq_valid[c] <= 1'b0;
        if (tbeat_valid[c]) begin
          logic [ADDR_W-1:0] beat_addr;
          beat_addr = copies[c].base + ADDR_W'(32 * copies[c].next);
          if (!copies[c].busy) fail($sformatf("client %0d: beat without a request", c));
          if (tbeat.kind != copies[c].kind || tbeat.index != 5'(copies[c].next) ||
              tbeat.last != (copies[c].next + 1 == kind_beats(
                  copies[c].kind
              ))) begin
            fail($sformatf(
                 "client %0d: beat %0d of kind %0d out of order", c, tbeat.index, tbeat.kind));
          end
          if (tbeat.data != pattern(beat_addr)) begin
            fail($sformatf(
                 "client %0d: table beat of 0x%0h wrong, word 0 0x%0h, expected 0x%0h",
                 c,
                 beat_addr,
                 tbeat.data[31:0],
                 pattern(
                     beat_addr
                 ) & 32'hFFFF_FFFF
                 ));
          end
          copies[c].next++;
          beats_checked++;
          if (tbeat.last) copies[c].busy = 1'b0;
        end
        if (!copies[c].busy && !treq_valid[c] && want_kind[c].size() > 0 &&
            ($urandom % 100) < 30) begin
          copies[c] = '{busy: 1'b1, kind: want_kind[c][0], base: want_base[c][0], next: 0};
          treq_valid[c] <= 1'b1;
          treq[c] <= '{queue: want_queue[c][0], kind: want_kind[c][0]};
          void'(want_kind[c].pop_front());
          void'(want_queue[c].pop_front());
          void'(want_base[c].pop_front());
        end
      end
    end
  end

  // A job retires only after its tiles' copies, as in the pipes
  function automatic bit copying(itb_queue_t q);
    for (int c = 0; c < TBL_CLIENTS; c++) begin
      if (copies[c].busy && treq[c].queue == q) return 1'b1;
      foreach (want_queue[c][i]) if (want_queue[c][i] == q) return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    walk_done_valid <= 1'b0;
    record_valid <= 1'b0;
    retire_valid <= 1'b0;
    job_ready <= walk_manual || (!steady && (($urandom % 100) < 70));
    if (rst_n && job_valid && job_ready && walk_manual) begin
      walk_taken.push_back(job.tag);
    end else if (rst_n && job_valid && job_ready) begin
      int unsigned q;
      job_t j;
      q = job.tag.queue;
      j = plan[q][accepted[q]];
      if (j.faults) fail($sformatf("queue %0d: the faulting job reached the walker", q));
      check_table_reads(q, j);
      if (j.clut) begin
        clut_base[q]  = j.tables;
        clut_known[q] = 1'b1;
      end
      if (j.coef) begin
        coef_base[q]  = j.tables;
        coef_known[q] = 1'b1;
      end
      if (job.load_no != 4'(loads[q])) begin
        fail($sformatf(
             "queue %0d job %0d: load number %0d, expected %0d",
             q,
             accepted[q],
             job.load_no,
             4'(loads[q])
             ));
      end
      if (clut_known[q]) ask(TBL_CLIENT_UNPACK1 + (q & 1), QUEUE_W'(q), TBL_CLUT, clut_base[q]);
      if (coef_known[q]) begin
        ask(TBL_CLIENT_SCALE1 + (q & 1), QUEUE_W'(q), TBL_HCOEF, coef_base[q]);
        ask(TBL_CLIENT_SCALE1 + (q & 1), QUEUE_W'(q), TBL_VCOEF, coef_base[q]);
        ask(TBL_CLIENT_PACK, QUEUE_W'(q), TBL_CSC, coef_base[q]);
      end
      if (trace) $display("cycle %0d: accept queue %0d job %0d", cycle, q, accepted[q]);
      accepted[q]++;
      events.push_back('{due: cycle + WALK_CYCLES, tag: job.tag, step: STEP_WALKED});
      events.push_back('{due: cycle + WALK_CYCLES + 10, tag: job.tag, step: STEP_RECORD});
      events.push_back('{due: cycle + WALK_CYCLES + 30, tag: job.tag, step: STEP_RETIRE});
    end
    // Events two cycles apart, so each one is seen before the next. A record or a
    // retire waits ten cycles after the event before it even when that one went out
    // late, because STATUS moves on a few cycles after the pulse.
    if (event_gap) begin
      event_gap = 1'b0;
    end else if (events.size() > 0 && events[0].due <= cycle &&
        !(events[0].step == STEP_RECORD && copying(
            events[0].tag.queue
        )) && cycle >= last_event_at[events[0].tag.queue] + 10) begin
      itb_queue_t q;
      q = events[0].tag.queue;
      if (trace) $display("cycle %0d: event %0d queue %0d", cycle, events[0].step, q);
      case (events[0].step)
        STEP_WALKED: begin
          walk_done_valid <= 1'b1;
          walk_done_tag   <= events[0].tag;
        end
        STEP_RECORD: begin
          record_valid <= 1'b1;
          record_tag   <= events[0].tag;
          if (qstat[q].state != JS_DRAIN) begin
            fail($sformatf(
                 "queue %0d: STATUS %0d before the record, DRAIN expected", q, qstat[q].state));
          end
        end
        STEP_FAIL: begin
          retire_valid <= 1'b1;
          retire <= '{tag: events[0].tag, ok: 1'b0};
        end
        default: begin
          retire_valid <= 1'b1;
          retire <= '{tag: events[0].tag, ok: 1'b1};
          if (qstat[q].state != JS_RECORD) begin
            fail($sformatf(
                 "queue %0d: STATUS %0d while the record is written, RECORD expected",
                 q,
                 qstat[q].state
                 ));
          end
        end
      endcase
      last_event_at[q] = cycle;
      void'(events.pop_front());
      event_gap = 1'b1;
    end
  end

  // Loads counted from the invalidate pulses, the faulting job's load included
  always @(posedge clk) begin
    if (rst_n && tinval_valid) begin
      inval_seen[tinval_queue]++;
      if (trace) $display("cycle %0d: invalidate queue %0d", cycle, tinval_queue);
      loads[tinval_queue]++;
    end
  end

  // A table read error halts the queue with the failing burst address
  always @(posedge clk) begin
    sw_resume <= '0;
    if (rst_n && steady && (cycle + 1 == sweep_resume_at)) sw_resume[SWEEP_QUEUE] <= 1'b1;
    if (rst_n && fault_valid && !steady) begin
      int unsigned q;
      q = fault.queue;
      if (q != FAULT_QUEUE || fault.index != itb_index_t'(FAULT_INDEX)) begin
        fail($sformatf("unexpected fault on queue %0d index %0d", q, fault.index));
      end else begin
        if (fault.syndrome != SYN_RD_SLVERR) fail($sformatf("syndrome 0x%0h", fault.syndrome));
        if (fault.addr != ERR_BASE) fail($sformatf("fault address 0x%0h", fault.addr));
        faulted_seen[q] = 1'b1;

        // The slot holds a partial load from now on
        clut_known[q]   = 1'b0;
        coef_known[q]   = 1'b0;
        table_reads[q].delete();
        accepted[q]++;
      end
    end
    if (rst_n && faulted_seen[FAULT_QUEUE] && qstat[FAULT_QUEUE].state == JS_HALT &&
        bursts.size() == 0) begin
      sw_resume[FAULT_QUEUE] <= 1'b1;
    end
  end

  // Load order, on a second load engine driven on its own
  localparam int unsigned ORDER_ROUNDS = 60;
  localparam int unsigned ORDER_ROUND_CYCLES = 2000;

  logic        [     QUEUES-1:0] order_request;
  logic        [     QUEUES-1:0] order_rt;
  logic                          order_start;
  itb_queue_t                    order_start_queue;
  logic        [     QUEUES-1:0] order_busy;
  logic                          order_tload_valid;
  itb_dreq_t                     order_tload;
  logic        [            4:0] order_burst;
  logic                          order_tload_rt;
  logic                          order_tdata_valid;
  itb_queue_t                    order_tdata_queue;
  logic        [            6:0] order_tdata_offset;
  logic        [TBL_CLIENTS-1:0] order_treq_ready;
  logic        [TBL_CLIENTS-1:0] order_tbeat_valid;
  itb_tbeat_t                    order_tbeat;
  logic                          order_tinval_valid;
  itb_queue_t                    order_tinval_queue;
  itb_queue_t                    order_last;
  int unsigned                   order_loads = 0;
  bit                            order_done = 1'b0;
  int                            order_seed = 17;

  itb_desc_tables u_order (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_rt              (order_rt),
      .i_load_request    (order_request),
      .i_load_clut       ('1),
      .i_load_coef       ('0),
      .i_load_base       ('0),
      .i_load_sid        ('0),
      .i_load_prot       ('0),
      .i_load_stop       ('0),
      .o_load_start      (order_start),
      .o_load_start_queue(order_start_queue),
      .o_load_busy       (order_busy),
      .o_tload_valid     (order_tload_valid),
      .i_tload_ready     (1'b1),
      .o_tload           (order_tload),
      .o_tload_burst     (order_burst),
      .o_tload_rt        (order_tload_rt),
      .i_tdata_valid     (order_tdata_valid),
      .i_tdata_queue     (order_tdata_queue),
      .i_tdata_offset    (order_tdata_offset),
      .i_tdata           ('0),
      .i_tdata_last      (1'b1),
      .i_treq_valid      ('0),
      .o_treq_ready      (order_treq_ready),
      .i_treq            ('0),
      .o_tbeat_valid     (order_tbeat_valid),
      .o_tbeat           (order_tbeat),
      .o_tinval_valid    (order_tinval_valid),
      .o_tinval_queue    (order_tinval_queue)
  );

  // One beat back per burst, a cycle later
  always @(posedge clk) begin
    order_tdata_valid  <= rst_n && order_tload_valid;
    order_tdata_queue  <= order_tload.queue;
    order_tdata_offset <= {order_burst, 2'b00};
  end

  // A load goes to the first asking queue after the one served last, real-time
  // queues first. After reset the scan starts at queue 0.
  always @(posedge clk) begin
    if (!rst_n) begin
      order_last <= itb_queue_t'(QUEUES - 1);
    end else if (order_start) begin
      logic [QUEUES-1:0] asking;
      int expected;
      asking   = ((order_request & order_rt) != '0) ? (order_request & order_rt) : order_request;
      expected = -1;
      for (int step = 1; step <= QUEUES; step++) begin
        int q;
        q = (int'(order_last) + step) % QUEUES;
        if (expected < 0 && asking[q]) expected = q;
      end
      if (int'(order_start_queue) != expected) begin
        fail($sformatf(
             "load order: queue %0d started, expected %0d (asking %h, real-time %h, last %0d)",
             order_start_queue,
             expected,
             order_request,
             order_rt,
             order_last
             ));
      end
      order_last <= order_start_queue;
      order_request[order_start_queue] <= 1'b0;
      order_loads++;
    end
  end

  // Rounds of two or more queues, which ask in the same cycle or a cycle or two apart.
  // The phase draws from its own seed, so the main traffic keeps its random sequence.
  initial begin
    order_request = '0;
    order_rt = '0;
    wait (rst_n);
    for (int round = 0; round < ORDER_ROUNDS; round++) begin
      logic [QUEUES-1:0] pending;
      int unsigned waited;
      pending = '0;
      while ($countones(
          pending
      ) < 2)
      pending = QUEUES'($random(order_seed)) & QUEUES'($random(order_seed));
      @(posedge clk);
      order_rt <= (round % 3 == 0) ? QUEUES'($random(
          order_seed
      )) & QUEUES'($random(
          order_seed
      )) : '0;
      for (int step = 0; step < 3; step++) begin
        @(posedge clk);
        for (int q = 0; q < QUEUES; q++) begin
          if (pending[q] && (step == 2 || $unsigned($random(order_seed)) % 3 == 0)) begin
            order_request[q] <= 1'b1;
            pending[q] = 1'b0;
          end
        end
      end
      waited = 0;
      do begin
        @(posedge clk);
        waited++;
      end while ((order_request != '0 || order_busy != '0) && waited < ORDER_ROUND_CYCLES);
      if (waited >= ORDER_ROUND_CYCLES) begin
        fail($sformatf("load order: round %0d did not finish", round));
        break;
      end
    end
    order_done = 1'b1;
  end

  // Sweep monitor, with cycles counted as the DUT sees them. STATUS trails the
  // job state by a cycle, so LOAD is dated one cycle before it shows.
  always @(posedge clk) begin
    sw_abort <= '0;
    if (rst_n && steady) begin
      bit resumed;
      resumed = (sweep_resume_at >= 0) && (longint'(cycle) >= sweep_resume_at);
      if ((qstat[SWEEP_QUEUE].state == JS_LOAD) && (sweep_entry < 0)) sweep_entry = cycle - 1;
      if ((qstat[SWEEP_QUEUE].state == JS_HALT) && (sweep_halt_at < 0)) sweep_halt_at = cycle;
      if (sweep_reference && (sweep_entry >= 0) && (sweep_abort_at < 0)) begin
        sweep_abort_at = sweep_entry + SWEEP_LAST;
      end
      if (cycle + 1 == sweep_abort_at) sw_abort[SWEEP_QUEUE] <= 1'b1;

      if (fault_valid) begin
        sweep_reports++;
        if (sweep_reports == 1) sweep_report_at = cycle;
        sweep_fault = fault;
        sweep_open_at_report = sweep_outstanding;
      end
      if (retire_valid && (retire.tag.queue == QUEUE_W'(SWEEP_QUEUE))) sweep_retire_at = cycle;

      // Every burst of the sweep queue, and those it issues between the halt and RESUME
      if (dreq_valid && dreq_ready) begin
        bit ours;
        bit young;
        ours  = dreq.queue == QUEUE_W'(SWEEP_QUEUE);
        young = ours && !resumed && (dreq.addr[ADDR_W-1:8] == young_slot[ADDR_W-1:8]);
        if (ours && !resumed && ((sweep_halt_at >= 0) || (sweep_reports > 0))) begin
          if (sweep_late_reads == 0) sweep_first_late = cycle;
          sweep_late_reads++;
        end
        if (young && (sweep_young_ar[dreq.addr[7]] < 0)) sweep_young_ar[dreq.addr[7]] = cycle;
        if (!ours) sweep_open.push_back(OPEN_OTHER);
        else if (young && dreq.addr[7]) sweep_open.push_back(OPEN_YOUNG_LAST);
        else sweep_open.push_back(OPEN_OURS);
        if (ours) sweep_outstanding++;
      end
      if (dbeat_valid && dbeat.last) begin
        int unsigned kind;
        kind = sweep_open.pop_front();
        if (kind != OPEN_OTHER) sweep_outstanding--;
        if ((kind == OPEN_YOUNG_LAST) && (sweep_young_end < 0)) sweep_young_end = cycle;
      end
    end
  end

  // Reset with the sweep state cleared, released in the cycle returned
  task automatic sweep_reset(output longint release_at);
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    sweep_entry = -1;
    sweep_halt_at = -1;
    sweep_report_at = -1;
    sweep_first_late = -1;
    sweep_young_ar = '{-1, -1};
    sweep_young_end = -1;
    sweep_retire_at = -1;
    sweep_outstanding = 0;
    sweep_open.delete();
    sweep_late_reads = 0;
    sweep_open_at_report = 0;
    sweep_reports = 0;
    sweep_abort_at = -1;
    sweep_resume_at = -1;
    walk_taken.delete();
    events.delete();
    release_at = longint'(cycle) + 1;
    rst_n <= 1'b1;
  endtask

  // Until the report is in, every burst is back and the bus has been quiet a
  // while. Then one report of the job at index 0 with the expected syndrome, none
  // of the queue's bursts still out at the report, no burst of the queue once it
  // showed HALT, and STATUS showing HALT within a cycle of the report.
  task automatic sweep_settle(string name, longint release_at, itb_syn_e syndrome);
    int unsigned waited;
    int unsigned quiet;
    waited = 0;
    quiet  = 0;
    do begin
      @(posedge clk);
      waited++;
      quiet = ((sweep_reports > 0) && (sweep_open.size() == 0) && !dreq_valid) ? quiet + 1 : 0;
    end while ((quiet < SWEEP_QUIET) && (waited < SWEEP_TIMEOUT));

    if (waited >= SWEEP_TIMEOUT)
      fail($sformatf("%s: no fault report, or bursts never ended", name));
    if (sweep_reports != 1) begin
      fail($sformatf("%s: %0d fault reports, one expected", name, sweep_reports));
    end else if ((sweep_fault.queue != QUEUE_W'(SWEEP_QUEUE)) ||
                 (sweep_fault.syndrome != syndrome) || (sweep_fault.index != '0) ||
                 (sweep_fault.addr != '0)) begin
      fail($sformatf(
           "%s: fault queue %0d syndrome 0x%0h index %0d address 0x%0h, 0x%0h at index 0 expected",
           name,
           sweep_fault.queue,
           sweep_fault.syndrome,
           sweep_fault.index,
           sweep_fault.addr,
           syndrome
           ));
    end
    if (sweep_open_at_report != 0) begin
      fail($sformatf(
           "%s: fault reported in cycle %0d with %0d bursts of the queue outstanding, none expected",
           name,
           sweep_report_at - release_at,
           sweep_open_at_report
           ));
    end
    if (sweep_late_reads != 0) begin
      fail($sformatf(
           "%s: %0d bursts issued after STATUS showed HALT in cycle %0d, the first in cycle %0d, none expected",
           name,
           sweep_late_reads,
           sweep_halt_at - release_at,
           sweep_first_late - release_at
           ));
    end
    if ((sweep_halt_at >= 0) && (sweep_report_at >= 0) &&
        ((sweep_halt_at + 1 < sweep_report_at) || (sweep_report_at + 1 < sweep_halt_at))) begin
      fail($sformatf(
           "%s: STATUS showed HALT in cycle %0d and the fault was reported in cycle %0d",
           name,
           sweep_halt_at - release_at,
           sweep_report_at - release_at
           ));
    end
    if (qstat[SWEEP_QUEUE].state != JS_HALT) begin
      fail($sformatf(
           "%s: STATUS %0d after the report, HALT expected", name, qstat[SWEEP_QUEUE].state));
    end
  endtask

  // RESUME moves HEAD past the failed job, and the younger job is fetched again and
  // waits in READY at HEAD 1, or runs in the walker sweep
  task automatic sweep_resume(string name);
    int unsigned waited;
    sweep_resume_at = longint'(cycle) + 2;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!((qstat[SWEEP_QUEUE].state == (walk_manual ? JS_RUN : JS_READY)) &&
                 (qstat[SWEEP_QUEUE].head == 1)) && (waited < RESUME_TIMEOUT));
    if (waited >= RESUME_TIMEOUT) begin
      fail($sformatf(
           "%s: STATUS %0d at HEAD %0d %0d cycles after RESUME, %s at HEAD 1 expected",
           name,
           qstat[SWEEP_QUEUE].state,
           qstat[SWEEP_QUEUE].head,
           RESUME_TIMEOUT,
           walk_manual ? "RUN" : "READY"
           ));
    end
  endtask

  // A job with table loads. The reference run returns the LOAD entry, counted
  // from the reset release, and the other runs abort at that entry plus the offset.
  task automatic sweep_load(bit clut, bit coef, bit reference, int offset, inout longint entry);
    string  name;
    longint release_at;
    longint load_at;

    if (clut && coef) name = "LOAD_CLUT and LOAD_COEF";
    else name = clut ? "LOAD_CLUT" : "LOAD_COEF";
    name = $sformatf(
        "%s, ABORT at LOAD entry %s%0d",
        name,
        (offset < 0) ? "-" : "+",
        (offset < 0) ? -offset : offset
    );
    if (reference) name = $sformatf("%s reference run", name);

    slots[SWEEP_RING] = make_desc(clut, coef, SWEEP_TABLES);
    sweep_reference   = reference;
    sweep_reset(release_at);
    if (!reference) sweep_abort_at = release_at + entry + offset;
    sweep_settle(name, release_at, SYN_ABORT);

    load_at = (sweep_entry >= 0) ? sweep_entry - release_at : -1;
    if (reference) begin
      entry = load_at;
      if (load_at < 0) fail($sformatf("%s: the job never showed LOAD", name));
    end else if ((load_at >= 0) && (load_at != entry)) begin
      fail($sformatf(
           "%s: LOAD entered %0d cycles after reset, %0d in the reference run", name, load_at, entry
           ));
    end
    if (trace) begin
      $display("%s: LOAD at %0d, HALT shown at %0d, %0d late table bursts", name, load_at,
               sweep_halt_at - release_at, sweep_late_reads);
    end
  endtask

  // Cycles of the younger fetch, counted from the TAIL write: its two AR
  // handshakes and the last beat of its second burst
  typedef struct {
    longint ar0;
    longint ar1;
    longint last;
  } fetch_timing_t;

  // Two jobs without tables, the second one made visible by a TAIL write. The
  // reference run (no ABORT) returns the younger fetch's cycles, and the other
  // runs abort at the TAIL write plus the offset, with the younger slot answering
  // SLVERR where asked. Every run that fetched keeps the reference cycles.
  task automatic sweep_fetch(int unsigned latency, bit error, bit reference, int offset,
                             inout fetch_timing_t timing, inout int unsigned overlaps);
    string       name;
    longint      release_at;
    longint      tail_at;
    longint      abort_from_tail;
    int unsigned waited;

    name = $sformatf(
        "younger fetch at latency %0d, ABORT at TAIL write %s%0d",
        latency,
        (offset < 0) ? "-" : "+",
        (offset < 0) ? -offset : offset
    );
    if (error) name = $sformatf("%s, younger slot answering SLVERR", name);
    if (reference) name = $sformatf("younger fetch at latency %0d, reference run", latency);
    slots[HOLD_RING] = make_desc(1'b0, 1'b0, SWEEP_TABLES);
    slots[SWEEP_RING] = make_desc(1'b0, 1'b0, SWEEP_TABLES);
    slots[SWEEP_RING+256] = make_desc(1'b0, 1'b0, SWEEP_TABLES);
    young_slot = SWEEP_RING + 256;
    young_error = error;
    steady_latency = latency;
    sweep_reference = 1'b0;
    qcfg[SWEEP_QUEUE].tail <= itb_index_t'(1);
    sweep_reset(release_at);

    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!((qstat[SWEEP_QUEUE].state == JS_READY) && job_valid &&
                 (job.tag.queue == QUEUE_W'(HOLD_QUEUE))) && (waited < SWEEP_TIMEOUT));
    if (waited >= SWEEP_TIMEOUT) begin
      fail($sformatf("%s: the job never waited in READY behind the held port", name));
      return;
    end

    tail_at = longint'(cycle) + 8;
    if (!reference) sweep_abort_at = tail_at + offset;
    while (longint'(cycle) + 1 != tail_at) @(posedge clk);
    qcfg[SWEEP_QUEUE].tail <= itb_index_t'(2);

    if (reference) begin
      waited = 0;
      while ((sweep_young_end < 0) && (waited < SWEEP_TIMEOUT)) begin
        @(posedge clk);
        waited++;
      end
      repeat (SWEEP_QUIET) @(posedge clk);
      if ((sweep_young_ar[0] < 0) || (sweep_young_ar[1] < 0) || (sweep_young_end < 0)) begin
        fail($sformatf("%s: the younger descriptor was not read", name));
      end
      if (sweep_reports != 0)
        fail($sformatf("%s: %0d fault reports, none expected", name, sweep_reports));
      timing = '{
          ar0: sweep_young_ar[0] - tail_at,
          ar1: sweep_young_ar[1] - tail_at,
          last: sweep_young_end - tail_at
      };
      if (trace) begin
        $display("%s: AR in cycles %0d and %0d, last beat in cycle %0d", name, timing.ar0,
                 timing.ar1, timing.last);
      end
      return;
    end

    sweep_settle(name, release_at, SYN_ABORT);
    if ((sweep_young_ar[0] >= 0) && ((sweep_young_ar[0] - tail_at != timing.ar0) ||
                                     (sweep_young_ar[1] - tail_at != timing.ar1) ||
                                     (sweep_young_end - tail_at != timing.last))) begin
      fail($sformatf(
           "%s: younger fetch AR in cycles %0d and %0d, last beat in %0d, reference %0d, %0d and %0d",
           name,
           sweep_young_ar[0] - tail_at,
           sweep_young_ar[1] - tail_at,
           sweep_young_end - tail_at,
           timing.ar0,
           timing.ar1,
           timing.last
           ));
    end
    abort_from_tail = sweep_abort_at - tail_at;
    if ((sweep_young_ar[0] >= 0) && (abort_from_tail >= timing.ar0) &&
        (abort_from_tail <= timing.last)) begin
      overlaps++;
    end

    young_error = 1'b0;
    sweep_resume(name);
    if (trace && (sweep_young_end >= 0)) begin
      $display("%s: reported at %0d, last younger beat at %0d", name, sweep_report_at - tail_at,
               sweep_young_end - tail_at);
    end else if (trace) begin
      $display("%s: reported at %0d, no younger fetch", name, sweep_report_at - tail_at);
    end
  endtask

  // An illegal first job and a legal second one, the second made visible by a
  // TAIL write placed around the validation failure. The reference run, with no
  // second job, returns the report cycle counted from the reset release.
  task automatic sweep_illegal(int unsigned latency, bit reference, int offset,
                               inout longint report, inout int unsigned overlaps);
    string                     name;
    longint                    release_at;
    longint                    tail_at;
    logic   [DESC_BYTES*8-1:0] illegal;

    name = $sformatf(
        "illegal older job at latency %0d, TAIL write at its report %s%0d",
        latency,
        (offset < 0) ? "-" : "+",
        (offset < 0) ? -offset : offset
    );
    if (reference) name = $sformatf("illegal older job at latency %0d, reference run", latency);
    illegal = make_desc(1'b0, 1'b0, SWEEP_TABLES);
    illegal[32*(8'h80/4)+:2] = 2'b11;
    slots[SWEEP_RING] = illegal;
    slots[SWEEP_RING+256] = make_desc(1'b0, 1'b0, SWEEP_TABLES);
    young_slot = SWEEP_RING + 256;
    steady_latency = latency;
    sweep_reference = 1'b0;
    qcfg[SWEEP_QUEUE].tail <= itb_index_t'(1);
    sweep_reset(release_at);

    if (!reference) begin
      tail_at = release_at + report + offset;
      while (longint'(cycle) + 1 < tail_at) @(posedge clk);
      qcfg[SWEEP_QUEUE].tail <= itb_index_t'(2);
    end
    sweep_settle(name, release_at, SYN_BAD_OP);
    if (reference) begin
      report = sweep_report_at - release_at;
      if (trace) $display("%s: reported in cycle %0d", name, report);
      return;
    end
    if ((sweep_young_ar[0] >= 0) && (sweep_young_ar[0] < release_at + report)) overlaps++;
    qcfg[SWEEP_QUEUE].tail <= itb_index_t'(2);
    sweep_resume(name);
    if (trace && (sweep_young_end >= 0)) begin
      $display("%s: younger AR at %0d, its last beat at %0d, reported at %0d", name,
               sweep_young_ar[0] - release_at, sweep_young_end - release_at,
               sweep_report_at - release_at);
    end else if (trace) begin
      $display("%s: reported at %0d, no younger fetch before it", name,
               sweep_report_at - release_at);
    end
  endtask

  // An older job in DRAIN and a fence-waived younger job in RUN, both aborted.
  // The older job retires first and the younger one the given number of cycles
  // later, and the report must come after both retirements.
  task automatic sweep_walking(int unsigned delay);
    string                          name;
    longint                         release_at;
    int unsigned                    waited;
    logic        [DESC_BYTES*8-1:0] waived;

    name =
        $sformatf("aborted younger job in the walker, retired %0d cycles after the older", delay);
    waived = make_desc(1'b0, 1'b0, SWEEP_TABLES);
    waived[32*(8'h80/4)+24] = 1'b1;
    slots[SWEEP_RING] = make_desc(1'b0, 1'b0, SWEEP_TABLES);
    slots[SWEEP_RING+256] = waived;
    young_slot = SWEEP_RING + 256;
    steady_latency = STEADY_LATENCY;
    sweep_reference = 1'b0;
    qcfg[SWEEP_QUEUE].tail <= itb_index_t'(2);
    walk_manual = 1'b1;
    sweep_reset(release_at);

    waited = 0;
    while ((walk_taken.size() < 1) && (waited < SWEEP_TIMEOUT)) begin
      @(posedge clk);
      waited++;
    end
    events.push_back('{due: cycle + 20, tag: walk_taken[0], step: STEP_WALKED});
    while ((walk_taken.size() < 2) && (waited < SWEEP_TIMEOUT)) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= SWEEP_TIMEOUT) begin
      fail($sformatf("%s: the walker never took both jobs", name));
      walk_manual = 1'b0;
      return;
    end

    sweep_abort_at = longint'(cycle) + 4;
    repeat (8) @(posedge clk);
    events.push_back('{due: cycle + 10, tag: walk_taken[0], step: STEP_FAIL});
    events.push_back('{due: cycle + 10 + delay, tag: walk_taken[1], step: STEP_FAIL});
    sweep_settle(name, release_at, SYN_ABORT);
    if ((sweep_report_at >= 0) && (sweep_report_at <= sweep_retire_at)) begin
      fail($sformatf(
           "%s: fault reported in cycle %0d, the younger job retired in cycle %0d",
           name,
           sweep_report_at - release_at,
           sweep_retire_at - release_at
           ));
    end
    if (trace) begin
      $display("%s: younger job retired in cycle %0d, reported in cycle %0d", name,
               sweep_retire_at - release_at, sweep_report_at - release_at);
    end
    sweep_resume(name);
    walk_manual = 1'b0;
  endtask

  task automatic sweep_abort();
    bit kinds[3][2] = '{'{1'b1, 1'b0}, '{1'b0, 1'b1}, '{1'b1, 1'b1}};
    int unsigned latencies[4] = '{2, 9, 24, 61};
    int unsigned delays[3] = '{0, 30, 200};
    int unsigned runs;
    int unsigned overlaps;
    fetch_timing_t timing;
    longint report;

    foreach (queues_used[u]) qcfg[queues_used[u]].enable <= 1'b0;
    qcfg[SWEEP_QUEUE].ring_base <= SWEEP_RING;
    qcfg[SWEEP_QUEUE].ring_log2 <= RING_LOG2;
    qcfg[SWEEP_QUEUE].weight <= 1;
    qcfg[SWEEP_QUEUE].sid <= 16'(SWEEP_QUEUE);
    qcfg[SWEEP_QUEUE].rd_cap <= RDCAP_W'(RDCAP_DEFAULT);
    qcfg[SWEEP_QUEUE].tail <= itb_index_t'(1);
    qcfg[SWEEP_QUEUE].enable <= 1'b1;
    steady = 1'b1;

    runs   = 0;
    foreach (kinds[k]) begin
      longint entry;
      entry = -1;
      sweep_load(kinds[k][0], kinds[k][1], 1'b1, SWEEP_LAST, entry);
      runs++;
      if (entry < 0) continue;
      for (int offset = SWEEP_FIRST; offset <= SWEEP_LAST; offset++) begin
        sweep_load(kinds[k][0], kinds[k][1], 1'b0, offset, entry);
        runs++;
      end
    end

    // ABORT from six cycles before the younger fetch's first AR to two cycles
    // after its last beat, at each latency, with and without a read error
    qcfg[HOLD_QUEUE].ring_base <= HOLD_RING;
    qcfg[HOLD_QUEUE].ring_log2 <= RING_LOG2;
    qcfg[HOLD_QUEUE].weight <= 1;
    qcfg[HOLD_QUEUE].rd_cap <= RDCAP_W'(RDCAP_DEFAULT);
    qcfg[HOLD_QUEUE].tail <= itb_index_t'(1);
    qcfg[HOLD_QUEUE].enable <= 1'b1;
    overlaps = 0;
    foreach (latencies[l]) begin
      timing = '{default: -1};
      sweep_fetch(latencies[l], 1'b0, 1'b1, 0, timing, overlaps);
      runs++;
      if (timing.last < 0) continue;
      for (int error = 0; error < 2; error++) begin
        for (longint offset = timing.ar0 - 6; offset <= timing.last + 2; offset++) begin
          sweep_fetch(latencies[l], error[0], 1'b0, int'(offset), timing, overlaps);
          runs++;
        end
      end
    end
    if (overlaps == 0) fail("no ABORT fell inside a younger fetch");
    $display("%0d ABORTs inside a younger fetch", overlaps);

    // An illegal older job with the younger fetch around its validation failure
    qcfg[HOLD_QUEUE].enable <= 1'b0;
    overlaps = 0;
    foreach (latencies[l]) begin
      report = -1;
      sweep_illegal(latencies[l], 1'b1, 0, report, overlaps);
      runs++;
      if (report < 0) continue;
      for (int offset = -24; offset <= 2; offset++) begin
        if (report + offset < 2) continue;
        sweep_illegal(latencies[l], 1'b0, offset, report, overlaps);
        runs++;
      end
    end
    if (overlaps == 0) fail("no younger fetch started before a validation failure");
    $display("%0d younger fetches started before a validation failure", overlaps);

    foreach (delays[d]) begin
      sweep_walking(delays[d]);
      runs++;
    end
    $display("%0d abort sweep runs", runs);
  endtask

  initial begin
    int unsigned waited;
    bit all_done;
    trace = $test$plusargs("trace");
    qcfg  = '0;
    for (int u = 0; u < 4; u++) begin
      int unsigned q;
      q = queues_used[u];
      qcfg[q].ring_base = RING_AREA + ADDR_W'(q * 'h10000);
      qcfg[q].ring_log2 = RING_LOG2;
      qcfg[q].weight = 1;
      qcfg[q].rt = (q == 1);
      qcfg[q].sid = 16'(q);
      qcfg[q].rd_cap = RDCAP_W'(RDCAP_DEFAULT);
      for (int i = 0; i < JOBS_PER_QUEUE; i++) begin
        job_t j;
        j.clut   = $urandom % 2;
        j.coef   = $urandom % 2;
        j.tables = TABLE_AREA + ADDR_W'((q * 64 + i) * 'h1000) + ADDR_W'(256 * ($urandom % 8));
        j.faults = 1'b0;
        if (i == 0) j.clut = 1;
        if (q == FAULT_QUEUE && i == FAULT_INDEX) begin
          j = '{clut: 1'b1, coef: 1'b1, tables: FAULT_TABLES, faults: 1'b1};
        end
        plan[q].push_back(j);
        slots[qcfg[q].ring_base+ADDR_W'(256*i)] = make_desc(j.clut, j.coef, j.tables);
      end
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (int u = 0; u < 4; u++) begin
      qcfg[queues_used[u]].tail   <= itb_index_t'(JOBS_PER_QUEUE);
      qcfg[queues_used[u]].enable <= 1'b1;
    end

    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      all_done = 1'b1;
      foreach (queues_used[u]) begin
        int unsigned q;
        q = queues_used[u];
        if (accepted[q] != JOBS_PER_QUEUE || qstat[q].state != JS_IDLE) all_done = 1'b0;
      end
    end while (!all_done && waited < TIMEOUT);

    if (!all_done) fail("time-out before every job completed");
    foreach (queues_used[u]) begin
      int unsigned q;
      int unsigned expected;
      q = queues_used[u];
      expected = 0;
      foreach (plan[q][i]) expected += (plan[q][i].clut || plan[q][i].coef) ? 1 : 0;
      if (inval_seen[q] != expected) begin
        fail($sformatf("queue %0d: %0d invalidates, %0d loads", q, inval_seen[q], expected));
      end
    end
    if (!faulted_seen[FAULT_QUEUE]) fail("the table read error was not reported");
    waited = 0;
    while (!order_done && waited < TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    if (!order_done) fail("load order phase did not finish");
    $display("%0d loads in the load order phase", order_loads);
    foreach (copies[c]) if (copies[c].busy || want_kind[c].size() > 0) fail("copy left over");
    $display("%0d table beats checked, %0d loads", beats_checked, inval_seen.sum());
    sweep_abort();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
