// Random-stimulus run of the formal wrappers, so their concurrent copies run in Verilator
`timescale 1ns / 1ps
module tb_formal_sva
  import itb_pkg::*;
;

  localparam int unsigned CYCLES = 100000;
  localparam int unsigned QCFG_BITS = $bits(itb_qcfg_t) * QUEUES;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;

  always #1 clk = !clk;

  // Wide random values
  function automatic logic [QCFG_BITS-1:0] random_qcfg();
    logic [QCFG_BITS-1:0] bits;
    for (int i = 0; i < QCFG_BITS; i += 32) bits[i+:32] = $urandom;
    return bits;
  endfunction

  function automatic logic [BEAT_W-1:0] random_beat();
    logic [BEAT_W-1:0] bits;
    for (int i = 0; i < BEAT_W; i += 32) bits[i+:32] = $urandom;
    return bits;
  endfunction

  // Buffers
  logic [6:0] fifo_valid;
  logic [6:0] fifo_ready;
  logic [6:0] fifo_mark;

  itb_fifo_props #(
      .DEPTH(2)
  ) u_fifo2 (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(fifo_valid[0]),
      .i_ready(fifo_ready[0]),
      .i_mark (fifo_mark[0])
  );

  itb_fifo_props #(
      .DEPTH(3)
  ) u_fifo3 (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(fifo_valid[1]),
      .i_ready(fifo_ready[1]),
      .i_mark (fifo_mark[1])
  );

  itb_fifo_props #(
      .DEPTH(4)
  ) u_fifo4 (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(fifo_valid[2]),
      .i_ready(fifo_ready[2]),
      .i_mark (fifo_mark[2])
  );

  itb_fifo_props #(
      .DEPTH(2),
      .HEAD (1'b1)
  ) u_head_fifo2 (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(fifo_valid[4]),
      .i_ready(fifo_ready[4]),
      .i_mark (fifo_mark[4])
  );

  itb_fifo_props #(
      .DEPTH(4),
      .HEAD (1'b1)
  ) u_head_fifo4 (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(fifo_valid[5]),
      .i_ready(fifo_ready[5]),
      .i_mark (fifo_mark[5])
  );

  itb_fifo_props #(
      .DEPTH(8),
      .HEAD (1'b1)
  ) u_head_fifo8 (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(fifo_valid[6]),
      .i_ready(fifo_ready[6]),
      .i_mark (fifo_mark[6])
  );

  itb_skid_props u_skid (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(fifo_valid[3]),
      .i_ready(fifo_ready[3]),
      .i_mark (fifo_mark[3])
  );

  // Read tracker
  logic            rt_issue_valid;
  logic            rt_issue_id;
  itb_tag_t        rt_issue_tag;
  itb_addr_t       rt_issue_addr;
  logic            rt_beat_valid;
  logic            rt_beat_id;
  logic      [1:0] rt_beat_resp;
  logic            rt_watch;

  itb_rdma_track_props #(
      .ENTRIES(4),
      .IDS    (2)
  ) u_rdma_track (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_issue_valid(rt_issue_valid),
      .i_issue_id   (rt_issue_id),
      .i_issue_tag  (rt_issue_tag),
      .i_issue_addr (rt_issue_addr),
      .i_beat_valid (rt_beat_valid),
      .i_beat_id    (rt_beat_id),
      .i_beat_resp  (rt_beat_resp),
      .i_watch      (rt_watch)
  );

  // Read DMA with a small in-order memory
  logic [QCFG_BITS-1:0] rd_qcfg;
  logic                 rd_dreq_valid;
  itb_dreq_t            rd_dreq;
  logic                 rd_rdseg_valid;
  itb_rdseg_t           rd_rdseg;
  logic [4:0]           rd_rbeat_ready;
  logic                 rd_arready;
  logic                 rd_rvalid;
  logic [AXI_ID_W-1:0]  rd_rid;
  logic [BEAT_W-1:0]    rd_rdata;
  logic [1:0]           rd_rresp;
  logic                 rd_rlast;
  logic                 rd_watch;
  itb_qos_t [QUEUES-1:0] rd_qos_value;
  logic [QUEUES-1:0]    rd_id0_wait;

  itb_rdma_props u_rdma (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_qcfg       (rd_qcfg),
      .i_qos_value  (rd_qos_value),
      .i_id0_wait   (rd_id0_wait),
      .i_dreq_valid (rd_dreq_valid),
      .i_dreq       (rd_dreq),
      .i_rdseg_valid(rd_rdseg_valid),
      .i_rdseg      (rd_rdseg),
      .i_rbeat_ready(rd_rbeat_ready),
      .i_rd_arready (rd_arready),
      .i_rd_rvalid  (rd_rvalid),
      .i_rd_rid     (rd_rid),
      .i_rd_rdata   (rd_rdata),
      .i_rd_rresp   (rd_rresp),
      .i_rd_rlast   (rd_rlast),
      .i_watch      (rd_watch)
  );

  // Accepted ARs are answered in issue order, one beat a cycle
  typedef struct {
    logic [AXI_ID_W-1:0] id;
    int                  beats;
  } ar_entry_t;

  ar_entry_t ar_queue   [$];
  int        beat_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_queue.delete();
      beat_count <= 0;
    end else begin
      if (u_rdma.arvalid && rd_arready) begin
        ar_queue.push_back('{id: u_rdma.u_rdma.o_rd_arid,
                           beats: int'(u_rdma.u_rdma.o_rd_arlen) + 1});
      end
      if (rd_rvalid) begin
        if (rd_rlast) begin
          void'(ar_queue.pop_front());
          beat_count <= 0;
        end else begin
          beat_count <= beat_count + 1;
        end
      end
    end
  end

  always_comb begin
    rd_rvalid = 1'b0;
    rd_rid    = '0;
    rd_rlast  = 1'b0;
    if (rst_n && (ar_queue.size() != 0) && respond) begin
      rd_rvalid = 1'b1;
      rd_rid    = ar_queue[0].id;
      rd_rlast  = (beat_count + 1) == ar_queue[0].beats;
    end
  end

  logic           respond;

  // Write tracker
  logic       wt_push_valid;
  itb_tag_t   wt_push_tag;
  logic [1:0] wt_push_addr;
  logic       wt_push_record;
  logic       wt_bvalid;
  logic [3:0] wt_bid;
  logic [1:0] wt_bresp;
  logic       wt_watch;
  logic [QUEUES-1:0][WRCAP_W-1:0] wt_cap;

  itb_wdma_track_props u_wdma_track (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_push_valid (wt_push_valid),
      .i_push_tag   (wt_push_tag),
      .i_push_addr  (wt_push_addr),
      .i_push_record(wt_push_record),
      .i_cap        (wt_cap),
      .i_bvalid     (wt_bvalid),
      .i_bid        (wt_bid),
      .i_bresp      (wt_bresp),
      .i_watch      (wt_watch)
  );

  // Write DMA
  logic              wd_beat_valid;
  logic              wd_beat_eoj;
  logic              wd_beat_fence;
  logic              wd_beat_last;
  itb_tag_t          wd_beat_tag;
  logic [ADDR_W-8:0] wd_beat_line;
  logic [TAGS-1:0]   wd_aborted;
  logic              wd_awready;
  logic              wd_wready;
  logic              wd_bvalid;
  logic [3:0]        wd_bid;
  logic [1:0]        wd_bresp;
  logic [QUEUES-1:0][WRCAP_W-1:0] wd_wr_cap;
  itb_qos_t [QUEUES-1:0] wd_qos_value;

  itb_wdma_props u_wdma (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_beat_valid(wd_beat_valid),
      .i_beat_eoj  (wd_beat_eoj),
      .i_beat_fence(wd_beat_fence),
      .i_beat_last (wd_beat_last),
      .i_beat_tag  (wd_beat_tag),
      .i_beat_line (wd_beat_line),
      .i_aborted   (wd_aborted),
      .i_wr_cap    (wd_wr_cap),
      .i_qos_value (wd_qos_value),
      .i_wr_awready(wd_awready),
      .i_wr_wready (wd_wready),
      .i_wr_bvalid (wd_bvalid),
      .i_wr_bid    (wd_bid),
      .i_wr_bresp  (wd_bresp)
  );

  // Rotation buffer, full tile sizes
  logic            ro_cmd_valid;
  itb_mode_e       ro_cmd_mode;
  logic            ro_cmd_pass;
  logic      [4:0] ro_cmd_w;
  logic      [4:0] ro_cmd_h;
  logic            ro_px_valid;
  logic            ro_px_eot;
  logic            ro_px_ready;

  itb_rot_props #(
      .SIDE_W(5)
  ) u_rot (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_cmd_valid(ro_cmd_valid),
      .i_cmd_mode (ro_cmd_mode),
      .i_cmd_pass (ro_cmd_pass),
      .i_cmd_w    (ro_cmd_w),
      .i_cmd_h    (ro_cmd_h),
      .i_px_valid (ro_px_valid),
      .i_px_eot   (ro_px_eot),
      .i_px_ready (ro_px_ready)
  );

  // Scheduler, free inputs and the single-queue progress setup
  logic        [QCFG_BITS-1:0] sc_qcfg;
  logic        [QCFG_BITS-1:0] sp_qcfg;
  logic        [   QUEUES-1:0] sc_backlog;
  logic        [   QUEUES-1:0] sc_eligible;
  logic        [   QUEUES-1:0] sc_fence_wait;
  itb_qstat_t  [   QUEUES-1:0] sc_qstat;
  logic        [   QUEUES-1:0] sc_unwalked;
  logic                        sc_grant_ready;
  logic                        sc_charge_valid;
  itb_charge_t                 sc_charge;
  itb_queue_t                  sp_target;

  itb_sched_props #(
      .PROGRESS(1'b0)
  ) u_sched_legal (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_qcfg        (sc_qcfg),
      .i_backlog     (sc_backlog),
      .i_eligible    (sc_eligible),
      .i_fence_wait  (sc_fence_wait),
      .i_qstat       (sc_qstat),
      .i_unwalked    (sc_unwalked),
      .i_grant_ready (sc_grant_ready),
      .i_charge_valid(sc_charge_valid),
      .i_charge      (sc_charge),
      .i_target      (sp_target)
  );

  itb_sched_props #(
      .PROGRESS    (1'b1),
      .CHARGE_DELAY(4),
      .GRANT_BOUND (12),
      .HOLD_CYCLES (2)
  ) u_sched_progress (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_qcfg        (sp_qcfg),
      .i_backlog     (sc_backlog),
      .i_eligible    (sc_eligible),
      .i_fence_wait  (sc_fence_wait),
      .i_qstat       (sc_qstat),
      .i_unwalked    (sc_unwalked),
      .i_grant_ready (sc_grant_ready),
      .i_charge_valid(sc_charge_valid),
      .i_charge      (sc_charge),
      .i_target      (sp_target)
  );

  // Byte buckets, with charges on four queues so that several land on one
  itb_qcfg_t       [QUEUES-1:0] qo_qcfg;
  logic                         qo_charge_valid;
  itb_charge_t                  qo_charge;
  logic                         qo_desc_valid;
  itb_bus_charge_t              qo_desc;
  logic                         qo_rec_valid;
  itb_bus_charge_t              qo_rec;
  itb_queue_t                   qo_watch;

  itb_qos_props u_qos (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_qcfg             (qo_qcfg),
      .i_charge_valid     (qo_charge_valid),
      .i_charge           (qo_charge),
      .i_desc_charge_valid(qo_desc_valid),
      .i_desc_charge      (qo_desc),
      .i_rec_charge_valid (qo_rec_valid),
      .i_rec_charge       (qo_rec),
      .i_watch            (qo_watch)
  );

  // Activity, so a quiet wrapper cannot pass unnoticed
  int unsigned fifo_reads;
  int unsigned skid_reads;
  int unsigned rdma_releases;
  int unsigned rdma_bursts;
  int unsigned wdma_b;
  int unsigned wdma_retires;
  int unsigned grants;
  int unsigned progress_grants;
  int unsigned rot_writes;
  int unsigned watched_ars;
  int unsigned records;
  int unsigned dropped_notices;
  int unsigned qos_negative;
  int unsigned qos_floor;
  int unsigned qos_off_topups;
  int unsigned qos_shared;

  always @(posedge clk) begin
    if (rst_n) begin
      fifo_reads <= fifo_reads + 32'(u_fifo4.pop);
      skid_reads <= skid_reads + 32'(u_skid.pop);
      rdma_releases <= rdma_releases + 32'(u_rdma_track.release_valid);
      rdma_bursts <= rdma_bursts + 32'(u_rdma.issue_valid);
      wdma_b <= wdma_b + 32'(u_wdma_track.bvalid);
      wdma_retires <= wdma_retires + 32'(u_wdma.retire_valid);
      grants <= grants + 32'(u_sched_legal.accept);
      progress_grants <= progress_grants + 32'(u_sched_progress.accept);
      rot_writes <= rot_writes + 32'(|u_rot.wen);
      watched_ars <= watched_ars + 32'(u_rdma.watch_ar);
      records <= records + 32'(u_wdma.record_valid);
      qos_negative <= qos_negative + 32'(u_qos.bucket < 0);
      qos_floor <= qos_floor + 32'(u_qos.bucket == u_qos.FLOOR);
      qos_off_topups <= qos_off_topups + 32'(u_qos.add_step && (u_qos.mode != QOS_OFF) &&
          ((u_qos.mode_1_r == QOS_OFF) || (u_qos.mode_2_r == QOS_OFF)));
      qos_shared      <= qos_shared + 32'(qo_charge_valid && qo_desc_valid && qo_rec_valid &&
                                          (qo_charge.queue == qo_desc.queue) &&
                                          (qo_desc.queue == qo_rec.queue));
      dropped_notices <= dropped_notices + 32'(u_wdma.record_valid && u_wdma.aborted_r[tag_index(
          u_wdma.record_tag
      )]);
    end
  end

  function automatic bit active();
    return (fifo_reads != 0) && (skid_reads != 0) && (rdma_releases != 0) && (rdma_bursts != 0)
        && (wdma_b != 0) && (wdma_retires != 0) && (grants != 0) && (progress_grants != 0)
        && (rot_writes != 0) && (watched_ars != 0) && (records != 0)
        && (dropped_notices != 0) && (qos_negative != 0) && (qos_floor != 0)
        && (qos_off_topups != 0) && (qos_shared != 0);
  endfunction

  // Bucket contract of one queue: a depth of at most BW_DEPTH_MAX, often full or
  // small, and MODE 0 to 2 with OFF rare
  function automatic itb_qcfg_t qos_fields(itb_qcfg_t base);
    itb_qcfg_t result;
    result = base;
    case ($urandom % 4)
      0: result.bw_depth = BW_DEPTH_W'(BW_DEPTH_MAX);
      1: result.bw_depth = BW_DEPTH_W'($urandom % 16384);
      default: result.bw_depth = BW_DEPTH_W'($urandom % (BW_DEPTH_MAX + 1));
    endcase
    result.bw_rate  = ($urandom % 2) ? BW_RATE_W'($urandom) : BW_RATE_W'($urandom % 4096);
    result.qos_mode = itb_qos_mode_e'((($urandom % 8) == 0) ? 0 : 1 + ($urandom % 2));
    return result;
  endfunction

  // The watched queue also drops to OFF for a cycle in the two cycles before its
  // top-up now and then, where the top-up must add nothing
  itb_qos_mode_e qo_mode;

  // Drain phase: the watched queue takes a tile charge every cycle at rate 0 with
  // the mode on, so its bucket reaches the floor and stays there a while
  logic          qo_drain;

  task automatic drive_qos();
    qo_charge_valid = ($urandom % 4) == 0;
    qo_charge.queue = itb_queue_t'($urandom % 4);
    qo_charge.bytes = (($urandom % 64) == 0) ? 17'($urandom) : 17'($urandom % 4096);
    qo_desc_valid   = ($urandom % 4) == 0;
    qo_desc.queue   = itb_queue_t'($urandom % 4);
    qo_desc.bytes   = 8'((1 + ($urandom % 4)) * 32);
    qo_rec_valid    = ($urandom % 8) == 0;
    qo_rec.queue    = itb_queue_t'($urandom % 4);
    qo_rec.bytes    = 8'd32;
    if (($urandom % 64) == 0) begin
      int unsigned q;
      q = $urandom % 4;
      qo_qcfg[q] = qos_fields(
          itb_qcfg_t'({
            $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
          })
      );
      if (itb_queue_t'(q) == qo_watch) qo_mode = qo_qcfg[q].qos_mode;
    end
    qo_qcfg[qo_watch].qos_mode = qo_mode;
    if ((u_qos.tick_r[7:4] == qo_watch) && (u_qos.tick_r[3:1] == 3'd0) && (($urandom % 4) == 0)) begin
      qo_qcfg[qo_watch].qos_mode = QOS_OFF;
    end
    if (qo_drain) begin
      qo_charge_valid = 1'b1;
      qo_charge.queue = qo_watch;
      qo_charge.bytes = 17'($urandom % 4096);
      qo_qcfg[qo_watch].bw_rate = '0;
      qo_qcfg[qo_watch].qos_mode = (qo_mode == QOS_OFF) ? QOS_MARK : qo_mode;
    end
  endtask

  // Stimulus. Configuration of the progress run changes only in reset.
  task automatic drive();
    itb_qcfg_t [QUEUES-1:0] qcfg;
    fifo_valid      = 7'($urandom);
    fifo_ready      = 7'($urandom);
    fifo_mark       = 7'($urandom);
    rt_issue_valid  = 1'($urandom);
    rt_issue_id     = 1'($urandom);
    rt_issue_tag    = itb_tag_t'($urandom);
    rt_issue_addr   = {8'($urandom), 32'($urandom)};
    rt_beat_valid   = 1'($urandom);
    rt_beat_id      = 1'($urandom);
    rt_beat_resp    = 2'($urandom);
    rt_watch        = ($urandom % 8) == 0;
    rd_dreq_valid   = ($urandom % 4) == 0;
    rd_dreq         = itb_dreq_t'({$urandom, $urandom, $urandom});
    rd_rdseg_valid  = ($urandom % 4) == 0;
    rd_rdseg        = itb_rdseg_t'({$urandom, $urandom, $urandom, $urandom});
    rd_rdseg.bytes  = 13'($urandom % 600);
    rd_rbeat_ready  = 5'($urandom);
    rd_watch        = ($urandom % 8) == 0;
    rd_qos_value    = {$urandom, $urandom};
    rd_id0_wait     = 16'($urandom);
    rd_arready      = 1'($urandom);
    respond         = ($urandom % 3) != 0;
    rd_rdata        = random_beat();
    rd_rresp        = (($urandom % 16) == 0) ? RESP_SLVERR : RESP_OKAY;
    wt_push_valid   = 1'($urandom);
    wt_push_tag     = itb_tag_t'($urandom);
    wt_push_addr    = 2'($urandom);
    wt_push_record  = 1'($urandom);
    wt_bvalid       = 1'($urandom);
    wt_bid          = 4'($urandom);
    wt_bresp        = 2'($urandom);
    wt_watch        = ($urandom % 8) == 0;
    if (($urandom % 64) == 0) wt_cap = {QUEUES{WRCAP_W'($urandom % 8)}};
    wd_beat_valid   = 1'($urandom);
    wd_beat_eoj     = ($urandom % 8) == 0;
    wd_beat_fence   = ($urandom % 6) == 0;
    wd_beat_last    = 1'($urandom);
    wd_beat_tag     = itb_tag_t'($urandom % 4);
    wd_beat_line    = (ADDR_W - 7)'($urandom);
    wd_aborted      = (($urandom % 64) == 0) ? TAGS'($urandom) : '0;
    wd_awready      = 1'($urandom);
    wd_wready       = 1'($urandom);
    wd_bvalid       = 1'($urandom);
    wd_bid          = 4'($urandom % 2);
    wd_bresp        = (($urandom % 16) == 0) ? RESP_SLVERR : RESP_OKAY;
    for (int q = 0; q < QUEUES; q++) begin
      if (($urandom % 256) == 0) begin
        wd_wr_cap[q] = (($urandom % 4) == 0) ? WRCAP_W'(WRCAP_DEFAULT) : WRCAP_W'($urandom % 5);
      end
      wd_qos_value[q] = itb_qos_t'($urandom);
    end
    ro_cmd_valid    = 1'($urandom);
    ro_cmd_mode     = itb_mode_e'($urandom % 8);
    ro_cmd_pass     = ($urandom % 4) == 0;
    ro_cmd_w        = (($urandom % 4) == 0) ? 5'd31 : 5'($urandom % 8);
    ro_cmd_h        = (($urandom % 4) == 0) ? 5'd31 : 5'($urandom % 8);
    ro_px_valid     = ($urandom % 4) != 0;
    ro_px_eot       = ($urandom % 16) == 0;
    ro_px_ready     = ($urandom % 4) != 0;
    sc_backlog      = 16'($urandom);
    sc_eligible     = 16'($urandom);
    sc_fence_wait   = 16'($urandom) & 16'($urandom);
    sc_grant_ready  = 1'($urandom);
    sc_charge_valid = 1'($urandom);
    sc_charge       = itb_charge_t'($urandom);
    qcfg            = random_qcfg();
    for (int q = 0; q < QUEUES; q++) if (qcfg[q].weight == '0) qcfg[q].weight = 5'd1;
    sc_qcfg = qcfg;
    for (int q = 0; q < QUEUES; q++) begin
      sc_qstat[q].head  = $urandom_range(1, 0) ? qcfg[q].tail : itb_index_t'($urandom);
      sc_qstat[q].state = (($urandom % 8) == 0) ? JS_HALT : JS_RUN;
      sc_unwalked[q]    = (sc_qstat[q].head != qcfg[q].tail) && ($urandom_range(3, 0) != 0);
    end
  endtask

  task automatic configure();
    itb_qcfg_t [QUEUES-1:0] qcfg;
    qcfg = random_qcfg();
    for (int q = 0; q < QUEUES; q++) if (qcfg[q].weight == '0) qcfg[q].weight = 5'd1;
    sp_qcfg   = qcfg;
    rd_qcfg   = random_qcfg();
    sp_target = itb_queue_t'($urandom);
    qo_watch  = itb_queue_t'($urandom % 4);
    qo_qcfg   = random_qcfg();
    for (int q = 0; q < QUEUES; q++) qo_qcfg[q] = qos_fields(qo_qcfg[q]);
    qo_mode = qo_qcfg[qo_watch].qos_mode;
  endtask

  initial begin
    fifo_reads      = 0;
    skid_reads      = 0;
    rdma_releases   = 0;
    rdma_bursts     = 0;
    wdma_b          = 0;
    wdma_retires    = 0;
    grants          = 0;
    progress_grants = 0;
    rot_writes      = 0;
    watched_ars     = 0;
    records         = 0;
    dropped_notices = 0;
    qos_negative    = 0;
    qos_floor       = 0;
    qos_off_topups  = 0;
    qos_shared      = 0;
    wd_wr_cap       = {QUEUES{WRCAP_W'(WRCAP_DEFAULT)}};
    wt_cap          = {QUEUES{WRCAP_W'(WRCAP_DEFAULT)}};
    qo_drain        = 1'b0;
    rst_n           = 1'b0;
    configure();
    drive();
    drive_qos();
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if ((cycle % 10000) < 4) begin
        rst_n = 1'b0;
        configure();
      end else begin
        rst_n = 1'b1;
      end
      qo_drain = ((cycle / 10000) % 2 == 1) && ((cycle % 10000) >= 2000) && ((cycle % 10000) < 6000);
      drive();
      drive_qos();
    end
    $display("reads %0d/%0d, read issues %0d, watched ARs %0d, tracker releases %0d, B %0d",
             fifo_reads, skid_reads, rdma_bursts, watched_ars, rdma_releases, wdma_b);
    $display("records %0d (%0d met the abort), retires %0d, grants %0d/%0d, rot writes %0d",
             records, dropped_notices, wdma_retires, grants, progress_grants, rot_writes);
    $display(
        "bucket negative %0d cycles, at the floor %0d, top-ups after OFF %0d, three charges on one queue %0d",
        qos_negative, qos_floor, qos_off_topups, qos_shared);
    if (!active()) $fatal(1, "a wrapper saw no traffic");
    $display("tb_formal_sva: %0d cycles done", CYCLES);
    $finish;
  end

endmodule
