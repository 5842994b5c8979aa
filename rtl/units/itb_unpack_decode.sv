// Format decode of eight source pixels per clock (four for CLUT8) in four stages. The
// first stage pulls each lane out of the group's bytes and widens it, the second reads
// CLUT entries and multiplies the mono weight, and the last two finish the mono mix with
// div255. YUV pixels leave as AYUV (Y in the red byte, U in green, V in blue) for the CSC,
// with the fraction bits of upsampled U and V beside them.
module itb_unpack_decode
  import itb_pkg::*;
#(
    parameter int unsigned IN_BYTES = 32,
    localparam int unsigned LANES = 8,
    localparam int unsigned CLUT_LANES = 4,
    localparam int unsigned CLUT_ADDR_W = 6
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic                                          i_en,
    // Byte groups
    input  logic                                          i_valid,
    input  logic        [  IN_BYTES-1:0][     CHAN_W-1:0] i_bytes,
    input  logic        [           3:0]                  i_n,
    input  logic                                          i_eol,
    input  logic        [           2:0]                  i_pairs,
    // The chroma slots of the attributes belong to the chroma rows.
    // verilator lint_off UNUSEDSIGNAL
    input  itb_upattr_t                                   i_attr,
    // verilator lint_on UNUSEDSIGNAL
    // Chroma of YUV420_2P lanes, two stages on
    input  logic        [     LANES-1:0][   2*CHAN_W-1:0] i_uv,
    input  itb_uvfrac_t [     LANES-1:0]                  i_uv_frac,
    // CLUT copies
    output logic                                          o_clut_ren,
    output logic        [CLUT_LANES-1:0][CLUT_ADDR_W-1:0] o_clut_raddr,
    input  logic        [CLUT_LANES-1:0][     BEAT_W-1:0] i_clut_rdata,
    // Decoded pixels
    output logic                                          o_valid,
    output itb_argb_t   [     LANES-1:0]                  o_px,
    output itb_uvfrac_t [     LANES-1:0]                  o_uv_frac,
    output logic        [           3:0]                  o_n,
    output logic                                          o_eol,
    output logic                                          o_yuv,
    output itb_fmt_e                                      o_fmt,
    output itb_csc_e                                      o_csc,
    output logic                                          o_bank
);

  localparam int unsigned CHANS = 4;
  localparam int unsigned DIFF_W = CHAN_W + 1;
  localparam int unsigned PROD_W = 2 * CHAN_W + 1;
  localparam int unsigned MIX_W = 2 * CHAN_W;

  typedef logic [CHANS-1:0][CHAN_W-1:0] chans_t;

  // Narrow component widening
  function automatic logic [CHAN_W-1:0] widen5(logic [4:0] value);
    return {value, value[4:2]};
  endfunction

  function automatic logic [CHAN_W-1:0] widen6(logic [5:0] value);
    return {value, value[5:4]};
  endfunction

  function automatic logic [CHAN_W-1:0] widen4(logic [3:0] value);
    return {value, value};
  endfunction

  function automatic itb_argb_t swizzle_word(logic [PX_W-1:0] word, logic [7:0] swizzle);
    logic [3:0][CHAN_W-1:0] bytes;
    bytes = word;
    return {bytes[swizzle[7:6]], bytes[swizzle[5:4]], bytes[swizzle[3:2]], bytes[swizzle[1:0]]};
  endfunction

  function automatic logic [CHAN_W-1:0] div255(logic [MIX_W-1:0] value);
    logic [MIX_W+7:0] sum;
    sum = ((MIX_W + 8)'(value) << 8) + (MIX_W + 8)'(value) + (MIX_W + 8)'(256);
    return CHAN_W'(sum >> 16);
  endfunction

  // Sum of two chroma samples, the average with one fraction bit
  function automatic logic [CHAN_W:0] pair_sum(logic [CHAN_W-1:0] left, logic [CHAN_W-1:0] right);
    return (CHAN_W + 1)'(left) + (CHAN_W + 1)'(right);
  endfunction

  // Attributes past the mono multiply
  typedef struct packed {
    itb_fmt_e fmt;
    itb_csc_e csc;
    logic     bank;
  } tail_t;

  // Stage 1: lane extraction
  logic                                     s1_valid_r;
  itb_argb_t   [     LANES-1:0]             s1_px_r;
  itb_uvfrac_t [     LANES-1:0]             s1_frac_r;
  logic        [     LANES-1:0][CHAN_W-1:0] s1_weight_r;
  logic        [CLUT_LANES-1:0][       2:0] s1_entry_r;
  logic        [     CHANS-1:0][DIFF_W-1:0] s1_diff_r;
  logic        [           3:0]             s1_n_r;
  logic                                     s1_eol_r;
  logic                                     s1_yuv_r;
  tail_t                                    s1_tail_r;
  itb_argb_t                                s1_bg_r;

  itb_argb_t   [     LANES-1:0]             lane_px;
  itb_uvfrac_t [     LANES-1:0]             lane_frac;
  logic        [     LANES-1:0][CHAN_W-1:0] lane_weight;
  logic                                     group_yuv;

  always_comb begin
    group_yuv = (i_attr.fmt == FMT_YUV444) || (i_attr.fmt == FMT_YUV422) ||
        (i_attr.fmt == FMT_YUV420_2P);
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic [PX_W-1:0] word;
      logic [15:0] half;
      logic [3:0] pair_pos;
      logic [2:0] pair;
      logic [2:0] pair_next;
      logic [PX_W-1:0] pair_word;
      logic [PX_W-1:0] next_word;
      chans_t here;
      logic [3:0][CHAN_W-1:0] next_bytes;
      logic [1:0] bits2;
      logic [3:0] bits4;
      logic [CHAN_W:0] u_sum;
      logic [CHAN_W:0] v_sum;

      word = {i_bytes[4*lane+3], i_bytes[4*lane+2], i_bytes[4*lane+1], i_bytes[4*lane]};
      half = {i_bytes[2*lane+1], i_bytes[2*lane]};
      bits2 = i_bytes[lane>>2][7-2*(lane%4)-:2];
      bits4 = i_bytes[lane>>1][7-4*(lane%2)-:4];

      // YUV422 pairs: the odd pixel of a pair averages its chroma with the next pair
      pair_pos = 4'(lane) + 4'(i_attr.odd);
      pair = pair_pos[3:1];
      pair_next = (4'(pair) + 1'b1 >= 4'(i_pairs)) ? pair : pair + 1'b1;
      pair_word = {i_bytes[4*pair+3], i_bytes[4*pair+2], i_bytes[4*pair+1], i_bytes[4*pair]};
      next_word = {
        i_bytes[4*pair_next+3], i_bytes[4*pair_next+2], i_bytes[4*pair_next+1], i_bytes[4*pair_next]
      };
      here = swizzle_word(pair_word, i_attr.swizzle);
      next_bytes = next_word;

      lane_weight[lane] = '0;
      lane_frac[lane] = '0;
      u_sum = pair_sum(here[2], next_bytes[i_attr.swizzle[5:4]]);
      v_sum = pair_sum(here[0], next_bytes[i_attr.swizzle[1:0]]);
      case (i_attr.fmt)
        FMT_ARGB8888, FMT_YUV444: lane_px[lane] = swizzle_word(word, i_attr.swizzle);
        FMT_RGB888: begin
          lane_px[lane] = {8'hFF, i_bytes[3*lane+2], i_bytes[3*lane+1], i_bytes[3*lane]};
        end
        FMT_RGB565:
        lane_px[lane] = {8'hFF, widen5(half[15:11]), widen6(half[10:5]), widen5(half[4:0])};
        FMT_ARGB1555: begin
          lane_px[lane] = {
            {CHAN_W{half[15]}}, widen5(half[14:10]), widen5(half[9:5]), widen5(half[4:0])
          };
        end
        FMT_ARGB4444: begin
          lane_px[lane] = {
            widen4(half[15:12]), widen4(half[11:8]), widen4(half[7:4]), widen4(half[3:0])
          };
        end
        FMT_A8: lane_px[lane] = {i_bytes[lane], 24'h0};
        FMT_A1: lane_px[lane] = {{CHAN_W{i_bytes[0][7-lane]}}, 24'h0};
        FMT_YUV422: begin
          lane_px[lane] = {8'hFF, pair_pos[0] ? here[1] : here[3], here[2], here[0]};
          if (pair_pos[0]) begin
            lane_px[lane][15:8] = u_sum[CHAN_W:1];
            lane_px[lane][7:0]  = v_sum[CHAN_W:1];
            lane_frac[lane]     = {u_sum[0], 2'b00, v_sum[0], 2'b00};
          end
        end
        FMT_YUV420_2P: lane_px[lane] = {8'hFF, i_bytes[lane], 16'h0};
        default: lane_px[lane] = '0;
      endcase

      case (i_attr.fmt)
        FMT_MONO1: lane_weight[lane] = {CHAN_W{i_bytes[0][7-lane]}};
        FMT_MONO2: lane_weight[lane] = {bits2, bits2, bits2, bits2};
        FMT_MONO4: lane_weight[lane] = {bits4, bits4};
        FMT_MONO8: lane_weight[lane] = i_bytes[lane];
        default:   lane_weight[lane] = '0;
      endcase
    end
  end

  // CLUT reads: four lanes, each copy returns the beat holding its entry
  assign o_clut_ren = i_en && i_valid && (i_attr.fmt == FMT_CLUT8);

  always_comb begin
    for (int unsigned lane = 0; lane < CLUT_LANES; lane++) begin
      o_clut_raddr[lane] = {i_attr.bank, i_bytes[lane][7:3]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else if (i_en) begin
      s1_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      s1_px_r     <= lane_px;
      s1_frac_r   <= lane_frac;
      s1_weight_r <= lane_weight;
      for (int unsigned lane = 0; lane < CLUT_LANES; lane++) begin
        s1_entry_r[lane] <= i_bytes[lane][2:0];
      end
      for (int unsigned chan = 0; chan < CHANS; chan++) begin
        s1_diff_r[chan] <= DIFF_W'(i_attr.fg[CHAN_W*chan+:CHAN_W]) -
            DIFF_W'(i_attr.bg[CHAN_W*chan+:CHAN_W]);
      end
      s1_n_r    <= i_n;
      s1_eol_r  <= i_eol;
      s1_yuv_r  <= group_yuv;
      s1_tail_r <= '{fmt: i_attr.fmt, csc: i_attr.csc, bank: i_attr.bank};
      s1_bg_r   <= i_attr.bg;
    end
  end

  // Stage 2: CLUT entry select, mono weight multiply
  logic                                           s2_valid_r;
  itb_argb_t   [LANES-1:0]                        s2_px_r;
  itb_uvfrac_t [LANES-1:0]                        s2_frac_r;
  logic        [LANES-1:0][CHANS-1:0][PROD_W-1:0] s2_prod_r;
  logic        [CHANS-1:0][MIX_W-1:0]             s2_base_r;
  logic                                           s2_mono_r;
  logic        [      3:0]                        s2_n_r;
  logic                                           s2_eol_r;
  logic                                           s2_yuv_r;
  tail_t                                          s2_tail_r;

  logic                                           s1_mono;
  itb_argb_t   [LANES-1:0]                        s2_px;

  assign s1_mono = (s1_tail_r.fmt == FMT_MONO1) || (s1_tail_r.fmt == FMT_MONO2) ||
      (s1_tail_r.fmt == FMT_MONO4) || (s1_tail_r.fmt == FMT_MONO8);

  always_comb begin
    s2_px = s1_px_r;
    if (s1_tail_r.fmt == FMT_CLUT8) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        s2_px[lane] = (lane < CLUT_LANES) ?
            i_clut_rdata[lane%CLUT_LANES][PX_W*s1_entry_r[lane%CLUT_LANES]+:PX_W] : '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else if (i_en) begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      s2_px_r   <= s2_px;
      s2_frac_r <= s1_frac_r;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        for (int unsigned chan = 0; chan < CHANS; chan++) begin
          s2_prod_r[lane][chan] <= $signed(s1_diff_r[chan]) * $signed({1'b0, s1_weight_r[lane]});
        end
      end
      for (int unsigned chan = 0; chan < CHANS; chan++) begin
        s2_base_r[chan] <= (MIX_W'(s1_bg_r[CHAN_W*chan+:CHAN_W]) << CHAN_W) -
            MIX_W'(s1_bg_r[CHAN_W*chan+:CHAN_W]);
      end
      s2_mono_r <= s1_mono;
      s2_n_r    <= s1_n_r;
      s2_eol_r  <= s1_eol_r;
      s2_yuv_r  <= s1_yuv_r;
      s2_tail_r <= s1_tail_r;
    end
  end

  // Stage 3: mono sum, bg * 255 + (fg - bg) * w
  logic                                          s3_valid_r;
  itb_argb_t   [LANES-1:0]                       s3_px_r;
  itb_uvfrac_t [LANES-1:0]                       s3_frac_r;
  logic        [LANES-1:0][CHANS-1:0][MIX_W-1:0] s3_mix_r;
  logic                                          s3_mono_r;
  logic        [      3:0]                       s3_n_r;
  logic                                          s3_eol_r;
  logic                                          s3_yuv_r;
  tail_t                                         s3_tail_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else if (i_en) begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        s3_px_r[lane]   <= s2_px_r[lane];
        s3_frac_r[lane] <= s2_frac_r[lane];
        if (s2_tail_r.fmt == FMT_YUV420_2P) begin
          s3_px_r[lane][2*CHAN_W-1:0] <= i_uv[lane];
          s3_frac_r[lane] <= i_uv_frac[lane];
        end
      end
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        for (int unsigned chan = 0; chan < CHANS; chan++) begin
          s3_mix_r[lane][chan] <=
              MIX_W'($signed({1'b0, s2_base_r[chan]}) + $signed(s2_prod_r[lane][chan]));
        end
      end
      s3_mono_r <= s2_mono_r;
      s3_n_r    <= s2_n_r;
      s3_eol_r  <= s2_eol_r;
      s3_yuv_r  <= s2_yuv_r;
      s3_tail_r <= s2_tail_r;
    end
  end

  // Stage 4: div255 of the mono mix
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else if (i_en) begin
      o_valid <= s3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (s3_mono_r) begin
          for (int unsigned chan = 0; chan < CHANS; chan++) begin
            o_px[lane][CHAN_W*chan+:CHAN_W] <= div255(s3_mix_r[lane][chan]);
          end
        end else begin
          o_px[lane] <= s3_px_r[lane];
        end
      end
      o_uv_frac <= s3_frac_r;
      o_n    <= s3_n_r;
      o_eol  <= s3_eol_r;
      o_yuv  <= s3_yuv_r;
      o_fmt  <= s3_tail_r.fmt;
      o_csc  <= s3_tail_r.csc;
      o_bank <= s3_tail_r.bank;
    end
  end

`ifndef SYNTHESIS
  a_clut_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_attr.fmt == FMT_CLUT8 |-> i_n <= 4'(CLUT_LANES));
  a_group_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> i_n != '0 && i_n <= 4'(LANES));
`endif

endmodule
