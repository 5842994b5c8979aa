// Reference model of one job, bit-exact to the interface specification
`timescale 1ns / 1ps

package tb_itb_ref_pkg;
  import tb_itb_pkg::*;

  typedef bit [31:0] tb_pixels_t[];

  class tb_ref;
    // Set when a job uses a feature the model does not cover
    static string not_modelled;

    static function int unsigned div255(int unsigned x);
      return ((x << 8) + x + 256) >> 16;
    endfunction

    static function int unsigned sat255(int unsigned x);
      return (x > 255) ? 255 : x;
    endfunction

    static function int unsigned recip(int unsigned a);
      return (255 * 65536 + a / 2) / a;
    endfunction

    // Pixel word through the swizzle, both directions
    static function bit [31:0] decode(bit [7:0] swz, bit [31:0] word);
      return {word[swz[7:6]*8+:8], word[swz[5:4]*8+:8], word[swz[3:2]*8+:8], word[swz[1:0]*8+:8]};
    endfunction

    static function bit [31:0] encode(bit [7:0] swz, bit [31:0] argb);
      bit [31:0] word;
      word = '0;
      word[swz[7:6]*8+:8] = argb[31:24];
      word[swz[5:4]*8+:8] = argb[23:16];
      word[swz[3:2]*8+:8] = argb[15:8];
      word[swz[1:0]*8+:8] = argb[7:0];
      return word;
    endfunction

    static function bit swizzle_ok(bit [7:0] swz);
      bit [3:0] seen;
      seen = '0;
      for (int i = 0; i < 4; i++) seen[swz[i*2+:2]] = 1'b1;
      return seen == 4'hF;
    endfunction

    // Bytes written by earlier tiles of a serialized job, read before memory
    static bit [7:0] overlay[longint unsigned];

    static function bit [7:0] mem8(longint unsigned addr);
      if (overlay.exists(addr)) return overlay[addr];
      return tb_memory::rd8(addr);
    endfunction

    static function bit [31:0] mem32(longint unsigned addr);
      if (overlay.size() == 0) return tb_memory::rd32(addr);
      return {mem8(addr + 3), mem8(addr + 2), mem8(addr + 1), mem8(addr)};
    endfunction

    static function void unsupported(string what);
      if (not_modelled == "") not_modelled = what;
    endfunction

    // Bit replication of an n-bit value to 8 bits
    static function bit [7:0] widen(int unsigned v, int n);
      case (n)
        1: return (v != 0) ? 8'hFF : 8'h00;
        2: return 8'(v * 85);
        4: return 8'(v * 17);
        5: return 8'((v << 3) | (v >> 2));
        6: return 8'((v << 2) | (v >> 4));
        default: return 8'(v);
      endcase
    endfunction

    // Colour expansion of an 8-bit weight between the brush colours, alpha included
    static function bit [31:0] expand(tb_desc d, int unsigned w);
      bit [31:0] p;
      for (int c = 0; c < 4; c++)
        p[c*8+:8] = 8'(div255(d.brush_fg[c*8+:8] * w + d.brush_bg[c*8+:8] * (255 - w)));
      return p;
    endfunction

    // n-bit pixel x of the row at byte address row, first pixel in the top bits
    static function int unsigned sub_byte(longint unsigned row, int x, int n);
      longint unsigned at;
      bit [7:0] b;
      at = 64'(x) * 64'(n);
      b = mem8(row + at / 8);
      return (int'(b) >> (8 - n - int'(at % 8))) & ((1 << n) - 1);
    endfunction

    static function bit [31:0] clut_entry(tb_desc d, bit [7:0] index);
      if (d == null || d.tables == null || !d.tables.clut_loaded) begin
        unsupported("CLUT used before any load");
        return 0;
      end
      return d.tables.clut[index];
    endfunction

    // Pixel of a surface at surface coordinates, as ARGB. YUV444 comes back as
    // {A, Y, U, V} for the CSC, and the chroma-subsampled formats go through decode_rect.
    static function bit [31:0] fetch(tb_surf_t s, int x, int y, tb_desc d = null);
      longint unsigned row;
      longint unsigned addr;
      bit [15:0] h;
      bit [31:0] p;
      int n;
      if (s.solid) return s.base[31:0];
      row = s.base + 64'(y) * 64'(s.stride);
      addr = row + 64'(x) * 64'(bytes_per_pixel(s.fmt));
      n = sub_byte_bits(s.fmt);
      h = {mem8(addr + 1), mem8(addr)};
      case (s.fmt)
        FMT_ARGB8888, FMT_YUV444: return decode(s.swz, mem32(addr));
        FMT_RGB888: return {8'hFF, mem8(addr + 2), mem8(addr + 1), mem8(addr)};
        FMT_RGB565: return {8'hFF, widen(h[15:11], 5), widen(h[10:5], 6), widen(h[4:0], 5)};
        FMT_ARGB1555: return {widen(h[15], 1), widen(h[14:10], 5), widen(h[9:5], 5), widen(h[4:0], 5)};
        FMT_ARGB4444: return {widen(h[15:12], 4), widen(h[11:8], 4), widen(h[7:4], 4), widen(h[3:0], 4)};
        FMT_A8: return {mem8(addr), 24'h0};
        FMT_A1: return {widen(sub_byte(row, x, 1), 1), 24'h0};
        FMT_MONO1, FMT_MONO2, FMT_MONO4: begin
          if (d == null) unsupported("colour expansion without its job");
          else p = expand(d, widen(sub_byte(row, x, n), n));
          return p;
        end
        FMT_MONO8: begin
          if (d == null) unsupported("colour expansion without its job");
          else p = expand(d, mem8(addr));
          return p;
        end
        FMT_CLUT8: return clut_entry(d, mem8(addr));
        default: begin
          unsupported($sformatf("source format %0d", s.fmt));
          return 0;
        end
      endcase
    endfunction

    // Conversion matrix, input and output offsets of a CSC selection
    static function void csc_params(tb_desc d, int code, bit to_rgb, output int m[9], output int p[3],
                                    output int q[3]);
      int yuv_rgb[6][9];
      int rgb_yuv[6][9];
      bit limited;
      yuv_rgb = '{'{8192, 0, 11485, 8192, -2819, -5850, 8192, 14516, 0},
                  '{9539, 0, 13075, 9539, -3209, -6660, 9539, 16525, 0},
                  '{8192, 0, 12901, 8192, -1535, -3835, 8192, 15201, 0},
                  '{9539, 0, 14686, 9539, -1747, -4366, 9539, 17305, 0},
                  '{8192, 0, 12080, 8192, -1348, -4681, 8192, 15412, 0},
                  '{9539, 0, 13752, 9539, -1535, -5328, 9539, 17545, 0}};
      rgb_yuv = '{'{2449, 4809, 934, -1382, -2714, 4096, 4096, -3430, -666},
                  '{2104, 4130, 802, -1214, -2384, 3598, 3598, -3013, -585},
                  '{1742, 5859, 591, -939, -3157, 4096, 4096, -3720, -376},
                  '{1496, 5032, 508, -824, -2774, 3598, 3598, -3268, -330},
                  '{2152, 5554, 486, -1144, -2952, 4096, 4096, -3767, -329},
                  '{1848, 4770, 417, -1005, -2593, 3598, 3598, -3309, -289}};
      if (code == CSC_CUSTOM) begin
        if (d == null || d.tables == null || !d.tables.coef_loaded) begin
          unsupported("custom CSC used before any load");
          m = '{default: 0};
          p = '{default: 0};
          q = '{default: 0};
          return;
        end
        m = d.tables.csc_m;
        p = d.tables.csc_p;
        q = d.tables.csc_q;
        return;
      end
      if (code < CSC_BT601_FULL || code > CSC_BT2020_LIMIT) begin
        unsupported($sformatf("CSC code %0d", code));
        m = '{default: 0};
        p = '{default: 0};
        q = '{default: 0};
        return;
      end
      limited = (code % 2) == 0;
      m = to_rgb ? yuv_rgb[code-1] : rgb_yuv[code-1];
      if (to_rgb) begin
        p = '{limited ? 16 : 0, 128, 128};
        q = '{0, 0, 0};
      end else begin
        p = '{0, 0, 0};
        q = '{limited ? 16 : 0, 128, 128};
      end
    endfunction

    // Y, U, V of a source pixel {A, Y, U, V} to {A, R, G, B}
    static function bit [31:0] csc_to_rgb(tb_desc d, int code, bit [31:0] ayuv);
      return csc_wide(d, code, ayuv[31:24], ayuv[23:16], 8 * int'(ayuv[15:8]), 8 * int'(ayuv[7:0]));
    endfunction

    // The same with U and V carrying 3 fraction bits (0 to 2040), as upsampled
    static function bit [31:0] csc_wide(tb_desc d, int code, bit [7:0] alpha, bit [7:0] luma, int u8,
                                        int v8);
      bit [39:0] quarter;
      return csc_both(d, code, alpha, luma, u8, v8, quarter);
    endfunction

    // 8-bit result and the quarter values (2 fraction bits, 0 to 1020) of one
    // conversion. NONE is the matrix that maps Y to G, U to B and V to R.
    static function bit [31:0] csc_both(tb_desc d, int code, bit [7:0] alpha, bit [7:0] luma, int u8,
                                        int v8, output bit [39:0] quarter);
      int m[9];
      int p[3];
      int q[3];
      int in_value[3];
      longint acc;
      longint value;
      bit [31:0] o;
      if (code == CSC_NONE) begin
        m = '{0, 0, 8192, 8192, 0, 0, 0, 8192, 0};
        p = '{0, 0, 0};
        q = '{0, 0, 0};
      end else begin
        csc_params(d, code, 1'b1, m, p, q);
      end
      in_value = '{8 * int'(luma), u8, v8};
      o[31:24] = alpha;
      quarter[39:30] = 10'(4 * int'(alpha));
      for (int i = 0; i < 3; i++) begin
        acc = 0;
        for (int k = 0; k < 3; k++) acc += longint'(m[i*3+k]) * longint'(in_value[k] - 8 * p[k]);
        value = ((acc + 32768) >>> 16) + longint'(q[i]);
        o[(2-i)*8+:8] = 8'((value < 0) ? 0 : (value > 255) ? 255 : value);
        value = ((acc + 8192) >>> 14) + 4 * longint'(q[i]);
        quarter[(2-i)*10+:10] = 10'((value < 0) ? 0 : (value > 1020) ? 1020 : value);
      end
      return o;
    endfunction

    // Quarter values of an 8-bit pixel that no CSC produced
    static function bit [39:0] to_quarter(bit [31:0] p);
      bit [39:0] quarter;
      for (int c = 0; c < 4; c++) quarter[c*10+:10] = {p[c*8+:8], 2'b00};
      return quarter;
    endfunction

    // Decoded source rect of w x h pixels, row-major, as ARGB and as quarter values
    static function void decode_rect(tb_desc d, tb_surf_t s, int csc, ref bit [31:0] img[],
                                     ref bit [39:0] quarter[]);
      int kx0;
      int kx1;
      int ky0;
      int ky1;
      int near;
      int far;
      int x;
      int y;
      int k;
      int k2;
      int chroma_u[];
      int chroma_v[];
      bit [31:0] word;
      bit [7:0] luma;
      int u;
      int v;
      longint unsigned row;
      longint unsigned row_near;
      longint unsigned row_far;
      int first;

      img = new[s.w * s.h];
      quarter = new[s.w * s.h];
      if (s.fmt != FMT_YUV422 && s.fmt != FMT_YUV420_2P) begin
        for (int j = 0; j < s.h; j++)
          for (int i = 0; i < s.w; i++) begin
            word = fetch(s, s.x + i, s.y + j, d);
            if (s.fmt == FMT_YUV444) begin
              img[j*s.w+i] = csc_both(d, csc, word[31:24], word[23:16], 8 * int'(word[15:8]),
                                      8 * int'(word[7:0]), quarter[j*s.w+i]);
            end else begin
              img[j*s.w+i] = word;
              quarter[j*s.w+i] = to_quarter(word);
            end
          end
        return;
      end

      // Chroma samples serving the rect, upsampled with edge replication. Chroma is
      // held as 4 * c after the vertical step and 8 * c after the horizontal one.
      kx0 = s.x >> 1;
      kx1 = (s.x + s.w - 1) >> 1;
      ky0 = s.y >> 1;
      ky1 = (s.y + s.h - 1) >> 1;
      chroma_u = new[kx1 - kx0 + 1];
      chroma_v = new[kx1 - kx0 + 1];
      first = s.swz[0] ? 1 : 0;
      for (int j = 0; j < s.h; j++) begin
        y = s.y + j;
        row = s.base + 64'(y) * 64'(s.stride);
        if (s.fmt == FMT_YUV422) begin
          for (k = kx0; k <= kx1; k++) begin
            word = decode(s.swz, mem32(row + 64'(4 * k)));
            chroma_u[k-kx0] = 4 * int'(word[23:16]);
            chroma_v[k-kx0] = 4 * int'(word[7:0]);
          end
        end else begin
          near = y >> 1;
          far = y[0] ? near + 1 : near - 1;
          if (far < ky0) far = ky0;
          if (far > ky1) far = ky1;
          row_near = s.base1 + 64'(near) * 64'(s.stride1);
          row_far = s.base1 + 64'(far) * 64'(s.stride1);
          for (k = kx0; k <= kx1; k++) begin
            chroma_u[k-kx0] = 3 * int'(mem8(row_near + 64'(2 * k + first))) +
                int'(mem8(row_far + 64'(2 * k + first)));
            chroma_v[k-kx0] = 3 * int'(mem8(row_near + 64'(2 * k + 1 - first))) +
                int'(mem8(row_far + 64'(2 * k + 1 - first)));
          end
        end
        for (int i = 0; i < s.w; i++) begin
          x = s.x + i;
          k = x >> 1;
          if (s.fmt == FMT_YUV422) begin
            word = decode(s.swz, mem32(row + 64'(4 * k)));
            luma = x[0] ? word[15:8] : word[31:24];
          end else begin
            luma = mem8(row + 64'(x));
          end
          if (!x[0]) begin
            u = 2 * chroma_u[k-kx0];
            v = 2 * chroma_v[k-kx0];
          end else begin
            k2 = (k + 1 > kx1) ? kx1 : k + 1;
            u = chroma_u[k-kx0] + chroma_u[k2-kx0];
            v = chroma_v[k-kx0] + chroma_v[k2-kx0];
          end
          img[j*s.w+i] = csc_both(d, csc, 8'hFF, luma, u, v, quarter[j*s.w+i]);
        end
      end
    endfunction

    // Index into a rect of n samples, clamped or wrapped with REPEAT
    static function int rect_index(int k, int n, bit wrap);
      if (wrap) return ((k % n) + n) % n;
      if (k < 0) return 0;
      return (k > n - 1) ? n - 1 : k;
    endfunction

    // Rect sample, clamped to the rect or wrapped with REPEAT
    static function bit [31:0] rect_sample(tb_surf_t s, int i, int j, bit wrap = 0);
      return fetch(s, s.x + rect_index(i, s.w, wrap), s.y + rect_index(j, s.h, wrap));
    endfunction

    // Surfaces present and read. FILL reads nothing, and BLEND and ROP read every
    // enabled surface that is not solid, whether the rule needs it or not.
    static function bit reads_src1(tb_desc d);
      return d.op != OP_FILL && d.src1_en && !d.src1.solid;
    endfunction

    static function bit reads_src2(tb_desc d);
      return d.op != OP_FILL && d.src2_en && !d.src2_is_dst && !d.src2.solid;
    endfunction

    static function bit reads_back(tb_desc d);
      return d.op != OP_FILL && d.src2_en && d.src2_is_dst;
    endfunction

    static function bit reads_mask(tb_desc d);
      return d.op != OP_FILL && d.mask_en && !d.mask.solid;
    endfunction

    // The destination as a source for the read back, where SOLID has no meaning
    static function tb_surf_t dst_plane(tb_desc d);
      tb_surf_t s;
      s = d.dst;
      s.solid = 0;
      return s;
    endfunction

    // Exponent of a step, 2**e <= step / 2**24 < 2**(e + 1)
    static function int step_exponent(bit [31:0] step);
      for (int b = 31; b >= 0; b--) if (step[b]) return b - 24;
      return -24;
    endfunction

    // Products acc * n of an area pass over a line of n inputs to n_out outputs, four
    // per output in component order, with weights and the normalization on the
    // step-dependent scale
    static function void area_products(const ref bit [31:0] line_in[], input int n,
                                       input bit [31:0] step, input bit [31:0] inv, input int n_out,
                                       input bit wrap, ref longint unsigned product[]);
      longint unsigned first;
      longint unsigned last;
      longint unsigned lo;
      longint unsigned hi;
      longint unsigned frag;
      longint unsigned weight;
      longint unsigned norm;
      longint unsigned acc[4];
      bit [31:0] p;
      longint unsigned k;
      longint unsigned count;
      int index;
      int e;
      int down;
      int gain;

      e = step_exponent(step);
      down = (e > 0) ? e : 0;
      gain = (-e - 1 > 0) ? -e - 1 : 0;
      norm = ((64'(inv) << down) + (64'h1 << (13 + gain))) >> (14 + gain);
      if (norm > 4095) norm = 4095;
      count = 64'(n);
      product = new[4 * n_out];
      for (int u = 0; u < n_out; u++) begin
        first = 64'(u) * 64'(step);
        last = first + 64'(step);
        acc = '{default: 0};
        for (k = first >> 24; (k << 24) < last; k++) begin
          lo = (first > (k << 24)) ? first : (k << 24);
          hi = (last < ((k + 1) << 24)) ? last : ((k + 1) << 24);
          frag = hi - lo;
          weight = ((frag << gain) + 64'h2000) >> 14;
          if (wrap) index = int'(k % count);
          else index = (k >= count) ? n - 1 : int'(k);
          p = line_in[index];
          for (int c = 0; c < 4; c++) acc[c] += (64'(p[c*8+:8]) * weight) >> (3 + down);
        end
        for (int c = 0; c < 4; c++) begin
          if (acc[c] > 64'hFFFF) unsupported("area accumulator above 16 bits");
          product[4*u+c] = acc[c] * norm;
        end
      end
    endfunction

    // One area pass, rounded to frac_bits fraction bits and held to 255 in whole units
    static function void area_pass(const ref bit [31:0] line_in[], input int n, input bit [31:0] step,
                                   input bit [31:0] inv, input int n_out, input bit wrap,
                                   input int frac_bits, ref bit [39:0] line_out[]);
      longint unsigned product[];
      longint unsigned value;
      longint unsigned top;
      int shift;
      area_products(line_in, n, step, inv, n_out, wrap, product);
      shift = 17 - frac_bits;
      top = 64'd255 << frac_bits;
      line_out = new[n_out];
      for (int u = 0; u < n_out; u++)
        for (int c = 0; c < 4; c++) begin
          value = (product[4*u+c] + (64'd1 << (shift - 1))) >> shift;
          line_out[u][c*10+:10] = 10'((value > top) ? top : value);
        end
    endfunction

    // One area pass with 8-bit outputs
    static function void area_line(const ref bit [31:0] line_in[], input int n, input bit [31:0] step,
                                   input bit [31:0] inv, input int n_out, input bit wrap,
                                   ref bit [31:0] line_out[]);
      bit [39:0] wide[];
      area_pass(line_in, n, step, inv, n_out, wrap, 0, wide);
      line_out = new[n_out];
      for (int u = 0; u < n_out; u++)
        for (int c = 0; c < 4; c++) line_out[u][c*8+:8] = wide[u][c*10+:8];
    endfunction

    // One polyphase pass over a line of n quarter values to n_out outputs, taps from the
    // coefficient table of the axis (8 with T = 3 horizontally, 4 with T = 1 vertically).
    // The outputs are quarter values with quarter_out, and else 8-bit values times 4.
    static function void poly_line(const ref bit [39:0] line_in[], input int n, input bit [31:0] step,
                                   input tb_desc d, input bit vertical, input int n_out,
                                   input bit wrap, input bit quarter_out, ref bit [39:0] line_out[]);
      longint pos;
      longint i;
      int phase;
      int taps;
      int centre;
      int coef;
      int sum[4];
      int value;
      bit [39:0] p;

      taps = vertical ? VTAPS : HTAPS;
      centre = vertical ? 1 : 3;
      line_out = new[n_out];
      if (d.tables == null || !d.tables.coef_loaded) begin
        unsupported("polyphase filtering before any coefficient load");
        return;
      end
      for (int u = 0; u < n_out; u++) begin
        pos = longint'(u) * longint'(step) + longint'(step >> 1) - 64'sh80_0000;
        i = pos >>> 24;
        phase = int'((pos >>> 18) & 63);
        sum = '{default: 0};
        for (int k = 0; k < taps; k++) begin
          coef = vertical ? d.tables.vcoef[phase][k] : d.tables.hcoef[phase][k];
          p = line_in[rect_index(int'(i) - centre + k, n, wrap)];
          for (int c = 0; c < 4; c++) sum[c] += coef * int'(p[c*10+:10]);
        end
        for (int c = 0; c < 4; c++) begin
          if (quarter_out) begin
            value = (sum[c] + 128) >>> 8;
            value = (value < 0) ? 0 : (value > 1020) ? 1020 : value;
          end else begin
            value = (sum[c] + 512) >>> 10;
            value = 4 * ((value < 0) ? 0 : (value > 255) ? 255 : value);
          end
          line_out[u][c*10+:10] = 10'(value);
        end
      end
    endfunction

    static function bit [31:0] from_quarter(bit [39:0] quarter);
      bit [31:0] p;
      for (int c = 0; c < 4; c++) p[c*8+:8] = quarter[c*10+2+:8];
      return p;
    endfunction

    // Intermediate image (wp x hp) of source 1 or 2, scaled H first then V. Both
    // polyphase passes read quarter values. The horizontal one takes those of the
    // decoded source, and the vertical one those of the decoded source after a
    // horizontal copy and the quarter result of any other horizontal pass.
    static function void intermediate(tb_desc d, int source, int wp, int hp, ref bit [31:0] img[]);
      tb_surf_t s;
      bit [31:0] hstep;
      bit [31:0] vstep;
      bit [31:0] hinv;
      bit [31:0] vinv;
      bit hpoly;
      bit vpoly;
      bit wrap;
      bit [31:0] rect[];
      bit [39:0] rect_quarter[];
      bit [31:0] rows[][];
      bit [39:0] rows_quarter[][];
      bit [31:0] line_in[];
      bit [39:0] line_quarter[];
      bit [31:0] column_in[];
      bit [39:0] column_quarter[];
      bit [31:0] column_out[];
      bit [39:0] column_poly[];

      if (source == 1) begin
        s = d.src1;
        hstep = d.hstep1;
        vstep = d.vstep1;
        hinv = d.hinv1;
        vinv = d.vinv1;
        hpoly = d.filt[0];
        vpoly = d.filt[1];
        if (!s.solid) decode_rect(d, s, d.csc1, rect, rect_quarter);
      end else begin
        s = d.src2;
        hstep = d.hstep2;
        vstep = d.vstep2;
        hinv = d.hinv2;
        vinv = d.vinv2;
        hpoly = d.filt[2];
        vpoly = d.filt[3];
        if (!s.solid) decode_rect(d, s, d.csc2, rect, rect_quarter);
      end
      wrap = d.repeat_en;
      img = new[wp * hp];
      if (s.solid) begin
        foreach (img[i]) img[i] = s.base[31:0];
        return;
      end
      hpoly = hpoly && hstep != STEP_ONE;
      vpoly = vpoly && vstep != STEP_ONE;

      // H pass on every source row of the rect
      rows = new[s.h];
      rows_quarter = new[s.h];
      line_in = new[s.w];
      line_quarter = new[s.w];
      for (int j = 0; j < s.h; j++) begin
        for (int i = 0; i < s.w; i++) begin
          line_in[i] = rect[j*s.w+i];
          line_quarter[i] = rect_quarter[j*s.w+i];
        end
        rows[j] = new[wp];
        if (hstep == STEP_ONE) begin
          rows_quarter[j] = new[wp];
          for (int u = 0; u < wp; u++) begin
            rows[j][u] = line_in[rect_index(u, s.w, wrap)];
            rows_quarter[j][u] = line_quarter[rect_index(u, s.w, wrap)];
          end
        end else if (hpoly) begin
          poly_line(line_quarter, s.w, hstep, d, 1'b0, wp, wrap, vpoly, rows_quarter[j]);
          for (int u = 0; u < wp; u++) rows[j][u] = from_quarter(rows_quarter[j][u]);
        end else if (vpoly) begin
          area_pass(line_in, s.w, hstep, hinv, wp, wrap, 2, rows_quarter[j]);
        end else begin
          area_line(line_in, s.w, hstep, hinv, wp, wrap, rows[j]);
          rows_quarter[j] = new[wp];
          for (int u = 0; u < wp; u++) rows_quarter[j][u] = to_quarter(rows[j][u]);
        end
      end

      // V pass per column
      column_in = new[s.h];
      column_quarter = new[s.h];
      for (int u = 0; u < wp; u++) begin
        for (int j = 0; j < s.h; j++) begin
          column_in[j] = rows[j][u];
          column_quarter[j] = rows_quarter[j][u];
        end
        if (vstep == STEP_ONE) begin
          for (int v = 0; v < hp; v++) img[v*wp+u] = column_in[rect_index(v, s.h, wrap)];
        end else if (vpoly) begin
          poly_line(column_quarter, s.h, vstep, d, 1'b1, hp, wrap, 1'b0, column_poly);
          for (int v = 0; v < hp; v++) img[v*wp+u] = from_quarter(column_poly[v]);
        end else begin
          area_line(column_in, s.h, vstep, vinv, hp, wrap, column_out);
          for (int v = 0; v < hp; v++) img[v*wp+u] = column_out[v];
        end
      end
    endfunction

    // Destination pixel (x,y) of the W x H result to intermediate (u,v)
    static function void map_mode(int mode, int x, int y, int wp, int hp, output int u,
                                  output int v);
      case (mode)
        0: begin u = x; v = y; end
        1: begin u = y; v = hp - 1 - x; end
        2: begin u = wp - 1 - x; v = hp - 1 - y; end
        3: begin u = wp - 1 - y; v = x; end
        4: begin u = x; v = hp - 1 - y; end
        5: begin u = wp - 1 - x; v = y; end
        6: begin u = wp - 1 - y; v = hp - 1 - x; end
        default: begin u = y; v = x; end
      endcase
    endfunction

    static function bit [31:0] premultiply(bit [31:0] p);
      bit [31:0] q;
      q[31:24] = p[31:24];
      for (int c = 0; c < 3; c++) q[c*8+:8] = 8'(div255(p[c*8+:8] * p[31:24]));
      return q;
    endfunction

    static function bit [31:0] scale_all(bit [31:0] p, int unsigned factor);
      bit [31:0] q;
      for (int c = 0; c < 4; c++) q[c*8+:8] = 8'(div255(p[c*8+:8] * factor));
      return q;
    endfunction

    static function void pd_factors(int rule, int unsigned as, int unsigned ad,
                                    output int unsigned fs, output int unsigned fd);
      case (rule)
        PD_CLEAR: begin fs = 0; fd = 0; end
        PD_SRC: begin fs = 'hFF00; fd = 0; end
        PD_DST: begin fs = 0; fd = 'hFF00; end
        PD_SRC_OVER: begin fs = 'hFF00; fd = 'hFF00 - as; end
        PD_DST_OVER: begin fs = 'hFF00 - ad; fd = 'hFF00; end
        PD_SRC_IN: begin fs = ad; fd = 0; end
        PD_DST_IN: begin fs = 0; fd = as; end
        PD_SRC_OUT: begin fs = 'hFF00 - ad; fd = 0; end
        PD_DST_OUT: begin fs = 0; fd = 'hFF00 - as; end
        PD_SRC_ATOP: begin fs = ad; fd = 'hFF00 - as; end
        PD_DST_ATOP: begin fs = 'hFF00 - ad; fd = as; end
        PD_XOR: begin fs = 'hFF00 - ad; fd = 'hFF00 - as; end
        PD_PLUS: begin fs = 'hFF00; fd = 'hFF00; end
        default: begin
          unsupported($sformatf("Porter-Duff rule %0d", rule));
          fs = 0;
          fd = 0;
        end
      endcase
    endfunction

    static function bit [31:0] blend(tb_desc d, bit [31:0] s, bit s_premul, bit [31:0] dp,
                                     bit d_premul, int unsigned m);
      int unsigned fs;
      int unsigned fd;
      int unsigned ws[4];
      int unsigned wd[4];
      bit [31:0] o;
      int unsigned a;

      for (int c = 0; c < 4; c++) begin
        ws[c] = s[c*8+:8] << 8;
        wd[c] = dp[c*8+:8] << 8;
      end
      if (!s_premul) for (int c = 0; c < 3; c++) ws[c] = div255((s[c*8+:8] * s[31:24]) << 8);
      if (!d_premul) for (int c = 0; c < 3; c++) wd[c] = div255((dp[c*8+:8] * dp[31:24]) << 8);
      for (int c = 0; c < 4; c++) ws[c] = div255(ws[c] * d.galpha);
      if (!d.mask_en) m = 255;
      for (int c = 0; c < 4; c++) ws[c] = div255(ws[c] * m);
      pd_factors(d.rule, ws[3], wd[3], fs, fd);
      for (int c = 0; c < 4; c++) begin
        longint unsigned ts;
        longint unsigned td;
        ts = (longint'(ws[c]) * fs) >> 8;
        td = (longint'(wd[c]) * fd) >> 8;
        o[c*8+:8] = 8'(sat255((div255(int'(ts)) + div255(int'(td)) + 128) >> 8));
      end
      if (!d.dst.premul) begin
        a = o[31:24];
        for (int c = 0; c < 3; c++)
          o[c*8+:8] = (a == 0) ? 8'h0 : 8'(sat255((o[c*8+:8] * recip(a) + 32'h8000) >> 16));
      end
      return o;
    endfunction

    static function bit [31:0] rop3(bit [7:0] code, bit [31:0] p, bit [31:0] s, bit [31:0] dp);
      bit [31:0] o;
      for (int b = 0; b < 32; b++) o[b] = code[{p[b], s[b], dp[b]}];
      return o;
    endfunction

    // Pixel (x,y) of the destination surface is written by the job
    static function bit in_window(tb_desc d, int x, int y);
      bit hit;
      if (x < d.dst.x || y < d.dst.y || x >= d.dst.x + d.dst.w || y >= d.dst.y + d.dst.h) return 0;
      if (x >= d.dst.width || y >= d.dst.height) return 0;
      if (d.clip_en == 0) return 1;
      hit = 0;
      for (int k = 0; k < 4; k++)
        if (d.clip_en[k] && x >= d.clip_x0[k] && x < d.clip_x1[k] && y >= d.clip_y0[k] &&
            y < d.clip_y1[k])
          hit = 1;
      return hit;
    endfunction

    // Byte span of plane 0 over a rect, from the first byte of the word holding the
    // first pixel of its first row to the end of the word holding the last pixel of its
    // last row. A YUV422 word is the pair word and a sub-byte word is the byte.
    static function void span(tb_surf_t s, int x0, int y0, int x1, int y1, output longint unsigned lo,
                              output longint unsigned hi);
      longint unsigned first;
      longint unsigned after;
      int bits;
      bits = sub_byte_bits(s.fmt);
      if (s.fmt == FMT_YUV422) begin
        first = 64'(4 * (x0 >> 1));
        after = 64'(4 * ((x1 - 1) >> 1) + 4);
      end else if (bits != 0) begin
        first = 64'(x0 * bits / 8);
        after = 64'((x1 * bits - 1) / 8 + 1);
      end else begin
        first = 64'(x0 * bytes_per_pixel(s.fmt));
        after = 64'(x1 * bytes_per_pixel(s.fmt));
      end
      lo = s.base + 64'(y0) * 64'(s.stride) + first;
      hi = s.base + 64'(y1 - 1) * 64'(s.stride) + after;
    endfunction

    // Byte span of the chroma plane of a two-plane 4:2:0 surface over a rect
    static function void span1(tb_surf_t s, int x0, int y0, int x1, int y1, output longint unsigned lo,
                               output longint unsigned hi);
      lo = s.base1 + 64'(y0 >> 1) * 64'(s.stride1) + 64'((x0 >> 1) * 2);
      hi = s.base1 + 64'((y1 - 1) >> 1) * 64'(s.stride1) + 64'(((x1 - 1) >> 1) * 2 + 2);
    endfunction

    // Plane 0 or the chroma plane of a surface over a rect
    static function void plane_span(tb_surf_t s, int plane, int x0, int y0, int x1, int y1,
                                    output longint unsigned lo, output longint unsigned hi);
      if (plane == 0) span(s, x0, y0, x1, y1, lo, hi);
      else span1(s, x0, y0, x1, y1, lo, hi);
    endfunction

    static function int planes_of(tb_surf_t s);
      return (s.fmt == FMT_YUV420_2P) ? 2 : 1;
    endfunction

    // Plane p of a read source meets destination plane dp over the window
    static function bit plane_meets(tb_desc d, tb_surf_t s, int p, int dp, int wx0, int wy0, int wx1,
                                    int wy1);
      longint unsigned lo;
      longint unsigned hi;
      longint unsigned dlo;
      longint unsigned dhi;
      if (s.solid || s.w == 0 || s.h == 0) return 0;
      if (p >= planes_of(s) || dp >= planes_of(d.dst)) return 0;
      plane_span(s, p, s.x, s.y, s.x + s.w, s.y + s.h, lo, hi);
      plane_span(d.dst, dp, wx0, wy0, wx1, wy1, dlo, dhi);
      return lo < dhi && dlo < hi;
    endfunction

    // Base and stride of plane p of a surface
    static function bit same_plane(tb_surf_t s, int p, tb_surf_t t, int tp);
      longint unsigned base_s;
      longint unsigned base_t;
      int stride_s;
      int stride_t;
      base_s = (p == 0) ? s.base : s.base1;
      stride_s = (p == 0) ? s.stride : s.stride1;
      base_t = (tp == 0) ? t.base : t.base1;
      stride_t = (tp == 0) ? t.stride : t.stride1;
      return base_s == base_t && stride_s == stride_t;
    endfunction
    static function int tile_side(bit [31:0] step);
      if (step <= STEP_ONE) return 32;
      if (step <= 2 * STEP_ONE) return 16;
      if (step <= 4 * STEP_ONE) return 8;
      if (step <= 8 * STEP_ONE) return 4;
      return 2;
    endfunction

    // Expected ARGB8888 words of the whole rect, row-major, before the write rule
    static function void compute(tb_desc d, ref bit [31:0] result[]);
      render(d, result);
      foreach (result[i]) result[i] = encode(d.dst.swz, result[i]);
    endfunction

    // Computed ARGB of the whole rect, row-major. A job whose read plane meets a
    // destination plane and is no plain translation runs as tiles in a fixed order, each
    // reading memory as the earlier tiles left it. So does a job that reads back a YUV422
    // or YUV420_2P destination, because the chroma at a tile edge is filtered from pixels
    // of the neighbouring tile. Its bytes are then in serial_bytes, because a subsampled
    // destination is packed tile by tile.
    static bit serialized;
    static bit [7:0] serial_bytes[longint unsigned];

    static function void render(tb_desc d, ref bit [31:0] result[]);
      int wx0;
      int wy0;
      int wx1;
      int wy1;
      bit read[3];
      tb_surf_t source[3];
      bit hits[3][2];
      bit [1:0] met[3][2];
      int flagged;
      int only_source;
      int only_plane;
      int decider;
      bit chroma_involved;
      bit yuv_back;
      bit translation;
      bit same;
      bit [31:0] largest;
      bit [31:0] tile_result[];
      bit [7:0] tile_bytes[longint unsigned];
      int ts;
      int tx0;
      int ty0;
      int tiles_x;
      int tiles_y;
      bit right_to_left;
      bit bottom_up;
      int bx;
      int by;

      overlay.delete();
      serial_bytes.delete();
      serialized = 0;
      window(d, wx0, wy0, wx1, wy1);
      if (d.op == OP_FILL || wx1 <= wx0 || wy1 <= wy0) begin
        compute_image(d, result);
        return;
      end

      // Every plane of a read source against every destination plane
      read = '{0, reads_src1(d), reads_src2(d)};
      source = '{d.src1, d.src1, d.src2};
      flagged = 0;
      only_source = 0;
      only_plane = 0;
      chroma_involved = 0;
      for (int k = 1; k <= 2; k++)
        for (int p = 0; p < 2; p++) begin
          met[k][p] = '0;
          hits[k][p] = 0;
          if (!read[k]) continue;
          for (int dp = 0; dp < 2; dp++) met[k][p][dp] = plane_meets(d, source[k], p, dp, wx0, wy0, wx1, wy1);
          if (met[k][p] == 0) continue;
          hits[k][p] = 1;
          flagged++;
          only_source = k;
          only_plane = p;
          if (p == 1 || met[k][p][1]) chroma_involved = 1;
        end
      yuv_back = reads_back(d) && (d.dst.fmt == FMT_YUV422 || d.dst.fmt == FMT_YUV420_2P);
      if (flagged == 0 && !yuv_back) begin
        compute_image(d, result);
        return;
      end
      translation = flagged == 1 && !yuv_back && !chroma_involved && only_plane == 0 && d.mode == 0 && !d.repeat_en &&
                    source[only_source].base == d.dst.base && source[only_source].stride == d.dst.stride &&
                    bytes_per_pixel(source[only_source].fmt) == bytes_per_pixel(d.dst.fmt);
      if (only_source == 1) translation = translation && d.hstep1 == STEP_ONE && d.vstep1 == STEP_ONE;
      else translation = translation && d.hstep2 == STEP_ONE && d.vstep2 == STEP_ONE;
      if (translation) begin
        compute_image(d, result);
        return;
      end

      // Serialized jobs run square tiles on the destination grid, sized by the largest step
      serialized = 1;
      largest = 0;
      if (read[1]) begin
        if (d.hstep1 > largest) largest = d.hstep1;
        if (d.vstep1 > largest) largest = d.vstep1;
      end
      if (read[2]) begin
        if (d.hstep2 > largest) largest = d.hstep2;
        if (d.vstep2 > largest) largest = d.vstep2;
      end
      ts = tile_side(largest);
      if (d.repeat_en) ts = ts / 2;
      if (ts < 2 && (d.dst.fmt == FMT_YUV422 || d.dst.fmt == FMT_YUV420_2P)) ts = 2;

      // Source 2 decides when both overlap. The translation rule applies when an
      // overlapping plane has the base and stride of the destination plane it meets.
      // A YUV read back with no overlapping source runs left to right and top down.
      decider = (hits[2][0] || hits[2][1]) ? 2 : 1;
      same = 0;
      for (int p = 0; p < 2; p++)
        for (int dp = 0; dp < 2; dp++)
          if (met[decider][p][dp] && same_plane(source[decider], p, d.dst, dp)) same = 1;
      right_to_left = same && d.dst.x > source[decider].x;
      bottom_up = same && d.dst.y > source[decider].y;

      tx0 = (wx0 / ts) * ts;
      ty0 = (wy0 / ts) * ts;
      tiles_x = (wx1 - tx0 + ts - 1) / ts;
      tiles_y = (wy1 - ty0 + ts - 1) / ts;
      result = new[d.dst.w * d.dst.h];
      for (int row = 0; row < tiles_y; row++) begin
        by = ty0 + ts * (bottom_up ? tiles_y - 1 - row : row);
        for (int col = 0; col < tiles_x; col++) begin
          bx = tx0 + ts * (right_to_left ? tiles_x - 1 - col : col);
          compute_image(d, tile_result);
          for (int y = by; y < by + ts; y++)
            for (int x = bx; x < bx + ts; x++)
              if (x >= wx0 && x < wx1 && y >= wy0 && y < wy1)
                result[(y-d.dst.y)*d.dst.w+(x-d.dst.x)] = tile_result[(y-d.dst.y)*d.dst.w+(x-d.dst.x)];
          tile_bytes.delete();
          pack_rect(d, tile_result, bx, by, bx + ts, by + ts, 1, tile_bytes, 1'b1);
          foreach (tile_bytes[a]) begin
            overlay[a] = tile_bytes[a];
            serial_bytes[a] = tile_bytes[a];
          end
        end
      end
      overlay.delete();
    endfunction
    // The destination rect as it stands, decoded as a source with the CSC2 selection.
    // Chroma of a subsampled destination is upsampled over the window. Pixels
    // outside the surface take the nearest surface pixel, and are never written.
    static function void read_back(tb_desc d, ref bit [31:0] back[]);
      tb_surf_t s;
      bit [31:0] rect[];
      bit [39:0] rect_quarter[];
      int x1;
      int y1;
      int cx;
      int cy;
      s = dst_plane(d);
      x1 = (d.dst.x + d.dst.w < d.dst.width) ? d.dst.x + d.dst.w : d.dst.width;
      y1 = (d.dst.y + d.dst.h < d.dst.height) ? d.dst.y + d.dst.h : d.dst.height;
      back = new[d.dst.w * d.dst.h];
      s.x = (d.dst.x < d.dst.width) ? d.dst.x : d.dst.width - 1;
      s.y = (d.dst.y < d.dst.height) ? d.dst.y : d.dst.height - 1;
      s.w = (x1 > s.x) ? x1 - s.x : 1;
      s.h = (y1 > s.y) ? y1 - s.y : 1;
      if (s.x < 0 || s.y < 0) return;
      decode_rect(d, s, d.csc2, rect, rect_quarter);
      for (int y = 0; y < d.dst.h; y++)
        for (int x = 0; x < d.dst.w; x++) begin
          cx = rect_index(d.dst.x + x - s.x, s.w, 1'b0);
          cy = rect_index(d.dst.y + y - s.y, s.h, 1'b0);
          back[y*d.dst.w+x] = rect[cy*s.w+cx];
        end
    endfunction

    // The image from memory as it stands
    static function void compute_image(tb_desc d, ref bit [31:0] result[]);
      int w;
      int h;
      int wp;
      int hp;
      int u;
      int v;
      bit [31:0] img1[];
      bit [31:0] img2[];
      bit [31:0] back[];
      bit [31:0] s;
      bit [31:0] dp;
      bit [31:0] o;
      bit [31:0] p;
      bit d_premul;
      int unsigned m;
      int bx;
      int by;

      w = d.dst.w;
      h = d.dst.h;
      result = new[w * h];
      if (w == 0 || h == 0) return;
      if (d.op == OP_FILL) begin
        foreach (result[i]) result[i] = d.fill;
        return;
      end
      if (d.mode == 1 || d.mode == 3 || d.mode == 6 || d.mode == 7) begin
        wp = h;
        hp = w;
      end else begin
        wp = w;
        hp = h;
      end
      if (d.src1_en) intermediate(d, 1, wp, hp, img1);
      if (d.src2_en && !d.src2_is_dst) intermediate(d, 2, wp, hp, img2);
      if (d.src2_en && d.src2_is_dst) read_back(d, back);

      for (int y = 0; y < h; y++) begin
        for (int x = 0; x < w; x++) begin
          map_mode(d.mode, x, y, wp, hp, u, v);
          s = d.src1_en ? img1[v*wp+u] : 32'h0;
          if (d.src2_is_dst) begin
            dp = back[y*w+x];
            d_premul = d.dst.premul;
          end else begin
            dp = d.src2_en ? img2[v*wp+u] : 32'h0;
            d_premul = d.src2.premul;
          end
          m = (d.op == OP_BLEND && d.mask_en) ? mask_alpha(d, x, y) : 255;
          if (d.op == OP_BLEND) begin
            o = blend(d, s, d.src1.premul, dp, d_premul, m);
          end else if (d.op == OP_ROP) begin
            bx = (d.dst.x + x + d.brush_ox) & 7;
            by = (d.dst.y + y + d.brush_oy) & 7;
            p = d.brush[by*8+bx] ? d.brush_fg : d.brush_bg;
            o = rop3(d.rop, p, s, dp);
          end else begin
            unsupported($sformatf("operation %0d", d.op));
            o = 0;
          end
          result[y*w+x] = o;
        end
      end
    endfunction

    // Mask alpha of image pixel (x,y), clamped to the mask rect
    static function int unsigned mask_alpha(tb_desc d, int x, int y);
      int mx;
      int my;
      if (d.mask.solid) return d.mask.base[31:24];
      mx = d.mask.x + ((x > d.mask.w - 1) ? d.mask.w - 1 : x);
      my = d.mask.y + ((y > d.mask.h - 1) ? d.mask.h - 1 : y);
      return fetch(d.mask, mx, my, d) >> 24;
    endfunction

    // Destination packing

    static function void window(tb_desc d, output int x0, output int y0, output int x1, output int y1);
      x0 = d.dst.x;
      y0 = d.dst.y;
      x1 = (d.dst.x + d.dst.w < d.dst.width) ? d.dst.x + d.dst.w : d.dst.width;
      y1 = (d.dst.y + d.dst.h < d.dst.height) ? d.dst.y + d.dst.h : d.dst.height;
    endfunction

    static function int dither_threshold(int x, int y);
      int matrix[16];
      matrix = '{0, 8, 2, 10, 12, 4, 14, 6, 3, 11, 1, 9, 15, 7, 13, 5};
      return matrix[(y&3)*4+(x&3)];
    endfunction

    // Component c keeping 8 - k bits, raised by the ordered threshold first with DITHER
    static function int unsigned reduce(int unsigned c, int k, bit dither, int x, int y);
      int unsigned raised;
      raised = c;
      if (dither) raised = c + (dither_threshold(x, y) >> (4 - k));
      if (raised > 255) raised = 255;
      return raised >> k;
    endfunction

    // ARGB to {A, Y, U, V}. NONE maps G to Y, B to U and R to V.
    static function bit [31:0] to_yuv(tb_desc d, bit [31:0] argb);
      int m[9];
      int p[3];
      int q[3];
      int in[3];
      int sum;
      int value;
      bit [31:0] o;
      if (d.cscd == 0) return {argb[31:24], argb[15:8], argb[7:0], argb[23:16]};
      csc_params(d, d.cscd, 1'b0, m, p, q);
      in = '{int'(argb[23:16]), int'(argb[15:8]), int'(argb[7:0])};
      o[31:24] = argb[31:24];
      for (int i = 0; i < 3; i++) begin
        sum = m[3*i] * (in[0] - p[0]) + m[3*i+1] * (in[1] - p[1]) + m[3*i+2] * (in[2] - p[2]) + 4096;
        value = (sum >>> 13) + q[i];
        if (value < 0) value = 0;
        if (value > 255) value = 255;
        o[(2-i)*8+:8] = 8'(value);
      end
      return o;
    endfunction

    // Chroma of the pair whose even pixel is x, filtered along the row of the window
    static function bit [15:0] pair_chroma(tb_desc d, const ref bit [31:0] argb[], input int x, input int y,
                                           input int x_left);
      bit [31:0] left;
      bit [31:0] centre;
      bit [31:0] right;
      int row;
      row = (y - d.dst.y) * d.dst.w - d.dst.x;
      centre = to_yuv(d, argb[row+x]);
      left = (x == x_left) ? centre : to_yuv(d, argb[row+x-1]);
      right = to_yuv(d, argb[row+x+1]);
      return {8'((left[15:8] + 2 * centre[15:8] + right[15:8] + 2) >> 2),
              8'((left[7:0] + 2 * centre[7:0] + right[7:0] + 2) >> 2)};
    endfunction

    static function void put16(ref bit [7:0] bytes[longint unsigned], input longint unsigned addr,
                               input bit [15:0] value);
      bytes[addr] = value[7:0];
      bytes[addr+1] = value[15:8];
    endfunction

    static function void put32(ref bit [7:0] bytes[longint unsigned], input longint unsigned addr,
                               input bit [31:0] value);
      for (int b = 0; b < 4; b++) bytes[addr+64'(b)] = value[b*8+:8];
    endfunction

    // Bytes written for the pixels of [x0,x1) x [y0,y1) that the job writes. Without
    // values only the addresses matter and argb is not read. With tile_edge the left
    // chroma neighbour is replaced at x0, as for a tile of a serialized job.
    static function void pack_rect(tb_desc d, const ref bit [31:0] argb[], input int x0, input int y0,
                                   input int x1, input int y1, input bit values,
                                   ref bit [7:0] bytes[longint unsigned], input bit tile_edge = 0);
      int x_left;
      int wx0;
      int wy0;
      int wx1;
      int wy1;
      int bpp;
      bit [31:0] p;
      bit [31:0] yuv;
      bit [31:0] next;
      bit [15:0] top;
      bit [15:0] bottom;
      bit [15:0] word;
      int unsigned gray;
      longint unsigned addr;
      longint unsigned row;

      window(d, wx0, wy0, wx1, wy1);
      if (x0 < wx0) x0 = wx0;
      if (y0 < wy0) y0 = wy0;
      if (x1 > wx1) x1 = wx1;
      x_left = tile_edge ? x0 : wx0;
      if (y1 > wy1) y1 = wy1;
      bpp = bytes_per_pixel(d.dst.fmt);
      for (int y = y0; y < y1; y++) begin
        row = d.dst.base + 64'(y) * 64'(d.dst.stride);
        for (int x = x0; x < x1; x++) begin
          if (!in_window(d, x, y)) continue;
          p = values ? argb[(y-d.dst.y)*d.dst.w+(x-d.dst.x)] : 32'h0;
          addr = row + 64'(x * bpp);
          case (d.dst.fmt)
            FMT_ARGB8888: put32(bytes, addr, encode(d.dst.swz, p));
            FMT_RGB888: begin
              bytes[addr] = p[7:0];
              bytes[addr+1] = p[15:8];
              bytes[addr+2] = p[23:16];
            end
            FMT_RGB565: begin
              word[15:11] = 5'(reduce(p[23:16], 3, d.dither, x, y));
              word[10:5] = 6'(reduce(p[15:8], 2, d.dither, x, y));
              word[4:0] = 5'(reduce(p[7:0], 3, d.dither, x, y));
              put16(bytes, addr, word);
            end
            FMT_ARGB1555: begin
              word[15] = p[31];
              word[14:10] = 5'(reduce(p[23:16], 3, d.dither, x, y));
              word[9:5] = 5'(reduce(p[15:8], 3, d.dither, x, y));
              word[4:0] = 5'(reduce(p[7:0], 3, d.dither, x, y));
              put16(bytes, addr, word);
            end
            FMT_ARGB4444: begin
              word[15:12] = p[31:28];
              word[11:8] = 4'(reduce(p[23:16], 4, d.dither, x, y));
              word[7:4] = 4'(reduce(p[15:8], 4, d.dither, x, y));
              word[3:0] = 4'(reduce(p[7:0], 4, d.dither, x, y));
              put16(bytes, addr, word);
            end
            FMT_A8: bytes[addr] = p[31:24];
            FMT_MONO8: begin
              gray = (2449 * p[23:16] + 4809 * p[15:8] + 934 * p[7:0] + 4096) >> 13;
              bytes[addr] = 8'(gray);
            end
            FMT_YUV444: put32(bytes, addr, encode(d.dst.swz, values ? to_yuv(d, p) : 32'h0));
            FMT_YUV422: begin
              // One pair word from its even pixel, with both lumas and the filtered chroma
              if ((x & 1) != 0) continue;
              addr = row + 64'(4 * (x >> 1));
              if (values) begin
                yuv = to_yuv(d, p);
                next = to_yuv(d, argb[(y-d.dst.y)*d.dst.w+(x+1-d.dst.x)]);
                top = pair_chroma(d, argb, x, y, x_left);
                put32(bytes, addr, encode(d.dst.swz, {yuv[23:16], top[15:8], next[23:16], top[7:0]}));
              end else begin
                put32(bytes, addr, 32'h0);
              end
            end
            FMT_YUV420_2P: begin
              yuv = values ? to_yuv(d, p) : 32'h0;
              bytes[addr] = yuv[23:16];
              if ((x & 1) == 0 && (y & 1) == 0) begin
                addr = d.dst.base1 + 64'(y >> 1) * 64'(d.dst.stride1) + 64'(x);
                if (values) begin
                  top = pair_chroma(d, argb, x, y, x_left);
                  bottom = pair_chroma(d, argb, x, y + 1, x_left);
                  word = {8'((top[15:8] + bottom[15:8] + 1) >> 1), 8'((top[7:0] + bottom[7:0] + 1) >> 1)};
                end else begin
                  word = 16'h0;
                end
                // Swizzle bit 0 set puts V first (NV21)
                put16(bytes, addr, d.dst.swz[0] ? {word[15:8], word[7:0]} : {word[7:0], word[15:8]});
              end
            end
            default: unsupported($sformatf("destination format %0d", d.dst.fmt));
          endcase
        end
      end
    endfunction

    // Every byte the job writes, with its value or, without values, as a placeholder
    static function void dst_bytes(tb_desc d, bit values, ref bit [7:0] bytes[longint unsigned]);
      bit [31:0] argb[];
      int wx0;
      int wy0;
      int wx1;
      int wy1;
      bytes.delete();
      window(d, wx0, wy0, wx1, wy1);
      if (wx1 <= wx0 || wy1 <= wy0) return;
      if (values) begin
        render(d, argb);
        if (serialized) begin
          bytes = serial_bytes;
          return;
        end
      end
      pack_rect(d, argb, wx0, wy0, wx1, wy1, values, bytes);
    endfunction
  endclass

endpackage
