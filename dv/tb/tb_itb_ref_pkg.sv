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

    // Pixel of a surface at surface coordinates, as ARGB
    static function bit [31:0] fetch(tb_surf_t s, int x, int y);
      longint unsigned addr;
      if (s.solid) return s.base[31:0];
      case (s.fmt)
        FMT_ARGB8888: begin
          addr = s.base + 64'(y) * 64'(s.stride) + 64'(x) * 4;
          return decode(s.swz, mem32(addr));
        end
        FMT_A8: begin
          addr = s.base + 64'(y) * 64'(s.stride) + 64'(x);
          return {mem8(addr), 24'h0};
        end
        default: begin
          unsupported($sformatf("source format %0d", s.fmt));
          return 0;
        end
      endcase
    endfunction

    // Rect sample, clamped to the rect or wrapped with REPEAT
    static function bit [31:0] rect_sample(tb_surf_t s, int i, int j, bit wrap = 0);
      int ci;
      int cj;
      if (wrap) begin
        ci = i % s.w;
        cj = j % s.h;
      end else begin
        ci = (i > s.w - 1) ? s.w - 1 : i;
        cj = (j > s.h - 1) ? s.h - 1 : j;
      end
      if (ci < 0) ci = 0;
      if (cj < 0) cj = 0;
      return fetch(s, s.x + ci, s.y + cj);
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

    // One area pass over a line of n inputs to n_out outputs
    static function void area_line(const ref bit [31:0] line_in[], input int n, input bit [31:0] step,
                                   input bit [31:0] inv, input int n_out, input bit wrap,
                                   ref bit [31:0] line_out[]);
      longint unsigned first;
      longint unsigned last;
      longint unsigned lo;
      longint unsigned hi;
      longint unsigned frag;
      longint unsigned f13;
      longint unsigned acc[4];
      longint unsigned value;
      bit [31:0] p;
      longint unsigned k;
      longint unsigned count;
      int index;

      count = 64'(n);
      f13 = 64'(inv) >> 11;
      line_out = new[n_out];
      for (int u = 0; u < n_out; u++) begin
        first = 64'(u) * 64'(step);
        last = first + 64'(step);
        acc = '{default: 0};
        for (k = first >> 24; (k << 24) < last; k++) begin
          lo = (first > (k << 24)) ? first : (k << 24);
          hi = (last < ((k + 1) << 24)) ? last : ((k + 1) << 24);
          frag = hi - lo;
          if (wrap) index = int'(k % count);
          else index = (k >= count) ? n - 1 : int'(k);
          p = line_in[index];
          for (int c = 0; c < 4; c++) acc[c] += (64'(p[c*8+:8]) * frag) >> 20;
        end
        for (int c = 0; c < 4; c++) begin
          if (acc[c] > 64'hFFFF) unsupported("area accumulator above 16 bits");
          value = (acc[c] * f13 + 64'h1_0000) >> 17;
          line_out[u][c*8+:8] = 8'((value > 255) ? 255 : value);
        end
      end
    endfunction

    // Intermediate image (wp x hp) of one source, scaled H first then V
    static function void intermediate(tb_surf_t s, bit [31:0] hstep, bit [31:0] vstep,
                                      bit [31:0] hinv, bit [31:0] vinv, bit hpoly, bit vpoly,
                                      int wp, int hp, bit wrap, ref bit [31:0] img[]);
      bit [31:0] rows[][];
      bit [31:0] line_in[];
      bit [31:0] column_in[];
      bit [31:0] column_out[];

      img = new[wp * hp];
      if (s.solid) begin
        foreach (img[i]) img[i] = s.base[31:0];
        return;
      end
      if ((hstep != STEP_ONE && hpoly) || (vstep != STEP_ONE && vpoly))
        unsupported("polyphase scaling");

      // H pass on every source row of the rect
      rows = new[s.h];
      for (int j = 0; j < s.h; j++) begin
        if (hstep == STEP_ONE) begin
          rows[j] = new[wp];
          for (int u = 0; u < wp; u++) rows[j][u] = rect_sample(s, u, j, wrap);
        end else begin
          line_in = new[s.w];
          for (int i = 0; i < s.w; i++) line_in[i] = rect_sample(s, i, j, wrap);
          area_line(line_in, s.w, hstep, hinv, wp, wrap, rows[j]);
        end
      end

      // V pass per column
      column_in = new[s.h];
      for (int u = 0; u < wp; u++) begin
        if (vstep == STEP_ONE) begin
          for (int v = 0; v < hp; v++)
            img[v*wp+u] = rows[wrap ? v % s.h : ((v > s.h - 1) ? s.h - 1 : v)][u];
        end else begin
          for (int j = 0; j < s.h; j++) column_in[j] = rows[j][u];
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
        PD_SRC: begin fs = 255; fd = 0; end
        PD_DST: begin fs = 0; fd = 255; end
        PD_SRC_OVER: begin fs = 255; fd = 255 - as; end
        PD_DST_OVER: begin fs = 255 - ad; fd = 255; end
        PD_SRC_IN: begin fs = ad; fd = 0; end
        PD_DST_IN: begin fs = 0; fd = as; end
        PD_SRC_OUT: begin fs = 255 - ad; fd = 0; end
        PD_DST_OUT: begin fs = 0; fd = 255 - as; end
        PD_SRC_ATOP: begin fs = ad; fd = 255 - as; end
        PD_DST_ATOP: begin fs = 255 - ad; fd = as; end
        PD_XOR: begin fs = 255 - ad; fd = 255 - as; end
        PD_PLUS: begin fs = 255; fd = 255; end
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
      bit [31:0] o;
      int unsigned a;

      if (!s_premul) s = premultiply(s);
      if (!d_premul) dp = premultiply(dp);
      s = scale_all(s, d.galpha);
      if (d.mask_en) s = scale_all(s, m);
      pd_factors(d.rule, s[31:24], dp[31:24], fs, fd);
      for (int c = 0; c < 4; c++)
        o[c*8+:8] = 8'(sat255(div255(s[c*8+:8] * fs) + div255(dp[c*8+:8] * fd)));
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

    // Byte span of a plane from the first byte of its first row to the last byte of its last row
    static function void span(tb_surf_t s, int x0, int y0, int x1, int y1, output longint unsigned lo,
                              output longint unsigned hi);
      int bpp;
      bpp = bytes_per_pixel(s.fmt);
      lo = s.base + 64'(y0) * 64'(s.stride) + 64'(x0 * bpp);
      hi = s.base + 64'(y1 - 1) * 64'(s.stride) + 64'(x1 * bpp);
    endfunction

    static function bit meets(tb_surf_t s, longint unsigned dlo, longint unsigned dhi);
      longint unsigned lo;
      longint unsigned hi;
      if (s.solid || s.w == 0 || s.h == 0) return 0;
      span(s, s.x, s.y, s.x + s.w, s.y + s.h, lo, hi);
      return lo < dhi && dlo < hi;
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

    // Computed ARGB of the whole rect, row-major. A job whose read plane meets its
    // destination and is no plain translation runs as tiles in a fixed order, each
    // reading memory as the earlier tiles left it.
    static function void render(tb_desc d, ref bit [31:0] result[]);
      longint unsigned dlo;
      longint unsigned dhi;
      int wx0;
      int wy0;
      int wx1;
      int wy1;
      int flagged;
      bit translation;
      tb_surf_t plane;
      bit [31:0] largest;
      bit [31:0] tile_result[];
      int ts;
      int tx0;
      int ty0;
      int tiles_x;
      int tiles_y;
      bit right_to_left;
      bit bottom_up;
      int bx;
      int by;
      bit s_read;
      bit d_read;

      overlay.delete();
      translation = 0;
      wx0 = d.dst.x;
      wy0 = d.dst.y;
      wx1 = (d.dst.x + d.dst.w < d.dst.width) ? d.dst.x + d.dst.w : d.dst.width;
      wy1 = (d.dst.y + d.dst.h < d.dst.height) ? d.dst.y + d.dst.h : d.dst.height;
      if (d.op == OP_FILL || wx1 <= wx0 || wy1 <= wy0) begin
        compute_image(d, result);
        return;
      end
      span(d.dst, wx0, wy0, wx1, wy1, dlo, dhi);
      s_read = reads_src1(d);
      d_read = reads_src2(d);
      flagged = 0;
      largest = 0;
      if (s_read && meets(d.src1, dlo, dhi)) begin
        flagged++;
        plane = d.src1;
        translation = d.mode == 0 && d.hstep1 == STEP_ONE && d.vstep1 == STEP_ONE;
      end
      if (d_read && meets(d.src2, dlo, dhi)) begin
        flagged++;
        plane = d.src2;
        translation = d.mode == 0 && d.hstep2 == STEP_ONE && d.vstep2 == STEP_ONE;
      end
      if (flagged == 0) begin
        compute_image(d, result);
        return;
      end
      translation = translation && flagged == 1 && !d.repeat_en && plane.base == d.dst.base &&
                    plane.stride == d.dst.stride &&
                    bytes_per_pixel(plane.fmt) == bytes_per_pixel(d.dst.fmt);
      if (translation) begin
        compute_image(d, result);
        return;
      end

      // Serialized jobs run square tiles on the destination grid, sized by the largest step
      if (s_read) begin
        if (d.hstep1 > largest) largest = d.hstep1;
        if (d.vstep1 > largest) largest = d.vstep1;
      end
      if (d_read) begin
        if (d.hstep2 > largest) largest = d.hstep2;
        if (d.vstep2 > largest) largest = d.vstep2;
      end
      ts = tile_side(largest);
      if (d.dst.fmt == FMT_YUV422 || d.dst.fmt == FMT_YUV420_2P)
        unsupported("serialized overlap on a subsampled destination");
      right_to_left = 0;
      bottom_up = 0;
      if (plane.base == d.dst.base && plane.stride == d.dst.stride) begin
        right_to_left = d.dst.x > plane.x;
        bottom_up = d.dst.y > plane.y;
      end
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
          pack_rect(d, tile_result, bx, by, bx + ts, by + ts, 1, overlay);
        end
      end
      overlay.delete();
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
      if (d.src1_en)
        intermediate(d.src1, d.hstep1, d.vstep1, d.hinv1, d.vinv1, d.filt[0], d.filt[1], wp, hp, d.repeat_en,
                     img1);
      if (d.src2_en && !d.src2_is_dst)
        intermediate(d.src2, d.hstep2, d.vstep2, d.hinv2, d.vinv2, d.filt[2], d.filt[3], wp, hp, d.repeat_en,
                     img2);

      for (int y = 0; y < h; y++) begin
        for (int x = 0; x < w; x++) begin
          map_mode(d.mode, x, y, wp, hp, u, v);
          s = d.src1_en ? img1[v*wp+u] : 32'h0;
          if (d.src2_is_dst) begin
            dp = fetch(dst_plane(d), d.dst.x + x, d.dst.y + y);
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
      longint unsigned bit_addr;
      bit [7:0] byte_value;
      if (d.mask.solid) return d.mask.base[31:24];
      mx = d.mask.x + ((x > d.mask.w - 1) ? d.mask.w - 1 : x);
      my = d.mask.y + ((y > d.mask.h - 1) ? d.mask.h - 1 : y);
      if (d.mask.fmt == FMT_A1) begin
        bit_addr = 8 * (d.mask.base + 64'(my) * 64'(d.mask.stride)) + 64'(mx);
        byte_value = mem8(bit_addr >> 3);
        return byte_value[7-int'(bit_addr%8)] ? 255 : 0;
      end
      return fetch(d.mask, mx, my) >> 24;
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

    // RGB-to-YUV matrix, input and output offsets of the CSCD selection
    static function void dst_matrix(tb_desc d, output int m[9], output int p[3], output int q[3]);
      p = '{0, 0, 0};
      q = '{0, 128, 128};
      case (d.cscd)
        1: m = '{2449, 4809, 934, -1382, -2714, 4096, 4096, -3430, -666};
        2: m = '{2104, 4130, 802, -1214, -2384, 3598, 3598, -3013, -585};
        3: m = '{1742, 5859, 591, -939, -3157, 4096, 4096, -3720, -376};
        4: m = '{1496, 5032, 508, -824, -2774, 3598, 3598, -3268, -330};
        5: m = '{2152, 5554, 486, -1144, -2952, 4096, 4096, -3767, -329};
        6: m = '{1848, 4770, 417, -1005, -2593, 3598, 3598, -3309, -289};
        7: begin
          // Tables stay with the queue, so only a job that loads them is modelled
          if (!d.load_coef) unsupported("custom destination CSC without a table load in the job");
          for (int i = 0; i < 9; i++)
            m[i] = int'($signed({mem8(d.table_addr + 64'h0A01 + 64'(2 * i)), mem8(d.table_addr + 64'h0A00 + 64'(2 * i))}));
          for (int i = 0; i < 3; i++) begin
            p[i] = int'($signed({mem8(d.table_addr + 64'h0A13 + 64'(2 * i)), mem8(d.table_addr + 64'h0A12 + 64'(2 * i))}));
            q[i] = int'($signed({mem8(d.table_addr + 64'h0A19 + 64'(2 * i)), mem8(d.table_addr + 64'h0A18 + 64'(2 * i))}));
          end
          return;
        end
        default: begin
          m = '{0, 0, 0, 0, 0, 0, 0, 0, 0};
          if (d.cscd != 0) unsupported($sformatf("destination CSC %0d", d.cscd));
        end
      endcase
      if (d.cscd == 2 || d.cscd == 4 || d.cscd == 6) q[0] = 16;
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
      dst_matrix(d, m, p, q);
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
    // values only the addresses matter and argb is not read.
    static function void pack_rect(tb_desc d, const ref bit [31:0] argb[], input int x0, input int y0,
                                   input int x1, input int y1, input bit values,
                                   ref bit [7:0] bytes[longint unsigned]);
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
                top = pair_chroma(d, argb, x, y, wx0);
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
                  top = pair_chroma(d, argb, x, y, wx0);
                  bottom = pair_chroma(d, argb, x, y + 1, wx0);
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
      if (values) render(d, argb);
      pack_rect(d, argb, wx0, wy0, wx1, wy1, values, bytes);
    endfunction
  endclass

endpackage
