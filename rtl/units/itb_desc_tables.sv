// Table loads and the table store of itb_desc. One load engine issues the
// table bursts of one queue at a time, real-time queues first, and the beats
// come back through the descriptor fetch in request order and are written into
// the queue's slot of the store. The table server reads the same one-port
// store for five clients, one beat per cycle shared round robin, and a beat
// arriving from memory always wins the port.
module itb_desc_tables
  import itb_pkg::*;
#(
    localparam int unsigned BURST_W  = 5,
    localparam int unsigned OFFSET_W = BURST_W + 2,
    localparam int unsigned BASE_W   = ADDR_W - 8
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic       [     QUEUES-1:0]             i_rt,
    // Loads, per queue for its oldest job
    input  logic       [     QUEUES-1:0]             i_load_request,
    input  logic       [     QUEUES-1:0]             i_load_clut,
    input  logic       [     QUEUES-1:0]             i_load_coef,
    input  logic       [     QUEUES-1:0][BASE_W-1:0] i_load_base,
    input  itb_sid_t   [     QUEUES-1:0]             i_load_sid,
    input  itb_prot_t  [     QUEUES-1:0]             i_load_prot,
    input  logic       [     QUEUES-1:0]             i_load_stop,
    output logic                                     o_load_start,
    output itb_queue_t                               o_load_start_queue,
    output logic       [     QUEUES-1:0]             o_load_busy,
    output logic       [     QUEUES-1:0]             o_load_wait,
    // Table bursts to the descriptor fetch and their beats
    output logic                                     o_tload_valid,
    input  logic                                     i_tload_ready,
    output itb_dreq_t                                o_tload,
    output logic       [    BURST_W-1:0]             o_tload_burst,
    output logic                                     o_tload_rt,
    input  logic                                     i_tdata_valid,
    input  itb_queue_t                               i_tdata_queue,
    input  logic       [   OFFSET_W-1:0]             i_tdata_offset,
    input  logic       [     BEAT_W-1:0]             i_tdata,
    input  logic                                     i_tdata_last,
    // Table server
    input  logic       [TBL_CLIENTS-1:0]             i_treq_valid,
    output logic       [TBL_CLIENTS-1:0]             o_treq_ready,
    input  itb_treq_t  [TBL_CLIENTS-1:0]             i_treq,
    output logic       [TBL_CLIENTS-1:0]             o_tbeat_valid,
    output itb_tbeat_t                               o_tbeat,
    output logic                                     o_tinval_valid,
    output itb_queue_t                               o_tinval_queue
);

  // A slot holds the table block from 0x000 to 0xA1F, one beat per 32 bytes
  localparam int unsigned SLOT_BEATS = 1 << OFFSET_W;
  localparam int unsigned STORE_DEPTH = QUEUES * SLOT_BEATS;
  localparam int unsigned STORE_ADDR_W = $clog2(STORE_DEPTH);
  localparam logic [BURST_W-1:0] BURST_COEF = BURST_W'(8);
  localparam logic [BURST_W-1:0] BURST_CLUT_LAST = BURST_W'(7);
  localparam logic [BURST_W-1:0] BURST_LAST = BURST_W'(20);
  localparam int unsigned INFLIGHT_W = BURST_W + 1;
  localparam int unsigned CLIENT_W = $clog2(TBL_CLIENTS);

  typedef logic [TBL_INDEX_W-1:0] index_t;

  function automatic logic [QUEUE_W:0] pick_queue(logic [QUEUES-1:0] request, itb_queue_t pointer);
    logic [QUEUES-1:0] upper;
    logic [ QUEUE_W:0] result;
    upper  = request & ~((QUEUES'(1) << pointer) - 1'b1);
    result = '0;
    for (int i = QUEUES - 1; i >= 0; i--) begin
      if (request[i]) result = {1'b1, QUEUE_W'(i)};
    end
    for (int i = QUEUES - 1; i >= 0; i--) begin
      if (upper[i]) result = {1'b1, QUEUE_W'(i)};
    end
    return result;
  endfunction

  function automatic logic [CLIENT_W:0] pick_client(logic [TBL_CLIENTS-1:0] request,
                                                    logic [CLIENT_W-1:0] pointer);
    logic [CLIENT_W:0] result;
    result = '0;
    for (int i = TBL_CLIENTS - 1; i >= 0; i--) begin
      if (request[i]) result = {1'b1, CLIENT_W'(i)};
    end
    for (int i = TBL_CLIENTS - 1; i >= 0; i--) begin
      if (request[i] && (i >= int'(pointer))) result = {1'b1, CLIENT_W'(i)};
    end
    return result;
  endfunction

  function automatic logic [OFFSET_W-1:0] kind_base(itb_tbl_e kind);
    case (kind)
      TBL_CLUT:  return OFFSET_W'(0);
      TBL_HCOEF: return OFFSET_W'(TBL_CLUT_BEATS);
      TBL_VCOEF: return OFFSET_W'(TBL_CLUT_BEATS + TBL_HCOEF_BEATS);
      default:   return OFFSET_W'(TBL_CLUT_BEATS + TBL_HCOEF_BEATS + TBL_VCOEF_BEATS);
    endcase
  endfunction

  function automatic index_t kind_last(itb_tbl_e kind);
    case (kind)
      TBL_CLUT:  return index_t'(TBL_CLUT_BEATS - 1);
      TBL_HCOEF: return index_t'(TBL_HCOEF_BEATS - 1);
      TBL_VCOEF: return index_t'(TBL_VCOEF_BEATS - 1);
      default:   return index_t'(TBL_CSC_BEATS - 1);
    endcase
  endfunction

  // Load engine
  logic       [ QUEUES-1:0] request_rt;
  logic       [  QUEUE_W:0] load_pick;
  logic                     load_go;
  logic                     issue;
  logic                     active_r;
  itb_queue_t               queue_r;
  itb_queue_t               pointer_r;
  logic       [BURST_W-1:0] burst_r;
  logic       [BURST_W-1:0] burst_last_r;
  itb_addr_t                addr_r;
  logic                     tinval_r;
  itb_queue_t               tinval_queue_r;
  logic                     hold_r;
  itb_sid_t                 sid_r;
  itb_prot_t                prot_r;

  always_comb begin
    for (int q = 0; q < QUEUES; q++) request_rt[q] = i_load_request[q] && i_rt[q];
  end

  assign load_pick = pick_queue((request_rt != '0) ? request_rt : i_load_request, pointer_r);
  assign load_go = !active_r && load_pick[QUEUE_W];
  assign issue = o_tload_valid && i_tload_ready;

  // A fault stops the load at the next burst boundary. A burst already offered
  // stays offered until it is taken, because the fetch may have committed to it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r  <= 1'b0;
      pointer_r <= '0;
      tinval_r  <= 1'b0;
      hold_r    <= 1'b0;
    end else begin
      tinval_r <= load_go;
      hold_r   <= o_tload_valid && !i_tload_ready;
      if (load_go) begin
        active_r  <= 1'b1;
        pointer_r <= load_pick[QUEUE_W-1:0] + 1'b1;
      end else if (active_r && ((i_load_stop[queue_r] && !o_tload_valid) ||
                                (issue && (burst_r == burst_last_r)))) begin
        active_r <= 1'b0;
      end
    end
  end

  // LOAD_CLUT reads bursts 0 to 7, LOAD_COEF bursts 8 to 20, the last one beat long
  always_ff @(posedge i_clk) begin
    if (load_go) begin
      itb_queue_t queue;
      logic       clut;
      queue = load_pick[QUEUE_W-1:0];
      clut  = i_load_clut[queue];
      queue_r <= queue;
      tinval_queue_r <= queue;
      sid_r <= i_load_sid[queue];
      prot_r <= i_load_prot[queue];
      burst_r <= clut ? '0 : BURST_COEF;
      addr_r <= {i_load_base[queue], 8'h00} + (clut ? '0 : ADDR_W'(BURST_COEF) << 7);
      burst_last_r <= !i_load_coef[queue] ? BURST_CLUT_LAST : BURST_LAST;
    end else if (issue) begin
      burst_r <= burst_r + 1'b1;
      addr_r  <= addr_r + ADDR_W'(BURST_BYTES);
    end
  end

  assign o_load_start = load_go;
  assign o_load_start_queue = load_pick[QUEUE_W-1:0];

  assign o_tload_valid = i_rst_n && active_r && (hold_r || !i_load_stop[queue_r]);
  assign o_tload.queue = queue_r;
  assign o_tload.addr = addr_r;
  assign o_tload.len = (burst_r == BURST_LAST) ? 2'd0 : 2'(BURST_BEATS - 1);
  assign o_tload.sid = sid_r;
  assign o_tload.prot = prot_r;
  assign o_tload_burst = burst_r;
  assign o_tload_rt = i_rt[queue_r];

  assign o_tinval_valid = i_rst_n && tinval_r;
  assign o_tinval_queue = tinval_queue_r;

  // Bursts in flight per queue
  logic [QUEUES-1:0][INFLIGHT_W-1:0] inflight_r;

  always_ff @(posedge i_clk) begin
    for (int q = 0; q < QUEUES; q++) begin
      if (!i_rst_n) begin
        inflight_r[q] <= '0;
      end else begin
        logic up;
        logic down;
        up   = issue && (queue_r == QUEUE_W'(q));
        down = i_tdata_valid && i_tdata_last && (i_tdata_queue == QUEUE_W'(q));
        if (up && !down) inflight_r[q] <= inflight_r[q] + 1'b1;
        else if (down && !up) inflight_r[q] <= inflight_r[q] - 1'b1;
      end
    end
  end

  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      o_load_busy[q] = (active_r && (queue_r == QUEUE_W'(q))) || (inflight_r[q] != '0);
      o_load_wait[q] = o_tload_valid && (queue_r == QUEUE_W'(q));
    end
  end

  // Table store, loaded beats win the port
  logic                    store_read;
  logic [STORE_ADDR_W-1:0] store_addr;
  logic [      BEAT_W-1:0] store_rdata;

  itb_ram_1p #(
      .DEPTH(STORE_DEPTH),
      .WIDTH(BEAT_W)
  ) u_store (
      .i_clk  (i_clk),
      .i_en   (i_tdata_valid || store_read),
      .i_we   (i_tdata_valid),
      .i_addr (store_addr),
      .i_wdata(i_tdata),
      .o_rdata(store_rdata)
  );

  // Server: one copy per client, beats interleaved round robin
  logic       [TBL_CLIENTS-1:0] busy_r;
  itb_queue_t [TBL_CLIENTS-1:0] client_queue_r;
  itb_tbl_e   [TBL_CLIENTS-1:0] client_kind_r;
  index_t     [TBL_CLIENTS-1:0] client_index_r;
  logic       [   CLIENT_W-1:0] client_pointer_r;
  logic       [     CLIENT_W:0] serve_pick;
  logic       [   CLIENT_W-1:0] serve;
  logic                         serve_last;
  logic                         read_r;
  logic       [   CLIENT_W-1:0] read_client_r;
  itb_tbl_e                     read_kind_r;
  index_t                       read_index_r;
  logic                         read_last_r;
  logic       [TBL_CLIENTS-1:0] beat_valid_r;
  itb_tbeat_t                   beat_r;

  assign serve_pick = pick_client(busy_r, client_pointer_r);
  assign serve = serve_pick[CLIENT_W-1:0];
  assign serve_last = client_index_r[serve] == kind_last(client_kind_r[serve]);
  assign store_read = serve_pick[CLIENT_W] && !i_tdata_valid;
  assign store_addr = i_tdata_valid ? {i_tdata_queue, i_tdata_offset} :
      {client_queue_r[serve], kind_base(
      client_kind_r[serve]
  ) + OFFSET_W'(client_index_r[serve])};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r           <= '0;
      client_pointer_r <= '0;
      read_r           <= 1'b0;
      beat_valid_r     <= '0;
    end else begin
      for (int c = 0; c < TBL_CLIENTS; c++) begin
        if (o_treq_ready[c] && i_treq_valid[c]) busy_r[c] <= 1'b1;
      end
      if (store_read && serve_last) busy_r[serve] <= 1'b0;
      if (store_read) begin
        client_pointer_r <= (serve == CLIENT_W'(TBL_CLIENTS - 1)) ? '0 : serve + 1'b1;
      end
      read_r <= store_read;
      beat_valid_r <= '0;
      if (read_r) beat_valid_r[read_client_r] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < TBL_CLIENTS; c++) begin
      if (o_treq_ready[c] && i_treq_valid[c]) begin
        client_queue_r[c] <= i_treq[c].queue;
        client_kind_r[c]  <= i_treq[c].kind;
        client_index_r[c] <= '0;
      end
    end
    if (store_read) begin
      client_index_r[serve] <= client_index_r[serve] + 1'b1;
      read_client_r <= serve;
      read_kind_r <= client_kind_r[serve];
      read_index_r <= client_index_r[serve];
      read_last_r <= serve_last;
    end
    if (read_r) begin
      beat_r.kind  <= read_kind_r;
      beat_r.index <= read_index_r;
      beat_r.last  <= read_last_r;
      beat_r.data  <= store_rdata;
    end
  end

  assign o_treq_ready = i_rst_n ? ~busy_r : '0;
  assign o_tbeat_valid = i_rst_n ? beat_valid_r : '0;
  assign o_tbeat = beat_r;

`ifndef SYNTHESIS
  // Expected beat of every client
  index_t [TBL_CLIENTS-1:0] expect_index_r;
  logic   [TBL_CLIENTS-1:0] expect_busy_r;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < TBL_CLIENTS; c++) begin
      if (!i_rst_n) begin
        expect_busy_r[c]  <= 1'b0;
        expect_index_r[c] <= '0;
      end else begin
        if (o_treq_ready[c] && i_treq_valid[c]) expect_busy_r[c] <= 1'b1;
        if (o_tbeat_valid[c]) begin
          expect_index_r[c] <= o_tbeat.last ? '0 : expect_index_r[c] + 1'b1;
          if (o_tbeat.last) expect_busy_r[c] <= 1'b0;
        end
      end
    end
  end

  a_tload_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tload_valid && !i_tload_ready |=> o_tload_valid && $stable(
      o_tload
  ));
  a_tload_in_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tload_valid |-> (o_tload_burst <= BURST_LAST) && (o_tload.addr[6:0] == '0));
  a_tdata_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tdata_valid |-> i_tdata_offset <= OFFSET_W'(4 * BURST_LAST));
  a_load_one_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_load_start |-> i_load_request[o_load_start_queue] && !o_load_busy[o_load_start_queue]);
  a_tbeat_one_client :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_tbeat_valid));
  for (genvar c = 0; c < TBL_CLIENTS; c++) begin : g_client_assert
    a_treq_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_treq_valid[c] && !o_treq_ready[c] |=> i_treq_valid[c] && $stable(
        i_treq[c]
    ));
    a_treq_one_in_flight :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_treq_valid[c] && o_treq_ready[c] |-> !expect_busy_r[c]);
    a_tbeat_requested :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tbeat_valid[c] |-> expect_busy_r[c]);
    a_tbeat_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_tbeat_valid[c] |-> (o_tbeat.index == expect_index_r[c]) &&
        (o_tbeat.kind == client_kind_r[c]) &&
        (o_tbeat.last == (o_tbeat.index == kind_last(
        o_tbeat.kind
    ))));
    a_no_load_under_copy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_tdata_valid && expect_busy_r[c] |-> i_tdata_queue != client_queue_r[c]);
  end
`endif

endmodule
