// Completion of write jobs. An end-of-job marker parks in its tag's slot, so
// other jobs' beats keep flowing, and counts the job's written bytes meanwhile.
// Once every write of the tag has responded we ask for the completion record,
// or retire an aborted job without one. A job waits for its older sibling of
// the same queue to retire, which keeps records and retirements in job order.
module itb_wdma_eoj
  import itb_pkg::*;
#(
    parameter int unsigned SID_W = 16,
    localparam int unsigned BYTES_W = 6,
    localparam int unsigned RECORD_BYTES_W = 32
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_park_valid,
    input  itb_tag_t                        i_park_tag,
    input  itb_addr_t                       i_park_addr,
    input  itb_index_t                      i_park_index,
    input  logic       [         SID_W-1:0] i_park_sid,
    input  itb_prot_t                       i_park_prot,
    input  logic       [          TAGS-1:0] i_idle,
    input  logic       [          TAGS-1:0] i_aborted,
    input  logic                            i_bytes_valid,
    input  itb_tag_t                        i_bytes_tag,
    input  logic       [       BYTES_W-1:0] i_bytes,
    input  logic                            i_retired_valid,
    input  itb_tag_t                        i_retired_tag,
    output logic                            o_sel_valid,
    output logic                            o_rec_valid,
    input  logic                            i_rec_ready,
    output itb_tag_t                        o_rec_tag,
    output itb_addr_t                       o_rec_addr,
    output itb_index_t                      o_rec_index,
    output logic       [RECORD_BYTES_W-1:0] o_rec_bytes,
    output logic       [         SID_W-1:0] o_rec_sid,
    output itb_prot_t                       o_rec_prot,
    output logic                            o_drop_valid,
    input  logic                            i_drop_ready,
    output itb_tag_t                        o_drop_tag
);

  localparam int unsigned HALF_W = RECORD_BYTES_W / 2;

  typedef struct packed {
    itb_addr_t        addr;
    itb_index_t       index;
    logic [SID_W-1:0] sid;
    itb_prot_t        prot;
  } payload_t;

  typedef logic [HALF_W-1:0] half_t;

  logic     [TAGS-1:0] parked_r;
  logic     [TAGS-1:0] issued_r;
  logic     [TAGS-1:0] behind_r;
  half_t    [TAGS-1:0] bytes_low_r;
  half_t    [TAGS-1:0] bytes_high_r;
  logic                carry_valid_r;
  itb_tag_t            carry_tag_r;
  logic                sel_valid_r;
  itb_tag_t            sel_tag_r;

  logic     [TAGS-1:0] counting;
  logic     [TAGS-1:0] ready;
  logic     [TAGS-1:0] freed;
  logic                pick;
  itb_tag_t            pick_tag;
  logic                aborted;
  logic                rec_done;
  logic                drop_done;
  logic     [HALF_W:0] low_sum;
  payload_t            park_payload;
  payload_t            sel_payload;

  function automatic itb_tag_t first_tag(logic [TAGS-1:0] vector);
    itb_tag_t tag;
    tag = '0;
    for (int t = TAGS - 1; t >= 0; t--) begin
      if (vector[t]) tag = itb_tag_t'(t);
    end
    return tag;
  endfunction

  function automatic itb_tag_t sibling(itb_tag_t tag);
    return '{queue: tag.queue, parity: !tag.parity};
  endfunction

  // Ready slots. A tag with a byte update still in flight waits a cycle or two so
  // the record carries the final count.
  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      counting[t] = (i_bytes_valid && (tag_index(i_bytes_tag) == TAG_W'(t))) ||
          (carry_valid_r && (tag_index(carry_tag_r) == TAG_W'(t)));
    end
  end

  assign ready        = parked_r & ~issued_r & ~behind_r & i_idle & ~counting;
  assign pick         = !sel_valid_r && (|ready);
  assign pick_tag     = first_tag(ready);

  // Selected slot
  assign aborted      = i_aborted[tag_index(sel_tag_r)];
  assign o_sel_valid  = sel_valid_r;
  assign o_rec_valid  = sel_valid_r && !aborted;
  assign o_drop_valid = sel_valid_r && aborted;
  assign o_drop_tag   = sel_tag_r;
  assign rec_done     = o_rec_valid && i_rec_ready;
  assign drop_done    = o_drop_valid && i_drop_ready;

  always_comb begin
    freed = '0;
    if (i_retired_valid) freed[tag_index(i_retired_tag)] = 1'b1;
    if (drop_done) freed[tag_index(sel_tag_r)] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      parked_r    <= '0;
      issued_r    <= '0;
      behind_r    <= '0;
      sel_valid_r <= 1'b0;
      sel_tag_r   <= '0;
    end else begin
      for (int t = 0; t < TAGS; t++) begin
        if (freed[t]) begin
          parked_r[t]   <= 1'b0;
          issued_r[t]   <= 1'b0;
          behind_r[t^1] <= 1'b0;
        end
      end
      if (rec_done) issued_r[tag_index(sel_tag_r)] <= 1'b1;
      if (i_park_valid) begin
        parked_r[tag_index(i_park_tag)] <= 1'b1;
        behind_r[tag_index(
            i_park_tag
        )] <= parked_r[tag_index(
            sibling(i_park_tag)
        )] && !freed[tag_index(
            sibling(i_park_tag)
        )];
      end
      if (rec_done || drop_done) sel_valid_r <= 1'b0;
      if (pick) begin
        sel_valid_r <= 1'b1;
        sel_tag_r   <= pick_tag;
      end
    end
  end

  // Parked marker fields
  assign park_payload = '{
          addr: i_park_addr,
          index: i_park_index,
          sid: i_park_sid,
          prot: i_park_prot
      };

  itb_ram_1r1w #(
      .DEPTH(TAGS),
      .WIDTH($bits(payload_t))
  ) u_payload (
      .i_clk  (i_clk),
      .i_wen  (i_park_valid),
      .i_waddr(tag_index(i_park_tag)),
      .i_wdata(park_payload),
      .i_ren  (pick),
      .i_raddr(tag_index(pick_tag)),
      .o_rdata(sel_payload)
  );

  // Job byte counts, split in two halves with the carry a cycle late
  assign low_sum = {1'b0, bytes_low_r[tag_index(i_bytes_tag)]} + (HALF_W + 1)'(i_bytes);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bytes_low_r   <= '0;
      bytes_high_r  <= '0;
      carry_valid_r <= 1'b0;
      carry_tag_r   <= '0;
    end else begin
      carry_valid_r <= i_bytes_valid && low_sum[HALF_W];
      carry_tag_r   <= i_bytes_tag;
      if (i_bytes_valid) bytes_low_r[tag_index(i_bytes_tag)] <= low_sum[HALF_W-1:0];
      if (carry_valid_r) begin
        bytes_high_r[tag_index(carry_tag_r)] <= bytes_high_r[tag_index(carry_tag_r)] + 1'b1;
      end
      if (rec_done || drop_done) begin
        bytes_low_r[tag_index(sel_tag_r)]  <= '0;
        bytes_high_r[tag_index(sel_tag_r)] <= '0;
      end
    end
  end

  assign o_rec_tag   = sel_tag_r;
  assign o_rec_addr  = sel_payload.addr;
  assign o_rec_index = sel_payload.index;
  assign o_rec_sid   = sel_payload.sid;
  assign o_rec_prot  = sel_payload.prot;
  assign o_rec_bytes = {bytes_high_r[tag_index(sel_tag_r)], bytes_low_r[tag_index(sel_tag_r)]};

`ifndef SYNTHESIS
  a_park_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_park_valid |-> !parked_r[tag_index(
      i_park_tag
  )]);
  a_retire_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_retired_valid |-> issued_r[tag_index(
      i_retired_tag
  )]);
  a_done_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (rec_done || drop_done) |-> i_idle[tag_index(
      sel_tag_r
  )]);
  a_no_count_after_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (rec_done || drop_done) |-> !counting[tag_index(
      sel_tag_r
  )]);
  a_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sel_valid_r |-> !behind_r[tag_index(
      sel_tag_r
  )]);
`endif

endmodule
