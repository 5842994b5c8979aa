// Fault collection and the fault report of itb_desc. Every tag takes the first
// fault raised against it, from a descriptor or table read, a walker read or
// write error, an abort or its own validation. Only one syndrome and address
// per queue is kept, and the report port sends it for the oldest halted job,
// lowest queue first, once itb_desc has nothing left to wait for in that queue.
module itb_desc_fault
  import itb_pkg::*;
#(
    localparam int unsigned SLOT_W  = ADDR_W - 8,
    localparam int unsigned BURST_W = 5
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  itb_jstate_e [   TAGS-1:0]             i_state,
    input  logic        [   TAGS-1:0]             i_handed,
    input  logic        [   TAGS-1:0]             i_faulted,
    input  logic        [ QUEUES-1:0]             i_old,
    input  logic        [ QUEUES-1:0]             i_halt,
    input  itb_index_t  [ QUEUES-1:0]             i_head,
    input  logic        [   TAGS-1:0][SLOT_W-1:0] i_slot,
    input  logic        [   TAGS-1:0][SLOT_W-1:0] i_tables,
    // Read beats of descriptors and tables
    input  logic                                  i_beat_error,
    input  logic        [  TAG_W-1:0]             i_beat_tag,
    input  logic                                  i_beat_table,
    input  logic                                  i_beat_half,
    input  logic        [BURST_W-1:0]             i_beat_burst,
    input  itb_syn_e                              i_beat_syn,
    // Walker bus errors, aborts and records
    input  logic                                  i_rd_err_valid,
    input  itb_buserr_t                           i_rd_err,
    input  logic                                  i_wr_err_valid,
    input  itb_buserr_t                           i_wr_err,
    input  logic        [ QUEUES-1:0]             i_abort,
    input  logic                                  i_record_valid,
    input  itb_tag_t                              i_record_tag,
    // Validation result
    input  logic                                  i_check_result,
    input  logic        [  TAG_W-1:0]             i_check_tag,
    input  itb_syn_e                              i_check_syn,
    input  logic        [ QUEUES-1:0]             i_halt_wait,
    output logic        [   TAGS-1:0]             o_fault_new,
    output logic                                  o_report_go,
    output itb_queue_t                            o_report_queue,
    output logic                                  o_fault_valid,
    output itb_fault_t                            o_fault
);

  typedef logic [TAG_W-1:0] tag_index_t;

  typedef enum logic [2:0] {
    SOURCE_BEAT,
    SOURCE_READ,
    SOURCE_WRITE,
    SOURCE_ABORT,
    SOURCE_CHECK
  } source_e;

  function automatic logic walker_owns(itb_jstate_e state, logic handed);
    return handed && (state inside {JS_READY, JS_RUN, JS_DRAIN, JS_RECORD});
  endfunction

  // A read fault reports the address of its burst
  itb_addr_t beat_addr;

  always_comb begin
    if (i_beat_table) begin
      beat_addr = {i_tables[i_beat_tag], 8'h00} + ADDR_W'({i_beat_burst, 7'h00});
    end else begin
      beat_addr = {i_slot[i_beat_tag], i_beat_half, 7'h00};
    end
  end

  // Faults raised this cycle, first one per job. A failed check is no new fault
  // for the lifecycle, which takes it from the check result itself.
  source_e [TAGS-1:0] source;
  logic    [TAGS-1:0] event_new;

  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      logic in_walker;
      logic abort_hit;
      in_walker = walker_owns(i_state[t], i_handed[t]);
      abort_hit = i_abort[t>>1] && !i_halt[t>>1] && (i_state[t] >= JS_FETCH) &&
          (i_state[t] <= JS_DRAIN) &&
          !(i_record_valid && (tag_index(i_record_tag) == TAG_W'(t)));
      source[t] = SOURCE_CHECK;
      o_fault_new[t] = 1'b0;
      if (!i_faulted[t]) begin
        if (i_beat_error && (i_beat_tag == TAG_W'(t)) &&
            (i_state[t] == (i_beat_table ? JS_LOAD : JS_FETCH))) begin
          source[t] = SOURCE_BEAT;
          o_fault_new[t] = 1'b1;
        end else if (i_rd_err_valid && (tag_index(i_rd_err.tag) == TAG_W'(t)) && in_walker) begin
          source[t] = SOURCE_READ;
          o_fault_new[t] = 1'b1;
        end else if (i_wr_err_valid && (tag_index(i_wr_err.tag) == TAG_W'(t)) && in_walker) begin
          source[t] = SOURCE_WRITE;
          o_fault_new[t] = 1'b1;
        end else if (abort_hit) begin
          source[t] = SOURCE_ABORT;
          o_fault_new[t] = 1'b1;
        end
      end
      event_new[t] = o_fault_new[t] || (i_check_result && (i_check_tag == TAG_W'(t)) &&
                                        (i_check_syn != SYN_NONE) && !i_faulted[t]);
    end
  end

  // Syndrome and address per queue. The oldest job's fault wins, because a
  // younger job's fault is reported only when the oldest job retires without one,
  // and a younger job is dropped or runs again after the oldest one halts.
  itb_syn_e  [QUEUES-1:0] syn_r;
  itb_addr_t [QUEUES-1:0] addr_r;
  itb_syn_e               rd_syn;
  itb_syn_e               wr_syn;

  assign rd_syn = (i_rd_err.resp == RESP_DECERR) ? SYN_RD_DECERR : SYN_RD_SLVERR;
  assign wr_syn = (i_wr_err.resp == RESP_DECERR) ? SYN_WR_DECERR : SYN_WR_SLVERR;

  always_ff @(posedge i_clk) begin
    for (int q = 0; q < QUEUES; q++) begin
      tag_index_t old_tag;
      tag_index_t young_tag;
      source_e    pick;
      old_tag = {QUEUE_W'(q), i_old[q]};
      young_tag = {QUEUE_W'(q), !i_old[q]};
      pick = event_new[old_tag] ? source[old_tag] : source[young_tag];
      if (event_new[old_tag] || (event_new[young_tag] && !i_faulted[old_tag])) begin
        case (pick)
          SOURCE_BEAT: begin
            syn_r[q]  <= i_beat_syn;
            addr_r[q] <= beat_addr;
          end
          SOURCE_READ: begin
            syn_r[q]  <= rd_syn;
            addr_r[q] <= i_rd_err.addr;
          end
          SOURCE_WRITE: begin
            syn_r[q]  <= wr_syn;
            addr_r[q] <= i_wr_err.addr;
          end
          SOURCE_ABORT: begin
            syn_r[q]  <= SYN_ABORT;
            addr_r[q] <= '0;
          end
          default: begin
            syn_r[q]  <= i_check_syn;
            addr_r[q] <= '0;
          end
        endcase
      end
    end
  end

  // Report port, lowest queue first
  logic       [QUEUES-1:0] report_request;
  logic                    report_go;
  itb_queue_t              report_queue;
  logic                    fault_valid_r;
  itb_fault_t              fault_r;

  always_comb begin
    report_go = 1'b0;
    report_queue = '0;
    for (int q = 0; q < QUEUES; q++) begin
      report_request[q] = !i_halt[q] && !i_halt_wait[q] &&
          (i_state[{QUEUE_W'(q), i_old[q]}] == JS_HALT);
    end
    for (int q = QUEUES - 1; q >= 0; q--) begin
      if (report_request[q]) begin
        report_go = 1'b1;
        report_queue = QUEUE_W'(q);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fault_valid_r <= 1'b0;
    else fault_valid_r <= report_go;
  end

  always_ff @(posedge i_clk) begin
    if (report_go) begin
      fault_r.queue <= report_queue;
      fault_r.syndrome <= syn_r[report_queue];
      fault_r.addr <= addr_r[report_queue];
      fault_r.index <= i_head[report_queue];
    end
  end

  assign o_report_go = report_go;
  assign o_report_queue = report_queue;
  assign o_fault_valid = i_rst_n && fault_valid_r;
  assign o_fault = fault_r;

`ifndef SYNTHESIS
  a_fault_syndrome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fault_valid |-> o_fault.syndrome != SYN_NONE);
  a_report_halted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_report_go |-> i_faulted[{
    o_report_queue, i_old[o_report_queue]
  }]);
`endif

endmodule
