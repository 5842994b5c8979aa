// Holds up to two tile plans and sends them out in dispatch order.
// The front end writes a plan's commands and row templates, the mapping pipe
// fills in each stream's first row, and we then send the unit commands followed
// by one row segment per cycle, rows interleaved across the tile's streams.
module itb_walk_emit
  import itb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Tile plan from the front end
    input  logic                                        i_tile_valid,
    output logic                                        o_tile_room,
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
    input logic                       i_map_valid,
    input logic      [           1:0] i_map_slot,
    input logic                       i_map_entry,
    input itb_addr_t                  i_map_addr,
    input logic      [ROWBYTES_W-1:0] i_map_bytes,
    input logic      [   ROWPX_W-1:0] i_map_px,
    input logic      [   ROWPX_W-1:0] i_map_rep_r,
    input logic      [ TILEDIM_W-1:0] i_map_in_w,
    input logic      [ TILEDIM_W-1:0] i_map_in_h,
    input logic      [    FRAC_W-1:0] i_map_h_phase,
    input logic      [    FRAC_W-1:0] i_map_v_phase,
    input logic      [ TILEDIM_W-1:0] i_map_hold,
    input logic      [ TILEDIM_W-1:0] i_map_adv,

    // Job completion and charge
    output logic        o_walk_done_valid,
    output itb_tag_t    o_walk_done_tag,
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
  localparam int unsigned ADDR_LO_W = 24;
  localparam int unsigned ADDR_HI_W = ADDR_W - ADDR_LO_W;
  localparam int unsigned CHARGE_W = TILE_BYTES_W + 1;
  localparam int unsigned MASK_SLOT = 2;
  localparam logic [TILEDIM_W-1:0] ONE_ROW = {{(TILEDIM_W - 1) {1'b0}}, 1'b1};
  localparam logic [CHARGE_W-1:0] BEAT_ROUND = {{(CHARGE_W - 5) {1'b1}}, 5'b0};

  typedef enum logic [1:0] {
    EM_IDLE,
    EM_CMD,
    EM_ROWS,
    EM_END
  } emit_state_e;

  typedef struct packed {
    logic                            eoj;
    itb_queue_t                      owner;
    logic                            slice;
    logic [CHARGE_W-1:0]             bytes;
    logic [1:0]                      sc_en;
    itb_sccmd_t [1:0]                sccmd;
    itb_rotcmd_t [1:0]               rotcmd;
    itb_compcmd_t                    comp;
    itb_packcmd_t                    pack;
    logic [PIPES-1:0]                row_en;
    itb_uprow_t [PIPES-1:0]          uprow;
    itb_rdseg_t [PIPES-1:0]          rdseg;
    logic [PIPES-1:0][STRIDE_W-1:0]  stride;
    logic [PIPES-1:0]                down;
    logic [PIPES-1:0][TILEDIM_W-1:0] rows;
    logic [PIPES-1:0][TILEDIM_W-1:0] hold;
    logic [PIPES-1:0][TILEDIM_W-1:0] adv;
  } plan_t;

  // Plan entries
  plan_t               plan_r        [ENTRIES];
  logic  [ENTRIES-1:0] allocated_r;
  logic  [ENTRIES-1:0] mapped_r;
  logic                wr_ptr_r;
  logic                rd_ptr_r;
  logic                release_entry;

  assign o_tile_room  = !allocated_r[wr_ptr_r];
  assign o_tile_entry = wr_ptr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      allocated_r <= '0;
      mapped_r    <= '0;
      wr_ptr_r    <= 1'b0;
      rd_ptr_r    <= 1'b0;
    end else begin
      if (i_tile_valid) begin
        allocated_r[wr_ptr_r] <= 1'b1;
        wr_ptr_r              <= !wr_ptr_r;
      end
      if (i_map_valid && i_map_slot == 2'(MASK_SLOT)) begin
        mapped_r[i_map_entry] <= 1'b1;
      end
      if (release_entry) begin
        allocated_r[rd_ptr_r] <= 1'b0;
        mapped_r[rd_ptr_r]    <= 1'b0;
        rd_ptr_r              <= !rd_ptr_r;
      end
    end
  end

  // Plan writes; the mapping pipe completes the row fields of a slot later
  always_ff @(posedge i_clk) begin
    if (i_tile_valid) begin
      plan_r[wr_ptr_r] <= '{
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
          rows: '0,
          hold: '0,
          adv: '0
      };
    end
    if (i_map_valid) begin
      plan_r[i_map_entry].rows[i_map_slot] <= i_map_in_h;
      plan_r[i_map_entry].hold[i_map_slot] <= i_map_hold;
      plan_r[i_map_entry].adv[i_map_slot] <= i_map_adv;
      plan_r[i_map_entry].rdseg[i_map_slot].addr <= i_map_addr;
      plan_r[i_map_entry].rdseg[i_map_slot].bytes <= i_map_bytes;
      if (plan_r[i_map_entry].uprow[i_map_slot].solid) begin
        plan_r[i_map_entry].uprow[i_map_slot].offset <= '0;
        plan_r[i_map_entry].uprow[i_map_slot].px <= '0;
        plan_r[i_map_entry].uprow[i_map_slot].rep_r <= ROWPX_W'(i_map_in_w);
      end else begin
        plan_r[i_map_entry].uprow[i_map_slot].offset <= i_map_addr[4:0];
        plan_r[i_map_entry].uprow[i_map_slot].px <= i_map_px;
        plan_r[i_map_entry].uprow[i_map_slot].rep_r <= i_map_rep_r;
      end
      if (i_map_slot != 2'(MASK_SLOT)) begin
        plan_r[i_map_entry].sccmd[i_map_slot[0]].in_w <= i_map_in_w;
        plan_r[i_map_entry].sccmd[i_map_slot[0]].in_h <= i_map_in_h;
        plan_r[i_map_entry].sccmd[i_map_slot[0]].h_phase <= i_map_h_phase;
        plan_r[i_map_entry].sccmd[i_map_slot[0]].v_phase <= i_map_v_phase;
      end
    end
  end

  // Output queues
  logic                   rdseg_push;
  logic                   rdseg_room;
  itb_rdseg_t             rdseg_data;
  logic       [PIPES-1:0] uprow_push;
  logic       [PIPES-1:0] uprow_room;
  itb_uprow_t             uprow_data;
  logic       [      1:0] sccmd_push;
  logic       [      1:0] sccmd_room;
  logic       [      1:0] rotcmd_push;
  logic       [      1:0] rotcmd_room;
  logic                   compcmd_push;
  logic                   compcmd_room;
  logic                   packcmd_push;
  logic                   packcmd_room;
  plan_t                  plan;

  assign plan = plan_r[rd_ptr_r];

  // verilator lint_off UNUSEDSIGNAL
  // The occupancy counts of the output queues are not needed.
  logic [$clog2(OUT_DEPTH + 1)-1:0] rdseg_count;
  logic [PIPES-1:0][$clog2(OUT_DEPTH + 1)-1:0] uprow_count;
  logic [1:0][$clog2(OUT_DEPTH + 1)-1:0] sccmd_count;
  logic [1:0][$clog2(OUT_DEPTH + 1)-1:0] rotcmd_count;
  logic [$clog2(OUT_DEPTH + 1)-1:0] compcmd_count;
  logic [$clog2(OUT_DEPTH + 1)-1:0] packcmd_count;
  // verilator lint_on UNUSEDSIGNAL

  itb_fifo #(
      .T    (itb_rdseg_t),
      .DEPTH(OUT_DEPTH)
  ) u_rdseg_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rdseg_push),
      .o_ready(rdseg_room),
      .i_data (rdseg_data),
      .o_valid(o_rdseg_valid),
      .i_ready(i_rdseg_ready),
      .o_data (o_rdseg),
      .o_count(rdseg_count)
  );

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

  for (genvar pipe = 0; pipe < 2; pipe++) begin : g_pipecmd
    itb_fifo #(
        .T    (itb_sccmd_t),
        .DEPTH(OUT_DEPTH)
    ) u_sccmd_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(sccmd_push[pipe]),
        .o_ready(sccmd_room[pipe]),
        .i_data (plan.sccmd[pipe]),
        .o_valid(o_sccmd_valid[pipe]),
        .i_ready(i_sccmd_ready[pipe]),
        .o_data (o_sccmd[pipe]),
        .o_count(sccmd_count[pipe])
    );

    itb_fifo #(
        .T    (itb_rotcmd_t),
        .DEPTH(OUT_DEPTH)
    ) u_rotcmd_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(rotcmd_push[pipe]),
        .o_ready(rotcmd_room[pipe]),
        .i_data (plan.rotcmd[pipe]),
        .o_valid(o_rotcmd_valid[pipe]),
        .i_ready(i_rotcmd_ready[pipe]),
        .o_data (o_rotcmd[pipe]),
        .o_count(rotcmd_count[pipe])
    );
  end

  itb_fifo #(
      .T    (itb_compcmd_t),
      .DEPTH(OUT_DEPTH)
  ) u_compcmd_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(compcmd_push),
      .o_ready(compcmd_room),
      .i_data (plan.comp),
      .o_valid(o_compcmd_valid),
      .i_ready(i_compcmd_ready),
      .o_data (o_compcmd),
      .o_count(compcmd_count)
  );

  itb_fifo #(
      .T    (itb_packcmd_t),
      .DEPTH(OUT_DEPTH)
  ) u_packcmd_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(packcmd_push),
      .o_ready(packcmd_room),
      .i_data (plan.pack),
      .o_valid(o_packcmd_valid),
      .i_ready(i_packcmd_ready),
      .o_data (o_packcmd),
      .o_count(packcmd_count)
  );

  // Row walk state per slot
  emit_state_e                               state_r;
  logic        [   PIPES-1:0][TILEDIM_W-1:0] left_r;
  logic        [   PIPES-1:0][TILEDIM_W-1:0] hold_r;
  logic        [   PIPES-1:0][TILEDIM_W-1:0] adv_r;
  logic        [   PIPES-1:0][ADDR_LO_W-1:0] addr_lo_r;
  logic        [   PIPES-1:0][ADDR_HI_W-1:0] addr_hi_r;
  logic        [   PIPES-1:0]                first_r;
  logic        [         1:0]                slot_r;
  logic        [CHARGE_W-1:0]                charge_r;

  // Command push needs room in every queue the tile uses
  logic                                      cmd_room;
  logic                                      cmd_fire;
  logic                                      row_fire;
  logic                                      row_solid;
  logic        [   PIPES-1:0]                left_after;
  logic        [         1:0]                slot_next;
  logic                                      rows_remain;
  logic        [   PIPES-1:0]                start_left;
  logic        [         1:0]                slot_start;

  assign cmd_room = compcmd_room && packcmd_room &&
      (plan.eoj || ((!plan.sc_en[0] || (sccmd_room[0] && rotcmd_room[0])) &&
                    (!plan.sc_en[1] || (sccmd_room[1] && rotcmd_room[1]))));
  assign cmd_fire = (state_r == EM_CMD) && cmd_room;

  assign sccmd_push = cmd_fire && !plan.eoj ? plan.sc_en : 2'b00;
  assign rotcmd_push = sccmd_push;
  assign compcmd_push = cmd_fire;
  assign packcmd_push = cmd_fire;

  // Mask rows wait for the source rows in tile mode: the rot buffers must take
  // whole tiles before itb_comp asks for any mask pixel.
  function automatic logic [1:0] pick_slot(logic [1:0] after, logic [PIPES-1:0] left,
                                           logic defer_mask);
    logic [PIPES-1:0] allowed;
    logic [      1:0] slot;
    allowed = left;
    if (defer_mask && (left[0] || left[1])) allowed[MASK_SLOT] = 1'b0;
    slot = after;
    for (int unsigned step = 1; step <= PIPES; step++) begin
      logic [2:0] sum;
      logic [1:0] candidate;
      sum = {1'b0, after} + 3'(step);
      candidate = (sum >= 3'(PIPES)) ? 2'(sum - 3'(PIPES)) : 2'(sum);
      if (allowed[candidate] && slot == after) slot = candidate;
    end
    return slot;
  endfunction

  for (genvar slot = 0; slot < PIPES; slot++) begin : g_left
    assign start_left[slot] = plan.row_en[slot] && plan.rows[slot] != '0;
    assign left_after[slot] = (left_r[slot] != '0) &&
        !(row_fire && slot_r == 2'(slot) && left_r[slot] == ONE_ROW);
  end

  assign rows_remain = |left_after;
  assign slot_next = pick_slot(slot_r, left_after, !plan.slice);
  assign slot_start = pick_slot(2'(MASK_SLOT), start_left, !plan.slice);

  // One row per cycle
  assign row_solid = plan.uprow[slot_r].solid;
  assign row_fire = (state_r == EM_ROWS) && uprow_room[slot_r] && (row_solid || rdseg_room);

  assign rdseg_push = row_fire && !row_solid;
  for (genvar slot = 0; slot < PIPES; slot++) begin : g_uprow_push
    assign uprow_push[slot] = row_fire && slot_r == 2'(slot);
  end

  always_comb begin
    rdseg_data      = plan.rdseg[slot_r];
    rdseg_data.addr = {addr_hi_r[slot_r], addr_lo_r[slot_r]};
    uprow_data      = plan.uprow[slot_r];
    if (!row_solid) uprow_data.offset = addr_lo_r[slot_r][4:0];
    uprow_data.first = first_r[slot_r];
    uprow_data.last  = left_r[slot_r] == ONE_ROW;
  end

  // Beats of the row, counted as the read buffer will receive them
  logic [CHARGE_W-1:0] row_charge;
  assign row_charge = (CHARGE_W'(addr_lo_r[slot_r][4:0]) + CHARGE_W'(plan.rdseg[slot_r].bytes) +
                       CHARGE_W'(BEAT_BYTES - 1)) & BEAT_ROUND;

  // Next row address of a slot, low half with carry into the high half
  function automatic logic [ADDR_W-1:0] step_addr(
      logic [ADDR_HI_W-1:0] hi, logic [ADDR_LO_W-1:0] lo, logic [STRIDE_W-1:0] stride, logic down);
    logic [  ADDR_LO_W:0] lo_next;
    logic [ADDR_HI_W-1:0] hi_next;
    if (down) begin
      lo_next = {1'b0, lo} - (ADDR_LO_W + 1)'(stride);
      hi_next = lo_next[ADDR_LO_W] ? hi - 1'b1 : hi;
    end else begin
      lo_next = {1'b0, lo} + (ADDR_LO_W + 1)'(stride);
      hi_next = lo_next[ADDR_LO_W] ? hi + 1'b1 : hi;
    end
    return {hi_next, lo_next[ADDR_LO_W-1:0]};
  endfunction

  logic [ADDR_W-1:0] addr_next;
  assign addr_next = step_addr(
      addr_hi_r[slot_r], addr_lo_r[slot_r], plan.stride[slot_r], plan.down[slot_r]
  );

  // Emitter state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= EM_IDLE;
      left_r  <= '0;
      slot_r  <= '0;
    end else begin
      case (state_r)
        EM_IDLE: begin
          if (allocated_r[rd_ptr_r] && mapped_r[rd_ptr_r]) begin
            state_r <= EM_CMD;
            for (int unsigned slot = 0; slot < PIPES; slot++) begin
              left_r[slot] <= start_left[slot] ? plan.rows[slot] : '0;
            end
            slot_r <= slot_start;
          end
        end
        EM_CMD: begin
          if (cmd_fire) state_r <= (plan.eoj || left_r == '0) ? EM_END : EM_ROWS;
        end
        EM_ROWS: begin
          if (row_fire) begin
            left_r[slot_r] <= left_r[slot_r] - 1'b1;
            slot_r         <= slot_next;
            if (!rows_remain) state_r <= EM_END;
          end
        end
        default: state_r <= EM_IDLE;
      endcase
    end
  end

  // Row addresses and replication counters
  always_ff @(posedge i_clk) begin
    if (state_r == EM_IDLE) begin
      for (int unsigned slot = 0; slot < PIPES; slot++) begin
        hold_r[slot]    <= plan.hold[slot];
        adv_r[slot]     <= plan.adv[slot];
        addr_lo_r[slot] <= plan.rdseg[slot].addr[ADDR_LO_W-1:0];
        addr_hi_r[slot] <= plan.rdseg[slot].addr[ADDR_W-1:ADDR_LO_W];
        first_r[slot]   <= 1'b1;
      end
      charge_r <= plan.bytes;
    end else if (row_fire) begin
      first_r[slot_r] <= 1'b0;
      if (hold_r[slot_r] != '0) begin
        hold_r[slot_r] <= hold_r[slot_r] - 1'b1;
      end else if (adv_r[slot_r] != '0) begin
        adv_r[slot_r]     <= adv_r[slot_r] - 1'b1;
        addr_lo_r[slot_r] <= addr_next[ADDR_LO_W-1:0];
        addr_hi_r[slot_r] <= addr_next[ADDR_W-1:ADDR_LO_W];
      end
      if (!row_solid) charge_r <= charge_r + row_charge;
    end
  end

  // Completion, charge and entry release
  assign release_entry = (state_r == EM_END);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_walk_done_valid <= 1'b0;
      o_charge_valid    <= 1'b0;
    end else begin
      o_walk_done_valid <= release_entry && plan.eoj;
      o_charge_valid    <= release_entry && !plan.eoj;
    end
  end

  always_ff @(posedge i_clk) begin
    if (release_entry) begin
      o_walk_done_tag <= plan.comp.tag;
      o_charge        <= '{queue: plan.owner, bytes: charge_r};
    end
  end

`ifndef SYNTHESIS
  a_map_to_allocated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_map_valid |-> allocated_r[i_map_entry] && !mapped_r[i_map_entry]);
  a_tile_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tile_valid |-> o_tile_room);
  a_rows_only_when_mapped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r != EM_IDLE |-> allocated_r[rd_ptr_r] && mapped_r[rd_ptr_r]);
  a_row_slot_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == EM_ROWS |-> left_r[slot_r] != '0);
  a_row_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rdseg_push |-> rdseg_data.bytes != '0 && 32'(rdseg_data.bytes) <= 4096);
  a_charge_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      row_fire && !row_solid |-> 32'(charge_r) + 32'(row_charge) < (32'd1 << CHARGE_W));
  a_eoj_no_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == EM_CMD && plan.eoj |-> left_r == '0);
  a_walk_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_walk_done_valid |=> !o_walk_done_valid);
`endif

endmodule
