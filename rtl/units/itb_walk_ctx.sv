// Walk contexts of the tile walker, one per queue. The job and its walk
// constants sit in two small RAMs read once per grant, and the walk position,
// pairing toggle, fence state and end-of-job state of every queue sit in flops
// so eligibility is known for all queues at once. We also count the tiles each
// pipe has in flight, a short slice as half a tile, and report each job's end
// once its marker is issued.
module itb_walk_ctx
  import itb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Context writes at intake
    input logic           i_job_valid,
    input itb_job_t       i_job,
    input logic           i_info_valid,
    input itb_tag_t       i_tag,
    input itb_walk_info_t i_info,
    input logic           i_empty,

    // Grant offer, then the context read of the granted queue
    input  logic           i_grant_valid,
    input  itb_queue_t     i_grant_queue,
    input  logic           i_read,
    input  itb_queue_t     i_queue,
    output itb_coord_t     o_pos_x,
    output itb_coord_t     o_pos_y,
    output logic           o_toggle,
    output logic           o_eoj,
    output logic           o_fence,
    output itb_job_t       o_job,
    output itb_walk_info_t o_info,

    // Progress of the tile in the front end
    input logic       i_progress,
    input itb_queue_t i_fe_queue,
    input logic       i_fe_eoj,
    input logic       i_fe_fence,
    input itb_coord_t i_x0,
    input itb_coord_t i_x1,
    input itb_coord_t i_y0,
    input itb_coord_t i_y1,

    // Completion, aborts, pipes and fences
    input  logic                  i_done_valid,
    input  itb_tag_t              i_done_tag,
    output logic                  o_walk_done_valid,
    output itb_tag_t              o_walk_done_tag,
    input  logic     [  TAGS-1:0] i_aborted,
    input  logic     [ PIPES-1:0] i_tile_done,
    input  logic                  i_fence_valid,
    input  itb_tag_t              i_fence_tag,
    output logic     [QUEUES-1:0] o_backlog,
    output logic     [QUEUES-1:0] o_eligible,
    output logic     [QUEUES-1:0] o_fence_wait,
    output logic     [QUEUES-1:0] o_marker
);

  localparam int unsigned JOB_W = $bits(itb_job_t);
  localparam int unsigned INFO_W = $bits(itb_walk_info_t);
  // A pipe takes a tile while it holds less than two tiles' worth. A tile counts
  // two units from its grant, and a slice with fewer than half the job's slice
  // rows gives one back once its rows are known, because its short unpack time
  // alone would not cover the read latency of the tile behind it.
  localparam int unsigned UNIT_W = 3;
  localparam int unsigned TILE_UNITS = 2;
  localparam int unsigned INFLIGHT_UNITS = 2 * TILE_UNITS;
  localparam int unsigned TILES_MAX = INFLIGHT_UNITS;
  localparam int unsigned COUNT_W = $clog2(TILES_MAX + 1);

  // Context RAMs
  logic ram_ren;

  assign ram_ren = i_read;

  itb_ram_1r1w #(
      .DEPTH(QUEUES),
      .WIDTH(JOB_W)
  ) u_job_ram (
      .i_clk  (i_clk),
      .i_wen  (i_job_valid),
      .i_waddr(i_job.tag.queue),
      .i_wdata(i_job),
      .i_ren  (ram_ren),
      .i_raddr(i_queue),
      .o_rdata(o_job)
  );

  itb_ram_1r1w #(
      .DEPTH(QUEUES),
      .WIDTH(INFO_W)
  ) u_info_ram (
      .i_clk  (i_clk),
      .i_wen  (i_info_valid),
      .i_waddr(i_tag.queue),
      .i_wdata(i_info),
      .i_ren  (ram_ren),
      .i_raddr(i_queue),
      .o_rdata(o_info)
  );

  // Per-queue progress
  logic       [QUEUES-1:0]                busy_r;
  logic       [QUEUES-1:0]                live_r;
  logic       [QUEUES-1:0]                last_r;
  logic       [QUEUES-1:0]                parity_r;
  logic       [QUEUES-1:0]                toggle_r;
  logic       [QUEUES-1:0]                paired_r;
  logic       [QUEUES-1:0][    PIPES-1:0] pipes_r;
  itb_coord_t [QUEUES-1:0]                pos_x_r;
  itb_coord_t [QUEUES-1:0]                pos_y_r;
  logic       [ PIPES-1:0][   UNIT_W-1:0] inflight_r;
  logic       [ PIPES-1:0][TILES_MAX-1:0] short_r;
  logic       [ PIPES-1:0][  COUNT_W-1:0] tiles_r;
  logic       [ PIPES-1:0]                read_needs_r;
  logic                                   short_tile;
  logic       [QUEUES-1:0]                fence_due_r;
  logic       [QUEUES-1:0]                fence_wait_r;

  // Eligibility
  logic       [QUEUES-1:0]                eoj_next;
  logic       [QUEUES-1:0][    PIPES-1:0] needs;
  logic       [ PIPES-1:0]                pipe_full;
  logic       [QUEUES-1:0]                eligible;
  logic       [QUEUES-1:0][    PIPES-1:0] tile_needs;
  logic       [QUEUES-1:0]                eligible_r;

  for (genvar pipe = 0; pipe < PIPES; pipe++) begin : g_full
    assign pipe_full[pipe] = inflight_r[pipe] >= UNIT_W'(INFLIGHT_UNITS);
  end

  // A queue's next step is its fence marker, its end-of-job marker or a tile
  for (genvar queue = 0; queue < QUEUES; queue++) begin : g_queue
    assign eoj_next[queue] = last_r[queue] || i_aborted[{QUEUE_W'(queue), parity_r[queue]}];
    assign tile_needs[queue] = pipes_r[queue] |
        (paired_r[queue] ? (toggle_r[queue] ? 3'b010 : 3'b001) : 3'b000);
    assign needs[queue] = (eoj_next[queue] || fence_due_r[queue]) ? '0 : tile_needs[queue];
    assign eligible[queue] = live_r[queue] && !fence_wait_r[queue] &&
        (eoj_next[queue] || fence_due_r[queue] || ((tile_needs[queue] & pipe_full) == '0));
  end

  // Eligibility is registered for the scheduler, which raises a grant only for
  // a queue whose bit is set in that cycle, so the front end's grant ready need
  // not look at the queue. The bits see an abort a cycle late. Only the front
  // end's own context read and progress can withdraw eligibility, and both come
  // several cycles before it takes the next grant. Whether a granted queue gets
  // a tile or its end-of-job marker is decided at the context read, from the
  // live abort level.
  //
  // The marker bits tell the scheduler which queues would send a fence or
  // end-of-job marker on their next grant, because markers pass the cap. They
  // are registered with the eligible bits, and only that marker's own progress
  // turns a set bit back into a tile, which the scheduler's wait for the
  // marker's charge covers.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_backlog    <= '0;
      eligible_r   <= '0;
      o_fence_wait <= '0;
      o_marker     <= '0;
    end else begin
      o_backlog    <= live_r;
      eligible_r   <= eligible;
      o_fence_wait <= fence_wait_r;
      o_marker     <= live_r & (eoj_next | fence_due_r);
    end
  end

  assign o_eligible = eligible_r;

  // Job completion
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_walk_done_valid <= 1'b0;
    end else begin
      o_walk_done_valid <= i_done_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_done_valid) o_walk_done_tag <= i_done_tag;
  end

  // Granted queue
  assign o_pos_x  = pos_x_r[i_queue];
  assign o_pos_y  = pos_y_r[i_queue];
  assign o_toggle = toggle_r[i_queue];
  assign o_eoj    = eoj_next[i_queue] && !fence_due_r[i_queue];
  assign o_fence  = fence_due_r[i_queue];

  // Next walk position. Serialized jobs walk rows of tiles, the others walk columns.
  logic       tile_step;
  logic       end_x;
  logic       end_y;
  logic       end_inner;
  itb_coord_t next_x;
  itb_coord_t next_y;
  itb_coord_t start_x;
  itb_coord_t start_y;

  assign tile_step = i_progress && !i_fe_eoj && !i_fe_fence;
  assign end_x     = o_info.rev_x ? i_x0 == o_info.win.x0 : i_x1 == o_info.win.x1;
  assign end_y     = o_info.rev_y ? i_y0 == o_info.win.y0 : i_y1 == o_info.win.y1;
  assign end_inner = o_info.serial ? end_x : end_y;
  assign next_x    = o_info.rev_x ? i_x0 : i_x1;
  assign next_y    = o_info.rev_y ? i_y0 : i_y1;
  assign start_x   = o_info.rev_x ? o_info.win.x1 : o_info.win.x0;
  assign start_y   = o_info.rev_y ? o_info.win.y1 : o_info.win.y0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r     <= '0;
      live_r     <= '0;
      last_r     <= '0;
      inflight_r <= '0;
    end else begin
      // New job
      if (i_info_valid) begin
        busy_r[i_tag.queue] <= 1'b1;
        live_r[i_tag.queue] <= 1'b1;
        last_r[i_tag.queue] <= i_empty;
      end

      if (i_progress && i_fe_eoj) live_r[i_fe_queue] <= 1'b0;
      if (tile_step && end_x && end_y) last_r[i_fe_queue] <= 1'b1;

      if (o_walk_done_valid) busy_r[o_walk_done_tag.queue] <= 1'b0;

      for (int unsigned pipe = 0; pipe < PIPES; pipe++) begin
        inflight_r[pipe] <= inflight_r[pipe] +
            ((i_read && needs[i_queue][pipe]) ? UNIT_W'(TILE_UNITS) : '0) -
            UNIT_W'(tile_step && read_needs_r[pipe] && short_tile) -
            (i_tile_done[pipe] ? (short_r[pipe][0] ? UNIT_W'(1) : UNIT_W'(TILE_UNITS)) : '0);
      end
    end
  end

  // Short slices in flight per pipe, oldest first. A tile's flag goes in at its
  // progress, which always comes before its unpack finishes.
  assign short_tile = o_info.slice && !o_info.serial &&
      {1'b0, i_y1 - i_y0, 1'b0} < (COORD_W + 2)'(o_info.th);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) read_needs_r <= '0;
    else if (i_read) read_needs_r <= needs[i_queue];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      short_r <= '0;
      tiles_r <= '0;
    end else begin
      for (int unsigned pipe = 0; pipe < PIPES; pipe++) begin
        logic [TILES_MAX-1:0] flags;
        logic [  COUNT_W-1:0] count;
        flags = short_r[pipe];
        count = tiles_r[pipe];
        if (i_tile_done[pipe]) begin
          flags = flags >> 1;
          count = count - 1'b1;
        end
        if (tile_step && read_needs_r[pipe]) begin
          flags[count[$clog2(TILES_MAX)-1:0]] = short_tile;
          count = count + 1'b1;
        end
        short_r[pipe] <= flags;
        tiles_r[pipe] <= count;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      toggle_r <= '0;
    end else begin
      if (i_info_valid) toggle_r[i_tag.queue] <= 1'b0;
      if (tile_step && o_info.paired) begin
        toggle_r[i_fe_queue] <= !toggle_r[i_fe_queue];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      parity_r <= '0;
      paired_r <= '0;
      pipes_r  <= '0;
    end else if (i_info_valid) begin
      parity_r[i_tag.queue] <= i_tag.parity;
      paired_r[i_tag.queue] <= i_info.paired;
      pipes_r[i_tag.queue]  <= {i_info.usem, i_info.use2, i_info.use1 && !i_info.paired};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_info_valid) begin
      pos_x_r[i_tag.queue] <= i_info.rev_x ? i_info.win.x1 : i_info.win.x0;
      pos_y_r[i_tag.queue] <= i_info.rev_y ? i_info.win.y1 : i_info.win.y0;
    end
    if (tile_step) begin
      if (!end_inner) begin
        if (o_info.serial) pos_x_r[i_fe_queue] <= next_x;
        else pos_y_r[i_fe_queue] <= next_y;
      end else if (o_info.serial) begin
        pos_x_r[i_fe_queue] <= start_x;
        pos_y_r[i_fe_queue] <= next_y;
      end else begin
        pos_x_r[i_fe_queue] <= next_x;
        pos_y_r[i_fe_queue] <= start_y;
      end
    end
  end

  // Tile fence of a serialized job: the marker follows each tile, and the queue
  // then waits until itb_wdma reports every write before the marker answered.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fence_due_r  <= '0;
      fence_wait_r <= '0;
    end else begin
      if (i_info_valid) fence_due_r[i_tag.queue] <= 1'b0;
      if (tile_step && o_info.serial) fence_due_r[i_fe_queue] <= 1'b1;
      if (i_progress && i_fe_fence) fence_due_r[i_fe_queue] <= 1'b0;
      if (i_read && fence_due_r[i_queue]) fence_wait_r[i_queue] <= 1'b1;
      if (i_fence_valid) fence_wait_r[i_fence_tag.queue] <= 1'b0;
    end
  end

`ifndef SYNTHESIS
  for (genvar pipe = 0; pipe < PIPES; pipe++) begin : g_pipe_checks
    a_inflight_at_dispatch :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_read && needs[i_queue][pipe] |-> inflight_r[pipe] < UNIT_W'(INFLIGHT_UNITS));
    a_tile_done_has_tile :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_tile_done[pipe] |-> inflight_r[pipe] != '0 && tiles_r[pipe] != '0);
    a_inflight_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        inflight_r[pipe] <= UNIT_W'(INFLIGHT_UNITS + TILE_UNITS - 1));
    a_short_queue_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        tile_step && read_needs_r[pipe] |-> tiles_r[pipe] < COUNT_W'(TILES_MAX) ||
            i_tile_done[pipe]);
  end

  // Grants are offered only for eligible queues and act only on backlogged
  // ones, and the registered eligibility was not stale
  a_grant_offer_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_grant_valid |-> eligible_r[i_grant_queue]);
  a_grant_backlog :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read |-> live_r[i_queue]);
  a_grant_still_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read |-> eligible_r[i_queue]);

  // A job aborted by its context read gets a marker, never a tile
  a_abort_at_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read && i_aborted[{i_queue, parity_r[i_queue]}] |-> o_eoj || o_fence);

  // A grant taken on a set marker bit sends that marker
  logic [QUEUES-1:0] marker_at_grant_r;

  always_ff @(posedge i_clk) marker_at_grant_r <= o_marker;

  a_marker_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read && marker_at_grant_r[i_queue] |-> o_eoj || o_fence);

  // One end-of-job marker per job
  a_eoj_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_progress && i_fe_eoj |-> live_r[i_fe_queue] && busy_r[i_fe_queue]);
  a_walk_done_after_eoj :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_walk_done_valid |-> busy_r[o_walk_done_tag.queue] && !live_r[o_walk_done_tag.queue] &&
          o_walk_done_tag.parity == parity_r[o_walk_done_tag.queue]);
  a_walk_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_walk_done_valid |=> !o_walk_done_valid);
  a_tile_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tile_step |-> !last_r[i_fe_queue]);

  // Fences: answered once, nothing dispatched meanwhile
  a_fence_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fence_valid |-> fence_wait_r[i_fence_tag.queue] && busy_r[i_fence_tag.queue] &&
          i_fence_tag.parity == parity_r[i_fence_tag.queue]);
  a_fence_holds_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read |-> !fence_wait_r[i_queue]);
  a_fence_before_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_progress && i_fe_eoj |-> !fence_due_r[i_fe_queue] && !fence_wait_r[i_fe_queue]);
  a_fence_clear_at_intake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_info_valid |-> !fence_wait_r[i_tag.queue]);

  // Context RAM ordering
  a_job_to_free_context :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_job_valid |-> !busy_r[i_job.tag.queue]);
  a_job_ram_no_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_job_valid && ram_ren |-> i_job.tag.queue != i_queue);
  a_info_ram_no_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_info_valid && ram_ren |-> i_tag.queue != i_queue);
  a_read_live_context :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_ren |-> busy_r[i_queue]);
  a_intake_no_progress_clash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_info_valid && i_progress |-> i_tag.queue != i_fe_queue);
`endif

endmodule
