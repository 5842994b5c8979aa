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

    // Expected destination words of the whole rect, row-major, before the write rule.
    // A job whose read plane meets its destination and is no plain translation runs
    // as tiles in a fixed order, each reading memory as the earlier tiles left it.
    static function void compute(tb_desc d, ref bit [31:0] result[]);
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
      longint unsigned addr;
      bit [31:0] word;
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
                    plane.stride == d.dst.stride && bytes_per_pixel(plane.fmt) == 4;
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
          for (int y = by; y < by + ts; y++) begin
            for (int x = bx; x < bx + ts; x++) begin
              if (x < wx0 || x >= wx1 || y < wy0 || y >= wy1) continue;
              word = tile_result[(y-d.dst.y)*d.dst.w+(x-d.dst.x)];
              result[(y-d.dst.y)*d.dst.w+(x-d.dst.x)] = word;
              if (!in_window(d, x, y)) continue;
              addr = d.dst.base + 64'(y) * 64'(d.dst.stride) + 64'(x) * 4;
              for (int b = 0; b < 4; b++) overlay[addr+64'(b)] = word[b*8+:8];
            end
          end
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
      if (d.dst.fmt != FMT_ARGB8888) unsupported($sformatf("destination format %0d", d.dst.fmt));
      if (d.op == OP_FILL) begin
        foreach (result[i]) result[i] = encode(d.dst.swz, d.fill);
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
          m = (d.op == OP_BLEND && d.mask_en) ? int'(rect_sample(d.mask, x, y) >> 24) : 255;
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
          result[y*w+x] = encode(d.dst.swz, o);
        end
      end
    endfunction
  endclass

endpackage
