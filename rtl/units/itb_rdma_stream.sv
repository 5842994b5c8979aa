// Read DMA buffer of one pipe stream: segment queue, burst splitter, ring and prefetch.
// Segments are cut into bursts at 128-byte lines, and a burst is offered to the arbiter
// only with its ring room known. Beats are reserved in the ring at grant, written in
// arrival order (one ID returns in order) and read ahead into a small FIFO so the pipe
// sees one beat per clock with stable data under back-pressure.
module itb_rdma_stream
  import itb_pkg::*;
#(
    parameter int unsigned CAP_BEATS = 512,
    parameter int unsigned SEG_DEPTH = 4,
    localparam int unsigned POS_W = $clog2(CAP_BEATS),
    localparam int unsigned ROOM_W = $clog2(CAP_BEATS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Segments
    input  logic       i_seg_valid,
    output logic       o_seg_ready,
    // verilator lint_off UNUSEDSIGNAL
    // The stream field was decoded by the caller.
    input  itb_rdseg_t i_seg,
    // verilator lint_on UNUSEDSIGNAL

    // Next burst
    output logic                  o_burst_valid,
    output logic                  o_burst_room,
    output itb_addr_t             o_burst_addr,
    output logic      [      1:0] o_burst_len,
    output itb_tag_t              o_burst_tag,
    output itb_sid_t              o_burst_sid,
    output itb_prot_t             o_burst_prot,
    output logic      [POS_W-1:0] o_burst_pos,
    output logic                  o_burst_last,
    input  logic                  i_burst_grant,

    // Read data into the ring
    input  logic              i_fill_valid,
    input  logic [BEAT_W-1:0] i_fill_data,
    input  logic              i_fill_err,
    output logic [ POS_W-1:0] o_fill_pos,

    // Beats to the pipe
    output logic       o_beat_valid,
    input  logic       i_beat_ready,
    output itb_rbeat_t o_beat
);

  localparam int unsigned LINE_LSB = $clog2(BURST_BYTES);
  localparam int unsigned BEAT_LSB = $clog2(BEAT_BYTES);
  localparam int unsigned SEG_BEATS_W = ROWBYTES_W - BEAT_LSB + 1;
  localparam int unsigned LINE_W = ADDR_W - LINE_LSB;
  localparam int unsigned PREFETCH_DEPTH = 3;
  localparam int unsigned PREFETCH_COUNT_W = $clog2(PREFETCH_DEPTH + 1);
  localparam int unsigned SEG_COUNT_W = $clog2(SEG_DEPTH + 1);

  typedef struct packed {
    logic [LINE_W-1:0]      line;
    logic [1:0]             beat;
    logic [SEG_BEATS_W-1:0] beats;
    itb_tag_t               tag;
    itb_sid_t               sid;
    itb_prot_t              prot;
  } seg_entry_t;

  // Segment queue
  seg_entry_t                   seg_in;
  seg_entry_t                   seg_head;
  logic                         seg_in_ready;
  logic                         seg_head_valid;
  logic                         seg_pop;
  logic       [SEG_BEATS_W-1:0] seg_in_beats;
  // verilator lint_off UNUSEDSIGNAL
  // The segment queue's depth is not needed.
  logic       [SEG_COUNT_W-1:0] seg_count;
  // verilator lint_on UNUSEDSIGNAL

  assign seg_in_beats = SEG_BEATS_W'(((ROWBYTES_W + 1)'(i_seg.addr[BEAT_LSB-1:0]) +
                                      (ROWBYTES_W + 1)'(i_seg.bytes) +
                                      (ROWBYTES_W + 1)'(BEAT_BYTES - 1)) >> BEAT_LSB);

  always_comb begin
    seg_in.line  = i_seg.addr[ADDR_W-1:LINE_LSB];
    seg_in.beat  = i_seg.addr[LINE_LSB-1:BEAT_LSB];
    seg_in.beats = seg_in_beats;
    seg_in.tag   = i_seg.tag;
    seg_in.sid   = i_seg.sid;
    seg_in.prot  = i_seg.prot;
  end

  assign o_seg_ready = seg_in_ready;

  // An empty segment has no beats and is dropped at the door.
  itb_fifo #(
      .T    (seg_entry_t),
      .DEPTH(SEG_DEPTH)
  ) u_seg_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_seg_valid && (seg_in_beats != '0)),
      .o_ready(seg_in_ready),
      .i_data (seg_in),
      .o_valid(seg_head_valid),
      .i_ready(seg_pop),
      .o_data (seg_head),
      .o_count(seg_count)
  );

  // Burst splitter
  logic                        walk_valid_r;
  logic      [     LINE_W-1:0] walk_line_r;
  logic      [            1:0] walk_beat_r;
  logic      [SEG_BEATS_W-1:0] walk_left_r;
  itb_tag_t                    walk_tag_r;
  itb_sid_t                    walk_sid_r;
  itb_prot_t                   walk_prot_r;
  logic      [            2:0] to_line_end;
  logic                        walk_last;
  logic      [            2:0] walk_beats;
  logic                        walk_step;

  logic                        offer_valid_r;
  itb_addr_t                   offer_addr_r;
  logic      [            1:0] offer_len_r;
  itb_tag_t                    offer_tag_r;
  itb_sid_t                    offer_sid_r;
  itb_prot_t                   offer_prot_r;
  logic                        offer_last_r;
  logic                        offer_load;

  assign to_line_end = 3'(BURST_BEATS) - {1'b0, walk_beat_r};
  assign walk_last = walk_left_r <= SEG_BEATS_W'(to_line_end);
  assign walk_beats = walk_last ? walk_left_r[2:0] : to_line_end;
  assign offer_load = !offer_valid_r || i_burst_grant;
  assign walk_step = offer_load && walk_valid_r;
  assign seg_pop = seg_head_valid && (!walk_valid_r || (walk_step && walk_last));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_valid_r <= 1'b0;
    end else if (seg_pop) begin
      walk_valid_r <= 1'b1;
    end else if (walk_step && walk_last) begin
      walk_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (seg_pop) begin
      walk_line_r <= seg_head.line;
      walk_beat_r <= seg_head.beat;
      walk_left_r <= seg_head.beats;
      walk_tag_r  <= seg_head.tag;
      walk_sid_r  <= seg_head.sid;
      walk_prot_r <= seg_head.prot;
    end else if (walk_step) begin
      walk_line_r <= walk_line_r + 1'b1;
      walk_beat_r <= '0;
      walk_left_r <= walk_left_r - SEG_BEATS_W'(walk_beats);
    end
  end

  // Offered burst
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_valid_r <= 1'b0;
    end else if (offer_load) begin
      offer_valid_r <= walk_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (walk_step) begin
      offer_addr_r <= {walk_line_r, walk_beat_r, BEAT_LSB'(0)};
      offer_len_r  <= 2'(walk_beats - 3'd1);
      offer_tag_r  <= walk_tag_r;
      offer_sid_r  <= walk_sid_r;
      offer_prot_r <= walk_prot_r;
      offer_last_r <= walk_last;
    end
  end

  // Ring accounting
  logic [           POS_W-1:0] reserve_pos_r;
  logic [          ROOM_W-1:0] room_r;
  logic [           POS_W-1:0] fill_pos_r;
  logic [          ROOM_W-1:0] avail_r;
  logic [           POS_W-1:0] read_pos_r;
  logic                        inflight_r;
  logic                        ram_ren;
  logic [                 2:0] grant_beats;
  logic [PREFETCH_COUNT_W-1:0] prefetch_count;

  assign grant_beats = i_burst_grant ? {1'b0, offer_len_r} + 3'd1 : 3'd0;
  assign ram_ren = (avail_r != '0) && ((3'(prefetch_count) + 3'(inflight_r)) < 3'(PREFETCH_DEPTH));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserve_pos_r <= '0;
      room_r        <= ROOM_W'(CAP_BEATS);
      fill_pos_r    <= '0;
      avail_r       <= '0;
      read_pos_r    <= '0;
      inflight_r    <= 1'b0;
    end else begin
      reserve_pos_r <= reserve_pos_r + POS_W'(grant_beats);
      room_r        <= room_r - ROOM_W'(grant_beats) + ROOM_W'(ram_ren);
      if (i_fill_valid) fill_pos_r <= fill_pos_r + 1'b1;
      avail_r <= avail_r + ROOM_W'(i_fill_valid) - ROOM_W'(ram_ren);
      if (ram_ren) read_pos_r <= read_pos_r + 1'b1;
      inflight_r <= ram_ren;
    end
  end

  assign o_burst_valid = offer_valid_r;
  assign o_burst_room = room_r >= (ROOM_W'(offer_len_r) + 1'b1);
  assign o_burst_addr = offer_addr_r;
  assign o_burst_len = offer_len_r;
  assign o_burst_tag = offer_tag_r;
  assign o_burst_sid = offer_sid_r;
  assign o_burst_prot = offer_prot_r;
  assign o_burst_pos = reserve_pos_r;
  assign o_burst_last = offer_last_r;
  assign o_fill_pos = fill_pos_r;

  // Ring storage
  logic       [BEAT_W-1:0] ram_data;
  logic                    ram_err;
  itb_rbeat_t              prefetch_in;
  logic                    prefetch_ready;

  itb_ram_1r1w #(
      .DEPTH(CAP_BEATS),
      .WIDTH(BEAT_W)
  ) u_ring (
      .i_clk  (i_clk),
      .i_wen  (i_fill_valid),
      .i_waddr(fill_pos_r),
      .i_wdata(i_fill_data),
      .i_ren  (ram_ren),
      .i_raddr(read_pos_r),
      .o_rdata(ram_data)
  );

  itb_ram_1r1w #(
      .DEPTH(CAP_BEATS),
      .WIDTH(1)
  ) u_ring_err (
      .i_clk  (i_clk),
      .i_wen  (i_fill_valid),
      .i_waddr(fill_pos_r),
      .i_wdata(i_fill_err),
      .i_ren  (ram_ren),
      .i_raddr(read_pos_r),
      .o_rdata(ram_err)
  );

  // Prefetch
  assign prefetch_in.data = ram_data;
  assign prefetch_in.err  = ram_err;

  // The pipe's beat leaves from the queue's head register, not its read mux.
  itb_head_fifo #(
      .T    (itb_rbeat_t),
      .DEPTH(PREFETCH_DEPTH)
  ) u_prefetch (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(inflight_r),
      .o_ready(prefetch_ready),
      .i_data (prefetch_in),
      .o_valid(o_beat_valid),
      .i_ready(i_beat_ready),
      .o_data (o_beat),
      .o_count(prefetch_count)
  );

