// AXI4 memory behind the read and write manager ports
`timescale 1ns / 1ps

module tb_axi_mem
  import tb_itb_pkg::*;
  import tb_itb_env_pkg::*;
(
    input logic            i_clk,
    input logic            i_rst_n,
    input longint unsigned i_cycle,

    // Read port
    input  logic              i_arvalid,
    output logic              o_arready,
    input  logic [  ID_W-1:0] i_arid,
    input  logic [ADDR_W-1:0] i_araddr,
    input  logic [       7:0] i_arlen,
    input  logic [       2:0] i_arsize,
    input  logic [       1:0] i_arburst,
    input  logic [PROT_W-1:0] i_arprot,
    input  logic [       3:0] i_arcache,
    input  logic [ SID_W-1:0] i_aruser,
    input  logic [       3:0] i_arqos,
    output logic              o_rvalid,
    input  logic              i_rready,
    output logic [  ID_W-1:0] o_rid,
    output logic [BEAT_W-1:0] o_rdata,
    output logic [       1:0] o_rresp,
    output logic              o_rlast,

    // Write port
    input  logic                  i_awvalid,
    output logic                  o_awready,
    input  logic [      ID_W-1:0] i_awid,
    input  logic [    ADDR_W-1:0] i_awaddr,
    input  logic [           7:0] i_awlen,
    input  logic [           2:0] i_awsize,
    input  logic [           1:0] i_awburst,
    input  logic [    PROT_W-1:0] i_awprot,
    input  logic [           3:0] i_awcache,
    input  logic [     SID_W-1:0] i_awuser,
    input  logic [           3:0] i_awqos,
    input  logic                  i_wvalid,
    output logic                  o_wready,
    input  logic [    BEAT_W-1:0] i_wdata,
    input  logic [BEAT_BYTES-1:0] i_wstrb,
    input  logic                  i_wlast,
    output logic                  o_bvalid,
    input  logic                  i_bready,
    output logic [      ID_W-1:0] o_bid,
    output logic [           1:0] o_bresp
);

  typedef struct {
    longint unsigned addr;
    int              beats;
    int              id;
    longint unsigned due;
    bit [1:0]        resp;
    bit [SID_W-1:0]  user;
    bit [2:0]        prot;
    int              queue;
    int              qos;
    tb_job           owner;
  } burst_t;

  localparam int IDS = 1 << ID_W;
  localparam int MAX_READS = 96;
  localparam int MAX_SURFACE_READS = 92;
  localparam int MAX_WRITES = 32;

  burst_t          read_queue                [   IDS] [$];
  burst_t          aw_queue                  [     $];
  burst_t          b_queue                   [   IDS] [$];
  burst_t          read_active;
  burst_t          b_active;
  bit              read_busy;
  int              read_beat;
  int              write_beat;
  bit              reset_seen_high;
  longint unsigned outstanding_reads;
  longint unsigned outstanding_surface_reads;
  int              queue_reads               [QUEUES];
  longint unsigned outstanding_writes;

  function automatic void check_burst(string channel, int id, longint unsigned addr, int len,
                                      int size, int burst, int cache, int max_id);
    if (len > 3) tb_run::fail($sformatf("%s 0x%010h: length %0d beats", channel, addr, len + 1));
    if (size != 5) tb_run::fail($sformatf("%s 0x%010h: size %0d", channel, addr, size));
    if (burst != BURST_INCR)
      tb_run::fail($sformatf("%s 0x%010h: burst type %0d", channel, addr, burst));
    if (addr % 32 != 0) tb_run::fail($sformatf("%s 0x%010h: not 32-byte aligned", channel, addr));
    if ((addr % 128) + 64'((len + 1) * 32) > 128)
      tb_run::fail($sformatf("%s 0x%010h: %0d beats cross a 128-byte line", channel, addr, len + 1
                   ));
    if (id > max_id) tb_run::fail($sformatf("%s 0x%010h: ID %0d out of range", channel, addr, id));
    if (cache != AXCACHE) tb_run::fail($sformatf("%s 0x%010h: cache %b", channel, addr, cache));
  endfunction

  // A valid without its ready holds, with its payload, until the handshake
  logic [127:0] ar_held;
  logic [127:0] aw_held;
  logic [288:0] w_held;
  logic         ar_waiting;
  logic         aw_waiting;
  logic         w_waiting;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_waiting <= 0;
      aw_waiting <= 0;
      w_waiting  <= 0;
    end else begin
      if (ar_waiting && (!i_arvalid || ar_held != 128'({i_arid, i_araddr, i_arlen, i_arsize, i_arburst,
                                                         i_arprot, i_arcache, i_aruser, i_arqos})))
        tb_run::fail("ARVALID or the AR payload changed before ARREADY");
      if (aw_waiting && (!i_awvalid || aw_held != 128'({i_awid, i_awaddr, i_awlen, i_awsize, i_awburst,
                                                         i_awprot, i_awcache, i_awuser, i_awqos})))
        tb_run::fail("AWVALID or the AW payload changed before AWREADY");
      if (w_waiting && (!i_wvalid || w_held != {i_wdata, i_wstrb, i_wlast}))
        tb_run::fail("WVALID or the W payload changed before WREADY");
      ar_waiting <= i_arvalid && !o_arready;
      aw_waiting <= i_awvalid && !o_awready;
      w_waiting <= i_wvalid && !o_wready;
      ar_held <= 128'({
        i_arid, i_araddr, i_arlen, i_arsize, i_arburst, i_arprot, i_arcache, i_aruser, i_arqos
      });
      aw_held <= 128'({
        i_awid, i_awaddr, i_awlen, i_awsize, i_awburst, i_awprot, i_awcache, i_awuser, i_awqos
      });
      w_held <= {i_wdata, i_wstrb, i_wlast};
    end
  end

  // Reset abandons every transaction. From the first reset edge on, no manager
  // output may be valid or ready.
  logic in_reset;

  always @(posedge i_clk) begin
    in_reset <= !i_rst_n;
    if (!i_rst_n) begin
      if (in_reset && (i_arvalid || i_awvalid || i_wvalid || i_rready || i_bready))
        tb_run::fail("a manager port drives valid or ready during reset");
      for (int i = 0; i < IDS; i++) begin
        read_queue[i].delete();
        b_queue[i].delete();
      end
      aw_queue.delete();
      read_busy  = 0;
      read_beat  = 0;
      write_beat = 0;
      o_arready <= 0;
      o_rvalid <= 0;
      o_awready <= 0;
      o_wready <= 0;
      o_bvalid <= 0;
      reset_seen_high <= 0;
      outstanding_reads = 0;
      outstanding_surface_reads = 0;
      queue_reads = '{default: 0};
      tb_scoreboard::clear_bus();
      outstanding_writes = 0;
      tb_stream_reads::clear();
    end else begin
      reset_seen_high <= 1;
      if (reset_seen_high && !i_rready) tb_run::fail("RREADY low outside reset");
      if (reset_seen_high && !i_bready) tb_run::fail("BREADY low outside reset");
      serve_read();
      serve_write();
      o_arready <= tb_mem_cfg::ready();
      o_awready <= tb_mem_cfg::ready();
      o_wready  <= tb_mem_cfg::ready();
    end
  end

  // QoS arbitration among the oldest bursts of each ID, so one ID still answers in
  // order. STARVE also holds back a due burst below the threshold while the oldest
  // burst of another ID at or above it waits, due or not, so low values can starve.
  function automatic void by_qos(ref burst_t pending[IDS][$], ref int candidates[$]);
    int best;
    int kept[$];
    bit high_waiting;

    high_waiting = 0;
    if (tb_mem_cfg::qos_mode == MEM_QOS_STARVE)
      for (int i = 0; i < IDS; i++)
      if (pending[i].size() > 0 && pending[i][0].qos >= tb_mem_cfg::qos_threshold) high_waiting = 1;

    best = -1;
    foreach (candidates[k])
    if (pending[candidates[k]][0].qos > best) best = pending[candidates[k]][0].qos;
    if (high_waiting && best < tb_mem_cfg::qos_threshold) begin
      candidates.delete();
      return;
    end
    foreach (candidates[k])
    if (pending[candidates[k]][0].qos == best) kept.push_back(candidates[k]);
    candidates = kept;
  endfunction

  task automatic serve_read();
    burst_t b;
    int candidates[$];
    int pick;

    // Address
    if (i_arvalid && o_arready) begin
      check_burst("AR", int'(i_arid), 64'(i_araddr), int'(i_arlen), int'(i_arsize), int'(i_arburst),
                  int'(i_arcache), READ_STREAMS - 1);
      b.addr = 64'(i_araddr);
      b.beats = int'(i_arlen) + 1;
      b.id = int'(i_arid);
      b.due = i_cycle + 64'(tb_mem_cfg::latency());
      b.resp = tb_memory::error_for(b.addr, b.beats * 32, 0);
      b.user = i_aruser;
      b.prot = i_arprot;
      b.qos = int'(i_arqos);
      b.queue = tb_scoreboard::on_read(b.id, b.addr, b.beats, b.user, b.prot, i_cycle);
      b.owner = tb_scoreboard::last_owner;
      tb_scoreboard::read_issued(b.owner);
      tb_stream_reads::issued(b.id, b.user, b.addr, b.beats, i_cycle);
      if (b.queue >= 0) begin
        queue_reads[b.queue]++;
        if (queue_reads[b.queue] > tb_scoreboard::rd_cap[b.queue])
          tb_run::fail($sformatf(
                       "queue %0d has %0d surface read bursts outstanding, RD_CAP is %0d",
                       b.queue,
                       queue_reads[b.queue],
                       tb_scoreboard::rd_cap[b.queue]
                       ));
      end
      read_queue[b.id].push_back(b);
      outstanding_reads++;
      if (b.id != 0) outstanding_surface_reads++;
      if (outstanding_reads > MAX_READS)
        tb_run::fail($sformatf("%0d read bursts outstanding", outstanding_reads));
      if (outstanding_surface_reads > MAX_SURFACE_READS)
        tb_run::fail($sformatf("%0d surface read bursts outstanding", outstanding_surface_reads));
    end

    // Data one burst at a time, from any ID whose oldest burst is due
    if (o_rvalid && i_rready) begin
      if (o_rresp != RESP_OKAY)
        tb_scoreboard::on_read_error(read_active.addr, read_active.beats, i_cycle);
      read_beat++;
      if (read_beat == read_active.beats) begin
        read_busy = 0;
        read_beat = 0;
        outstanding_reads--;
        if (read_active.id != 0) outstanding_surface_reads--;
        if (read_active.queue >= 0) queue_reads[read_active.queue]--;
        tb_scoreboard::read_done(read_active.owner, read_active.id, read_active.addr, i_cycle);
        tb_stream_reads::last_beat(read_active.id, i_cycle);
      end
    end
    if (o_rvalid && !i_rready) return;
    if (!read_busy) begin
      for (int i = 0; i < IDS; i++)
      if (read_queue[i].size() > 0 && read_queue[i][0].due <= i_cycle) candidates.push_back(i);
      if (tb_mem_cfg::qos_mode != MEM_QOS_NONE) by_qos(read_queue, candidates);
      if (candidates.size() > 0) begin
        pick = candidates[tb_rng::range(0, candidates.size()-1)];
        read_active = read_queue[pick].pop_front();
        read_busy = 1;
      end
    end
    if (read_busy && !tb_mem_cfg::gap()) begin
      o_rvalid <= 1;
      o_rid <= ID_W'(read_active.id);
      o_rdata <= tb_memory::get_line((read_active.addr >> 5) + 64'(read_beat));
      o_rresp <= read_active.resp;
      o_rlast <= (read_beat + 1 == read_active.beats);
    end else begin
      o_rvalid <= 0;
    end
  endtask

  task automatic serve_write();
    burst_t b;
    burst_t head;
    int candidates[$];
    int pick;

    // Data never leads its address
    if (i_wvalid && aw_queue.size() == 0) tb_run::fail("W beat presented before its AW");

    if (i_wvalid && o_wready && aw_queue.size() > 0) begin
      head = aw_queue[0];
      if (i_wstrb == 0) tb_run::fail($sformatf("W beat without strobes to 0x%010h", head.addr));
      if (i_wlast != (write_beat + 1 == head.beats))
        tb_run::fail($sformatf(
                     "WLAST %0d on beat %0d of a %0d-beat burst to 0x%010h",
                     i_wlast,
                     write_beat,
                     head.beats,
                     head.addr
                     ));
      tb_scoreboard::on_write(head.id, head.addr + 64'(write_beat * 32), i_wdata, i_wstrb,
                              head.user, head.prot, i_cycle);
      if (head.resp == RESP_OKAY)
        tb_memory::put_line((head.addr >> 5) + 64'(write_beat), i_wdata, i_wstrb);
      if (write_beat + 1 == head.beats) begin
        head.due = i_cycle + 64'(tb_mem_cfg::write_latency()) + 64'(tb_mem_cfg::write_extra(head.addr));
        b_queue[head.id].push_back(head);
        void'(aw_queue.pop_front());
        write_beat = 0;
      end else begin
        write_beat++;
      end
    end

    // Address
    if (i_awvalid && o_awready) begin
      check_burst("AW", int'(i_awid), 64'(i_awaddr), int'(i_awlen), int'(i_awsize), int'(i_awburst),
                  int'(i_awcache), QUEUES - 1);
      b.addr = 64'(i_awaddr);
      b.beats = int'(i_awlen) + 1;
      b.id = int'(i_awid);
      b.resp = tb_memory::error_for(b.addr, b.beats * 32, 1);
      b.user = i_awuser;
      b.prot = i_awprot;
      b.qos = int'(i_awqos);
      tb_scoreboard::on_aw(b.id, b.addr, b.beats, i_cycle);
      aw_queue.push_back(b);
      outstanding_writes++;
      if (outstanding_writes > MAX_WRITES)
        tb_run::fail($sformatf("%0d write bursts outstanding", outstanding_writes));
    end

    // Response
    if (o_bvalid && i_bready) begin
      if (o_bresp != RESP_OKAY)
        tb_scoreboard::on_write_error(int'(o_bid), b_active.addr, b_active.beats, i_cycle);
      tb_scoreboard::on_b(int'(o_bid), i_cycle);
      o_bvalid <= 0;
      outstanding_writes--;
    end else if (o_bvalid) begin
      return;
    end
    if (tb_mem_cfg::gap()) return;
    for (int i = 0; i < IDS; i++)
      if (b_queue[i].size() > 0 && b_queue[i][0].due <= i_cycle) candidates.push_back(i);
    if (tb_mem_cfg::qos_mode != MEM_QOS_NONE) by_qos(b_queue, candidates);
    if (candidates.size() > 0) begin
      pick = candidates[tb_rng::range(0, candidates.size()-1)];
      head = b_queue[pick].pop_front();
      b_active = head;
      o_bvalid <= 1;
      o_bid <= ID_W'(head.id);
      o_bresp <= head.resp;
    end
  endtask

endmodule
