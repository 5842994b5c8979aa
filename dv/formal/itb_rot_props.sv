// Slot ownership of the itb_rot tile buffer: a slot is written only after it was read
module itb_rot_props
  import itb_pkg::*;
#(
    parameter int unsigned SIDE_W = 3
) (
    input logic      i_clk,
    input logic      i_rst_n,
    input logic      i_cmd_valid,
    input itb_mode_e i_cmd_mode,
    input logic      i_cmd_pass,
    input logic [SIDE_W-1:0] i_cmd_w,
    input logic [SIDE_W-1:0] i_cmd_h,
    input logic      i_px_valid,
    input logic      i_px_eot,
    input logic      i_px_ready
);

  localparam int unsigned BANKS = 4;
  localparam int unsigned BANK_DEPTH = 256;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);

  // Commands and beats are held until taken. Tiles are 1 to 2^SIDE_W pixels on a side
  // so that several of them pass through the 32x32 buffer within the proof depth.
  logic        cmd_valid_r;
  itb_rotcmd_t cmd_r;
  logic        cmd_ready;
  logic        cmd_offer;
  logic        cmd_push;
  logic        px_held_r;
  logic        px_eot_r;
  logic        px_valid;
  logic        px_ready;
  itb_px4_t    px;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_valid_r <= 1'b0;
      cmd_r       <= '0;
    end else if (!cmd_valid_r || cmd_push) begin
      cmd_valid_r <= i_cmd_valid;
      cmd_r       <= '0;
      cmd_r.mode  <= i_cmd_mode;
      cmd_r.pass  <= i_cmd_pass;
      cmd_r.w     <= TILEDIM_W'(i_cmd_w) + 1'b1;
      cmd_r.h     <= TILEDIM_W'(i_cmd_h) + 1'b1;
    end
  end

  // Beats follow the tiles of the accepted commands in order, as the scaler sends them.
  // The unit buffers a few beats ahead of its write side, so the shape is kept here
  // from the commands rather than read from the unit.
  localparam int unsigned SHAPES = 4;

  typedef struct packed {
    logic       pass;
    logic [5:0] width;
    logic [5:0] height;
  } shape_t;

  shape_t     shape_r[SHAPES];
  logic [1:0] shape_head_r;
  logic [1:0] shape_tail_r;
  logic [2:0] shape_count_r;
  logic [5:0] offer_x_r;
  logic [5:0] offer_y_r;
  shape_t     head;
  logic [5:0] left;
  logic       row_end;
  logic       px_fire;
  logic       tile_done;

  assign head      = shape_r[shape_head_r];
  assign left      = head.width - offer_x_r;
  assign row_end   = left <= 6'd4;
  assign cmd_offer = cmd_valid_r && (shape_count_r != 3'(SHAPES));
  assign cmd_push  = cmd_offer && cmd_ready;
  assign px_valid  = px_held_r || (i_px_valid && (shape_count_r != '0));
  assign px_fire   = px_valid && px_ready;
  assign tile_done = px_fire && px.eot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shape_head_r  <= '0;
      shape_tail_r  <= '0;
      shape_count_r <= '0;
      offer_x_r     <= '0;
      offer_y_r     <= '0;
    end else begin
      if (cmd_push) begin
        shape_r[shape_tail_r] <= '{pass: cmd_r.pass, width: 6'(cmd_r.w), height: 6'(cmd_r.h)};
        shape_tail_r <= shape_tail_r + 1'b1;
      end
      if (tile_done) shape_head_r <= shape_head_r + 1'b1;
      shape_count_r <= shape_count_r + 3'(cmd_push) - 3'(tile_done);
      if (tile_done) begin
        offer_x_r <= '0;
        offer_y_r <= '0;
      end else if (px_fire && !head.pass) begin
        if (row_end) begin
          offer_x_r <= '0;
          offer_y_r <= offer_y_r + 1'b1;
        end else begin
          offer_x_r <= offer_x_r + 6'd4;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      px_held_r <= 1'b0;
      px_eot_r  <= 1'b0;
    end else begin
      px_held_r <= px_valid && !px_ready;
      if (!px_held_r) px_eot_r <= i_px_eot;
    end
  end

  always_comb begin
    px = '0;
    if (head.pass) begin
      px.n   = 3'd4;
      px.eot = px_held_r ? px_eot_r : i_px_eot;
    end else begin
      px.n   = row_end ? 3'(left) : 3'd4;
      px.eol = row_end;
      px.eot = row_end && (offer_y_r == head.height - 6'd1);
    end
  end

  itb_rot u_rot (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_cmd_valid(cmd_offer),
      .o_cmd_ready(cmd_ready),
      .i_cmd      (cmd_r),
      .i_px_valid (px_valid),
      .o_px_ready (px_ready),
      .i_px       (px),
      .o_px_valid (),
      .i_px_ready (i_px_ready),
      .o_px       ()
  );

  // Bank ports
  logic [BANKS-1:0]                  wen;
  logic [BANKS-1:0]                  ren;
  logic [BANKS-1:0][BANK_ADDR_W-1:0] waddr;
  logic [BANKS-1:0][BANK_ADDR_W-1:0] raddr;

  assign wen   = u_rot.ram_wen_r;
  assign ren   = u_rot.ram_ren_r;
  assign waddr = u_rot.ram_waddr_r;
  assign raddr = u_rot.ram_raddr_r;

`ifdef FORMAL
  // Reset in the first cycle
  logic init_r;

  initial init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  // The proof follows one slot picked at the start, which stands for every slot
  logic [            1:0] watch_bank_r;
  logic [BANK_ADDR_W-1:0] watch_addr_r;
  logic                   watch_full_r;
  logic                   watch_wen;
  logic                   watch_ren;

  always_ff @(posedge i_clk) begin
    watch_bank_r <= watch_bank_r;
    watch_addr_r <= watch_addr_r;
  end

  assign watch_wen = wen[watch_bank_r] && (waddr[watch_bank_r] == watch_addr_r);
  assign watch_ren = ren[watch_bank_r] && (raddr[watch_bank_r] == watch_addr_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) watch_full_r <= 1'b0;
    else if (watch_wen) watch_full_r <= 1'b1;
    else if (watch_ren) watch_full_r <= 1'b0;
  end

  always_comb begin
    if (i_rst_n) begin
      if (watch_wen) assert (!watch_full_r || watch_ren);
      if (watch_ren) assert (watch_full_r);
    end
  end
`endif

`ifdef VERILATOR
  // Shadow of every slot holding pixels not yet read
  logic [BANKS-1:0][BANK_DEPTH-1:0] full_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      full_r <= '0;
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        if (ren[bank]) full_r[bank][raddr[bank]] <= 1'b0;
        if (wen[bank]) full_r[bank][waddr[bank]] <= 1'b1;
      end
    end
  end

  // Concurrent copies
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    p_write_after_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        wen[bank] |-> !full_r[bank][waddr[bank]] || (ren[bank] && raddr[bank] == waddr[bank]));
    p_read_of_written :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ren[bank] |-> full_r[bank][raddr[bank]]);
  end
`endif

endmodule
