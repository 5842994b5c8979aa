// Write DMA. Beats from the packer gather in eight 128-byte burst slots, and a
// burst's AW is issued only once all of its data sits in the buffer, so W never
// waits. Bursts of aborted jobs are dropped before AW. End-of-job markers park
// per tag until the job's writes have all responded, and the completion record
// then goes out as a one-beat burst through the same slots. The record is held in
// its slot for one cycle and dropped there if the job's abort rises, so the notice
// to itb_desc can leave from a flop. A tile fence marker is answered on o_fence
// once every earlier write of its tag has responded.
module itb_wdma
  import itb_pkg::*;
#(
    parameter int unsigned SID_W = 16
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_beat_valid,
    output logic                             o_beat_ready,
    input  itb_wbeat_t                       i_beat,
    input  logic            [      TAGS-1:0] i_aborted,
    input  itb_qcfg_t       [    QUEUES-1:0] i_qcfg,
    input  itb_qos_t        [    QUEUES-1:0] i_qos_value,
    output logic                             o_rec_charge_valid,
    output itb_bus_charge_t                  o_rec_charge,
    output logic                             o_fence_valid,
    output itb_tag_t                         o_fence_tag,
    output logic                             o_retire_valid,
    output itb_retire_t                      o_retire,
    output logic                             o_record_valid,
    output itb_tag_t                         o_record_tag,
    output logic                             o_wr_err_valid,
    output itb_buserr_t                      o_wr_err,
    output logic                             o_wr_bytes_valid,
    output itb_bytes_t                       o_wr_bytes,
    output logic                             o_wr_awvalid,
    input  logic                             i_wr_awready,
    output logic            [  AXI_ID_W-1:0] o_wr_awid,
    output logic            [    ADDR_W-1:0] o_wr_awaddr,
    output logic            [           7:0] o_wr_awlen,
    output logic            [           2:0] o_wr_awsize,
    output logic            [           1:0] o_wr_awburst,
    output logic            [    PROT_W-1:0] o_wr_awprot,
    output logic            [           3:0] o_wr_awcache,
    output logic            [     SID_W-1:0] o_wr_awuser,
    output logic            [     QOS_W-1:0] o_wr_awqos,
    output logic                             o_wr_wvalid,
    input  logic                             i_wr_wready,
    output logic            [    BEAT_W-1:0] o_wr_wdata,
    output logic            [BEAT_BYTES-1:0] o_wr_wstrb,
    output logic                             o_wr_wlast,
    input  logic                             i_wr_bvalid,
    output logic                             o_wr_bready,
    input  logic            [  AXI_ID_W-1:0] i_wr_bid,
    input  logic            [           1:0] i_wr_bresp
);

  localparam int unsigned SLOTS = 8;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned BEAT_IDX_W = $clog2(BURST_BEATS);
  localparam int unsigned BUF_DEPTH = SLOTS * BURST_BEATS;
  localparam int unsigned BUF_ADDR_W = $clog2(BUF_DEPTH);
  localparam int unsigned BUF_W = BEAT_BYTES + BEAT_W;
  localparam int unsigned WOUT_DEPTH = 4;
  localparam int unsigned WOUT_COUNT_W = $clog2(WOUT_DEPTH + 1);
  localparam int unsigned BURSTS_W = $clog2(SLOTS + WR_ENTRIES + 1);
  localparam int unsigned BYTES_W = $clog2(BEAT_BYTES + 1);
  localparam int unsigned RECORD_BYTES_W = 32;
  localparam logic [2:0] AW_SIZE_32B = 3'd5;
  localparam logic [1:0] AW_BURST_INCR = 2'b01;
  localparam logic [3:0] AW_CACHE_BUFFERABLE = 4'b0011;
  localparam logic [31:0] RECORD_DONE = 32'd1;
  localparam int unsigned RECORD_INDEX_LSB = 32;
  localparam int unsigned RECORD_BYTES_LSB = 64;
  localparam int unsigned MARKS_W = $clog2(BURST_BEATS + 1);
  localparam int unsigned WAITING_W = $clog2(BUF_DEPTH + 1);
  localparam logic [7:0] RECORD_CHARGE = 8'd32;

  typedef logic [SLOT_W:0] slot_ptr_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [BEAT_IDX_W-1:0] beat_idx_t;
  typedef logic [BURSTS_W-1:0] bursts_t;
  typedef logic [MARKS_W-1:0] marks_t;
  typedef logic [WAITING_W-1:0] waiting_t;
  typedef logic [WRCAP_W-1:0] wrcap_t;

  typedef struct packed {
    logic [BEAT_W-1:0]     data;
    logic [BEAT_BYTES-1:0] strb;
    logic                  last;
    itb_tag_t              tag;
    logic                  record;
  } wout_t;

  // Burst slots
  slot_ptr_t                        fill_ptr_r;
  slot_ptr_t                        aw_ptr_r;
  slot_ptr_t                        w_ptr_r;
  beat_idx_t                        fill_beat_r;
  logic                             fill_drop_r;
  itb_addr_t                        slot_addr_r    [SLOTS];
  itb_tag_t                         slot_tag_r     [SLOTS];
  logic        [         SID_W-1:0] slot_sid_r     [SLOTS];
  itb_prot_t                        slot_prot_r    [SLOTS];
  beat_idx_t                        slot_len_r     [SLOTS];
  logic        [         SLOTS-1:0] slot_record_r;
  logic        [         SLOTS-1:0] slot_skip_r;
  logic        [         SLOTS-1:0] slot_sent_r;
  marks_t                           slot_marks_r   [SLOTS];

  // Input
  logic                             slot_free_r;
  logic                             slot_taken;
  logic                             slot_done;
  logic                             beat_fire;
  logic                             data_fire;
  logic                             eoj_fire;
  logic                             fence_fire;
  logic                             burst_drop;
  logic                             commit;
  slot_t                            fill_slot;

  // Completion record
  logic                             rec_pending;
  logic                             rec_turn;
  logic                             rec_hold_r;
  logic                             rec_valid;
  logic                             rec_ready;
  itb_tag_t                         rec_tag;
  itb_addr_t                        rec_addr;
  itb_index_t                       rec_index;
  logic        [RECORD_BYTES_W-1:0] rec_bytes;
  logic        [         SID_W-1:0] rec_sid;
  itb_prot_t                        rec_prot;
  logic        [        BEAT_W-1:0] rec_data;
  logic                             inject;

  // Buffer
  logic                             buf_wen;
  logic        [    BUF_ADDR_W-1:0] buf_waddr;
  logic        [         BUF_W-1:0] buf_wdata;
  logic                             buf_ren;
  logic        [    BUF_ADDR_W-1:0] buf_raddr;
  logic        [         BUF_W-1:0] buf_rdata;

  // AW
  slot_t                            aw_slot;
  logic                             aw_pending;
  logic                             aw_skip;
  logic                             aw_load;
  logic                             aw_fire;
  logic                             aw_valid_r;
  slot_t                            aw_slot_r;
  itb_addr_t                        aw_addr_r;
  itb_queue_t                       aw_queue_r;
  beat_idx_t                        aw_len_r;
  itb_prot_t                        aw_prot_r;
  logic        [         SID_W-1:0] aw_user_r;
  itb_qos_t                         aw_qos_r;
  logic                             aw_record_r;
  itb_queue_t                       aw_head_queue;
  itb_qos_t                         aw_own_qos;
  logic                             track_ready;
  logic        [        QUEUES-1:0] track_full;
  wrcap_t      [        QUEUES-1:0] wr_cap;

  // Queues waiting behind the AW choice
  logic                             marked;
  marks_t                           fill_marks_r;
  waiting_t    [        QUEUES-1:0] waiting_r;
  logic        [        QUEUES-1:0] waits;
  itb_qos_t                         inherit_nxt;
  itb_qos_t                         inherit_r;

  // W
  slot_t                            w_slot;
  beat_idx_t                        w_beat_r;
  logic                             w_free;
  logic                             w_read;
  logic                             rd_valid_r;
  logic                             rd_last_r;
  itb_tag_t                         rd_tag_r;
  logic                             rd_record_r;
  wout_t                            wout_in;
  wout_t                            wout;
  logic                             wout_valid;
  logic                             wout_ready;
  logic        [  WOUT_COUNT_W-1:0] wout_count;
  logic                             w_fire;

  // Responses and counts
  logic                             resp_valid;
  itb_tag_t                         resp_tag;
  logic        [               1:0] resp_resp;
  itb_addr_t                        resp_addr;
  logic                             resp_record;
  bursts_t     [          TAGS-1:0] bursts_r;
  logic        [          TAGS-1:0] idle;
  logic                             drop_valid;
  logic                             drop_ready;
  itb_tag_t                         drop_tag;
  logic                             bytes_valid_r;
  itb_tag_t                         bytes_tag_r;
  logic                             bytes_record_r;
  logic        [       BYTES_W-1:0] bytes_count_r;
  logic        [          TAGS-1:0] failed_r;
  logic        [          TAGS-1:0] aborted_r;
  logic        [          TAGS-1:0] retiring;
  logic        [          TAGS-1:0] stopped;
  logic        [          TAGS-1:0] dropping;
  logic                             retire_valid_r;
  itb_retire_t                      retire_r;
  logic                             err_valid_r;
  itb_buserr_t                      err_r;

  function automatic logic [BYTES_W-1:0] count_ones(logic [BEAT_BYTES-1:0] strb);
    logic [BYTES_W-1:0] total;
    total = '0;
    for (int b = 0; b < BEAT_BYTES; b++) total += BYTES_W'(strb[b]);
    return total;
  endfunction

  // A job stops at its own first write error without waiting for the abort to
  // come back, because its completion record could otherwise slip out first.
  assign stopped  = i_aborted | failed_r;

  // Bursts are dropped on a registered copy of the abort, which keeps the input
  // off the AW and tracker paths. A burst that slips through in that cycle is
  // written like any burst issued before the abort. The copy clears with our own
  // retirement, as the abort input does a cycle later.
  assign dropping = aborted_r | failed_r;

  always_comb begin
    retiring = '0;
    if (retire_valid_r) retiring[tag_index(retire_r.tag)] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) aborted_r <= '0;
    else aborted_r <= i_aborted & ~retiring;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      failed_r <= '0;
    end else begin
      if (resp_valid && !resp_record && resp_resp[1]) failed_r[tag_index(resp_tag)] <= 1'b1;
      if (drop_valid && drop_ready) failed_r[tag_index(drop_tag)] <= 1'b0;
    end
  end

  // Input. A record takes the buffer's write port only between bursts, and the
  // packer sees ready low while a job is selected. The turn is given to any
  // selected job, and the abort only decides whether the slot is committed,
  // which keeps the abort input off the ready output and the wide write muxes.
  // A dropped job's record lands in the free slot and is never read.
  assign fill_slot = fill_ptr_r[SLOT_W-1:0];
  assign rec_turn  = rec_pending && slot_free_r && (fill_beat_r == '0);

  // The record is written in the first cycle of its turn and committed in the
  // second, the cycle of the notice, unless the abort level has risen by then.
  // itb_desc ignores a notice that meets the abort level, so both sides agree.
  assign inject    = rec_hold_r && rec_valid;
  assign rec_ready = rec_hold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rec_hold_r <= 1'b0;
    else rec_hold_r <= rec_turn && rec_valid && !rec_hold_r;
  end

  assign o_beat_ready = i_rst_n && slot_free_r && !(rec_pending && (fill_beat_r == '0));
  assign beat_fire    = i_beat_valid && o_beat_ready;
  assign data_fire    = beat_fire && !i_beat.eoj && !i_beat.fence;
  assign eoj_fire     = beat_fire && i_beat.eoj;
  assign fence_fire   = beat_fire && i_beat.fence;
  assign burst_drop   = ((fill_beat_r != '0) && fill_drop_r) || dropping[tag_index(i_beat.tag)];
  assign commit       = data_fire && i_beat.last && !burst_drop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_ptr_r  <= '0;
      fill_beat_r <= '0;
      fill_drop_r <= 1'b0;
    end else begin
      if (data_fire) begin
        fill_beat_r <= i_beat.last ? '0 : fill_beat_r + 1'b1;
        fill_drop_r <= burst_drop;
      end
      if (slot_taken) fill_ptr_r <= fill_ptr_r + 1'b1;
    end
  end

  // Free slot flag for the next cycle, so the ready output leaves from a flop
  assign slot_taken = commit || inject;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_free_r <= 1'b1;
    end else begin
      slot_free_r <= (fill_ptr_r - w_ptr_r + slot_ptr_t'(slot_taken) - slot_ptr_t'(slot_done))
          != slot_ptr_t'(SLOTS);
    end
  end

  // Slot fields are written while the slot fills, before it is committed
  always_ff @(posedge i_clk) begin
    if (rec_turn) begin
      slot_addr_r[fill_slot] <= rec_addr;
      slot_tag_r[fill_slot]  <= rec_tag;
      slot_sid_r[fill_slot]  <= rec_sid;
      slot_prot_r[fill_slot] <= rec_prot;
      slot_len_r[fill_slot]  <= '0;
    end else if (data_fire) begin
      if (fill_beat_r == '0) begin
        slot_addr_r[fill_slot] <= i_beat.addr;
        slot_tag_r[fill_slot]  <= i_beat.tag;
        slot_sid_r[fill_slot]  <= i_beat.sid[SID_W-1:0];
        slot_prot_r[fill_slot] <= i_beat.prot;
      end
      slot_len_r[fill_slot] <= fill_beat_r;
    end
  end

  // Record beat: DONE, descriptor index and the job's byte count
  always_comb begin
    rec_data = '0;
    rec_data[31:0] = RECORD_DONE;
    rec_data[RECORD_INDEX_LSB+:INDEX_W] = rec_index;
    rec_data[RECORD_BYTES_LSB+:RECORD_BYTES_W] = rec_bytes;
  end

  // Write buffer
  assign buf_wen   = data_fire || rec_turn;
  assign buf_waddr = {fill_slot, rec_turn ? beat_idx_t'(0) : fill_beat_r};
  assign buf_wdata = rec_turn ? {{BEAT_BYTES{1'b1}}, rec_data} : {i_beat.strb, i_beat.data};

  itb_ram_1r1w #(
      .DEPTH(BUF_DEPTH),
      .WIDTH(BUF_W)
  ) u_buffer (
      .i_clk  (i_clk),
      .i_wen  (buf_wen),
      .i_waddr(buf_waddr),
      .i_wdata(buf_wdata),
      .i_ren  (buf_ren),
      .i_raddr(buf_raddr),
      .o_rdata(buf_rdata)
  );

  // AW. Bursts of a job aborted after they were buffered are skipped here.
  assign aw_slot = aw_ptr_r[SLOT_W-1:0];
  assign aw_pending = aw_ptr_r != fill_ptr_r;
  assign aw_skip = aw_pending && !slot_record_r[aw_slot] && dropping[tag_index(
      slot_tag_r[aw_slot]
  )];
  assign aw_fire = aw_valid_r && i_wr_awready;
  assign aw_head_queue = slot_tag_r[aw_slot].queue;
  assign aw_load = aw_pending && !aw_skip && (!aw_valid_r || i_wr_awready) && track_ready
      && !track_full[aw_head_queue];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_ptr_r   <= '0;
      aw_valid_r <= 1'b0;
      aw_slot_r  <= '0;
    end else begin
      if (aw_load || aw_skip) aw_ptr_r <= aw_ptr_r + 1'b1;
      if (aw_load) begin
        aw_valid_r <= 1'b1;
        aw_slot_r  <= aw_slot;
      end else if (aw_fire) begin
        aw_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_load) begin
      aw_addr_r <= slot_addr_r[aw_slot];
      aw_queue_r <= slot_tag_r[aw_slot].queue;
      aw_len_r <= slot_len_r[aw_slot];
      aw_prot_r <= slot_prot_r[aw_slot];
      aw_user_r <= slot_sid_r[aw_slot];
      aw_qos_r <= aw_own_qos;
      aw_record_r <= slot_record_r[aw_slot];
    end
  end

  // The burst takes the higher of its own queue's value and the inherited one
  assign aw_own_qos = qos_larger(i_qos_value[aw_head_queue], inherit_r);

  assign o_wr_awvalid = i_rst_n && aw_valid_r;
  assign o_wr_awid = aw_queue_r;
  assign o_wr_awaddr = aw_addr_r;
  assign o_wr_awlen = 8'(aw_len_r);
  assign o_wr_awsize = AW_SIZE_32B;
  assign o_wr_awburst = AW_BURST_INCR;
  assign o_wr_awprot = aw_prot_r;
  assign o_wr_awcache = AW_CACHE_BUFFERABLE;
  assign o_wr_awuser = aw_user_r;
  assign o_wr_awqos = aw_qos_r;

  // Record charge to the byte bucket, at the record's AW handshake
  assign o_rec_charge_valid = i_rst_n && aw_fire && aw_record_r;
  assign o_rec_charge = '{queue: aw_queue_r, bytes: RECORD_CHARGE};

  // Strobed data beats count against their queue from acceptance until their
  // burst's AW is chosen, or until the beats are dropped. A record adds nothing.
  assign marked = data_fire && (i_beat.strb != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_marks_r <= '0;
    end else if (data_fire) begin
      if (burst_drop || i_beat.last) fill_marks_r <= '0;
      else fill_marks_r <= fill_marks_r + marks_t'(marked);
    end
  end

  always_ff @(posedge i_clk) begin
    if (slot_taken) begin
      slot_marks_r[fill_slot] <= inject ? '0 : fill_marks_r + marks_t'(marked);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiting_r <= '0;
    end else begin
      for (int q = 0; q < QUEUES; q++) begin
        logic fill_here;
        logic take_here;
        waiting_t fill_change;
        fill_here   = data_fire && (i_beat.tag.queue == itb_queue_t'(q));
        take_here   = (aw_load || aw_skip) && (aw_head_queue == itb_queue_t'(q));
        fill_change = '0;
        if (fill_here && burst_drop) fill_change = -waiting_t'(fill_marks_r);
        else if (fill_here && marked) fill_change = waiting_t'(1);
        waiting_r[q] <= waiting_r[q] + fill_change
            - (take_here ? waiting_t'(slot_marks_r[aw_slot]) : '0);
      end
    end
  end

  // Inherited value: the highest value among the queues with beats waiting
  always_comb begin
    for (int q = 0; q < QUEUES; q++) waits[q] = waiting_r[q] != '0;
  end

  assign inherit_nxt = qos_highest(waits, i_qos_value);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) inherit_r <= '0;
    else inherit_r <= inherit_nxt;
  end

  // Slot flags: record on commit, skipped at AW, AW sent, all cleared when freed
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_record_r <= '0;
      slot_skip_r   <= '0;
      slot_sent_r   <= '0;
    end else begin
      if (slot_done) begin
        slot_skip_r[w_slot] <= 1'b0;
        slot_sent_r[w_slot] <= 1'b0;
      end
      if (slot_taken) slot_record_r[fill_slot] <= inject;
      if (aw_skip) slot_skip_r[aw_slot] <= 1'b1;
      if (aw_fire) slot_sent_r[aw_slot_r] <= 1'b1;
    end
  end

  // W. Beats are read only after their AW was accepted, and only while the
  // output FIFO has room for them, counting the read in flight.
  assign w_slot = w_ptr_r[SLOT_W-1:0];
  assign w_free = (w_ptr_r != aw_ptr_r) && slot_skip_r[w_slot];
  assign w_read = (w_ptr_r != aw_ptr_r) && slot_sent_r[w_slot]
      && ((32'(wout_count) + 32'(rd_valid_r)) < WOUT_DEPTH);
  assign slot_done = w_free || (w_read && (w_beat_r == slot_len_r[w_slot]));
  assign buf_ren = w_read;
  assign buf_raddr = {w_slot, w_beat_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_ptr_r     <= '0;
      w_beat_r    <= '0;
      rd_valid_r  <= 1'b0;
      rd_last_r   <= 1'b0;
      rd_tag_r    <= '0;
      rd_record_r <= 1'b0;
    end else begin
      rd_valid_r <= w_read;
      if (w_read) begin
        rd_last_r   <= w_beat_r == slot_len_r[w_slot];
        rd_tag_r    <= slot_tag_r[w_slot];
        rd_record_r <= slot_record_r[w_slot];
      end
      if (w_free) begin
        w_ptr_r <= w_ptr_r + 1'b1;
      end else if (w_read) begin
        if (w_beat_r == slot_len_r[w_slot]) begin
          w_ptr_r  <= w_ptr_r + 1'b1;
          w_beat_r <= '0;
        end else begin
          w_beat_r <= w_beat_r + 1'b1;
        end
      end
    end
  end

  assign wout_in = '{
          data: buf_rdata[BEAT_W-1:0],
          strb: buf_rdata[BUF_W-1-:BEAT_BYTES],
          last: rd_last_r,
          tag: rd_tag_r,
          record: rd_record_r
      };

  // W queue. Its head is a register of its own, which a beat enters straight when
  // the queue behind it is empty, so the W channel leaves from flops at no extra latency.
  itb_head_fifo #(
      .T    (wout_t),
      .DEPTH(WOUT_DEPTH)
  ) u_wout (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rd_valid_r),
      .o_ready(wout_ready),
      .i_data (wout_in),
      .o_valid(wout_valid),
      .i_ready(i_wr_wready),
      .o_data (wout),
      .o_count(wout_count)
  );

  assign o_wr_wvalid = i_rst_n && wout_valid;
  assign o_wr_wdata  = wout.data;
  assign o_wr_wstrb  = wout.strb;
  assign o_wr_wlast  = wout.last;
  assign w_fire      = o_wr_wvalid && i_wr_wready;

  // Byte counts per W beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bytes_valid_r  <= 1'b0;
      bytes_tag_r    <= '0;
      bytes_record_r <= 1'b0;
      bytes_count_r  <= '0;
    end else begin
      bytes_valid_r <= w_fire;
      if (w_fire) begin
        bytes_tag_r    <= wout.tag;
        bytes_record_r <= wout.record;
        bytes_count_r  <= count_ones(wout.strb);
      end
    end
  end

  assign o_wr_bytes_valid = i_rst_n && bytes_valid_r;
  assign o_wr_bytes       = '{queue: bytes_tag_r.queue, bytes: bytes_count_r};

  // Tracker
  always_comb begin
    for (int q = 0; q < QUEUES; q++) wr_cap[q] = i_qcfg[q].wr_cap;
  end

  itb_wdma_track u_track (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push_valid (aw_load),
      .o_push_ready (track_ready),
      .i_push_tag   (slot_tag_r[aw_slot]),
      .i_push_addr  (slot_addr_r[aw_slot]),
      .i_push_record(slot_record_r[aw_slot]),
      .i_cap        (wr_cap),
      .o_full       (track_full),
      .i_bvalid     (i_wr_bvalid && o_wr_bready),
      .i_bid        (i_wr_bid),
      .i_bresp      (i_wr_bresp),
      .o_resp_valid (resp_valid),
      .o_resp_tag   (resp_tag),
      .o_resp_resp  (resp_resp),
      .o_resp_addr  (resp_addr),
      .o_resp_record(resp_record)
  );

  assign o_wr_bready = i_rst_n;

  // Bursts per tag, from commit until response or skip
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bursts_r <= '0;
    end else begin
      for (int t = 0; t < TAGS; t++) begin
        logic add;
        logic sub_resp;
        logic sub_skip;
        add = commit && (tag_index(i_beat.tag) == TAG_W'(t));
        sub_resp = resp_valid && !resp_record && (tag_index(resp_tag) == TAG_W'(t));
        sub_skip = aw_skip && (tag_index(slot_tag_r[aw_slot]) == TAG_W'(t));
        bursts_r[t] <= bursts_r[t] + bursts_t'(add) - bursts_t'(sub_resp) - bursts_t'(sub_skip);
      end
    end
  end

  always_comb begin
    for (int t = 0; t < TAGS; t++) idle[t] = bursts_r[t] == '0;
  end

  // Tile fences. The walker sends nothing more of a job while its fence is open,
  // so the tag's burst count can only fall until the answer.
  logic     [TAGS-1:0] fence_r;
  logic     [TAGS-1:0] fence_ready;
  itb_tag_t            fence_pick;
  logic                fence_valid_r;
  itb_tag_t            fence_tag_r;

  assign fence_ready = fence_r & idle;

  always_comb begin
    fence_pick = '0;
    for (int t = TAGS - 1; t >= 0; t--) begin
      if (fence_ready[t]) fence_pick = itb_tag_t'(t);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fence_r       <= '0;
      fence_valid_r <= 1'b0;
      fence_tag_r   <= '0;
    end else begin
      fence_valid_r <= |fence_ready;
      if (|fence_ready) begin
        fence_tag_r <= fence_pick;
        fence_r[tag_index(fence_pick)] <= 1'b0;
      end
      if (fence_fire) fence_r[tag_index(i_beat.tag)] <= 1'b1;
    end
  end

  assign o_fence_valid = i_rst_n && fence_valid_r;
  assign o_fence_tag   = fence_tag_r;

  // Completion
  itb_wdma_eoj #(
      .SID_W(SID_W)
  ) u_eoj (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_park_valid   (eoj_fire),
      .i_park_tag     (i_beat.tag),
      .i_park_addr    (i_beat.addr),
      .i_park_index   (i_beat.index),
      .i_park_sid     (i_beat.sid[SID_W-1:0]),
      .i_park_prot    (i_beat.prot),
      .i_idle         (idle),
      .i_aborted      (stopped),
      .i_bytes_valid  (bytes_valid_r && !bytes_record_r),
      .i_bytes_tag    (bytes_tag_r),
      .i_bytes        (bytes_count_r),
      .i_retired_valid(resp_valid && resp_record),
      .i_retired_tag  (resp_tag),
      .o_sel_valid    (rec_pending),
      .o_rec_valid    (rec_valid),
      .i_rec_ready    (rec_ready),
      .o_rec_tag      (rec_tag),
      .o_rec_addr     (rec_addr),
      .o_rec_index    (rec_index),
      .o_rec_bytes    (rec_bytes),
      .o_rec_sid      (rec_sid),
      .o_rec_prot     (rec_prot),
      .o_drop_valid   (drop_valid),
      .i_drop_ready   (drop_ready),
      .o_drop_tag     (drop_tag)
  );

  // Retirement and write errors. A record response wins the retire port and an
  // aborted job's retirement waits a cycle.
  assign drop_ready = !(resp_valid && resp_record);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retire_valid_r <= 1'b0;
      retire_r       <= '0;
      err_valid_r    <= 1'b0;
      err_r          <= '0;
    end else begin
      retire_valid_r <= (resp_valid && resp_record) || drop_valid;
      if (resp_valid && resp_record) begin
        retire_r <= '{tag: resp_tag, ok: resp_resp == RESP_OKAY};
      end else if (drop_valid) begin
        retire_r <= '{tag: drop_tag, ok: 1'b0};
      end
      err_valid_r <= resp_valid && resp_resp[1];
      if (resp_valid) err_r <= '{tag: resp_tag, resp: resp_resp, addr: resp_addr};
    end
  end

  assign o_retire_valid = i_rst_n && retire_valid_r;
  assign o_retire       = retire_r;

  // Notice in the cycle the record is committed or dropped
  assign o_record_valid = i_rst_n && rec_hold_r;
  assign o_record_tag   = rec_tag;
  assign o_wr_err_valid = i_rst_n && err_valid_r;
  assign o_wr_err       = err_r;

`ifndef SYNTHESIS
  logic [7:0] aw_ahead_r;
  int unsigned waiting_sum;
  int unsigned held_marks;

  // Beats of the slots not yet chosen, and of the burst being filled
  always_comb begin
    waiting_sum = 0;
    for (int q = 0; q < QUEUES; q++) waiting_sum += 32'(waiting_r[q]);
    held_marks = 32'(fill_marks_r);
    for (int k = 0; k < SLOTS; k++) begin
      if (slot_ptr_t'(k) < slot_ptr_t'(fill_ptr_r - aw_ptr_r)) begin
        held_marks += 32'(slot_marks_r[SLOT_W'(aw_ptr_r+slot_ptr_t'(k))]);
      end
    end
  end

  // AW handshakes not yet matched by a last W beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) aw_ahead_r <= '0;
    else aw_ahead_r <= aw_ahead_r + 8'(aw_fire) - 8'(w_fire && o_wr_wlast);
  end

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_awvalid && !i_wr_awready |=> o_wr_awvalid && $stable(
      {o_wr_awid, o_wr_awaddr, o_wr_awlen, o_wr_awprot, o_wr_awuser}
  ));
  a_awqos_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_awvalid && !i_wr_awready |=> $stable(
      o_wr_awqos
  ));
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_wvalid && !i_wr_wready |=> o_wr_wvalid && $stable(
      {o_wr_wdata, o_wr_wstrb, o_wr_wlast}
  ));
  a_w_after_aw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_wvalid |-> aw_ahead_r != '0);
  a_wout_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_valid_r |-> wout_ready);
  a_bursts_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      resp_valid && !resp_record |-> bursts_r[tag_index(
      resp_tag
  )] != '0);
  a_skip_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_skip |-> bursts_r[tag_index(
      slot_tag_r[aw_slot]
  )] != '0);
  a_retire_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_retire_valid |-> bursts_r[tag_index(
      o_retire.tag
  )] == '0);
  a_slot_free_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_free_r == ((fill_ptr_r - w_ptr_r) != slot_ptr_t'(SLOTS)));
  a_record_turn_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rec_turn |-> !beat_fire);
  a_record_held_in_turn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rec_hold_r |-> rec_turn);
  a_eoj_between_bursts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) eoj_fire |-> fill_beat_r == '0);
  a_beat_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_fire |-> i_beat.addr[$clog2(
      BEAT_BYTES
  )-1:0] == '0);
  a_burst_in_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      data_fire && (fill_beat_r != '0) |-> i_beat.addr == slot_addr_r[fill_slot]
      + ADDR_W'(32'(fill_beat_r) * BEAT_BYTES));
  a_burst_short :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      data_fire && (fill_beat_r == beat_idx_t'(BURST_BEATS - 1)) |-> i_beat.last);
  a_reset_quiet :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_wr_awvalid && !o_wr_wvalid && !o_beat_ready
      && !o_wr_bready);
  // Fence markers: alone between bursts, one open per tag, nothing of the tag behind them
  a_fence_marker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fence_fire |-> !i_beat.eoj && i_beat.strb == '0 && fill_beat_r == '0);
  a_fence_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fence_fire |-> !fence_r[tag_index(
      i_beat.tag
  )]);
  a_fence_closes_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_fire && !fence_fire |-> !fence_r[tag_index(
      i_beat.tag
  )]);
  // Waiting beat counts: never below zero, and equal to the beats held for AW
  a_waiting_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      aw_load || aw_skip |-> 32'(waiting_r[aw_head_queue]) >= 32'(slot_marks_r[aw_slot]));
  a_waiting_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      data_fire && burst_drop |-> 32'(waiting_r[i_beat.tag.queue]) >= 32'(fill_marks_r));
  a_waiting_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) waiting_sum == held_marks);
  a_record_marks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      aw_pending && slot_record_r[aw_slot] |-> slot_marks_r[aw_slot] == '0);
  a_fence_answer_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fence_valid_r |-> bursts_r[tag_index(
      fence_tag_r
  )] == '0);

`endif

endmodule
