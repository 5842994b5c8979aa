// Test-plan cover points, bound into every itb_top instance
module itb_cover_points
  import itb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                   i_axil_awvalid,
    input logic                   o_axil_awready,
    input logic [AXIL_ADDR_W-1:0] i_axil_awaddr,
    input logic                   i_axil_wvalid,
    input logic                   o_axil_wready,
    input logic [            3:0] i_axil_wstrb,
    input logic                   i_axil_arvalid,
    input logic                   o_axil_arready,
    input logic [AXIL_ADDR_W-1:0] i_axil_araddr,

    input logic o_rd_arvalid,
    input logic i_rd_arready,
    input logic i_rd_rvalid,
    input logic o_rd_rready,
    input logic i_rd_rlast,
    input logic o_wr_awvalid,
    input logic i_wr_awready,
    input logic i_wr_bvalid,
    input logic o_wr_bready,

    input itb_qcfg_t  [QUEUES-1:0] qcfg,
    input itb_qstat_t [QUEUES-1:0] qstat,
    input logic       [QUEUES-1:0] sw_abort,
    input logic       [QUEUES-1:0] sw_resume,
    input logic                    fault_valid,
    input itb_fault_t              fault,

    input logic     job_valid,
    input logic     job_ready,
    input itb_job_t job,

    input logic       [PIPES-1:0] uprow_valid,
    input logic       [PIPES-1:0] uprow_ready,
    input itb_uprow_t [PIPES-1:0] uprow,

    input logic        [1:0] rotcmd_valid,
    input logic        [1:0] rotcmd_ready,
    input itb_rotcmd_t [1:0] rotcmd,

    input logic       [1:0] sccmd_valid,
    input logic       [1:0] sccmd_ready,
    input itb_sccmd_t [1:0] sccmd,

    input logic        retire_valid,
    input itb_retire_t retire
);

  localparam logic [STEP_W-1:0] STEP_UP16 = STEP_W'(1) << (FRAC_W - 4);
  localparam logic [STEP_W-1:0] STEP_DOWN16 = STEP_W'(1) << (FRAC_W + 4);

  // Reset edge and outstanding bursts
  logic        rst_n_r;
  logic [ 7:0] reads_out_r;
  logic [ 7:0] writes_out_r;
  logic [11:0] aw_offset_r;

  always_ff @(posedge i_clk) begin
    rst_n_r <= i_rst_n;
    if (!i_rst_n) begin
      reads_out_r  <= '0;
      writes_out_r <= '0;
      aw_offset_r  <= '0;
    end else begin
      reads_out_r <= reads_out_r + 8'(o_rd_arvalid && i_rd_arready) - 8'(i_rd_rvalid && o_rd_rready && i_rd_rlast);
      writes_out_r <= writes_out_r + 8'(o_wr_awvalid && i_wr_awready) - 8'(i_wr_bvalid && o_wr_bready);
      if (i_axil_awvalid && o_axil_awready) aw_offset_r <= i_axil_awaddr[11:0];
    end
  end

  // Register accesses
  logic        aw_go;
  logic        w_go;
  logic        ar_go;
  logic        aw_queue_page;
  logic        ar_queue_page;
  logic [11:0] w_offset;
  logic        w_queue_page_r;
  logic        w_queue_go;

  assign aw_go = i_axil_awvalid && o_axil_awready;
  assign w_go = i_axil_wvalid && o_axil_wready;
  assign ar_go = i_axil_arvalid && o_axil_arready;
  assign aw_queue_page = i_axil_awaddr[AXIL_ADDR_W-1:PAGE_BITS] < QUEUES;
  assign ar_queue_page = i_axil_araddr[AXIL_ADDR_W-1:PAGE_BITS] < QUEUES;
  assign w_offset = aw_go ? i_axil_awaddr[11:0] : aw_offset_r;
  assign w_queue_go = i_rst_n && w_go && (aw_go ? aw_queue_page : w_queue_page_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) w_queue_page_r <= 1'b0;
    else if (aw_go) w_queue_page_r <= aw_queue_page;
  end

  c_access_first_cycle :
  cover property (@(posedge i_clk) !rst_n_r && i_rst_n && (i_axil_awvalid || i_axil_arvalid));

  // Covergroups sample on the falling edge. Verilator samples them after the rising
  // edge has updated the flops, so a handshake and its payload are read mid-cycle.
  covergroup cg_regs @(negedge i_clk);
    read: coverpoint i_axil_araddr[11:0] iff (i_rst_n && ar_go && ar_queue_page) {
      bins offset[] = {QR_RING_BASE_LO, QR_RING_BASE_HI, QR_RING_SIZE, QR_HEAD, QR_TAIL, QR_WEIGHT,
                       QR_CLASS, QR_CTRL, QR_STATUS, QR_IRQ_STATUS, QR_IRQ_ENABLE, QR_FAULT_SYN,
                       QR_FAULT_ADDR_LO, QR_FAULT_ADDR_HI, QR_FAULT_INDEX, QR_RD_BYTES_LO,
                       QR_RD_BYTES_HI, QR_WR_BYTES_LO, QR_WR_BYTES_HI};
    }
    write: coverpoint i_axil_awaddr[11:0] iff (i_rst_n && aw_go && aw_queue_page) {
      bins offset[] = {QR_RING_BASE_LO, QR_RING_BASE_HI, QR_RING_SIZE, QR_HEAD, QR_TAIL, QR_WEIGHT,
                       QR_CLASS, QR_CTRL, QR_STATUS, QR_IRQ_STATUS, QR_IRQ_ENABLE, QR_FAULT_SYN,
                       QR_FAULT_ADDR_LO, QR_FAULT_ADDR_HI, QR_FAULT_INDEX, QR_RD_BYTES_LO,
                       QR_RD_BYTES_HI, QR_WR_BYTES_LO, QR_WR_BYTES_HI};
    }
    tail_strobe: coverpoint i_axil_wstrb iff (w_queue_go && w_offset == QR_TAIL) {
      bins strobe[] = {[0 : 15]};
    }
    ctrl_strobe: coverpoint i_axil_wstrb iff (w_queue_go && w_offset == QR_CTRL) {
      bins strobe[] = {[0 : 15]};
    }
  endgroup

  cg_regs cg_regs_inst = new();

  // Reset under traffic
  logic [8:0] state_seen;

  always_comb begin
    state_seen = '0;
    for (int q = 0; q < QUEUES; q++) state_seen[qstat[q].state] = 1'b1;
  end

  c_reset_fetch :
  cover property (@(posedge i_clk) rst_n_r && !i_rst_n && state_seen[JS_FETCH] &&
                                  reads_out_r != 0 && writes_out_r != 0);
  c_reset_run :
  cover property (@(posedge i_clk) rst_n_r && !i_rst_n && state_seen[JS_RUN] &&
                                reads_out_r != 0 && writes_out_r != 0);
  c_reset_drain :
  cover property (@(posedge i_clk) rst_n_r && !i_rst_n && state_seen[JS_DRAIN] &&
                                  reads_out_r != 0 && writes_out_r != 0);

  // Job geometry and operation
  logic job_go;
  logic same_surface;
  logic signed [COORD_W:0] shift_x;
  logic signed [COORD_W:0] shift_y;
  logic [3:0] clip_empty;
  logic [2:0] rop_uses;
  logic [QUEUES-1:0][LOADNO_W-1:0] last_load_no_r;
  itb_queue_t last_queue_r;
  logic last_loaded_r;

  assign job_go = i_rst_n && job_valid && job_ready;
  assign same_surface = job.src1_en && job.src1.base == job.dst.base && job.src1.stride == job.dst.stride;
  assign shift_x = $signed({1'b0, job.src1.x}) - $signed({1'b0, job.dst.x});
  assign shift_y = $signed({1'b0, job.src1.y}) - $signed({1'b0, job.dst.y});

  always_comb begin
    for (int c = 0; c < 4; c++) begin
      clip_empty[c] = job.clip_en[c] && (job.clip[c].x0 >= job.clip[c].x1 || job.clip[c].y0 >= job.clip[c].y1);
    end
  end

  // ROP3 index bit is {P, S, D}, so a source matters when its two halves differ
  assign rop_uses[2] = job.rop3[7:4] != job.rop3[3:0];
  assign rop_uses[1] = {job.rop3[7:6], job.rop3[3:2]} != {job.rop3[5:4], job.rop3[1:0]};
  assign rop_uses[0] = {job.rop3[7], job.rop3[5], job.rop3[3], job.rop3[1]} !=
                       {job.rop3[6], job.rop3[4], job.rop3[2], job.rop3[0]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_load_no_r <= '0;
      last_queue_r   <= '0;
      last_loaded_r  <= 1'b0;
    end else if (job_go) begin
      last_load_no_r[job.tag.queue] <= job.load_no;
      last_queue_r                  <= job.tag.queue;
      last_loaded_r                 <= job.load_no != 0;
    end
  end

  c_window_cut :
  cover property (@(posedge i_clk) job_go && (job.dst.x + job.dst.w > job.dst.surf_w ||
                                                             job.dst.y + job.dst.h > job.dst.surf_h));

  c_clip_empty :
  cover property (@(posedge i_clk) job_go && clip_empty != 0);
  c_zero_byte_job :
  cover property (@(posedge i_clk) job_go && (job.dst.w == 0 || job.dst.h == 0 ||
                                    (job.clip_en != 0 && clip_empty == job.clip_en)));

  // Scaling
  c_step_up16 :
  cover property (@(posedge i_clk) job_go && (job.s1_h.step == STEP_UP16 ||
                                job.s1_v.step == STEP_UP16 || job.s2_h.step == STEP_UP16 ||
                                job.s2_v.step == STEP_UP16));
  c_step_down16 :
  cover property (@(posedge i_clk) job_go && (job.s1_h.step == STEP_DOWN16 ||
                                  job.s1_v.step == STEP_DOWN16 || job.s2_h.step == STEP_DOWN16 ||
                                  job.s2_v.step == STEP_DOWN16));
  c_repeat_narrow :
  cover property (@(posedge i_clk) job_go && job.repeat_en && job.src1.w < job.dst.w);

  // Formats
  c_mask_a1 :
  cover property (@(posedge i_clk) job_go && job.mask_en && job.mask.fmt == FMT_A1);
  c_mask_a8 :
  cover property (@(posedge i_clk) job_go && job.mask_en && job.mask.fmt == FMT_A8);

  logic [PIPES-1:0] subbyte_offset;

  always_comb begin
    for (int p = 0; p < PIPES; p++) begin
      subbyte_offset[p] = uprow_valid[p] && uprow_ready[p] && uprow[p].bitoff != 0 &&
                          (uprow[p].fmt inside {FMT_A1, FMT_MONO1, FMT_MONO2, FMT_MONO4});
    end
  end

  c_subbyte_offset :
  cover property (@(posedge i_clk) i_rst_n && subbyte_offset != 0);
  c_yuv420_odd_slice :
  cover property (@(posedge i_clk) job_go && job.src1_en &&
                                       job.src1.fmt == FMT_YUV420_2P && job.src1.x[0] &&
                                       job.dst.w > SLICE_MAX_W);

  // Color conversion and dither
  c_dither_rgb565 :
  cover property (@(posedge i_clk) job_go && job.dither && job.dst.fmt == FMT_RGB565);
  c_dither_argb1555 :
  cover property (@(posedge i_clk) job_go && job.dither && job.dst.fmt == FMT_ARGB1555);
  c_dither_argb4444 :
  cover property (@(posedge i_clk) job_go && job.dither && job.dst.fmt == FMT_ARGB4444);

  // Table loads
  c_loads_wrap :
  cover property (@(posedge i_clk) job_go && job.load_no < last_load_no_r[job.tag.queue]);
  c_tables_interleaved :
  cover property (@(posedge i_clk) job_go && last_loaded_r && job.load_no != 0 &&
                                         job.tag.queue != last_queue_r);

  // Per-job bins
  logic [3:0] shift_dir;

  assign shift_dir = 4'((shift_x < 0 ? 0 : shift_x == 0 ? 1 : 2) + 3 * (shift_y < 0 ? 0 : shift_y == 0 ? 1 : 2));

  covergroup cg_job @(negedge i_clk);
    x_mod8: coverpoint job.dst.x[2:0] iff (job_go);
    width: coverpoint job.dst.w iff (job_go) {bins width[] = {1, 31, 32, 33, 512, 513};}
    clip_enable: coverpoint job.clip_en iff (job_go);
    shift: coverpoint shift_dir iff (job_go && same_surface) {
      bins direction[] = {0, 1, 2, 3, 5, 6, 7, 8};
    }
    source: coverpoint job.src1.fmt iff (job_go && job.src1_en) {
      bins format[] = {FMT_ARGB8888, FMT_RGB888, FMT_RGB565, FMT_ARGB1555, FMT_ARGB4444, FMT_A8,
                       FMT_MONO1, FMT_MONO2, FMT_MONO4, FMT_MONO8, FMT_CLUT8, FMT_YUV444, FMT_YUV422,
                       FMT_YUV420_2P};
    }
    destination: coverpoint job.dst.fmt iff (job_go) {
      bins format[] = {FMT_ARGB8888, FMT_RGB888, FMT_RGB565, FMT_ARGB1555, FMT_ARGB4444, FMT_A8,
                       FMT_YUV444, FMT_YUV422, FMT_YUV420_2P};
    }
    csc_in: coverpoint job.csc1 iff (job_go) {bins preset[] = {[CSC_BT601_FULL : CSC_CUSTOM]};}
    csc_out: coverpoint job.cscd iff (job_go) {bins preset[] = {[CSC_BT601_FULL : CSC_CUSTOM]};}
  endgroup

  covergroup cg_blend @(negedge i_clk iff (job_go && job.opkind == OP_BLEND));
    rule: coverpoint job.pd {bins rule[] = {[PD_CLEAR : PD_PLUS]};}
    alpha: coverpoint job.galpha {bins zero = {0}; bins full = {255}; bins between = {[1 : 254]};}
    rule_alpha: cross rule, alpha;
  endgroup

  covergroup cg_rop @(negedge i_clk iff (job_go && job.opkind == OP_ROP));
    uses: coverpoint rop_uses;
  endgroup

  cg_job             cg_job_inst = new();
  cg_blend           cg_blend_inst = new();
  cg_rop             cg_rop_inst = new();

  // Tiles entering a rotation buffer, pipe 0 first when both start together
  logic              rot_go;
  itb_rotcmd_t       rot;
  logic        [1:0] rot_width;

  assign rot_go = i_rst_n && |(rotcmd_valid & rotcmd_ready);
  assign rot = (rotcmd_valid[0] && rotcmd_ready[0]) ? rotcmd[0] : rotcmd[1];
  assign rot_width = rot.w == 1 ? 2'd0 : (rot.w == TILE_DIM && rot.h == TILE_DIM) ? 2'd1 : 2'd2;

  covergroup cg_rot @(negedge i_clk iff rot_go);
    mode: coverpoint rot.mode;
    tile: coverpoint rot_width {bins width1 = {0}; bins full = {1}; bins partial = {2};}
    mode_tile: cross mode, tile;
  endgroup

  cg_rot       cg_rot_inst = new();

  // Job states, faults, abort and resume
  logic        status_go;
  itb_jstate_e status_state;
  logic        abort_go;
  itb_jstate_e abort_state;
  logic        resume_go;
  logic        resume_enable;

  always_comb begin
    status_go     = i_rst_n && ar_go && ar_queue_page && i_axil_araddr[11:0] == QR_STATUS;
    status_state  = qstat[i_axil_araddr[PAGE_BITS+:QUEUE_W]].state;
    abort_go      = i_rst_n && sw_abort != 0;
    abort_state   = JS_IDLE;
    resume_go     = i_rst_n && sw_resume != 0;
    resume_enable = 1'b0;
    for (int q = QUEUES - 1; q >= 0; q--) begin
      if (sw_abort[q]) abort_state = qstat[q].state;
      if (sw_resume[q]) resume_enable = qcfg[q].enable;
    end
  end

  covergroup cg_queue @(negedge i_clk);
    status: coverpoint status_state iff (status_go) {bins state[] = {[JS_IDLE : JS_HALT]};}
    abort: coverpoint abort_state iff (abort_go) {bins state[] = {[JS_IDLE : JS_HALT]};}
    resume: coverpoint resume_enable iff (resume_go);
    syndrome: coverpoint fault.syndrome iff (i_rst_n && fault_valid) {
      bins code[] = {SYN_RD_SLVERR, SYN_RD_DECERR, SYN_WR_SLVERR, SYN_WR_DECERR, SYN_ABORT,
                     [SYN_BAD_FORMAT : SYN_BAD_MASK]};
    }
  endgroup

  cg_queue cg_queue_inst = new();

  // PRIOR_FAULT is reserved and never reported, so it is checked instead of covered
  a_prior_fault_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fault_valid |-> fault.syndrome != SYN_PRIOR_FAULT);

  // Serialized jobs by tile side, from the largest step of the read sources
  logic              [STEP_W-1:0] step_max;
  logic              [       2:0] serial_side;
  logic                           translation;

  always_comb begin
    step_max = '0;
    if (job.src1_en) begin
      if (job.s1_h.step > step_max) step_max = job.s1_h.step;
      if (job.s1_v.step > step_max) step_max = job.s1_v.step;
    end
    if (job.src2_en && !job.src2_is_dst) begin
      if (job.s2_h.step > step_max) step_max = job.s2_h.step;
      if (job.s2_v.step > step_max) step_max = job.s2_v.step;
    end
    if (step_max <= STEP_W'(32'h0100_0000)) serial_side = 3'd0;
    else if (step_max <= STEP_W'(32'h0200_0000)) serial_side = 3'd1;
    else if (step_max <= STEP_W'(32'h0400_0000)) serial_side = 3'd2;
    else if (step_max <= STEP_W'(32'h0800_0000)) serial_side = 3'd3;
    else serial_side = 3'd4;
    translation = job.src1_en && !job.src2_en && job.mode == MODE_IDENTITY && !job.repeat_en &&
        job.s1_h.step == STEP_W'(32'h0100_0000) && job.s1_v.step == STEP_W'(32'h0100_0000) &&
        same_surface && job.src1.fmt == job.dst.fmt;
  end

  covergroup cg_serial @(negedge i_clk iff (job_go && job.overlap && !translation));
    side: coverpoint serial_side {bins ts32 = {0}; bins ts16 = {1}; bins ts8 = {2}; bins ts4 = {3};
                                  bins ts2 = {4};}
  endgroup

  cg_serial cg_serial_inst = new();

  // Scaler tiles starting inside a source pixel on both axes
  logic [1:0] phase_edge;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      phase_edge[p] = sccmd_valid[p] && sccmd_ready[p] && !sccmd[p].h_bypass &&
          !sccmd[p].v_bypass && sccmd[p].h_phase != '0 && sccmd[p].v_phase != '0;
    end
  end

  c_phase_edge :
  cover property (@(posedge i_clk) i_rst_n && phase_edge != '0);

  // Chroma replicated at the right and top edges of a 4:2:0 source rect
  c_chroma_edge :
  cover property (@(posedge i_clk) job_go && job.src1_en && job.src1.fmt == FMT_YUV420_2P &&
                                  !job.src1.y[0] && !(job.src1.x[0] ^ job.src1.w[0]));

  // Jobs in the walker, for the waived fence: the older job of a queue is the one
  // handed first, and a younger job handed beside it runs with its fence waived. The
  // fault is reported once the job's bursts have drained, which is usually after it has
  // retired, so the report is matched against the ring index each tag was handed with.
  logic       [TAGS-1:0] in_flight_r;
  logic       [TAGS-1:0] handed_r;
  logic       [TAGS-1:0] beside_older_r;
  itb_index_t [TAGS-1:0] flight_index_r;
  logic       [TAGS-1:0] fault_hit;
  logic       [TAGS-1:0] older_fault;
  logic       [TAGS-1:0] younger_fault;
  itb_index_t            index_mask;
  itb_index_t            next_index;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_flight_r    <= '0;
      handed_r       <= '0;
      beside_older_r <= '0;
    end else begin
      if (retire_valid) in_flight_r[tag_index(retire.tag)] <= 1'b0;
      if (fault_valid) begin
        for (int t = 0; t < TAGS; t++) if (itb_queue_t'(t >> 1) == fault.queue) handed_r[t] <= 1'b0;
      end
      if (job_go) begin
        in_flight_r[tag_index(job.tag)]    <= 1'b1;
        handed_r[tag_index(job.tag)]       <= 1'b1;
        beside_older_r[tag_index(job.tag)] <= in_flight_r[tag_index(job.tag)^1];
        flight_index_r[tag_index(job.tag)] <= job.index;
      end
    end
  end

  always_comb begin
    index_mask = itb_index_t'((1 << qcfg[fault.queue].ring_log2) - 1);
    next_index = (fault.index + 1'b1) & index_mask;
    for (int t = 0; t < TAGS; t++) begin
      fault_hit[t] = fault_valid && handed_r[t] && fault.queue == itb_queue_t'(t >> 1) &&
          fault.index == flight_index_r[t];
      older_fault[t] = fault_hit[t] && handed_r[t^1] && beside_older_r[t^1] &&
          flight_index_r[t^1] == next_index;
      younger_fault[t] = fault_hit[t] && beside_older_r[t];
    end
  end

  c_waived_older_fault :
  cover property (@(posedge i_clk) i_rst_n && older_fault != '0);
  c_waived_younger_fault :
  cover property (@(posedge i_clk) i_rst_n && younger_fault != '0);

  // Isolation: a stream ID change while the queue runs, and a halted queue beside a running one
  logic     [QUEUES-1:0] sid_change;
  logic     [QUEUES-1:0] halted;
  logic     [QUEUES-1:0] running;
  itb_sid_t [QUEUES-1:0] sid_r;

  always_ff @(posedge i_clk) begin
    for (int q = 0; q < QUEUES; q++) sid_r[q] <= qcfg[q].sid;
  end

  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      sid_change[q] = i_rst_n && rst_n_r && qcfg[q].sid != sid_r[q] && qstat[q].state == JS_RUN;
      halted[q] = qstat[q].state == JS_HALT;
      running[q] = qstat[q].state == JS_RUN;
    end
  end

  c_sid_change_mid_job :
  cover property (@(posedge i_clk) sid_change != '0);
  c_halt_beside_run :
  cover property (@(posedge i_clk) i_rst_n && halted != '0 && running != '0);

  // Jobs of the performance targets
  typedef enum logic [2:0] {
    PERF_NONE,
    PERF_COPY,
    PERF_FILL,
    PERF_SRC_OVER,
    PERF_ROT420,
    PERF_RT,
    PERF_SHARES
  } perf_e;

  perf_e perf_target;
  logic  shares_set;

  always_comb begin
    logic hd;
    logic [(1 << WEIGHT_W)-1:0] weights_seen;
    hd = job.dst.w == COORD_W'(1280) && job.dst.h == COORD_W'(720);
    weights_seen = '0;
    for (int q = 0; q < QUEUES; q++) begin
      if (qcfg[q].enable && !qcfg[q].rt) weights_seen[qcfg[q].weight] = 1'b1;
    end
    shares_set = weights_seen[8] && weights_seen[4] && weights_seen[2] && weights_seen[1];
    perf_target = PERF_NONE;
    if (hd && job.opkind == OP_FILL) perf_target = PERF_FILL;
    else if (hd && job.opkind == OP_BLEND && job.pd == PD_SRC_OVER && job.src2_en)
      perf_target = PERF_SRC_OVER;
    else if (job.src1_en && job.src1.fmt == FMT_YUV420_2P && job.mode == MODE_ROT90 &&
             job.s1_h.step == STEP_W'(32'h0200_0000))
      perf_target = PERF_ROT420;
    else if (hd && job.opkind == OP_BLEND && job.pd == PD_SRC && job.mode == MODE_IDENTITY)
      perf_target = PERF_COPY;
    else if (qcfg[job.tag.queue].rt && running != '0) perf_target = PERF_RT;
    else if (shares_set) perf_target = PERF_SHARES;
  end

  covergroup cg_perf @(negedge i_clk iff job_go);
    target: coverpoint perf_target {
      bins copy = {PERF_COPY}; bins fill = {PERF_FILL}; bins src_over = {PERF_SRC_OVER};
      bins rot420 = {PERF_ROT420}; bins rt = {PERF_RT}; bins shares = {PERF_SHARES};
    }
  endgroup

  cg_perf cg_perf_inst = new();

endmodule

bind itb_top itb_cover_points u_cover_points (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_axil_awvalid(i_axil_awvalid),
    .o_axil_awready(o_axil_awready),
    .i_axil_awaddr (i_axil_awaddr),
    .i_axil_wvalid (i_axil_wvalid),
    .o_axil_wready (o_axil_wready),
    .i_axil_wstrb  (i_axil_wstrb),
    .i_axil_arvalid(i_axil_arvalid),
    .o_axil_arready(o_axil_arready),
    .i_axil_araddr (i_axil_araddr),
    .o_rd_arvalid  (o_rd_arvalid),
    .i_rd_arready  (i_rd_arready),
    .i_rd_rvalid   (i_rd_rvalid),
    .o_rd_rready   (o_rd_rready),
    .i_rd_rlast    (i_rd_rlast),
    .o_wr_awvalid  (o_wr_awvalid),
    .i_wr_awready  (i_wr_awready),
    .i_wr_bvalid   (i_wr_bvalid),
    .o_wr_bready   (o_wr_bready),
    .qcfg          (qcfg),
    .qstat         (qstat),
    .sw_abort      (sw_abort),
    .sw_resume     (sw_resume),
    .fault_valid   (fault_valid),
    .fault         (fault),
    .job_valid     (job_valid),
    .job_ready     (job_ready),
    .job           (job),
    .uprow_valid   (uprow_valid),
    .uprow_ready   (uprow_ready),
    .uprow         (uprow),
    .rotcmd_valid  (rotcmd_valid),
    .rotcmd_ready  (rotcmd_ready),
    .rotcmd        (rotcmd),
    .sccmd_valid   (sccmd_valid),
    .sccmd_ready   (sccmd_ready),
    .sccmd         (sccmd),
    .retire_valid  (retire_valid),
    .retire        (retire)
);
