// Top-level testbench of itb_top
`timescale 1ns / 1ps

module tb_itb_top;
  import tb_itb_pkg::*;
  import tb_itb_env_pkg::*;
  import tb_itb_tests_pkg::*;

  import "DPI-C" function void tb_sim_keep_running();
  import "DPI-C" function int tb_sim_error_count();

  logic clk;
  longint unsigned cycle = 0;

  tb_ctl_if ctl (.clk(clk));

  // Read port
  logic                  rd_arvalid;
  logic                  rd_arready;
  logic [      ID_W-1:0] rd_arid;
  logic [    ADDR_W-1:0] rd_araddr;
  logic [           7:0] rd_arlen;
  logic [           2:0] rd_arsize;
  logic [           1:0] rd_arburst;
  logic [    PROT_W-1:0] rd_arprot;
  logic [           3:0] rd_arcache;
  logic [     SID_W-1:0] rd_aruser;
  logic [           3:0] rd_arqos;
  logic                  rd_rvalid;
  logic                  rd_rready;
  logic [      ID_W-1:0] rd_rid;
  logic [    BEAT_W-1:0] rd_rdata;
  logic [           1:0] rd_rresp;
  logic                  rd_rlast;

  // Write port
  logic                  wr_awvalid;
  logic                  wr_awready;
  logic [      ID_W-1:0] wr_awid;
  logic [    ADDR_W-1:0] wr_awaddr;
  logic [           7:0] wr_awlen;
  logic [           2:0] wr_awsize;
  logic [           1:0] wr_awburst;
  logic [    PROT_W-1:0] wr_awprot;
  logic [           3:0] wr_awcache;
  logic [     SID_W-1:0] wr_awuser;
  logic [           3:0] wr_awqos;
  logic                  wr_wvalid;
  logic                  wr_wready;
  logic [    BEAT_W-1:0] wr_wdata;
  logic [BEAT_BYTES-1:0] wr_wstrb;
  logic                  wr_wlast;
  logic                  wr_bvalid;
  logic                  wr_bready;
  logic [      ID_W-1:0] wr_bid;
  logic [           1:0] wr_bresp;

  // Clock and cycle count
  initial clk = 1'b0;
  always #0.8333 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;
  assign ctl.cycle = cycle;

  itb_top #(
      .SID_W(SID_W)
  ) dut (
      .i_clk         (clk),
      .i_rst_n       (ctl.rst_n),
      .i_axil_awvalid(ctl.awvalid),
      .o_axil_awready(ctl.awready),
      .i_axil_awaddr (ctl.awaddr),
      .i_axil_awprot (ctl.awprot),
      .i_axil_wvalid (ctl.wvalid),
      .o_axil_wready (ctl.wready),
      .i_axil_wdata  (ctl.wdata),
      .i_axil_wstrb  (ctl.wstrb),
      .o_axil_bvalid (ctl.bvalid),
      .i_axil_bready (ctl.bready),
      .o_axil_bresp  (ctl.bresp),
      .i_axil_arvalid(ctl.arvalid),
      .o_axil_arready(ctl.arready),
      .i_axil_araddr (ctl.araddr),
      .i_axil_arprot (ctl.arprot),
      .o_axil_rvalid (ctl.rvalid),
      .i_axil_rready (ctl.rready),
      .o_axil_rdata  (ctl.rdata),
      .o_axil_rresp  (ctl.rresp),
      .o_rd_arvalid  (rd_arvalid),
      .i_rd_arready  (rd_arready),
      .o_rd_arid     (rd_arid),
      .o_rd_araddr   (rd_araddr),
      .o_rd_arlen    (rd_arlen),
      .o_rd_arsize   (rd_arsize),
      .o_rd_arburst  (rd_arburst),
      .o_rd_arprot   (rd_arprot),
      .o_rd_arcache  (rd_arcache),
      .o_rd_aruser   (rd_aruser),
      .o_rd_arqos    (rd_arqos),
      .i_rd_rvalid   (rd_rvalid),
      .o_rd_rready   (rd_rready),
      .i_rd_rid      (rd_rid),
      .i_rd_rdata    (rd_rdata),
      .i_rd_rresp    (rd_rresp),
      .i_rd_rlast    (rd_rlast),
      .o_wr_awvalid  (wr_awvalid),
      .i_wr_awready  (wr_awready),
      .o_wr_awid     (wr_awid),
      .o_wr_awaddr   (wr_awaddr),
      .o_wr_awlen    (wr_awlen),
      .o_wr_awsize   (wr_awsize),
      .o_wr_awburst  (wr_awburst),
      .o_wr_awprot   (wr_awprot),
      .o_wr_awcache  (wr_awcache),
      .o_wr_awuser   (wr_awuser),
      .o_wr_awqos    (wr_awqos),
      .o_wr_wvalid   (wr_wvalid),
      .i_wr_wready   (wr_wready),
      .o_wr_wdata    (wr_wdata),
      .o_wr_wstrb    (wr_wstrb),
      .o_wr_wlast    (wr_wlast),
      .i_wr_bvalid   (wr_bvalid),
      .o_wr_bready   (wr_bready),
      .i_wr_bid      (wr_bid),
      .i_wr_bresp    (wr_bresp),
      .o_irq         (ctl.irq)
  );

  tb_axi_mem memory (
      .i_clk    (clk),
      .i_rst_n  (ctl.rst_n),
      .i_cycle  (cycle),
      .i_arvalid(rd_arvalid),
      .o_arready(rd_arready),
      .i_arid   (rd_arid),
      .i_araddr (rd_araddr),
      .i_arlen  (rd_arlen),
      .i_arsize (rd_arsize),
      .i_arburst(rd_arburst),
      .i_arprot (rd_arprot),
      .i_arcache(rd_arcache),
      .i_aruser (rd_aruser),
      .i_arqos  (rd_arqos),
      .o_rvalid (rd_rvalid),
      .i_rready (rd_rready),
      .o_rid    (rd_rid),
      .o_rdata  (rd_rdata),
      .o_rresp  (rd_rresp),
      .o_rlast  (rd_rlast),
      .i_awvalid(wr_awvalid),
      .o_awready(wr_awready),
      .i_awid   (wr_awid),
      .i_awaddr (wr_awaddr),
      .i_awlen  (wr_awlen),
      .i_awsize (wr_awsize),
      .i_awburst(wr_awburst),
      .i_awprot (wr_awprot),
      .i_awcache(wr_awcache),
      .i_awuser (wr_awuser),
      .i_awqos  (wr_awqos),
      .i_wvalid (wr_wvalid),
      .o_wready (wr_wready),
      .i_wdata  (wr_wdata),
      .i_wstrb  (wr_wstrb),
      .i_wlast  (wr_wlast),
      .o_bvalid (wr_bvalid),
      .i_bready (wr_bready),
      .o_bid    (wr_bid),
      .o_bresp  (wr_bresp)
  );

  // QoS values of every burst against the bucket model
  tb_itb_qos_check qos_check (
      .i_clk         (clk),
      .i_rst_n       (ctl.rst_n),
      .i_cycle       (cycle),
      .i_qcfg        (dut.qcfg),
      .i_charge_valid(dut.charge_valid),
      .i_charge      (dut.charge),
      .i_rdseg_valid (dut.rdseg_valid),
      .i_rdseg_ready (dut.rdseg_ready),
      .i_rdseg       (dut.rdseg),
      .i_dreq_valid  (dut.dreq_valid),
      .i_dreq_ready  (dut.dreq_ready),
      .i_dreq        (dut.dreq),
      .i_id0_wait    (dut.id0_wait),
      .i_wbeat_valid (dut.wbeat_valid),
      .i_wbeat_ready (dut.wbeat_ready),
      .i_wbeat       (dut.wbeat),
      .i_arvalid     (rd_arvalid),
      .i_arready     (rd_arready),
      .i_arid        (rd_arid),
      .i_araddr      (rd_araddr),
      .i_arlen       (rd_arlen),
      .i_aruser      (rd_aruser),
      .i_arqos       (rd_arqos),
      .i_rvalid      (rd_rvalid),
      .i_rready      (rd_rready),
      .i_rid         (rd_rid),
      .i_rresp       (rd_rresp),
      .i_rlast       (rd_rlast),
      .i_awvalid     (wr_awvalid),
      .i_awready     (wr_awready),
      .i_awid        (wr_awid),
      .i_awaddr      (wr_awaddr),
      .i_awlen       (wr_awlen),
      .i_awqos       (wr_awqos),
      .i_bvalid      (wr_bvalid),
      .i_bready      (wr_bready),
      .i_bid         (wr_bid),
      .i_bresp       (wr_bresp),
      .i_axil_awvalid(ctl.awvalid),
      .i_axil_awready(ctl.awready),
      .i_axil_awaddr (ctl.awaddr),
      .i_axil_wvalid (ctl.wvalid),
      .i_axil_wready (ctl.wready),
      .i_axil_wdata  (ctl.wdata),
      .i_axil_wstrb  (ctl.wstrb),
      .i_axil_bvalid (ctl.bvalid),
      .i_axil_bready (ctl.bready)
  );

  // Probes of the abort and the completion record. A record enters the write buffer
  // in the first cycle that itb_wdma writes it, and the notice follows it.
  logic record_write;
  logic record_write_prev = 1'b0;
  itb_pkg::itb_queue_t record_queue;

`ifdef GL_ITB_WDMA
  // A synthesized write DMA has no record probe, which only the ABORT timing tests read
  assign record_write = 1'b0;
  assign record_queue = '0;
