// Rotation tile buffer of one source pipe. A tile is written through the buffer's current
// address map and read through that map composed with the tile's own mode, which then becomes
// the current map, so the next tile lands in the slots the previous one is being read from,
// just behind its read frontier. Four skewed banks give four pixels per clock in row and in
// column order, and pass tiles (slice mode) stream through unchanged.
module itb_rot
  import itb_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_cmd_valid,
    output logic        o_cmd_ready,
    input  itb_rotcmd_t i_cmd,
    input  logic        i_px_valid,
    output logic        o_px_ready,
    input  itb_px4_t    i_px,
    output logic        o_px_valid,
    input  logic        i_px_ready,
    output itb_px4_t    o_px
);

  localparam int unsigned LANES = 4;
  localparam int unsigned BANKS = 4;
  localparam int unsigned BANK_DEPTH = 256;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned POS_W = $clog2(TILE_DIM);
  localparam int unsigned SIZE_W = POS_W + 1;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned INFO_DEPTH = 4;
  localparam int unsigned BYPASS_DEPTH = 4;
  localparam int unsigned COUNT_W = $clog2(OUT_DEPTH + 1);

  // Element of the symmetry group of the 32x32 square: flip x, flip y, then swap the axes
  typedef struct packed {
    logic swap;
    logic flip_x;
    logic flip_y;
  } map_t;

  typedef struct packed {
    logic [POS_W-1:0] col;
    logic [POS_W-1:0] row;
  } cell_t;

  // Tile handed from the write side to the read side
  typedef struct packed {
    logic              pass;
    map_t              map;
    logic [SIZE_W-1:0] width;
    logic [SIZE_W-1:0] height;
  } info_t;

  // Mode as a map from output position to input position on the full square
  function automatic map_t mode_map(itb_mode_e mode);
    case (mode)
      MODE_ROT90:    return '{swap: 1'b1, flip_x: 1'b1, flip_y: 1'b0};
      MODE_ROT180:   return '{swap: 1'b0, flip_x: 1'b1, flip_y: 1'b1};
      MODE_ROT270:   return '{swap: 1'b1, flip_x: 1'b0, flip_y: 1'b1};
      MODE_VFLIP:    return '{swap: 1'b0, flip_x: 1'b0, flip_y: 1'b1};
      MODE_HMIRROR:  return '{swap: 1'b0, flip_x: 1'b1, flip_y: 1'b0};
      MODE_ROT90_MX: return '{swap: 1'b1, flip_x: 1'b1, flip_y: 1'b1};
      MODE_ROT90_MY: return '{swap: 1'b1, flip_x: 1'b0, flip_y: 1'b0};
      default:       return '{swap: 1'b0, flip_x: 1'b0, flip_y: 1'b0};
    endcase
  endfunction

  // outer(inner(p))
  function automatic map_t compose(map_t outer, map_t inner);
    map_t result;
    result.swap = outer.swap ^ inner.swap;
    if (inner.swap) begin
      result.flip_x = outer.flip_y ^ inner.flip_x;
      result.flip_y = outer.flip_x ^ inner.flip_y;
    end else begin
      result.flip_x = outer.flip_x ^ inner.flip_x;
      result.flip_y = outer.flip_y ^ inner.flip_y;
    end
    return result;
  endfunction

  // On a 5-bit coordinate 31 - a is ~a
  function automatic cell_t apply_map(map_t map, logic [POS_W-1:0] x, logic [POS_W-1:0] y);
    logic [POS_W-1:0] u;
    logic [POS_W-1:0] v;
    u = map.flip_x ? ~x : x;
    v = map.flip_y ? ~y : y;
    return map.swap ? '{col: v, row: u} : '{col: u, row: v};
  endfunction

  // Skew: four neighbours along a row or a column fall in four banks
  function automatic logic [LANE_W-1:0] bank_of(cell_t place);
    return LANE_W'(place.col + place.row);
  endfunction

  function automatic logic [BANK_ADDR_W-1:0] addr_of(cell_t place);
    return {place.row, place.col[POS_W-1:2]};
  endfunction

  // Queue depths other than the output's are not needed
  // verilator lint_off UNUSEDSIGNAL
  logic        [1:0] cmd_count;
  logic        [2:0] info_count;
  logic        [2:0] bypass_count;
  // verilator lint_on UNUSEDSIGNAL

  // Command queue
  logic              cmd_valid;
  logic              cmd_take;
  // verilator lint_off UNUSEDSIGNAL
  // The tag only travels with the tile upstream and downstream.
  itb_rotcmd_t       cmd;
  // verilator lint_on UNUSEDSIGNAL

  itb_fifo #(
      .T    (itb_rotcmd_t),
      .DEPTH(2)
  ) u_cmd_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_cmd_valid),
      .o_ready(o_cmd_ready),
      .i_data (i_cmd),
      .o_valid(cmd_valid),
      .i_ready(cmd_take),
      .o_data (cmd),
      .o_count(cmd_count)
  );

  // Input skid, so the ready leaves from a flop
  logic     px_valid;
  logic     px_ready;
  // Compared with the port copy by the unit bench
  // verilator lint_off UNUSEDSIGNAL
  logic     skid_ready;
  // verilator lint_on UNUSEDSIGNAL
  itb_px4_t px;
  logic     port_ready_r;

  itb_skid #(
      .T(itb_px4_t)
  ) u_in_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_px_valid),
      .o_ready(skid_ready),
      .i_data (i_px),
      .o_valid(px_valid),
      .i_ready(px_ready),
      .o_data (px)
  );

  // The skid's ready also enables its 133-bit skid register, and the port waited on that enable
  // tree. We drive the port from a copy that follows the skid's own next-state rule.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_ready_r <= 1'b1;
    end else if (!px_valid || px_ready) begin
      port_ready_r <= 1'b1;
    end else if (i_px_valid) begin
      port_ready_r <= 1'b0;
    end
  end

  assign o_px_ready = i_rst_n && port_ready_r;

  // Write side state
  logic                  wr_active_r;
  logic                  wr_pass_r;
  map_t                  wr_map_r;
  map_t                  cur_map_r;
  logic     [SIZE_W-1:0] wr_width_r;
  logic     [SIZE_W-1:0] wr_height_r;
  logic     [ POS_W-1:0] wr_dx_r;
  logic     [ POS_W-1:0] wr_dy_r;
  logic     [ POS_W-1:0] wr_x_r;
  logic     [ POS_W-1:0] wr_y_r;

  // Read side state, also the read frontier
  logic                  rd_active_r;
  logic                  rd_pass_r;
  map_t                  rd_map_r;
  logic     [SIZE_W-1:0] rd_width_r;
  logic     [SIZE_W-1:0] rd_height_r;
  logic     [ POS_W-1:0] rd_x_r;
  logic     [ POS_W-1:0] rd_y_r;

  // Buffered tiles written whose read has not started
  logic     [       1:0] full_count_r;
  logic     [       1:0] unread;

  // Tile info and pass beats towards the read side
  logic                  info_ready;
  logic                  info_valid;
  logic                  info_take;
  info_t                 info_in;
  info_t                 info;
  logic                  bypass_ready;
  logic                  bypass_valid;
  logic                  bypass_take;
  itb_px4_t              bypass_px;

  // Incoming command decode
  logic                  cmd_pass;
  map_t                  cmd_mode_map;
  logic     [SIZE_W-1:0] cmd_width;
  logic     [SIZE_W-1:0] cmd_height;
  logic                  cmd_rev_x;
  logic                  cmd_rev_y;

  assign cmd_pass       = cmd.pass;
  assign cmd_mode_map   = mode_map(cmd.mode);
  assign cmd_width      = SIZE_W'(cmd.w);
  assign cmd_height     = SIZE_W'(cmd.h);
  assign cmd_rev_x      = cmd_mode_map.swap ? cmd_mode_map.flip_y : cmd_mode_map.flip_x;
  assign cmd_rev_y      = cmd_mode_map.swap ? cmd_mode_map.flip_x : cmd_mode_map.flip_y;

  assign info_in.pass   = cmd.pass;
  assign info_in.map    = compose(cur_map_r, cmd_mode_map);
  assign info_in.width  = cmd_mode_map.swap ? cmd_height : cmd_width;
  assign info_in.height = cmd_mode_map.swap ? cmd_width : cmd_height;

  // Write beat position in the frame of the previous tile's read
  logic [ LANES-1:0] wr_lane_en;
  logic [ POS_W-1:0] wr_frame_x;
  logic [ POS_W-1:0] wr_frame_y;
  logic [ POS_W-1:0] wr_frame_x_hi;
  logic [SIZE_W-1:0] wr_left;
  logic              wr_row_end;
  logic              wr_last;
  logic              wr_frontier_ok;
  logic              wr_slot_free;
  logic              px_fire;

  assign wr_left = wr_width_r - SIZE_W'(wr_x_r);
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      wr_lane_en[lane] = SIZE_W'(lane) < wr_left;
    end
  end

  assign wr_frame_x = wr_x_r + wr_dx_r;
  assign wr_frame_y = wr_y_r + wr_dy_r;
  assign wr_frame_x_hi = wr_frame_x + POS_W'(wr_row_end ? wr_left - 1'b1 : SIZE_W'(LANES - 1));
  assign wr_row_end = wr_left <= SIZE_W'(LANES);
  assign wr_last = wr_pass_r ? px.eot : wr_row_end && (SIZE_W'(wr_y_r) == wr_height_r - 1'b1);

  assign px_ready = wr_active_r && (wr_pass_r ? bypass_ready : wr_slot_free);
  assign px_fire = px_valid && px_ready;
  assign cmd_take = cmd_valid && info_ready && (!wr_active_r || (px_fire && wr_last));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_active_r <= 1'b0;
      wr_pass_r   <= 1'b0;
      wr_map_r    <= '0;
      cur_map_r   <= '0;
      wr_width_r  <= '0;
      wr_height_r <= '0;
      wr_dx_r     <= '0;
      wr_dy_r     <= '0;
      wr_x_r      <= '0;
      wr_y_r      <= '0;
    end else begin
      if (px_fire && !wr_pass_r) begin
        if (wr_row_end) begin
          wr_x_r <= '0;
          wr_y_r <= wr_y_r + 1'b1;
        end else begin
          wr_x_r <= wr_x_r + POS_W'(LANES);
        end
      end

      if (cmd_take) begin
        wr_active_r <= 1'b1;
        wr_pass_r   <= cmd_pass;
        wr_width_r  <= cmd_width;
        wr_height_r <= cmd_height;
        wr_dx_r     <= cmd_rev_x ? POS_W'(SIZE_W'(TILE_DIM) - cmd_width) : '0;
        wr_dy_r     <= cmd_rev_y ? POS_W'(SIZE_W'(TILE_DIM) - cmd_height) : '0;
        wr_x_r      <= '0;
        wr_y_r      <= '0;
        if (!cmd.pass) begin
          wr_map_r  <= cur_map_r;
          cur_map_r <= info_in.map;
        end
      end else if (px_fire && wr_last) begin
        wr_active_r <= 1'b0;
      end
    end
  end

  // Bank write: every lane sits in its own bank
  cell_t [LANES-1:0] wr_cell;
  logic [LANES-1:0][LANE_W-1:0] wr_bank;
  logic [BANKS-1:0] ram_wen_r;
  logic [BANKS-1:0][BANK_ADDR_W-1:0] ram_waddr_r;
  itb_argb_t [BANKS-1:0] ram_wdata_r;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      wr_cell[lane] = apply_map(wr_map_r, wr_frame_x + POS_W'(lane), wr_frame_y);
      wr_bank[lane] = bank_of(wr_cell[lane]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ram_wen_r <= '0;
    end else begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        ram_wen_r[bank] <= 1'b0;
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          if (px_fire && !wr_pass_r && wr_lane_en[lane] && wr_bank[lane] == LANE_W'(bank)) begin
            ram_wen_r[bank] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (wr_lane_en[lane] && wr_bank[lane] == LANE_W'(bank)) begin
          ram_waddr_r[bank] <= addr_of(wr_cell[lane]);
          ram_wdata_r[bank] <= px.px[lane];
        end
      end
    end
  end

  // Buffered tiles are counted when their last beat is written
  logic full_inc;
  logic full_dec;

  assign full_inc = px_fire && wr_last && !wr_pass_r;
  assign full_dec = info_take && !info.pass;
  assign unread   = full_count_r + 2'(rd_active_r && !rd_pass_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      full_count_r <= '0;
    end else begin
      full_count_r <= full_count_r + 2'(full_inc) - 2'(full_dec);
    end
  end

  itb_fifo #(
      .T    (info_t),
      .DEPTH(INFO_DEPTH)
  ) u_info_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(cmd_take),
      .o_ready(info_ready),
      .i_data (info_in),
      .o_valid(info_valid),
      .i_ready(info_take),
      .o_data (info),
      .o_count(info_count)
  );

  itb_fifo #(
      .T    (itb_px4_t),
      .DEPTH(BYPASS_DEPTH)
  ) u_bypass_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(px_fire && wr_pass_r),
      .o_ready(bypass_ready),
      .i_data (px),
      .o_valid(bypass_valid),
      .i_ready(bypass_take),
      .o_data (bypass_px),
      .o_count(bypass_count)
  );

  // Read issue, only into free output entries
  logic               rd1_valid_r;
  logic               rd2_valid_r;
  logic [COUNT_W-1:0] out_count;
  logic               rd_can_issue;
  logic               rd_issue;
  logic               rd_last;
  logic [ SIZE_W-1:0] rd_left;
  logic               rd_row_end;
  logic [  LANES-1:0] rd_lane_en;
  logic [        2:0] rd_n;

  assign rd_can_issue = out_count + COUNT_W'(rd1_valid_r) + COUNT_W'(rd2_valid_r) < COUNT_W'(OUT_DEPTH);
  assign rd_left = rd_width_r - SIZE_W'(rd_x_r);
  assign rd_row_end = rd_left <= SIZE_W'(LANES);
  assign rd_n = rd_row_end ? 3'(rd_left) : 3'(LANES);

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      rd_lane_en[lane] = SIZE_W'(lane) < rd_left;
    end
  end

  assign rd_issue = rd_active_r && rd_can_issue && (!rd_pass_r || bypass_valid);
  assign bypass_take = rd_issue && rd_pass_r;
  assign rd_last = rd_pass_r ? bypass_px.eot :
      rd_row_end && (SIZE_W'(rd_y_r) == rd_height_r - 1'b1);
  // A tile whose last beat is written in this cycle can be taken at once
  assign info_take = info_valid && (info.pass || full_count_r != '0 || full_inc) &&
      (!rd_active_r || (rd_issue && rd_last));

  // Read frontier including the beat issued in this cycle. Its RAM read happens on the same
  // edge as the earliest write accepted now, and the RAM returns the old data in that case.
  logic             frontier_done;
  logic [POS_W-1:0] frontier_x;
  logic [  POS_W:0] frontier_y;

  always_comb begin
    frontier_done = 1'b0;
    frontier_x    = rd_x_r;
    frontier_y    = {1'b0, rd_y_r};
    if (rd_issue && !rd_pass_r) begin
      if (rd_last) begin
        frontier_done = 1'b1;
      end else if (rd_row_end) begin
        frontier_x = '0;
        frontier_y = frontier_y + 1'b1;
      end else begin
        frontier_x = rd_x_r + POS_W'(LANES);
      end
    end
  end

  assign wr_frontier_ok = frontier_done || ({1'b0, wr_frame_y} < frontier_y) ||
      (({1'b0, wr_frame_y} == frontier_y) && (SIZE_W'(wr_frame_x_hi) < SIZE_W'(frontier_x)));
  assign wr_slot_free = (unread == '0) || ((unread == 2'd1) && rd_active_r && !rd_pass_r &&
                                           wr_frontier_ok);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_active_r <= 1'b0;
      rd_pass_r   <= 1'b0;
      rd_map_r    <= '0;
      rd_width_r  <= '0;
      rd_height_r <= '0;
      rd_x_r      <= '0;
      rd_y_r      <= '0;
    end else begin
      if (rd_issue && !rd_pass_r) begin
        if (rd_last) begin
          rd_x_r <= '0;
          rd_y_r <= '0;
        end else if (rd_row_end) begin
          rd_x_r <= '0;
          rd_y_r <= rd_y_r + 1'b1;
        end else begin
          rd_x_r <= rd_x_r + POS_W'(LANES);
        end
      end

      if (info_take) begin
        rd_active_r <= 1'b1;
        rd_pass_r   <= info.pass;
        rd_map_r    <= info.map;
        rd_width_r  <= info.width;
        rd_height_r <= info.height;
      end else if (rd_issue && rd_last) begin
        rd_active_r <= 1'b0;
      end
    end
  end

  // Read address stage
  cell_t [LANES-1:0] rd_cell;
  logic [LANES-1:0][LANE_W-1:0] rd_bank;
  logic [BANKS-1:0] ram_ren_r;
  logic [BANKS-1:0][BANK_ADDR_W-1:0] ram_raddr_r;
  logic rd1_pass_r;
  itb_px4_t rd1_bypass_r;
  logic [LANES-1:0][LANE_W-1:0] rd1_bank_r;
  logic [2:0] rd1_n_r;
  logic rd1_eol_r;
  logic rd1_eot_r;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      rd_cell[lane] = apply_map(rd_map_r, rd_x_r + POS_W'(lane), rd_y_r);
      rd_bank[lane] = bank_of(rd_cell[lane]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ram_ren_r   <= '0;
      rd1_valid_r <= 1'b0;
    end else begin
      rd1_valid_r <= rd_issue;
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        ram_ren_r[bank] <= 1'b0;
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          if (rd_issue && !rd_pass_r && rd_lane_en[lane] && rd_bank[lane] == LANE_W'(bank)) begin
            ram_ren_r[bank] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (rd_lane_en[lane] && rd_bank[lane] == LANE_W'(bank)) begin
          ram_raddr_r[bank] <= addr_of(rd_cell[lane]);
        end
      end
    end
    rd1_pass_r   <= rd_pass_r;
    rd1_bypass_r <= bypass_px;
    rd1_bank_r   <= rd_bank;
    rd1_n_r      <= rd_n;
    rd1_eol_r    <= rd_row_end;
    rd1_eot_r    <= rd_last;
  end

  // Banks
  itb_argb_t [BANKS-1:0] ram_rdata;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    itb_ram_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(PX_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_wen  (ram_wen_r[bank]),
        .i_waddr(ram_waddr_r[bank]),
        .i_wdata(ram_wdata_r[bank]),
        .i_ren  (ram_ren_r[bank]),
        .i_raddr(ram_raddr_r[bank]),
        .o_rdata(ram_rdata[bank])
    );
  end

  // Read data stage: lanes from their banks
  logic rd2_pass_r;
  itb_px4_t rd2_bypass_r;
  logic [LANES-1:0][LANE_W-1:0] rd2_bank_r;
  logic [2:0] rd2_n_r;
  logic rd2_eol_r;
  logic rd2_eot_r;
  itb_px4_t rd2_px;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd2_valid_r <= 1'b0;
    end else begin
      rd2_valid_r <= rd1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    rd2_pass_r   <= rd1_pass_r;
    rd2_bypass_r <= rd1_bypass_r;
    rd2_bank_r   <= rd1_bank_r;
    rd2_n_r      <= rd1_n_r;
    rd2_eol_r    <= rd1_eol_r;
    rd2_eot_r    <= rd1_eot_r;
  end

  always_comb begin
    if (rd2_pass_r) begin
      rd2_px = rd2_bypass_r;
    end else begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        rd2_px.px[lane] = ram_rdata[rd2_bank_r[lane]];
      end
      rd2_px.n   = rd2_n_r;
      rd2_px.eol = rd2_eol_r;
      rd2_px.eot = rd2_eot_r;
    end
  end

  // Output queue, with o_px leaving from its head register
  logic out_ready;

  itb_head_fifo #(
      .T    (itb_px4_t),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rd2_valid_r),
      .o_ready(out_ready),
      .i_data (rd2_px),
      .o_valid(o_px_valid),
      .i_ready(i_px_ready),
      .o_data (o_px),
      .o_count(out_count)
  );


`ifndef SYNTHESIS
  // Shadow of the slots holding pixels not yet read
  logic [BANKS-1:0][BANK_DEPTH-1:0] slot_full_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_full_r <= '0;
    end else begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (ram_ren_r[bank]) slot_full_r[bank][ram_raddr_r[bank]] <= 1'b0;
        if (ram_wen_r[bank]) slot_full_r[bank][ram_waddr_r[bank]] <= 1'b1;
      end
    end
  end

  function automatic logic lanes_conflict(logic [LANES-1:0] en, logic [LANES-1:0][LANE_W-1:0] bank);
    logic conflict;
    conflict = 1'b0;
    for (int unsigned a = 0; a < LANES; a++) begin
      for (int unsigned b = a + 1; b < LANES; b++) begin
        if (en[a] && en[b] && bank[a] == bank[b]) conflict = 1'b1;
      end
    end
    return conflict;
  endfunction

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_slot_check
    a_write_after_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ram_wen_r[bank] |-> !slot_full_r[bank][ram_waddr_r[bank]] ||
        (ram_ren_r[bank] && ram_raddr_r[bank] == ram_waddr_r[bank]));
    a_read_of_written :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ram_ren_r[bank] |-> slot_full_r[bank][ram_raddr_r[bank]]);
  end

  a_write_banks_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      px_fire && !wr_pass_r |-> !lanes_conflict(
      wr_lane_en, wr_bank
  ));
  a_read_banks_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_issue && !rd_pass_r |-> !lanes_conflict(
      rd_lane_en, rd_bank
  ));
  a_tile_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_take && !cmd.pass |-> cmd.w != '0 && cmd.w <= TILEDIM_W'(TILE_DIM) && cmd.h != '0 &&
      cmd.h <= TILEDIM_W'(TILE_DIM));
  a_beat_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      px_fire && !wr_pass_r |-> px.n == (wr_row_end ? 3'(wr_left) : 3'(LANES)) &&
      px.eol == wr_row_end && px.eot == wr_last);
  a_out_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd2_valid_r |-> out_ready);
  a_in_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_px_valid && !o_px_ready |=> i_px_valid && $stable(
      i_px
  ));
  a_cmd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid && !o_cmd_ready |=> i_cmd_valid && $stable(
      i_cmd
  ));
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_px_valid && !i_px_ready |=> o_px_valid && $stable(
      o_px
  ));
  a_unread_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unread <= 2'd2);
`endif

endmodule
