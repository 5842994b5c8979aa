// Descriptor reader of itb_desc. One reader pulls a 256-byte slot out of the
// descriptor store, either to check it in itb_desc_check or to build the job
// handed to the walker, and a job for the walker goes first. Beats arriving
// from memory always win the store's one port.
module itb_desc_read
  import itb_pkg::*;
#(
    localparam int unsigned WORDS  = DESC_BYTES / BEAT_BYTES,
    localparam int unsigned WORD_W = $clog2(WORDS),
    localparam int unsigned SLOT_W = ADDR_W - 8
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_beat_we,
    input  logic       [ TAG_W-1:0]               i_beat_tag,
    input  logic       [WORD_W-1:0]               i_beat_pos,
    input  logic       [BEAT_W-1:0]               i_beat_data,
    input  logic       [QUEUES-1:0]               i_hand_request,
    input  logic       [QUEUES-1:0]               i_hand_parity,
    input  logic       [QUEUES-1:0]               i_hand_rt,
    input  logic       [  TAGS-1:0]               i_validating,
    output logic                                  o_hand_go,
    output logic       [ TAG_W-1:0]               o_hand_tag,
    output logic                                  o_check_result,
    output logic       [ TAG_W-1:0]               o_read_tag,
    output itb_syn_e                              o_check_syn,
    output itb_meets_t                            o_check_overlap,
    output logic                                  o_waive,
    output logic                                  o_irq,
    output logic                                  o_load_clut,
    output logic                                  o_load_coef,
    output logic       [SLOT_W-1:0]               o_tables,
    input  itb_index_t [  TAGS-1:0]               i_index,
    input  logic       [  TAGS-1:0][  SLOT_W-1:0] i_slot,
    input  itb_sid_t   [  TAGS-1:0]               i_sid,
    input  itb_prot_t  [  TAGS-1:0]               i_prot,
    input  itb_meets_t [  TAGS-1:0]               i_overlap,
    input  logic       [QUEUES-1:0][LOADNO_W-1:0] i_load_no,
    output logic                                  o_job_valid,
    input  logic                                  i_job_ready,
    output itb_job_t                              o_job,
    output logic                                  o_job_accept
);

  localparam int unsigned STORE_DEPTH = TAGS * WORDS;
  localparam int unsigned STORE_ADDR_W = $clog2(STORE_DEPTH);

  typedef logic [TAG_W-1:0] tag_index_t;

  typedef enum logic [1:0] {
    READ_IDLE,
    READ_LOAD,
    READ_FINISH,
    READ_CHECK
  } read_state_e;

  // Helpers
  function automatic logic [TAG_W:0] pick_rr(logic [TAGS-1:0] request, tag_index_t pointer);
    logic [TAGS-1:0] upper;
    logic [ TAG_W:0] result;
    upper  = request & ~((TAGS'(1) << pointer) - 1'b1);
    result = '0;
    for (int i = TAGS - 1; i >= 0; i--) begin
      if (request[i]) result = {1'b1, TAG_W'(i)};
    end
    for (int i = TAGS - 1; i >= 0; i--) begin
      if (upper[i]) result = {1'b1, TAG_W'(i)};
    end
    return result;
  endfunction

  // Descriptor store, beat writes always win the port
  logic                                       job_accept;
  logic                                       store_en;
  logic        [STORE_ADDR_W-1:0]             store_addr;
  logic        [      BEAT_W-1:0]             store_rdata;
  read_state_e                                read_state_r;
  logic                                       read_handoff_r;
  tag_index_t                                 read_tag_r;
  logic        [        WORD_W:0]             read_issue_r;
  logic                                       read_pending_r;
  logic        [      WORD_W-1:0]             read_word_r;
  logic                                       read_live_r;
  logic        [       WORDS-1:0][BEAT_W-1:0] raw_r;
  logic                                       read_slot;

  assign read_slot = (read_state_r == READ_LOAD) && !read_issue_r[WORD_W] && !i_beat_we;
  assign store_en = i_beat_we || read_slot;
  assign store_addr = i_beat_we ? {i_beat_tag, i_beat_pos} : {read_tag_r, read_issue_r[WORD_W-1:0]};

  itb_ram_1p #(
      .DEPTH(STORE_DEPTH),
      .WIDTH(BEAT_W)
  ) u_store (
      .i_clk  (i_clk),
      .i_en   (store_en),
      .i_we   (i_beat_we),
      .i_addr (store_addr),
      .i_wdata(i_beat_data),
      .o_rdata(store_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (read_pending_r) raw_r[read_word_r] <= store_rdata;
    if (read_slot) read_word_r <= read_issue_r[WORD_W-1:0];
  end

  // Decoded slot and its check
  itb_job_t   raw_job;
  logic       check_start;
  logic       check_busy;
  logic       check_done;
  itb_syn_e   check_syn;
  itb_meets_t check_overlap;
  logic       check_result;

  itb_desc_decode u_decode (
      .i_raw      (raw_r),
      .o_job      (raw_job),
      .o_waive    (o_waive),
      .o_irq      (o_irq),
      .o_load_clut(o_load_clut),
      .o_load_coef(o_load_coef),
      .o_tables   (o_tables)
  );

  assign check_start = (read_state_r == READ_FINISH) && !read_handoff_r && read_live_r;
  assign check_result = (read_state_r == READ_CHECK) && check_done && read_live_r &&
      i_validating[read_tag_r];

  itb_desc_check u_check (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (check_start),
      .i_job     (raw_job),
      .o_busy    (check_busy),
      .o_done    (check_done),
      .o_syndrome(check_syn),
      .o_overlap (check_overlap)
  );

  // Reader selection: a job for the walker first, else a slot to validate
  logic       [TAG_W:0] hand_pick;
  tag_index_t           hand_pointer_r;
  logic                 hand_go;
  tag_index_t           hand_tag;
  logic       [TAG_W:0] validate_pick;
  tag_index_t           validate_pointer_r;
  logic                 validate_go;
  logic                 job_valid_r;
  itb_job_t             job_r;

  assign hand_pick = pick_rr(TAGS'((i_hand_rt != '0) ? i_hand_rt : i_hand_request), hand_pointer_r);
  assign validate_pick = pick_rr(i_validating, validate_pointer_r);
  assign hand_go = (read_state_r == READ_IDLE) && !check_busy && !job_valid_r && hand_pick[TAG_W];
  assign hand_tag = {hand_pick[QUEUE_W-1:0], i_hand_parity[hand_pick[QUEUE_W-1:0]]};
  assign validate_go = (read_state_r == READ_IDLE) && !check_busy && !hand_go &&
      validate_pick[TAG_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_state_r       <= READ_IDLE;
      read_handoff_r     <= 1'b0;
      read_issue_r       <= '0;
      read_pending_r     <= 1'b0;
      read_live_r        <= 1'b0;
      hand_pointer_r     <= '0;
      validate_pointer_r <= '0;
    end else begin
      read_pending_r <= read_slot;
      if (read_slot) read_issue_r <= read_issue_r + 1'b1;
      if (!read_handoff_r && !i_validating[read_tag_r]) read_live_r <= 1'b0;

      case (read_state_r)
        READ_IDLE: begin
          read_issue_r <= '0;
          if (hand_go) begin
            read_state_r   <= READ_LOAD;
            read_handoff_r <= 1'b1;
            hand_pointer_r <= TAG_W'(hand_pick[QUEUE_W-1:0]) + 1'b1;
          end else if (validate_go) begin
            read_state_r       <= READ_LOAD;
            read_handoff_r     <= 1'b0;
            read_live_r        <= 1'b1;
            validate_pointer_r <= validate_pick[TAG_W-1:0] + 1'b1;
          end
        end
        READ_LOAD: begin
          if (read_pending_r && (read_word_r == WORD_W'(WORDS - 1))) read_state_r <= READ_FINISH;
        end
        READ_FINISH: read_state_r <= (check_start ? READ_CHECK : READ_IDLE);
        READ_CHECK: if (check_done) read_state_r <= READ_IDLE;
        default: read_state_r <= READ_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (hand_go) read_tag_r <= hand_tag;
    else if (validate_go) read_tag_r <= validate_pick[TAG_W-1:0];
  end

  // Job handed to the walker
  logic handoff_done;

  assign handoff_done = (read_state_r == READ_FINISH) && read_handoff_r;
  assign job_accept   = job_valid_r && i_job_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_valid_r <= 1'b0;
    end else begin
      if (job_accept) job_valid_r <= 1'b0;
      if (handoff_done) job_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (handoff_done) begin
      itb_job_t   job;
      itb_queue_t queue;
      queue = read_tag_r[TAG_W-1:1];
      job = raw_job;
      job.tag = itb_tag_t'(read_tag_r);
      job.index = i_index[read_tag_r];
      job.rec_addr = {i_slot[read_tag_r], 8'(RECORD_OFFSET)};
      job.sid = i_sid[read_tag_r];
      job.prot = i_prot[read_tag_r];
      job.overlap = i_overlap[read_tag_r];
      job.load_no = i_load_no[queue];
      job_r <= job;
    end
  end

  assign o_job_valid = i_rst_n && job_valid_r;
  assign o_job = job_r;
  assign o_job_accept = job_accept;
  assign o_hand_go = hand_go;
  assign o_hand_tag = hand_tag;
  assign o_check_result = check_result;
  assign o_read_tag = read_tag_r;
  assign o_check_syn = check_syn;
  assign o_check_overlap = check_overlap;

`ifndef SYNTHESIS
  a_hand_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hand_go |-> i_hand_request[o_hand_tag[TAG_W-1:1]]);
  a_check_validating :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_check_result |-> i_validating[o_read_tag]);
`endif

endmodule
