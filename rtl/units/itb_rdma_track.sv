// Read burst tracker. The outstanding bursts share one pool of entries, kept as one
// in-order linked list per read ID because data of one ID returns in issue order.
// An issued burst takes a recycled entry (or a never-used one after reset) and joins
// the tail of its ID's list; RLAST pops the head. The entry is read one cycle after
// each beat to report bytes and the first error of the burst, then recycled. Errors
// of ID 0 are not reported, because itb_desc charges a descriptor or table beat to
// the job that fetched it, which an ID 0 entry does not name.
module itb_rdma_track
  import itb_pkg::*;
#(
    parameter int unsigned ENTRIES = RD_ENTRIES,
    parameter int unsigned IDS = 6,
    parameter int unsigned POS_W = 9,
    localparam int unsigned ENTRY_W = $clog2(ENTRIES),
    localparam int unsigned COUNT_W = $clog2(ENTRIES + 1),
    localparam int unsigned ID_W = $clog2(IDS)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    output logic [COUNT_W-1:0] o_free_count,

    // Issue
    input logic                  i_issue_valid,
    input logic      [ ID_W-1:0] i_issue_id,
    input itb_tag_t              i_issue_tag,
    input itb_addr_t             i_issue_addr,
    input logic      [      1:0] i_issue_len,
    input logic      [POS_W-1:0] i_issue_pos,

    // Accepted read beats
    input logic             i_beat_valid,
    input logic [ ID_W-1:0] i_beat_id,
    input logic [      1:0] i_beat_resp,
    input logic             i_beat_last,
    input logic [POS_W-1:0] i_beat_pos,

    // Released bursts, errors and byte counts
    output logic        o_release_valid,
    output itb_queue_t  o_release_queue,
    output logic        o_err_valid,
    output itb_buserr_t o_err,
    output logic        o_bytes_valid,
    output itb_bytes_t  o_bytes
);

  localparam int unsigned BEAT_LSB = $clog2(BEAT_BYTES);

  typedef struct packed {
    itb_tag_t                 tag;
    logic [ADDR_W-1:BEAT_LSB] addr;
    logic [1:0]               len;
    logic [POS_W-1:0]         pos;
  } entry_t;

  // Join stage
  // A burst takes its entry and joins its list one cycle after the grant, which keeps
  // the list update off the arbitration path. Its data cannot arrive before then.
  entry_t            issue_entry;
  logic              join_valid_r;
  logic   [ID_W-1:0] join_id_r;
  entry_t            join_entry_r;

  always_comb begin
    issue_entry.tag  = i_issue_tag;
    issue_entry.addr = i_issue_addr[ADDR_W-1:BEAT_LSB];
    issue_entry.len  = i_issue_len;
    issue_entry.pos  = i_issue_pos;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      join_valid_r <= 1'b0;
    end else begin
      join_valid_r <= i_issue_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_issue_valid) begin
      join_id_r    <= i_issue_id;
      join_entry_r <= issue_entry;
    end
  end

  // Free entries
  logic [ENTRY_W-1:0] recycle_head;
  logic               recycle_valid;
  logic [COUNT_W-1:0] recycle_count;
  logic [COUNT_W-1:0] fresh_r;
  logic [COUNT_W-1:0] free_count_r;
  logic [ENTRY_W-1:0] alloc_entry;
  logic               release_valid;
  logic [ENTRY_W-1:0] release_entry;
  logic               recycle_ready;

  assign alloc_entry  = recycle_valid ? recycle_head : ENTRY_W'(fresh_r);
  assign o_free_count = free_count_r;

  itb_fifo #(
      .T    (logic [ENTRY_W-1:0]),
      .DEPTH(ENTRIES)
  ) u_recycle (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(release_valid),
      .o_ready(recycle_ready),
      .i_data (release_entry),
      .o_valid(recycle_valid),
      .i_ready(join_valid_r),
      .o_data (recycle_head),
      .o_count(recycle_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r      <= '0;
      free_count_r <= COUNT_W'(ENTRIES);
    end else begin
      if (join_valid_r && !recycle_valid) fresh_r <= fresh_r + 1'b1;
      free_count_r <= free_count_r - COUNT_W'(i_issue_valid) + COUNT_W'(release_valid);
    end
  end

  // Per-ID lists
  logic [ENTRY_W-1:0] head_r  [    IDS];
  logic [ENTRY_W-1:0] tail_r  [    IDS];
  logic [COUNT_W-1:0] listed_r[    IDS];
  logic [ENTRY_W-1:0] next_r  [ENTRIES];
  logic               pop;

  assign pop = i_beat_valid && i_beat_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int id = 0; id < IDS; id++) begin
        head_r[id]   <= '0;
        tail_r[id]   <= '0;
        listed_r[id] <= '0;
      end
    end else begin
      for (int id = 0; id < IDS; id++) begin
        logic append_here;
        logic pop_here;
        append_here = join_valid_r && (join_id_r == ID_W'(id));
        pop_here    = pop && (i_beat_id == ID_W'(id));

        // A list that empties while a burst joins takes the new entry as head.
        if (append_here && ((listed_r[id] == '0) || (pop_here && (listed_r[id] == COUNT_W'(1))))) begin
          head_r[id] <= alloc_entry;
        end else if (pop_here) begin
          head_r[id] <= next_r[head_r[id]];
        end

        if (append_here) tail_r[id] <= alloc_entry;
        listed_r[id] <= listed_r[id] + COUNT_W'(append_here) - COUNT_W'(pop_here);
      end
    end
  end

  // Links are only read behind a nonzero count, so they need no reset
  always_ff @(posedge i_clk) begin
    if (join_valid_r && (listed_r[join_id_r] != '0)) begin
      next_r[tail_r[join_id_r]] <= alloc_entry;
    end
  end

  // Entry store
  entry_t beat_entry;

  // The enables are held off in reset because the entry pointers are not yet
  // reset in its first cycle and may point past the last entry.
  itb_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH($bits(entry_t))
  ) u_entries (
      .i_clk  (i_clk),
      .i_wen  (i_rst_n && join_valid_r),
      .i_waddr(alloc_entry),
      .i_wdata(join_entry_r),
      .i_ren  (i_rst_n && i_beat_valid),
      .i_raddr(head_r[i_beat_id]),
      .o_rdata(beat_entry)
  );

  // Beat lookup stage
  logic               look_valid_r;
  logic [   ID_W-1:0] look_id_r;
  logic [        1:0] look_resp_r;
  logic               look_last_r;
  logic [ENTRY_W-1:0] look_entry_r;
  logic [    IDS-1:0] err_seen_r;
  logic               look_err;
  logic               first_err;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      look_valid_r <= 1'b0;
    end else begin
      look_valid_r <= i_beat_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    look_id_r    <= i_beat_id;
    look_resp_r  <= i_beat_resp;
    look_last_r  <= i_beat_last;
    look_entry_r <= head_r[i_beat_id];
  end

  assign look_err        = look_resp_r[1];
  assign first_err       = look_valid_r && look_err && (look_id_r != '0) && !err_seen_r[look_id_r];
  assign release_valid   = look_valid_r && look_last_r;
  assign release_entry   = look_entry_r;
  assign o_release_valid = release_valid;
  assign o_release_queue = beat_entry.tag.queue;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_seen_r <= '0;
    end else if (look_valid_r) begin
      err_seen_r[look_id_r] <= !look_last_r && (err_seen_r[look_id_r] || look_err);
    end
  end

  // Reports
  logic        err_valid_r;
  itb_buserr_t err_r;
  logic        bytes_valid_r;
  itb_bytes_t  bytes_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r   <= 1'b0;
      bytes_valid_r <= 1'b0;
    end else begin
      err_valid_r   <= first_err;
      bytes_valid_r <= look_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (first_err) begin
      err_r.tag  <= beat_entry.tag;
      err_r.resp <= look_resp_r;
      err_r.addr <= {beat_entry.addr, BEAT_LSB'(0)};
    end
    if (look_valid_r) begin
      bytes_r.queue <= beat_entry.tag.queue;
      bytes_r.bytes <= 6'(BEAT_BYTES);
    end
  end

  assign o_err_valid   = err_valid_r;
  assign o_err         = err_r;
  assign o_bytes_valid = bytes_valid_r;
  assign o_bytes       = bytes_r;

`ifndef SYNTHESIS
  // Beat count and first ring slot of each burst, checked against the entry
  logic [      1:0] beat_index_r [IDS];
  logic [      1:0] look_index_r;
  logic [POS_W-1:0] look_pos_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int id = 0; id < IDS; id++) beat_index_r[id] <= '0;
    end else if (i_beat_valid) begin
      beat_index_r[i_beat_id] <= i_beat_last ? 2'd0 : beat_index_r[i_beat_id] + 2'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    look_index_r <= beat_index_r[i_beat_id];
    look_pos_r   <= i_beat_pos;
  end

  a_free_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_count_r <= COUNT_W'(ENTRIES));
  a_free_balance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      free_count_r == COUNT_W'(ENTRIES) - fresh_r + recycle_count - COUNT_W'(join_valid_r));
  a_join_has_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      join_valid_r |-> recycle_valid || (fresh_r < COUNT_W'(ENTRIES)));
  a_issue_has_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue_valid |-> free_count_r != '0);
  a_recycle_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) release_valid |-> recycle_ready);
  a_issue_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_issue_valid |-> i_issue_addr[BEAT_LSB-1:0] == '0);
  a_issue_id_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue_valid |-> 32'(i_issue_id) < IDS);
  a_beat_has_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat_valid |-> 32'(i_beat_id) < IDS && listed_r[i_beat_id] != '0);
  a_beat_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      look_valid_r |-> (look_last_r ? look_index_r == beat_entry.len
                                    : look_index_r < beat_entry.len));
  a_beat_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      look_valid_r && (look_id_r != '0) && (look_index_r == '0) |-> look_pos_r == beat_entry.pos);
  a_err_surface_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_err_valid |-> $past(
      i_beat_valid, 2
  ) && $past(
      i_beat_resp[1], 2
  ) && ($past(
      i_beat_id, 2
  ) != '0));
`endif

endmodule
