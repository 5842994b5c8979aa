// ARQOS and AWQOS of every burst against a model of the byte buckets and the inheritance sets
`timescale 1ns / 1ps

module tb_itb_qos_check
  import tb_itb_pkg::*;
  import tb_itb_env_pkg::*;
(
    input logic            i_clk,
    input logic            i_rst_n,
    input longint unsigned i_cycle,

    // Register values and events inside itb_top
    input itb_pkg::itb_qcfg_t   [QUEUES-1:0] i_qcfg,
    input logic                              i_charge_valid,
    input itb_pkg::itb_charge_t              i_charge,
    input logic                              i_rdseg_valid,
    input logic                              i_rdseg_ready,
    input itb_pkg::itb_rdseg_t               i_rdseg,
    input logic                              i_dreq_valid,
    input logic                              i_dreq_ready,
    input itb_pkg::itb_dreq_t                i_dreq,
    input logic                 [QUEUES-1:0] i_id0_wait,
    input logic                              i_wbeat_valid,
    input logic                              i_wbeat_ready,
    input itb_pkg::itb_wbeat_t               i_wbeat,

    // Read port
    input logic              i_arvalid,
    input logic              i_arready,
    input logic [  ID_W-1:0] i_arid,
    input logic [ADDR_W-1:0] i_araddr,
    input logic [       7:0] i_arlen,
    input logic [ SID_W-1:0] i_aruser,
    input logic [       3:0] i_arqos,
    input logic              i_rvalid,
    input logic              i_rready,
    input logic [  ID_W-1:0] i_rid,
    input logic [       1:0] i_rresp,
    input logic              i_rlast,

    // Write port
    input logic              i_awvalid,
    input logic              i_awready,
    input logic [  ID_W-1:0] i_awid,
    input logic [ADDR_W-1:0] i_awaddr,
    input logic [       7:0] i_awlen,
    input logic [       3:0] i_awqos,
    input logic              i_bvalid,
    input logic              i_bready,
    input logic [  ID_W-1:0] i_bid,
    input logic [       1:0] i_bresp,

    // Register port, for ABORT writes
    input logic                   i_axil_awvalid,
    input logic                   i_axil_awready,
    input logic [AXIL_ADDR_W-1:0] i_axil_awaddr,
    input logic                   i_axil_wvalid,
    input logic                   i_axil_wready,
    input logic [           31:0] i_axil_wdata,
    input logic [            3:0] i_axil_wstrb,
    input logic                   i_axil_bvalid,
    input logic                   i_axil_bready
);

  localparam int PATHS = 7;
  localparam int PATH_WRITE = 6;
  localparam longint BUCKET_FULL = 64'h10_0000;
  localparam longint BUCKET_FLOOR = -64'sh10_0000;

  typedef struct {
    int              queue;
    longint unsigned next_beat;
    longint unsigned last_beat;
  } segment_t;

  typedef struct {
    longint unsigned beat;
    bit              parity;
    bit              unsure;
    bit              last;
  } wbeat_t;

  // Model state, k counting cycles from the first one after reset
  longint unsigned                 k;
  itb_pkg::itb_qcfg_t              cfg_prev        [      QUEUES];
  itb_pkg::itb_qcfg_t              cfg_prev2       [      QUEUES];
  itb_pkg::itb_addr_t              old_ring        [      QUEUES];
  longint                          bucket          [      QUEUES];
  longint                          bucket_1        [      QUEUES];
  longint                          bucket_2        [      QUEUES];
  longint unsigned                 event_now       [      QUEUES];
  longint unsigned                 event_prev      [      QUEUES];
  int                              value_now       [      QUEUES];
  int                              value_prev      [      QUEUES];
  int                              inherit_now     [       PATHS];
  int                              inherit_prev    [       PATHS];
  int                              inherit_all_now [       PATHS];
  int                              inherit_all_prev[       PATHS];
  segment_t                        segments        [       PATHS] [$];
  wbeat_t                          beats           [      QUEUES] [$];
  bit                              doomed          [      QUEUES] [2];

  // The burst on each address channel
  bit                              ar_waiting;
  bit                              aw_waiting;
  int                              ar_queue;
  int                              aw_queue;
  bit                              aw_record;
  logic               [QUEUES-1:0] read_owner      [READ_STREAMS] [$];

  // Register port write in progress
  bit                              axil_addr_seen;
  bit                              axil_data_seen;
  int                              axil_addr;
  bit                 [      31:0] axil_data;
  bit                 [       3:0] axil_strb;

  function automatic void reset_model();
    k = 0;
    for (int q = 0; q < QUEUES; q++) begin
      bucket[q] = BUCKET_FULL;
      bucket_1[q] = BUCKET_FULL;
      bucket_2[q] = BUCKET_FULL;
      event_now[q] = 0;
      event_prev[q] = 0;
      value_now[q] = 0;
      value_prev[q] = 0;
      old_ring[q] = '0;
      beats[q].delete();
      doomed[q]   = '{0, 0};
    end
    for (int p = 0; p < PATHS; p++) begin
      segments[p].delete();
      inherit_now[p] = 0;
      inherit_prev[p] = 0;
      inherit_all_now[p] = 0;
      inherit_all_prev[p] = 0;
    end
    for (int s = 0; s < READ_STREAMS; s++) read_owner[s].delete();
    ar_waiting = 0;
    aw_waiting = 0;
    axil_addr_seen = 0;
    axil_data_seen = 0;
  endfunction

  function automatic int max_value(int a, int b);
    return (a > b) ? a : b;
  endfunction

  // Compare one burst's value with the model, exactly or within a bound
  function automatic void judge(string channel, int q, longint unsigned addr, int path, int lo,
                                int hi, int actual);
    if (actual < lo || actual > hi) begin
      if (lo == hi)
        tb_run::fail($sformatf(
                     "%s 0x%010h of queue %0d, path %0d, cycle %0d (%0d after reset): QoS %0d, expected %0d (own %0d, inherited %0d)",
                     channel,
                     addr,
                     q,
                     path,
                     i_cycle,
                     k,
                     actual,
                     lo,
                     value_prev[q],
                     inherit_prev[path]
                     ));
      else
        tb_run::fail($sformatf(
                     "%s 0x%010h of queue %0d, path %0d, cycle %0d (%0d after reset): QoS %0d, expected %0d to %0d",
                     channel,
                     addr,
                     q,
                     path,
                     i_cycle,
                     k,
                     actual,
                     lo,
                     hi
                     ));
    end
    tb_qos_stats::bursts[q][actual]++;
    if (lo != hi) tb_qos_stats::bounded_bursts++;
    if (lo != int'(cfg_prev[q].qos_in)) tb_qos_stats::raised_bursts++;
    if (lo > value_prev[q]) begin
      tb_qos_stats::inherited_bursts++;
      tb_qos_stats::inherited_on_path[path]++;
    end
  endfunction

  // ID-0 bursts follow the requests itb_desc handed to the read DMA, one burst each, and
  // a stream's bursts follow its segments
  function automatic void present_ar();
    int path;
    int value;
    longint unsigned first;
    longint unsigned last;
    ar_queue = -1;
    path = int'(i_arid);
    if (path >= READ_STREAMS) return;
    first = 64'(i_araddr) >> 5;
    last  = first + 64'(i_arlen);
    if (segments[path].size() == 0 || first != segments[path][0].next_beat ||
        (path == 0 && last != segments[path][0].last_beat) || last > segments[path][0].last_beat) begin
      tb_run::fail($sformatf(
                   "QoS check: AR ID %0d 0x%010h, %0d beats, at cycle %0d is not the next burst of the oldest request of its stream",
                   path,
                   i_araddr,
                   i_arlen + 1,
                   i_cycle
                   ));
      return;
    end
    ar_queue = segments[path][0].queue;
    value = max_value(value_prev[ar_queue], inherit_prev[path]);
    judge($sformatf("AR ID %0d", path), ar_queue, 64'(i_araddr), path, value, value, int'(i_arqos));
    if (last == segments[path][0].last_beat) void'(segments[path].pop_front());
    else segments[path][0].next_beat = last + 1;
    tb_qos_stats::read_bursts++;
  endfunction

  function automatic bit record_slot(int q, longint unsigned addr);
    longint unsigned base;
    base = 64'(i_qcfg[q].ring_base);
    if (addr >= base && addr < base + (64'(1) << i_qcfg[q].ring_log2) * 256 && addr % 256 == 224)
      return 1;
    base = 64'(old_ring[q]);
    return addr >= base && addr < base + 64'h10_0000 && addr % 256 == 224;
  endfunction

  function automatic void present_aw();
    int q;
    int lo;
    int hi;
    int match;
    longint unsigned first;
    longint unsigned beat;
    bit ended;
    q = int'(i_awid);
    aw_queue = q;
    aw_record = 0;
    first = 64'(i_awaddr) >> 5;

    // A data burst starts at the oldest sure beat, or at a beat after unsure ones
    match = -1;
    foreach (beats[q][i]) begin
      if (beats[q][i].beat == first) begin
        match = i;
        break;
      end
      if (!beats[q][i].unsure) break;
    end
    if (match < 0) begin
      if (i_awlen == 0 && record_slot(q, 64'(i_awaddr))) begin
        aw_record = 1;
      end else begin
        tb_run::fail($sformatf(
                     "QoS check: AW 0x%010h of queue %0d at cycle %0d matches no beat taken from the packer",
                     i_awaddr,
                     q,
                     i_cycle
                     ));
        return;
      end
    end

    lo = max_value(value_prev[q], inherit_prev[PATH_WRITE]);
    hi = max_value(value_prev[q], inherit_all_prev[PATH_WRITE]);
    judge(aw_record ? "AW record" : "AW", q, 64'(i_awaddr), PATH_WRITE, lo, hi, int'(i_awqos));
    tb_qos_stats::write_bursts++;

    // Beats of the burst leave the write set, and unsure ones ahead of it were dropped.
    // The packer's last flag ends the burst, because successive bursts can write
    // the same beat address.
    if (!aw_record) begin
      repeat (match) void'(beats[q].pop_front());
      beat = first;
      ended = 0;
      while (!ended && beats[q].size() > 0 && beats[q][0].beat >= beat &&
             beats[q][0].beat <= first + 64'(i_awlen)) begin
        beat  = beats[q][0].beat;
        ended = beats[q][0].last;
        void'(beats[q].pop_front());
      end
      if (!ended)
        tb_run::fail($sformatf(
                     "QoS check: AW 0x%010h of queue %0d, %0d beats, at cycle %0d does not cover the beats taken from the packer",
                     i_awaddr,
                     q,
                     i_awlen + 1,
                     i_cycle
                     ));
    end
  endfunction

  // An abort or a bus error may drop the queue's beats at a time the port cannot show.
  // Both parities are doomed until their next end-of-job marker, because the aborted
  // job may not have sent a beat yet. A job started after the abort is then checked
  // against the bound only.
  function automatic void stop_queue(int q);
    foreach (beats[q][i]) beats[q][i].unsure = 1;
    doomed[q] = '{1, 1};
  endfunction

  function automatic void watch_errors();
    logic [QUEUES-1:0] owners;
    if (i_arvalid && i_arready && int'(i_arid) < READ_STREAMS) begin
      owners = '0;
      if (ar_queue >= 0) owners[ar_queue] = 1;
      read_owner[int'(i_arid)].push_back(owners);
    end
    if (i_rvalid && i_rready && int'(i_rid) < READ_STREAMS && read_owner[int'(i_rid)].size() > 0) begin
      owners = read_owner[int'(i_rid)][0];
      if (i_rresp != RESP_OKAY) for (int q = 0; q < QUEUES; q++) if (owners[q]) stop_queue(q);
      if (i_rlast) void'(read_owner[int'(i_rid)].pop_front());
    end
    if (i_bvalid && i_bready && i_bresp != RESP_OKAY) stop_queue(int'(i_bid));

    // ABORT takes effect by the cycle after the register write's response
    if (i_axil_awvalid && i_axil_awready) begin
      axil_addr_seen = 1;
      axil_addr = int'(i_axil_awaddr) & ~3;
    end
    if (i_axil_wvalid && i_axil_wready) begin
      axil_data_seen = 1;
      axil_data = i_axil_wdata;
      axil_strb = i_axil_wstrb;
    end
    if (i_axil_bvalid && i_axil_bready) begin
      if (axil_addr_seen && axil_data_seen && axil_addr < QUEUES * QUEUE_PAGE &&
          axil_addr % QUEUE_PAGE == REG_CTRL && (axil_data & CTRL_ABORT) != 0 && axil_strb[0])
        stop_queue(axil_addr / QUEUE_PAGE);
      axil_addr_seen = 0;
      axil_data_seen = 0;
    end
  endfunction

  function automatic void charge_events();
    if (i_charge_valid) begin
      event_now[i_charge.queue] += 64'(i_charge.bytes);
      tb_qos_stats::charged[i_charge.queue] += 64'(i_charge.bytes);
      tb_qos_stats::tile_charged[i_charge.queue] += 64'(i_charge.bytes);
      if (64'(i_charge.bytes) > tb_qos_stats::largest_tile[i_charge.queue])
        tb_qos_stats::largest_tile[i_charge.queue] = 64'(i_charge.bytes);
    end
    if (i_arvalid && i_arready && i_arid == 0 && ar_queue >= 0) begin
      event_now[ar_queue] += 64'(i_arlen + 1) * 32;
      tb_qos_stats::charged[ar_queue] += 64'(i_arlen + 1) * 32;
    end
    if (i_awvalid && i_awready && aw_record) begin
      event_now[aw_queue] += 32;
      tb_qos_stats::charged[aw_queue] += 32;
    end
  endfunction

  // Inherited values for the next cycle from the sets of this one
  function automatic void inherit();
    for (int p = 0; p < PATHS; p++) begin
      inherit_now[p] = 0;
      inherit_all_now[p] = 0;
    end
    for (int q = 0; q < QUEUES; q++)
    if (i_id0_wait[q]) inherit_now[0] = max_value(inherit_now[0], value_now[q]);
    for (int p = 0; p < READ_STREAMS; p++)
    foreach (segments[p][i])
    inherit_now[p] = max_value(inherit_now[p], value_now[segments[p][i].queue]);
    for (int q = 0; q < QUEUES; q++)
    foreach (beats[q][i]) begin
      inherit_all_now[PATH_WRITE] = max_value(inherit_all_now[PATH_WRITE], value_now[q]);
      if (!beats[q][i].unsure)
        inherit_now[PATH_WRITE] = max_value(inherit_now[PATH_WRITE], value_now[q]);
    end
    for (int p = 0; p < PATH_WRITE; p++) inherit_all_now[p] = inherit_now[p];
  endfunction

  function automatic void accept();
    segment_t segment;
    wbeat_t beat;
    int q;
    bit parity;
    if (i_rdseg_valid && i_rdseg_ready && i_rdseg.bytes != 0 && int'(i_rdseg.stream) != 0 &&
        int'(i_rdseg.stream) < READ_STREAMS) begin
      segment.queue = int'(i_rdseg.tag.queue);
      segment.next_beat = 64'(i_rdseg.addr) >> 5;
      segment.last_beat = (64'(i_rdseg.addr) + 64'(i_rdseg.bytes) - 1) >> 5;
      segments[i_rdseg.stream].push_back(segment);
    end
    if (i_dreq_valid && i_dreq_ready) begin
      segment.queue = int'(i_dreq.queue);
      segment.next_beat = 64'(i_dreq.addr) >> 5;
      segment.last_beat = segment.next_beat + 64'(i_dreq.len);
      segments[0].push_back(segment);
    end
    if (i_wbeat_valid && i_wbeat_ready) begin
      q = int'(i_wbeat.tag.queue);
      parity = i_wbeat.tag.parity;
      if (i_wbeat.eoj) begin
        doomed[q][parity] = 0;
      end else begin
        if (i_wbeat.strb != 0) begin
          beat.beat   = 64'(i_wbeat.addr) >> 5;
          beat.parity = parity;
          beat.unsure = doomed[q][parity];
          beat.last   = i_wbeat.last;
          beats[q].push_back(beat);
        end else if (i_wbeat.last && beats[q].size() > 0) begin
          beats[q][$].last = 1;
        end
      end
    end
  endfunction

  // Buckets and values for the next cycle
  function automatic void advance();
    longint top_up;
    longint next;
    for (int q = 0; q < QUEUES; q++) begin
      if (i_qcfg[q].qos_mode == itb_pkg::QOS_OFF) begin
        next = longint'(i_qcfg[q].bw_depth);
      end else begin
        // No top-up in the two cycles after OFF, which refilled the bucket after the
        // headroom was taken
        top_up = 0;
        if (k % 256 == 64'(16 * q + 2) && cfg_prev2[q].qos_mode != itb_pkg::QOS_OFF &&
            cfg_prev[q].qos_mode != itb_pkg::QOS_OFF) begin
          top_up = longint'(cfg_prev2[q].bw_depth) - bucket_2[q];
          if (top_up > longint'(cfg_prev[q].bw_rate)) top_up = longint'(cfg_prev[q].bw_rate);
        end
        next = bucket[q] + top_up - longint'(event_prev[q]);
        if (next < BUCKET_FLOOR) next = BUCKET_FLOOR;
      end
      value_prev[q] = value_now[q];
      value_now[q] = (i_qcfg[q].qos_mode != itb_pkg::QOS_OFF && bucket[q] < 0) ? int'(i_qcfg[q].qos_over) :
          int'(i_qcfg[q].qos_in);
      bucket_2[q] = bucket_1[q];
      bucket_1[q] = bucket[q];
      bucket[q] = next;
      tb_qos_stats::bucket[q] = next;
      event_prev[q] = event_now[q];
      event_now[q] = 0;
      if (i_qcfg[q].ring_base != cfg_prev[q].ring_base) old_ring[q] = cfg_prev[q].ring_base;
      cfg_prev2[q] = cfg_prev[q];
      cfg_prev[q]  = i_qcfg[q];
    end
    k++;
  endfunction

  // Values in cycle k come from V(k - 1) and I(k - 1), held in the _prev copies here
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      reset_model();
      for (int q = 0; q < QUEUES; q++) begin
        cfg_prev[q]  = i_qcfg[q];
        cfg_prev2[q] = i_qcfg[q];
      end
    end else begin
      if (i_arvalid && !ar_waiting) present_ar();
      if (i_awvalid && !aw_waiting) present_aw();
      charge_events();
      watch_errors();
      for (int p = 0; p < PATHS; p++) begin
        inherit_prev[p] = inherit_now[p];
        inherit_all_prev[p] = inherit_all_now[p];
      end
      inherit();
      accept();
      advance();
      ar_waiting = i_arvalid && !i_arready;
      aw_waiting = i_awvalid && !i_awready;
    end
  end

  // Stable QoS while the address waits
  ar_qos_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_arvalid && !i_arready |=> $stable(
      i_arqos
  ))
  else
    tb_run::fail($sformatf("ARQOS changed while ARVALID waited for ARREADY, cycle %0d", i_cycle));

  aw_qos_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_awvalid && !i_awready |=> $stable(
      i_awqos
  ))
  else
    tb_run::fail($sformatf("AWQOS changed while AWVALID waited for AWREADY, cycle %0d", i_cycle));

endmodule