`ifndef SYNTHESIS
  // Beats reserved but not yet written
  logic [ROOM_W-1:0] pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else begin
      pending_r <= pending_r + ROOM_W'(grant_beats) - ROOM_W'(i_fill_valid);
    end
  end

  // Occupancy and stall counters, printed with +RDMA_STATS
  longint unsigned stat_cycles;
  longint unsigned stat_occupancy;
  longint unsigned stat_occupancy_max;
  longint unsigned stat_pending;
  longint unsigned stat_bursts;
  longint unsigned stat_beats;
  longint unsigned stat_seg_full;
  longint unsigned stat_no_room;
  longint unsigned stat_not_granted;
  longint unsigned stat_wait_in_flight;
  longint unsigned stat_wait_queued;
  longint unsigned stat_wait_idle;
  longint unsigned stat_used;

  assign stat_used = longint'(CAP_BEATS) - longint'(room_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_cycles <= 0;
      stat_occupancy <= 0;
      stat_occupancy_max <= 0;
      stat_pending <= 0;
      stat_bursts <= 0;
      stat_beats <= 0;
      stat_seg_full <= 0;
      stat_no_room <= 0;
      stat_not_granted <= 0;
      stat_wait_in_flight <= 0;
      stat_wait_queued <= 0;
      stat_wait_idle <= 0;
    end else begin
      stat_cycles <= stat_cycles + 1;
      stat_occupancy <= stat_occupancy + stat_used;
      if (stat_used > stat_occupancy_max) stat_occupancy_max <= stat_used;
      stat_pending <= stat_pending + longint'(pending_r);
      stat_bursts <= stat_bursts + longint'(i_burst_grant);
      stat_beats <= stat_beats + longint'(grant_beats);
      stat_seg_full <= stat_seg_full + longint'(i_seg_valid && !seg_in_ready);
      stat_no_room <= stat_no_room + longint'(o_burst_valid && !o_burst_room);
      stat_not_granted <= stat_not_granted + longint'(o_burst_valid && o_burst_room && !i_burst_grant);
      if (i_beat_ready && !o_beat_valid) begin
        if (pending_r != '0 || avail_r != '0 || inflight_r)
          stat_wait_in_flight <= stat_wait_in_flight + 1;
        else if (seg_head_valid || walk_valid_r || offer_valid_r)
          stat_wait_queued <= stat_wait_queued + 1;
        else stat_wait_idle <= stat_wait_idle + 1;
      end
    end
  end

  final begin
    if ($test$plusargs("RDMA_STATS") && stat_cycles != 0)
      $display(
          "RDMA_STATS %m cap %0d cycles %0d occupancy avg %0.1f max %0d in_flight_beats avg %0.1f bursts %0d beats %0d seg_full %0d no_room %0d not_granted %0d pipe_wait in_flight %0d queued %0d idle %0d",
          CAP_BEATS,
          stat_cycles,
          real'(stat_occupancy) / real'(stat_cycles),
          stat_occupancy_max,
          real'(stat_pending) / real'(stat_cycles),
          stat_bursts,
          stat_beats,
          stat_seg_full,
          stat_no_room,
          stat_not_granted,
          stat_wait_in_flight,
          stat_wait_queued,
          stat_wait_idle
      );
  end

  a_room_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) room_r <= ROOM_W'(CAP_BEATS));
  a_ring_balance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (ROOM_W + 1)'(room_r) + (ROOM_W + 1)'(avail_r) + (ROOM_W + 1)'(pending_r) ==
      (ROOM_W + 1)'(CAP_BEATS));
  a_fill_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fill_valid |-> pending_r != '0);
  a_grant_needs_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_burst_grant |-> o_burst_valid && o_burst_room);
  a_burst_in_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_burst_valid |-> 3'(o_burst_addr[LINE_LSB-1:BEAT_LSB]) + 3'(o_burst_len) < 3'(BURST_BEATS));
  a_prefetch_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inflight_r |-> prefetch_ready);
  a_prefetch_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      3'(prefetch_count) + 3'(inflight_r) <= 3'(PREFETCH_DEPTH));
  a_seg_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_seg_valid |-> i_seg.bytes != '0);
  a_beat_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beat_valid && !i_beat_ready |=> o_beat_valid);
  a_beat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beat_valid && !i_beat_ready |=> o_beat == $past(
      o_beat
  ));
`endif

endmodule
