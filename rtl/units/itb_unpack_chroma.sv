// Chroma rows of two-plane 4:2:0 sources. Three slots hold the newer row, the older row
// and the oldest one. A take copies one chroma row from the plane 1 stream into the
// oldest slot while luma rows still read the other two, and the slot then becomes the
// newer one. A fill take writes the tail pairs of a split row behind the lead's pairs
// in a slot the lead's take just wrote, and moves no slot. Each slot keeps four pairs
// per word in two banks of even and odd words, so a luma group of eight pixels reads
// its five pairs from both rows in one clock. The vertical step is applied as the words
// come out of the banks and the horizontal step one stage later.
module itb_unpack_chroma
  import itb_pkg::*;
#(
    localparam int unsigned LANES = 8,
    localparam int unsigned TAP_PAIRS = 5
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    // Takes, one chroma row each
    input  logic                                    i_take_valid,
    output logic                                    o_take_ready,
    input  logic        [        4:0]               i_take_offset,
    input  logic        [ROWPX_W-1:0]               i_take_pairs,
    input  logic                                    i_take_fill,
    input  logic                                    i_take_older,
    input  logic        [ROWPX_W-1:0]               i_take_from,
    output logic                                    o_busy,
    output logic        [        1:0]               o_newer,
    output logic        [        1:0]               o_older,
    // Progress of the take in flight, for luma rows admitted before it ends
    output logic                                    o_early,
    output logic                                    o_writing,
    output logic        [        1:0]               o_write_slot,
    output logic        [ROWPX_W-1:0]               o_write_words,
    // Luma rows admitted to the fetch, which read chroma later
    input  logic                                    i_row_take,
    input  logic        [        1:0]               i_row_near,
    input  logic        [        1:0]               i_row_far,
    // Plane 1 beats
    input  logic                                    i_beat_valid,
    output logic                                    o_beat_ready,
    input  logic        [ BEAT_W-1:0]               i_beat_data,
    // Luma groups at the fetch output
    input  logic                                    i_en,
    input  logic                                    i_valid,
    input  logic                                    i_eol,
    input  logic        [        1:0]               i_near,
    input  logic        [        1:0]               i_far,
    input  logic                                    i_odd,
    input  logic        [ROWPX_W-1:0]               i_skip,
    input  logic                                    i_swap,
    input  logic        [        2:0]               i_limit,
    // U and V of every lane, two stages after the fetch output
    output logic        [  LANES-1:0][2*CHAN_W-1:0] o_uv,
    output itb_uvfrac_t [  LANES-1:0]               o_uv_frac
);

  localparam int unsigned PAIR_W = 2 * CHAN_W;
  localparam int unsigned QUAD_W = CHAN_W + 2;
  localparam int unsigned EIGHTH_W = CHAN_W + UV_FRAC_W;

  typedef logic [1:0][QUAD_W-1:0] quads_t;
  typedef logic [1:0][EIGHTH_W-1:0] eighths_t;
  localparam int unsigned WORD_PAIRS = 4;
  localparam int unsigned WORD_W = WORD_PAIRS * PAIR_W;
  localparam int unsigned BANK_DEPTH = (ROW_MAX_PX / 2 + 1 + 2 * WORD_PAIRS - 1) / (2 * WORD_PAIRS);
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned TAKE_BYTES = 16;
  localparam int unsigned ROWS_W = 6;
  localparam int unsigned SLOTS = 3;

  localparam int unsigned TAKE_W = 5 + ROWPX_W + 2 + BANK_ADDR_W;

  // Take queue and chroma fetch
  logic                               take_head_valid;
  logic                               take_head_ready;
  logic [            4:0]             take_head_offset;
  logic [    ROWPX_W-1:0]             take_head_pairs;
  logic                               take_head_fill;
  logic                               take_head_older;
  logic [BANK_ADDR_W-1:0]             take_head_addr;
  logic [BANK_ADDR_W-1:0]             take_from_addr;
  logic                               fill_r;
  logic [      SLOTS-1:0][ROWS_W-1:0] users_r;
  logic                               writing_r;
  logic                               fetch_row_ready;
  logic                               fetch_start;
  logic                               write_valid;
  logic [ TAKE_BYTES-1:0][CHAN_W-1:0] write_bytes;
  logic                               write_eol;
  logic [            1:0]             newer_r;
  logic [            1:0]             older_r;
  logic [            1:0]             free_slot;
  logic [            1:0]             target_r;
  logic [BANK_ADDR_W-1:0]             write_addr_r;
  // A take writes whole words, so the count of its last group goes unread.
  // verilator lint_off UNUSEDSIGNAL
  logic [            3:0]             write_n;
  logic [            2:0]             write_pairs;
  logic                               write_side;
  logic                               write_next_side;
  logic [    ROWPX_W-1:0]             write_next_group;
  logic [            1:0]             take_count;
  // verilator lint_on UNUSEDSIGNAL

  // A fill starts at a bank word pair, pair i_take_from / 8
  assign take_from_addr = BANK_ADDR_W'(i_take_from >> 3);

  itb_fifo #(
      .T    (logic [TAKE_W-1:0]),
      .DEPTH(2)
  ) u_take_fifo (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_take_valid),
      .o_ready(o_take_ready),
      .i_data({
        i_take_offset, i_take_pairs, i_take_fill, i_take_older, i_take_fill ? take_from_addr : '0
      }),
      .o_valid(take_head_valid),
      .i_ready(take_head_ready),
      .o_data({take_head_offset, take_head_pairs, take_head_fill, take_head_older, take_head_addr}),
      .o_count(take_count)
  );

  // A take starts into the oldest slot once no luma row still has to read that slot,
  // and after the take before it has written its last word. A fill writes only pairs
  // that no row admitted before its lead reads, so it waits for no row.
  assign free_slot = 2'd3 - newer_r - older_r;
  assign fetch_start = take_head_valid && fetch_row_ready && !writing_r &&
      (take_head_fill || users_r[free_slot] == '0);
  assign take_head_ready = fetch_start;

  itb_unpack_fetch #(
      .OUT_BYTES(TAKE_BYTES),
      .SIDE_W   (1)
  ) u_fetch (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_row_valid (fetch_start),
      .o_row_ready (fetch_row_ready),
      .i_row_fmt   (FMT_RGB565),
      .i_row_offset(take_head_offset),
      .i_row_bitoff('0),
      .i_row_px    (take_head_pairs),
      .i_row_pairs ('0),
      .i_row_side  (1'b0),
      .i_beat_valid(i_beat_valid),
      .o_beat_ready(o_beat_ready),
      .i_beat_data (i_beat_data),
      .o_valid     (write_valid),
      .i_ready     (1'b1),
      .o_bytes     (write_bytes),
      .o_n         (write_n),
      .o_eol       (write_eol),
      .o_pairs     (write_pairs),
      .o_side      (write_side),
      .o_next_side (write_next_side),
      .o_next_group(write_next_group),
      .i_hold      (1'b0)
  );

  // Take in progress, from its start to the last word written
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      writing_r <= 1'b0;
      fill_r    <= 1'b0;
    end else if (fetch_start) begin
      writing_r <= 1'b1;
      fill_r    <= take_head_fill;
    end else if (write_valid && write_eol) begin
      writing_r <= 1'b0;
    end
  end

  // While the last take of a row is writing, the row may start; its slots are those
  // the take will leave, and its groups wait for the words they read.
  assign o_busy        = take_head_valid || writing_r;
  assign o_early       = writing_r && !take_head_valid;
  assign o_writing     = writing_r;
  assign o_write_slot  = target_r;
  assign o_write_words = ROWPX_W'({write_addr_r, 1'b0});
  assign o_newer       = (writing_r && !fill_r) ? target_r : newer_r;
  assign o_older       = (writing_r && !fill_r) ? newer_r : older_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      newer_r      <= 2'd0;
      older_r      <= 2'd1;
      target_r     <= 2'd2;
      write_addr_r <= '0;
    end else begin
      if (fetch_start) begin
        target_r     <= !take_head_fill ? free_slot : take_head_older ? older_r : newer_r;
        write_addr_r <= take_head_addr;
      end
      if (write_valid) begin
        write_addr_r <= write_addr_r + 1'b1;
        if (write_eol && !fill_r) begin
          older_r <= newer_r;
          newer_r <= target_r;
        end
      end
    end
  end

  // Luma rows per slot between intake and their reads
  logic read_done;

  assign read_done = i_en && i_valid && i_eol;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      users_r <= '0;
    end else begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        users_r[slot] <= users_r[slot] +
            ROWS_W'(i_row_take && (i_row_near == 2'(slot) || i_row_far == 2'(slot))) -
            ROWS_W'(read_done && (i_near == 2'(slot) || i_far == 2'(slot)));
      end
    end
  end

  // Slots, each row in an even and an odd bank. A row whose first pair lies
  // i_skip pairs into the held rows reads from word i_skip / 4 on and shifts
  // the pairs by the rest.
  logic [      SLOTS-1:0][            1:0][WORD_W-1:0] bank_rdata;
  logic [BANK_ADDR_W-1:0]                              group_r;
  logic [  BANK_ADDR_W:0]                              word;
  logic [            1:0][BANK_ADDR_W-1:0]             read_addr;
  logic                                                read_en;

  assign read_en      = i_en && i_valid;
  assign word         = (BANK_ADDR_W + 1)'(group_r) + (BANK_ADDR_W + 1)'(i_skip >> 2);
  assign read_addr[0] = BANK_ADDR_W'((word + 1'b1) >> 1);
  assign read_addr[1] = BANK_ADDR_W'(word >> 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_r <= '0;
    end else if (read_en) begin
      group_r <= i_eol ? '0 : group_r + 1'b1;
    end
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      itb_ram_1r1w #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(WORD_W)
      ) u_row (
          .i_clk  (i_clk),
          .i_wen  (i_rst_n && write_valid && target_r == 2'(slot)),
          .i_waddr(write_addr_r),
          .i_wdata(write_bytes[WORD_W/CHAN_W*bank+:WORD_W/CHAN_W]),
          .i_ren  (i_rst_n && read_en),
          .i_raddr(read_addr[bank]),
          .o_rdata(bank_rdata[slot][bank])
      );
    end
  end

  // Stage 1: pick the five pairs of each row, vertical step
  logic       s1_first_odd_r;
  logic [1:0] s1_shift_r;
  logic [1:0] s1_near_r;
  logic [1:0] s1_far_r;
  logic       s1_odd_r;
  logic       s1_swap_r;
  logic [2:0] s1_limit_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      s1_first_odd_r <= word[0];
      s1_shift_r     <= i_skip[1:0];
      s1_near_r      <= i_near;
      s1_far_r       <= i_far;
      s1_odd_r       <= i_odd;
      s1_swap_r      <= i_swap;
      s1_limit_r     <= i_limit;
    end
  end

  function automatic logic [TAP_PAIRS-1:0][PAIR_W-1:0] row_pairs(
      logic [1:0][WORD_W-1:0] banks, logic first_odd, logic [1:0] shift);
    logic [2*WORD_PAIRS-1:0][PAIR_W-1:0] both;
    logic [TAP_PAIRS-1:0][PAIR_W-1:0] pairs;
    both = first_odd ? {banks[0], banks[1]} : {banks[1], banks[0]};
    for (int unsigned pair = 0; pair < TAP_PAIRS; pair++) begin
      pairs[pair] = both[3'(pair)+3'(shift)];
    end
    return pairs;
  endfunction

  // Upsampled chroma stays exact, 4 * c after the vertical step and 8 * c after the
  // horizontal one, so the CSC rounds it only once.
  function automatic logic [QUAD_W-1:0] vertical(logic [CHAN_W-1:0] near, logic [CHAN_W-1:0] far);
    return ({2'b00, near} << 1) + {2'b00, near} + {2'b00, far};
  endfunction

  logic [TAP_PAIRS-1:0][PAIR_W-1:0] near_pairs;
  logic [TAP_PAIRS-1:0][PAIR_W-1:0] far_pairs;
  quads_t [TAP_PAIRS-1:0] taps;

  always_comb begin
    near_pairs = row_pairs(bank_rdata[s1_near_r], s1_first_odd_r, s1_shift_r);
    far_pairs  = row_pairs(bank_rdata[s1_far_r], s1_first_odd_r, s1_shift_r);
    for (int unsigned pair = 0; pair < TAP_PAIRS; pair++) begin
      taps[pair] = {
        vertical(near_pairs[pair][PAIR_W-1-:CHAN_W], far_pairs[pair][PAIR_W-1-:CHAN_W]),
        vertical(near_pairs[pair][CHAN_W-1:0], far_pairs[pair][CHAN_W-1:0])
      };
    end
  end

  // Stage 2: edge replication of pairs past the segment, horizontal step
  quads_t [TAP_PAIRS-1:0] s2_taps_r;
  logic                   s2_odd_r;
  logic                   s2_swap_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int unsigned pair = 0; pair < TAP_PAIRS; pair++) begin
        s2_taps_r[pair] <= (pair < s1_limit_r) ? taps[pair] : taps[3'(s1_limit_r-1'b1)];
      end
      s2_odd_r  <= s1_odd_r;
      s2_swap_r <= s1_swap_r;
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic [3:0] position;
      quads_t here;
      quads_t right;
      eighths_t pair;
      position = 4'(lane) + 4'(s2_odd_r);
      here = s2_taps_r[position[3:1]];
      right = s2_taps_r[3'(position[3:1]+1'b1)];
      for (int unsigned comp = 0; comp < 2; comp++) begin
        pair[comp] = {here[comp], 1'b0};
        if (position[0]) pair[comp] = EIGHTH_W'(here[comp]) + EIGHTH_W'(right[comp]);
      end

      // Byte 0 of a pair is U for NV12 and V for NV21
      if (!s2_swap_r) pair = {pair[0], pair[1]};
      o_uv[lane] = {pair[1][EIGHTH_W-1-:CHAN_W], pair[0][EIGHTH_W-1-:CHAN_W]};
      o_uv_frac[lane] = {pair[1][UV_FRAC_W-1:0], pair[0][UV_FRAC_W-1:0]};
    end
  end

`ifndef SYNTHESIS
  a_take_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_take_valid |-> i_take_pairs != '0 && i_take_pairs <= ROWPX_W'(2 * WORD_PAIRS * BANK_DEPTH));
  a_limit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> i_limit != '0 && i_limit <= 3'(TAP_PAIRS));
  a_users_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_done |-> users_r[i_near] != '0 && users_r[i_far] != '0);
  a_slots_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      newer_r != older_r && newer_r < 2'(SLOTS) && older_r < 2'(SLOTS));
  a_write_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_valid && !fill_r |-> target_r != newer_r && target_r != older_r);
  a_write_held_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_valid && fill_r |-> target_r == newer_r || target_r == older_r);
  a_fill_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_take_valid && i_take_fill |->
      32'(i_take_from) % 8 == 0 && 32'(i_take_from) + 32'(i_take_pairs) <=
      32'(2 * WORD_PAIRS * BANK_DEPTH));
  a_rows_read_held_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_row_take |-> i_row_near < 2'(SLOTS) && i_row_far < 2'(SLOTS));
  a_read_written_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_en && writing_r && (i_near == target_r || i_far == target_r) |->
      32'(word) + 1 < 32'(o_write_words));
  a_read_inside_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_en |-> 32'(word) + 1 < 32'(2 * BANK_DEPTH));
`endif

endmodule
