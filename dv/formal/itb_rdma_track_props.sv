// Entry ownership and release checks of itb_rdma_track at a reduced size
module itb_rdma_track_props
  import itb_pkg::*;
#(
    parameter int unsigned ENTRIES = 4,
    parameter int unsigned IDS = 2,
    localparam int unsigned POS_W = 2,
    localparam int unsigned ENTRY_W = $clog2(ENTRIES),
    localparam int unsigned COUNT_W = $clog2(ENTRIES + 1),
    localparam int unsigned ID_W = $clog2(IDS)
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_issue_valid,
    input logic      [ ID_W-1:0] i_issue_id,
    input itb_tag_t              i_issue_tag,
    input itb_addr_t             i_issue_addr,
    input logic                  i_beat_valid,
    input logic      [ ID_W-1:0] i_beat_id,
    input logic      [      1:0] i_beat_resp,
    input logic                  i_watch
);

  localparam int unsigned BEAT_LSB = $clog2(BEAT_BYTES);

  logic [COUNT_W-1:0] free_count;
  logic               release_valid;
  itb_queue_t         release_queue;
  logic               issue;
  logic               beat;
  logic               last;
  itb_addr_t          issue_addr;

  // Legal stimulus: an issue needs a free entry and a beat needs a joined burst of its
  // ID. Bursts of ID n have n + 1 beats, so the last beat is known without a list of
  // lengths.
  logic [COUNT_W-1:0] listed_r    [IDS];
  logic [        1:0] beat_index_r[IDS];
  logic               id_ok;
  logic               beat_id_ok;
  logic [        1:0] issue_len;

  assign id_ok      = 32'(i_issue_id) < IDS;
  assign beat_id_ok = 32'(i_beat_id) < IDS;
  assign issue      = i_issue_valid && id_ok && (free_count != '0);
  assign beat       = i_beat_valid && beat_id_ok && (listed_r[i_beat_id] != '0);
  assign last       = beat_index_r[i_beat_id] == 2'(i_beat_id);
  assign issue_len  = 2'(i_issue_id);
  assign issue_addr = {i_issue_addr[ADDR_W-1:BEAT_LSB], BEAT_LSB'(0)};

  itb_rdma_track #(
      .ENTRIES(ENTRIES),
      .IDS    (IDS),
      .POS_W  (POS_W)
  ) u_track (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .o_free_count   (free_count),
      .i_issue_valid  (issue),
      .i_issue_id     (i_issue_id),
      .i_issue_tag    (i_issue_tag),
      .i_issue_addr   (issue_addr),
      .i_issue_len    (issue_len),
      .i_issue_pos    ('0),
      .i_beat_valid   (beat),
      .i_beat_id      (i_beat_id),
      .i_beat_resp    (i_beat_resp),
      .i_beat_last    (last),
      .i_beat_pos     ('0),
      .o_release_valid(release_valid),
      .o_release_queue(release_queue),
      .o_err_valid    (),
      .o_err          (),
      .o_bytes_valid  (),
      .o_bytes        ()
  );

  // Join one cycle after issue, as in the tracker
  logic            join_r;
  logic [ID_W-1:0] join_id_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      join_r       <= 1'b0;
      join_id_r    <= '0;
    end else begin
      join_r       <= issue;
      join_id_r    <= i_issue_id;
    end
  end

  // Reference lists and beat positions
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int id = 0; id < IDS; id++) begin
        listed_r[id]     <= '0;
        beat_index_r[id] <= '0;
      end
    end else begin
      for (int id = 0; id < IDS; id++) begin
        listed_r[id] <= listed_r[id] + COUNT_W'(join_r && (join_id_r == ID_W'(id)))
            - COUNT_W'(beat && last && (i_beat_id == ID_W'(id)));
        if (beat && (i_beat_id == ID_W'(id))) begin
          beat_index_r[id] <= last ? 2'd0 : beat_index_r[id] + 2'd1;
        end
      end
    end
  end

  // Outstanding bursts, from issue to release
  logic [COUNT_W-1:0] outstanding_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) outstanding_r <= '0;
    else outstanding_r <= outstanding_r + COUNT_W'(issue) - COUNT_W'(release_valid);
  end

  // Entry ownership
  logic [ENTRIES-1:0] owned_r;
  logic [ENTRY_W-1:0] alloc_entry;
  logic [ENTRY_W-1:0] release_entry;

  assign alloc_entry   = u_track.alloc_entry;
  assign release_entry = u_track.release_entry;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owned_r <= '0;
    end else begin
      if (release_valid) owned_r[release_entry] <= 1'b0;
      if (join_r) owned_r[alloc_entry] <= 1'b1;
    end
  end

  // One watched burst: its entry, the bursts ahead of it in its ID, and its release
  logic               watch_armed_r;
  logic               watch_join_r;
  logic               watch_live_r;
  logic               watch_due_r;
  logic [   ID_W-1:0] watch_id_r;
  itb_queue_t         watch_queue_r;
  logic [ENTRY_W-1:0] watch_entry_r;
  logic [COUNT_W-1:0] watch_ahead_r;
  logic               watch_pop;
  logic               watch_head;

  assign watch_pop  = beat && last && (i_beat_id == watch_id_r);
  assign watch_head = watch_live_r && (watch_ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_armed_r <= 1'b0;
      watch_join_r  <= 1'b0;
      watch_live_r  <= 1'b0;
      watch_due_r   <= 1'b0;
      watch_id_r    <= '0;
      watch_queue_r <= '0;
      watch_entry_r <= '0;
      watch_ahead_r <= '0;
    end else begin
      watch_join_r <= 1'b0;
      watch_due_r  <= 1'b0;
      if (issue && i_watch && !watch_armed_r) begin
        watch_armed_r <= 1'b1;
        watch_join_r  <= 1'b1;
        watch_id_r    <= i_issue_id;
        watch_queue_r <= i_issue_tag.queue;
      end
      if (watch_join_r) begin
        watch_live_r  <= 1'b1;
        watch_entry_r <= alloc_entry;
        watch_ahead_r <= listed_r[watch_id_r] - COUNT_W'(watch_pop);
      end else if (watch_live_r && watch_pop) begin
        if (watch_ahead_r == '0) begin
          watch_live_r <= 1'b0;
          watch_due_r  <= 1'b1;
        end else begin
          watch_ahead_r <= watch_ahead_r - 1'b1;
        end
      end
    end
  end

`ifdef FORMAL
  // Reset in the first cycle
  logic init_r;

  initial init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  always_comb begin
    if (i_rst_n) begin
      // Counts
      assert (free_count <= COUNT_W'(ENTRIES));
      assert (free_count + outstanding_r == COUNT_W'(ENTRIES));

      // Exclusive ownership, freed exactly once
      if (join_r) assert (!owned_r[alloc_entry]);
      if (release_valid) assert (owned_r[release_entry]);
      if (release_valid && join_r) assert (release_entry != alloc_entry);

      // The watched burst releases its own entry on its last beat
      if (watch_due_r) assert (release_valid);
      if (watch_due_r) assert (release_entry == watch_entry_r);
      if (watch_due_r) assert (release_queue == watch_queue_r);
      if (release_valid && watch_live_r) assert (release_entry != watch_entry_r);
      if (watch_live_r) assert (owned_r[watch_entry_r]);
      if (watch_live_r) assert (watch_ahead_r < listed_r[watch_id_r]);
      if (beat && watch_head && (i_beat_id == watch_id_r)) begin
        assert (u_track.head_r[watch_id_r] == watch_entry_r);
      end
    end
  end
`endif

`ifdef VERILATOR
  // Concurrent copies
  // verilator lint_off CMPCONST
  p_free_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_count <= COUNT_W'(ENTRIES));
  // verilator lint_on CMPCONST
  p_free_balance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      free_count + outstanding_r == COUNT_W'(ENTRIES));
  p_alloc_unowned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) join_r |-> !owned_r[alloc_entry]);
  p_release_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) release_valid |-> owned_r[release_entry]);
  p_release_not_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      release_valid && join_r |-> release_entry != alloc_entry);
  p_watch_released :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      watch_live_r && watch_head && watch_pop |=> release_valid && release_entry == watch_entry_r
      && release_queue == watch_queue_r);
  p_watch_not_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      release_valid && watch_live_r |-> release_entry != watch_entry_r);
  p_watch_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) watch_live_r |-> owned_r[watch_entry_r]);
  p_watch_listed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      watch_live_r |-> watch_ahead_r < listed_r[watch_id_r]);
  p_watch_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat && watch_head && i_beat_id == watch_id_r |-> u_track.head_r[watch_id_r] == watch_entry_r);
`endif

endmodule