`else
  assign record_write = dut.u_wdma.rec_turn && dut.u_wdma.rec_valid;
  assign record_queue = dut.u_wdma.rec_tag.queue;
`endif

  initial begin
    for (int q = 0; q < QUEUES; q++) begin
      ctl.abort_cycle[q]     = 0;
      ctl.record_in_cycle[q] = 0;
      ctl.notice_cycle[q]    = 0;
    end
  end

  always @(posedge clk) begin
    record_write_prev <= record_write;
    for (int q = 0; q < QUEUES; q++) if (dut.sw_abort[q]) ctl.abort_cycle[q] <= cycle;
    if (record_write && !record_write_prev) ctl.record_in_cycle[record_queue] <= cycle;
    if (dut.record_valid) ctl.notice_cycle[dut.record_tag.queue] <= cycle;
  end

  // Check the register port and interrupts in reset from the second reset edge on,
  // because the flops hold their random initial values until the first one.
  logic reset_edge_seen = 1'b0;

  always @(posedge clk) begin
    reset_edge_seen <= !ctl.rst_n;
    if (!ctl.rst_n && reset_edge_seen) begin
      if (ctl.awready || ctl.wready || ctl.arready || ctl.bvalid || ctl.rvalid)
        tb_run::fail("AXI4-Lite ready or valid during reset");
      if (ctl.irq != 0) tb_run::fail("o_irq set during reset");
    end
  end

  // Register port responses hold until taken
  logic b_waiting = 1'b0;
  logic r_waiting = 1'b0;
  logic [1:0] b_held;
  logic [33:0] r_held;

  always @(posedge clk) begin
    if (!ctl.rst_n) begin
      b_waiting <= 0;
      r_waiting <= 0;
    end else begin
      if (b_waiting && (!ctl.bvalid || ctl.bresp != b_held))
        tb_run::fail("AXI4-Lite BVALID or BRESP changed before BREADY");
      if (r_waiting && (!ctl.rvalid || {ctl.rresp, ctl.rdata} != r_held))
        tb_run::fail("AXI4-Lite RVALID or read data changed before RREADY");
      b_waiting <= ctl.bvalid && !ctl.bready;
      r_waiting <= ctl.rvalid && !ctl.rready;
      b_held <= ctl.bresp;
      r_held <= {ctl.rresp, ctl.rdata};
    end
  end

  // Read-back probes: pipe 2 unpack output, packer input and packer commands
  always @(posedge clk) begin
    if (tb_tests::rb_probe_on && ctl.rst_n) begin
      if (dut.up_valid[1] && dut.up_ready[1])
        for (int lane = 0; lane < 8; lane++)
        if (lane < int'(dut.up_px[1].n)) tb_tests::rb_probe_back.push_back(dut.up_px[1].px[lane]);
      if (dut.comp_valid && dut.comp_ready)
        for (int lane = 0; lane < 4; lane++)
        if (lane < int'(dut.comp_px.n)) tb_tests::rb_probe_pack.push_back(dut.comp_px.px[lane]);
      if (dut.packcmd_valid && dut.packcmd_ready && dut.packcmd.w != 0) begin
        tb_tests::rb_probe_tiles.push_back(int'(dut.packcmd.x0));
        tb_tests::rb_probe_tiles.push_back(int'(dut.packcmd.y0));
        tb_tests::rb_probe_tiles.push_back(int'(dut.packcmd.w));
        tb_tests::rb_probe_tiles.push_back(int'(dut.packcmd.h));
      end
    end
  end

  // Watchdog and the first error end the test
  always @(posedge clk) begin
    if (cycle > tb_run::watchdog) begin
      tb_run::fail(
          $sformatf(
          "watchdog: test %s still running after %0d cycles", tb_run::test_name, tb_run::watchdog));
    end
    if (tb_sim_error_count() > 0 && tb_run::errors == 0)
      tb_run::fail("a design assertion failed (message above)");
    if (tb_run::errors >= tb_run::max_errors) finish_test();
  end

  task automatic finish_test();
    if (tb_run::errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %s", tb_run::first_error);
      $fatal(1, "test %s seed %0d failed", tb_run::test_name, tb_run::seed);
    end
  endtask

  initial begin
    tb_tests tests;
    string name;
    int unsigned seed;
    int unsigned limit;

    if (!$value$plusargs("TEST=%s", name)) name = "fill_basic";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("WATCHDOG=%d", limit)) limit = 0;
    if (!$value$plusargs("MAX_ERRORS=%d", tb_run::max_errors)) tb_run::max_errors = 1;
    if ($test$plusargs("NO_STREAM_CHECK")) tb_scoreboard::stream_check = 0;
    tb_sim_keep_running();
    tb_run::test_name = name;
    tb_run::seed = seed;
    tb_rng::seed(seed);
    tb_mem_cfg::from_plusargs();
    tb_scoreboard::reset_live();
    tb_run::watchdog = (limit != 0) ? limit : 3_000_000;

    tests = new(ctl);
    tests.bus.idle();
    ctl.rst_n = 1'b0;
    repeat (8) @(posedge clk);
    @(negedge clk);
    ctl.rst_n = 1'b1;
    repeat (2) @(posedge clk);

    $display("[%0t] test %s seed %0d", $time, name, seed);
    if (limit == 0) tb_run::watchdog = cycle + tests.cycle_budget(name);
    tests.run(name);
    repeat (20) @(posedge clk);
    if (tb_scoreboard::jobs.size() != 0 && tb_run::errors == 0)
      tb_run::fail($sformatf("%0d jobs were never completed", tb_scoreboard::jobs.size()));
    $display("[%0t] %0d cycles, %0d read and %0d write bursts", $time, cycle,
             tb_scoreboard::read_bursts, tb_scoreboard::write_bursts);
    finish_test();
  end

endmodule
