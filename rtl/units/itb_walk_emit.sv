// Holds up to two tile plans and sends them out in dispatch order.
// The front end writes a plan's commands and row templates and the mapping pipe
// fills in each stream's first row. Three row sequencers then work on the plans
// independently: one issues read segments, one sends the unit commands and
// unpack rows, and one counts the tile's read beats for the scheduler charge.
module itb_walk_emit
  import itb_pkg::*;
#(
    parameter int unsigned SKIP_W  = COORD_W + 3,
    parameter int unsigned DELTA_W = COORD_W + 1 + STRIDE_W
) (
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
    input logic                        i_map_valid,
    input logic       [           1:0] i_map_slot,
    input logic                        i_map_entry,
    input itb_addr_t                   i_map_addr,
    input logic       [ROWBYTES_W-1:0] i_map_bytes,
    input logic       [    SKIP_W-1:0] i_map_skip,
    input logic       [   ROWPX_W-1:0] i_map_row_px,
    input itb_coord_t                  i_map_wrap_px,
    input logic       [ROWBYTES_W-1:0] i_map_full_bytes,
    input logic       [ROWBYTES_W-1:0] i_map_tail_bytes,
    input logic       [           2:0] i_map_left_bitoff,
    input logic                        i_map_left_odd,
    input logic                        i_map_wrap,
    input itb_coord_t                  i_map_to_wrap,
    input itb_coord_t                  i_map_wrap_rows,
    input logic       [   DELTA_W-1:0] i_map_wrap_delta,
    input itb_coord_t                  i_map_row_y,
    input itb_addr_t                   i_map_c_addr,
    input itb_coord_t                  i_map_c_top,
    input itb_coord_t                  i_map_c_bottom,
    input logic       [  STRIDE_W-1:0] i_map_c_stride,
    input logic       [   ROWPX_W-1:0] i_map_full_pairs,
    input logic                        i_map_full_pair_rep,
    input logic       [   ROWPX_W-1:0] i_map_tail_pairs,
    input logic                        i_map_tail_pair_rep,
    input logic       [   ROWPX_W-1:0] i_map_px,
    input logic       [   ROWPX_W-1:0] i_map_rep_r,
    input logic       [           2:0] i_map_bitoff,
    input logic       [           3:0] i_map_rep_l,
    input logic                        i_map_odd,
    input logic       [   ROWPX_W-1:0] i_map_pairs,
    input logic                        i_map_pair_rep,
    input logic       [ TILEDIM_W-1:0] i_map_in_w,
    input logic       [ TILEDIM_W-1:0] i_map_in_h,
    input logic       [    FRAC_W-1:0] i_map_h_phase,
    input logic       [    FRAC_W-1:0] i_map_v_phase,
    input logic       [ TILEDIM_W-1:0] i_map_hold,
    input logic       [ TILEDIM_W-1:0] i_map_adv,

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
  localparam int unsigned MASK_SLOT = 2;
  localparam int unsigned CHARGE_W = TILE_BYTES_W + 1;
  localparam int unsigned OFFSET_W = 5;
  localparam logic [CHARGE_W-1:0] BEAT_ROUND = {{(CHARGE_W - 5) {1'b1}}, 5'b0};

  typedef enum logic [1:0] {
    EM_IDLE,
    EM_CMD,
    EM_ROWS,
    EM_END
  } emit_state_e;

  typedef struct packed {
    logic                             eoj;
    itb_queue_t                       owner;
    logic                             slice;
    logic [CHARGE_W-1:0]              bytes;
    logic [1:0]                       sc_en;
    itb_sccmd_t [1:0]                 sccmd;
    itb_rotcmd_t [1:0]                rotcmd;
    itb_compcmd_t                     comp;
    itb_packcmd_t                     pack;
    logic [PIPES-1:0]                 row_en;
    itb_uprow_t [PIPES-1:0]           uprow;
    itb_rdseg_t [PIPES-1:0]           rdseg;
    logic [PIPES-1:0][STRIDE_W-1:0]   stride;
    logic [PIPES-1:0]                 down;
    logic [PIPES-1:0][TILEDIM_W-1:0]  rows;
    logic [PIPES-1:0][TILEDIM_W-1:0]  hold;
    logic [PIPES-1:0][TILEDIM_W-1:0]  adv;
    logic [PIPES-1:0][SKIP_W-1:0]     skip;
    logic [PIPES-1:0][ROWPX_W-1:0]    first_px;
    logic [PIPES-1:0][ROWPX_W-1:0]    row_px;
    itb_coord_t [PIPES-1:0]           wrap_px;
    logic [PIPES-1:0][ROWBYTES_W-1:0] full_bytes;
    logic [PIPES-1:0][ROWBYTES_W-1:0] tail_bytes;
    logic [PIPES-1:0][2:0]            left_bitoff;
    logic [PIPES-1:0]                 left_odd;
    logic [PIPES-1:0]                 wrap;
    itb_coord_t [PIPES-1:0]           to_wrap;
    itb_coord_t [PIPES-1:0]           wrap_rows;
    logic [PIPES-1:0][DELTA_W-1:0]    wrap_delta;
    itb_coord_t [PIPES-1:0]           y;
    logic [PIPES-1:0]                 c_en;
    itb_addr_t [PIPES-1:0]            c_addr;
    itb_coord_t [PIPES-1:0]           c_top;
    itb_coord_t [PIPES-1:0]           c_bottom;
    logic [PIPES-1:0][STRIDE_W-1:0]   c_stride;
    logic [PIPES-1:0][ROWPX_W-1:0]    full_pairs;
    logic [PIPES-1:0]                 full_pair_rep;
    logic [PIPES-1:0][ROWPX_W-1:0]    tail_pairs;
    logic [PIPES-1:0]                 tail_pair_rep;
  } plan_t;

  // Plan entries, packed so synthesis keeps them as registers rather than a memory
  plan_t [ENTRIES-1:0] plan_r;
  logic  [ENTRIES-1:0] allocated_r;
  logic  [ENTRIES-1:0] mapped_r;
  logic  [ENTRIES-1:0] fetched_r;
  logic  [ENTRIES-1:0] charged_r;
  logic                fetch_done;
  logic                charge_done;
  logic                fetch_ptr_r;
  logic                charge_ptr_r;
  logic                wr_ptr_r;
  logic                rd_ptr_r;
  logic                release_entry;

  assign o_tile_room  = !allocated_r[wr_ptr_r];
  assign o_tile_entry = wr_ptr_r;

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
      if (i_tile_valid) begin
        allocated_r[wr_ptr_r] <= 1'b1;
        wr_ptr_r              <= !wr_ptr_r;
      end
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
        allocated_r[rd_ptr_r] <= 1'b0;
        mapped_r[rd_ptr_r]    <= 1'b0;
        fetched_r[rd_ptr_r]   <= 1'b0;
        charged_r[rd_ptr_r]   <= 1'b0;
        rd_ptr_r              <= !rd_ptr_r;
      end
    end
  end

  // Plan writes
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
          default: '0
      };
    end
    if (i_map_valid) begin
      plan_r[i_map_entry].rows[i_map_slot] <= i_map_in_h;
      plan_r[i_map_entry].hold[i_map_slot] <= i_map_hold;
      plan_r[i_map_entry].adv[i_map_slot] <= i_map_adv;
      plan_r[i_map_entry].rdseg[i_map_slot].addr <= i_map_addr;
      plan_r[i_map_entry].rdseg[i_map_slot].bytes <= i_map_bytes;
      plan_r[i_map_entry].skip[i_map_slot] <= i_map_skip;
      plan_r[i_map_entry].wrap_px[i_map_slot] <= i_map_wrap_px;
      plan_r[i_map_entry].full_bytes[i_map_slot] <= i_map_full_bytes;
      plan_r[i_map_entry].tail_bytes[i_map_slot] <= i_map_tail_bytes;
      plan_r[i_map_entry].left_bitoff[i_map_slot] <= i_map_left_bitoff;
      plan_r[i_map_entry].left_odd[i_map_slot] <= i_map_left_odd;
      plan_r[i_map_entry].wrap[i_map_slot] <= i_map_wrap;
      plan_r[i_map_entry].to_wrap[i_map_slot] <= i_map_to_wrap;
      plan_r[i_map_entry].wrap_rows[i_map_slot] <= i_map_wrap_rows;
      plan_r[i_map_entry].wrap_delta[i_map_slot] <= i_map_wrap_delta;
      plan_r[i_map_entry].y[i_map_slot] <= i_map_row_y;
      plan_r[i_map_entry].c_en[i_map_slot] <= i_map_slot != 2'(MASK_SLOT) &&
          !plan_r[i_map_entry].uprow[i_map_slot].solid &&
          plan_r[i_map_entry].uprow[i_map_slot].fmt == FMT_YUV420_2P;
      plan_r[i_map_entry].c_addr[i_map_slot] <= i_map_c_addr;
      plan_r[i_map_entry].c_top[i_map_slot] <= i_map_c_top;
      plan_r[i_map_entry].c_bottom[i_map_slot] <= i_map_c_bottom;
      plan_r[i_map_entry].c_stride[i_map_slot] <= i_map_c_stride;
      plan_r[i_map_entry].full_pairs[i_map_slot] <= i_map_full_pairs;
      plan_r[i_map_entry].full_pair_rep[i_map_slot] <= i_map_full_pair_rep;
      plan_r[i_map_entry].tail_pairs[i_map_slot] <= i_map_tail_pairs;
      plan_r[i_map_entry].tail_pair_rep[i_map_slot] <= i_map_tail_pair_rep;
      if (plan_r[i_map_entry].uprow[i_map_slot].solid) begin
        plan_r[i_map_entry].uprow[i_map_slot].px <= '0;
        plan_r[i_map_entry].uprow[i_map_slot].rep_r <= ROWPX_W'(i_map_in_w);
        plan_r[i_map_entry].first_px[i_map_slot] <= '0;
        plan_r[i_map_entry].row_px[i_map_slot] <= '0;
      end else begin
        plan_r[i_map_entry].first_px[i_map_slot] <= i_map_px;
        plan_r[i_map_entry].row_px[i_map_slot] <= i_map_row_px;
        plan_r[i_map_entry].uprow[i_map_slot].px <= i_map_px;
        plan_r[i_map_entry].uprow[i_map_slot].rep_r <= i_map_rep_r;
        plan_r[i_map_entry].uprow[i_map_slot].rep_l <= i_map_rep_l;
        plan_r[i_map_entry].uprow[i_map_slot].bitoff <= i_map_bitoff;
        plan_r[i_map_entry].uprow[i_map_slot].odd <= i_map_odd;
        plan_r[i_map_entry].uprow[i_map_slot].c_pairs <= i_map_pairs;
        plan_r[i_map_entry].uprow[i_map_slot].c_rep_r <= i_map_pair_rep;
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
  // verilator lint_off UNUSEDSIGNAL
  // Each sequencer reads only its own part of a plan.
  plan_t                  plan;
  plan_t                  fetch_plan;
  plan_t                  charge_plan;
  // verilator lint_on UNUSEDSIGNAL

  assign plan        = plan_r[rd_ptr_r];
  assign fetch_plan  = plan_r[fetch_ptr_r];
  assign charge_plan = plan_r[charge_ptr_r];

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

  // Slots that fetch from memory, and first-row addresses of each plan in use
  logic [PIPES-1:0]                 fetch_en;
  logic [PIPES-1:0]                 charge_en;
  logic [PIPES-1:0][    ADDR_W-1:0] fetch_start;
  logic [PIPES-1:0][  OFFSET_W-1:0] charge_start;
  logic [PIPES-1:0][  OFFSET_W-1:0] row_start;

  logic [PIPES-1:0][ROWBYTES_W-1:0] fetch_first_bytes;
  logic [PIPES-1:0][ROWBYTES_W-1:0] charge_first_bytes;
  logic [PIPES-1:0][ROWBYTES_W-1:0] row_first_bytes;

  for (genvar slot = 0; slot < PIPES; slot++) begin : g_start
    assign fetch_en[slot]           = fetch_plan.row_en[slot] && !fetch_plan.uprow[slot].solid;
    assign charge_en[slot]          = charge_plan.row_en[slot] && !charge_plan.uprow[slot].solid;
    assign fetch_start[slot]        = fetch_plan.rdseg[slot].addr;
    assign charge_start[slot]       = charge_plan.rdseg[slot].addr[OFFSET_W-1:0];
    assign row_start[slot]          = plan.rdseg[slot].addr[OFFSET_W-1:0];
    assign fetch_first_bytes[slot]  = fetch_plan.rdseg[slot].bytes;
    assign charge_first_bytes[slot] = charge_plan.rdseg[slot].bytes;
    assign row_first_bytes[slot]    = plan.rdseg[slot].bytes;
  end

  // ---------------------------------------------------------------------------
  // Read segments, ahead of the unpack rows
  // ---------------------------------------------------------------------------

  logic                        fetch_busy_r;
  logic                        fetch_lead;
  logic                        charge_lead;
  logic       [           1:0] charge_slot;
  logic                        fetch_chroma;
  logic       [           1:0] fetch_take;
  logic       [           1:0] fetch_issued_r;
  logic                        chroma_push;
  logic       [           1:0] fetch_c_take;
  itb_addr_t                   fetch_c_addr0;
  itb_addr_t                   fetch_c_addr1;
  itb_coord_t                  fetch_y;
  itb_coord_t                  charge_y;
  itb_coord_t                  row_y;
  logic                        charge_chroma;
  logic       [           1:0] charge_c_take;
  logic       [  OFFSET_W-1:0] charge_c_addr0;
  logic       [  OFFSET_W-1:0] charge_c_addr1;
  logic       [ROWBYTES_W-1:0] chroma_bytes;
  logic       [  CHARGE_W-1:0] chroma_charge0;
  logic       [  CHARGE_W-1:0] chroma_charge1;
  logic                        row_chroma;
  logic       [           1:0] row_c_take;
  logic       [  OFFSET_W-1:0] row_c_addr0;
  logic       [  OFFSET_W-1:0] row_c_addr1;
  logic                        row_c_near_last;
  logic                        row_c_same;
  // verilator lint_off UNUSEDSIGNAL
  // Read segments and the charge need only the take and the addresses.
  logic                        fetch_c_near_last;
  logic                        fetch_c_same;
  logic                        charge_c_near_last;
  logic                        charge_c_same;
  // verilator lint_on UNUSEDSIGNAL
  logic                        fetch_load;
  logic                        fetch_step;
  logic                        fetch_rows;
  logic       [           1:0] fetch_slot;
  itb_addr_t                   fetch_addr;
  logic       [ROWBYTES_W-1:0] fetch_bytes;
  logic       [ROWBYTES_W-1:0] charge_bytes;
  logic       [   ROWPX_W-1:0] row_px;
  logic                        row_lead;
  logic                        row_more;
  logic                        row_full;
  // verilator lint_off UNUSEDSIGNAL
  // Read segments and the charge need no row flags or pixel counts, the unpack no byte count.
  logic       [   ROWPX_W-1:0] fetch_px;
  logic                        fetch_more;
  logic                        fetch_full;
  logic                        charge_full;
  logic                        fetch_first;
  logic                        fetch_last;
  logic       [   ROWPX_W-1:0] charge_px;
  logic                        charge_more;
  logic                        charge_first;
  logic                        charge_last;
  logic       [ROWBYTES_W-1:0] row_bytes;
  // verilator lint_on UNUSEDSIGNAL

  assign fetch_load = !fetch_busy_r && allocated_r[fetch_ptr_r] && mapped_r[fetch_ptr_r] &&
      !fetched_r[fetch_ptr_r];
  // A 4:2:0 luma row first sends the chroma rows it takes
  assign fetch_chroma = fetch_rows && fetch_slot != 2'(MASK_SLOT) && fetch_lead &&
      fetch_plan.c_en[fetch_slot];
  assign fetch_take = fetch_chroma ? fetch_c_take : 2'd0;
  assign chroma_push = fetch_busy_r && fetch_rows && rdseg_room && fetch_issued_r < fetch_take;
  assign fetch_step = fetch_busy_r && fetch_rows && rdseg_room && fetch_issued_r >= fetch_take;
  assign fetch_done = fetch_busy_r && !fetch_rows;
  assign rdseg_push = fetch_step || chroma_push;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_issued_r <= '0;
    end else if (fetch_step) begin
      fetch_issued_r <= '0;
    end else if (chroma_push) begin
      fetch_issued_r <= fetch_issued_r + 1'b1;
    end
  end

  itb_walk_chroma #(
      .ADDR_KEEP_W(ADDR_W),
      .SLOTS      (2)
  ) u_fetch_chroma (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_load     (fetch_load),
      .i_en       (fetch_plan.c_en[1:0]),
      .i_addr     (fetch_plan.c_addr[1:0]),
      .i_near     ({fetch_plan.y[1] >> 1, fetch_plan.y[0] >> 1}),
      .i_top      (fetch_plan.c_top[1:0]),
      .i_bottom   (fetch_plan.c_bottom[1:0]),
      .i_stride   (fetch_plan.c_stride[1:0]),
      .i_down     (fetch_plan.down[1:0]),
      .i_valid    (fetch_chroma),
      .i_slot     (fetch_slot),
      .i_y        (fetch_y),
      .i_step     (fetch_step),
      .o_take     (fetch_c_take),
      .o_addr0    (fetch_c_addr0),
      .o_addr1    (fetch_c_addr1),
      .o_near_last(fetch_c_near_last),
      .o_same     (fetch_c_same)
  );

  always_comb begin
    rdseg_data       = fetch_plan.rdseg[fetch_slot];
    rdseg_data.addr  = fetch_addr;
    rdseg_data.bytes = fetch_bytes;
    if (chroma_push) begin
      rdseg_data.stream = fetch_slot[0] ? STR_P2_C : STR_P1_C;
      rdseg_data.addr   = (fetch_issued_r == '0) ? fetch_c_addr0 : fetch_c_addr1;
      rdseg_data.bytes  = ROWBYTES_W'(fetch_plan.uprow[fetch_slot].c_pairs) << 1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_busy_r <= 1'b0;
    end else if (fetch_load) begin
      fetch_busy_r <= 1'b1;
    end else if (fetch_done) begin
      fetch_busy_r <= 1'b0;
    end
  end

  itb_walk_rows #(
      .ADDR_KEEP_W(ADDR_W),
      .SKIP_W     (SKIP_W),
      .DELTA_W    (DELTA_W)
  ) u_fetch_rows (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_load       (fetch_load),
      .i_en         (fetch_en),
      .i_rows       (fetch_plan.rows),
      .i_hold       (fetch_plan.hold),
      .i_adv        (fetch_plan.adv),
      .i_addr       (fetch_start),
      .i_skip       (fetch_plan.skip),
      .i_stride     (fetch_plan.stride),
      .i_down       (fetch_plan.down),
      .i_wrap       (fetch_plan.wrap),
      .i_to_wrap    (fetch_plan.to_wrap),
      .i_wrap_rows  (fetch_plan.wrap_rows),
      .i_wrap_delta (fetch_plan.wrap_delta),
      .i_first_px   (fetch_plan.first_px),
      .i_first_bytes(fetch_first_bytes),
      .i_row_px     (fetch_plan.row_px),
      .i_wrap_px    (fetch_plan.wrap_px),
      .i_full_bytes (fetch_plan.full_bytes),
      .i_tail_bytes (fetch_plan.tail_bytes),
      .i_y          (fetch_plan.y),
      .i_defer_mask (!fetch_plan.slice),
      .i_step       (fetch_step),
      .o_busy       (fetch_rows),
      .o_slot       (fetch_slot),
      .o_addr       (fetch_addr),
      .o_px         (fetch_px),
      .o_bytes      (fetch_bytes),
      .o_lead       (fetch_lead),
      .o_more       (fetch_more),
      .o_full       (fetch_full),
      .o_y          (fetch_y),
      .o_first      (fetch_first),
      .o_last       (fetch_last)
  );

  // ---------------------------------------------------------------------------
  // Charge in read beats and destination bytes
  // ---------------------------------------------------------------------------

  logic                charge_busy_r;
  logic                charge_load;
  logic                charge_rows;
  logic [OFFSET_W-1:0] charge_offset;
  logic [CHARGE_W-1:0] charge_r;
  logic [CHARGE_W-1:0] row_charge;

  assign charge_load = !charge_busy_r && allocated_r[charge_ptr_r] && mapped_r[charge_ptr_r] &&
      !charged_r[charge_ptr_r];
  assign charge_done = charge_busy_r && !charge_rows;
  assign charge_chroma = charge_rows && charge_slot != 2'(MASK_SLOT) && charge_lead &&
      charge_plan.c_en[charge_slot];
  assign chroma_bytes = ROWBYTES_W'(charge_plan.uprow[charge_slot].c_pairs) << 1;
  assign chroma_charge0 = (CHARGE_W'(charge_c_addr0) + CHARGE_W'(chroma_bytes) +
                           CHARGE_W'(BEAT_BYTES - 1)) & BEAT_ROUND;
  assign chroma_charge1 = (CHARGE_W'(charge_c_addr1) + CHARGE_W'(chroma_bytes) +
                           CHARGE_W'(BEAT_BYTES - 1)) & BEAT_ROUND;
  assign row_charge = ((CHARGE_W'(charge_offset) + CHARGE_W'(charge_bytes) +
                        CHARGE_W'(BEAT_BYTES - 1)) & BEAT_ROUND) +
      ((charge_chroma && charge_c_take != 2'd0) ? chroma_charge0 : '0) +
      ((charge_chroma && charge_c_take == 2'd2) ? chroma_charge1 : '0);

  itb_walk_chroma #(
      .ADDR_KEEP_W(OFFSET_W),
      .SLOTS      (2)
  ) u_charge_chroma (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_load     (charge_load),
      .i_en       (charge_plan.c_en[1:0]),
      .i_addr     ({charge_plan.c_addr[1][OFFSET_W-1:0], charge_plan.c_addr[0][OFFSET_W-1:0]}),
      .i_near     ({charge_plan.y[1] >> 1, charge_plan.y[0] >> 1}),
      .i_top      (charge_plan.c_top[1:0]),
      .i_bottom   (charge_plan.c_bottom[1:0]),
      .i_stride   (charge_plan.c_stride[1:0]),
      .i_down     (charge_plan.down[1:0]),
      .i_valid    (charge_chroma),
      .i_slot     (charge_slot),
      .i_y        (charge_y),
      .i_step     (charge_busy_r && charge_rows),
      .o_take     (charge_c_take),
      .o_addr0    (charge_c_addr0),
      .o_addr1    (charge_c_addr1),
      .o_near_last(charge_c_near_last),
      .o_same     (charge_c_same)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      charge_busy_r <= 1'b0;
    end else if (charge_load) begin
      charge_busy_r <= 1'b1;
    end else if (charge_done) begin
      charge_busy_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (charge_load) begin
      charge_r <= charge_plan.bytes;
    end else if (charge_busy_r && charge_rows) begin
      charge_r <= charge_r + row_charge;
    end
  end

  itb_walk_rows #(
      .ADDR_KEEP_W(OFFSET_W),
      .SKIP_W     (SKIP_W),
      .DELTA_W    (DELTA_W)
  ) u_charge_rows (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_load       (charge_load),
      .i_en         (charge_en),
      .i_rows       (charge_plan.rows),
      .i_hold       (charge_plan.hold),
      .i_adv        (charge_plan.adv),
      .i_addr       (charge_start),
      .i_skip       (charge_plan.skip),
      .i_stride     (charge_plan.stride),
      .i_down       (charge_plan.down),
      .i_wrap       (charge_plan.wrap),
      .i_to_wrap    (charge_plan.to_wrap),
      .i_wrap_rows  (charge_plan.wrap_rows),
      .i_wrap_delta (charge_plan.wrap_delta),
      .i_first_px   (charge_plan.first_px),
      .i_first_bytes(charge_first_bytes),
      .i_row_px     (charge_plan.row_px),
      .i_wrap_px    (charge_plan.wrap_px),
      .i_full_bytes (charge_plan.full_bytes),
      .i_tail_bytes (charge_plan.tail_bytes),
      .i_y          (charge_plan.y),
      .i_defer_mask (1'b0),
      .i_step       (charge_busy_r && charge_rows),
      .o_busy       (charge_rows),
      .o_slot       (charge_slot),
      .o_addr       (charge_offset),
      .o_px         (charge_px),
      .o_bytes      (charge_bytes),
      .o_lead       (charge_lead),
      .o_more       (charge_more),
      .o_full       (charge_full),
      .o_y          (charge_y),
      .o_first      (charge_first),
      .o_last       (charge_last)
  );

  // ---------------------------------------------------------------------------
  // Unit commands and unpack rows
  // ---------------------------------------------------------------------------

  emit_state_e                state_r;
  logic                       cmd_room;
  logic                       cmd_fire;
  logic                       row_load;
  logic                       row_fire;
  logic                       row_busy;
  logic        [         1:0] row_slot;
  logic        [OFFSET_W-1:0] row_offset;
  logic                       row_first;
  logic                       row_last;

  assign row_load = (state_r == EM_IDLE) && allocated_r[rd_ptr_r] && mapped_r[rd_ptr_r];

  // Command push needs room in every queue the tile uses
  assign cmd_room = compcmd_room && packcmd_room &&
      (plan.eoj || ((!plan.sc_en[0] || (sccmd_room[0] && rotcmd_room[0])) &&
                    (!plan.sc_en[1] || (sccmd_room[1] && rotcmd_room[1]))));
  assign cmd_fire = (state_r == EM_CMD) && cmd_room;

  assign sccmd_push = cmd_fire && !plan.eoj ? plan.sc_en : 2'b00;
  assign rotcmd_push = sccmd_push;
  assign compcmd_push = cmd_fire;
  assign packcmd_push = cmd_fire;

  assign row_fire = (state_r == EM_ROWS) && row_busy && uprow_room[row_slot];
  for (genvar slot = 0; slot < PIPES; slot++) begin : g_uprow_push
    assign uprow_push[slot] = row_fire && row_slot == 2'(slot);
  end

  always_comb begin
    uprow_data        = plan.uprow[row_slot];
    uprow_data.offset = uprow_data.solid ? '0 : row_offset;
    uprow_data.first  = row_first;
    uprow_data.last   = row_last;
    uprow_data.more   = row_more;
    if (row_chroma) begin
      uprow_data.c_take        = row_c_take;
      uprow_data.c_near_last   = row_c_near_last;
      uprow_data.c_same        = row_c_same;
      uprow_data.c_offset      = row_c_addr0;
      uprow_data.c_offset_next = row_c_addr1;
    end

    // Pieces after a wrapped row's lead start at the rect's left edge
    if (!uprow_data.solid) uprow_data.px = row_px;
    if (!row_lead) begin
      uprow_data.rep_l  = '0;
      uprow_data.bitoff = plan.left_bitoff[row_slot];
      uprow_data.odd    = plan.left_odd[row_slot];
      uprow_data.c_pairs = row_full ? plan.full_pairs[row_slot] : plan.tail_pairs[row_slot];
      uprow_data.c_rep_r = row_full ? plan.full_pair_rep[row_slot] : plan.tail_pair_rep[row_slot];
    end
    if (row_more) uprow_data.rep_r = '0;
  end

  assign row_chroma = row_busy && row_slot != 2'(MASK_SLOT) && row_lead && plan.c_en[row_slot];

  itb_walk_chroma #(
      .ADDR_KEEP_W(OFFSET_W),
      .SLOTS      (2)
  ) u_unpack_chroma (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_load     (row_load),
      .i_en       (plan.c_en[1:0]),
      .i_addr     ({plan.c_addr[1][OFFSET_W-1:0], plan.c_addr[0][OFFSET_W-1:0]}),
      .i_near     ({plan.y[1] >> 1, plan.y[0] >> 1}),
      .i_top      (plan.c_top[1:0]),
      .i_bottom   (plan.c_bottom[1:0]),
      .i_stride   (plan.c_stride[1:0]),
      .i_down     (plan.down[1:0]),
      .i_valid    (row_chroma),
      .i_slot     (row_slot),
      .i_y        (row_y),
      .i_step     (row_fire),
      .o_take     (row_c_take),
      .o_addr0    (row_c_addr0),
      .o_addr1    (row_c_addr1),
      .o_near_last(row_c_near_last),
      .o_same     (row_c_same)
  );

  // Mask rows wait for the source rows in tile mode, because the rot buffers
  // must take whole tiles before itb_comp asks for a mask pixel.
  itb_walk_rows #(
      .ADDR_KEEP_W(OFFSET_W),
      .SKIP_W     (SKIP_W),
      .DELTA_W    (DELTA_W)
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
      .i_y          (plan.y),
      .i_defer_mask (!plan.slice),
      .i_step       (row_fire),
      .o_busy       (row_busy),
      .o_slot       (row_slot),
      .o_addr       (row_offset),
      .o_px         (row_px),
      .o_bytes      (row_bytes),
      .o_lead       (row_lead),
      .o_more       (row_more),
      .o_full       (row_full),
      .o_y          (row_y),
      .o_first      (row_first),
      .o_last       (row_last)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= EM_IDLE;
    end else begin
      case (state_r)
        EM_IDLE: if (row_load) state_r <= EM_CMD;
        EM_CMD:  if (cmd_fire) state_r <= EM_ROWS;
        EM_ROWS: if (!row_busy) state_r <= EM_END;
        default: if (release_entry) state_r <= EM_IDLE;
      endcase
    end
  end

  // The entry is released once its segments are issued and its charge is sent
  assign release_entry = (state_r == EM_END) && fetched_r[rd_ptr_r] && charged_r[rd_ptr_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_walk_done_valid <= 1'b0;
      o_charge_valid    <= 1'b0;
    end else begin
      o_walk_done_valid <= release_entry && plan.eoj;
      o_charge_valid    <= charge_done;
    end
  end

  always_ff @(posedge i_clk) begin
    if (release_entry) o_walk_done_tag <= plan.comp.tag;
    if (charge_done) o_charge <= '{queue: charge_plan.owner, bytes: charge_r};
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
  a_fetch_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fetch_busy_r |-> allocated_r[fetch_ptr_r] && mapped_r[fetch_ptr_r]);
  a_charge_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      charge_busy_r |-> allocated_r[charge_ptr_r] && mapped_r[charge_ptr_r]);
  a_segment_is_fetched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rdseg_push |-> !fetch_plan.uprow[fetch_slot].solid && fetch_plan.row_en[fetch_slot]);
  a_row_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rdseg_push |-> rdseg_data.bytes != '0 && 32'(rdseg_data.bytes) <= 4096);
  a_charge_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      charge_busy_r && charge_rows |-> 32'(charge_r) + 32'(row_charge) < (32'd1 << CHARGE_W));
  a_eoj_no_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == EM_CMD && plan.eoj |-> !row_busy);
  a_walk_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_walk_done_valid |=> !o_walk_done_valid);
`endif

endmodule
