// Per-tag burst counts, retirement, tile fences and B matching of itb_wdma
module itb_wdma_props
  import itb_pkg::*;
#(
    parameter bit JOBS = 1'b0,
    parameter bit INDUCT = 1'b0,
    parameter int unsigned STIM_QUEUES = QUEUES
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_beat_valid,
    input logic                     i_beat_eoj,
    input logic                     i_beat_fence,
    input logic                     i_beat_last,
    input itb_tag_t                 i_beat_tag,
    input logic      [ADDR_W-8:0]   i_beat_line,
    input logic      [  TAGS-1:0]   i_aborted,
    input logic      [QUEUES-1:0][WRCAP_W-1:0] i_wr_cap,
    input itb_qos_t  [QUEUES-1:0]   i_qos_value,
    input logic                     i_wr_awready,
    input logic                     i_wr_wready,
    input logic                     i_wr_bvalid,
    input logic      [AXI_ID_W-1:0] i_wr_bid,
    input logic      [         1:0] i_wr_bresp
);

  localparam int unsigned BURSTS_W = $clog2(8 + WR_ENTRIES + 1);
  localparam int unsigned COUNT_W = $clog2(WR_ENTRIES + 1);

  logic        beat_ready;
  itb_wbeat_t  beat;
  logic        beat_fire;
  logic        retire_valid;
  itb_retire_t retire;
  logic        record_valid;
  itb_tag_t    record_tag;
  logic        awvalid;
  logic [AXI_ID_W-1:0] awid;
  logic        bvalid;
  logic        wvalid;
  logic        wlast;
  itb_qcfg_t [QUEUES-1:0] qcfg;
  itb_qos_t    awqos;
  logic        rec_charge_valid;
  itb_bus_charge_t rec_charge;

  // Only WR_CAP of the queue configuration reaches the unit
  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      qcfg[q]        = '0;
      qcfg[q].wr_cap = i_wr_cap[q];
    end
  end

  // Legal beats: bursts of one tag in one 128-byte line, at most four beats,
  // end-of-job and fence markers only between bursts, no beat of a job after its
  // end-of-job marker until the job retires, and none after a fence marker until
  // the fence is answered. An abort stays set until the job retires.
  logic [1:0]  index_r;
  itb_tag_t    burst_tag_r;
  logic [ADDR_W-8:0] burst_line_r;
  logic        mid_burst;

  logic        beat_valid;
  logic [TAGS-1:0] closed_r;
  logic [TAGS-1:0] fenced_r;
  logic        fence_valid;
  itb_tag_t    fence_tag;
  logic [TAGS-1:0] aborted_r;

  // Jobs of the first STIM_QUEUES queues only, a power of two
  itb_tag_t stim_tag;

  assign stim_tag = '{
          queue: i_beat_tag.queue & itb_queue_t'(STIM_QUEUES - 1),
          parity: i_beat_tag.parity
      };
  assign mid_burst  = index_r != '0;
  assign beat_valid = i_beat_valid && !closed_r[tag_index(beat.tag)] &&
      !fenced_r[tag_index(beat.tag)];
  assign beat_fire  = beat_valid && beat_ready;

  always_comb begin
    beat       = '0;
    beat.eoj   = i_beat_eoj && !mid_burst;
    beat.fence = i_beat_fence && !i_beat_eoj && !mid_burst;
    beat.tag   = mid_burst ? burst_tag_r : stim_tag;
    beat.last  = !beat.eoj && !beat.fence && (i_beat_last || (index_r == 2'd3));
    beat.addr  = {mid_burst ? burst_line_r : i_beat_line, index_r, 5'd0};
    beat.strb  = beat.fence ? '0 : '1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      index_r      <= '0;
      burst_tag_r  <= '0;
      burst_line_r <= '0;
    end else if (beat_fire && !beat.eoj && !beat.fence) begin
      index_r <= beat.last ? 2'd0 : index_r + 2'd1;
      if (!mid_burst) begin
        burst_tag_r  <= stim_tag;
        burst_line_r <= i_beat_line;
      end
    end
  end

  // B only for a queue with a burst whose AW and last W beat have both been sent.
  // W follows AW order, so a list of AW IDs tells which queue each last beat closes.
  localparam int unsigned AW_LIST = 16;

  logic [COUNT_W-1:0]  open_r   [QUEUES];
  logic [AXI_ID_W-1:0] aw_ids_r [AW_LIST];
  logic [         3:0] aw_head_r;
  logic [         3:0] aw_tail_r;
  logic                wlast_fire;
  logic [AXI_ID_W-1:0] wlast_id;

  assign wlast_id = aw_ids_r[aw_head_r];
  assign bvalid   = i_wr_bvalid && (open_r[i_wr_bid] != '0);

  itb_wdma u_wdma (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_beat_valid    (beat_valid),
      .o_beat_ready    (beat_ready),
      .i_beat          (beat),
      .i_aborted       (aborted_r),
      .i_qcfg          (qcfg),
      .i_qos_value     (i_qos_value),
      .o_rec_charge_valid(rec_charge_valid),
      .o_rec_charge    (rec_charge),
      .o_fence_valid   (fence_valid),
      .o_fence_tag     (fence_tag),
      .o_retire_valid  (retire_valid),
      .o_retire        (retire),
      .o_record_valid  (record_valid),
      .o_record_tag    (record_tag),
      .o_wr_err_valid  (),
      .o_wr_err        (),
      .o_wr_bytes_valid(),
      .o_wr_bytes      (),
      .o_wr_awvalid    (awvalid),
      .i_wr_awready    (i_wr_awready),
      .o_wr_awid       (awid),
      .o_wr_awaddr     (),
      .o_wr_awlen      (),
      .o_wr_awsize     (),
      .o_wr_awburst    (),
      .o_wr_awprot     (),
      .o_wr_awcache    (),
      .o_wr_awuser     (),
      .o_wr_awqos      (awqos),
      .o_wr_wvalid     (wvalid),
      .i_wr_wready     (i_wr_wready),
      .o_wr_wdata      (),
      .o_wr_wstrb      (),
      .o_wr_wlast      (wlast),
      .i_wr_bvalid     (bvalid),
      .o_wr_bready     (),
      .i_wr_bid        (i_wr_bid),
      .i_wr_bresp      (i_wr_bresp)
  );

  assign wlast_fire = wvalid && i_wr_wready && wlast;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_head_r <= '0;
      aw_tail_r <= '0;
      for (int q = 0; q < QUEUES; q++) open_r[q] <= '0;
    end else begin
      if (awvalid && i_wr_awready) aw_tail_r <= aw_tail_r + 1'b1;
      if (wlast_fire) aw_head_r <= aw_head_r + 1'b1;
      for (int q = 0; q < QUEUES; q++) begin
        open_r[q] <= open_r[q] + COUNT_W'(wlast_fire && (wlast_id == AXI_ID_W'(q)))
            - COUNT_W'(bvalid && (i_wr_bid == AXI_ID_W'(q)));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (awvalid && i_wr_awready) aw_ids_r[aw_tail_r] <= awid;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fenced_r <= '0;
    end else begin
      if (fence_valid) fenced_r[tag_index(fence_tag)] <= 1'b0;
      if (beat_fire && beat.fence) fenced_r[tag_index(beat.tag)] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      closed_r  <= '0;
      aborted_r <= '0;
    end else begin
      for (int t = 0; t < TAGS; t++) begin
        if (retire_valid && (tag_index(retire.tag) == TAG_W'(t))) begin
          closed_r[t]  <= 1'b0;
          aborted_r[t] <= 1'b0;
        end else begin
          if (beat_fire && beat.eoj && (tag_index(beat.tag) == TAG_W'(t))) closed_r[t] <= 1'b1;
          if (i_aborted[t]) aborted_r[t] <= 1'b1;
        end
      end
    end
  end

  // Unit state
  logic                resp_valid;
  logic                resp_record;
  itb_tag_t            resp_tag;
  logic                aw_skip;
  itb_tag_t            skip_tag;
  logic [BURSTS_W-1:0] resp_bursts;
  logic [BURSTS_W-1:0] skip_bursts;
  logic [BURSTS_W-1:0] retire_bursts;
  logic [ COUNT_W-1:0] listed;
  logic [BURSTS_W-1:0] fence_bursts;

  assign resp_valid    = u_wdma.resp_valid;
  assign resp_record   = u_wdma.resp_record;
  assign resp_tag      = u_wdma.resp_tag;
  assign aw_skip       = u_wdma.aw_skip;
  assign skip_tag      = u_wdma.slot_tag_r[u_wdma.aw_slot];
  assign resp_bursts   = u_wdma.bursts_r[tag_index(resp_tag)];
  assign skip_bursts   = u_wdma.bursts_r[tag_index(skip_tag)];
  assign retire_bursts = u_wdma.bursts_r[tag_index(retire.tag)];
  assign listed        = u_wdma.u_track.count_r[i_wr_bid];
  assign fence_bursts  = u_wdma.bursts_r[tag_index(fence_tag)];

  // Bursts handed to the tracker and not yet answered, per tag and kind
  logic               push;
  itb_tag_t           push_tag;
  logic               push_record;
  logic [COUNT_W-1:0] inflight_r    [TAGS];
  logic [COUNT_W-1:0] rec_inflight_r[TAGS];
  logic [COUNT_W-1:0] tracked_r;

  assign push        = u_wdma.aw_load;
  assign push_tag    = u_wdma.slot_tag_r[u_wdma.aw_slot];
  assign push_record = u_wdma.slot_record_r[u_wdma.aw_slot];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracked_r <= '0;
      for (int t = 0; t < TAGS; t++) begin
        inflight_r[t]     <= '0;
        rec_inflight_r[t] <= '0;
      end
    end else begin
      tracked_r <= tracked_r + COUNT_W'(push) - COUNT_W'(resp_valid);
      for (int t = 0; t < TAGS; t++) begin
        inflight_r[t] <= inflight_r[t]
            + COUNT_W'(push && !push_record && (tag_index(push_tag) == TAG_W'(t)))
            - COUNT_W'(resp_valid && !resp_record && (tag_index(resp_tag) == TAG_W'(t)));
        rec_inflight_r[t] <= rec_inflight_r[t]
            + COUNT_W'(push && push_record && (tag_index(push_tag) == TAG_W'(t)))
            - COUNT_W'(resp_valid && resp_record && (tag_index(resp_tag) == TAG_W'(t)));
      end
    end
  end

  // Cycles the abort level of each tag has been high, up to two. The unit takes
  // the abort on its registered copy, so a burst loaded in the cycle the level
  // rises still reaches AW a cycle later, and no AW of the job is new after that.
  logic [1:0] abort_age_r[TAGS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int t = 0; t < TAGS; t++) abort_age_r[t] <= '0;
    end else begin
      for (int t = 0; t < TAGS; t++) begin
        if (!aborted_r[t]) abort_age_r[t] <= '0;
        else if (abort_age_r[t] != 2'd2) abort_age_r[t] <= abort_age_r[t] + 1'b1;
      end
    end
  end

  // AW and W per job: AWs accepted and not yet closed by their last W beat
  logic               aw_held_r;
  logic               aw_new;
  itb_tag_t           aw_tag;
  logic               aw_record;
  logic               aw_fire;
  logic               w_fire;
  itb_tag_t           w_tag;
  logic [COUNT_W-1:0] aw_open_r[TAGS];

  assign aw_new    = awvalid && !aw_held_r;
  assign aw_tag    = u_wdma.slot_tag_r[u_wdma.aw_slot_r];
  assign aw_record = u_wdma.slot_record_r[u_wdma.aw_slot_r];
  assign aw_fire   = awvalid && i_wr_awready;
  assign w_fire    = wvalid && i_wr_wready;
  assign w_tag     = u_wdma.wout.tag;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_held_r <= 1'b0;
      for (int t = 0; t < TAGS; t++) aw_open_r[t] <= '0;
    end else begin
      aw_held_r <= awvalid && !i_wr_awready;
      for (int t = 0; t < TAGS; t++) begin
        aw_open_r[t] <= aw_open_r[t] + COUNT_W'(aw_fire && (tag_index(aw_tag) == TAG_W'(t)))
            - COUNT_W'(w_fire && wlast && (tag_index(w_tag) == TAG_W'(t)));
      end
    end
  end

  // Jobs whose completion record has started, until they retire
  logic [TAGS-1:0] recorded_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      recorded_r <= '0;
    end else begin
      for (int t = 0; t < TAGS; t++) begin
        if (retire_valid && (tag_index(retire.tag) == TAG_W'(t))) recorded_r[t] <= 1'b0;
        else if (record_valid && (tag_index(record_tag) == TAG_W'(t))) recorded_r[t] <= 1'b1;
      end
    end
  end

  // Record notices until retirement, split by the abort level in the notice cycle.
  // itb_desc moves a job to RECORD only on a notice with the level low, so the
  // record must go out after exactly those notices and never after the others.
  logic [TAGS-1:0] notice_clean_r;
  logic [TAGS-1:0] notice_aborted_r;
  logic            drop_valid;
  itb_tag_t        drop_tag;

  assign drop_valid = u_wdma.drop_valid;
  assign drop_tag   = u_wdma.drop_tag;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      notice_clean_r   <= '0;
      notice_aborted_r <= '0;
    end else begin
      for (int t = 0; t < TAGS; t++) begin
        if (retire_valid && (tag_index(retire.tag) == TAG_W'(t))) begin
          notice_clean_r[t]   <= 1'b0;
          notice_aborted_r[t] <= 1'b0;
        end else if (record_valid && (tag_index(record_tag) == TAG_W'(t))) begin
          notice_clean_r[t]   <= !aborted_r[t];
          notice_aborted_r[t] <= aborted_r[t];
        end
      end
    end
  end

  // Data bursts of a tag waiting in the slots for their AW
  logic [COUNT_W-1:0] waiting[TAGS];
  logic [COUNT_W-1:0] rec_waiting[TAGS];

  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      waiting[t]     = '0;
      rec_waiting[t] = '0;
    end
    for (int s = 0; s < 8; s++) begin
      if (3'(3'(s) - u_wdma.aw_ptr_r[2:0]) < 4'(u_wdma.fill_ptr_r - u_wdma.aw_ptr_r)) begin
        if (u_wdma.slot_record_r[s]) begin
          rec_waiting[tag_index(u_wdma.slot_tag_r[s])] += 1'b1;
        end else begin
          waiting[tag_index(u_wdma.slot_tag_r[s])] += 1'b1;
        end
      end
    end
  end

  logic holds_shape;

`ifdef FORMAL
  // Reset in the first cycle
  logic init_r;

  initial init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  // Tracker contract, for the proof that cuts the tracker's outputs: room while
  // fewer than 32 bursts are tracked, and a response only for a burst of its own
  // tag and kind that is still in flight. The itb_wdma_track proof shows more,
  // the order within each queue, which none of these checks needs.
  always_comb begin
    if (i_rst_n && JOBS) begin
      assume (u_wdma.track_ready == (tracked_r != COUNT_W'(WR_ENTRIES)));
      if (resp_valid && resp_record) assume (rec_inflight_r[tag_index(resp_tag)] != '0);
      if (resp_valid && !resp_record) assume (inflight_r[tag_index(resp_tag)] != '0);
    end
  end

`endif

  // Write cap: a burst is chosen only while its queue's bursts chosen and not
  // answered stay below the cap of the cycle before, 0 counting as 1. AWQOS holds
  // while AW waits, and the record charge comes with every record handshake alone.
  logic [QUEUES-1:0][WRCAP_W-1:0] cap_r;
  logic [COUNT_W-1:0] capped_r[QUEUES];
  logic               aw_wait_r;
  itb_qos_t           awqos_r;
  itb_queue_t         push_queue;
  logic [COUNT_W-1:0] push_cap;

  assign push_queue = push_tag.queue;
  assign push_cap   = (cap_r[push_queue] == '0) ? COUNT_W'(1) : COUNT_W'(cap_r[push_queue]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_r     <= '0;
      aw_wait_r <= 1'b0;
      awqos_r   <= '0;
      for (int q = 0; q < QUEUES; q++) capped_r[q] <= '0;
    end else begin
      cap_r     <= i_wr_cap;
      aw_wait_r <= awvalid && !i_wr_awready;
      awqos_r   <= awqos;
      for (int q = 0; q < QUEUES; q++) begin
        capped_r[q] <= capped_r[q] + COUNT_W'(push && (push_queue == itb_queue_t'(q)))
            - COUNT_W'(bvalid && (i_wr_bid == AXI_ID_W'(q)));
      end
    end
  end

`ifdef FORMAL
  // Burst counts, with the real tracker
  always_comb begin
    if (i_rst_n && !JOBS) begin
      if (push) assert (capped_r[push_queue] < push_cap);
      if (aw_wait_r) assert (awvalid && (awqos == awqos_r));
      assert (rec_charge_valid == (aw_fire && aw_record));
      if (rec_charge_valid) assert (rec_charge.queue == aw_tag.queue && rec_charge.bytes == 8'd32);
      if (resp_valid && !resp_record) assert (resp_bursts != '0);
      if (aw_skip) assert (skip_bursts != '0);
      if (retire_valid) assert (retire_bursts == '0);
      if (bvalid) assert (listed != '0);
      if (fence_valid) assert (fenced_r[tag_index(fence_tag)]);
      if (fence_valid) assert (fence_bursts == '0);
    end
  end

  // Job checks, with the tracker by its contract. An inductive run (INDUCT set) adds
  // the invariants below in one assertion, and the bounded run leaves them to the
  // Verilator copy, which keeps it short.
  logic holds_check;

  always_comb begin
    if (i_rst_n && JOBS) assert (holds_check && (holds_shape || !INDUCT));
  end

  always_comb begin
    holds_check = 1'b1;
    if (i_rst_n) begin
      // Nothing of a job goes out after its abort is taken
      if (aw_new && !aw_record) holds_check &= abort_age_r[tag_index(aw_tag)] != 2'd2;
      if (w_fire) holds_check &= aw_open_r[tag_index(w_tag)] != '0;

      // The record follows every data burst of its job and nothing follows it
      if (record_valid) holds_check &= inflight_r[tag_index(record_tag)] == '0;
      if (record_valid) holds_check &= waiting[tag_index(record_tag)] == '0;
      if (push && !push_record) holds_check &= !recorded_r[tag_index(push_tag)];
      if (retire_valid && retire.ok) holds_check &= recorded_r[tag_index(retire.tag)];

      // A record only after a notice with the abort low, and such a job is never dropped
      if (push && push_record) holds_check &= notice_clean_r[tag_index(push_tag)];
      if (drop_valid) holds_check &= !notice_clean_r[tag_index(drop_tag)];
    end
  end

`endif

  // Inductive strengthening
  logic [COUNT_W-1:0] sent_open[TAGS];
  logic [3:0]         window;
  logic [3:0]         unsent;
  logic [3:0]         unread;

  assign window = u_wdma.fill_ptr_r - u_wdma.w_ptr_r;
  assign unsent = u_wdma.fill_ptr_r - u_wdma.aw_ptr_r;
  assign unread = u_wdma.aw_ptr_r - u_wdma.w_ptr_r;

  // W queue in order, the head register first and then the entries behind it
  localparam int unsigned WBEHIND = 3;

  logic     [3:0] wq_valid;
  itb_tag_t [3:0] wq_tag;
  logic     [3:0] wq_last;

  always_comb begin
    wq_valid = '0;
    wq_tag   = '0;
    wq_last  = '0;
    wq_valid[0] = u_wdma.wout_valid;
    wq_tag[0]   = u_wdma.wout.tag;
    wq_last[0]  = u_wdma.wout.last;
    for (int e = 0; e < WBEHIND; e++) begin
      int unsigned here;
      here = (32'(u_wdma.u_wout.u_behind.rd_ptr_r) + e) % WBEHIND;
      wq_valid[e+1] = 32'(e) < 32'(u_wdma.u_wout.u_behind.count_r);
      wq_tag[e+1]   = u_wdma.u_wout.u_behind.mem_r[here].tag;
      wq_last[e+1]  = u_wdma.u_wout.u_behind.mem_r[here].last;
    end
  end

  // AWs accepted whose last W beat has not left: sent slots, the read stage and the W queue
  logic [COUNT_W+TAG_W-1:0] tracked_sum;

  always_comb begin
    tracked_sum = '0;
    for (int t = 0; t < TAGS; t++) begin
      tracked_sum += (COUNT_W + TAG_W)'(inflight_r[t]) + (COUNT_W + TAG_W)'(rec_inflight_r[t]);
    end
  end

  always_comb begin
    for (int t = 0; t < TAGS; t++) sent_open[t] = '0;
    for (int s = 0; s < 8; s++) begin
      if (u_wdma.slot_sent_r[s]) sent_open[tag_index(u_wdma.slot_tag_r[s])] += 1'b1;
    end
    if (u_wdma.rd_valid_r && u_wdma.rd_last_r) sent_open[tag_index(u_wdma.rd_tag_r)] += 1'b1;
    for (int e = 0; e < 4; e++) begin
      if (wq_valid[e] && wq_last[e]) sent_open[tag_index(wq_tag[e])] += 1'b1;
    end
  end

  always_comb begin
    holds_shape = 1'b1;
    if (i_rst_n) begin
      // Slot pointers and flags
      holds_shape &= window <= 4'd8;
      holds_shape &= unread <= window;
      holds_shape &= u_wdma.fill_beat_r == index_r;
      holds_shape &= 32'(u_wdma.wout_count) + 32'(u_wdma.rd_valid_r) <= 4;
      holds_shape &= 32'(u_wdma.u_wout.u_behind.rd_ptr_r) < WBEHIND;
      holds_shape &= 32'(u_wdma.u_wout.u_behind.count_r) <= WBEHIND;
      holds_shape &= 32'(u_wdma.u_wout.u_behind.wr_ptr_r)
          == (32'(u_wdma.u_wout.u_behind.rd_ptr_r) + 32'(u_wdma.u_wout.u_behind.count_r)) % WBEHIND;
      if (u_wdma.u_wout.u_behind.count_r != '0) holds_shape &= u_wdma.wout_valid;
      holds_shape &= u_wdma.slot_free_r == (window != 4'd8);
      if (mid_burst) holds_shape &= u_wdma.slot_tag_r[u_wdma.fill_slot] == burst_tag_r;
      for (int s = 0; s < 8; s++) begin
        logic in_unread;
        in_unread = 3'(3'(s) - u_wdma.w_ptr_r[2:0]) < unread;
        if (!in_unread) holds_shape &= !u_wdma.slot_sent_r[s] && !u_wdma.slot_skip_r[s];
        if (u_wdma.aw_valid_r && (3'(s) == u_wdma.aw_slot_r)) begin
          holds_shape &= in_unread && !u_wdma.slot_sent_r[s] && !u_wdma.slot_skip_r[s];
        end
        if (in_unread && !(u_wdma.aw_valid_r && (3'(s) == u_wdma.aw_slot_r))) begin
          holds_shape &= u_wdma.slot_sent_r[s] || u_wdma.slot_skip_r[s];
        end
        if (u_wdma.slot_sent_r[s]) holds_shape &= !u_wdma.slot_skip_r[s];
      end
      if (u_wdma.w_beat_r != '0) holds_shape &= unread != '0 && u_wdma.slot_sent_r[u_wdma.w_slot];
      if (u_wdma.w_beat_r != '0) holds_shape &= u_wdma.w_beat_r <= u_wdma.slot_len_r[u_wdma.w_slot];

      // A W beat that is not last is followed by the rest of its burst: the next
      // queue entry, the read stage or the slot being read
      for (int e = 0; e < 4; e++) begin
        if (wq_valid[e] && !wq_last[e]) begin
          if ((e < 3) && wq_valid[(e+1)%4]) begin
            holds_shape &= wq_tag[(e+1)%4] == wq_tag[e];
          end else if (u_wdma.rd_valid_r) begin
            holds_shape &= u_wdma.rd_tag_r == wq_tag[e];
          end else begin
            holds_shape &= u_wdma.w_beat_r != '0;
            holds_shape &= u_wdma.slot_tag_r[u_wdma.w_slot] == wq_tag[e];
          end
        end
      end
      if (u_wdma.rd_valid_r && !u_wdma.rd_last_r) begin
        holds_shape &= u_wdma.w_beat_r != '0;
        holds_shape &= u_wdma.slot_tag_r[u_wdma.w_slot] == u_wdma.rd_tag_r;
      end

      // Abort copy and tracker counts
      for (int t = 0; t < TAGS; t++) begin
        holds_shape &= u_wdma.aborted_r[t] == ((abort_age_r[t] != '0) && aborted_r[t]);
        holds_shape &= u_wdma.bursts_r[t] == BURSTS_W'(inflight_r[t]) + BURSTS_W'(waiting[t]);
        holds_shape &= aw_open_r[t] == sent_open[t];
        if (u_wdma.u_eoj.parked_r[t]) holds_shape &= closed_r[t];
        if (recorded_r[t]) holds_shape &= closed_r[t] && u_wdma.bursts_r[t] == '0;
        if (rec_inflight_r[t] != '0 || rec_waiting[t] != '0) begin
          holds_shape &= recorded_r[t] && u_wdma.u_eoj.parked_r[t] && u_wdma.u_eoj.issued_r[t];
          holds_shape &= 32'(rec_inflight_r[t]) + 32'(rec_waiting[t]) == 1;
        end
        if (closed_r[t] || fenced_r[t]) begin
          holds_shape &= !(mid_burst && (tag_index(burst_tag_r) == TAG_W'(t)));
        end
        if (u_wdma.fence_r[t]) holds_shape &= fenced_r[t];
      end
      holds_shape &= tracked_r <= COUNT_W'(WR_ENTRIES);
      holds_shape &= (COUNT_W + TAG_W)'(tracked_r) == tracked_sum;
      if (u_wdma.u_eoj.sel_valid_r) begin
        holds_shape &= u_wdma.bursts_r[tag_index(u_wdma.u_eoj.sel_tag_r)] == '0;
        holds_shape &= closed_r[tag_index(u_wdma.u_eoj.sel_tag_r)];
        holds_shape &= u_wdma.u_eoj.parked_r[tag_index(u_wdma.u_eoj.sel_tag_r)];
        holds_shape &= !u_wdma.u_eoj.issued_r[tag_index(u_wdma.u_eoj.sel_tag_r)];
      end
      if (u_wdma.fence_valid_r) begin
        holds_shape &= fenced_r[tag_index(u_wdma.fence_tag_r)];
        holds_shape &= u_wdma.bursts_r[tag_index(u_wdma.fence_tag_r)] == '0;
      end
      if (u_wdma.retire_valid_r) begin
        holds_shape &= u_wdma.bursts_r[tag_index(u_wdma.retire_r.tag)] == '0;
        holds_shape &= closed_r[tag_index(u_wdma.retire_r.tag)];
        holds_shape &= !u_wdma.u_eoj.parked_r[tag_index(u_wdma.retire_r.tag)];
        holds_shape &= !(u_wdma.u_eoj.sel_valid_r && (u_wdma.u_eoj.sel_tag_r == u_wdma.retire_r.tag));
        if (u_wdma.retire_r.ok) holds_shape &= recorded_r[tag_index(u_wdma.retire_r.tag)];
      end
    end
  end

`ifdef VERILATOR
  // Concurrent copies
  p_invariants :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) holds_shape);
  p_cap_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> capped_r[push_queue] < push_cap);
  p_awqos_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_wait_r |-> awqos == awqos_r);
  p_record_charge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rec_charge_valid == (aw_fire && aw_record));
  p_resp_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      resp_valid && !resp_record |-> resp_bursts != '0);
  p_skip_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_skip |-> skip_bursts != '0);
  p_retire_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retire_valid |-> retire_bursts == '0);
  p_fence_answer_fenced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fence_valid |-> fenced_r[tag_index(fence_tag)]);
  p_fence_answer_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fence_valid |-> fence_bursts == '0);
  p_b_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bvalid |-> listed != '0);
  p_track_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      u_wdma.track_ready == (tracked_r != COUNT_W'(WR_ENTRIES)));
  p_resp_tracked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      resp_valid |-> (resp_record ? rec_inflight_r[tag_index(resp_tag)]
      : inflight_r[tag_index(resp_tag)]) != '0);
  p_no_aw_after_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      aw_new && !aw_record |-> abort_age_r[tag_index(aw_tag)] != 2'd2);
  p_w_of_open_aw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_fire |-> aw_open_r[tag_index(w_tag)] != '0);
  p_record_after_responses :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      record_valid |-> inflight_r[tag_index(record_tag)] == '0
      && waiting[tag_index(record_tag)] == '0);
  p_no_data_after_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push && !push_record |-> !recorded_r[tag_index(push_tag)]);
  p_retire_ok_recorded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      retire_valid && retire.ok |-> recorded_r[tag_index(retire.tag)]);
  p_record_after_clean_notice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push && push_record |-> notice_clean_r[tag_index(push_tag)]);
  p_clean_notice_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drop_valid |-> !notice_clean_r[tag_index(drop_tag)]);
`endif

endmodule
