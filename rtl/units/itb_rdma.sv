// Read DMA. Descriptor requests (stream 0) and the walker's row segments for the five
// pipe streams are cut into bursts of at most one 128-byte line and issued on one AR
// per clock, stream 0 first and the rest round robin. A burst leaves only with its
// ring space reserved, a tracker entry and room under its queue's outstanding cap, so
// RREADY stays high. Read data lands in the stream rings or goes straight to itb_desc.
// Every burst's ARQOS is the higher of its queue's value and the value inherited from
// the queues still waiting on its ID, taken as the burst enters the AR output register.
module itb_rdma
  import itb_pkg::*;
#(
    parameter  int unsigned SID_W   = 16,
    localparam int unsigned BUFFERS = 5
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input itb_qcfg_t [QUEUES-1:0] i_qcfg,

    // QoS values and the queues waiting on ID 0 in itb_desc
    input itb_qos_t [QUEUES-1:0] i_qos_value,
    input logic     [QUEUES-1:0] i_id0_wait,

    // Descriptor and table reads
    input  logic       i_dreq_valid,
    output logic       o_dreq_ready,
    input  itb_dreq_t  i_dreq,
    output logic       o_dbeat_valid,
    output itb_dbeat_t o_dbeat,

    // Row segments and pipe beats
    input  logic                     i_rdseg_valid,
    output logic                     o_rdseg_ready,
    input  itb_rdseg_t               i_rdseg,
    output logic       [BUFFERS-1:0] o_rbeat_valid,
    input  logic       [BUFFERS-1:0] i_rbeat_ready,
    output itb_rbeat_t [BUFFERS-1:0] o_rbeat,

    // Surface read errors and byte counts
    output logic        o_rd_err_valid,
    output itb_buserr_t o_rd_err,
    output logic        o_rd_bytes_valid,
    output itb_bytes_t  o_rd_bytes,

    // Bytes of every ID 0 burst at its address handshake
    output logic            o_desc_charge_valid,
    output itb_bus_charge_t o_desc_charge,

    // AXI4 read manager
    output logic                o_rd_arvalid,
    input  logic                i_rd_arready,
    output logic [AXI_ID_W-1:0] o_rd_arid,
    output logic [  ADDR_W-1:0] o_rd_araddr,
    output logic [         7:0] o_rd_arlen,
    output logic [         2:0] o_rd_arsize,
    output logic [         1:0] o_rd_arburst,
    output logic [  PROT_W-1:0] o_rd_arprot,
    output logic [         3:0] o_rd_arcache,
    output logic [   SID_W-1:0] o_rd_aruser,
    output logic [   QOS_W-1:0] o_rd_arqos,
    input  logic                i_rd_rvalid,
    output logic                o_rd_rready,
    input  logic [AXI_ID_W-1:0] i_rd_rid,
    input  logic [  BEAT_W-1:0] i_rd_rdata,
    input  logic [         1:0] i_rd_rresp,
    input  logic                i_rd_rlast
);

  localparam int unsigned IDS = BUFFERS + 1;
  localparam int unsigned ID_W = $clog2(IDS);
  localparam int unsigned PLANE0_BEATS = 16384 / BEAT_BYTES;
  localparam int unsigned PLANE1_BEATS = 8192 / BEAT_BYTES;
  localparam int unsigned MASK_BEATS = 4096 / BEAT_BYTES;
  localparam int unsigned PLANE_SEG_DEPTH = 8;
  localparam int unsigned MASK_SEG_DEPTH = 4;
  localparam int unsigned POS_W = $clog2(PLANE0_BEATS);
  localparam int unsigned COUNT_W = $clog2(RD_ENTRIES + 1);
  localparam logic [2:0] ARSIZE_BEAT = 3'($clog2(BEAT_BYTES));
  localparam logic [1:0] ARBURST_INCR = 2'b01;
  localparam logic [3:0] ARCACHE_MODIFIABLE = 4'b0011;
  localparam int unsigned BEAT_LSB = $clog2(BEAT_BYTES);
  // Segments of one queue and stream between intake and the AR output register:
  // two in the skid, the segment queue, the splitter, the offer and the AR skid
  localparam int unsigned WAIT_W = $clog2(2 + PLANE_SEG_DEPTH + 3 + 1);

  typedef struct packed {
    logic [ID_W-1:0] id;
    itb_queue_t      owner;
    logic            last;
    itb_addr_t       addr;
    logic [1:0]      len;
    itb_sid_t        sid;
    itb_prot_t       prot;
  } ar_t;

  // Segment intake
  // The segment skid's ready depends on its fill alone, which keeps the stream
  // decode off the ready port. A segment for a stream whose queue is full waits
  // at the head and holds back the segments behind it.
  logic                     seg_valid;
  itb_rdseg_t               seg;
  logic                     seg_legal;
  logic                     seg_take;
  logic       [BUFFERS-1:0] seg_ready_buf;

  itb_skid #(
      .T(itb_rdseg_t)
  ) u_seg_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_rdseg_valid),
      .o_ready(o_rdseg_ready),
      .i_data (i_rdseg),
      .o_valid(seg_valid),
      .i_ready(seg_take),
      .o_data (seg)
  );

  // Pipe and mask streams have a buffer here
  function automatic logic legal_stream(itb_stream_e stream);
    return (stream != STR_DESC) && (32'(stream) <= BUFFERS);
  endfunction

  assign seg_legal = legal_stream(seg.stream);

  // Unknown streams are taken and dropped
  always_comb begin
    seg_take = seg_valid && !seg_legal;
    for (int buffer = 0; buffer < BUFFERS; buffer++) begin
      if (seg.stream == itb_stream_e'(buffer + 1)) seg_take = seg_valid && seg_ready_buf[buffer];
    end
  end

  // Descriptor request intake
  logic      dreq_valid;
  itb_dreq_t dreq;
  logic      grant_desc;

  itb_skid #(
      .T(itb_dreq_t)
  ) u_dreq_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_dreq_valid),
      .o_ready(o_dreq_ready),
      .i_data (i_dreq),
      .o_valid(dreq_valid),
      .i_ready(grant_desc),
      .o_data (dreq)
  );

  // Read data stage
  logic              r_valid_r;
  logic [  ID_W-1:0] r_id_r;
  logic [BEAT_W-1:0] r_data_r;
  logic [       1:0] r_resp_r;
  logic              r_last_r;
  logic              r_id_legal;

  // RREADY follows reset directly so data is taken from the first cycle after reset.
  assign o_rd_rready = i_rst_n;
  assign r_id_legal  = 32'(i_rd_rid) < IDS;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r <= 1'b0;
    end else begin
      r_valid_r <= i_rd_rvalid && r_id_legal;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_rvalid) begin
      r_id_r   <= ID_W'(i_rd_rid);
      r_data_r <= i_rd_rdata;
      r_resp_r <= i_rd_rresp;
      r_last_r <= i_rd_rlast;
    end
  end

  assign o_dbeat_valid = i_rst_n && r_valid_r && (r_id_r == '0);
  assign o_dbeat.data  = r_data_r;
  assign o_dbeat.resp  = r_resp_r;
  assign o_dbeat.last  = r_last_r;

  // Stream buffers
  logic      [BUFFERS-1:0]            burst_valid;
  logic      [BUFFERS-1:0]            burst_room;
  itb_addr_t [BUFFERS-1:0]            burst_addr;
  logic      [BUFFERS-1:0][      1:0] burst_len;
  itb_tag_t  [BUFFERS-1:0]            burst_tag;
  itb_sid_t  [BUFFERS-1:0]            burst_sid;
  itb_prot_t [BUFFERS-1:0]            burst_prot;
  logic      [BUFFERS-1:0][POS_W-1:0] burst_pos;
  logic      [BUFFERS-1:0]            burst_last;
  logic      [BUFFERS-1:0]            grant_pipe;
  logic      [BUFFERS-1:0][POS_W-1:0] fill_pos;
  logic      [BUFFERS-1:0]            beat_valid;

  for (genvar buffer = 0; buffer < BUFFERS; buffer++) begin : g_buffer
    // Buffers 0 and 2 carry plane 0 of a pipe, 1 and 3 its plane 1, and 4 the mask.
    localparam int unsigned CAP_BEATS = (buffer == 0 || buffer == 2) ? PLANE0_BEATS :
        (buffer == 4) ? MASK_BEATS : PLANE1_BEATS;
    localparam int unsigned SEG_DEPTH = (buffer == 4) ? MASK_SEG_DEPTH : PLANE_SEG_DEPTH;
    localparam int unsigned LOCAL_POS_W = $clog2(CAP_BEATS);

    logic [LOCAL_POS_W-1:0] local_burst_pos;
    logic [LOCAL_POS_W-1:0] local_fill_pos;
    logic                   fill_valid;

    assign fill_valid = r_valid_r && (r_id_r == ID_W'(buffer + 1));

    itb_rdma_stream #(
        .CAP_BEATS(CAP_BEATS),
        .SEG_DEPTH(SEG_DEPTH)
    ) u_stream (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_seg_valid  (seg_valid && (seg.stream == itb_stream_e'(buffer + 1))),
        .o_seg_ready  (seg_ready_buf[buffer]),
        .i_seg        (seg),
        .o_burst_valid(burst_valid[buffer]),
        .o_burst_room (burst_room[buffer]),
        .o_burst_addr (burst_addr[buffer]),
        .o_burst_len  (burst_len[buffer]),
        .o_burst_tag  (burst_tag[buffer]),
        .o_burst_sid  (burst_sid[buffer]),
        .o_burst_prot (burst_prot[buffer]),
        .o_burst_pos  (local_burst_pos),
        .o_burst_last (burst_last[buffer]),
        .i_burst_grant(grant_pipe[buffer]),
        .i_fill_valid (fill_valid),
        .i_fill_data  (r_data_r),
        .i_fill_err   (r_resp_r[1]),
        .o_fill_pos   (local_fill_pos),
        .o_beat_valid (beat_valid[buffer]),
        .i_beat_ready (i_rbeat_ready[buffer]),
        .o_beat       (o_rbeat[buffer])
    );

    assign burst_pos[buffer] = POS_W'(local_burst_pos);
    assign fill_pos[buffer]  = POS_W'(local_fill_pos);
  end

  assign o_rbeat_valid = i_rst_n ? beat_valid : '0;

  // Queue caps
  logic       [COUNT_W-1:0] queue_count_r  [QUEUES];
  logic       [COUNT_W-1:0] queue_count_nxt[QUEUES];
  logic       [RDCAP_W-1:0] cap            [QUEUES];
  logic       [ QUEUES-1:0] under_cap_r;
  logic                     release_valid;
  itb_queue_t               release_queue;

  // A cap of zero acts as one so the queue can still make progress.
  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      cap[q] = (i_qcfg[q].rd_cap == '0) ? RDCAP_W'(1) : i_qcfg[q].rd_cap;
    end
  end

  // Arbitration
  logic [COUNT_W-1:0] free_count;
  logic               ar_ready;
  logic               desc_request;
  logic [BUFFERS-1:0] pipe_request;
  logic [BUFFERS-1:0] pipe_masked;
  logic [BUFFERS-1:0] pipe_pick;
  logic [BUFFERS-1:0] rr_mask_r;
  logic               pipe_entries_ok;

  assign pipe_entries_ok = free_count > COUNT_W'(RD_ENTRIES_DESC);
  assign desc_request = dreq_valid && (free_count != '0) && under_cap_r[dreq.queue];

  always_comb begin
    for (int buffer = 0; buffer < BUFFERS; buffer++) begin
      pipe_request[buffer] = burst_valid[buffer] && burst_room[buffer] && pipe_entries_ok &&
          under_cap_r[burst_tag[buffer].queue];
    end
  end

  assign pipe_masked = pipe_request & rr_mask_r;
  assign pipe_pick = (pipe_masked != '0) ? (pipe_masked & (~pipe_masked + 1'b1)) :
      (pipe_request & (~pipe_request + 1'b1));
  assign grant_desc = ar_ready && desc_request;
  assign grant_pipe = (ar_ready && !desc_request) ? pipe_pick : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rr_mask_r <= '1;
    end else if (grant_pipe != '0) begin
      rr_mask_r <= ~(grant_pipe | (grant_pipe - 1'b1));
    end
  end

  // QoS of each candidate, ready before the grant
  itb_qos_t [    IDS-1:0] inherit_r;
  itb_qos_t               desc_qos;
  itb_qos_t [BUFFERS-1:0] pipe_qos;

  assign desc_qos = qos_larger(i_qos_value[dreq.queue], inherit_r[0]);

  always_comb begin
    for (int buffer = 0; buffer < BUFFERS; buffer++) begin
      pipe_qos[buffer] = qos_larger(i_qos_value[burst_tag[buffer].queue], inherit_r[buffer+1]);
    end
  end

  // Issue
  logic                  issue_valid;
  logic      [ ID_W-1:0] issue_id;
  itb_tag_t              issue_tag;
  itb_addr_t             issue_addr;
  logic      [      1:0] issue_len;
  itb_sid_t              issue_sid;
  itb_prot_t             issue_prot;
  logic      [POS_W-1:0] issue_pos;
  logic                  issue_last;
  itb_qos_t              issue_qos;
  ar_t                   issue_ar;

  assign issue_valid = grant_desc || (grant_pipe != '0);

  // An ID 0 burst names only its queue, for the cap and the byte count. Its
  // parity is no job's, so the tracker reports no error of ID 0.
  always_comb begin
    issue_id   = '0;
    issue_tag  = '{queue: dreq.queue, parity: 1'b0};
    issue_addr = dreq.addr;
    issue_len  = dreq.len;
    issue_sid  = dreq.sid;
    issue_prot = dreq.prot;
    issue_pos  = '0;
    issue_last = 1'b1;
    issue_qos  = desc_qos;
    for (int buffer = 0; buffer < BUFFERS; buffer++) begin
      if (grant_pipe[buffer]) begin
        issue_id   = ID_W'(buffer + 1);
        issue_tag  = burst_tag[buffer];
        issue_addr = burst_addr[buffer];
        issue_len  = burst_len[buffer];
        issue_sid  = burst_sid[buffer];
        issue_prot = burst_prot[buffer];
        issue_pos  = burst_pos[buffer];
        issue_last = burst_last[buffer];
        issue_qos  = pipe_qos[buffer];
      end
    end
  end

  assign issue_ar.id    = issue_id;
  assign issue_ar.owner = issue_tag.queue;
  assign issue_ar.last  = issue_last;
  assign issue_ar.addr  = issue_addr;
  assign issue_ar.len  = issue_len;
  assign issue_ar.sid  = issue_sid;
  assign issue_ar.prot = issue_prot;

  // The cap test is registered against the next count to keep it off the grant path.
  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      queue_count_nxt[q] = queue_count_r[q] +
          COUNT_W'(issue_valid && (issue_tag.queue == itb_queue_t'(q))) -
          COUNT_W'(release_valid && (release_queue == itb_queue_t'(q)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int q = 0; q < QUEUES; q++) queue_count_r[q] <= '0;
      under_cap_r <= '1;
    end else begin
      for (int q = 0; q < QUEUES; q++) begin
        queue_count_r[q] <= queue_count_nxt[q];
        under_cap_r[q]   <= queue_count_nxt[q] < COUNT_W'(cap[q]);
      end
    end
  end

  // AR channel
  // The two-entry skid of the AR is built here rather than with itb_skid, because the
  // QoS value is taken as a burst enters the output register, which may be cycles
  // after its grant when it waits in the skid entry.
  logic     ar_valid;
  logic     ar_skid_valid_r;
  logic     ar_load;
  ar_t      ar;
  ar_t      ar_skid_r;
  ar_t      ar_next;
  itb_qos_t ar_qos_r;
  itb_qos_t skid_qos;

  assign ar_ready = i_rst_n && !ar_skid_valid_r;
  assign ar_load  = !ar_valid || i_rd_arready;
  assign ar_next  = ar_skid_valid_r ? ar_skid_r : issue_ar;
  assign skid_qos = qos_larger(i_qos_value[ar_skid_r.owner], inherit_r[ar_skid_r.id]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid        <= 1'b0;
      ar_skid_valid_r <= 1'b0;
    end else if (ar_load) begin
      ar_valid        <= ar_skid_valid_r || issue_valid;
      ar_skid_valid_r <= 1'b0;
    end else if (issue_valid) begin
      ar_skid_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_load) ar <= ar_next;
    if (ar_ready) ar_skid_r <= issue_ar;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ar_qos_r <= '0;
    else if (ar_load) ar_qos_r <= ar_skid_valid_r ? skid_qos : issue_qos;
  end

  assign o_rd_arvalid = i_rst_n && ar_valid;
  assign o_rd_arid    = AXI_ID_W'(ar.id);
  assign o_rd_araddr  = ar.addr;
  assign o_rd_arlen   = 8'(ar.len);
  assign o_rd_arsize  = ARSIZE_BEAT;
  assign o_rd_arburst = ARBURST_INCR;
  assign o_rd_arprot  = ar.prot;
  assign o_rd_arcache = ARCACHE_MODIFIABLE;
  assign o_rd_aruser  = ar.sid[SID_W-1:0];
  assign o_rd_arqos   = ar_qos_r;

  // Descriptor and table charge
  // The pulse follows ARREADY through one gate in the handshake cycle. itb_qos
  // takes it into a flop, and the constraints give this path its own budget.
  assign o_desc_charge_valid = o_rd_arvalid && i_rd_arready && (ar.id == '0);
  assign o_desc_charge.queue = ar.owner;
  assign o_desc_charge.bytes = 8'({3'(ar.len) + 3'd1, BEAT_LSB'(0)});

  // Queues waiting on each ID
  // A segment counts from its intake until its last burst enters the AR output
  // register, and a descriptor or table request likewise. A segment without bytes
  // makes no burst and is not counted.
  logic [IDS-1:0][QUEUES-1:0][WAIT_W-1:0] wait_count_r;
  logic [IDS-1:0][QUEUES-1:0]             wait_member;
  logic [IDS-1:0][QUEUES-1:0]             wait_add;
  logic [IDS-1:0][QUEUES-1:0]             wait_done;
  logic                                   rdseg_counted;
  logic                                   ar_chosen;

  assign rdseg_counted = i_rdseg_valid && o_rdseg_ready && legal_stream(
      i_rdseg.stream
  ) && (i_rdseg.bytes != '0);
  assign ar_chosen = ar_load && (ar_skid_valid_r || issue_valid) && ar_next.last;

  always_comb begin
    for (int id = 0; id < IDS; id++) begin
      for (int q = 0; q < QUEUES; q++) begin
        if (id == 0) begin
          wait_add[id][q] = i_dreq_valid && o_dreq_ready && (i_dreq.queue == itb_queue_t'(q));
        end else begin
          wait_add[id][q] = rdseg_counted && (i_rdseg.stream == itb_stream_e'(id)) &&
              (i_rdseg.tag.queue == itb_queue_t'(q));
        end
        wait_done[id][q] = ar_chosen && (ar_next.id == ID_W'(id)) &&
            (ar_next.owner == itb_queue_t'(q));
        wait_member[id][q] = wait_count_r[id][q] != '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_count_r <= '0;
    end else begin
      for (int id = 0; id < IDS; id++) begin
        for (int q = 0; q < QUEUES; q++) begin
          if (wait_add[id][q] && !wait_done[id][q]) begin
            wait_count_r[id][q] <= wait_count_r[id][q] + 1'b1;
          end else if (wait_done[id][q] && !wait_add[id][q]) begin
            wait_count_r[id][q] <= wait_count_r[id][q] - 1'b1;
          end
        end
      end
    end
  end

  // Inherited values, one cycle behind the sets and values they come from
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inherit_r <= '0;
    end else begin
      inherit_r[0] <= qos_highest(wait_member[0] | i_id0_wait, i_qos_value);
      for (int id = 1; id < IDS; id++) inherit_r[id] <= qos_highest(wait_member[id], i_qos_value);
    end
  end

  // Tracker
  logic             bytes_valid;
  logic             err_valid;
  logic [POS_W-1:0] r_fill_pos;

  always_comb begin
    r_fill_pos = '0;
    for (int buffer = 0; buffer < BUFFERS; buffer++) begin
      if (r_id_r == ID_W'(buffer + 1)) r_fill_pos = fill_pos[buffer];
    end
  end

  itb_rdma_track #(
      .ENTRIES(RD_ENTRIES),
      .IDS    (IDS),
      .POS_W  (POS_W)
  ) u_track (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .o_free_count   (free_count),
      .i_issue_valid  (issue_valid),
      .i_issue_id     (issue_id),
      .i_issue_tag    (issue_tag),
      .i_issue_addr   (issue_addr),
      .i_issue_len    (issue_len),
      .i_issue_pos    (issue_pos),
      .i_beat_valid   (r_valid_r),
      .i_beat_id      (r_id_r),
      .i_beat_resp    (r_resp_r),
      .i_beat_last    (r_last_r),
      .i_beat_pos     (r_fill_pos),
      .o_release_valid(release_valid),
      .o_release_queue(release_queue),
      .o_err_valid    (err_valid),
      .o_err          (o_rd_err),
      .o_bytes_valid  (bytes_valid),
      .o_bytes        (o_rd_bytes)
  );

  assign o_rd_err_valid   = i_rst_n && err_valid;
  assign o_rd_bytes_valid = i_rst_n && bytes_valid;

`ifndef SYNTHESIS
  // Intake, tracker and AR counters, printed with +RDMA_STATS
  longint unsigned stat_cycles;
  longint unsigned stat_ar_issue;
  longint unsigned stat_ar_stall;
  longint unsigned stat_entries_used;
  longint unsigned stat_entries_short;
  longint unsigned stat_cap_short;
  longint unsigned stat_intake_blocked[BUFFERS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_cycles <= 0;
      stat_ar_issue <= 0;
      stat_ar_stall <= 0;
      stat_entries_used <= 0;
      stat_entries_short <= 0;
      stat_cap_short <= 0;
      for (int buffer = 0; buffer < BUFFERS; buffer++) stat_intake_blocked[buffer] <= 0;
    end else begin
      stat_cycles <= stat_cycles + 1;
      stat_ar_issue <= stat_ar_issue + longint'(issue_valid);
      stat_ar_stall <= stat_ar_stall + longint'(o_rd_arvalid && !i_rd_arready);
      stat_entries_used <= stat_entries_used + longint'(RD_ENTRIES) - longint'(free_count);
      stat_entries_short <= stat_entries_short + longint'((burst_valid & burst_room) != '0 && !pipe_entries_ok);
      stat_cap_short <= stat_cap_short + longint'(pipe_entries_ok && (burst_valid & burst_room) != '0 && pipe_request == '0);
      for (int buffer = 0; buffer < BUFFERS; buffer++)
      if (seg_valid && !seg_take && seg.stream == itb_stream_e'(buffer + 1))
        stat_intake_blocked[buffer] <= stat_intake_blocked[buffer] + 1;
    end
  end

  final begin
    if ($test$plusargs("RDMA_STATS") && stat_cycles != 0) begin
      $display(
          "RDMA_STATS %m cycles %0d ar_issue %0d ar_stall %0d entries avg %0.1f entries_short %0d cap_short %0d",
          stat_cycles, stat_ar_issue, stat_ar_stall, real'(stat_entries_used) / real'(stat_cycles),
          stat_entries_short, stat_cap_short);
      for (int buffer = 0; buffer < BUFFERS; buffer++)
      $display(
          "RDMA_STATS %m intake blocked by stream %0d: %0d cycles",
          buffer + 1,
          stat_intake_blocked[buffer]
      );
    end
  end

  a_ar_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_arvalid && !i_rd_arready |=> o_rd_arvalid);
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_arvalid && !i_rd_arready |=> ar == $past(
      ar
  ));
  a_arqos_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_arvalid && !i_rd_arready |=> $stable(
      o_rd_arqos
  ));
  a_ar_skid_needs_main :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_skid_valid_r |-> ar_valid);
  a_desc_charge_id0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_desc_charge_valid |-> o_rd_arvalid && i_rd_arready && (o_rd_arid == '0));
  for (genvar id = 0; id < IDS; id++) begin : g_wait_assert
    for (genvar q = 0; q < QUEUES; q++) begin : g_queue
      a_wait_no_underflow :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          wait_done[id][q] && !wait_add[id][q] |-> wait_count_r[id][q] != '0);
      a_wait_no_overflow :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          wait_add[id][q] && !wait_done[id][q] |-> wait_count_r[id][q] != '1);
    end
  end
  a_ar_in_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_arvalid |-> (o_rd_araddr[4:0] == '0) && (3'(o_rd_araddr[6:5]) + 3'(ar.len) < 3'(BURST_BEATS)));
  a_tracker_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_count <= COUNT_W'(RD_ENTRIES));
  a_pipe_leaves_desc_entries :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant_pipe != '0 |-> free_count > COUNT_W'(RD_ENTRIES_DESC));
  // Cap seen by the last registered test
  logic [RDCAP_W-1:0] cap_r[QUEUES];

  always_ff @(posedge i_clk) begin
    for (int q = 0; q < QUEUES; q++) cap_r[q] <= cap[q];
  end

  a_issue_under_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_valid |-> queue_count_r[issue_tag.queue] < COUNT_W'(cap_r[issue_tag.queue]));
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({grant_desc, grant_pipe}));
  a_rready_outside_reset :
  assert property (@(posedge i_clk) i_rst_n |-> o_rd_rready);
  a_quiet_in_reset :
  assert property (@(posedge i_clk)
      !i_rst_n |-> !o_rd_arvalid && !o_rd_rready && !o_dreq_ready && !o_rdseg_ready &&
                   !o_dbeat_valid && (o_rbeat_valid == '0) && !o_rd_err_valid && !o_rd_bytes_valid);
  a_rid_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_rvalid |-> r_id_legal);
  a_seg_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seg_valid |-> seg_legal);
  a_dreq_in_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dreq_valid |-> (i_dreq.addr[4:0] == '0) && (3'(i_dreq.addr[6:5]) + 3'(i_dreq.len) < 3'(BURST_BEATS)));
`endif

endmodule
