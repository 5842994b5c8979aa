// Write tracker. Every issued burst takes one of 32 entries, linked into its
// queue's list in AW order. AWID is the queue, so a B response always belongs to
// the head of its queue's list and no search is needed.
module itb_wdma_track
  import itb_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_push_valid,
    output logic                                  o_push_ready,
    input  itb_tag_t                              i_push_tag,
    input  itb_addr_t                             i_push_addr,
    input  logic                                  i_push_record,
    input  logic      [  QUEUES-1:0][WRCAP_W-1:0] i_cap,
    output logic      [  QUEUES-1:0]              o_full,
    input  logic                                  i_bvalid,
    input  logic      [AXI_ID_W-1:0]              i_bid,
    input  logic      [         1:0]              i_bresp,
    output logic                                  o_resp_valid,
    output itb_tag_t                              o_resp_tag,
    output logic      [         1:0]              o_resp_resp,
    output itb_addr_t                             o_resp_addr,
    output logic                                  o_resp_record
);

  localparam int unsigned ENTRY_W = $clog2(WR_ENTRIES);
  localparam int unsigned COUNT_W = $clog2(WR_ENTRIES + 1);

  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [COUNT_W-1:0] count_t;

  typedef struct packed {
    logic      parity;
    logic      record;
    itb_addr_t addr;
  } payload_t;

  // Free entries in a ring, full at reset
  entry_t                  free_list_r  [WR_ENTRIES];
  logic       [ ENTRY_W:0] free_rd_r;
  logic       [ ENTRY_W:0] free_wr_r;
  count_t                  free_count_r;

  // Per-queue lists
  entry_t                  next_r       [WR_ENTRIES];
  entry_t     [QUEUES-1:0] head_r;
  entry_t     [QUEUES-1:0] tail_r;
  count_t     [QUEUES-1:0] count_r;

  logic                    push;
  logic                    pop;
  entry_t                  push_entry;
  entry_t                  pop_entry;
  itb_queue_t              pop_queue;
  payload_t                push_payload;
  payload_t                pop_payload;
  logic       [QUEUES-1:0] push_here;
  logic       [QUEUES-1:0] pop_here;
  logic       [QUEUES-1:0] drained;
  logic       [QUEUES-1:0] fresh;
  entry_t     [QUEUES-1:0] popped;
  logic                    link;
  count_t     [QUEUES-1:0] count_nxt;
  logic       [QUEUES-1:0] full_r;

  logic                    resp_valid_r;
  itb_queue_t              resp_queue_r;
  logic       [       1:0] resp_r;

  assign o_push_ready = i_rst_n && (free_count_r != '0);
  assign push = i_push_valid && o_push_ready;
  assign pop = i_bvalid;
  assign pop_queue = itb_queue_t'(i_bid);
  assign push_entry = free_list_r[free_rd_r[ENTRY_W-1:0]];
  assign pop_entry = head_r[pop_queue];

  // A push onto a list that is empty after this cycle's pop becomes its head.
  // The test is made per queue, so the push itself only enables the head load.
  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      push_here[q] = push && (i_push_tag.queue == itb_queue_t'(q));
      pop_here[q]  = pop && (pop_queue == itb_queue_t'(q));
      drained[q]   = (count_r[q] == '0) || ((count_r[q] == count_t'(1)) && pop_here[q]);
      fresh[q]     = push_here[q] && drained[q];
      popped[q]    = pop_here[q] ? next_r[head_r[q]] : head_r[q];
    end
  end

  assign link = !drained[i_push_tag.queue];

  // Free ring
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_rd_r    <= '0;
      free_wr_r    <= '0;
      free_count_r <= count_t'(WR_ENTRIES);
      for (int e = 0; e < WR_ENTRIES; e++) free_list_r[e] <= entry_t'(e);
    end else begin
      if (push) free_rd_r <= free_rd_r + 1'b1;
      if (pop) begin
        free_list_r[free_wr_r[ENTRY_W-1:0]] <= pop_entry;
        free_wr_r <= free_wr_r + 1'b1;
      end
      free_count_r <= free_count_r - count_t'(push) + count_t'(pop);
    end
  end

  // Lists
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      for (int q = 0; q < QUEUES; q++) begin
        // AND-OR rather than a mux: synthesis would otherwise share one 32-way read
        // between the free ring and the links, with the late push on its select.
        head_r[q] <= ({ENTRY_W{fresh[q]}} & push_entry) | ({ENTRY_W{!fresh[q]}} & popped[q]);
        if (push_here[q]) tail_r[q] <= push_entry;
        count_r[q] <= count_nxt[q];
      end
    end
  end

  // Write cap per queue. A burst counts from its push, a cycle before its AW can
  // be accepted, so the bursts accepted and unanswered never pass the cap.
  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      count_nxt[q] = count_r[q] + count_t'(push_here[q]) - count_t'(pop_here[q]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      full_r <= '0;
    end else begin
      for (int q = 0; q < QUEUES; q++) begin
        full_r[q] <= 32'(count_nxt[q]) >= ((i_cap[q] == '0) ? 32'd1 : 32'(i_cap[q]));
      end
    end
  end

  assign o_full = full_r;

  // Links are only read behind a valid head, so they need no reset
  always_ff @(posedge i_clk) begin
    if (push && link) next_r[tail_r[i_push_tag.queue]] <= push_entry;
  end

  // Entry payload
  assign push_payload = '{parity: i_push_tag.parity, record: i_push_record, addr: i_push_addr};

  itb_ram_1r1w #(
      .DEPTH(WR_ENTRIES),
      .WIDTH($bits(payload_t))
  ) u_payload (
      .i_clk  (i_clk),
      .i_wen  (push),
      .i_waddr(push_entry),
      .i_wdata(push_payload),
      .i_ren  (pop),
      .i_raddr(pop_entry),
      .o_rdata(pop_payload)
  );

  // Response, one cycle after B
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resp_valid_r <= 1'b0;
      resp_queue_r <= '0;
      resp_r       <= '0;
    end else begin
      resp_valid_r <= pop;
      resp_queue_r <= pop_queue;
      resp_r       <= i_bresp;
    end
  end

  assign o_resp_valid  = resp_valid_r;
  assign o_resp_tag    = '{queue: resp_queue_r, parity: pop_payload.parity};
  assign o_resp_resp   = resp_r;
  assign o_resp_addr   = pop_payload.addr;
  assign o_resp_record = pop_payload.record;

`ifndef SYNTHESIS
  logic [COUNT_W+QUEUE_W-1:0] listed;

  always_comb begin
    listed = '0;
    for (int q = 0; q < QUEUES; q++) listed += (COUNT_W + QUEUE_W)'(count_r[q]);
  end

  a_bid_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bvalid |-> count_r[pop_queue] != '0);
  a_never_over :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_count_r <= count_t'(WR_ENTRIES));
  a_entries_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      listed + (COUNT_W + QUEUE_W)'(free_count_r) == (COUNT_W + QUEUE_W)'(WR_ENTRIES));
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push_valid |-> o_push_ready);
  a_push_under_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push_valid |-> !full_r[
      i_push_tag.queue
  ]);
`endif

endmodule
