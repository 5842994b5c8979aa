// Job dumps for the NumPy and ffmpeg checks, enabled by +DUMP_DIR=<dir>
`timescale 1ns / 1ps

package tb_itb_dump_pkg;
  import tb_itb_pkg::*;

  class tb_dump;
    static bit    probed = 0;
    static string dir = "";

    // Rect bytes of each surface as the job read them, keyed by job and surface
    static bit [7:0]        taken[string][];
    static longint unsigned taken_lo[string];
    static int              taken_row_bytes[string];
    static int              taken_rows[string];

    // Bytes each job wrote, as written, since another job may write them again before it completes
    static bit [7:0]        own[int][longint unsigned];

    static function bit active();
      if (!probed) begin
        probed = 1;
        if (!$value$plusargs("DUMP_DIR=%s", dir)) dir = "";
      end
      return dir != "";
    endfunction

    static function int bits_per_pixel(int fmt);
      case (fmt)
        FMT_ARGB8888, FMT_YUV444: return 32;
        FMT_RGB888: return 24;
        FMT_RGB565, FMT_ARGB1555, FMT_ARGB4444, FMT_YUV422: return 16;
        FMT_A1, FMT_MONO1: return 1;
        FMT_MONO2: return 2;
        FMT_MONO4: return 4;
        default: return 8;
      endcase
    endfunction

    // Copy the bytes of rows [y0, y0 + rows) from byte lo to byte hi of each row
    static function void take(string key, longint unsigned base, int stride, int y0, int rows,
                              longint unsigned lo, longint unsigned hi);
      longint unsigned row;
      int width;
      width = int'(hi - lo);
      taken[key] = new[width * rows];
      taken_lo[key] = lo;
      taken_row_bytes[key] = width;
      taken_rows[key] = rows;
      for (int j = 0; j < rows; j++) begin
        row = base + 64'(y0 + j) * 64'(stride);
        for (int i = 0; i < width; i++) taken[key][j*width+i] = tb_memory::rd8(row + lo + 64'(i));
      end
    endfunction

    static function void take_surface(string key, tb_surf_t s);
      longint unsigned lo;
      longint unsigned hi;
      int bits;
      if (s.solid || s.w <= 0 || s.h <= 0) return;
      bits = bits_per_pixel(s.fmt);
      lo = (64'(s.x) * 64'(bits)) / 8;
      hi = (64'(s.x + s.w) * 64'(bits) + 7) / 8;
      if (s.fmt == FMT_YUV422) begin
        lo = 64'(s.x >> 1) * 4;
        hi = 64'((s.x + s.w + 1) >> 1) * 4;
      end
      take(key, s.base, s.stride, s.y, s.h, lo, hi);

      // Chroma plane of two-plane 4:2:0
      if (s.fmt == FMT_YUV420_2P)
        take({key, "_p1"}, s.base1, s.stride1, s.y >> 1, ((s.y + s.h - 1) >> 1) - (s.y >> 1) + 1,
             64'(s.x >> 1) * 2, 64'((s.x + s.w - 1) >> 1) * 2 + 2);
    endfunction

    // Sources and mask as they stand when the job first reads
    static function void capture(int serial, tb_desc d);
      string tag;
      string stale[$];
      tag = $sformatf("%0d_", serial);
      foreach (taken[key])
        if (key.len() > tag.len() && key.substr(0, tag.len() - 1) == tag) stale.push_back(key);
      foreach (stale[i]) begin
        taken.delete(stale[i]);
        taken_lo.delete(stale[i]);
        taken_row_bytes.delete(stale[i]);
        taken_rows.delete(stale[i]);
      end
      own.delete(serial);
      if (d.op == OP_FILL) return;
      if (d.src1_en) take_surface({tag, "src1"}, d.src1);
      if (d.src2_en && !d.src2_is_dst) take_surface({tag, "src2"}, d.src2);
      if (d.mask_en) take_surface({tag, "mask"}, d.mask);
    endfunction

    static function void wrote(int serial, longint unsigned addr, bit [7:0] value);
      own[serial][addr] = value;
    endfunction

    static function void put_surface(int fd, string name, tb_surf_t s);
      $fwrite(fd, "%s.base=0x%0h\n%s.base1=0x%0h\n", name, s.base, name, s.base1);
      $fwrite(fd, "%s.format=%0d\n%s.premult=%0d\n%s.solid=%0d\n%s.swizzle=0x%02h\n", name, s.fmt,
              name, s.premul, name, s.solid, name, s.swz);
      $fwrite(fd, "%s.stride=%0d\n%s.stride1=%0d\n%s.width=%0d\n%s.height=%0d\n", name, s.stride,
              name, s.stride1, name, s.width, name, s.height);
      $fwrite(fd, "%s.x=%0d\n%s.y=%0d\n%s.w=%0d\n%s.h=%0d\n", name, s.x, name, s.y, name, s.w, name,
              s.h);
    endfunction

    static function void put_bytes(string path, bit [7:0] data[]);
      int fd;
      fd = $fopen(path, "wb");
      foreach (data[i]) $fwrite(fd, "%c", data[i]);
      $fclose(fd);
    endfunction

    // Header, inputs and the destination before and after one completed job. The
    // after image holds this job's own bytes as written. In flags.bin bit 0 marks
    // bytes another job of the test wrote and bit 1 bytes this job wrote.
    static function void finish(string test, int unsigned seed, int serial, int queue, int index,
                                tb_desc d, longint unsigned snap_lo, const ref bit [7:0] snap[],
                                const ref bit other[]);
      string path;
      string tag;
      string name;
      int fd;
      bit [7:0] after[];
      bit [7:0] flags[];
      int x1;
      int y1;

      path = $sformatf("%s/%s_%0d_%0d", dir, test, seed, serial);
      void'($system({"mkdir -p ", path}));
      fd = $fopen({path, "/job.txt"}, "w");
      if (fd == 0) begin
        $display("ERROR dump: cannot write %s/job.txt", path);
        return;
      end

      // Job fields
      $fwrite(fd, "test=%s\nseed=%0d\njob=%0d\nqueue=%0d\nindex=%0d\n", test, seed, serial, queue, index);
      $fwrite(fd, "op=%0d\nrule=%0d\nrop3=0x%02h\nmode=%0d\n", d.op, d.rule, d.rop, d.mode);
      $fwrite(fd, "src1_en=%0d\nsrc2_en=%0d\nsrc2_is_dst=%0d\nmask_en=%0d\nrepeat=%0d\n", d.src1_en,
              d.src2_en, d.src2_is_dst, d.mask_en, d.repeat_en);
      $fwrite(fd, "fence_waive=%0d\ndither=%0d\nload_clut=%0d\nload_coef=%0d\n", d.fence_waive, d.dither,
              d.load_clut, d.load_coef);
      $fwrite(fd, "fill=0x%08h\ngalpha=%0d\ncsc1=%0d\ncsc2=%0d\ncscd=%0d\nfilter=0x%0h\n", d.fill,
              d.galpha, d.csc1, d.csc2, d.cscd, d.filt);
      $fwrite(fd, "brush=0x%016h\nbrush_fg=0x%08h\nbrush_bg=0x%08h\nbrush_ox=%0d\nbrush_oy=%0d\n",
              d.brush, d.brush_fg, d.brush_bg, d.brush_ox, d.brush_oy);
      $fwrite(fd, "s1_hstep=0x%08h\ns1_vstep=0x%08h\ns2_hstep=0x%08h\ns2_vstep=0x%08h\n", d.hstep1,
              d.vstep1, d.hstep2, d.vstep2);
      $fwrite(fd, "s1_hinv=0x%08h\ns1_vinv=0x%08h\ns2_hinv=0x%08h\ns2_vinv=0x%08h\n", d.hinv1, d.vinv1,
              d.hinv2, d.vinv2);
      $fwrite(fd, "clip_en=0x%0h\n", d.clip_en);
      for (int k = 0; k < 4; k++)
        $fwrite(fd, "clip%0d=%0d,%0d,%0d,%0d\n", k, d.clip_x0[k], d.clip_y0[k], d.clip_x1[k],
                d.clip_y1[k]);
      put_surface(fd, "src1", d.src1);
      put_surface(fd, "src2", d.src2);
      put_surface(fd, "mask", d.mask);
      put_surface(fd, "dst", d.dst);

      // Chroma plane of a two-plane destination as the job left it
      tag = $sformatf("%0d_", serial);
      x1 = (d.dst.x + d.dst.w < d.dst.width) ? d.dst.x + d.dst.w : d.dst.width;
      y1 = (d.dst.y + d.dst.h < d.dst.height) ? d.dst.y + d.dst.h : d.dst.height;
      if (d.dst.fmt == FMT_YUV420_2P && x1 > d.dst.x && y1 > d.dst.y)
        take({tag, "dst_p1"}, d.dst.base1, d.dst.stride1, d.dst.y >> 1, ((y1 - 1) >> 1) - (d.dst.y >> 1) + 1,
             64'(d.dst.x >> 1) * 2, 64'((x1 - 1) >> 1) * 2 + 2);

      // Surface bytes read by the job
      foreach (taken[key])
        if (key.len() > tag.len() && key.substr(0, tag.len() - 1) == tag) begin
          name = key.substr(tag.len(), key.len() - 1);
          $fwrite(fd, "%s.file=%s.bin\n%s.span_lo=%0d\n%s.row_bytes=%0d\n%s.rows=%0d\n", name, name,
                  name, taken_lo[key], name, taken_row_bytes[key], name, taken_rows[key]);
          put_bytes({path, "/", name, ".bin"}, taken[key]);
        end

      // Tables in force, in the layout of the table block
      if (d.tables != null && (d.tables.clut_loaded || d.tables.coef_loaded)) begin
        bit [7:0] block[];
        block = new[TBL_BYTES];
        for (int i = 0; i < 256; i++)
          for (int b = 0; b < 4; b++) block[TBL_CLUT+4*i+b] = d.tables.clut[i][b*8+:8];
        for (int p = 0; p < PHASES; p++) begin
          for (int k = 0; k < HTAPS; k++) {block[TBL_HCOEF+16*p+2*k+1], block[TBL_HCOEF+16*p+2*k]} = 16'(d.tables.hcoef[p][k]);
          for (int k = 0; k < VTAPS; k++) {block[TBL_VCOEF+8*p+2*k+1], block[TBL_VCOEF+8*p+2*k]} = 16'(d.tables.vcoef[p][k]);
        end
        for (int i = 0; i < 9; i++) {block[TBL_CSC_M+2*i+1], block[TBL_CSC_M+2*i]} = 16'(d.tables.csc_m[i]);
        for (int i = 0; i < 3; i++) begin
          {block[TBL_CSC_P+2*i+1], block[TBL_CSC_P+2*i]} = 16'(d.tables.csc_p[i]);
          {block[TBL_CSC_Q+2*i+1], block[TBL_CSC_Q+2*i]} = 16'(d.tables.csc_q[i]);
        end
        $fwrite(fd, "tables.file=tables.bin\n");
        put_bytes({path, "/tables.bin"}, block);
      end

      // Destination region from 64 bytes before the surface to 64 bytes past it
      after = new[snap.size()];
      flags = new[snap.size()];
      foreach (after[i]) begin
        after[i] = tb_memory::rd8(snap_lo + 64'(i));
        flags[i] = 8'(other[i]);
        if (own.exists(serial) && own[serial].exists(snap_lo + 64'(i))) begin
          after[i] = own[serial][snap_lo+64'(i)];
          flags[i][1] = 1'b1;
        end
      end
      own.delete(serial);
      $fwrite(fd, "region.lo=0x%0h\nregion.bytes=%0d\n", snap_lo, snap.size());
      $fclose(fd);
      put_bytes({path, "/dst_before.bin"}, snap);
      put_bytes({path, "/dst_after.bin"}, after);
      put_bytes({path, "/flags.bin"}, flags);
    endfunction
  endclass

endpackage
