// Entry ownership and response matching of itb_wdma_track at its real size
module itb_wdma_track_props
  import itb_pkg::*;
#(
    parameter bit INDUCT = 1'b0
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_push_valid,
    input itb_tag_t                 i_push_tag,
    input logic      [         1:0] i_push_addr,
    input logic                     i_push_record,
    input logic      [QUEUES-1:0][WRCAP_W-1:0] i_cap,
    input logic                     i_bvalid,
    input logic      [AXI_ID_W-1:0] i_bid,
    input logic      [         1:0] i_bresp,
    input logic                     i_watch
);

  localparam int unsigned ENTRY_W = $clog2(WR_ENTRIES);
  localparam int unsigned COUNT_W = $clog2(WR_ENTRIES + 1);

  typedef struct packed {
    logic      parity;
    logic      record;
    itb_addr_t addr;
  } entry_payload_t;

  logic       push_ready;
  logic       push;
  itb_addr_t  push_addr;
  logic       bvalid;
  logic       resp_valid;
  itb_tag_t   resp_tag;
  logic [1:0] resp_resp;
  itb_addr_t  resp_addr;
  logic       resp_record;
  logic [QUEUES-1:0] full;

  // Legal stimulus: B only for a queue with a burst outstanding
  logic [COUNT_W-1:0] queued_r[QUEUES];

  assign bvalid = i_bvalid && (queued_r[i_bid] != '0);
  assign push   = i_push_valid && push_ready && !full[i_push_tag.queue];

  // The tracker only stores the address, so two free bits cover it
  assign push_addr = ADDR_W'({i_push_addr, 5'd0});

  itb_wdma_track u_track (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push_valid (push),
      .o_push_ready (push_ready),
      .i_push_tag   (i_push_tag),
      .i_push_addr  (push_addr),
      .i_push_record(i_push_record),
      .i_cap        (i_cap),
      .o_full       (full),
      .i_bvalid     (bvalid),
      .i_bid        (i_bid),
      .i_bresp      (i_bresp),
      .o_resp_valid (resp_valid),
      .o_resp_tag   (resp_tag),
      .o_resp_resp  (resp_resp),
      .o_resp_addr  (resp_addr),
      .o_resp_record(resp_record)
  );

  // Reference counts
  logic [COUNT_W-1:0] outstanding_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
      for (int q = 0; q < QUEUES; q++) queued_r[q] <= '0;
    end else begin
      outstanding_r <= outstanding_r + COUNT_W'(push) - COUNT_W'(bvalid);
      for (int q = 0; q < QUEUES; q++) begin
        queued_r[q] <= queued_r[q] + COUNT_W'(push && (i_push_tag.queue == itb_queue_t'(q)))
            - COUNT_W'(bvalid && (i_bid == AXI_ID_W'(q)));
      end
    end
  end

  // Cap of the cycle before, 0 counting as 1
  logic [QUEUES-1:0][WRCAP_W-1:0] cap_r;
  logic [COUNT_W-1:0]             bid_cap;

  assign bid_cap = (cap_r[i_bid] == '0) ? COUNT_W'(1) : COUNT_W'(cap_r[i_bid]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cap_r <= '0;
    else cap_r <= i_cap;
  end

  // Entry ownership
  logic [WR_ENTRIES-1:0] owned_r;
  logic [   ENTRY_W-1:0] push_entry;
  logic [   ENTRY_W-1:0] pop_entry;

  assign push_entry = u_track.push_entry;
  assign pop_entry  = u_track.pop_entry;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owned_r <= '0;
    end else begin
      if (bvalid) owned_r[pop_entry] <= 1'b0;
      if (push) owned_r[push_entry] <= 1'b1;
    end
  end

  // Shadow list of every entry: its queue and its place in that queue's list
  localparam int unsigned PLACE_W = ENTRY_W;

  itb_queue_t         entry_queue_r[WR_ENTRIES];
  logic [PLACE_W-1:0] entry_place_r[WR_ENTRIES];
  logic [COUNT_W-1:0] push_place;

  assign push_place = queued_r[i_push_tag.queue]
      - COUNT_W'(bvalid && (i_bid == AXI_ID_W'(i_push_tag.queue)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < WR_ENTRIES; e++) begin
        entry_queue_r[e] <= '0;
        entry_place_r[e] <= '0;
      end
    end else begin
      for (int e = 0; e < WR_ENTRIES; e++) begin
        if (bvalid && owned_r[e] && (entry_queue_r[e] == itb_queue_t'(i_bid))) begin
          entry_place_r[e] <= entry_place_r[e] - 1'b1;
        end
      end
      if (push) begin
        entry_queue_r[push_entry] <= i_push_tag.queue;
        entry_place_r[push_entry] <= PLACE_W'(push_place);
      end
    end
  end

  // One watched burst and the bursts ahead of it in its queue
  logic               watch_armed_r;
  logic               watch_live_r;
  logic               watch_due_r;
  itb_tag_t           watch_tag_r;
  itb_addr_t          watch_addr_r;
  logic               watch_record_r;
  logic [1:0]         watch_resp_r;
  logic [ENTRY_W-1:0] watch_entry_r;
  logic [COUNT_W-1:0] watch_ahead_r;
  logic               watch_pop;

  assign watch_pop = bvalid && (i_bid == AXI_ID_W'(watch_tag_r.queue));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_armed_r  <= 1'b0;
      watch_live_r   <= 1'b0;
      watch_due_r    <= 1'b0;
      watch_tag_r    <= '0;
      watch_addr_r   <= '0;
      watch_record_r <= 1'b0;
      watch_resp_r   <= '0;
      watch_entry_r  <= '0;
      watch_ahead_r  <= '0;
    end else begin
      watch_due_r <= 1'b0;
      if (push && i_watch && !watch_armed_r) begin
        watch_armed_r  <= 1'b1;
        watch_live_r   <= 1'b1;
        watch_tag_r    <= i_push_tag;
        watch_addr_r   <= push_addr;
        watch_record_r <= i_push_record;
        watch_entry_r  <= push_entry;
        watch_ahead_r  <= queued_r[i_push_tag.queue]
            - COUNT_W'(bvalid && (i_bid == AXI_ID_W'(i_push_tag.queue)));
      end else if (watch_live_r && watch_pop) begin
        if (watch_ahead_r == '0) begin
          watch_live_r <= 1'b0;
          watch_due_r  <= 1'b1;
          watch_resp_r <= i_bresp;
        end else begin
          watch_ahead_r <= watch_ahead_r - 1'b1;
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

  // An inductive run (INDUCT set) adds the invariants below to the checks in one
  // assertion. The bounded run leaves them to the Verilator copy, which keeps it short.
  logic holds_check;

  always_comb begin
    if (i_rst_n) assert (holds_check && (holds_shape || !INDUCT));
  end

  always_comb begin
    holds_check = 1'b1;
    if (i_rst_n) begin
      // Counts
      holds_check &= (outstanding_r <= COUNT_W'(WR_ENTRIES));
      holds_check &= (push_ready == (outstanding_r != COUNT_W'(WR_ENTRIES)));
      holds_check &= (u_track.count_r[i_bid] == queued_r[i_bid]);
      holds_check &= (full[i_bid] == (queued_r[i_bid] >= bid_cap));

      // Exclusive ownership, freed exactly once
      if (push) holds_check &= (!owned_r[push_entry]);
      if (bvalid) holds_check &= (owned_r[pop_entry]);

      // The watched burst's response carries its own tag, address and kind
      if (watch_due_r) holds_check &= (resp_valid);
      if (watch_due_r) holds_check &= (resp_tag == watch_tag_r);
      if (watch_due_r) holds_check &= (resp_addr == watch_addr_r);
      if (watch_due_r) holds_check &= (resp_record == watch_record_r);
      if (watch_due_r) holds_check &= (resp_resp == watch_resp_r);
      if (watch_live_r) holds_check &= (owned_r[watch_entry_r]);
      if (watch_live_r) holds_check &= (watch_ahead_r < queued_r[watch_tag_r.queue]);
      if (watch_live_r && bvalid) holds_check &= (pop_entry != watch_entry_r || watch_ahead_r == '0);
    end
  end

`endif

  // Inductive strengthening: the free ring holds exactly the entries not owned,
  // each once, and every queue's list runs from head to tail through owned entries.
  logic [WR_ENTRIES-1:0] in_ring;
  entry_payload_t    watch_payload;

  always_comb begin
    for (int k = 0; k < WR_ENTRIES; k++) begin
      in_ring[k] = COUNT_W'(ENTRY_W'(ENTRY_W'(k) - u_track.free_rd_r[ENTRY_W-1:0]))
          < u_track.free_count_r;
    end
  end

  always_comb begin
    holds_shape = 1'b1;
    if (i_rst_n) begin
      holds_shape &= (u_track.free_count_r == COUNT_W'(WR_ENTRIES) - outstanding_r);
      holds_shape &= (COUNT_W'(u_track.free_wr_r - u_track.free_rd_r + COUNT_W'(WR_ENTRIES))
          == u_track.free_count_r);
      for (int k = 0; k < WR_ENTRIES; k++) begin
        if (in_ring[k]) holds_shape &= !owned_r[u_track.free_list_r[k]];
        for (int j = 0; j < k; j++) begin
          if (in_ring[j] && in_ring[k]) begin
            holds_shape &= u_track.free_list_r[j] != u_track.free_list_r[k];
          end
        end
      end

      for (int q = 0; q < QUEUES; q++) begin
        holds_shape &= (u_track.count_r[q] == queued_r[q]);
        if (queued_r[q] != '0) begin
          holds_shape &= (owned_r[u_track.head_r[q]]);
          holds_shape &= (entry_queue_r[u_track.head_r[q]] == itb_queue_t'(q));
          holds_shape &= (entry_place_r[u_track.head_r[q]] == '0);
          holds_shape &= (owned_r[u_track.tail_r[q]]);
          holds_shape &= (entry_queue_r[u_track.tail_r[q]] == itb_queue_t'(q));
          holds_shape &= (COUNT_W'(entry_place_r[u_track.tail_r[q]]) == queued_r[q] - 1'b1);
        end
      end

      for (int e = 0; e < WR_ENTRIES; e++) begin
        if (owned_r[e]) begin
          holds_shape &= (COUNT_W'(entry_place_r[e]) < queued_r[entry_queue_r[e]]);
          if (COUNT_W'(entry_place_r[e]) + 1'b1 < queued_r[entry_queue_r[e]]) begin
            holds_shape &= (owned_r[u_track.next_r[e]]);
            holds_shape &= (entry_queue_r[u_track.next_r[e]] == entry_queue_r[e]);
            holds_shape &= (entry_place_r[u_track.next_r[e]] == entry_place_r[e] + 1'b1);
          end
        end
        for (int f = 0; f < e; f++) begin
          if (owned_r[e] && owned_r[f] && (entry_queue_r[e] == entry_queue_r[f])) begin
            holds_shape &= (entry_place_r[e] != entry_place_r[f]);
          end
        end
      end

      if (watch_live_r) begin
        holds_shape &= (entry_queue_r[watch_entry_r] == watch_tag_r.queue);
        holds_shape &= (COUNT_W'(entry_place_r[watch_entry_r]) == watch_ahead_r);
        holds_shape &= (u_track.u_payload.g_flops.mem_r[watch_entry_r] == watch_payload);
      end
    end
  end

  assign watch_payload = '{parity: watch_tag_r.parity, record: watch_record_r, addr: watch_addr_r};

`ifdef VERILATOR
  // Concurrent copies
  p_invariants :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) holds_shape);
  p_outstanding_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      outstanding_r <= COUNT_W'(WR_ENTRIES));
  p_ready_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      outstanding_r != COUNT_W'(WR_ENTRIES) |-> push_ready);
  p_full_not_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      outstanding_r == COUNT_W'(WR_ENTRIES) |-> !push_ready);
  p_queue_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      u_track.count_r[i_bid] == queued_r[i_bid]);
  p_full_at_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      full[i_bid] == (queued_r[i_bid] >= bid_cap));
  p_push_unowned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !owned_r[push_entry]);
  p_pop_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bvalid |-> owned_r[pop_entry]);
  p_watch_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      watch_live_r && watch_pop && watch_ahead_r == '0 |=> resp_valid && resp_tag == watch_tag_r
      && resp_addr == watch_addr_r && resp_record == watch_record_r && resp_resp == watch_resp_r);
  p_watch_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) watch_live_r |-> owned_r[watch_entry_r]);
  p_watch_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      watch_live_r |-> watch_ahead_r < queued_r[watch_tag_r.queue]);
  p_watch_not_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      watch_live_r && bvalid && pop_entry == watch_entry_r |-> watch_ahead_r == '0);
`endif

endmodule
