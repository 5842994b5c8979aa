// Shared types, widths and register offsets of the Itabuna-G2D engine
// Not every unit uses every shared constant
// verilator lint_off UNUSEDPARAM
// The field name queue is also a C++ library name; Verilator renames it safely
// verilator lint_off SYMRSVDWORD
package itb_pkg;

  // Sizes
  localparam int unsigned QUEUES = 16;
  localparam int unsigned QUEUE_W = 4;
  localparam int unsigned TAG_W = QUEUE_W + 1;
  localparam int unsigned TAGS = 2 * QUEUES;
  localparam int unsigned ADDR_W = 40;
  localparam int unsigned BEAT_W = 256;
  localparam int unsigned BEAT_BYTES = BEAT_W / 8;
  localparam int unsigned BURST_BYTES = 128;
  localparam int unsigned BURST_BEATS = BURST_BYTES / BEAT_BYTES;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned SID_MAX_W = 16;
  localparam int unsigned PROT_W = 3;
  localparam int unsigned AXIL_ADDR_W = 17;
  localparam int unsigned AXIL_DATA_W = 32;
  localparam int unsigned COORD_W = 14;
  localparam int unsigned STRIDE_W = 16;
  localparam int unsigned INDEX_W = 12;
  localparam int unsigned RING_LOG2_W = 4;
  localparam int unsigned RING_LOG2_MAX = 12;
  localparam int unsigned PX_W = 32;
  localparam int unsigned CHAN_W = 8;
  localparam int unsigned UV_FRAC_W = 3;
  localparam int unsigned QCHAN_W = CHAN_W + 2;
  localparam int unsigned QPX_W = 4 * QCHAN_W;
  localparam int unsigned QOFF_W = 3;
  localparam int unsigned STEP_W = 29;
  localparam int unsigned INV_W = 32;
  localparam int unsigned FRAC_W = 24;
  localparam int unsigned LOADNO_W = 4;
  localparam int unsigned WEIGHT_W = 5;
  localparam int unsigned RDCAP_W = 7;
  localparam int unsigned RDCAP_DEFAULT = 88;
  localparam int unsigned TOKEN_W = 32;
  localparam int unsigned QOS_W = 4;
  localparam int unsigned BW_RATE_W = 16;
  localparam int unsigned BW_DEPTH_W = 21;
  localparam int unsigned BW_DEPTH_MAX = 1 << 20;
  localparam int unsigned BW_BUCKET_W = 22;
  localparam int unsigned WRCAP_W = 6;
  localparam int unsigned WRCAP_DEFAULT = 28;
  localparam int unsigned ROWPX_W = 11;
  localparam int unsigned ROWBYTES_W = 13;
  localparam int unsigned TILEDIM_W = 13;
  localparam int unsigned TILE_BYTES_W = 16;
  localparam int unsigned PIPES = 3;
  localparam int unsigned DESC_BYTES = 256;
  localparam int unsigned RECORD_OFFSET = 224;
  localparam int unsigned RD_ENTRIES = 96;
  localparam int unsigned RD_ENTRIES_DESC = 4;
  localparam int unsigned WR_ENTRIES = 32;
  localparam int unsigned SLICE_MAX_W = 512;
  localparam int unsigned TILE_DIM = 32;
  localparam int unsigned ROW_MAX_PX = 1024;
  localparam int unsigned TILE_MAX_READ_BYTES = 16384;
  localparam int unsigned TILE_MAX_SRC_PX = 4096;

  typedef logic [QUEUE_W-1:0] itb_queue_t;
  typedef logic [ADDR_W-1:0] itb_addr_t;
  typedef logic [COORD_W-1:0] itb_coord_t;
  typedef logic [PX_W-1:0] itb_argb_t;
  // Fraction bits of upsampled U in [1] and V in [0] beside a YUV pixel
  typedef logic [1:0][UV_FRAC_W-1:0] itb_uvfrac_t;
  // Quarter values of A, R, G and B (1020 is 255.0), in the channel order of itb_argb_t
  typedef logic [3:0][QCHAN_W-1:0] itb_qargb_t;
  // Signed offsets of a pixel's quarter values from four times its 8-bit components,
  // -2 to +2, in the channel order of itb_argb_t
  typedef logic [3:0][QOFF_W-1:0] itb_qoff_t;
  typedef logic [SID_MAX_W-1:0] itb_sid_t;
  typedef logic [PROT_W-1:0] itb_prot_t;
  typedef logic [INDEX_W-1:0] itb_index_t;

  // Job tag: queue number and one parity bit
  typedef struct packed {
    itb_queue_t queue;
    logic       parity;
  } itb_tag_t;

  // Pixel formats
  typedef enum logic [4:0] {
    FMT_ARGB8888  = 5'd0,
    FMT_RGB888    = 5'd1,
    FMT_RGB565    = 5'd2,
    FMT_ARGB1555  = 5'd3,
    FMT_ARGB4444  = 5'd4,
    FMT_A8        = 5'd5,
    FMT_A1        = 5'd6,
    FMT_MONO1     = 5'd7,
    FMT_MONO2     = 5'd8,
    FMT_MONO4     = 5'd9,
    FMT_MONO8     = 5'd10,
    FMT_CLUT8     = 5'd11,
    FMT_YUV444    = 5'd12,
    FMT_YUV422    = 5'd13,
    FMT_YUV420_2P = 5'd14
  } itb_fmt_e;

  // Rotate and mirror modes
  typedef enum logic [2:0] {
    MODE_IDENTITY = 3'd0,
    MODE_ROT90    = 3'd1,
    MODE_ROT180   = 3'd2,
    MODE_ROT270   = 3'd3,
    MODE_VFLIP    = 3'd4,
    MODE_HMIRROR  = 3'd5,
    MODE_ROT90_MX = 3'd6,
    MODE_ROT90_MY = 3'd7
  } itb_mode_e;

  // Operation kinds
  typedef enum logic [1:0] {
    OP_FILL  = 2'd0,
    OP_BLEND = 2'd1,
    OP_ROP   = 2'd2
  } itb_opkind_e;

  // Porter-Duff rules
  typedef enum logic [3:0] {
    PD_CLEAR    = 4'h0,
    PD_SRC      = 4'h1,
    PD_DST      = 4'h2,
    PD_SRC_OVER = 4'h3,
    PD_DST_OVER = 4'h4,
    PD_SRC_IN   = 4'h5,
    PD_DST_IN   = 4'h6,
    PD_SRC_OUT  = 4'h7,
    PD_DST_OUT  = 4'h8,
    PD_SRC_ATOP = 4'h9,
    PD_DST_ATOP = 4'hA,
    PD_XOR      = 4'hB,
    PD_PLUS     = 4'hC
  } itb_pd_e;

  // Color space conversion selections
  typedef enum logic [3:0] {
    CSC_NONE         = 4'd0,
    CSC_BT601_FULL   = 4'd1,
    CSC_BT601_LIMIT  = 4'd2,
    CSC_BT709_FULL   = 4'd3,
    CSC_BT709_LIMIT  = 4'd4,
    CSC_BT2020_FULL  = 4'd5,
    CSC_BT2020_LIMIT = 4'd6,
    CSC_CUSTOM       = 4'd7
  } itb_csc_e;

  // Read streams; the value is also the AXI read ID
  typedef enum logic [2:0] {
    STR_DESC = 3'd0,
    STR_P1_Y = 3'd1,
    STR_P1_C = 3'd2,
    STR_P2_Y = 3'd3,
    STR_P2_C = 3'd4,
    STR_MASK = 3'd5
  } itb_stream_e;

  // Table store kinds, sent in the table block's own layout
  typedef enum logic [1:0] {
    TBL_CLUT  = 2'd0,
    TBL_HCOEF = 2'd1,
    TBL_VCOEF = 2'd2,
    TBL_CSC   = 2'd3
  } itb_tbl_e;

  localparam int unsigned TBL_CLUT_BEATS = 32;
  localparam int unsigned TBL_HCOEF_BEATS = 32;
  localparam int unsigned TBL_VCOEF_BEATS = 16;
  localparam int unsigned TBL_CSC_BEATS = 1;
  localparam int unsigned TBL_INDEX_W = 5;

  // Table clients of itb_desc: both unpacks, both scalers, the packer
  localparam int unsigned TBL_CLIENTS = 5;
  localparam int unsigned TBL_CLIENT_UNPACK1 = 0;
  localparam int unsigned TBL_CLIENT_UNPACK2 = 1;
  localparam int unsigned TBL_CLIENT_SCALE1 = 2;
  localparam int unsigned TBL_CLIENT_SCALE2 = 3;
  localparam int unsigned TBL_CLIENT_PACK = 4;

  // Table copy request, client to itb_desc. After the handshake itb_desc sends
  // every beat of that table of the queue's slot to the requesting client only,
  // index rising from 0 and last on the final one, with gaps allowed and no
  // back-pressure. A client has one request in flight.
  typedef struct packed {
    itb_queue_t queue;
    itb_tbl_e   kind;
  } itb_treq_t;

  // Table beat, itb_desc to one client
  typedef struct packed {
    itb_tbl_e               kind;
    logic [TBL_INDEX_W-1:0] index;
    logic                   last;
    logic [BEAT_W-1:0]      data;
  } itb_tbeat_t;

  // Fault syndromes
  typedef enum logic [7:0] {
    SYN_NONE          = 8'h00,
    SYN_RD_SLVERR     = 8'h01,
    SYN_RD_DECERR     = 8'h02,
    SYN_WR_SLVERR     = 8'h03,
    SYN_WR_DECERR     = 8'h04,
    SYN_ABORT         = 8'h05,
    SYN_PRIOR_FAULT   = 8'h06,
    SYN_BAD_FORMAT    = 8'h10,
    SYN_BAD_DST_FMT   = 8'h11,
    SYN_BAD_OP        = 8'h12,
    SYN_BAD_STEP      = 8'h13,
    SYN_BAD_POLYPHASE = 8'h14,
    SYN_ODD_EDGE      = 8'h15,
    SYN_BAD_GEOMETRY  = 8'h16,
    SYN_BAD_SWIZZLE   = 8'h17,
    SYN_BAD_SOURCES   = 8'h18,
    SYN_BAD_MASK      = 8'h19
  } itb_syn_e;

  // Job lifecycle states, visible in the queue status register
  typedef enum logic [3:0] {
    JS_IDLE     = 4'd0,
    JS_FETCH    = 4'd1,
    JS_VALIDATE = 4'd2,
    JS_LOAD     = 4'd3,
    JS_READY    = 4'd4,
    JS_RUN      = 4'd5,
    JS_DRAIN    = 4'd6,
    JS_RECORD   = 4'd7,
    JS_HALT     = 4'd8
  } itb_jstate_e;

  // Surface as decoded from the descriptor
  typedef struct packed {
    itb_addr_t           base;
    itb_fmt_e            fmt;
    logic [7:0]          swizzle;
    logic                premult;
    logic                solid;
    itb_argb_t           color;
    logic [STRIDE_W-1:0] stride;
    logic [STRIDE_W-1:0] stride1;
    itb_coord_t          surf_w;
    itb_coord_t          surf_h;
    itb_coord_t          x;
    itb_coord_t          y;
    itb_coord_t          w;
    itb_coord_t          h;
    itb_addr_t           base1;
  } itb_surf_t;

  // Plane 1 of a two-plane surface
  typedef struct packed {
    itb_addr_t           base;
    logic [STRIDE_W-1:0] stride;
  } itb_plane_t;

  // Rectangle with exclusive right and bottom edges
  typedef struct packed {
    itb_coord_t x0;
    itb_coord_t y0;
    itb_coord_t x1;
    itb_coord_t y1;
  } itb_rect_t;

  // Scale step of one axis: source pixels per output pixel (5.24) and its inverse (8.24)
  typedef struct packed {
    logic [STEP_W-1:0] step;
    logic [INV_W-1:0]  inv;
    logic              poly;
  } itb_axis_step_t;

  // Overlap of the read planes with the destination planes, found in VALIDATE.
  // Bit s of each field is for source s + 1. A source overlaps when any of its
  // planes meets any destination plane. It meets through chroma when its own
  // chroma plane meets, or its luma plane meets the destination chroma plane.
  // It is same-plane when a pair that meets has equal base and stride.
  typedef struct packed {
    logic [1:0] chroma;
    logic [1:0] same;
    logic [1:0] source;
  } itb_meets_t;

  // Validated job, handed from itb_desc to itb_walk
  typedef struct packed {
    itb_tag_t            tag;
    itb_index_t          index;
    itb_addr_t           rec_addr;
    itb_sid_t            sid;
    itb_prot_t           prot;
    itb_surf_t           src1;
    itb_surf_t           src2;
    itb_surf_t           mask;
    itb_surf_t           dst;
    itb_opkind_e         opkind;
    itb_pd_e             pd;
    logic [7:0]          rop3;
    itb_mode_e           mode;
    logic                src1_en;
    logic                src2_en;
    logic                src2_is_dst;
    logic                mask_en;
    logic                repeat_en;
    logic                dither;
    itb_meets_t          overlap;
    itb_argb_t           fill;
    logic [CHAN_W-1:0]   galpha;
    itb_csc_e            csc1;
    itb_csc_e            csc2;
    itb_csc_e            cscd;
    logic [3:0]          clip_en;
    itb_rect_t [3:0]     clip;
    itb_argb_t           brush_fg;
    itb_argb_t           brush_bg;
    logic [63:0]         brush;
    logic [2:0]          brush_org_x;
    logic [2:0]          brush_org_y;
    itb_axis_step_t      s1_h;
    itb_axis_step_t      s1_v;
    itb_axis_step_t      s2_h;
    itb_axis_step_t      s2_v;
    logic [LOADNO_W-1:0] load_no;
  } itb_job_t;

  // Bandwidth regulation mode of a queue
  typedef enum logic [1:0] {
    QOS_OFF  = 2'd0,
    QOS_MARK = 2'd1,
    QOS_CAP  = 2'd2
  } itb_qos_mode_e;

  typedef logic [QOS_W-1:0] itb_qos_t;

  // Highest QoS value among the member queues, 0 for none
  function automatic itb_qos_t qos_highest(logic [QUEUES-1:0] member, itb_qos_t [QUEUES-1:0] value);
    itb_qos_t result;
    result = '0;
    for (int level = 1; level < (1 << QOS_W); level++) begin
      logic any;
      any = 1'b0;
      for (int q = 0; q < QUEUES; q++) any |= member[q] && (value[q] >= QOS_W'(level));
      if (any) result = QOS_W'(level);
    end
    return result;
  endfunction

  function automatic itb_qos_t qos_larger(itb_qos_t a, itb_qos_t b);
    return (a > b) ? a : b;
  endfunction

  // Per-queue configuration from the queue pages and the secure page
  typedef struct packed {
    itb_addr_t              ring_base;
    logic [RING_LOG2_W-1:0] ring_log2;
    itb_index_t             tail;
    logic                   enable;
    logic [WEIGHT_W-1:0]    weight;
    logic                   rt;
    itb_sid_t               sid;
    itb_prot_t              prot;
    logic [TOKEN_W-1:0]     tok_rate;
    logic [TOKEN_W-1:0]     tok_depth;
    logic [RDCAP_W-1:0]     rd_cap;
    itb_qos_t               qos_in;
    itb_qos_t               qos_over;
    itb_qos_mode_e          qos_mode;
    logic [BW_RATE_W-1:0]   bw_rate;
    logic [BW_DEPTH_W-1:0]  bw_depth;
    logic [WRCAP_W-1:0]     wr_cap;
  } itb_qcfg_t;

  // Per-queue state reported to the queue page
  typedef struct packed {
    itb_index_t  head;
    itb_jstate_e state;
  } itb_qstat_t;

  // Fault report of one queue
  typedef struct packed {
    itb_queue_t queue;
    itb_syn_e   syndrome;
    itb_addr_t  addr;
    itb_index_t index;
  } itb_fault_t;

  // Bus error seen by a DMA unit
  typedef struct packed {
    itb_tag_t   tag;
    logic [1:0] resp;
    itb_addr_t  addr;
  } itb_buserr_t;

  // Byte counter increment
  typedef struct packed {
    itb_queue_t queue;
    logic [5:0] bytes;
  } itb_bytes_t;

  // Descriptor and table read request (stream 0), one burst
  typedef struct packed {
    itb_queue_t queue;
    itb_addr_t  addr;
    logic [1:0] len;
    itb_sid_t   sid;
    itb_prot_t  prot;
  } itb_dreq_t;

  // Descriptor and table read data (stream 0)
  typedef struct packed {
    logic [BEAT_W-1:0] data;
    logic [1:0]        resp;
    logic              last;
  } itb_dbeat_t;

  // Read segment: one source row (or part) of one stream
  typedef struct packed {
    itb_stream_e           stream;
    itb_tag_t              tag;
    itb_addr_t             addr;
    logic [ROWBYTES_W-1:0] bytes;
    itb_sid_t              sid;
    itb_prot_t             prot;
  } itb_rdseg_t;

  // Beat of one pipe stream from the read buffer
  typedef struct packed {
    logic [BEAT_W-1:0] data;
    logic              err;
  } itb_rbeat_t;

  // Pattern replay of a narrow REPEAT source row
  localparam int unsigned LOOP_MAX_PX = 64;
  localparam int unsigned LOOP_SKIP_W = $clog2(LOOP_MAX_PX);

  // Widest YUV420_2P REPEAT rect whose wrapped rows in a rotation or serialized
  // tile take chroma rows that cover the whole rect. Wider rects split those rows.
  localparam int unsigned TILE_SPLIT_PX = 128;

  // The tail of a split row holds its chroma pairs from the lead's pair count
  // plus one such step, rounded up to a multiple of it. Its takes then write
  // whole pairs of bank words, and the last group of the lead, which reads one
  // word past its own pairs, never reads a word that the tail's take writes.
  localparam int unsigned CHROMA_FILL_ALIGN = 8;

  function automatic logic [ROWPX_W-1:0] chroma_fill_from(logic [ROWPX_W-1:0] lead_pairs);
    return (lead_pairs + ROWPX_W'(2 * CHROMA_FILL_ALIGN - 1)) & ~ROWPX_W'(CHROMA_FILL_ALIGN - 1);
  endfunction

  typedef struct packed {
    logic                   en;
    logic [LOOP_SKIP_W-1:0] skip;
    logic [ROWPX_W-1:0]     px;
  } itb_uploop_t;

  // Unpack row command: one source row segment of a tile, px pixels fetched from
  // byte offset (and bit offset, MSB first, for sub-byte formats) of the first
  // beat of its read segment, then rep_l copies of the first decoded pixel in
  // front and rep_r copies of the last behind. A row ends after a command with
  // more clear. With more set the next command of the slot continues the same
  // row (a REPEAT row wrapped into several read segments). first and last
  // mark the tile's first and final commands of the slot.
  //
  // Pair formats. Let xa be the surface x of the first fetched pixel; odd is
  // xa & 1. Fetched pixel p sits at chroma position e = odd + p. c[0] is the
  // chroma pair k = xa >> 1, and c[i] for i >= c_pairs is c[c_pairs - 1]. Pixel
  // p takes c[e >> 1] for even e and (c[e >> 1] + c[(e >> 1) + 1] + 1) >> 1 for
  // odd e. c_pairs + c_rep_r is ((odd + px) >> 1) + 1, and c_rep_r (0 or 1)
  // counts the pair past the source rect's last pair that is replicated. For
  // YUV422 the pairs are the segment's own 32-bit pair words (offset is that
  // of the first word) and c_take, c_near, c_far, c_fill and the c_offset
  // fields are 0.
  //
  // YUV420_2P. The unpack keeps the last three chroma rows taken from the
  // plane 1 stream, each known by its age (0 for the newest). Before this row
  // it takes c_take rows (0 to 2), each one a read segment of c_pairs pairs at
  // byte offset c_offset (first row taken) or c_offset_next (second row) of its
  // first beat. A take writes its pairs from pair 0 on and becomes the newest
  // row. With c_fill set the takes instead write from pair c_skip on into the
  // rows that the row before took, in the same order, and no age changes. The
  // near row is the row of age c_near and the far row the row of age c_far,
  // which is the near row itself where the far row is clamped onto it.
  // Vertical chroma is then (3 * near + far + 2) >> 2 before the horizontal
  // step above. c[0] is pair c_skip of the held rows, and a take without c_fill
  // reads c_skip + c_pairs pairs. c_skip is set by the lead piece of a wrapped
  // row whose held rows cover the whole rect, and by the tail piece of a split
  // row (c_fill), whose pairs are held behind the lead's from a multiple of 8.
  //
  // Replay. With loop.en set the px fetched pixels are a whole source rect row
  // (at most LOOP_MAX_PX), and the row that leaves the unpack is loop.px pixels
  // long, pixel i being fetched pixel (loop.skip + i) mod px. rep_l, rep_r and
  // more are then 0.
  typedef struct packed {
    itb_tag_t            tag;
    itb_fmt_e            fmt;
    logic [7:0]          swizzle;
    logic                premult;
    logic                solid;
    itb_argb_t           color;
    itb_argb_t           fg;
    itb_argb_t           bg;
    logic [4:0]          offset;
    logic [2:0]          bitoff;
    logic [ROWPX_W-1:0]  px;
    logic [3:0]          rep_l;
    logic [ROWPX_W-1:0]  rep_r;
    logic                first;
    logic                last;
    itb_csc_e            csc;
    logic [LOADNO_W-1:0] load_no;
    logic                odd;
    logic [1:0]          c_take;
    logic [1:0]          c_near;
    logic [1:0]          c_far;
    logic                c_fill;
    logic [4:0]          c_offset;
    logic [4:0]          c_offset_next;
    logic [ROWPX_W-1:0]  c_pairs;
    logic                c_rep_r;
    logic [ROWPX_W-1:0]  c_skip;
    logic                more;
    itb_uploop_t         loop;
  } itb_uprow_t;

  // Source row attributes that travel with its pixel groups through the unpack
  typedef struct packed {
    itb_fmt_e           fmt;
    logic [7:0]         swizzle;
    logic               odd;
    logic [1:0]         near;
    logic [1:0]         far;
    logic [ROWPX_W-1:0] c_skip;
    logic               last;
    itb_csc_e           csc;
    logic               bank;
    itb_argb_t          fg;
    itb_argb_t          bg;
  } itb_upattr_t;

  // Custom CSC block in its table layout, M00 (s2.13) in the low halfword, then M01 to
  // M22, P0 to P2 and Q0 to Q2
  typedef struct packed {
    logic signed [2:0][15:0] q;
    logic signed [2:0][15:0] p;
    logic signed [8:0][15:0] m;
  } itb_cscm_t;

  // Eight pixels, unpack to scale, with the quarter offsets the polyphase filter takes
  typedef struct packed {
    itb_argb_t [7:0] px;
    itb_qoff_t [7:0] qoff;
    logic [3:0]      n;
    logic            eol;
    logic            eot;
  } itb_px8_t;

  // Four pixels, scale to rot, rot to comp, comp to pack, mask to comp
  typedef struct packed {
    itb_argb_t [3:0] px;
    logic [2:0]      n;
    logic            eol;
    logic            eot;
  } itb_px4_t;

  // Four pixels in quarter values, horizontal to vertical scaler pass
  typedef struct packed {
    itb_qargb_t [3:0] px;
    logic [2:0]       n;
    logic             eol;
    logic             eot;
  } itb_qpx4_t;

  // Unpack pixel with its quarter offsets, from the CSC to the unpack output
  typedef struct packed {
    itb_qoff_t qoff;
    itb_argb_t px;
  } itb_qlane_t;

  // Scaler tile command. In area mode the phase is that of the first output's
  // interval start inside input pixel 0. In polyphase mode input pixel 0 is the
  // first tap of the first output, source index floor(pos) - 3 horizontally and
  // floor(pos) - 1 vertically, and the phase is the 24-bit fraction of pos.
  typedef struct packed {
    itb_tag_t             tag;
    logic [TILEDIM_W-1:0] in_w;
    logic [TILEDIM_W-1:0] in_h;
    logic [TILEDIM_W-1:0] out_w;
    logic [TILEDIM_W-1:0] out_h;
    itb_axis_step_t       h;
    itb_axis_step_t       v;
    logic [FRAC_W-1:0]    h_phase;
    logic [FRAC_W-1:0]    v_phase;
    logic                 h_bypass;
    logic                 v_bypass;
    logic [LOADNO_W-1:0]  load_no;
  } itb_sccmd_t;

  // Rotation buffer tile command
  typedef struct packed {
    itb_tag_t             tag;
    itb_mode_e            mode;
    logic                 pass;
    logic [TILEDIM_W-1:0] w;
    logic [TILEDIM_W-1:0] h;
  } itb_rotcmd_t;

  // Compositor tile command
  typedef struct packed {
    itb_tag_t             tag;
    logic                 eoj;
    logic                 fence;
    itb_opkind_e          opkind;
    itb_pd_e              pd;
    logic [7:0]           rop3;
    logic                 s_en;
    logic                 s_pipe;
    logic                 d_en;
    logic                 m_en;
    logic                 s_premult;
    logic                 d_premult;
    logic                 o_premult;
    itb_argb_t            fill;
    logic [CHAN_W-1:0]    galpha;
    itb_argb_t            brush_fg;
    itb_argb_t            brush_bg;
    logic [63:0]          brush;
    logic [2:0]           brush_x;
    logic [2:0]           brush_y;
    logic [TILEDIM_W-1:0] w;
    logic [TILEDIM_W-1:0] h;
  } itb_compcmd_t;

  // Compositor operands: four lanes of four channels, alpha in channel 3. Wide
  // components carry 8 fraction bits, so 1.0 is 0xFF00.
  localparam int unsigned COMP_LANES = 4;
  localparam int unsigned COMP_CHANS = 4;
  localparam int unsigned COMP_ALPHA = 3;
  localparam int unsigned COMP_FRAC_W = CHAN_W;
  localparam int unsigned COMP_WIDE_W = CHAN_W + COMP_FRAC_W;
  localparam int unsigned COMP_DIV_IN_W = COMP_WIDE_W + CHAN_W;
  localparam logic [COMP_WIDE_W-1:0] COMP_WIDE_ONE = {8'hFF, COMP_FRAC_W'(0)};

  typedef logic [CHAN_W-1:0] itb_chan_t;
  typedef logic [COMP_WIDE_W-1:0] itb_comp_wide_t;
  typedef itb_chan_t [COMP_CHANS-1:0] itb_comp_px_t;
  typedef itb_comp_wide_t [COMP_CHANS-1:0] itb_comp_wide_px_t;
  typedef itb_comp_px_t [COMP_LANES-1:0] itb_comp_beat_t;
  typedef itb_comp_wide_px_t [COMP_LANES-1:0] itb_comp_wide_beat_t;

  // The compositor 1/255 estimate on inputs below 2**24
  function automatic itb_comp_wide_t itb_comp_div255(logic [COMP_DIV_IN_W-1:0] value);
    logic [COMP_DIV_IN_W+CHAN_W:0] sum;
    sum = {1'b0, value, CHAN_W'(0)} + (COMP_DIV_IN_W + CHAN_W + 1)'(value) +
        (COMP_DIV_IN_W + CHAN_W + 1)'(256);
    return COMP_WIDE_W'(sum >> (2 * CHAN_W));
  endfunction

  // Packer tile command. A fence marker carries no pixels and leaves the packer
  // as one beat with no strobes, like an end-of-job marker. Tiles of YUV422 and
  // YUV420_2P destinations start and end on even x (and even y for YUV420_2P).
  // A tile that starts right of the window's left edge carries one extra pixel
  // column in front, so its x0 is odd and w counts that column; the column is
  // the left chroma neighbour of pixel x0 + 1 and is never written. A tile of a
  // serialized job carries it only where the clip box cuts the tile off its grid
  // line, so each tile is subsampled on its own. addr is the
  // address of pixel (x0, y0), or of (x0 + 1, y0) when x0 is odd. For YUV420_2P,
  // addr1 is the plane 1 address of the chroma pair of that same pixel. With
  // yrev set, y0 is the tile's bottom row and rows run upward.
  typedef struct packed {
    itb_tag_t             tag;
    logic                 eoj;
    logic                 fence;
    itb_fmt_e             fmt;
    logic [7:0]           swizzle;
    logic                 dither;
    itb_csc_e             csc;
    itb_sid_t             sid;
    itb_prot_t            prot;
    itb_addr_t            addr;
    logic [STRIDE_W-1:0]  stride;
    logic                 yrev;
    itb_coord_t           x0;
    itb_coord_t           y0;
    logic [TILEDIM_W-1:0] w;
    logic [TILEDIM_W-1:0] h;
    itb_rect_t            win;
    logic [3:0]           clip_en;
    itb_rect_t [3:0]      clip;
    itb_index_t           index;
    itb_addr_t            addr1;
    logic [STRIDE_W-1:0]  stride1;
    logic [LOADNO_W-1:0]  load_no;
  } itb_packcmd_t;

  // Packer internals
  localparam int unsigned PACK_LANES = 4;
  localparam int unsigned PACK_BYTES = 16;
  localparam int unsigned PACK_BEAT_INDEX_W = 7;
  localparam int unsigned CSC_COEF_W = 16;

  // Per-tile fields that travel with every packer beat
  typedef struct packed {
    itb_tag_t   tag;
    itb_sid_t   sid;
    itb_prot_t  prot;
    itb_index_t index;
  } itb_pack_meta_t;

  // Conversion matrix with its input and output offsets, all signed
  typedef struct packed {
    logic [2:0][2:0][CSC_COEF_W-1:0] m;
    logic [2:0][CSC_COEF_W-1:0]      p;
    logic [2:0][CSC_COEF_W-1:0]      q;
  } itb_csc_mat_t;

  // Rounding constant less M * P per output row, on the scale of the matrix sums
  localparam int unsigned PACK_MAT_FRAC_W = 13;
  localparam int unsigned PACK_BIAS_W = 2 * CSC_COEF_W + 4;
  typedef logic [2:0][PACK_BIAS_W-1:0] itb_pack_bias_t;

  // Packer beat control, four pixels aligned to the destination x of lane 0. A lead
  // beat holds only the left chroma neighbour of its row and writes nothing.
  typedef struct packed {
    logic                         eoj;
    logic                         fence;
    logic                         lead;
    itb_pack_meta_t               meta;
    itb_fmt_e                     fmt;
    logic [7:0]                   swizzle;
    logic                         dither;
    logic                         row_start;
    logic                         tile_start;
    logic                         eol;
    logic [2:0]                   n;
    logic [PACK_LANES-1:0]        keep;
    logic [1:0]                   x_lo;
    logic [1:0]                   y_lo;
    logic                         pair_first;
    logic                         pair_second;
    logic [PACK_BEAT_INDEX_W-1:0] beat;
    itb_addr_t                    addr;
    itb_addr_t                    addr1;
  } itb_pack_ctl_t;

  // Destination bytes of one beat for one plane, packed from the row start
  typedef struct packed {
    logic                        eoj;
    logic                        fence;
    itb_pack_meta_t              meta;
    itb_addr_t                   addr;
    logic                        row_start;
    logic                        tile_start;
    logic                        eol;
    logic [PACK_BYTES-1:0][7:0]  data;
    logic [PACK_BYTES-1:0]       strb;
    logic [$clog2(PACK_BYTES):0] bytes;
  } itb_pack_bytes_t;

  // Conversion FIFO entry: the bytes of both planes of one beat. The 4:2:0 chroma bytes share
  // the control fields of plane 0 and count as many bytes as its luma.
  localparam int unsigned PACK_CHROMA_BYTES = PACK_LANES;

  typedef struct packed {
    logic                              eoj;
    logic                              fence;
    itb_pack_meta_t                    meta;
    logic                              row_start;
    logic                              tile_start;
    logic                              eol;
    itb_addr_t                         addr;
    itb_addr_t                         addr1;
    logic [PACK_BYTES-1:0][7:0]        data;
    logic [PACK_BYTES-1:0]             strb;
    logic [$clog2(PACK_BYTES):0]       bytes;
    logic                              chroma_valid;
    logic [PACK_CHROMA_BYTES-1:0][7:0] chroma;
    logic [PACK_CHROMA_BYTES-1:0]      chroma_strb;
  } itb_pack_conv_t;

  // Aligned 32-byte beat of one plane
  typedef struct packed {
    logic                  eoj;
    logic                  fence;
    logic                  plane;
    logic                  row_last;
    itb_pack_meta_t        meta;
    itb_addr_t             addr;
    logic [BEAT_W-1:0]     data;
    logic [BEAT_BYTES-1:0] strb;
  } itb_pack_beat_t;

  // Write beat, pack to wdma; an end-of-job marker carries the record address and index
  typedef struct packed {
    itb_tag_t              tag;
    logic                  eoj;
    logic                  fence;
    logic                  last;
    itb_addr_t             addr;
    logic [BEAT_W-1:0]     data;
    logic [BEAT_BYTES-1:0] strb;
    itb_sid_t              sid;
    itb_prot_t             prot;
    itb_index_t            index;
  } itb_wbeat_t;

  // Tile charge, walker to scheduler and itb_qos
  typedef struct packed {
    itb_queue_t            queue;
    logic [TILE_BYTES_W:0] bytes;
  } itb_charge_t;

  // Bytes of a descriptor, table or record burst at its address handshake, to itb_qos
  typedef struct packed {
    itb_queue_t queue;
    logic [7:0] bytes;
  } itb_bus_charge_t;

  // Job retirement, wdma to desc
  typedef struct packed {
    itb_tag_t tag;
    logic     ok;
  } itb_retire_t;

  // AXI responses
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // Register map: pages
  localparam logic [AXIL_ADDR_W-1:0] PAGE_SECURE = 17'h1_0000;
  localparam logic [AXIL_ADDR_W-1:0] PAGE_INFO = 17'h1_1000;
  localparam int unsigned PAGE_BITS = 12;

  // Register map: queue page offsets
  localparam logic [11:0] QR_RING_BASE_LO = 12'h000;
  localparam logic [11:0] QR_RING_BASE_HI = 12'h004;
  localparam logic [11:0] QR_RING_SIZE = 12'h008;
  localparam logic [11:0] QR_HEAD = 12'h00C;
  localparam logic [11:0] QR_TAIL = 12'h010;
  localparam logic [11:0] QR_WEIGHT = 12'h014;
  localparam logic [11:0] QR_CLASS = 12'h018;
  localparam logic [11:0] QR_CTRL = 12'h01C;
  localparam logic [11:0] QR_STATUS = 12'h020;
  localparam logic [11:0] QR_IRQ_STATUS = 12'h024;
  localparam logic [11:0] QR_IRQ_ENABLE = 12'h028;
  localparam logic [11:0] QR_FAULT_SYN = 12'h02C;
  localparam logic [11:0] QR_FAULT_ADDR_LO = 12'h030;
  localparam logic [11:0] QR_FAULT_ADDR_HI = 12'h034;
  localparam logic [11:0] QR_FAULT_INDEX = 12'h038;
  localparam logic [11:0] QR_RD_BYTES_LO = 12'h040;
  localparam logic [11:0] QR_RD_BYTES_HI = 12'h044;
  localparam logic [11:0] QR_WR_BYTES_LO = 12'h048;
  localparam logic [11:0] QR_WR_BYTES_HI = 12'h04C;

  // Register map: secure page, 32 bytes per queue
  localparam int unsigned SR_STRIDE = 32;
  localparam logic [4:0] SR_STREAM_ID = 5'h00;
  localparam logic [4:0] SR_PROT = 5'h04;
  localparam logic [4:0] SR_TOK_RATE = 5'h08;
  localparam logic [4:0] SR_TOK_DEPTH = 5'h0C;
  localparam logic [4:0] SR_RD_CAP = 5'h10;
  localparam logic [4:0] SR_QOS = 5'h14;
  localparam logic [4:0] SR_BW_RATE = 5'h18;
  localparam logic [4:0] SR_BW_DEPTH = 5'h1C;

  // Register map: info page
  localparam logic [11:0] IR_ID = 12'h000;
  localparam logic [11:0] IR_VERSION = 12'h004;
  localparam logic [11:0] IR_CONFIG = 12'h008;
  localparam logic [31:0] INFO_ID = 32'h4732_4442;
  localparam logic [31:0] INFO_VERSION = 32'h0001_0000;

  // Control register bits
  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned CTRL_ABORT = 1;
  localparam int unsigned CTRL_RESUME = 2;

  // Interrupt status bits
  localparam int unsigned IRQ_DONE = 0;
  localparam int unsigned IRQ_FAULT = 1;

  // Walker internals
  localparam int unsigned WALK_GRID_W = 9;
  localparam int unsigned WALK_TW_LOG2_W = 4;
  localparam int unsigned WALK_TH_W = 6;
  localparam int unsigned WALK_SKIP_W = COORD_W + 3;
  localparam int unsigned WALK_DELTA_W = COORD_W + 1 + STRIDE_W;
  localparam int unsigned WALK_CHARGE_W = TILE_BYTES_W + 1;
  localparam int unsigned WALK_INDEX_W = COORD_W + STEP_W - FRAC_W + 2;

  // Walk constants of a job, worked out at intake
  typedef struct packed {
    itb_rect_t                 win;
    logic                      slice;
    logic                      paired;
    logic                      down;
    logic                      use1;
    logic                      use2;
    logic                      usem;
    logic [WALK_TW_LOG2_W-1:0] tw_log2;
    logic [WALK_TH_W-1:0]      th;
    logic [WALK_GRID_W-1:0]    grid;
    logic                      half_cut;
    logic                      serial;
    logic                      rev_x;
    logic                      rev_y;
    itb_coord_t                wprime;
    itb_coord_t                hprime;
  } itb_walk_info_t;

  // Tile plan: unit commands, row templates and each stream's first row
  typedef struct packed {
    logic                               eoj;
    itb_queue_t                         owner;
    logic                               slice;
    logic [WALK_CHARGE_W-1:0]           bytes;
    logic [1:0]                         sc_en;
    itb_sccmd_t [1:0]                   sccmd;
    itb_rotcmd_t [1:0]                  rotcmd;
    itb_compcmd_t                       comp;
    itb_packcmd_t                       pack;
    logic [PIPES-1:0]                   row_en;
    itb_uprow_t [PIPES-1:0]             uprow;
    itb_rdseg_t [PIPES-1:0]             rdseg;
    logic [PIPES-1:0][STRIDE_W-1:0]     stride;
    logic [PIPES-1:0]                   down;
    logic [PIPES-1:0][TILEDIM_W-1:0]    rows;
    logic [PIPES-1:0][TILEDIM_W-1:0]    hold;
    logic [PIPES-1:0][TILEDIM_W-1:0]    adv;
    logic [PIPES-1:0][WALK_SKIP_W-1:0]  skip;
    logic [PIPES-1:0][ROWPX_W-1:0]      first_px;
    logic [PIPES-1:0][ROWPX_W-1:0]      row_px;
    itb_coord_t [PIPES-1:0]             wrap_px;
    logic [PIPES-1:0][ROWBYTES_W-1:0]   full_bytes;
    logic [PIPES-1:0][ROWBYTES_W-1:0]   tail_bytes;
    logic [PIPES-1:0]                   loop;
    logic [PIPES-1:0][2:0]              left_bitoff;
    logic [PIPES-1:0]                   left_odd;
    logic [PIPES-1:0]                   wrap;
    itb_coord_t [PIPES-1:0]             to_wrap;
    itb_coord_t [PIPES-1:0]             wrap_rows;
    logic [PIPES-1:0][WALK_DELTA_W-1:0] wrap_delta;
    itb_coord_t [PIPES-1:0]             y;
    logic [PIPES-1:0]                   c_en;
    itb_addr_t [PIPES-1:0]              c_addr;
    itb_addr_t [PIPES-1:0]              c_edge;
    itb_coord_t [PIPES-1:0]             c_top;
    itb_coord_t [PIPES-1:0]             c_bottom;
    logic [PIPES-1:0][STRIDE_W-1:0]     c_stride;
    logic [PIPES-1:0][ROWPX_W-1:0]      full_pairs;
    logic [PIPES-1:0]                   full_pair_rep;
    logic [PIPES-1:0][ROWPX_W-1:0]      tail_pairs;
    logic [PIPES-1:0]                   tail_pair_rep;
  } itb_walk_plan_t;

  // Stream fields carried down the walker's mapping pipe
  typedef struct packed {
    logic [1:0]          slot;
    logic                entry;
    logic                poly_h;
    logic                poly_v;
    itb_coord_t          rect_x;
    itb_coord_t          rect_y;
    itb_coord_t          rect_w;
    itb_coord_t          rect_h;
    itb_addr_t           base;
    logic [STRIDE_W-1:0] stride;
    itb_fmt_e            fmt;
    logic                down;
    logic                repeat_en;
    itb_plane_t          plane1;
  } itb_walk_carry_t;

  // Source span of one axis in the walker's mapping pipe
  typedef struct packed {
    logic signed [WALK_INDEX_W-1:0] first;
    logic [FRAC_W-1:0]              phase;
    logic [TILEDIM_W-1:0]           count;
    itb_coord_t                     first_c;
    itb_coord_t                     end_c;
    logic [TILEDIM_W-1:0]           lead;
    logic [TILEDIM_W-1:0]           fetched;
    logic [TILEDIM_W-1:0]           rep_lo;
    logic [TILEDIM_W-1:0]           rep_hi;
    logic [TILEDIM_W-1:0]           tail;
  } itb_walk_axis_t;

  // Chroma rows of one 4:2:0 luma row in the walker's chroma trackers: near and
  // far row, both in scan order with their neighbours, and the order of each
  // against the tile's near row and the edge row as {after, before}
  typedef struct packed {
    itb_coord_t near;
    logic       same;
    itb_coord_t far;
    itb_coord_t need0;
    itb_coord_t need1;
    itb_coord_t need0_up;
    itb_coord_t need0_down;
    itb_coord_t need1_up;
    itb_coord_t need1_down;
    itb_coord_t edge_row;
    logic [1:0] need0_near;
    logic [1:0] need1_near;
    logic [1:0] need0_edge;
    logic [1:0] need1_edge;
  } itb_walk_crow_t;

  // Stream of a tile entering the walker's mapping pipe: the tile geometry in
  // front of the fields that ride along
  typedef struct packed {
    itb_coord_t           u0;
    itb_coord_t           v0;
    logic [TILEDIM_W-1:0] iw;
    logic [TILEDIM_W-1:0] ih;
    logic [STEP_W-1:0]    step_h;
    logic [STEP_W-1:0]    step_v;
    itb_walk_carry_t      carry;
  } itb_walk_feed_t;

  // Tag helpers
  function automatic logic [TAG_W-1:0] tag_index(itb_tag_t tag);
    return {tag.queue, tag.parity};
  endfunction

  // Bytes per pixel of byte-aligned formats (0 for sub-byte and two-plane formats)
  function automatic logic [2:0] fmt_bpp(itb_fmt_e fmt);
    case (fmt)
      FMT_ARGB8888, FMT_YUV444: return 3'd4;
      FMT_RGB888: return 3'd3;
      FMT_RGB565, FMT_ARGB1555, FMT_ARGB4444, FMT_YUV422: return 3'd2;
      FMT_A8, FMT_MONO8, FMT_CLUT8, FMT_YUV420_2P: return 3'd1;
      default: return 3'd0;
    endcase
  endfunction

  // Pairs of every chroma row a row piece takes: the rect's whole row for a wrapped
  // row that fits a chroma slot, else the piece's own pairs
  function automatic logic [ROWPX_W-1:0] chroma_pairs(
      logic [ROWPX_W-1:0] lead_pairs, logic [ROWPX_W-1:0] full_pairs,
      logic [ROWPX_W-1:0] tail_pairs, logic whole, logic left, logic full);
    if (whole) return full_pairs;
    if (left) return full ? full_pairs : tail_pairs;
    return lead_pairs;
  endfunction

  // Chroma pairs from a wrapped rect's left pair to the first pair of a row's lead piece
  function automatic logic [ROWPX_W-1:0] wrap_lead_pairs(
      itb_coord_t wrap_px, logic [ROWPX_W-1:0] first_px, logic left_odd);
    return ROWPX_W'(({1'b0, wrap_px} - (COORD_W + 1)'(first_px) + (COORD_W + 1)'(left_odd)) >> 1);
  endfunction

endpackage
// verilator lint_on UNUSEDPARAM
// verilator lint_on SYMRSVDWORD
