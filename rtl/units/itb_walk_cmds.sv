// Tile command store of the walker. The emitter writes the scale, rotate,
// compositor and packer commands of a tile as one word of a one-port RAM, and
// each of the six consumers walks the words with its own read pointer, skipping
// the tiles it takes no part in. Reads are granted one per cycle to a consumer
// whose output register is empty, so one tile costs one write and at most six
// reads, well inside the sixteen cycles of a tile header. The four words sit
// in flops, as two RAM wrappers each below the macro threshold: 64-word macros
// held only four words, and their 50 ps write-data hold needed a buffer on
// every one of the 1,279 data pins.
module itb_walk_cmds
  import itb_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Tile commands from the emitter
    input  logic               i_push,
    output logic               o_room,
    input  logic               i_eoj,
    input  logic         [1:0] i_sc_en,
    input  itb_sccmd_t   [1:0] i_sccmd,
    input  itb_rotcmd_t  [1:0] i_rotcmd,
    input  itb_compcmd_t       i_compcmd,
    input  itb_packcmd_t       i_packcmd,

    // Commands to the units
    output logic         [1:0] o_sccmd_valid,
    input  logic         [1:0] i_sccmd_ready,
    output itb_sccmd_t   [1:0] o_sccmd,
    output logic         [1:0] o_rotcmd_valid,
    input  logic         [1:0] i_rotcmd_ready,
    output itb_rotcmd_t  [1:0] o_rotcmd,
    output logic               o_compcmd_valid,
    input  logic               i_compcmd_ready,
    output itb_compcmd_t       o_compcmd,
    output logic               o_packcmd_valid,
    input  logic               i_packcmd_ready,
    output itb_packcmd_t       o_packcmd
);

  localparam int unsigned USERS = 6;
  localparam int unsigned USER_SC0 = 0;
  localparam int unsigned USER_SC1 = 1;
  localparam int unsigned USER_ROT0 = 2;
  localparam int unsigned USER_ROT1 = 3;
  localparam int unsigned USER_COMP = 4;
  localparam int unsigned USER_PACK = 5;
  localparam int unsigned SC_W = $bits(itb_sccmd_t);
  localparam int unsigned ROT_W = $bits(itb_rotcmd_t);
  localparam int unsigned COMP_W = $bits(itb_compcmd_t);
  localparam int unsigned PACK_W = $bits(itb_packcmd_t);
  localparam int unsigned WORD_W = 2 * SC_W + 2 * ROT_W + COMP_W + PACK_W;
  localparam int unsigned HALF_W = (WORD_W + 1) / 2;
  localparam int unsigned SLOT_W = $clog2(DEPTH);
  localparam int unsigned PTR_W = SLOT_W + 1;

  typedef struct packed {
    itb_packcmd_t pack;
    itb_compcmd_t comp;
    itb_rotcmd_t  rot1;
    itb_rotcmd_t  rot0;
    itb_sccmd_t   sc1;
    itb_sccmd_t   sc0;
  } word_t;

  // Ring pointers with a wrap bit, and the users of each stored tile
  logic  [ PTR_W-1:0]            wr_ptr_r;
  logic  [ USERS-1:0][PTR_W-1:0] rd_ptr_r;
  logic  [ DEPTH-1:0][USERS-1:0] needed_r;
  logic  [ USERS-1:0]            pending;
  logic  [ USERS-1:0]            needed;
  logic  [ USERS-1:0]            skip;
  logic  [ USERS-1:0]            request;
  logic  [ USERS-1:0]            full;
  logic  [ USERS-1:0]            out_valid_r;
  logic  [ USERS-1:0]            out_take;
  logic  [ USERS-1:0]            grant;
  logic  [ USERS-1:0]            read_user_r;
  logic                          read;
  logic                          read_valid_r;
  logic  [SLOT_W-1:0]            read_index;
  word_t                         push_word;
  word_t                         read_word;

  assign out_take = out_valid_r & {
    i_packcmd_ready, i_compcmd_ready, i_rotcmd_ready[1], i_rotcmd_ready[0], i_sccmd_ready
  };

  always_comb begin
    for (int unsigned user = 0; user < USERS; user++) begin
      logic [PTR_W-1:0] used;
      pending[user] = rd_ptr_r[user] != wr_ptr_r;
      needed[user] = needed_r[rd_ptr_r[user][SLOT_W-1:0]][user];
      used = wr_ptr_r - rd_ptr_r[user];
      full[user] = used == PTR_W'(DEPTH);
      skip[user] = pending[user] && !needed[user];
      request[user] = pending[user] && needed[user] && !out_valid_r[user] && !read_user_r[user];
    end
  end

  // The write of a new tile takes the port. Otherwise the lowest requesting
  // user reads, the scale commands first because they are needed first.
  always_comb begin
    grant = '0;
    if (!i_push) begin
      for (int user = USERS - 1; user >= 0; user--) begin
        if (request[user]) grant = USERS'(1) << user;
      end
    end
  end

  assign read   = grant != '0;
  assign o_room = full == '0;

  always_comb begin
    read_index = '0;
    for (int unsigned user = 0; user < USERS; user++) begin
      if (grant[user]) read_index = rd_ptr_r[user][SLOT_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r     <= '0;
      rd_ptr_r     <= '0;
      read_user_r  <= '0;
      read_valid_r <= 1'b0;
    end else begin
      if (i_push) wr_ptr_r <= wr_ptr_r + 1'b1;
      for (int unsigned user = 0; user < USERS; user++) begin
        if (skip[user] || grant[user]) rd_ptr_r[user] <= rd_ptr_r[user] + 1'b1;
      end
      read_user_r  <= grant;
      read_valid_r <= read;
    end
  end

  // Users of a tile: the scale and rotate commands only for the pipes it uses
  always_ff @(posedge i_clk) begin
    if (i_push) begin
      logic [1:0] pipes;
      pipes = i_eoj ? 2'b00 : i_sc_en;
      needed_r[wr_ptr_r[SLOT_W-1:0]] <= {2'b11, pipes, pipes};
    end
  end

  // Command words
  assign push_word = '{
          pack: i_packcmd,
          comp: i_compcmd,
          rot1: i_rotcmd[1],
          rot0: i_rotcmd[0],
          sc1: i_sccmd[1],
          sc0: i_sccmd[0]
      };

  // Two halves of the word, each below the size that maps to RAM macros
  logic [WORD_W-1:0] ram_rdata;

  for (genvar half = 0; half < 2; half++) begin : g_half
    localparam int unsigned LSB = half * HALF_W;
    localparam int unsigned WIDTH = (half == 0) ? HALF_W : WORD_W - HALF_W;

    itb_ram_1p #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_store (
        .i_clk  (i_clk),
        .i_en   (i_push || read),
        .i_we   (i_push),
        .i_addr (i_push ? wr_ptr_r[SLOT_W-1:0] : read_index),
        .i_wdata(push_word[LSB+:WIDTH]),
        .o_rdata(ram_rdata[LSB+:WIDTH])
    );
  end

  assign read_word = ram_rdata;

  // Output registers, one per user, loaded from the word it read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= '0;
    end else begin
      out_valid_r <= (out_valid_r & ~out_take) | (read_valid_r ? read_user_r : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_valid_r) begin
      if (read_user_r[USER_SC0]) o_sccmd[0] <= read_word.sc0;
      if (read_user_r[USER_SC1]) o_sccmd[1] <= read_word.sc1;
      if (read_user_r[USER_ROT0]) o_rotcmd[0] <= read_word.rot0;
      if (read_user_r[USER_ROT1]) o_rotcmd[1] <= read_word.rot1;
      if (read_user_r[USER_COMP]) o_compcmd <= read_word.comp;
      if (read_user_r[USER_PACK]) o_packcmd <= read_word.pack;
    end
  end

  assign o_sccmd_valid   = out_valid_r[USER_SC1:USER_SC0];
  assign o_rotcmd_valid  = out_valid_r[USER_ROT1:USER_ROT0];
  assign o_compcmd_valid = out_valid_r[USER_COMP];
  assign o_packcmd_valid = out_valid_r[USER_PACK];

`ifndef SYNTHESIS
  a_halves_in_flops :
  assert property (@(posedge i_clk) DEPTH * HALF_W < 4096);
  a_push_with_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> o_room);
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant));
  a_load_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_valid_r |-> (read_user_r & out_valid_r) == '0 && $onehot(
      read_user_r
  ));
  a_user_in_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (wr_ptr_r - rd_ptr_r[USER_PACK]) <= PTR_W'(DEPTH) &&
          (wr_ptr_r - rd_ptr_r[USER_SC0]) <= PTR_W'(DEPTH));
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_packcmd_valid && !i_packcmd_ready |=> o_packcmd_valid && $stable(
      o_packcmd
  ));
  a_comp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_compcmd_valid && !i_compcmd_ready |=> o_compcmd_valid && $stable(
      o_compcmd
  ));
  a_sc_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sccmd_valid[0] && !i_sccmd_ready[0] |=> o_sccmd_valid[0] && $stable(
      o_sccmd[0]
  ));
`endif

endmodule
