// Unit testbench of the packer: every destination format against a byte model of the
// destination packing, dither, color conversion and destination write rules
module tb_itb_pack;
  import itb_pkg::*;

  localparam int unsigned TIMEOUT = 400000;
  localparam int unsigned JOBS = 160;
  localparam int unsigned REGION = 'h10_0000;
  localparam int unsigned MAX_W = 80;
  localparam int unsigned MAX_H = 40;

  logic         clk;
  logic         rst_n;
  logic         cmd_valid;
  logic         cmd_ready;
  itb_packcmd_t cmd;
  logic         px_valid;
  logic         px_ready;
  itb_px4_t     px;
  logic         treq_valid;
  logic         treq_ready;
  itb_treq_t    treq;
  logic         tbeat_valid;
  itb_tbeat_t   tbeat;
  logic         tinval_valid;
  itb_queue_t   tinval_queue;
  logic         beat_valid;
  logic         beat_ready;
  itb_wbeat_t   beat;

  itb_pack u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cmd_valid   (cmd_valid),
      .o_cmd_ready   (cmd_ready),
      .i_cmd         (cmd),
      .i_px_valid    (px_valid),
      .o_px_ready    (px_ready),
      .i_px          (px),
      .o_treq_valid  (treq_valid),
      .i_treq_ready  (treq_ready),
      .o_treq        (treq),
      .i_tbeat_valid (tbeat_valid),
      .i_tbeat       (tbeat),
      .i_tinval_valid(tinval_valid),
      .i_tinval_queue(tinval_queue),
      .o_beat_valid  (beat_valid),
      .i_beat_ready  (beat_ready),
      .o_beat        (beat)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Stimulus queues and the expected memory image
  itb_packcmd_t         cmd_q            [     $];
  itb_px4_t             px_q             [     $];
  itb_tag_t             marker_q         [     $];
  logic                 marker_eoj_q     [     $];
  int unsigned          marker_job_q     [     $];
  logic         [  7:0] expect_mem       [longint unsigned];
  int unsigned          expect_job       [longint unsigned];
  int unsigned          write_count      [longint unsigned];
  logic         [  7:0] actual_mem       [longint unsigned];
  int unsigned          job_bytes        [int unsigned];
  int unsigned          job_written      [int unsigned];
  itb_tag_t             job_tag          [int unsigned];

  // Custom matrix of each queue's table slot
  logic         [255:0] table_slot       [QUEUES];

  int unsigned          errors = 0;
  int unsigned          cycle = 0;
  int unsigned          gap_pct = 10;
  int unsigned          out_gap_pct = 10;

  localparam int DITHER[4][4] = '{'{0, 8, 2, 10}, '{12, 4, 14, 6}, '{3, 11, 1, 9}, '{15, 7, 13, 5}};
  localparam int PRESET[7][9] = '{
      '{0, 8192, 0, 0, 0, 8192, 8192, 0, 0},
      '{2449, 4809, 934, -1382, -2714, 4096, 4096, -3430, -666},
      '{2104, 4130, 802, -1214, -2384, 3598, 3598, -3013, -585},
      '{1742, 5859, 591, -939, -3157, 4096, 4096, -3720, -376},
      '{1496, 5032, 508, -824, -2774, 3598, 3598, -3268, -330},
      '{2152, 5554, 486, -1144, -2952, 4096, 4096, -3767, -329},
      '{1848, 4770, 417, -1005, -2593, 3598, 3598, -3309, -289}
  };

  // Job under construction
  typedef struct {
    int unsigned     index;
    itb_tag_t        tag;
    itb_fmt_e        fmt;
    logic [7:0]      swizzle;
    logic            dither;
    itb_csc_e        csc;
    logic [3:0]      load_no;
    longint unsigned base;
    longint unsigned base1;
    int              stride;
    int              stride1;
    int              wx0;
    int              wy0;
    int              wx1;
    int              wy1;
    logic [3:0]      clip_en;
    itb_rect_t       clip[4];
    int              m[9];
    int              p[3];
    int              q[3];
  } job_t;

  function automatic int bpp(itb_fmt_e fmt);
    case (fmt)
      FMT_ARGB8888, FMT_YUV444: return 4;
      FMT_RGB888: return 3;
      FMT_RGB565, FMT_ARGB1555, FMT_ARGB4444, FMT_YUV422: return 2;
      default: return 1;
    endcase
  endfunction

  function automatic bit subsampled(itb_fmt_e fmt);
    return fmt == FMT_YUV422 || fmt == FMT_YUV420_2P;
  endfunction

  function automatic bit is_yuv(itb_fmt_e fmt);
    return fmt == FMT_YUV444 || subsampled(fmt);
  endfunction

  function automatic int clamp(int value);
    return value < 0 ? 0 : (value > 255 ? 255 : value);
  endfunction

  function automatic int signed16(logic [15:0] value);
    return int'(signed'(value));
  endfunction

  // Destination packing: written flag of a pixel
  function automatic bit written(const ref job_t job, input int x, int y);
    bit in_clip;
    if (x < job.wx0 || x >= job.wx1 || y < job.wy0 || y >= job.wy1) return 0;
    if (job.clip_en == 0) return 1;
    in_clip = 0;
    for (int k = 0; k < 4; k++) begin
      if (job.clip_en[k] && x >= int'(job.clip[k].x0) && x < int'(job.clip[k].x1) &&
          y >= int'(job.clip[k].y0) && y < int'(job.clip[k].y1))
        in_clip = 1;
    end
    return in_clip;
  endfunction

  // Color space conversion, RGB in and Y, U, V out
  function automatic void to_yuv(const ref job_t job, input itb_argb_t argb, output int yuv[3]);
    int in[3];
    in = '{int'(argb[23:16]), int'(argb[15:8]), int'(argb[7:0])};
    for (int i = 0; i < 3; i++) begin
      longint sum;
      sum = 4096;
      for (int j = 0; j < 3; j++) sum += longint'(job.m[3*i+j]) * longint'(in[j] - job.p[j]);
      yuv[i] = clamp(int'(sum >>> 13) + job.q[i]);
    end
  endfunction

  function automatic int reduce(int c, int k, bit dither, int x, int y);
    int raised;
    raised = c;
    if (dither) raised = c + (DITHER[y&3][x&3] >> (4 - k));
    if (raised > 255) raised = 255;
    return raised >> k;
  endfunction

  function automatic void put(const ref job_t job, input longint unsigned addr, logic [7:0] value);
    if (expect_mem.exists(addr)) begin
      $display("ERROR: model writes 0x%0h twice", addr);
      errors++;
    end
    expect_mem[addr] = value;
    expect_job[addr] = job.index;
    job_bytes[job.index]++;
  endfunction

  function automatic void put_word(const ref job_t job, input longint unsigned addr,
                                   logic [7:0] comps[4]);
    // comps in the swizzle's order of fields [7:6], [5:4], [3:2], [1:0]
    for (int f = 0; f < 4; f++) put(job, addr + longint'(job.swizzle[6-2*f+:2]), comps[f]);
  endfunction

  // Expected bytes of the whole window
  task automatic model_job(const ref job_t job, const ref itb_argb_t image[][]);
    int w;
    int h;
    int yuv_img[][] [3];
    int pair_u [][];
    int pair_v [][];
    w = job.wx1 - job.wx0;
    h = job.wy1 - job.wy0;
    yuv_img = new[h];
    pair_u = new[h];
    pair_v = new[h];
    for (int r = 0; r < h; r++) begin
      yuv_img[r] = new[w];
      pair_u[r]  = new[w];
      pair_v[r]  = new[w];
      for (int c = 0; c < w; c++) begin
        int yuv[3];
        to_yuv(job, image[r][c], yuv);
        yuv_img[r][c] = yuv;
      end
      // Horizontal chroma of each pair, left neighbour replicated at the window edge
      for (int c = 0; c + 1 < w; c += 2) begin
        int left;
        left = (c == 0) ? c : c - 1;
        pair_u[r][c] = (yuv_img[r][left][1] + 2 * yuv_img[r][c][1] + yuv_img[r][c+1][1] + 2) >> 2;
        pair_v[r][c] = (yuv_img[r][left][2] + 2 * yuv_img[r][c][2] + yuv_img[r][c+1][2] + 2) >> 2;
      end
    end

    for (int r = 0; r < h; r++) begin
      for (int c = 0; c < w; c++) begin
        int x;
        int y;
        itb_argb_t p;
        longint unsigned addr;
        logic [7:0] a, red, green, blue;
        x = job.wx0 + c;
        y = job.wy0 + r;
        p = image[r][c];
        {a, red, green, blue} = p;
        if (!written(job, x, y)) continue;
        addr = job.base + longint'(y) * job.stride + longint'(x) * bpp(job.fmt);
        case (job.fmt)
          FMT_ARGB8888: put_word(job, addr, '{a, red, green, blue});
          FMT_YUV444:
          put_word(job, addr,
                   '{a, 8'(yuv_img[r][c][0]), 8'(yuv_img[r][c][1]), 8'(yuv_img[r][c][2])});
          FMT_RGB888: begin
            put(job, addr, blue);
            put(job, addr + 1, green);
            put(job, addr + 2, red);
          end
          FMT_RGB565, FMT_ARGB1555, FMT_ARGB4444: begin
            logic [15:0] word;
            if (job.fmt == FMT_RGB565) begin
              word = {
                5'(reduce(red, 3, job.dither, x, y)),
                6'(reduce(green, 2, job.dither, x, y)),
                5'(reduce(blue, 3, job.dither, x, y))
              };
            end else if (job.fmt == FMT_ARGB1555) begin
              word = {
                a[7],
                5'(reduce(red, 3, job.dither, x, y)),
                5'(reduce(green, 3, job.dither, x, y)),
                5'(reduce(blue, 3, job.dither, x, y))
              };
            end else begin
              word = {
                a[7:4],
                4'(reduce(red, 4, job.dither, x, y)),
                4'(reduce(green, 4, job.dither, x, y)),
                4'(reduce(blue, 4, job.dither, x, y))
              };
            end
            put(job, addr, word[7:0]);
            put(job, addr + 1, word[15:8]);
          end
          FMT_A8: put(job, addr, a);
          FMT_MONO8: put(job, addr, 8'((2449 * red + 4809 * green + 934 * blue + 4096) >> 13));
          FMT_YUV422: begin
            if ((c & 1) == 0) begin
              put_word(job, addr,
                       '{
                           8'(yuv_img[r][c][0]),
                           8'(pair_u[r][c]),
                           8'(yuv_img[r][c+1][0]),
                           8'(pair_v[r][c])
                       });
            end
          end
          FMT_YUV420_2P: begin
            put(job, addr, 8'(yuv_img[r][c][0]));
            if ((c & 1) == 0 && (r & 1) == 0) begin
              longint unsigned addr1;
              int u;
              int v;
              addr1 = job.base1 + longint'(y >> 1) * job.stride1 + longint'(x);
              u = (pair_u[r][c] + pair_u[r+1][c] + 1) >> 1;
              v = (pair_v[r][c] + pair_v[r+1][c] + 1) >> 1;
              put(job, addr1 + longint'(job.swizzle[0]), 8'(u));
              put(job, addr1 + longint'(!job.swizzle[0]), 8'(v));
            end
          end
          default: ;
        endcase
      end
    end
  endtask

  // Tiles of a job in slices of random even widths, each sent with its pixels
  task automatic send_job(job_t job, const ref itb_argb_t image[][]);
    int x;
    int y;
    int tile_w;
    int tile_h;
    int max_w;
    int max_h;
    bit two_row;
    bit pairs;
    pairs   = subsampled(job.fmt);
    two_row = job.fmt == FMT_YUV420_2P;
    max_w   = ($urandom_range(2) == 0) ? 4 : 34;
    max_h   = ($urandom_range(2) == 0) ? 2 : 12;
    if (rate_run) begin
      max_w = rate_tile_w;
      max_h = rate_tile_h;
    end
    x = job.wx0;
    while (x < job.wx1) begin
      tile_w = rate_run ? max_w : $urandom_range(max_w, 1);
      if (pairs) tile_w = (tile_w + 1) & ~1;
      if (x + tile_w > job.wx1) tile_w = job.wx1 - x;
      y = job.wy0;
      while (y < job.wy1) begin
        itb_packcmd_t c;
        int lead;
        int x0;
        int y_first;
        bit yrev;
        tile_h = rate_run ? max_h : $urandom_range(max_h, 1);
        if (two_row) tile_h = (tile_h + 1) & ~1;
        if (y + tile_h > job.wy1) tile_h = job.wy1 - y;
        lead = (pairs && x > job.wx0) ? 1 : 0;
        x0 = x - lead;
        yrev = $urandom_range(3) == 0;
        y_first = yrev ? y + tile_h - 1 : y;
        c = '0;
        c.tag = job.tag;
        c.fmt = job.fmt;
        c.swizzle = job.swizzle;
        c.dither = job.dither;
        c.csc = job.csc;
        c.sid = SID_MAX_W'(job.index);
        c.prot = 3'(job.index);
        c.addr = ADDR_W'(job.base + longint'(y_first) * job.stride + longint'(x) * bpp(job.fmt));
        c.stride = STRIDE_W'(job.stride);
        c.yrev = yrev;
        c.x0 = COORD_W'(x0);
        c.y0 = COORD_W'(y_first);
        c.w = TILEDIM_W'(tile_w + lead);
        c.h = TILEDIM_W'(tile_h);
        c.win = '{
            x0: COORD_W'(job.wx0),
            y0: COORD_W'(job.wy0),
            x1: COORD_W'(job.wx1),
            y1: COORD_W'(job.wy1)
        };
        c.clip_en = job.clip_en;
        for (int k = 0; k < 4; k++) c.clip[k] = job.clip[k];
        c.index   = INDEX_W'(job.index);
        c.addr1   = ADDR_W'(job.base1 + longint'(y_first >> 1) * job.stride1 + longint'(x));
        c.stride1 = STRIDE_W'(job.stride1);
        c.load_no = job.load_no;
        cmd_q.push_back(c);
        for (int row = 0; row < tile_h; row++) begin
          int r;
          r = (yrev ? y_first - row : y + row) - job.wy0;
          for (int col = 0; col < tile_w + lead; col += 4) begin
            itb_px4_t b;
            int left;
            left = tile_w + lead - col;
            b = '0;
            b.n = 3'(left >= 4 ? 4 : left);
            b.eol = left <= 4;
            b.eot = b.eol && row == tile_h - 1;
            for (int lane = 0; lane < 4; lane++) begin
              if (lane < int'(b.n)) b.px[lane] = image[r][x0-job.wx0+col+lane];
              else b.px[lane] = $urandom();
            end
            px_q.push_back(b);
          end
        end
        if (!rate_run && $urandom_range(7) == 0) begin
          c = '0;
          c.fence = 1'b1;
          c.tag = job.tag;
          cmd_q.push_back(c);
          marker_q.push_back(job.tag);
          marker_eoj_q.push_back(1'b0);
          marker_job_q.push_back(job.index);
        end
        y += tile_h;
      end
      x += tile_w;
    end
    begin
      itb_packcmd_t c;
      c = '0;
      c.eoj = 1'b1;
      c.tag = job.tag;
      c.index = INDEX_W'(job.index);
      c.addr = ADDR_W'(job.base);
      cmd_q.push_back(c);
      marker_q.push_back(job.tag);
      marker_eoj_q.push_back(1'b1);
      marker_job_q.push_back(job.index);
    end
  endtask

  // Rate runs: whole tiles of one size, no clips, fences or stray invalidations
  bit   rate_run = 0;
  bit   rate_aligned = 0;
  int   rate_w;
  int   rate_h;
  int   rate_tile_w;
  int   rate_tile_h;

  // A job may sit right beside the previous one on the same surface
  job_t last_job;
  bit   have_last = 0;

  task automatic make_job(int unsigned index, itb_fmt_e fmt);
    bit beside;
    job_t job;
    itb_argb_t image[][];
    int w;
    int h;
    bit pairs;
    logic [255:0] slot;
    job.index = index;
    job.tag = '{queue: QUEUE_W'(index), parity: 1'(index >> 4)};
    job.fmt = fmt;
    pairs = subsampled(fmt);
    job.swizzle = 8'h1B;
    if (fmt inside {FMT_ARGB8888, FMT_YUV444, FMT_YUV422}) begin
      int order[4];
      order = '{0, 1, 2, 3};
      order.shuffle();
      job.swizzle = {2'(order[0]), 2'(order[1]), 2'(order[2]), 2'(order[3])};
    end else if (fmt == FMT_YUV420_2P) begin
      job.swizzle = 8'($urandom_range(1));
    end
    job.dither = 1'($urandom());
    job.csc = itb_csc_e'($urandom_range(7));
    job.load_no = 4'(index / QUEUES);
    job.base = longint'(index) * REGION + REGION / 2 + longint'($urandom_range(63));
    job.base1 = job.base + REGION / 4 + longint'($urandom_range(31)) * 2;
    w = rate_run ? rate_w : $urandom_range(MAX_W, 1);
    h = rate_run ? rate_h : $urandom_range(MAX_H, 1);
    if (pairs) w = (w + 1) & ~1;
    if (fmt == FMT_YUV420_2P) h = (h + 1) & ~1;
    job.wx0 = $urandom_range(40);
    job.wy0 = $urandom_range(20);
    if (pairs) job.wx0 &= ~1;
    if (fmt == FMT_YUV420_2P) job.wy0 &= ~1;
    job.stride  = ((job.wx0 + 2 * MAX_W) * bpp(fmt) + $urandom_range(100)) & ~(pairs ? 3 : 0);
    job.stride1 = job.wx0 + 2 * MAX_W + 2 * $urandom_range(20);

    // Rate windows start on a 32-byte boundary of both planes, or off it in plane 0
    if (rate_run) begin
      job.wx0   = rate_aligned ? 32 : 32 + 2 * $urandom_range(15) + (pairs ? 0 : 1);
      job.wy0   = 2;
      job.base  = longint'(index) * REGION + REGION / 2;
      job.base1 = job.base + REGION / 4;
      if (!rate_aligned) begin
        job.base += longint'($urandom_range(31, 1));
        if ((job.base + longint'(job.wx0 * bpp(fmt))) % BEAT_BYTES == 0) job.base++;
        job.base1 += longint'($urandom_range(15)) * 2;
      end
      job.stride  = ((job.wx0 + w) * bpp(fmt) + BEAT_BYTES) & ~(BEAT_BYTES - 1);
      job.stride1 = job.stride;
      if (!rate_aligned) job.stride += 4 * $urandom_range(7, 1);
    end
    beside = !rate_run && have_last && last_job.fmt == fmt &&
        last_job.wx1 + w <= last_job.wx0 + 2 * MAX_W && $urandom_range(1) == 1;
    if (beside) begin
      job.base = last_job.base;
      job.base1 = last_job.base1;
      job.stride = last_job.stride;
      job.stride1 = last_job.stride1;
      job.wx0 = last_job.wx1;
      job.wy0 = last_job.wy0;
    end
    job.wx1 = job.wx0 + w;
    job.wy1 = job.wy0 + h;
    job.clip_en = ($urandom_range(2) == 0 && !rate_run) ? 4'($urandom()) : 4'h0;
    for (int k = 0; k < 4; k++) begin
      int cx0, cy0, cx1, cy1;
      cx0 = $urandom_range(job.wx1);
      cy0 = $urandom_range(job.wy1);
      cx1 = cx0 + $urandom_range(MAX_W);
      cy1 = cy0 + $urandom_range(MAX_H);
      if (pairs) begin
        cx0 &= ~1;
        cx1 &= ~1;
      end
      if (fmt == FMT_YUV420_2P) begin
        cy0 &= ~1;
        cy1 &= ~1;
      end
      job.clip[k] = '{
          x0: COORD_W'(cx0),
          y0: COORD_W'(cy0),
          x1: COORD_W'(cx1),
          y1: COORD_W'(cy1)
      };
    end

    // Matrix as the specification selects it
    if (fmt == FMT_MONO8 || !is_yuv(fmt)) begin
      job.m = '{8192, 0, 0, 0, 8192, 0, 0, 0, 8192};
      job.p = '{0, 0, 0};
      job.q = '{0, 0, 0};
    end else if (job.csc == CSC_CUSTOM) begin
      for (int i = 0; i < 9; i++) job.m[i] = $urandom_range(16383) - 8192;
      for (int i = 0; i < 3; i++) begin
        job.p[i] = $urandom_range(300) - 40;
        job.q[i] = $urandom_range(400) - 100;
      end
      slot = '0;
      for (int i = 0; i < 9; i++) slot[16*i+:16] = 16'(job.m[i]);
      for (int i = 0; i < 3; i++) begin
        slot[16*(9+i)+:16]  = 16'(job.p[i]);
        slot[16*(12+i)+:16] = 16'(job.q[i]);
      end
      table_slot[job.tag.queue] = slot;
    end else begin
      for (int i = 0; i < 9; i++) job.m[i] = PRESET[job.csc][i];
      job.p = '{0, 0, 0};
      job.q = '{0, 128, 128};
      if (job.csc == CSC_NONE) job.q = '{0, 0, 0};
      if (job.csc inside {CSC_BT601_LIMIT, CSC_BT709_LIMIT, CSC_BT2020_LIMIT}) job.q[0] = 16;
    end

    image = new[h];
    for (int r = 0; r < h; r++) begin
      image[r] = new[w];
      for (int c = 0; c < w; c++) image[r][c] = $urandom();
    end
    job_bytes[index] = 0;
    job_written[index] = 0;
    job_tag[index] = job.tag;
    model_job(job, image);
    send_job(job, image);
    last_job  = job;
    have_last = !beside;
  endtask

  // Table store: one CSC beat per request, a few cycles later
  int unsigned table_requests = 0;
  int unsigned table_delay;
  logic        table_busy;
  itb_queue_t  table_queue;

  always @(posedge clk) begin
    if (!rst_n) begin
      treq_ready   <= 1'b0;
      tbeat_valid  <= 1'b0;
      tinval_valid <= 1'b0;
      table_busy   <= 1'b0;
    end else begin
      tbeat_valid  <= 1'b0;
      tinval_valid <= 1'b0;
      treq_ready   <= !table_busy && $urandom_range(1);
      // Stray invalidations only cost the packer a new copy of the same table
      if (!rate_run && $urandom_range(63) == 0) begin
        tinval_valid <= 1'b1;
        tinval_queue <= QUEUE_W'($urandom());
      end
      if (treq_valid && treq_ready) table_requests++;
      if (treq_valid && treq_ready && !table_busy) begin
        if (treq.kind != TBL_CSC) begin
          $display("ERROR: table request of kind %0d", treq.kind);
          errors++;
        end
        table_busy  <= 1'b1;
        table_queue <= treq.queue;
        table_delay <= $urandom_range(12);
        treq_ready  <= 1'b0;
      end else if (table_busy) begin
        if (table_delay == 0) begin
          tbeat_valid <= 1'b1;
          tbeat.kind  <= TBL_CSC;
          tbeat.index <= '0;
          tbeat.last  <= 1'b1;
          tbeat.data  <= table_slot[table_queue];
          table_busy  <= 1'b0;
        end else begin
          table_delay <= table_delay - 1;
        end
      end
    end
  end

  // Drivers
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      cmd_valid  <= 1'b0;
      px_valid   <= 1'b0;
      beat_ready <= 1'b0;
    end else begin
      if (!cmd_valid || cmd_ready) begin
        cmd_valid <= 1'b0;
        if (cmd_q.size() != 0 && $urandom_range(99) >= gap_pct) begin
          cmd_valid <= 1'b1;
          cmd <= cmd_q.pop_front();
        end
      end
      if (!px_valid || px_ready) begin
        px_valid <= 1'b0;
        if (px_q.size() != 0 && $urandom_range(99) >= gap_pct) begin
          px_valid <= 1'b1;
          px <= px_q.pop_front();
        end
      end
      beat_ready <= $urandom_range(99) >= out_gap_pct;
    end
  end

  // Pixel input of a rate run: beats taken, the span from the first to the last, and the
  // cycles a beat was offered and refused in between
  bit          rate_seen = 0;
  int unsigned rate_first;
  int unsigned rate_last;
  int unsigned rate_beats;
  int unsigned rate_stalls;

  always @(posedge clk) begin
    if (rst_n && rate_run && px_valid) begin
      if (px_ready) begin
        if (!rate_seen) rate_first = cycle;
        rate_seen = 1;
        rate_last = cycle;
        rate_beats++;
      end else if (rate_seen) begin
        rate_stalls++;
      end
    end
  end

  // Monitor: bytes land in the image, markers in order after their job's bytes
  always @(posedge clk) begin
    if (rst_n && beat_valid && beat_ready) begin
      if (beat.eoj || beat.fence) begin
        if (marker_q.size() == 0) begin
          $display("ERROR: unexpected marker at cycle %0d", cycle);
          errors++;
        end else begin
          itb_tag_t tag;
          logic eoj;
          int unsigned job;
          tag = marker_q.pop_front();
          eoj = marker_eoj_q.pop_front();
          job = marker_job_q.pop_front();
          if (beat.tag != tag || beat.eoj != eoj || beat.fence == eoj || beat.strb != '0) begin
            $display("ERROR: marker tag %0h eoj %0d fence %0d, expected tag %0h eoj %0d", beat.tag,
                     beat.eoj, beat.fence, tag, eoj);
            errors++;
          end
          if (eoj && job_written[job] != job_bytes[job]) begin
            $display("ERROR: job %0d ends with %0d of %0d bytes written", job, job_written[job],
                     job_bytes[job]);
            errors++;
          end
        end
      end else begin
        for (int b = 0; b < BEAT_BYTES; b++) begin
          longint unsigned addr;
          if (!beat.strb[b]) continue;
          addr = longint'(beat.addr) + b;
          actual_mem[addr] = beat.data[8*b+:8];
          if (!expect_mem.exists(addr)) begin
            if (errors < 20) $display("ERROR: byte written outside the window at 0x%0h", addr);
            errors++;
          end else begin
            job_written[expect_job[addr]]++;
            if (beat.tag != job_tag[expect_job[addr]]) begin
              if (errors < 20) $display("ERROR: byte 0x%0h carries tag %0h", addr, beat.tag);
              errors++;
            end
          end
          if (write_count.exists(addr)) write_count[addr]++;
          else write_count[addr] = 1;
        end
      end
    end
  end

  task automatic run_phase(string name);
    int unsigned start;
    start = cycle;
    while ((cmd_q.size() != 0 || px_q.size() != 0 || marker_q.size() != 0) &&
           cycle - start < TIMEOUT)
      @(posedge clk);
    repeat (50) @(posedge clk);
    if (marker_q.size() != 0 || px_q.size() != 0) begin
      $display("ERROR: phase %s timed out, %0d markers and %0d pixel beats left", name,
               marker_q.size(), px_q.size());
      errors++;
    end
    foreach (expect_mem[addr]) begin
      if (!write_count.exists(addr)) begin
        if (errors < 20)
          $display("ERROR: byte 0x%0h of job %0d never written", addr, expect_job[addr]);
        errors++;
      end else if (write_count[addr] != 1) begin
        if (errors < 20) $display("ERROR: byte 0x%0h written %0d times", addr, write_count[addr]);
        errors++;
      end else if (actual_mem[addr] !== expect_mem[addr]) begin
        if (errors < 20) begin
          $display("ERROR: job %0d byte 0x%0h is %02x, expected %02x", expect_job[addr], addr,
                   actual_mem[addr], expect_mem[addr]);
        end
        errors++;
      end
    end
    $display("phase %s done at cycle %0d, %0d bytes checked, errors %0d", name, cycle,
             expect_mem.size(), errors);
    expect_mem.delete();
    expect_job.delete();
    write_count.delete();
    actual_mem.delete();
  endtask

  initial begin
    itb_fmt_e formats[11];
    int unsigned index;
    formats = '{
        FMT_ARGB8888,
        FMT_RGB888,
        FMT_RGB565,
        FMT_ARGB1555,
        FMT_ARGB4444,
        FMT_A8,
        FMT_MONO8,
        FMT_YUV444,
        FMT_YUV422,
        FMT_YUV420_2P,
        FMT_YUV420_2P
    };
    for (int q = 0; q < QUEUES; q++) table_slot[q] = '0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Every format alone, light back-pressure
    index = 0;
    foreach (formats[f]) begin
      for (int rep = 0; rep < 3; rep++) begin
        make_job(index, formats[f]);
        index++;
      end
      run_phase(fmt_name(formats[f]));
    end

    // Mixed formats back to back with heavy back-pressure
    gap_pct = 40;
    out_gap_pct = 40;
    // One job per queue in each batch, since the table slot of a queue holds one matrix
    while (index < JOBS) begin
      for (int q = 0; q < QUEUES && index < JOBS; q++) begin
        make_job(index, formats[$urandom_range(10)]);
        index++;
      end
      run_phase("mixed");
    end

    // Rate without back-pressure: output pixels per clock over the pixel input, for slice
    // rows and 32x32 tiles, with the window on and off a 32-byte boundary. Tiles of
    // subsampled destinations right of the window edge carry the extra chroma column, one
    // more input beat per row, so there the figure must reach the input's own bound.
    gap_pct = 0;
    out_gap_pct = 0;
    rate_run = 1;
    foreach (formats[f]) begin
      if (f == 10) continue;
      for (int shape = 0; shape < 2; shape++) begin
        for (int aligned = 1; aligned >= 0; aligned--) begin
          string name;
          int unsigned pixels;
          real rate;
          real bound;
          rate_aligned = aligned != 0;
          if (shape == 0) begin
            rate_w = 256;
            rate_h = 16;
            rate_tile_w = 256;
            rate_tile_h = 8;
          end else begin
            rate_w = 128;
            rate_h = 64;
            rate_tile_w = 32;
            rate_tile_h = 32;
          end
          name = $sformatf(
              "%s %s %s",
              fmt_name(
                  formats[f]
              ),
              shape == 0 ? "slice" : "tiles",
              aligned != 0 ? "aligned" : "unaligned"
          );
          have_last = 0;
          rate_seen = 0;
          rate_beats = 0;
          rate_stalls = 0;
          make_job(index, formats[f]);
          index++;
          pixels = rate_w * rate_h;
          run_phase("rate");
          rate  = real'(pixels) / real'(rate_last - rate_first + 1);
          bound = real'(pixels) / real'(rate_beats);
          $display("PERF pack %s %.2f px/clk (%0d px, %0d cycles, %0d stalls, input bound %.2f)",
                   name, rate, pixels, rate_last - rate_first + 1, rate_stalls, bound);
          if (rate_stalls != 0 || rate < bound - 0.005) begin
            $display("ERROR: %s below the input rate", name);
            errors++;
          end
          if ((shape == 0 || !subsampled(formats[f])) && rate < 3.995) begin
            $display("ERROR: %s below 4 px/clk", name);
            errors++;
          end
        end
      end
    end
    rate_run = 0;
    gap_pct = 40;
    out_gap_pct = 40;

    // Reset in mid-traffic, then a fresh batch
    for (int round = 0; round < 2; round++) begin
      for (int q = 0; q < QUEUES; q++) begin
        make_job(index, formats[$urandom_range(10)]);
        index++;
      end
      repeat ($urandom_range(3000, 200)) @(posedge clk);
      rst_n <= 1'b0;
      repeat (2) @(posedge clk);
      cmd_q.delete();
      px_q.delete();
      marker_q.delete();
      marker_eoj_q.delete();
      marker_job_q.delete();
      expect_mem.delete();
      expect_job.delete();
      write_count.delete();
      actual_mem.delete();
      repeat (2) @(posedge clk);
      rst_n <= 1'b1;
      for (int q = 0; q < QUEUES; q++) begin
        make_job(index, formats[$urandom_range(10)]);
        index++;
      end
      run_phase("after reset");
    end

    $display("%0d table copies", table_requests);
    if (table_requests == 0) begin
      $display("ERROR: no custom matrix was copied");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  function automatic string fmt_name(itb_fmt_e fmt);
    return fmt.name();
  endfunction

endmodule
