// Register file of the engine: sixteen queue pages, the secure page and the
// info page behind one AXI4-Lite subordinate. We take one access at a time,
// latching AW and W separately and answering a cycle after both are in, and
// reads are answered from a registered address. Hardware events from itb_desc,
// itb_rdma and itb_wdma update status, fault and byte count registers directly.
module itb_regs
  import itb_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_axil_awvalid,
    output logic                         o_axil_awready,
    // verilator lint_off UNUSEDSIGNAL
    // Byte lanes are ignored and only AxPROT[1] (non-secure) is decoded
    input  logic       [AXIL_ADDR_W-1:0] i_axil_awaddr,
    input  logic       [     PROT_W-1:0] i_axil_awprot,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                         i_axil_wvalid,
    output logic                         o_axil_wready,
    input  logic       [AXIL_DATA_W-1:0] i_axil_wdata,
    input  logic       [            3:0] i_axil_wstrb,
    output logic                         o_axil_bvalid,
    input  logic                         i_axil_bready,
    output logic       [            1:0] o_axil_bresp,
    input  logic                         i_axil_arvalid,
    output logic                         o_axil_arready,
    // verilator lint_off UNUSEDSIGNAL
    // Byte lanes are ignored and only AxPROT[1] (non-secure) is decoded
    input  logic       [AXIL_ADDR_W-1:0] i_axil_araddr,
    input  logic       [     PROT_W-1:0] i_axil_arprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic                         o_axil_rvalid,
    input  logic                         i_axil_rready,
    output logic       [AXIL_DATA_W-1:0] o_axil_rdata,
    output logic       [            1:0] o_axil_rresp,
    output itb_qcfg_t  [     QUEUES-1:0] o_qcfg,
    output logic       [     QUEUES-1:0] o_abort,
    output logic       [     QUEUES-1:0] o_resume,
    input  itb_qstat_t [     QUEUES-1:0] i_qstat,
    input  logic       [     QUEUES-1:0] i_done,
    input  logic                         i_fault_valid,
    input  itb_fault_t                   i_fault,
    input  logic                         i_rd_bytes_valid,
    input  itb_bytes_t                   i_rd_bytes,
    input  logic                         i_wr_bytes_valid,
    input  itb_bytes_t                   i_wr_bytes,
    output logic       [     QUEUES-1:0] o_irq
);

  localparam int unsigned PAGE_W = AXIL_ADDR_W - PAGE_BITS;
  localparam int unsigned PAGE_LAST = 17;
  localparam int unsigned SECURE_PAGE = 16;
  localparam int unsigned INFO_PAGE = 17;
  localparam int unsigned BASE_W = ADDR_W - 8;
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned WEIGHT_MAX = 16;
  localparam logic [PROT_W-1:0] PROT_RESET = 3'b010;
  localparam int unsigned TOK_RATE_RESET = 32'h0000_2000;
  localparam int unsigned TOK_DEPTH_RESET = 32'h0010_0000;
  localparam int unsigned BW_RATE_RESET = 32'h0000_2000;
  localparam logic [31:0] INFO_CONFIG = {8'(RD_ENTRIES), 8'(WR_ENTRIES), 8'd0, 8'(QUEUES)};

  typedef logic [AXIL_DATA_W-1:0] word_t;

  // Bus side state
  logic          [AXIL_ADDR_W-1:2]                  aw_addr_r;
  logic                                             aw_nonsecure_r;
  logic                                             aw_have_r;
  word_t                                            w_data_r;
  logic          [            3:0]                  w_strb_r;
  logic                                             w_have_r;
  logic                                             bvalid_r;
  logic          [            1:0]                  bresp_r;
  logic          [AXIL_ADDR_W-1:2]                  ar_addr_r;
  logic                                             ar_nonsecure_r;
  logic                                             ar_have_r;
  logic                                             rvalid_r;
  word_t                                            rdata_r;
  logic          [            1:0]                  rresp_r;
  logic                                             prefer_read_r;

  // Queue page registers
  logic          [     QUEUES-1:0][     BASE_W-1:0] ring_base_r;
  logic          [     QUEUES-1:0][RING_LOG2_W-1:0] ring_log2_r;
  itb_index_t    [     QUEUES-1:0]                  tail_r;
  logic          [     QUEUES-1:0][   WEIGHT_W-1:0] weight_r;
  logic          [     QUEUES-1:0]                  rt_r;
  logic          [     QUEUES-1:0]                  enable_r;
  logic          [     QUEUES-1:0][            1:0] irq_status_r;
  logic          [     QUEUES-1:0][            1:0] irq_enable_r;
  itb_syn_e      [     QUEUES-1:0]                  fault_syn_r;
  itb_addr_t     [     QUEUES-1:0]                  fault_addr_r;
  itb_index_t    [     QUEUES-1:0]                  fault_index_r;
  logic          [     QUEUES-1:0]                  abort_r;
  logic          [     QUEUES-1:0]                  resume_r;

  // Byte counters, low half added per event and high half one cycle later
  logic          [     QUEUES-1:0][    COUNT_W-1:0] rd_lo_r;
  logic          [     QUEUES-1:0][    COUNT_W-1:0] rd_hi_r;
  logic          [     QUEUES-1:0]                  rd_carry_r;
  logic          [     QUEUES-1:0][    COUNT_W-1:0] wr_lo_r;
  logic          [     QUEUES-1:0][    COUNT_W-1:0] wr_hi_r;
  logic          [     QUEUES-1:0]                  wr_carry_r;
  logic                                             rd_event_r;
  itb_bytes_t                                       rd_event_bytes_r;
  logic                                             wr_event_r;
  itb_bytes_t                                       wr_event_bytes_r;

  // Secure page registers
  itb_sid_t      [     QUEUES-1:0]                  sid_r;
  itb_prot_t     [     QUEUES-1:0]                  prot_r;
  logic          [     QUEUES-1:0][    TOKEN_W-1:0] tok_rate_r;
  logic          [     QUEUES-1:0][    TOKEN_W-1:0] tok_depth_r;
  logic          [     QUEUES-1:0][    RDCAP_W-1:0] rd_cap_r;
  itb_qos_t      [     QUEUES-1:0]                  qos_in_r;
  itb_qos_t      [     QUEUES-1:0]                  qos_over_r;
  itb_qos_mode_e [     QUEUES-1:0]                  qos_mode_r;
  logic          [     QUEUES-1:0][    WRCAP_W-1:0] wr_cap_r;
  logic          [     QUEUES-1:0][  BW_RATE_W-1:0] bw_rate_r;
  logic          [     QUEUES-1:0][ BW_DEPTH_W-1:0] bw_depth_r;

  // Handshakes
  logic                                             write_busy;
  logic                                             idle;
  logic                                             read_pick;
  logic                                             write_pick;
  logic                                             read_turn_r;
  logic                                             write_turn_r;
  logic                                             aw_fire;
  logic                                             w_fire;
  logic                                             ar_fire;
  logic                                             write_go;

  assign write_busy = aw_have_r || w_have_r || bvalid_r;
  assign idle = !write_busy && !ar_have_r && !rvalid_r;

  // Arbitration a cycle ahead. The readies come from flops only, so the
  // decision between a read and a write taken from the live valids goes into
  // read_turn_r or write_turn_r and the winner is accepted a cycle later. The
  // valids stay up until accepted, so nothing is lost.
  assign read_pick = idle && i_axil_arvalid && (prefer_read_r || !(i_axil_awvalid || i_axil_wvalid));
  assign write_pick = (idle && (i_axil_awvalid || i_axil_wvalid) && !read_pick) ||
      (aw_have_r != w_have_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_turn_r  <= 1'b0;
      write_turn_r <= 1'b0;
    end else begin
      read_turn_r  <= read_pick && !ar_fire && !aw_fire && !w_fire;
      write_turn_r <= write_pick;
    end
  end

  assign o_axil_awready = i_rst_n && write_turn_r && !aw_have_r && !bvalid_r && !ar_have_r &&
      !rvalid_r;
  assign o_axil_wready = i_rst_n && write_turn_r && !w_have_r && !bvalid_r && !ar_have_r &&
      !rvalid_r;
  assign o_axil_arready = i_rst_n && read_turn_r && idle;

  assign aw_fire = i_axil_awvalid && o_axil_awready;
  assign w_fire = i_axil_wvalid && o_axil_wready;
  assign ar_fire = i_axil_arvalid && o_axil_arready;
  assign write_go = aw_have_r && w_have_r;

  // Valid and ready are gated with the reset so no transfer starts in any reset cycle
  assign o_axil_bvalid = i_rst_n && bvalid_r;
  assign o_axil_bresp = bresp_r;
  assign o_axil_rvalid = i_rst_n && rvalid_r;
  assign o_axil_rdata = rdata_r;
  assign o_axil_rresp = rresp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_have_r     <= 1'b0;
      w_have_r      <= 1'b0;
      bvalid_r      <= 1'b0;
      ar_have_r     <= 1'b0;
      rvalid_r      <= 1'b0;
      prefer_read_r <= 1'b0;
    end else begin
      if (aw_fire) aw_have_r <= 1'b1;
      if (w_fire) w_have_r <= 1'b1;
      if (write_go) begin
        aw_have_r     <= 1'b0;
        w_have_r      <= 1'b0;
        bvalid_r      <= 1'b1;
        prefer_read_r <= 1'b1;
      end
      if (bvalid_r && i_axil_bready) bvalid_r <= 1'b0;

      if (ar_fire) begin
        ar_have_r     <= 1'b1;
        prefer_read_r <= 1'b0;
      end
      if (ar_have_r) begin
        ar_have_r <= 1'b0;
        rvalid_r  <= 1'b1;
      end
      if (rvalid_r && i_axil_rready) rvalid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_fire) begin
      aw_addr_r      <= i_axil_awaddr[AXIL_ADDR_W-1:2];
      aw_nonsecure_r <= i_axil_awprot[1];
    end
    if (w_fire) begin
      w_data_r <= i_axil_wdata;
      w_strb_r <= i_axil_wstrb;
    end
    if (ar_fire) begin
      ar_addr_r      <= i_axil_araddr[AXIL_ADDR_W-1:2];
      ar_nonsecure_r <= i_axil_arprot[1];
    end
  end

  // Helpers
  function automatic word_t merge(word_t old_value, word_t data, logic [3:0] strb);
    word_t result;
    for (int b = 0; b < 4; b++) begin
      result[b*8+:8] = strb[b] ? data[b*8+:8] : old_value[b*8+:8];
    end
    return result;
  endfunction

  function automatic word_t qos_word(itb_qos_t qos_in, itb_qos_t qos_over, itb_qos_mode_e mode,
                                     logic [WRCAP_W-1:0] wr_cap);
    return {10'h0, wr_cap, 6'h0, mode, qos_over, qos_in};
  endfunction

  function automatic itb_index_t ring_mask(logic [RING_LOG2_W-1:0] log2);
    return ~(itb_index_t'('1) << log2);
  endfunction

  // Write decode
  logic [ PAGE_W-1:0] w_page;
  logic [       11:0] w_offset;
  logic [QUEUE_W-1:0] w_sec_queue;
  logic [        4:0] w_sec_offset;
  logic               w_full;
  logic               w_nonsecure;
  logic [ QUEUES-1:0] w_queue_hit;
  logic [ QUEUES-1:0] w_sec_hit;

  assign w_page = aw_addr_r[AXIL_ADDR_W-1:PAGE_BITS];
  assign w_offset = {aw_addr_r[11:2], 2'b00};
  assign w_sec_queue = aw_addr_r[8:5];
  assign w_sec_offset = {aw_addr_r[4:2], 2'b00};
  assign w_full = (w_strb_r == 4'hF);
  assign w_nonsecure = aw_nonsecure_r;

  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      w_queue_hit[q] = write_go && (w_page == PAGE_W'(q));
      w_sec_hit[q] = write_go && (w_page == PAGE_W'(SECURE_PAGE)) && !w_nonsecure &&
          (aw_addr_r[11:9] == 3'd0) && (w_sec_queue == QUEUE_W'(q));
    end
  end

  always_ff @(posedge i_clk) begin
    if (write_go) begin
      if (w_page > PAGE_W'(PAGE_LAST)) bresp_r <= RESP_DECERR;
      else if ((w_page == PAGE_W'(SECURE_PAGE)) && w_nonsecure) bresp_r <= RESP_SLVERR;
      else bresp_r <= RESP_OKAY;
    end
  end

  // Queue page registers
  always_ff @(posedge i_clk) begin
    for (int q = 0; q < QUEUES; q++) begin
      if (!i_rst_n) begin
        ring_base_r[q]   <= '0;
        ring_log2_r[q]   <= '0;
        tail_r[q]        <= '0;
        weight_r[q]      <= WEIGHT_W'(1);
        rt_r[q]          <= 1'b0;
        enable_r[q]      <= 1'b0;
        irq_status_r[q]  <= '0;
        irq_enable_r[q]  <= '0;
        fault_syn_r[q]   <= SYN_NONE;
        fault_addr_r[q]  <= '0;
        fault_index_r[q] <= '0;
        abort_r[q]       <= 1'b0;
        resume_r[q]      <= 1'b0;
      end else begin
        word_t merged;
        word_t status_clear;
        merged = '0;
        status_clear = '0;
        abort_r[q]  <= 1'b0;
        resume_r[q] <= 1'b0;

        if (w_queue_hit[q]) begin
          case (w_offset)
            QR_RING_BASE_LO: begin
              merged = merge({ring_base_r[q][23:0], 8'h00}, w_data_r, w_strb_r);
              if (!enable_r[q]) ring_base_r[q][23:0] <= merged[31:8];
            end
            QR_RING_BASE_HI: begin
              merged = merge({24'h0, ring_base_r[q][31:24]}, w_data_r, w_strb_r);
              if (!enable_r[q]) ring_base_r[q][31:24] <= merged[7:0];
            end
            QR_RING_SIZE: begin
              merged = merge({28'h0, ring_log2_r[q]}, w_data_r, w_strb_r);
              if (!enable_r[q]) begin
                if (merged > word_t'(RING_LOG2_MAX)) ring_log2_r[q] <= RING_LOG2_W'(RING_LOG2_MAX);
                else ring_log2_r[q] <= merged[RING_LOG2_W-1:0];
              end
            end
            QR_TAIL: begin
              if (w_full) tail_r[q] <= w_data_r[INDEX_W-1:0] & ring_mask(ring_log2_r[q]);
            end
            QR_WEIGHT: begin
              merged = merge({27'h0, weight_r[q]}, w_data_r, w_strb_r);
              if (merged == '0) weight_r[q] <= WEIGHT_W'(1);
              else if (merged > word_t'(WEIGHT_MAX)) weight_r[q] <= WEIGHT_W'(WEIGHT_MAX);
              else weight_r[q] <= merged[WEIGHT_W-1:0];
            end
            QR_CLASS: begin
              merged = merge({31'h0, rt_r[q]}, w_data_r, w_strb_r);
              rt_r[q] <= merged[0];
            end
            QR_CTRL: begin
              if (w_full) begin
                enable_r[q] <= w_data_r[CTRL_ENABLE];
                abort_r[q]  <= w_data_r[CTRL_ABORT];
                resume_r[q] <= w_data_r[CTRL_RESUME];
              end
            end
            QR_IRQ_STATUS: begin
              if (w_full) status_clear = w_data_r;
            end
            QR_IRQ_ENABLE: begin
              merged = merge({30'h0, irq_enable_r[q]}, w_data_r, w_strb_r);
              irq_enable_r[q] <= merged[1:0];
            end
            default: ;
          endcase
        end

        // Hardware sets win over a software clear in the same cycle
        irq_status_r[q][IRQ_DONE] <= i_done[q] || (irq_status_r[q][IRQ_DONE] &&
            !status_clear[IRQ_DONE]);
        irq_status_r[q][IRQ_FAULT] <= (i_fault_valid && (i_fault.queue == QUEUE_W'(q))) ||
            (irq_status_r[q][IRQ_FAULT] && !status_clear[IRQ_FAULT]);

        if (i_fault_valid && (i_fault.queue == QUEUE_W'(q))) begin
          fault_syn_r[q]   <= i_fault.syndrome;
          fault_addr_r[q]  <= i_fault.addr;
          fault_index_r[q] <= i_fault.index;
        end
      end
    end
  end

  // Secure page registers
  always_ff @(posedge i_clk) begin
    for (int q = 0; q < QUEUES; q++) begin
      if (!i_rst_n) begin
        sid_r[q]       <= itb_sid_t'(q);
        prot_r[q]      <= PROT_RESET;
        tok_rate_r[q]  <= TOKEN_W'(TOK_RATE_RESET);
        tok_depth_r[q] <= TOKEN_W'(TOK_DEPTH_RESET);
        rd_cap_r[q]    <= RDCAP_W'(RDCAP_DEFAULT);
        qos_in_r[q]    <= '0;
        qos_over_r[q]  <= '0;
        qos_mode_r[q]  <= QOS_OFF;
        wr_cap_r[q]    <= WRCAP_W'(WRCAP_DEFAULT);
        bw_rate_r[q]   <= BW_RATE_W'(BW_RATE_RESET);
        bw_depth_r[q]  <= BW_DEPTH_W'(BW_DEPTH_MAX);
      end else if (w_sec_hit[q]) begin
        word_t merged;
        merged = '0;
        case (w_sec_offset)
          SR_STREAM_ID: begin
            merged = merge({16'h0, sid_r[q]}, w_data_r, w_strb_r);
            sid_r[q] <= merged[SID_MAX_W-1:0];
          end
          SR_PROT: begin
            merged = merge({29'h0, prot_r[q]}, w_data_r, w_strb_r);
            prot_r[q] <= merged[PROT_W-1:0];
          end
          SR_TOK_RATE: tok_rate_r[q] <= merge(tok_rate_r[q], w_data_r, w_strb_r);
          SR_TOK_DEPTH: tok_depth_r[q] <= merge(tok_depth_r[q], w_data_r, w_strb_r);
          SR_RD_CAP: begin
            merged = merge({25'h0, rd_cap_r[q]}, w_data_r, w_strb_r);
            if (merged == '0) rd_cap_r[q] <= RDCAP_W'(1);
            else if (merged > word_t'(RDCAP_DEFAULT)) rd_cap_r[q] <= RDCAP_W'(RDCAP_DEFAULT);
            else rd_cap_r[q] <= merged[RDCAP_W-1:0];
          end
          SR_QOS: begin
            merged = merge(qos_word(qos_in_r[q], qos_over_r[q], qos_mode_r[q], wr_cap_r[q]),
                           w_data_r, w_strb_r);
            qos_in_r[q] <= merged[3:0];
            qos_over_r[q] <= merged[7:4];
            qos_mode_r[q] <= (merged[9:8] == 2'd0) ? QOS_OFF : (merged[9:8] == 2'd1) ? QOS_MARK : QOS_CAP;
            if (merged[21:16] == '0) wr_cap_r[q] <= WRCAP_W'(1);
            else if (merged[21:16] > 6'(WRCAP_DEFAULT)) wr_cap_r[q] <= WRCAP_W'(WRCAP_DEFAULT);
            else wr_cap_r[q] <= merged[21:16];
          end
          SR_BW_RATE: begin
            merged = merge({16'h0, bw_rate_r[q]}, w_data_r, w_strb_r);
            bw_rate_r[q] <= merged[BW_RATE_W-1:0];
          end
          SR_BW_DEPTH: begin
            merged = merge({11'h0, bw_depth_r[q]}, w_data_r, w_strb_r);
            if (merged > word_t'(BW_DEPTH_MAX)) bw_depth_r[q] <= BW_DEPTH_W'(BW_DEPTH_MAX);
            else bw_depth_r[q] <= merged[BW_DEPTH_W-1:0];
          end
          default: ;
        endcase
      end
    end
  end

  // Byte counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_event_r <= 1'b0;
      wr_event_r <= 1'b0;
    end else begin
      rd_event_r <= i_rd_bytes_valid;
      wr_event_r <= i_wr_bytes_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_event_bytes_r <= i_rd_bytes;
    wr_event_bytes_r <= i_wr_bytes;
  end

  always_ff @(posedge i_clk) begin
    for (int q = 0; q < QUEUES; q++) begin
      if (!i_rst_n) begin
        rd_lo_r[q]    <= '0;
        rd_hi_r[q]    <= '0;
        rd_carry_r[q] <= 1'b0;
        wr_lo_r[q]    <= '0;
        wr_hi_r[q]    <= '0;
        wr_carry_r[q] <= 1'b0;
      end else begin
        logic [COUNT_W:0] rd_sum;
        logic [COUNT_W:0] wr_sum;
        rd_sum = {1'b0, rd_lo_r[q]} + (COUNT_W + 1)'(rd_event_bytes_r.bytes);
        wr_sum = {1'b0, wr_lo_r[q]} + (COUNT_W + 1)'(wr_event_bytes_r.bytes);
        rd_carry_r[q] <= 1'b0;
        wr_carry_r[q] <= 1'b0;

        if (rd_event_r && (rd_event_bytes_r.queue == QUEUE_W'(q))) begin
          rd_lo_r[q]    <= rd_sum[COUNT_W-1:0];
          rd_carry_r[q] <= rd_sum[COUNT_W];
        end
        if (wr_event_r && (wr_event_bytes_r.queue == QUEUE_W'(q))) begin
          wr_lo_r[q]    <= wr_sum[COUNT_W-1:0];
          wr_carry_r[q] <= wr_sum[COUNT_W];
        end
        if (rd_carry_r[q]) rd_hi_r[q] <= rd_hi_r[q] + 1'b1;
        if (wr_carry_r[q]) wr_hi_r[q] <= wr_hi_r[q] + 1'b1;
      end
    end
  end

  // Read data
  logic        [ PAGE_W-1:0] r_page;
  logic        [QUEUE_W-1:0] r_queue;
  logic        [       11:0] r_offset;
  logic        [QUEUE_W-1:0] r_sec_queue;
  logic        [        4:0] r_sec_offset;
  logic                      r_nonsecure;
  word_t                     queue_word;
  word_t                     secure_word;
  word_t                     info_word;
  itb_jstate_e               r_state;

  assign r_page = ar_addr_r[AXIL_ADDR_W-1:PAGE_BITS];
  assign r_queue = ar_addr_r[PAGE_BITS+:QUEUE_W];
  assign r_offset = {ar_addr_r[11:2], 2'b00};
  assign r_sec_queue = ar_addr_r[8:5];
  assign r_sec_offset = {ar_addr_r[4:2], 2'b00};
  assign r_nonsecure = ar_nonsecure_r;
  assign r_state = i_qstat[r_queue].state;

  always_comb begin
    queue_word = '0;
    case (r_offset)
      QR_RING_BASE_LO: queue_word = {ring_base_r[r_queue][23:0], 8'h00};
      QR_RING_BASE_HI: queue_word = {24'h0, ring_base_r[r_queue][31:24]};
      QR_RING_SIZE: queue_word = {28'h0, ring_log2_r[r_queue]};
      QR_HEAD: queue_word = {20'h0, i_qstat[r_queue].head};
      QR_TAIL: queue_word = {20'h0, tail_r[r_queue]};
      QR_WEIGHT: queue_word = {27'h0, weight_r[r_queue]};
      QR_CLASS: queue_word = {31'h0, rt_r[r_queue]};
      QR_CTRL: queue_word = {31'h0, enable_r[r_queue]};
      QR_STATUS: begin
        queue_word[3:0] = r_state;
        queue_word[8]   = (r_state == JS_HALT);
        queue_word[9]   = (r_state != JS_IDLE) && (r_state != JS_HALT);
      end
      QR_IRQ_STATUS: queue_word = {30'h0, irq_status_r[r_queue]};
      QR_IRQ_ENABLE: queue_word = {30'h0, irq_enable_r[r_queue]};
      QR_FAULT_SYN: queue_word = {24'h0, fault_syn_r[r_queue]};
      QR_FAULT_ADDR_LO: queue_word = fault_addr_r[r_queue][31:0];
      QR_FAULT_ADDR_HI: queue_word = {24'h0, fault_addr_r[r_queue][ADDR_W-1:32]};
      QR_FAULT_INDEX: queue_word = {20'h0, fault_index_r[r_queue]};
      QR_RD_BYTES_LO: queue_word = rd_lo_r[r_queue];
      QR_RD_BYTES_HI: queue_word = rd_hi_r[r_queue];
      QR_WR_BYTES_LO: queue_word = wr_lo_r[r_queue];
      QR_WR_BYTES_HI: queue_word = wr_hi_r[r_queue];
      default: queue_word = '0;
    endcase
  end

  always_comb begin
    secure_word = '0;
    if (ar_addr_r[11:9] == 3'd0) begin
      case (r_sec_offset)
        SR_STREAM_ID: secure_word = {16'h0, sid_r[r_sec_queue]};
        SR_PROT: secure_word = {29'h0, prot_r[r_sec_queue]};
        SR_TOK_RATE: secure_word = tok_rate_r[r_sec_queue];
        SR_TOK_DEPTH: secure_word = tok_depth_r[r_sec_queue];
        SR_RD_CAP: secure_word = {25'h0, rd_cap_r[r_sec_queue]};
        SR_QOS:
        secure_word = qos_word(
          qos_in_r[r_sec_queue],
          qos_over_r[r_sec_queue],
          qos_mode_r[r_sec_queue],
          wr_cap_r[r_sec_queue]
        );
        SR_BW_RATE: secure_word = {16'h0, bw_rate_r[r_sec_queue]};
        SR_BW_DEPTH: secure_word = {11'h0, bw_depth_r[r_sec_queue]};
        default: secure_word = '0;
      endcase
    end
  end

  always_comb begin
    case (r_offset)
      IR_ID: info_word = INFO_ID;
      IR_VERSION: info_word = INFO_VERSION;
      IR_CONFIG: info_word = INFO_CONFIG;
      default: info_word = '0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (ar_have_r) begin
      if (r_page > PAGE_W'(PAGE_LAST)) begin
        rdata_r <= '0;
        rresp_r <= RESP_DECERR;
      end else if (r_page == PAGE_W'(SECURE_PAGE)) begin
        rdata_r <= r_nonsecure ? '0 : secure_word;
        rresp_r <= r_nonsecure ? RESP_SLVERR : RESP_OKAY;
      end else if (r_page == PAGE_W'(INFO_PAGE)) begin
        rdata_r <= info_word;
        rresp_r <= RESP_OKAY;
      end else begin
        rdata_r <= queue_word;
        rresp_r <= RESP_OKAY;
      end
    end
  end

  // Outputs to the units
  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      o_qcfg[q].ring_base = {ring_base_r[q], 8'h00};
      o_qcfg[q].ring_log2 = ring_log2_r[q];
      o_qcfg[q].tail      = tail_r[q] & ring_mask(ring_log2_r[q]);
      o_qcfg[q].enable    = enable_r[q];
      o_qcfg[q].weight    = weight_r[q];
      o_qcfg[q].rt        = rt_r[q];
      o_qcfg[q].sid       = sid_r[q];
      o_qcfg[q].prot      = prot_r[q];
      o_qcfg[q].tok_rate  = tok_rate_r[q];
      o_qcfg[q].tok_depth = tok_depth_r[q];
      o_qcfg[q].rd_cap    = rd_cap_r[q];
      o_qcfg[q].qos_in    = qos_in_r[q];
      o_qcfg[q].qos_over  = qos_over_r[q];
      o_qcfg[q].qos_mode  = qos_mode_r[q];
      o_qcfg[q].bw_rate   = bw_rate_r[q];
      o_qcfg[q].bw_depth  = bw_depth_r[q];
      o_qcfg[q].wr_cap    = wr_cap_r[q];
      o_irq[q]            = i_rst_n && |(irq_status_r[q] & irq_enable_r[q]);
    end
  end

  assign o_abort  = abort_r;
  assign o_resume = resume_r;

`ifndef SYNTHESIS
  a_bvalid_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axil_bvalid && !i_axil_bready |=> o_axil_bvalid && $stable(
      o_axil_bresp
  ));
  a_rvalid_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axil_rvalid && !i_axil_rready |=> o_axil_rvalid && $stable(
      o_axil_rdata
  ) && $stable(
      o_axil_rresp
  ));
  a_aw_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axil_awvalid && !o_axil_awready |=> i_axil_awvalid && $stable(
      i_axil_awaddr
  ) && $stable(
      i_axil_awprot
  ));
  a_w_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axil_wvalid && !o_axil_wready |=> i_axil_wvalid && $stable(
      i_axil_wdata
  ) && $stable(
      i_axil_wstrb
  ));
  a_ar_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axil_arvalid && !o_axil_arready |=> i_axil_arvalid && $stable(
      i_axil_araddr
  ) && $stable(
      i_axil_arprot
  ));
  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !((aw_have_r || w_have_r || bvalid_r) && (ar_have_r || rvalid_r)));
  a_one_turn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(read_turn_r && write_turn_r));
  a_no_accept_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (bvalid_r || rvalid_r) |-> !o_axil_awready && !o_axil_wready && !o_axil_arready);
  a_quiet_in_reset :
  assert property (@(posedge i_clk)
      !i_rst_n |-> !o_axil_awready && !o_axil_wready && !o_axil_arready &&
      !o_axil_bvalid && !o_axil_rvalid && (o_irq == '0));
  a_one_fault_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fault_valid |-> i_fault.syndrome != SYN_NONE);
  for (genvar q = 0; q < QUEUES; q++) begin : g_assert
    a_weight_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        weight_r[q] >= WEIGHT_W'(1) && weight_r[q] <= WEIGHT_W'(WEIGHT_MAX));
    a_ring_size_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ring_log2_r[q] <= RING_LOG2_W'(RING_LOG2_MAX));
    a_rd_cap_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        rd_cap_r[q] >= RDCAP_W'(1) && rd_cap_r[q] <= RDCAP_W'(RDCAP_DEFAULT));
    a_wr_cap_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        wr_cap_r[q] >= WRCAP_W'(1) && wr_cap_r[q] <= WRCAP_W'(WRCAP_DEFAULT));
    a_bw_depth_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        bw_depth_r[q] <= BW_DEPTH_W'(BW_DEPTH_MAX) && qos_mode_r[q] != 2'd3);
  end
`endif

endmodule
