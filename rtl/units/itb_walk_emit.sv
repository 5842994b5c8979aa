// Holds up to two tile plans and sends them out in dispatch order.
// The front end writes a plan's commands and row templates and the mapping pipe
// fills in each stream's first row. Three row sequencers then work on the plans
// independently: itb_walk_fetch issues read segments, this module sends the unit
// commands and unpack rows, and itb_walk_charge counts the tile's read beats for
// the scheduler charge.
module itb_walk_emit
  import itb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Tile plan from the front end
    input  logic                                        i_tile_valid,
    output logic                                        o_tile_room,
    output logic                                        o_tile_room_next,
    output logic                                        o_tile_entry,
    input  logic                                        i_tile_eoj,
    input  itb_queue_t                                  i_tile_queue,
    input  logic                                        i_tile_slice,
    input  logic         [TILE_BYTES_W:0]               i_tile_bytes,
    input  logic         [           1:0]               i_tile_sc_en,
    input  itb_sccmd_t   [           1:0]               i_tile_sccmd,
    input  itb_rotcmd_t  [           1:0]               i_tile_rotcmd,
    input  itb_compcmd_t                                i_tile_compcmd,
    input  itb_packcmd_t                                i_tile_packcmd,
    input  logic         [     PIPES-1:0]               i_tile_row_en,
    input  itb_uprow_t   [     PIPES-1:0]               i_tile_uprow,
    input  itb_rdseg_t   [     PIPES-1:0]               i_tile_rdseg,
    input  logic         [     PIPES-1:0][STRIDE_W-1:0] i_tile_stride,
    input  logic         [     PIPES-1:0]               i_tile_down,

    // First rows from the mapping pipe
    input logic                          i_map_valid,
    input logic       [             1:0] i_map_slot,
    input logic                          i_map_entry,
    input itb_addr_t                     i_map_addr,
    input logic       [  ROWBYTES_W-1:0] i_map_bytes,
    input logic       [ WALK_SKIP_W-1:0] i_map_skip,
    input logic       [     ROWPX_W-1:0] i_map_row_px,
    input itb_coord_t                    i_map_wrap_px,
    input logic       [  ROWBYTES_W-1:0] i_map_full_bytes,
    input logic       [  ROWBYTES_W-1:0] i_map_tail_bytes,
    input logic                          i_map_loop,
    input logic       [             2:0] i_map_left_bitoff,
    input logic                          i_map_left_odd,
    input logic                          i_map_wrap,
    input itb_coord_t                    i_map_to_wrap,
    input itb_coord_t                    i_map_wrap_rows,
    input logic       [WALK_DELTA_W-1:0] i_map_wrap_delta,
    input itb_coord_t                    i_map_row_y,
    input itb_addr_t                     i_map_c_addr,
    input itb_addr_t                     i_map_c_edge,
    input itb_coord_t                    i_map_c_top,
    input itb_coord_t                    i_map_c_bottom,
    input logic       [    STRIDE_W-1:0] i_map_c_stride,
    input logic       [     ROWPX_W-1:0] i_map_full_pairs,
    input logic                          i_map_full_pair_rep,
    input logic       [     ROWPX_W-1:0] i_map_tail_pairs,
    input logic                          i_map_tail_pair_rep,
    input logic       [     ROWPX_W-1:0] i_map_px,
    input logic       [     ROWPX_W-1:0] i_map_rep_r,
    input logic       [             2:0] i_map_bitoff,
    input logic       [             3:0] i_map_rep_l,
    input logic                          i_map_odd,
    input logic       [     ROWPX_W-1:0] i_map_pairs,
    input logic                          i_map_pair_rep,
    input logic       [   TILEDIM_W-1:0] i_map_in_w,
    input logic       [   TILEDIM_W-1:0] i_map_in_h,
    input logic       [      FRAC_W-1:0] i_map_h_phase,
    input logic       [      FRAC_W-1:0] i_map_v_phase,
    input logic       [   TILEDIM_W-1:0] i_map_hold,
    input logic       [   TILEDIM_W-1:0] i_map_adv,

    // Job completion and charge
    output logic        o_done_valid,
    output itb_tag_t    o_done_tag,
    output logic        o_charge_valid,
    output itb_charge_t o_charge,

    // Commands and rows
    output logic                     o_rdseg_valid,
    input  logic                     i_rdseg_ready,
    output itb_rdseg_t               o_rdseg,
    output logic         [PIPES-1:0] o_uprow_valid,
    input  logic         [PIPES-1:0] i_uprow_ready,
    output itb_uprow_t   [PIPES-1:0] o_uprow,
    output logic         [      1:0] o_sccmd_valid,
    input  logic         [      1:0] i_sccmd_ready,
    output itb_sccmd_t   [      1:0] o_sccmd,
    output logic         [      1:0] o_rotcmd_valid,
    input  logic         [      1:0] i_rotcmd_ready,
    output itb_rotcmd_t  [      1:0] o_rotcmd,
    output logic                     o_compcmd_valid,
    input  logic                     i_compcmd_ready,
    output itb_compcmd_t             o_compcmd,
    output logic                     o_packcmd_valid,
    input  logic                     i_packcmd_ready,
    output itb_packcmd_t             o_packcmd
);

  localparam int unsigned ENTRIES = 2;
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned MASK_SLOT = 2;
  localparam int unsigned OFFSET_W = 5;

  typedef enum logic [1:0] {
    EM_IDLE,
    EM_CMD,
    EM_ROWS,
    EM_END
  } emit_state_e;

  // Plan entries, packed so synthesis keeps them as registers rather than a memory
  itb_walk_plan_t [ENTRIES-1:0] plan_r;
  logic           [ENTRIES-1:0] allocated_r;
  logic           [ENTRIES-1:0] mapped_r;
  logic           [ENTRIES-1:0] fetched_r;
  logic           [ENTRIES-1:0] charged_r;
  logic                         fetch_done;
  logic                         charge_done;
  logic                         fetch_ptr_r;
  logic                         charge_ptr_r;
  logic                         wr_ptr_r;
  logic                         rd_ptr_r;
  logic                         release_entry;

  assign o_tile_room  = !allocated_r[wr_ptr_r];
  assign o_tile_entry = wr_ptr_r;

  // Room in the next cycle, for the front end's grant ready
  logic [ENTRIES-1:0] allocated_nxt;
  logic               wr_ptr_nxt;

  always_comb begin
    allocated_nxt = allocated_r;
    if (i_tile_valid) allocated_nxt[wr_ptr_r] = 1'b1;
    if (release_entry) allocated_nxt[rd_ptr_r] = 1'b0;
  end

  assign wr_ptr_nxt       = wr_ptr_r ^ i_tile_valid;
  assign o_tile_room_next = !allocated_nxt[wr_ptr_nxt];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      allocated_r  <= '0;
      mapped_r     <= '0;
      fetched_r    <= '0;
      charged_r    <= '0;
      wr_ptr_r     <= 1'b0;
      rd_ptr_r     <= 1'b0;
      fetch_ptr_r  <= 1'b0;
      charge_ptr_r <= 1'b0;
    end else begin
      allocated_r <= allocated_nxt;
      wr_ptr_r    <= wr_ptr_nxt;
      if (i_map_valid && i_map_slot == 2'(MASK_SLOT)) begin
        mapped_r[i_map_entry] <= 1'b1;
      end
      if (fetch_done) begin
        fetched_r[fetch_ptr_r] <= 1'b1;
        fetch_ptr_r            <= !fetch_ptr_r;
      end
      if (charge_done) begin
        charged_r[charge_ptr_r] <= 1'b1;
        charge_ptr_r            <= !charge_ptr_r;
      end
      if (release_entry) begin
        mapped_r[rd_ptr_r]  <= 1'b0;
        fetched_r[rd_ptr_r] <= 1'b0;
        charged_r[rd_ptr_r] <= 1'b0;
        rd_ptr_r            <= !rd_ptr_r;
      end
    end
  end

  // Plan writes
  //
  // Every entry and slot is written under its own enable with constant
  // indices. Writing through i_map_entry and i_map_slot directly made Yosys
  // build a shift of the whole plan for each field, and synthesis did not end.
  logic [ENTRIES-1:0] tile_write;
  logic [ENTRIES-1:0][PIPES-1:0] map_write;

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_plan_write
    assign tile_write[entry] = i_tile_valid && wr_ptr_r == 1'(entry);
    for (genvar slot = 0; slot < PIPES; slot++) begin : g_slot
      assign map_write[entry][slot] = i_map_valid && i_map_entry == 1'(entry) &&
          i_map_slot == 2'(slot);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (tile_write[entry]) begin
        plan_r[entry] <= '{
            eoj: i_tile_eoj,
            owner: i_tile_queue,
            slice: i_tile_slice,
            bytes: i_tile_bytes,
            sc_en: i_tile_sc_en,
            sccmd: i_tile_sccmd,
            rotcmd: i_tile_rotcmd,
            comp: i_tile_compcmd,
            pack: i_tile_packcmd,
            row_en: i_tile_row_en,
            uprow: i_tile_uprow,
            rdseg: i_tile_rdseg,
            stride: i_tile_stride,
            down: i_tile_down,
            default: '0
        };
      end

      for (int slot = 0; slot < PIPES; slot++) begin
        if (map_write[entry][slot]) begin
          plan_r[entry].rows[slot] <= i_map_in_h;
          plan_r[entry].hold[slot] <= i_map_hold;
          plan_r[entry].adv[slot] <= i_map_adv;
          plan_r[entry].rdseg[slot].addr <= i_map_addr;
          plan_r[entry].rdseg[slot].bytes <= i_map_bytes;
          plan_r[entry].skip[slot] <= i_map_skip;
          plan_r[entry].wrap_px[slot] <= i_map_wrap_px;
          plan_r[entry].full_bytes[slot] <= i_map_full_bytes;
          plan_r[entry].tail_bytes[slot] <= i_map_tail_bytes;
          plan_r[entry].left_bitoff[slot] <= i_map_left_bitoff;
          plan_r[entry].left_odd[slot] <= i_map_left_odd;
          plan_r[entry].wrap[slot] <= i_map_wrap;
          plan_r[entry].to_wrap[slot] <= i_map_to_wrap;
          plan_r[entry].wrap_rows[slot] <= i_map_wrap_rows;
          plan_r[entry].wrap_delta[slot] <= i_map_wrap_delta;
          plan_r[entry].y[slot] <= i_map_row_y;
          plan_r[entry].c_en[slot] <= slot != MASK_SLOT && !plan_r[entry].uprow[slot].solid &&
              plan_r[entry].uprow[slot].fmt == FMT_YUV420_2P;
          plan_r[entry].c_addr[slot] <= i_map_c_addr;
          plan_r[entry].c_edge[slot] <= i_map_c_edge;
          plan_r[entry].c_top[slot] <= i_map_c_top;
          plan_r[entry].c_bottom[slot] <= i_map_c_bottom;
          plan_r[entry].c_stride[slot] <= i_map_c_stride;
          plan_r[entry].full_pairs[slot] <= i_map_full_pairs;
          plan_r[entry].full_pair_rep[slot] <= i_map_full_pair_rep;
          plan_r[entry].tail_pairs[slot] <= i_map_tail_pairs;
          plan_r[entry].tail_pair_rep[slot] <= i_map_tail_pair_rep;
          if (plan_r[entry].uprow[slot].solid) begin
            plan_r[entry].uprow[slot].px <= '0;
            plan_r[entry].uprow[slot].rep_r <= ROWPX_W'(i_map_in_w);
            plan_r[entry].first_px[slot] <= '0;
            plan_r[entry].row_px[slot] <= '0;
            plan_r[entry].loop[slot] <= 1'b0;
          end else begin
            plan_r[entry].first_px[slot] <= i_map_px;
            plan_r[entry].row_px[slot] <= i_map_row_px;
            plan_r[entry].loop[slot] <= i_map_loop;
            plan_r[entry].uprow[slot].px <= i_map_px;
            plan_r[entry].uprow[slot].rep_r <= i_map_rep_r;
            plan_r[entry].uprow[slot].rep_l <= i_map_rep_l;
            plan_r[entry].uprow[slot].bitoff <= i_map_bitoff;
            plan_r[entry].uprow[slot].odd <= i_map_odd;
            plan_r[entry].uprow[slot].c_pairs <= i_map_pairs;
            plan_r[entry].uprow[slot].c_rep_r <= i_map_pair_rep;
          end
          if (slot != MASK_SLOT) begin
            plan_r[entry].sccmd[slot[0]].in_w <= i_map_in_w;
            plan_r[entry].sccmd[slot[0]].in_h <= i_map_in_h;
            plan_r[entry].sccmd[slot[0]].h_phase <= i_map_h_phase;
            plan_r[entry].sccmd[slot[0]].v_phase <= i_map_v_phase;
          end
        end
      end
    end
  end

  // Output queues
  logic           [PIPES-1:0] uprow_push;
  logic           [PIPES-1:0] uprow_room;
  itb_uprow_t                 uprow_data;
  logic                       cmd_room;
  logic                       cmd_fire;
  // verilator lint_off UNUSEDSIGNAL
  // The row sequencer reads only its own part of a plan.
  itb_walk_plan_t             plan;
  // verilator lint_on UNUSEDSIGNAL
  itb_walk_plan_t             fetch_plan;
  itb_walk_plan_t             charge_plan;

  assign plan        = plan_r[rd_ptr_r];
  assign fetch_plan  = plan_r[fetch_ptr_r];
  assign charge_plan = plan_r[charge_ptr_r];

  logic [PIPES-1:0][$clog2(OUT_DEPTH + 1)-1:0] uprow_count;

  for (genvar pipe = 0; pipe < PIPES; pipe++) begin : g_uprow
    itb_fifo #(
        .T    (itb_uprow_t),
        .DEPTH(OUT_DEPTH)
    ) u_uprow_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(uprow_push[pipe]),
        .o_ready(uprow_room[pipe]),
        .i_data (uprow_data),
        .o_valid(o_uprow_valid[pipe]),
        .i_ready(i_uprow_ready[pipe]),
        .o_data (o_uprow[pipe]),
        .o_count(uprow_count[pipe])
    );
  end

  // Tile commands, kept in a RAM until each unit takes its own
  itb_walk_cmds u_cmds (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_push         (cmd_fire),
      .o_room         (cmd_room),
      .i_eoj          (plan.eoj),
      .i_sc_en        (plan.sc_en),
      .i_sccmd        (plan.sccmd),
      .i_rotcmd       (plan.rotcmd),
      .i_compcmd      (plan.comp),
      .i_packcmd      (plan.pack),
      .o_sccmd_valid  (o_sccmd_valid),
      .i_sccmd_ready  (i_sccmd_ready),
      .o_sccmd        (o_sccmd),
      .o_rotcmd_valid (o_rotcmd_valid),
      .i_rotcmd_ready (i_rotcmd_ready),
      .o_rotcmd       (o_rotcmd),
      .o_compcmd_valid(o_compcmd_valid),
      .i_compcmd_ready(i_compcmd_ready),
      .o_compcmd      (o_compcmd),
      .o_packcmd_valid(o_packcmd_valid),
      .i_packcmd_ready(i_packcmd_ready),
      .o_packcmd      (o_packcmd)
  );

  // Read segments, ahead of the unpack rows
  logic fetch_busy;
  logic charge_busy;

  itb_walk_fetch u_fetch (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_plan       (fetch_plan),
      .i_pending    (allocated_r[fetch_ptr_r] && mapped_r[fetch_ptr_r] && !fetched_r[fetch_ptr_r]),
      .o_busy       (fetch_busy),
      .o_done       (fetch_done),
      .o_rdseg_valid(o_rdseg_valid),
      .i_rdseg_ready(i_rdseg_ready),
      .o_rdseg      (o_rdseg)
  );

  // Charge in read beats and destination bytes
  itb_walk_charge u_charge (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_plan(charge_plan),
      .i_pending(allocated_r[charge_ptr_r] && mapped_r[charge_ptr_r] && !charged_r[charge_ptr_r]),
      .o_busy(charge_busy),
      .o_done(charge_done),
      .o_charge_valid(o_charge_valid),
      .o_charge(o_charge)
  );

  // Unpack row starts of the plan at the read pointer
  logic [PIPES-1:0][  OFFSET_W-1:0] row_start;
  logic [PIPES-1:0][ROWBYTES_W-1:0] row_first_bytes;

  for (genvar slot = 0; slot < PIPES; slot++) begin : g_start
    assign row_start[slot]       = plan.rdseg[slot].addr[OFFSET_W-1:0];
    assign row_first_bytes[slot] = plan.rdseg[slot].bytes;
  end

  // ---------------------------------------------------------------------------
  // Unit commands and unpack rows
  // ---------------------------------------------------------------------------

  emit_state_e                  state_r;
  logic                         row_load;
  logic                         seq_step;
  logic                         seq_busy;
  logic        [           1:0] seq_slot;
  logic        [  OFFSET_W-1:0] seq_offset;
  logic                         seq_first;
  logic                         seq_last;
  logic        [   ROWPX_W-1:0] seq_px;
  logic                         seq_lead;
  logic                         seq_left;
  logic                         seq_whole;
  logic                         seq_split;
  logic        [  OFFSET_W-1:0] seq_c_col;
  itb_uploop_t                  seq_loop;
  logic                         seq_more;
  logic                         seq_full;
  // verilator lint_off UNUSEDSIGNAL
  // The mask slot reads no chroma rows.
  itb_coord_t  [     PIPES-1:0] seq_y;
  // verilator lint_on UNUSEDSIGNAL
  logic        [     PIPES-1:0] seq_room;
  itb_uprow_t                   seq_row;
  logic                         row_valid_r;
  itb_uprow_t                   row_r;
  logic        [           1:0] row_slot_r;
  logic                         row_chroma_r;
  logic                         row_piece_r;
  logic                         row_fill_r;
  logic        [  OFFSET_W-1:0] row_c_col_r;
  logic        [           1:0] lead_near_r  [2];
  logic        [           1:0] lead_far_r   [2];
  logic                         row_fire;
  logic        [           1:0] row_slot;
  logic        [           1:0] row_c_take;
  logic        [  OFFSET_W-1:0] row_c_addr0;
  logic        [  OFFSET_W-1:0] row_c_addr1;
  logic        [           1:0] row_c_near;
  logic        [           1:0] row_c_far;
  // verilator lint_off UNUSEDSIGNAL
  // The unpack needs no byte count.
  logic        [ROWBYTES_W-1:0] seq_bytes;
  // verilator lint_on UNUSEDSIGNAL

  assign row_load = (state_r == EM_IDLE) && allocated_r[rd_ptr_r] && mapped_r[rd_ptr_r];

  // Commands go out as one word when the store has room
  assign cmd_fire = (state_r == EM_CMD) && cmd_room;

  // A row leaves the sequencer into a register, where its chroma take is added
  // a cycle later on its way into the queue. A row is let out only if its queue
  // also has room for the row already in the register.
  for (genvar slot = 0; slot < PIPES; slot++) begin : g_seq_room
    assign seq_room[slot] = (row_fire && row_slot == 2'(slot)) ? uprow_count[slot] == '0 :
        uprow_room[slot];
  end

  assign seq_step = (state_r == EM_ROWS) && seq_busy && seq_room[seq_slot];

  always_comb begin
    seq_row        = plan.uprow[seq_slot];
    seq_row.offset = seq_row.solid ? '0 : seq_offset;
    seq_row.first  = seq_first;
    seq_row.last   = seq_last;
    seq_row.more   = seq_more;
    seq_row.loop   = seq_loop;

    // Pieces after a wrapped row's lead and looped rows start at the rect's left edge
    if (!seq_row.solid) seq_row.px = seq_px;
    if (seq_left) begin
      seq_row.rep_l   = '0;
      seq_row.bitoff  = plan.left_bitoff[seq_slot];
      seq_row.odd     = plan.left_odd[seq_slot];
      seq_row.c_pairs = seq_full ? plan.full_pairs[seq_slot] : plan.tail_pairs[seq_slot];
      seq_row.c_rep_r = seq_full ? plan.full_pair_rep[seq_slot] : plan.tail_pair_rep[seq_slot];
    end
    if (seq_more) seq_row.rep_r = '0;

    // Lead piece of a wrapped row whose chroma rows start at the rect's left pair
    seq_row.c_skip = '0;
    seq_row.c_fill = 1'b0;
    if (seq_lead && seq_whole && !seq_loop.en) begin
      seq_row.c_skip =
          wrap_lead_pairs(plan.wrap_px[seq_slot], plan.first_px[seq_slot], plan.left_odd[seq_slot]);
    end

    // Tail of a split row, whose pairs go behind the lead's in the same held rows
    if (!seq_lead && seq_split) begin
      seq_row.c_skip = chroma_fill_from(plan.uprow[seq_slot].c_pairs);
      seq_row.c_fill = 1'b1;
    end

    // Lead piece of a split row, whose chroma lies right of the rect's left pair
    seq_c_col = '0;
    if (seq_lead && seq_split) begin
      seq_c_col = OFFSET_W'(wrap_lead_pairs(plan.wrap_px[seq_slot], plan.first_px[seq_slot],
                                            plan.left_odd[seq_slot]) << 1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_valid_r <= 1'b0;
    end else begin
      row_valid_r <= seq_step;
    end
  end

  always_ff @(posedge i_clk) begin
    if (seq_step) begin
      row_r        <= seq_row;
      row_slot_r   <= seq_slot;
      row_chroma_r <= seq_slot != 2'(MASK_SLOT) && (seq_lead || seq_split) && plan.c_en[seq_slot];
      row_piece_r  <= seq_slot != 2'(MASK_SLOT) && !seq_lead && !seq_split && plan.c_en[seq_slot];
      row_fill_r   <= seq_split && !seq_lead;
      row_c_col_r  <= seq_c_col;
    end
  end

  assign row_fire = row_valid_r;
  assign row_slot = row_slot_r;
  for (genvar slot = 0; slot < PIPES; slot++) begin : g_uprow_push
    assign uprow_push[slot] = row_fire && row_slot == 2'(slot);
  end

  always_comb begin
    uprow_data = row_r;
    if (row_chroma_r) begin
      uprow_data.c_take        = row_c_take;
      uprow_data.c_near        = row_c_near;
      uprow_data.c_far         = row_c_far;
      uprow_data.c_offset      = row_c_addr0 + row_c_col_r;
      uprow_data.c_offset_next = row_c_addr1 + row_c_col_r;
    end

    // Later pieces read the chroma rows their lead left
    if (row_piece_r) begin
      uprow_data.c_take = '0;
      uprow_data.c_near = lead_near_r[row_slot_r[0]];
      uprow_data.c_far  = lead_far_r[row_slot_r[0]];
    end
  end

  always_ff @(posedge i_clk) begin
    if (row_fire && row_chroma_r) begin
      lead_near_r[row_slot_r[0]] <= row_c_near;
      lead_far_r[row_slot_r[0]]  <= row_c_far;
    end
  end

  itb_walk_chroma #(
      .ADDR_KEEP_W(OFFSET_W),
      .SLOTS      (2)
  ) u_unpack_chroma (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (row_load),
      .i_en      (plan.c_en[1:0]),
      .i_addr    ({plan.c_addr[1][OFFSET_W-1:0], plan.c_addr[0][OFFSET_W-1:0]}),
      .i_edge    ({plan.c_edge[1][OFFSET_W-1:0], plan.c_edge[0][OFFSET_W-1:0]}),
      .i_near    ({plan.y[1] >> 1, plan.y[0] >> 1}),
      .i_top     (plan.c_top[1:0]),
      .i_bottom  (plan.c_bottom[1:0]),
      .i_stride  (plan.c_stride[1:0]),
      .i_down    (plan.down[1:0]),
      .i_row     (seq_step),
      .i_row_slot(seq_slot),
      .i_row_y   (seq_y[1:0]),
      .i_valid   (row_chroma_r),
      .i_step    (row_fire),
      .i_fill    (row_fill_r),
      .o_take    (row_c_take),
      .o_addr0   (row_c_addr0),
      .o_addr1   (row_c_addr1),
      .o_near    (row_c_near),
      .o_far     (row_c_far)
  );

  // Mask rows wait for the source rows in tile mode, because the rot buffers
  // must take whole tiles before itb_comp asks for a mask pixel.
  itb_walk_rows #(
      .ADDR_KEEP_W(OFFSET_W),
      .SKIP_W     (WALK_SKIP_W),
      .DELTA_W    (WALK_DELTA_W)
  ) u_unpack_rows (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_load       (row_load),
      .i_en         (plan.row_en),
      .i_rows       (plan.rows),
      .i_hold       (plan.hold),
      .i_adv        (plan.adv),
      .i_addr       (row_start),
      .i_skip       (plan.skip),
      .i_stride     (plan.stride),
      .i_down       (plan.down),
      .i_wrap       (plan.wrap),
      .i_to_wrap    (plan.to_wrap),
      .i_wrap_rows  (plan.wrap_rows),
      .i_wrap_delta (plan.wrap_delta),
      .i_first_px   (plan.first_px),
      .i_first_bytes(row_first_bytes),
      .i_row_px     (plan.row_px),
      .i_wrap_px    (plan.wrap_px),
      .i_full_bytes (plan.full_bytes),
      .i_tail_bytes (plan.tail_bytes),
      .i_loop       (plan.loop),
      .i_y          (plan.y),
      .i_defer_mask (!plan.slice),
      .i_tile       (!plan.slice),
      .i_step       (seq_step),
      .o_busy       (seq_busy),
      .o_slot       (seq_slot),
      .o_addr       (seq_offset),
      .o_px         (seq_px),
      .o_bytes      (seq_bytes),
      .o_lead       (seq_lead),
      .o_left       (seq_left),
      .o_whole      (seq_whole),
      .o_split      (seq_split),
      .o_loop       (seq_loop),
      .o_more       (seq_more),
      .o_full       (seq_full),
      .o_y          (seq_y),
      .o_first      (seq_first),
      .o_last       (seq_last)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= EM_IDLE;
    end else begin
      case (state_r)
        EM_IDLE: if (row_load) state_r <= EM_CMD;
        EM_CMD:  if (cmd_fire) state_r <= EM_ROWS;
        EM_ROWS: if (!seq_busy) state_r <= EM_END;
        default: if (release_entry) state_r <= EM_IDLE;
      endcase
    end
  end

  // The entry is released once its segments are issued and its charge is sent
  assign release_entry = (state_r == EM_END) && fetched_r[rd_ptr_r] && charged_r[rd_ptr_r];

  assign o_done_valid = release_entry && plan.eoj;
  assign o_done_tag = plan.comp.tag;

`ifndef SYNTHESIS
  a_map_to_allocated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_map_valid |-> allocated_r[i_map_entry] && !mapped_r[i_map_entry]);
  a_tile_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tile_valid |-> o_tile_room);
  a_rows_only_when_mapped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r != EM_IDLE |-> allocated_r[rd_ptr_r] && mapped_r[rd_ptr_r]);
  a_fetch_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fetch_busy |-> allocated_r[fetch_ptr_r] && mapped_r[fetch_ptr_r]);
  a_charge_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      charge_busy |-> allocated_r[charge_ptr_r] && mapped_r[charge_ptr_r]);
  a_eoj_no_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == EM_CMD && plan.eoj |-> !seq_busy);
  a_row_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) row_fire |-> uprow_room[row_slot]);
  a_row_before_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) row_load |-> !row_valid_r);
`endif

endmodule
