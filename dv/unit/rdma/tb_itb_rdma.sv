// Unit testbench of itb_rdma against a reordering AXI read memory
module tb_itb_rdma;
  import itb_pkg::*;

  localparam int unsigned SID_W = 16;
  localparam int unsigned BUFFERS = 5;
  localparam int unsigned IDS = BUFFERS + 1;
  localparam logic [ADDR_W-1:0] SLVERR_BASE = 40'h00_4000_0000;
  localparam logic [ADDR_W-1:0] DECERR_BASE = 40'h00_8000_0000;
  localparam logic [ADDR_W-1:0] ERR_SPAN = 40'h4000;
  localparam int unsigned MAX_REPORTS = 20;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // Device under test
  itb_qcfg_t       [  QUEUES-1:0] qcfg;
  logic                           dreq_valid;
  logic                           dreq_ready;
  itb_dreq_t                      dreq;
  logic                           dbeat_valid;
  itb_dbeat_t                     dbeat;
  logic                           rdseg_valid;
  logic                           rdseg_ready;
  itb_rdseg_t                     rdseg;
  logic            [ BUFFERS-1:0] rbeat_valid;
  logic            [ BUFFERS-1:0] rbeat_ready;
  itb_rbeat_t      [ BUFFERS-1:0] rbeat;
  logic                           rd_err_valid;
  itb_buserr_t                    rd_err;
  logic                           rd_bytes_valid;
  itb_bytes_t                     rd_bytes;
  logic                           arvalid;
  logic                           arready;
  logic            [AXI_ID_W-1:0] arid;
  logic            [  ADDR_W-1:0] araddr;
  logic            [         7:0] arlen;
  logic            [         2:0] arsize;
  logic            [         1:0] arburst;
  logic            [  PROT_W-1:0] arprot;
  logic            [         3:0] arcache;
  logic            [   SID_W-1:0] aruser;
  logic                           rvalid;
  logic                           rready;
  logic            [AXI_ID_W-1:0] rid;
  logic            [  BEAT_W-1:0] rdata;
  logic            [         1:0] rresp;
  logic                           rlast;
  itb_qos_t        [  QUEUES-1:0] qos_value;
  logic            [  QUEUES-1:0] id0_wait;
  logic                           desc_charge_valid;
  itb_bus_charge_t                desc_charge;
  logic            [   QOS_W-1:0] arqos;

  itb_rdma #(
      .SID_W(SID_W)
  ) u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_qcfg             (qcfg),
      .i_qos_value        (qos_value),
      .i_id0_wait         (id0_wait),
      .i_dreq_valid       (dreq_valid),
      .o_dreq_ready       (dreq_ready),
      .i_dreq             (dreq),
      .o_dbeat_valid      (dbeat_valid),
      .o_dbeat            (dbeat),
      .i_rdseg_valid      (rdseg_valid),
      .o_rdseg_ready      (rdseg_ready),
      .i_rdseg            (rdseg),
      .o_rbeat_valid      (rbeat_valid),
      .i_rbeat_ready      (rbeat_ready),
      .o_rbeat            (rbeat),
      .o_rd_err_valid     (rd_err_valid),
      .o_rd_err           (rd_err),
      .o_rd_bytes_valid   (rd_bytes_valid),
      .o_rd_bytes         (rd_bytes),
      .o_desc_charge_valid(desc_charge_valid),
      .o_desc_charge      (desc_charge),
      .o_rd_arvalid       (arvalid),
      .i_rd_arready       (arready),
      .o_rd_arid          (arid),
      .o_rd_araddr        (araddr),
      .o_rd_arlen         (arlen),
      .o_rd_arsize        (arsize),
      .o_rd_arburst       (arburst),
      .o_rd_arprot        (arprot),
      .o_rd_arcache       (arcache),
      .o_rd_aruser        (aruser),
      .o_rd_arqos         (arqos),
      .i_rd_rvalid        (rvalid),
      .o_rd_rready        (rready),
      .i_rd_rid           (rid),
      .i_rd_rdata         (rdata),
      .i_rd_rresp         (rresp),
      .i_rd_rlast         (rlast)
  );

  // Expected traffic
  typedef struct {
    logic [ADDR_W-1:0] addr;
    logic [1:0]        len;
    itb_tag_t          tag;
    itb_sid_t          sid;
    itb_prot_t         prot;
    bit                last;
  } burst_t;

  typedef struct {
    logic [ADDR_W-1:0] addr;
    int unsigned       len;
    int unsigned       sent;
    longint unsigned   ready_at;
    itb_tag_t          tag;
    bit                err_seen;
  } mem_burst_t;

  typedef struct {
    logic [ADDR_W-1:0] addr;
    bit                last;
  } beat_t;

  burst_t                         expect_ar                 [    IDS] [     $];
  beat_t                          expect_beat               [BUFFERS] [     $];
  beat_t                          expect_dbeat              [      $];
  itb_buserr_t                    expect_err                [      $];
  mem_burst_t                     memory                    [    IDS] [     $];

  // Settings of the running phase
  int unsigned                    lat_min = 50;
  int unsigned                    lat_max = 400;
  int unsigned                    arready_pct = 85;
  int unsigned                    rgap_pct = 15;
  int unsigned                    pop_pct = 70;
  int unsigned                    stall_per_mille = 2;
  int unsigned                    seg_pct = 60;
  int unsigned                    dreq_pct = 3;
  int unsigned                    err_pct = 6;
  int unsigned                    seg_mode = 0;
  bit                             generate_on = 1'b0;
  bit                             trace = 1'b0;

  // Queue settings
  itb_sid_t                       queue_sid                 [ QUEUES];
  itb_prot_t                      queue_prot                [ QUEUES];
  int unsigned                    queue_cap                 [ QUEUES];

  // Counters and results
  longint unsigned                cycle = 0;
  int unsigned                    errors = 0;
  int unsigned                    outstanding = 0;
  int unsigned                    outstanding_pipe = 0;
  int unsigned                    outstanding_queue         [ QUEUES];
  int unsigned                    max_outstanding = 0;
  int unsigned                    max_outstanding_desc = 0;
  int unsigned                    desc_outstanding = 0;
  int unsigned                    max_queue_seen            [ QUEUES];
  longint unsigned                bytes_expected            [ QUEUES];
  longint unsigned                bytes_reported            [ QUEUES];
  int unsigned                    errors_expected = 0;
  int unsigned                    errors_reported = 0;
  int unsigned                    desc_errors = 0;
  int unsigned                    segments_sent = 0;
  int unsigned                    dreqs_sent = 0;
  int unsigned                    ar_count = 0;
  int unsigned                    r_count = 0;
  int unsigned                    pop_count                 [BUFFERS];
  int unsigned                    beats_checked = 0;
  int unsigned                    stall_left                [BUFFERS];
  int unsigned                    ar_stall_left = 0;
  logic                           ar_hold = 1'b0;
  logic            [AXI_ID_W-1:0] ar_hold_id;
  logic            [  ADDR_W-1:0] ar_hold_addr;
  logic            [         7:0] ar_hold_len;
  logic            [   QOS_W-1:0] ar_hold_qos;

  // QoS model. A burst first presented in cycle m was chosen in cycle m - 1 and
  // carries the higher of its queue's value and its ID's inherited value of that
  // cycle. The inherited value of cycle n is the highest value of cycle n - 1 among
  // the queues waiting on the ID in cycle n - 1: segments (or descriptor requests)
  // taken before that cycle whose last burst was not chosen before it, and for ID 0
  // also the queues flagged on id0_wait.
  int unsigned                    qos_wait                  [    IDS] [QUEUES];
  int unsigned                    qos_taken_now             [    IDS] [QUEUES];
  itb_qos_t                       qos_value_prev            [ QUEUES];
  itb_qos_t                       qos_inherit               [    IDS];
  itb_qos_t                       qos_inherit_prev          [    IDS];
  bit                             arvalid_prev = 1'b0;
  bit                             ar_fire_prev = 1'b0;
  int unsigned                    qos_change_per_mille = 20;
  int unsigned                    qos_high_pct = 25;
  int unsigned                    qos_checked = 0;
  int unsigned                    qos_raised = 0;
  int unsigned                    qos_raised_id0 = 0;
  int unsigned                    qos_own = 0;
  int unsigned                    charges_checked = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  // Memory contents: a pattern derived from the address of every 32-bit word
  function automatic logic [BEAT_W-1:0] pattern(logic [ADDR_W-1:0] beat_addr);
    logic [BEAT_W-1:0] data;
    for (int word = 0; word < 8; word++) begin
      logic [31:0] low;
      low = beat_addr[31:0] + 32'(4 * word);
      data[32*word+:32] = low ^ {beat_addr[39:32], ~beat_addr[39:32], 16'hC3A5};
    end
    return data;
  endfunction

  function automatic logic [1:0] resp_at(logic [ADDR_W-1:0] beat_addr);
    if (beat_addr >= SLVERR_BASE && beat_addr < SLVERR_BASE + ERR_SPAN) return RESP_SLVERR;
    if (beat_addr >= DECERR_BASE && beat_addr < DECERR_BASE + ERR_SPAN) return RESP_DECERR;
    return RESP_OKAY;
  endfunction

  function automatic int unsigned pick(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  // Random source address: mostly low memory, sometimes high, sometimes in an error range
  function automatic logic [ADDR_W-1:0] random_addr();
    logic [ADDR_W-1:0] addr;
    if (chance(err_pct)) begin
      addr = (chance(50) ? SLVERR_BASE : DECERR_BASE) + ADDR_W'($urandom % (ERR_SPAN + 'h2000)) -
          ADDR_W'('h1000);
    end else if (chance(10)) begin
      addr = {8'($urandom_range(1, 255)), 32'($urandom)};
      addr[39:30] = (addr[39:30] == '1) ? 10'h3FE : addr[39:30];
    end else begin
      addr = {8'h0, 2'b00, 30'($urandom)};
    end
    return addr;
  endfunction

  // Independent split of a segment into bursts at 128-byte lines
  function automatic void expect_segment(itb_rdseg_t seg);
    int unsigned              buffer;
    logic        [ADDR_W-1:0] first;
    logic        [ADDR_W-1:0] stop;
    logic        [ADDR_W-1:0] addr;
    buffer = int'(seg.stream) - 1;
    first  = {seg.addr[ADDR_W-1:5], 5'b0};
    stop   = seg.addr + ADDR_W'(seg.bytes);
    stop   = (stop + 31) & ~ADDR_W'(31);
    addr   = first;
    while (addr < stop) begin
      logic   [ADDR_W-1:0] line_end;
      logic   [ADDR_W-1:0] burst_end;
      burst_t              burst;
      line_end   = (addr & ~ADDR_W'(127)) + 128;
      burst_end  = (line_end < stop) ? line_end : stop;
      burst.addr = addr;
      burst.len  = 2'((burst_end - addr) / 32 - 1);
      burst.tag  = seg.tag;
      burst.sid  = seg.sid;
      burst.prot = seg.prot;
      burst.last = burst_end == stop;
      expect_ar[buffer+1].push_back(burst);
      addr = burst_end;
    end
    for (addr = first; addr < stop; addr += 32) begin
      beat_t beat;
      beat.addr = addr;
      beat.last = 1'b0;
      expect_beat[buffer].push_back(beat);
    end
  endfunction

  function automatic itb_rdseg_t random_segment();
    itb_rdseg_t  seg;
    int unsigned queue;
    int unsigned size_class;
    queue = pick(0, QUEUES - 1);
    seg.stream = itb_stream_e'(pick(1, BUFFERS));
    seg.tag = '{queue: itb_queue_t'(queue), parity: 1'($urandom)};
    seg.sid = queue_sid[queue];
    seg.prot = queue_prot[queue];
    case (seg_mode)
      // One-beat segments, for the AR rate
      1: begin
        seg.addr  = {8'h0, 2'b00, 30'($urandom)};
        seg.bytes = ROWBYTES_W'(pick(1, 32 - int'(seg.addr[4:0])));
      end
      // Whole aligned 4 KB rows on stream 1, for the R rate
      2: begin
        seg.stream = STR_P1_Y;
        seg.addr   = {8'h0, 2'b00, 18'($urandom), 12'h000};
        seg.bytes  = 13'd4096;
      end
      // Long rows on three streams at once, for the grant latency
      4: begin
        seg.stream = itb_stream_e'(pick(1, 3));
        seg.addr   = {8'h0, 2'b00, 30'($urandom)};
        seg.bytes  = ROWBYTES_W'(pick(1024, 4096));
      end
      // Long rows on the plane 0 streams only, to fill their 16 KB rings
      3: begin
        seg.stream = chance(50) ? STR_P1_Y : STR_P2_Y;
        seg.addr   = random_addr();
        seg.bytes  = ROWBYTES_W'(pick(1024, 4096));
      end
      default: begin
        seg.addr   = random_addr();
        size_class = pick(0, 9);
        if (size_class < 5) seg.bytes = ROWBYTES_W'(pick(1, 128));
        else if (size_class < 8) seg.bytes = ROWBYTES_W'(pick(129, 1024));
        else seg.bytes = ROWBYTES_W'(pick(1025, 4096));
      end
    endcase
    return seg;
  endfunction

  function automatic itb_dreq_t random_dreq();
    itb_dreq_t   request;
    int unsigned queue;
    int unsigned first_beat;
    queue = pick(0, QUEUES - 1);
    request.queue = itb_queue_t'(queue);
    request.addr = {random_addr()} & ~ADDR_W'(31);
    first_beat = int'(request.addr[6:5]);
    request.len = 2'(pick(0, 3 - first_beat));
    request.sid = queue_sid[queue];
    request.prot = queue_prot[queue];
    return request;
  endfunction

  function automatic void expect_dreq(itb_dreq_t request);
    burst_t burst;
    burst.addr = request.addr;
    burst.len  = request.len;
    burst.tag  = '{queue: request.queue, parity: 1'b0};
    burst.sid  = request.sid;
    burst.prot = request.prot;
    burst.last = 1'b1;
    expect_ar[0].push_back(burst);
    for (int beat = 0; beat <= int'(request.len); beat++) begin
      beat_t entry;
      entry.addr = request.addr + ADDR_W'(32 * beat);
      entry.last = (beat == int'(request.len));
      expect_dbeat.push_back(entry);
    end
  endfunction

  function automatic itb_qos_t random_qos();
    return chance(qos_high_pct) ? itb_qos_t'($urandom) : itb_qos_t'(pick(0, 3));
  endfunction

  function automatic void clear_qos_model();
    for (int id = 0; id < IDS; id++) begin
      for (int q = 0; q < QUEUES; q++) begin
        qos_wait[id][q] = 0;
        qos_taken_now[id][q] = 0;
      end
      qos_inherit[id] = '0;
      qos_inherit_prev[id] = '0;
    end
  endfunction

  // End of cycle m: check a burst first presented in m, then move the waiting sets
  // from cycle m - 1 to m and form the inherited values of cycle m + 1
  function automatic void step_qos_model();
    bit presented;
    presented = arvalid && (!arvalid_prev || ar_fire_prev);
    if (presented && int'(arid) < IDS && expect_ar[arid].size() != 0) begin
      burst_t      burst;
      int unsigned queue;
      itb_qos_t    expected;
      burst = expect_ar[arid][0];
      queue = int'(burst.tag.queue);
      expected = qos_value_prev[queue];
      if (qos_inherit_prev[arid] > expected) begin
        expected = qos_inherit_prev[arid];
        qos_raised++;
        if (arid == 0) qos_raised_id0++;
      end else begin
        qos_own++;
      end
      qos_checked++;
      if (arqos != expected) begin
        fail($sformatf(
             "ARQOS %0d on id %0d addr %h of queue %0d, expected %0d",
             arqos,
             arid,
             araddr,
             queue,
             expected
             ));
      end
      if (burst.last) begin
        if (qos_wait[arid][queue] == 0) begin
          fail($sformatf("burst of queue %0d on id %0d chosen with no segment waiting", queue, arid
               ));
        end else begin
          qos_wait[arid][queue]--;
        end
      end
    end
    for (int id = 0; id < IDS; id++) begin
      itb_qos_t highest;
      highest = '0;
      for (int q = 0; q < QUEUES; q++) begin
        qos_wait[id][q] += qos_taken_now[id][q];
        qos_taken_now[id][q] = 0;
        if ((qos_wait[id][q] != 0 || (id == 0 && id0_wait[q])) && qos_value[q] > highest) begin
          highest = qos_value[q];
        end
      end
      qos_inherit_prev[id] = qos_inherit[id];
      qos_inherit[id] = highest;
    end
    for (int q = 0; q < QUEUES; q++) qos_value_prev[q] = qos_value[q];
  endfunction

  function automatic void clear_model();
    clear_qos_model();
    for (int id = 0; id < IDS; id++) begin
      expect_ar[id].delete();
      memory[id].delete();
    end
    for (int buffer = 0; buffer < BUFFERS; buffer++) begin
      expect_beat[buffer].delete();
      stall_left[buffer] = 0;
    end
    ar_stall_left = 0;
    expect_dbeat.delete();
    // Reports still inside the design are lost with the reset
    errors_expected -= expect_err.size();
    expect_err.delete();
    outstanding = 0;
    outstanding_pipe = 0;
    desc_outstanding = 0;
    for (int q = 0; q < QUEUES; q++) begin
      outstanding_queue[q] = 0;
      bytes_expected[q] = 0;
      bytes_reported[q] = 0;
    end
  endfunction

  // Coverage of the limits
  int unsigned ring_full_cycles        [BUFFERS];
  int unsigned tracker_full_cycles = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int buffer = 0; buffer < BUFFERS; buffer++) begin
        if (u_dut.burst_valid[buffer] && !u_dut.burst_room[buffer]) ring_full_cycles[buffer]++;
      end
      if (32'(u_dut.free_count) <= RD_ENTRIES_DESC) tracker_full_cycles++;
    end
  end

  // Grant latency: while a stream keeps requesting, each other stream is granted
  // at most once before it, so no stream waits for more than BUFFERS - 1 grants
  int unsigned passed_over     [BUFFERS];
  int unsigned most_passed_over[BUFFERS];
  int unsigned stream_grants   [BUFFERS];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int buffer = 0; buffer < BUFFERS; buffer++) passed_over[buffer] = 0;
    end else begin
      for (int buffer = 0; buffer < BUFFERS; buffer++) begin
        if (u_dut.grant_pipe[buffer]) stream_grants[buffer]++;
        if (!u_dut.pipe_request[buffer] || u_dut.grant_pipe[buffer]) begin
          passed_over[buffer] = 0;
        end else if (u_dut.grant_pipe != '0) begin
          passed_over[buffer]++;
          if (passed_over[buffer] > most_passed_over[buffer]) begin
            most_passed_over[buffer] = passed_over[buffer];
          end
          if (passed_over[buffer] == BUFFERS) begin
            fail($sformatf(
                 "stream %0d requesting through %0d grants of other streams", buffer + 1, BUFFERS));
          end
        end
      end
    end
  end

  function automatic bit limits_covered();
    bit covered;
    covered = tracker_full_cycles != 0;
    for (int buffer = 0; buffer < BUFFERS; buffer++) begin
      $display("stream %0d: ring full with a burst waiting for %0d cycles", buffer + 1,
               ring_full_cycles[buffer]);
      covered &= ring_full_cycles[buffer] != 0;
    end
    for (int q = 0; q < QUEUES; q++) begin
      if (queue_cap[q] < RDCAP_DEFAULT) begin
        $display("queue %0d: cap %0d, most outstanding %0d", q, queue_cap[q], max_queue_seen[q]);
        covered &= max_queue_seen[q] == queue_cap[q];
      end
    end
    $display("tracker at its stream 0 reserve for %0d cycles", tracker_full_cycles);
    return covered;
  endfunction

  // Reset quiet check, and requests held across reset taken in the first cycle after it
  logic rst_n_q = 1'b0;

  always @(posedge clk) begin
    rst_n_q <= rst_n;
    if (rst_n && !rst_n_q && cycle > 1) begin
      if ((rdseg_valid && !rdseg_ready) || (dreq_valid && !dreq_ready)) begin
        fail("request not taken in the first cycle after reset");
      end
    end
    if (!rst_n) begin
      if (arvalid || rready || dreq_ready || rdseg_ready || dbeat_valid || (rbeat_valid != '0) ||
          rd_err_valid || rd_bytes_valid) begin
        fail("valid or ready output high during reset");
      end
    end else if (!rready) begin
      fail("RREADY low outside reset");
    end
  end

  // Cycle model: memory, generators, sinks and checks
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      clear_model();
      ar_hold <= 1'b0;
      arvalid_prev <= 1'b0;
      ar_fire_prev <= 1'b0;
      rvalid <= 1'b0;
      arready <= 1'b0;
      rbeat_ready <= '0;
    end else begin
      // AR channel
      if (ar_hold && !(arvalid && arid == ar_hold_id && araddr == ar_hold_addr &&
                       arlen == ar_hold_len && arqos == ar_hold_qos)) begin
        fail("AR changed under back-pressure");
      end
      ar_hold <= arvalid && !arready;
      ar_hold_id <= arid;
      ar_hold_addr <= araddr;
      ar_hold_len <= arlen;
      ar_hold_qos <= arqos;

      // QoS of each burst, and the charge of every ID 0 handshake
      step_qos_model();
      if (desc_charge_valid != (arvalid && arready && arid == 0)) begin
        fail($sformatf(
             "descriptor charge valid %0d at AR valid %0d ready %0d id %0d",
             desc_charge_valid,
             arvalid,
             arready,
             arid
             ));
      end else if (desc_charge_valid && expect_ar[0].size() != 0) begin
        if (desc_charge.queue != expect_ar[0][0].tag.queue ||
            int'(desc_charge.bytes) != 32 * (int'(arlen) + 1)) begin
          fail($sformatf(
               "descriptor charge queue %0d bytes %0d, expected %0d and %0d",
               desc_charge.queue,
               desc_charge.bytes,
               expect_ar[0][0].tag.queue,
               32 * (int'(arlen) + 1)
               ));
        end
        charges_checked++;
      end
      arvalid_prev <= arvalid;
      ar_fire_prev <= arvalid && arready;

      // QoS values and ID 0 waiting queues, changing now and then
      for (int q = 0; q < QUEUES; q++) begin
        if (($urandom % 1000) < qos_change_per_mille) qos_value[q] <= random_qos();
        if (($urandom % 1000) < qos_change_per_mille) id0_wait[q] <= chance(20);
      end

      if (arvalid && arready) begin
        int unsigned id;
        burst_t      burst;
        mem_burst_t  entry;
        int unsigned queue;
        id = int'(arid);
        ar_count++;
        if (trace) $display("%0d AR id %0d addr %h len %0d", cycle, id, araddr, arlen);
        if (arlen > 3 || araddr[4:0] != 0 || int'(araddr[6:5]) + int'(arlen) > 3 ||
            arsize != 3'd5 || arburst != 2'b01 || arcache != 4'b0011) begin
          fail($sformatf("AR rule broken: id %0d addr %h len %0d", id, araddr, arlen));
        end
        if (id >= IDS || expect_ar[id].size() == 0) begin
          fail($sformatf("unexpected AR id %0d addr %h", id, araddr));
        end else begin
          burst = expect_ar[id].pop_front();
          if (araddr != burst.addr || arlen != 8'(burst.len) || aruser != burst.sid[SID_W-1:0] ||
              arprot != burst.prot) begin
            fail($sformatf(
                 "AR id %0d got addr %h len %0d user %h prot %0d, expected %h %0d %h %0d",
                 id,
                 araddr,
                 arlen,
                 aruser,
                 arprot,
                 burst.addr,
                 burst.len,
                 burst.sid,
                 burst.prot
                 ));
          end
          queue = int'(burst.tag.queue);
          outstanding++;
          if (id != 0) outstanding_pipe++;
          else desc_outstanding++;
          outstanding_queue[queue]++;
          if (outstanding > max_outstanding) max_outstanding = outstanding;
          if (desc_outstanding > max_outstanding_desc) max_outstanding_desc = desc_outstanding;
          if (outstanding_queue[queue] > max_queue_seen[queue]) begin
            max_queue_seen[queue] = outstanding_queue[queue];
          end
          if (outstanding > RD_ENTRIES) fail("more than 96 bursts outstanding");
          if (outstanding_pipe > RD_ENTRIES - RD_ENTRIES_DESC) begin
            fail("pipe streams hold a descriptor entry");
          end
          if (outstanding_queue[queue] > queue_cap[queue]) begin
            fail($sformatf("queue %0d over its cap of %0d", queue, queue_cap[queue]));
          end
          entry.addr = burst.addr;
          entry.len = int'(burst.len);
          entry.sent = 0;
          entry.ready_at = cycle + longint'(pick(lat_min, lat_max));
          entry.tag = burst.tag;
          entry.err_seen = 1'b0;
          memory[id].push_back(entry);
        end
      end
      if (ar_stall_left != 0) begin
        ar_stall_left--;
        arready <= 1'b0;
      end else if (($urandom % 1000) < stall_per_mille) begin
        ar_stall_left = pick(20, 300);
        arready <= 1'b0;
      end else begin
        arready <= chance(arready_pct);
      end

      // R channel: RREADY is required to be high, so a driven beat is taken at the next edge
      if (rvalid) r_count++;
      if (!chance(rgap_pct)) begin
        int unsigned candidates[$];
        candidates.delete();
        for (int id = 0; id < IDS; id++) begin
          if (memory[id].size() != 0 && memory[id][0].ready_at <= cycle) candidates.push_back(id);
        end
        if (candidates.size() != 0) begin
          int unsigned              id;
          logic        [ADDR_W-1:0] beat_addr;
          logic        [       1:0] resp;
          int unsigned              queue;
          id = candidates[$urandom%candidates.size()];
          beat_addr = memory[id][0].addr + ADDR_W'(32 * memory[id][0].sent);
          resp = resp_at(beat_addr);
          queue = int'(memory[id][0].tag.queue);
          rvalid <= 1'b1;
          if (trace)
            $display(
                "%0d R id %0d addr %h last %0d",
                cycle,
                id,
                beat_addr,
                memory[id][0].sent == memory[id][0].len
            );
          rid   <= AXI_ID_W'(id);
          rdata <= pattern(beat_addr);
          rresp <= resp;
          rlast <= (memory[id][0].sent == memory[id][0].len);
          bytes_expected[queue] += 32;
          // itb_desc takes an ID 0 error from the descriptor beat, so only surface
          // bursts are reported
          if (resp != RESP_OKAY && id == 0) desc_errors++;
          if (resp != RESP_OKAY && id != 0 && !memory[id][0].err_seen) begin
            itb_buserr_t report;
            report.tag  = memory[id][0].tag;
            report.resp = resp;
            report.addr = memory[id][0].addr;
            expect_err.push_back(report);
            memory[id][0].err_seen = 1'b1;
            errors_expected++;
          end
          if (memory[id][0].sent == memory[id][0].len) begin
            memory[id].delete(0);
            outstanding--;
            if (id != 0) outstanding_pipe--;
            else desc_outstanding--;
            outstanding_queue[queue]--;
          end else begin
            memory[id][0].sent++;
          end
        end else begin
          rvalid <= 1'b0;
        end
      end else begin
        rvalid <= 1'b0;
      end

      // Descriptor data
      if (dbeat_valid) begin
        if (expect_dbeat.size() == 0) begin
          fail("unexpected descriptor beat");
        end else begin
          beat_t beat;
          beat = expect_dbeat.pop_front();
          if (dbeat.data != pattern(
                  beat.addr
              ) || dbeat.resp != resp_at(
                  beat.addr
              ) || dbeat.last != beat.last) begin
            fail(
                $sformatf(
                "descriptor beat at %h wrong (resp %0d last %0d)", beat.addr, dbeat.resp, dbeat.last
                ));
          end
          beats_checked++;
        end
      end

      // Pipe beats
      for (int buffer = 0; buffer < BUFFERS; buffer++) begin
        if (rbeat_valid[buffer] && rbeat_ready[buffer]) begin
          pop_count[buffer]++;
          if (expect_beat[buffer].size() == 0) begin
            fail($sformatf("unexpected beat on stream %0d", buffer + 1));
          end else begin
            beat_t beat;
            beat = expect_beat[buffer].pop_front();
            if (rbeat[buffer].data != pattern(
                    beat.addr
                ) || rbeat[buffer].err != (resp_at(
                    beat.addr
                ) != RESP_OKAY)) begin
              fail($sformatf(
                   "stream %0d beat at %h wrong (err %0d)", buffer + 1, beat.addr, rbeat[buffer].err
                   ));
            end
            beats_checked++;
          end
        end
        if (stall_left[buffer] != 0) begin
          stall_left[buffer]--;
          rbeat_ready[buffer] <= 1'b0;
        end else if (($urandom % 1000) < stall_per_mille) begin
          stall_left[buffer] = pick(100, 6000);
          rbeat_ready[buffer] <= 1'b0;
        end else begin
          rbeat_ready[buffer] <= chance(pop_pct);
        end
      end

      // Error and byte reports
      if (rd_err_valid) begin
        errors_reported++;
        if (expect_err.size() == 0) begin
          fail("unexpected error report");
        end else begin
          itb_buserr_t report;
          report = expect_err.pop_front();
          if (rd_err != report) begin
            fail($sformatf("error report %p, expected %p", rd_err, report));
          end
        end
      end
      if (rd_bytes_valid) bytes_reported[rd_bytes.queue] += longint'(rd_bytes.bytes);
    end

    // Requests are offered in reset too, to be taken in the first cycle after it
    if (rst_n && rdseg_valid && rdseg_ready) begin
      expect_segment(rdseg);
      segments_sent++;
      qos_taken_now[int'(rdseg.stream)][int'(rdseg.tag.queue)]++;
    end
    if (!rdseg_valid || (rst_n && rdseg_ready)) begin
      if (generate_on && chance(seg_pct)) begin
        rdseg_valid <= 1'b1;
        rdseg <= random_segment();
      end else begin
        rdseg_valid <= 1'b0;
      end
    end
    if (rst_n && dreq_valid && dreq_ready) begin
      expect_dreq(dreq);
      dreqs_sent++;
      qos_taken_now[0][int'(dreq.queue)]++;
    end
    if (!dreq_valid || (rst_n && dreq_ready)) begin
      if (generate_on && chance(dreq_pct)) begin
        dreq_valid <= 1'b1;
        dreq <= random_dreq();
      end else begin
        dreq_valid <= 1'b0;
      end
    end
  end

  // Phases
  function automatic bit drained();
    if (rdseg_valid || dreq_valid || rvalid || outstanding != 0) return 1'b0;
    for (int buffer = 0; buffer < BUFFERS; buffer++) begin
      if (expect_beat[buffer].size() != 0) return 1'b0;
    end
    return expect_dbeat.size() == 0 && expect_err.size() == 0;
  endfunction

  task automatic drain(int unsigned limit);
    generate_on = 1'b0;
    pop_pct = 100;
    stall_per_mille = 0;
    for (int wait_cycles = 0; wait_cycles < limit; wait_cycles++) begin
      @(posedge clk);
      if (drained()) break;
    end
    repeat (20) @(posedge clk);
    if (!drained()) fail("traffic did not drain");
  endtask

  task automatic check_bytes(string phase);
    for (int q = 0; q < QUEUES; q++) begin
      if (bytes_reported[q] != bytes_expected[q]) begin
        fail($sformatf(
             "%s: queue %0d byte count %0d, expected %0d",
             phase,
             q,
             bytes_reported[q],
             bytes_expected[q]
             ));
      end
    end
  endtask

  task automatic do_reset(int unsigned length);
    rst_n <= 1'b0;
    repeat (length) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic measure(string name, int unsigned window, int unsigned buffer);
    int unsigned ar_start;
    int unsigned r_start;
    int unsigned pop_start;
    ar_start  = ar_count;
    r_start   = r_count;
    pop_start = pop_count[buffer];
    repeat (window) @(posedge clk);
    $display(
        "RATE %s: AR %0.3f per cycle, R %0.3f beats per cycle, stream %0d pops %0.3f per cycle",
        name, real'(ar_count - ar_start) / window, real'(r_count - r_start) / window, buffer + 1,
        real'(pop_count[buffer] - pop_start) / window);
  endtask

  initial begin
    int unsigned seed;
    int unsigned segment_goal;
    bit          covered;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    if (!$value$plusargs("segments=%d", segment_goal)) segment_goal = 4000;
    void'($urandom(seed));
    $display("tb_itb_rdma: seed %0d, %0d segments", seed, segment_goal);

    // Queue settings: unique stream IDs, some low caps and one zero cap
    for (int q = 0; q < QUEUES; q++) begin
      queue_sid[q] = itb_sid_t'(32'hA500 + q * 32'h0111);
      queue_prot[q] = itb_prot_t'($urandom);
      qcfg[q] = '0;
      if (q == 3) qcfg[q].rd_cap = '0;
      else if (q % 3 == 0) qcfg[q].rd_cap = RDCAP_W'(pick(1, 8));
      else qcfg[q].rd_cap = RDCAP_W'(RDCAP_DEFAULT);
      queue_cap[q] = (qcfg[q].rd_cap == 0) ? 1 : int'(qcfg[q].rd_cap);
      qcfg[q].sid = queue_sid[q];
      qcfg[q].prot = queue_prot[q];
      max_queue_seen[q] = 0;
    end
    for (int buffer = 0; buffer < BUFFERS; buffer++) begin
      pop_count[buffer] = 0;
      ring_full_cycles[buffer] = 0;
    end
    rdseg_valid = 1'b0;
    dreq_valid = 1'b0;
    rvalid = 1'b0;
    arready = 1'b0;
    rbeat_ready = '0;
    for (int q = 0; q < QUEUES; q++) begin
      qos_value[q] = random_qos();
      qos_value_prev[q] = '0;
    end
    id0_wait = '0;

    // Random traffic with back-pressure, errors and full buffers
    generate_on = 1'b1;
    do_reset(10);
    wait (segments_sent >= segment_goal / 2);
    $display("phase random 1: %0d segments, %0d descriptor requests", segments_sent, dreqs_sent);

    // Reset in mid-traffic, with requests held across it
    @(posedge clk);
    $display("reset in mid-traffic at cycle %0d with %0d bursts outstanding", cycle, outstanding);
    if (outstanding == 0) fail("no traffic outstanding at the mid-traffic reset");
    do_reset(5);
    wait (segments_sent >= segment_goal);

    // Plane 0 rings full: slow pops on long rows of streams 1 and 3
    seg_mode = 3;
    pop_pct  = 5;
    wait (segments_sent >= segment_goal + 100);
    seg_mode = 0;
    drain(200000);
    check_bytes("random");
    $display("phase random 2: %0d segments, %0d descriptor requests, %0d beats checked",
             segments_sent, dreqs_sent, beats_checked);
    $display(
        "bus errors: %0d expected, %0d reported, %0d descriptor beats; most outstanding %0d, on stream 0 %0d",
        errors_expected, errors_reported, desc_errors, max_outstanding, max_outstanding_desc);
    covered = limits_covered();
    $display(
        "QoS: %0d bursts checked, %0d raised by inheritance (%0d on id 0), %0d at their own value",
        qos_checked, qos_raised, qos_raised_id0, qos_own);
    $display("descriptor charges checked: %0d", charges_checked);
    if (qos_raised == 0 || qos_raised_id0 == 0 || qos_own == 0 || charges_checked == 0) begin
      fail("inheritance, own values or descriptor charges not exercised");
    end

    // AR rate: one-beat segments on every stream, short latency, no back-pressure
    for (int q = 0; q < QUEUES; q++) begin
      qcfg[q].rd_cap = RDCAP_W'(RDCAP_DEFAULT);
      queue_cap[q]   = RDCAP_DEFAULT;
    end
    lat_min = 20;
    lat_max = 40;
    arready_pct = 100;
    rgap_pct = 0;
    pop_pct = 100;
    stall_per_mille = 0;
    seg_pct = 100;
    dreq_pct = 0;
    err_pct = 0;
    seg_mode = 1;
    generate_on = 1'b1;
    repeat (500) @(posedge clk);
    measure("one-beat bursts", 2000, 0);
    drain(20000);
    check_bytes("AR rate");

    // Three streams requesting together, every one granted within two others
    for (int buffer = 0; buffer < BUFFERS; buffer++) begin
      most_passed_over[buffer] = 0;
      stream_grants[buffer] = 0;
    end
    seg_mode = 4;
    generate_on = 1'b1;
    repeat (3000) @(posedge clk);
    generate_on = 1'b0;
    for (int buffer = 0; buffer < 3; buffer++) begin
      $display("three streams: stream %0d granted %0d times, at most %0d other grants first",
               buffer + 1, stream_grants[buffer], most_passed_over[buffer]);
      if (stream_grants[buffer] < 100) fail($sformatf("stream %0d starved", buffer + 1));
      if (most_passed_over[buffer] > 2) begin
        fail($sformatf(
             "stream %0d waited for %0d grants of two other streams",
             buffer + 1,
             most_passed_over[buffer]
             ));
      end
    end
    drain(20000);
    check_bytes("three streams");

    // R rate: aligned 4 KB rows on stream 1 at 200 cycles of latency
    lat_min = 200;
    lat_max = 200;
    seg_mode = 2;
    generate_on = 1'b1;
    repeat (1000) @(posedge clk);
    measure("4 KB rows at latency 200", 4000, 0);
    drain(20000);
    check_bytes("R rate");

    if (errors_reported != errors_expected || errors_expected == 0 || desc_errors == 0) begin
      fail("bus error reports do not match, or no descriptor beat had an error");
    end
    if (!covered) fail("a buffer, tracker or cap limit was never reached");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

  initial begin
    #20000000;
    $display("TEST FAILED (timeout)");
    $finish;
  end

endmodule
