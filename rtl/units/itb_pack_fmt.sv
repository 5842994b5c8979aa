// Destination format stage of the packer: chroma downsampling, color reduction with the
// ordered dither, and byte packing of one beat for plane 0 and, on the second row of a 4:2:0
// chroma pair, for plane 1. The first row of a pair leaves its filtered chroma in the chroma
// row RAM and the second row averages with it, so nothing is kept past the end of a tile.
module itb_pack_fmt
  import itb_pkg::*;
(
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_valid,
    input  itb_pack_ctl_t                             i_ctl,
    input  logic           [PACK_LANES-1:0][PX_W-1:0] i_px,
    output logic                                      o_valid,
    output logic                                      o_lead,
    output itb_pack_conv_t                            o_entry
);

  localparam int unsigned LANES = PACK_LANES;
  localparam int unsigned PAIRS = LANES / 2;
  localparam int unsigned CHROMA_W = PAIRS * 2 * CHAN_W;
  localparam int unsigned ROW_WORDS = 64;
  localparam int unsigned ROW_WORD_W = 2 * CHROMA_W;
  localparam int unsigned WORD_ADDR_W = $clog2(ROW_WORDS);
  localparam int unsigned FILTER_W = CHAN_W + 2;
  localparam int unsigned A = 3;
  localparam int unsigned C0 = 2;
  localparam int unsigned C1 = 1;
  localparam int unsigned C2 = 0;

  typedef logic [CHAN_W-1:0] chan_t;
  typedef chan_t [3:0] comps_t;
  typedef chan_t [PAIRS-1:0][1:0] chroma_t;

  // 4x4 ordered dither thresholds, row-major
  localparam logic [15:0][3:0] DITHER = {
    4'd5,
    4'd13,
    4'd7,
    4'd15,
    4'd9,
    4'd1,
    4'd11,
    4'd3,
    4'd6,
    4'd14,
    4'd4,
    4'd12,
    4'd10,
    4'd2,
    4'd8,
    4'd0
  };

  function automatic logic subsampled(itb_fmt_e fmt);
    return fmt == FMT_YUV422 || fmt == FMT_YUV420_2P;
  endfunction

  // Low bits each of R, G and B loses
  function automatic logic [2:0][2:0] lost_bits(itb_fmt_e fmt);
    case (fmt)
      FMT_RGB565: return {3'd3, 3'd2, 3'd3};
      FMT_ARGB1555: return {3'd3, 3'd3, 3'd3};
      FMT_ARGB4444: return {3'd4, 3'd4, 3'd4};
      default: return '0;
    endcase
  endfunction

  function automatic chan_t reduce(chan_t value, logic [2:0] bits, logic [3:0] threshold,
                                   logic dither);
    logic [CHAN_W:0] raised;
    raised = {1'b0, value};
    if (dither && bits != '0) raised = raised + (CHAN_W + 1)'(threshold >> (3'd4 - bits));
    if (raised[CHAN_W]) raised = (CHAN_W + 1)'(8'hFF);
    return chan_t'(raised[CHAN_W-1:0] >> bits);
  endfunction

  function automatic chan_t filter3(chan_t left, chan_t centre, chan_t right);
    logic [FILTER_W-1:0] sum;
    sum = FILTER_W'(left) + {1'b0, centre, 1'b0} + FILTER_W'(right) + FILTER_W'(2);
    return chan_t'(sum >> 2);
  endfunction

  function automatic chan_t average(chan_t top, chan_t bottom);
    logic [CHAN_W:0] sum;
    sum = {1'b0, top} + {1'b0, bottom} + 1'b1;
    return chan_t'(sum >> 1);
  endfunction

  // Four component bytes placed by the swizzle
  function automatic logic [3:0][7:0] swizzle_word(comps_t value, logic [7:0] swizzle);
    logic [3:0][7:0] word;
    word = '0;
    for (int unsigned comp = 0; comp < 4; comp++) begin
      word[swizzle[2*comp+:2]] = value[comp];
    end
    return word;
  endfunction

  // Stage 1: color reduction and horizontal chroma
  logic                      valid1_r;
  itb_pack_ctl_t             ctl1_r;
  comps_t        [LANES-1:0] comps1_r;
  chroma_t                   chroma1_r;
  comps_t                    prev_r;
  logic                      have_left_r;
  comps_t        [LANES-1:0] in_comps;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) in_comps[lane] = comps_t'(i_px[lane]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid1_r    <= 1'b0;
      have_left_r <= 1'b0;
    end else begin
      valid1_r <= i_valid;
      if (i_valid) have_left_r <= i_ctl.lead;
    end
  end

  always_ff @(posedge i_clk) begin
    logic [2:0][2:0] bits;
    bits = lost_bits(i_ctl.fmt);
    ctl1_r <= i_ctl;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic [3:0] threshold;
      threshold = DITHER[{i_ctl.y_lo, 2'(i_ctl.x_lo+2'(lane))}];
      comps1_r[lane][A]  <= in_comps[lane][A];
      comps1_r[lane][C0] <= reduce(in_comps[lane][C0], bits[2], threshold, i_ctl.dither);
      comps1_r[lane][C1] <= reduce(in_comps[lane][C1], bits[1], threshold, i_ctl.dither);
      comps1_r[lane][C2] <= reduce(in_comps[lane][C2], bits[0], threshold, i_ctl.dither);
    end

    for (int unsigned pair = 0; pair < PAIRS; pair++) begin
      comps_t left;
      if (pair != 0) left = in_comps[2*pair-1];
      else if (i_ctl.row_start && !have_left_r) left = in_comps[0];
      else left = prev_r;
      for (int unsigned comp = 0; comp < 2; comp++) begin
        chroma1_r[pair][comp] <=
            filter3(left[C1-comp], in_comps[2*pair][C1-comp], in_comps[2*pair+1][C1-comp]);
      end
    end

    if (i_valid) prev_r <= i_ctl.lead ? in_comps[0] : in_comps[LANES-1];
  end

  // Stage 2: 4:2:0 rows, the first of a pair stores its chroma and the second averages
  logic                            valid2_r;
  // Stage 3 reads only the fields that shape the bytes
  // verilator lint_off UNUSEDSIGNAL
  itb_pack_ctl_t                   ctl2_r;
  // verilator lint_on UNUSEDSIGNAL
  comps_t        [      LANES-1:0] comps2_r;
  chroma_t                         chroma2_r;
  logic                            row_wen;
  logic          [WORD_ADDR_W-1:0] row_waddr;
  logic          [ ROW_WORD_W-1:0] row_wdata;
  logic                            row_ren;
  logic          [WORD_ADDR_W-1:0] row_raddr;
  logic          [ ROW_WORD_W-1:0] row_rdata;
  logic          [   CHROMA_W-1:0] half_r;
  logic                            bypass_r;
  logic          [ ROW_WORD_W-1:0] bypass_data_r;
  logic          [ ROW_WORD_W-1:0] top_word;
  chroma_t                         top;

  assign row_ren = i_valid && i_ctl.pair_second && !i_ctl.lead;
  assign row_raddr = WORD_ADDR_W'(i_ctl.beat >> 1);
  assign row_wen = valid1_r && ctl1_r.pair_first && !ctl1_r.lead && (ctl1_r.beat[0] || ctl1_r.eol);
  assign row_waddr = WORD_ADDR_W'(ctl1_r.beat >> 1);
  assign row_wdata = ctl1_r.beat[0] ? {chroma1_r, half_r} : {CHROMA_W'(0), chroma1_r};

  itb_ram_1r1w #(
      .DEPTH(ROW_WORDS),
      .WIDTH(ROW_WORD_W)
  ) u_chroma_row (
      .i_clk  (i_clk),
      .i_wen  (row_wen),
      .i_waddr(row_waddr),
      .i_wdata(row_wdata),
      .i_ren  (row_ren),
      .i_raddr(row_raddr),
      .o_rdata(row_rdata)
  );

  // A read of the word written in the same cycle takes the new data from here
  always_ff @(posedge i_clk) begin
    if (valid1_r && ctl1_r.pair_first && !ctl1_r.lead && !ctl1_r.beat[0]) half_r <= chroma1_r;
    bypass_r      <= row_wen && row_ren && row_waddr == row_raddr;
    bypass_data_r <= row_wdata;
  end

  assign top_word = bypass_r ? bypass_data_r : row_rdata;
  assign top = chroma_t'(ctl1_r.beat[0] ? top_word[ROW_WORD_W-1:CHROMA_W] : top_word[CHROMA_W-1:0]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid2_r <= 1'b0;
    else valid2_r <= valid1_r;
  end

  always_ff @(posedge i_clk) begin
    ctl2_r   <= ctl1_r;
    comps2_r <= comps1_r;
    for (int unsigned pair = 0; pair < PAIRS; pair++) begin
      for (int unsigned comp = 0; comp < 2; comp++) begin
        chroma2_r[pair][comp] <= ctl1_r.pair_second ?
            average(top[pair][comp], chroma1_r[pair][comp]) : chroma1_r[pair][comp];
      end
    end
  end

  // Stage 3: bytes and strobes of both planes
  logic           valid3_r;
  logic           lead3_r;
  itb_pack_conv_t entry3_r;
  itb_pack_conv_t entry;

  always_comb begin
    entry = '0;
    entry.eoj = ctl2_r.eoj;
    entry.fence = ctl2_r.fence;
    entry.meta = ctl2_r.meta;
    entry.addr = ctl2_r.addr;
    entry.addr1 = ctl2_r.addr1;
    entry.row_start = ctl2_r.row_start;
    entry.tile_start = ctl2_r.tile_start;
    entry.eol = ctl2_r.eol;

    for (int unsigned lane = 0; lane < LANES; lane++) begin
      comps_t value;
      logic [15:0] half_word;
      value = comps2_r[lane];
      half_word = '0;
      case (ctl2_r.fmt)
        FMT_RGB888: begin
          entry.data[3*lane+:3] = {value[C0], value[C1], value[C2]};
          entry.strb[3*lane+:3] = {3{ctl2_r.keep[lane]}};
        end
        FMT_RGB565, FMT_ARGB1555, FMT_ARGB4444: begin
          if (ctl2_r.fmt == FMT_RGB565) begin
            half_word = {value[C0][4:0], value[C1][5:0], value[C2][4:0]};
          end else if (ctl2_r.fmt == FMT_ARGB1555) begin
            half_word = {value[A][7], value[C0][4:0], value[C1][4:0], value[C2][4:0]};
          end else begin
            half_word = {value[A][7:4], value[C0][3:0], value[C1][3:0], value[C2][3:0]};
          end
          entry.data[2*lane+:2] = half_word;
          entry.strb[2*lane+:2] = {2{ctl2_r.keep[lane]}};
        end
        FMT_A8, FMT_MONO8, FMT_YUV420_2P: begin
          entry.data[lane] = (ctl2_r.fmt == FMT_A8) ? value[A] : value[C0];
          entry.strb[lane] = ctl2_r.keep[lane];
        end
        FMT_YUV422: begin
          if (lane % 2 == 0) begin
            entry.data[2*lane+:4] = swizzle_word(
              {
                value[C0], chroma2_r[lane/2][0], comps2_r[lane+1][C0], chroma2_r[lane/2][1]
              },
              ctl2_r.swizzle
            );
            entry.strb[2*lane+:4] = {4{ctl2_r.keep[lane]}};
          end
        end
        default: begin
          entry.data[4*lane+:4] = swizzle_word(value, ctl2_r.swizzle);
          entry.strb[4*lane+:4] = {4{ctl2_r.keep[lane]}};
        end
      endcase
    end

    case (ctl2_r.fmt)
      FMT_ARGB8888, FMT_YUV444: entry.bytes = {ctl2_r.n, 2'b00};
      FMT_RGB888: entry.bytes = ($clog2(PACK_BYTES) + 1)'(ctl2_r.n) * 3;
      FMT_A8, FMT_MONO8, FMT_YUV420_2P: entry.bytes = ($clog2(PACK_BYTES) + 1)'(ctl2_r.n);
      default: entry.bytes = {1'b0, ctl2_r.n, 1'b0};
    endcase

    for (int unsigned pair = 0; pair < PAIRS; pair++) begin
      entry.chroma[2*pair] = ctl2_r.swizzle[0] ? chroma2_r[pair][1] : chroma2_r[pair][0];
      entry.chroma[2*pair+1] = ctl2_r.swizzle[0] ? chroma2_r[pair][0] : chroma2_r[pair][1];
      entry.chroma_strb[2*pair+:2] = {2{ctl2_r.keep[2*pair]}};
    end
    entry.chroma_valid = ctl2_r.pair_second && !ctl2_r.lead && !ctl2_r.eoj && !ctl2_r.fence;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid3_r <= 1'b0;
    else valid3_r <= valid2_r;
  end

  always_ff @(posedge i_clk) begin
    lead3_r  <= ctl2_r.lead;
    entry3_r <= entry;
  end

  assign o_valid = valid3_r;
  assign o_lead  = lead3_r;
  assign o_entry = entry3_r;

`ifndef SYNTHESIS
  // A pair-second row reads only words its first row wrote in the same tile
  logic [ROW_WORDS-1:0] written_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
    end else begin
      if (valid1_r && ctl1_r.tile_start) written_r <= '0;
      if (row_wen) written_r[row_waddr] <= 1'b1;
    end
  end

  a_top_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      row_ren |-> written_r[row_raddr] || (row_wen && row_waddr == row_raddr));
  a_pair_even :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && subsampled(
      i_ctl.fmt
  ) && !i_ctl.lead && !i_ctl.eoj && !i_ctl.fence |-> i_ctl.n[0] == 1'b0 && i_ctl.x_lo[0] == 1'b0);
  a_pair_keep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && subsampled(
      i_ctl.fmt
  ) |-> i_ctl.keep[0] == i_ctl.keep[1] && i_ctl.keep[2] == i_ctl.keep[3]);
  a_lead_then_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_ctl.lead |-> !i_ctl.row_start && i_ctl.keep == '0);
`endif

endmodule
