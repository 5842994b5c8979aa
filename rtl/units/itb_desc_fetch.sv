// Descriptor fetch engine for itb_desc. It picks one pending queue at a time,
// real-time queues first and round robin within a class, and reads the
// descriptor slot at the queue's next index as two 128-byte bursts. Table
// bursts of the load engine share the request port, again real-time first.
// Beats come back in request order, so a FIFO of outstanding bursts names the
// tag and position of every beat.
module itb_desc_fetch
  import itb_pkg::*;
#(
    localparam int unsigned SLOT_W = ADDR_W - 8,
    localparam int unsigned BEAT_POS_W = $clog2(DESC_BYTES / BEAT_BYTES),
    localparam int unsigned BURST_W = 5,
    localparam int unsigned OFFSET_W = BURST_W + 2
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Only the ring base, stream ID and PROT of each queue are used here
    input  itb_qcfg_t  [    QUEUES-1:0] i_qcfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic       [    QUEUES-1:0] i_rt,
    input  logic       [    QUEUES-1:0] i_pending,
    input  logic       [    QUEUES-1:0] i_parity,
    input  itb_index_t [    QUEUES-1:0] i_next,
    output logic                        o_start,
    output logic       [     TAG_W-1:0] o_start_tag,
    output logic                        o_slot_valid,
    output logic       [     TAG_W-1:0] o_slot_tag,
    output logic       [    SLOT_W-1:0] o_slot,
    output logic                        o_dreq_valid,
    input  logic                        i_dreq_ready,
    output itb_dreq_t                   o_dreq,
    output logic       [    QUEUES-1:0] o_fetch_wait,
    input  logic                        i_tload_valid,
    output logic                        o_tload_ready,
    input  itb_dreq_t                   i_tload,
    input  logic       [   BURST_W-1:0] i_tload_burst,
    input  logic                        i_tload_rt,
    input  logic       [     TAG_W-1:0] i_tload_tag,
    input  logic                        i_dbeat_valid,
    input  logic       [           1:0] i_dbeat_resp,
    input  logic                        i_dbeat_last,
    output logic       [     TAG_W-1:0] o_beat_tag,
    output logic       [BEAT_POS_W-1:0] o_beat_pos,
    output logic                        o_beat_table,
    output logic       [  OFFSET_W-1:0] o_beat_offset,
    output logic                        o_beat_error,
    output itb_syn_e                    o_beat_syn,
    output logic                        o_done
);

  localparam int unsigned BEAT_CNT_W = $clog2(BURST_BEATS);
  localparam int unsigned TRACK_DEPTH = 16;
  localparam int unsigned TRACK_CNT_W = $clog2(TRACK_DEPTH + 1);

  typedef logic [TAG_W-1:0] tag_index_t;

  // Outstanding burst: a descriptor half or a table burst
  typedef struct packed {
    tag_index_t         tag;
    logic               is_table;
    logic [BURST_W-1:0] burst;
  } track_t;

  typedef enum logic [2:0] {
    FETCH_IDLE,
    FETCH_SELECT,
    FETCH_ADDR,
    FETCH_REQUEST,
    FETCH_TABLE
  } fetch_state_e;

  function automatic logic [QUEUE_W:0] pick_rr(logic [QUEUES-1:0] request, itb_queue_t pointer);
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

  // Selection
  logic         [     QUEUES-1:0] pending_rt;
  logic         [      QUEUE_W:0] pick;
  itb_queue_t                     pick_queue;
  logic                           start;
  fetch_state_e                   state_r;
  itb_queue_t                     pointer_r;
  tag_index_t                     tag_r;
  itb_index_t                     index_r;
  logic         [     SLOT_W-1:0] base_r;
  itb_sid_t                       sid_r;
  itb_prot_t                      prot_r;
  itb_dreq_t                      dreq_r;
  logic         [     SLOT_W-1:0] slot_sum;
  logic                           half_r;
  logic         [TRACK_CNT_W-1:0] track_count;
  logic                           track_valid;
  logic                           track_ready;
  track_t                         track_head;
  logic                           track_pop;
  logic                           table_turn_r;
  logic                           table_first;
  logic                           table_start;

  always_comb begin
    for (int q = 0; q < QUEUES; q++) pending_rt[q] = i_pending[q] && i_rt[q];
  end

  assign pick = pick_rr((pending_rt != '0) ? pending_rt : i_pending, pointer_r);
  assign pick_queue = pick[QUEUE_W-1:0];
  assign start = (state_r == FETCH_IDLE) && pick[QUEUE_W] &&
      (track_count <= TRACK_CNT_W'(TRACK_DEPTH - 2)) && !table_first;

  // A table burst goes first when its class is higher, and takes turns otherwise

  always_comb begin
    logic desc_rt;
    desc_rt = pending_rt != '0;
    if (!i_tload_valid) table_first = 1'b0;
    else if (!pick[QUEUE_W]) table_first = 1'b1;
    else if (i_tload_rt != desc_rt) table_first = i_tload_rt;
    else table_first = table_turn_r;
  end

  assign table_start = (state_r == FETCH_IDLE) && table_first &&
      (track_count <= TRACK_CNT_W'(TRACK_DEPTH - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= FETCH_IDLE;
      pointer_r    <= '0;
      half_r       <= 1'b0;
      table_turn_r <= 1'b0;
    end else begin
      case (state_r)
        FETCH_IDLE: begin
          if (start) begin
            state_r      <= FETCH_SELECT;
            pointer_r    <= pick_queue + 1'b1;
            table_turn_r <= 1'b1;
          end else if (table_start) begin
            state_r      <= FETCH_TABLE;
            table_turn_r <= 1'b0;
          end
        end
        FETCH_TABLE: if (i_dreq_ready) state_r <= FETCH_IDLE;
        FETCH_SELECT: state_r <= FETCH_ADDR;
        FETCH_ADDR: begin
          state_r <= FETCH_REQUEST;
          half_r  <= 1'b0;
        end
        FETCH_REQUEST: begin
          if (i_dreq_ready) begin
            half_r <= 1'b1;
            if (half_r) state_r <= FETCH_IDLE;
          end
        end
        default: state_r <= FETCH_IDLE;
      endcase
    end
  end

  // Stream ID and PROT of a descriptor read are taken when its fetch starts
  always_ff @(posedge i_clk) begin
    itb_queue_t queue;
    queue = tag_r[TAG_W-1:1];
    if (start) begin
      tag_r   <= {pick_queue, i_parity[pick_queue]};
      index_r <= i_next[pick_queue];
    end
    if (state_r == FETCH_SELECT) begin
      base_r <= i_qcfg[queue].ring_base[ADDR_W-1:8];
      sid_r  <= i_qcfg[queue].sid;
      prot_r <= i_qcfg[queue].prot;
    end
  end

  // The request leaves from its own register, because the tag feeds much of the unit
  // and its buffer tree took most of the output budget.
  always_ff @(posedge i_clk) begin
    if (state_r == FETCH_ADDR) begin
      dreq_r <= '{
          queue: tag_r[TAG_W-1:1],
          addr: {slot_sum, 1'b0, 7'h00},
          len: 2'(BURST_BEATS - 1),
          sid: sid_r,
          prot: prot_r
      };
    end
    if (state_r == FETCH_REQUEST && i_dreq_ready) dreq_r.addr[7] <= 1'b1;
    if (table_start) dreq_r <= i_tload;
  end

  assign slot_sum = base_r + SLOT_W'(index_r);

  assign o_start = start;
  assign o_start_tag = {pick_queue, i_parity[pick_queue]};
  assign o_slot_valid = (state_r == FETCH_ADDR);
  assign o_slot_tag = tag_r;
  assign o_slot = slot_sum;

  // Queue whose fetch has started and still has a burst to hand over
  always_comb begin
    o_fetch_wait = '0;
    if ((state_r == FETCH_SELECT) || (state_r == FETCH_ADDR) || (state_r == FETCH_REQUEST)) begin
      o_fetch_wait[tag_r[TAG_W-1:1]] = 1'b1;
    end
  end

  // Gated with the reset so no request leaves in the first reset cycle
  logic table_issue;

  assign table_issue = state_r == FETCH_TABLE;
  assign o_dreq_valid = i_rst_n && ((state_r == FETCH_REQUEST) || table_issue);
  assign o_dreq = dreq_r;
  assign o_tload_ready = i_rst_n && table_issue && i_dreq_ready;

  // Bursts in flight, in request order
  track_t track_entry;

  assign track_entry = table_issue ?
      '{tag: i_tload_tag, is_table: 1'b1, burst: i_tload_burst} :
      '{tag: tag_r, is_table: 1'b0, burst: BURST_W'(half_r)};

  itb_fifo #(
      .T    (track_t),
      .DEPTH(TRACK_DEPTH)
  ) u_track (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(o_dreq_valid && i_dreq_ready),
      .o_ready(track_ready),
      .i_data (track_entry),
      .o_valid(track_valid),
      .i_ready(track_pop),
      .o_data (track_head),
      .o_count(track_count)
  );

  // Returning beats. The last table burst has a single beat.
  logic [BEAT_CNT_W-1:0] beat_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) beat_count_r <= '0;
    else if (track_pop) beat_count_r <= '0;
    else if (i_dbeat_valid) beat_count_r <= beat_count_r + 1'b1;
  end

  assign track_pop = i_dbeat_valid && i_dbeat_last;
  assign o_beat_tag = track_head.tag;
  assign o_beat_pos = {track_head.burst[0], beat_count_r};
  assign o_beat_table = track_head.is_table;
  assign o_beat_offset = {track_head.burst, beat_count_r};
  assign o_beat_error = i_dbeat_valid && i_dbeat_resp[1];
  assign o_beat_syn = (i_dbeat_resp == RESP_DECERR) ? SYN_RD_DECERR : SYN_RD_SLVERR;
  assign o_done = track_pop && !track_head.is_table && track_head.burst[0];

`ifndef SYNTHESIS
  a_dreq_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dreq_valid && !i_dreq_ready |=> o_dreq_valid && $stable(
      o_dreq
  ));
  a_beat_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dbeat_valid |-> track_valid);
  a_beat_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dbeat_valid && !track_head.is_table |-> i_dbeat_last == (beat_count_r == BEAT_CNT_W'(
      BURST_BEATS - 1
  )));
  a_table_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) table_issue |-> i_tload == dreq_r);
  a_half_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == FETCH_REQUEST |-> dreq_r.addr[7] == half_r &&
      dreq_r.queue == tag_r[TAG_W-1:1]);
  a_table_one_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tload_ready |-> i_tload_valid);
  a_track_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dreq_valid |-> track_ready);
  a_start_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> i_pending[pick_queue]);
`endif

endmodule
