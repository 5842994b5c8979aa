// Testbench constants, random numbers, sparse memory and descriptors
`timescale 1ns / 1ps

package tb_itb_pkg;

  // Bus widths
  localparam int AXIL_ADDR_W = 17;
  localparam int ADDR_W = 40;
  localparam int ID_W = 4;
  localparam int PROT_W = 3;
  localparam int BEAT_W = 256;
  localparam int BEAT_BYTES = 32;
  localparam int SID_W = 16;
  localparam int QUEUES = 16;
  localparam int READ_STREAMS = 6;

  // Queue page
  localparam int QUEUE_PAGE = 'h1000;
  localparam int REG_RING_BASE_LO = 'h000;
  localparam int REG_RING_BASE_HI = 'h004;
  localparam int REG_RING_SIZE = 'h008;
  localparam int REG_HEAD = 'h00C;
  localparam int REG_TAIL = 'h010;
  localparam int REG_WEIGHT = 'h014;
  localparam int REG_CLASS = 'h018;
  localparam int REG_CTRL = 'h01C;
  localparam int REG_STATUS = 'h020;
  localparam int REG_IRQ_STATUS = 'h024;
  localparam int REG_IRQ_ENABLE = 'h028;
  localparam int REG_FAULT_SYN = 'h02C;
  localparam int REG_FAULT_ADDR_LO = 'h030;
  localparam int REG_FAULT_ADDR_HI = 'h034;
  localparam int REG_FAULT_INDEX = 'h038;
  localparam int REG_RD_BYTES_LO = 'h040;
  localparam int REG_RD_BYTES_HI = 'h044;
  localparam int REG_WR_BYTES_LO = 'h048;
  localparam int REG_WR_BYTES_HI = 'h04C;

  localparam bit [31:0] CTRL_ENABLE = 32'h1;
  localparam bit [31:0] CTRL_ABORT = 32'h2;
  localparam bit [31:0] CTRL_RESUME = 32'h4;
  localparam bit [31:0] IRQ_DONE = 32'h1;
  localparam bit [31:0] IRQ_FAULT = 32'h2;
  localparam int STATUS_HALTED_BIT = 8;
  localparam int STATUS_BUSY_BIT = 9;

  // Job states in STATUS
  localparam int ST_IDLE = 0;
  localparam int ST_HALT = 8;

  // Secure and info pages
  localparam int SECURE_PAGE = 'h10000;
  localparam int SECURE_STRIDE = 'h20;
  localparam int SEC_STREAM_ID = 'h00;
  localparam int SEC_PROT = 'h04;
  localparam int SEC_TOK_RATE = 'h08;
  localparam int SEC_TOK_DEPTH = 'h0C;
  localparam int SEC_RD_CAP = 'h10;
  localparam int SEC_QOS = 'h14;
  localparam int SEC_BW_RATE = 'h18;
  localparam int SEC_BW_DEPTH = 'h1C;
  localparam int INFO_PAGE = 'h11000;
  localparam int INFO_ID = 'h000;
  localparam int INFO_VERSION = 'h004;
  localparam int INFO_CONFIG = 'h008;
  localparam int MAP_END = 'h12000;

  localparam bit [31:0] INFO_ID_VALUE = 32'h4732_4442;
  localparam bit [31:0] INFO_VERSION_VALUE = 32'h0001_0000;
  localparam bit [31:0] INFO_CONFIG_VALUE = {8'd96, 8'd32, 8'd0, 8'd16};

  // AXI responses and bursts
  localparam bit [1:0] RESP_OKAY = 2'b00;
  localparam bit [1:0] RESP_SLVERR = 2'b10;
  localparam bit [1:0] RESP_DECERR = 2'b11;
  localparam bit [1:0] BURST_INCR = 2'b01;
  localparam bit [3:0] AXCACHE = 4'b0011;
  localparam bit [2:0] PROT_RESET = 3'b010;

  // Descriptor layout
  localparam int DESC_BYTES = 256;
  localparam int DESC_WORDS = 64;
  localparam int RECORD_OFFSET = 'hE0;
  localparam bit [31:0] RECORD_DONE = 32'h1;

  localparam int OP_FILL = 0;
  localparam int OP_BLEND = 1;
  localparam int OP_ROP = 2;

  // Porter-Duff rules
  localparam int PD_CLEAR = 0;
  localparam int PD_SRC = 1;
  localparam int PD_DST = 2;
  localparam int PD_SRC_OVER = 3;
  localparam int PD_DST_OVER = 4;
  localparam int PD_SRC_IN = 5;
  localparam int PD_DST_IN = 6;
  localparam int PD_SRC_OUT = 7;
  localparam int PD_DST_OUT = 8;
  localparam int PD_SRC_ATOP = 9;
  localparam int PD_DST_ATOP = 10;
  localparam int PD_XOR = 11;
  localparam int PD_PLUS = 12;
  localparam int PD_RULES = 13;

  // Formats
  localparam int FMT_ARGB8888 = 0;
  localparam int FMT_RGB888 = 1;
  localparam int FMT_RGB565 = 2;
  localparam int FMT_ARGB1555 = 3;
  localparam int FMT_ARGB4444 = 4;
  localparam int FMT_A8 = 5;
  localparam int FMT_A1 = 6;
  localparam int FMT_MONO1 = 7;
  localparam int FMT_MONO2 = 8;
  localparam int FMT_MONO4 = 9;
  localparam int FMT_MONO8 = 10;
  localparam int FMT_CLUT8 = 11;
  localparam int FMT_YUV444 = 12;
  localparam int FMT_YUV422 = 13;
  localparam int FMT_YUV420_2P = 14;

  // Fault syndromes
  localparam int SYN_NONE = 'h00;
  localparam int SYN_RD_SLVERR = 'h01;
  localparam int SYN_RD_DECERR = 'h02;
  localparam int SYN_WR_SLVERR = 'h03;
  localparam int SYN_WR_DECERR = 'h04;
  localparam int SYN_ABORT = 'h05;
  localparam int SYN_BAD_FORMAT = 'h10;
  localparam int SYN_BAD_DST_FMT = 'h11;
  localparam int SYN_BAD_OP = 'h12;
  localparam int SYN_BAD_STEP = 'h13;
  localparam int SYN_BAD_POLYPHASE = 'h14;
  localparam int SYN_ODD_EDGE = 'h15;
  localparam int SYN_BAD_GEOMETRY = 'h16;
  localparam int SYN_BAD_SWIZZLE = 'h17;
  localparam int SYN_BAD_SOURCES = 'h18;
  localparam int SYN_BAD_MASK = 'h19;

  // A bus fault or abort stops a job's write bursts within this many cycles
  localparam int WRITE_STOP_CYCLES = 16;

  // Scale steps in 5.24
  localparam int unsigned STEP_ONE = 32'h0100_0000;

  // Swizzles, named by the word from its top byte
  localparam bit [7:0] SWZ_ARGB = 8'hE4;
  localparam bit [7:0] SWZ_ABGR = 8'hC6;
  localparam bit [7:0] SWZ_RGBA = 8'h39;
  localparam bit [7:0] SWZ_BGRA = 8'h1B;

  // Random numbers
  class tb_rng;
    static bit [63:0] state = 64'h9E37_79B9_7F4A_7C15;

    static function void seed(int unsigned value);
      state = {32'h9E37_79B9, value} ^ 64'hD1B5_4A32_D192_ED03;
      if (state == 0) state = 1;
      repeat (8) void'(next());
    endfunction

    static function bit [63:0] next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state;
    endfunction

    static function int unsigned range(int unsigned lo, int unsigned hi);
      if (hi <= lo) return lo;
      return lo + int'(next() % (64'(hi) - 64'(lo) + 1));
    endfunction

    static function bit chance(int unsigned percent);
      return range(0, 99) < percent;
    endfunction

    static function bit [31:0] word();
      return next()[47:16];
    endfunction
  endclass

  // Sparse memory in 32-byte lines. A line never written reads an
  // address-derived pattern, so huge sources take no storage.
  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    bit [1:0]        resp;
    bit              write;
  } tb_err_range_t;

  class tb_memory;
    static bit [255:0] lines[longint unsigned];
    static tb_err_range_t err_ranges[$];

    static function bit [31:0] pattern(longint unsigned addr);
      bit [31:0] x;
      x = addr[33:2] ^ {24'h0, addr[41:34]};
      x = x * 32'h9E37_79B1 + 32'h7F4A_7C15;
      x ^= x >> 15;
      x *= 32'h85EB_CA77;
      x ^= x >> 13;
      return x;
    endfunction

    static function bit [255:0] pattern_line(longint unsigned line);
      bit [255:0] data;
      for (int w = 0; w < 8; w++) data[w*32+:32] = pattern((line << 5) + 64'(w * 4));
      return data;
    endfunction

    static function bit [255:0] get_line(longint unsigned line);
      if (lines.exists(line)) return lines[line];
      return pattern_line(line);
    endfunction

    static function void put_line(longint unsigned line, bit [255:0] data, bit [31:0] strb);
      bit [255:0] cur;
      cur = get_line(line);
      for (int b = 0; b < 32; b++) if (strb[b]) cur[b*8+:8] = data[b*8+:8];
      lines[line] = cur;
    endfunction

    static function bit [7:0] rd8(longint unsigned addr);
      bit [255:0] data;
      data = get_line(addr >> 5);
      return data[(addr%32)*8+:8];
    endfunction

    static function void wr8(longint unsigned addr, bit [7:0] value);
      bit [255:0] data;
      data = '0;
      data[(addr%32)*8+:8] = value;
      put_line(addr >> 5, data, 32'h1 << (addr % 32));
    endfunction

    static function bit [31:0] rd32(longint unsigned addr);
      bit [255:0] data;
      if (addr % 4 == 0) begin
        data = get_line(addr >> 5);
        return data[(addr%32)*8+:32];
      end
      return {rd8(addr + 3), rd8(addr + 2), rd8(addr + 1), rd8(addr)};
    endfunction

    static function void wr32(longint unsigned addr, bit [31:0] value);
      for (int b = 0; b < 4; b++) wr8(addr + 64'(b), value[b*8+:8]);
    endfunction

    // Fill a region with random data so every test starts from its own content
    static function void randomize_region(longint unsigned addr, longint unsigned bytes);
      for (longint unsigned a = addr; a < addr + bytes; a += 4) wr32(a, tb_rng::word());
    endfunction

    static function void add_error(longint unsigned lo, longint unsigned hi, bit [1:0] resp,
                                   bit write);
      tb_err_range_t r;
      r.lo = lo;
      r.hi = hi;
      r.resp = resp;
      r.write = write;
      err_ranges.push_back(r);
    endfunction

    static function void clear_errors();
      err_ranges.delete();
    endfunction

    // Response for a burst: the first range that overlaps it
    static function bit [1:0] error_for(longint unsigned addr, int bytes, bit write);
      foreach (err_ranges[i]) begin
        if (err_ranges[i].write == write && addr < err_ranges[i].hi &&
            addr + 64'(bytes) > err_ranges[i].lo)
          return err_ranges[i].resp;
      end
      return RESP_OKAY;
    endfunction

    static function void reset_all();
      lines.delete();
      err_ranges.delete();
    endfunction
  endclass

  // Surface block of a descriptor
  typedef struct {
    longint unsigned base;
    int              fmt;
    bit              premul;
    bit              solid;
    bit [7:0]        swz;
    int              stride;
    int              stride1;
    int              width;
    int              height;
    int              x;
    int              y;
    int              w;
    int              h;
    longint unsigned base1;
  } tb_surf_t;

  // Bytes per pixel for alignment and addressing, 0 for the sub-byte formats
  function automatic int bytes_per_pixel(int fmt);
    case (fmt)
      FMT_ARGB8888, FMT_YUV444: return 4;
      FMT_RGB888: return 3;
      FMT_RGB565, FMT_ARGB1555, FMT_ARGB4444, FMT_YUV422: return 2;
      FMT_A8, FMT_MONO8, FMT_CLUT8, FMT_YUV420_2P: return 1;
      default: return 0;
    endcase
  endfunction

  function automatic int sub_byte_bits(int fmt);
    case (fmt)
      FMT_A1, FMT_MONO1: return 1;
      FMT_MONO2: return 2;
      FMT_MONO4: return 4;
      default: return 0;
    endcase
  endfunction

  // Bytes of one plane 0 row of a surface width wide
  function automatic longint unsigned row_bytes(int fmt, int width);
    if (fmt == FMT_YUV422) return 64'((width + 1) / 2) * 4;
    if (bytes_per_pixel(fmt) != 0) return 64'(width) * 64'(bytes_per_pixel(fmt));
    return (64'(width) * 64'(sub_byte_bits(fmt)) + 7) / 8;
  endfunction

  // CSC selections
  localparam int CSC_NONE = 0;
  localparam int CSC_BT601_FULL = 1;
  localparam int CSC_BT601_LIMIT = 2;
  localparam int CSC_BT709_FULL = 3;
  localparam int CSC_BT709_LIMIT = 4;
  localparam int CSC_BT2020_FULL = 5;
  localparam int CSC_BT2020_LIMIT = 6;
  localparam int CSC_CUSTOM = 7;

  // Table block layout
  localparam int TBL_CLUT = 'h000;
  localparam int TBL_HCOEF = 'h400;
  localparam int TBL_VCOEF = 'h800;
  localparam int TBL_CSC_M = 'hA00;
  localparam int TBL_CSC_P = 'hA12;
  localparam int TBL_CSC_Q = 'hA18;
  localparam int TBL_BYTES = 'hA20;
  localparam int PHASES = 64;
  localparam int HTAPS = 8;
  localparam int VTAPS = 4;

  // Tables of one queue, as its last loads left them
  class tb_tables;
    bit [31:0] clut[256];
    int        hcoef[PHASES][HTAPS];
    int        vcoef[PHASES][VTAPS];
    int        csc_m[9];
    int        csc_p[3];
    int        csc_q[3];
    bit        clut_loaded;
    bit        coef_loaded;

    // Filter taps keep bits [9:0] as a signed value
    static function int tap(bit [15:0] half);
      return int'(signed'(half[9:0]));
    endfunction

    static function bit [15:0] rd16(longint unsigned addr);
      return {tb_memory::rd8(addr + 1), tb_memory::rd8(addr)};
    endfunction

    // A copy with the tables of one block loaded over it
    function tb_tables loaded(longint unsigned addr, bit clut_load, bit coef_load);
      tb_tables t;
      t = new();
      t.clut = clut;
      t.hcoef = hcoef;
      t.vcoef = vcoef;
      t.csc_m = csc_m;
      t.csc_p = csc_p;
      t.csc_q = csc_q;
      t.clut_loaded = clut_loaded || clut_load;
      t.coef_loaded = coef_loaded || coef_load;
      if (clut_load)
        for (int i = 0; i < 256; i++) t.clut[i] = tb_memory::rd32(addr + TBL_CLUT + 64'(4 * i));
      if (coef_load) begin
        for (int p = 0; p < PHASES; p++) begin
          for (int k = 0; k < HTAPS; k++) t.hcoef[p][k] = tap(rd16(addr + TBL_HCOEF + 64'(16 * p + 2 * k)));
          for (int k = 0; k < VTAPS; k++) t.vcoef[p][k] = tap(rd16(addr + TBL_VCOEF + 64'(8 * p + 2 * k)));
        end
        for (int i = 0; i < 9; i++) t.csc_m[i] = int'(signed'(rd16(addr + TBL_CSC_M + 64'(2 * i))));
        for (int i = 0; i < 3; i++) begin
          t.csc_p[i] = int'(signed'(rd16(addr + TBL_CSC_P + 64'(2 * i))));
          t.csc_q[i] = int'(signed'(rd16(addr + TBL_CSC_Q + 64'(2 * i))));
        end
      end
      return t;
    endfunction

    // A copy after a load of these kinds ended in a fault or an abort, which leaves them undefined
    function tb_tables invalidated(bit clut_kind, bit coef_kind);
      tb_tables t;
      t = loaded(0, 1'b0, 1'b0);
      if (clut_kind) t.clut_loaded = 0;
      if (coef_kind) t.coef_loaded = 0;
      return t;
    endfunction
  endclass

  function automatic tb_surf_t make_surf(longint unsigned base, int fmt, int width, int height,
                                         int stride = 0);
    tb_surf_t s;
    s.base = base;
    s.fmt = fmt;
    s.premul = 1;
    s.solid = 0;
    s.swz = SWZ_ARGB;
    s.stride = (stride != 0) ? stride : width * ((bytes_per_pixel(fmt) != 0) ? bytes_per_pixel(fmt) : 1);
    s.stride1 = 0;
    s.width = width;
    s.height = height;
    s.x = 0;
    s.y = 0;
    s.w = width;
    s.h = height;
    s.base1 = 0;
    return s;
  endfunction

  function automatic tb_surf_t solid_surf(bit [31:0] color, int w, int h);
    tb_surf_t s;
    s = make_surf(0, FMT_ARGB8888, w, h, 4);
    s.base = 64'(color);
    s.solid = 1;
    return s;
  endfunction

  // Inverse step in 8.24, round(2^48 / step)
  function automatic bit [31:0] step_inverse(bit [31:0] step);
    longint unsigned num;
    if (step == 0) return 0;
    num = 64'h1_0000_0000_0000;
    return 32'((num + 64'(step) / 2) / 64'(step));
  endfunction

  class tb_desc;
    tb_surf_t        src1;
    tb_surf_t        src2;
    tb_surf_t        mask;
    tb_surf_t        dst;
    int              op;
    int              rule;
    bit [7:0]        rop;
    int              mode;
    bit              src2_is_dst;
    bit              src1_en;
    bit              src2_en;
    bit              mask_en;
    bit              repeat_en;
    bit              fence_waive;
    bit              irq_en;
    bit              dither;
    bit              load_clut;
    bit              load_coef;
    bit [31:0]       fill;
    bit [7:0]        galpha;
    bit [3:0]        csc1;
    bit [3:0]        csc2;
    bit [3:0]        cscd;
    bit [3:0]        clip_en;
    bit [3:0]        filt;
    bit [31:0]       brush_fg;
    bit [31:0]       brush_bg;
    bit [63:0]       brush;
    int              brush_ox;
    int              brush_oy;
    longint unsigned table_addr;
    int              clip_x0[4];
    int              clip_y0[4];
    int              clip_x1[4];
    int              clip_y1[4];
    bit [31:0]       hstep1;
    bit [31:0]       vstep1;
    bit [31:0]       hstep2;
    bit [31:0]       vstep2;
    bit [31:0]       hinv1;
    bit [31:0]       vinv1;
    bit [31:0]       hinv2;
    bit [31:0]       vinv2;
    bit              raw_valid;
    bit [31:0]       raw[DESC_WORDS];

    // Tables in force for the job, set when it is placed in its ring
    tb_tables        tables;

    function new();
      tb_surf_t none;
      none = make_surf(0, FMT_ARGB8888, 0, 0, 0);
      src1 = none;
      src2 = none;
      mask = none;
      dst = none;
      op = OP_FILL;
      rule = PD_SRC;
      rop = 8'hCC;
      mode = 0;
      galpha = 8'hFF;
      fill = 32'hFF00_0000;
      hstep1 = STEP_ONE;
      vstep1 = STEP_ONE;
      hstep2 = STEP_ONE;
      vstep2 = STEP_ONE;
      irq_en = 1;
      brush_fg = 32'hFFFF_FFFF;
      brush_bg = 32'hFF00_0000;
      brush = 64'h55AA_55AA_55AA_55AA;
      fix_inverses();
    endfunction

    function void fix_inverses();
      hinv1 = step_inverse(hstep1);
      vinv1 = step_inverse(vstep1);
      hinv2 = step_inverse(hstep2);
      vinv2 = step_inverse(vstep2);
    endfunction

    function void set_clip(int k, int x0, int y0, int x1, int y1);
      clip_en[k] = 1;
      clip_x0[k] = x0;
      clip_y0[k] = y0;
      clip_x1[k] = x1;
      clip_y1[k] = y1;
    endfunction

    static function void pack_surf(tb_surf_t s, ref bit [31:0] w[DESC_WORDS], input int at);
      w[at+0] = s.base[31:0];
      w[at+1] = {8'h0, s.swz, 1'b0, s.solid, s.premul, 5'(s.fmt), s.base[39:32]};
      w[at+2] = {16'(s.stride1), 16'(s.stride)};
      w[at+3] = {2'b0, 14'(s.height), 2'b0, 14'(s.width)};
      w[at+4] = {2'b0, 14'(s.y), 2'b0, 14'(s.x)};
      w[at+5] = {2'b0, 14'(s.h), 2'b0, 14'(s.w)};
      w[at+6] = s.base1[31:0];
      w[at+7] = {24'h0, s.base1[39:32]};
    endfunction

    function void pack(ref bit [31:0] w[DESC_WORDS]);
      if (raw_valid) begin
        w = raw;
        return;
      end
      foreach (w[i]) w[i] = 0;
      pack_surf(src1, w, 0);
      pack_surf(src2, w, 8);
      pack_surf(mask, w, 16);
      pack_surf(dst, w, 24);
      w[32] = {3'(brush_oy), load_coef, load_clut, dither, irq_en, fence_waive, repeat_en,
               mask_en, src2_en, src1_en, src2_is_dst, 3'(mode), rop, 4'(rule), 2'b0, 2'(op)};
      w[33] = fill;
      w[34] = {1'b0, 3'(brush_ox), filt, clip_en, cscd, csc2, csc1, galpha};
      w[35] = brush_fg;
      w[36] = brush_bg;
      w[37] = brush[31:0];
      w[38] = brush[63:32];
      w[39] = table_addr[39:8];
      for (int k = 0; k < 4; k++) begin
        w[40+2*k] = {2'b0, 14'(clip_y0[k]), 2'b0, 14'(clip_x0[k])};
        w[41+2*k] = {2'b0, 14'(clip_y1[k]), 2'b0, 14'(clip_x1[k])};
      end
      w[48] = hstep1;
      w[49] = vstep1;
      w[50] = hstep2;
      w[51] = vstep2;
      w[52] = hinv1;
      w[53] = vinv1;
      w[54] = hinv2;
      w[55] = vinv2;
    endfunction

    function string describe();
      return $sformatf("op %0d rule %0d rop %02x mode %0d dst %0dx%0d at (%0d,%0d) of %0dx%0d csc %0d/%0d/%0d",
                       op, rule, rop, mode, dst.w, dst.h, dst.x, dst.y, dst.width, dst.height, csc1,
                       csc2, cscd);
    endfunction
  endclass

endpackage
