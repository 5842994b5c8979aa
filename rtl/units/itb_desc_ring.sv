// Ring pointers of the sixteen queues in itb_desc: HEAD, the next index to
// fetch and which of the two tags holds the oldest job. HEAD advances when the
// oldest job's record is written and stays on a failed descriptor while the
// queue is halted. RESUME restarts the ring one past it, or two past it when the
// younger job completed during the halt.
module itb_desc_ring
  import itb_pkg::*;
(
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic       [QUEUES-1:0][RING_LOG2_W-1:0] i_ring_log2,
    input  logic                                     i_fetch_go,
    input  itb_queue_t                               i_fetch_queue,
    input  logic       [QUEUES-1:0]                  i_record_go,
    input  logic       [QUEUES-1:0]                  i_record_irq,
    input  logic       [QUEUES-1:0]                  i_halt_go,
    input  logic       [QUEUES-1:0]                  i_drop_go,
    input  logic       [QUEUES-1:0]                  i_old_idle,
    input  logic       [QUEUES-1:0]                  i_resume,
    output itb_index_t [QUEUES-1:0]                  o_head,
    output itb_index_t [QUEUES-1:0]                  o_next,
    output logic       [QUEUES-1:0]                  o_old,
    output logic       [QUEUES-1:0]                  o_halt,
    output logic       [QUEUES-1:0]                  o_done
);

  function automatic itb_index_t ring_mask(logic [RING_LOG2_W-1:0] log2);
    return ~(itb_index_t'('1) << log2);
  endfunction

  function automatic itb_index_t ring_next(itb_index_t index, logic [RING_LOG2_W-1:0] log2);
    return (index + 1'b1) & ring_mask(log2);
  endfunction

  itb_index_t [QUEUES-1:0] head_r;
  itb_index_t [QUEUES-1:0] next_r;
  logic       [QUEUES-1:0] old_r;
  logic       [QUEUES-1:0] halt_r;
  logic       [QUEUES-1:0] done_r;
  logic       [QUEUES-1:0] skip_r;
  logic       [QUEUES-1:0] resume_r;
  logic       [QUEUES-1:0] resume_go;

  // RESUME waits until the younger job the walker still had is gone
  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      resume_go[q] = halt_r[q] && (resume_r[q] || i_resume[q]) && i_old_idle[q];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int q = 0; q < QUEUES; q++) begin
      if (!i_rst_n) begin
        head_r[q] <= '0;
        next_r[q] <= '0;
        old_r[q] <= 1'b0;
        halt_r[q] <= 1'b0;
        done_r[q] <= 1'b0;
        skip_r[q] <= 1'b0;
        resume_r[q] <= 1'b0;
      end else begin
        logic [RING_LOG2_W-1:0] log2;
        log2 = i_ring_log2[q];
        done_r[q] <= 1'b0;

        if (i_fetch_go && (i_fetch_queue == QUEUE_W'(q))) next_r[q] <= ring_next(next_r[q], log2);

        if (i_record_go[q]) begin
          if (halt_r[q]) skip_r[q] <= 1'b1;
          else head_r[q] <= ring_next(head_r[q], log2);
          old_r[q]  <= !old_r[q];
          done_r[q] <= i_record_irq[q];
        end

        // HEAD stays on the failed descriptor until RESUME
        if (i_halt_go[q]) begin
          halt_r[q] <= 1'b1;
          old_r[q]  <= !old_r[q];
        end
        if (i_drop_go[q]) old_r[q] <= !old_r[q];

        if (halt_r[q] && i_resume[q]) resume_r[q] <= 1'b1;
        if (resume_go[q]) begin
          itb_index_t restart;
          restart = (head_r[q] + (skip_r[q] ? 12'd2 : 12'd1)) & ring_mask(log2);
          halt_r[q]   <= 1'b0;
          resume_r[q] <= 1'b0;
          skip_r[q]   <= 1'b0;
          head_r[q]   <= restart;
          next_r[q]   <= restart;
        end
      end
    end
  end

  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      o_head[q] = head_r[q] & ring_mask(i_ring_log2[q]);
      o_next[q] = next_r[q] & ring_mask(i_ring_log2[q]);
    end
  end

  assign o_old  = old_r;
  assign o_halt = halt_r;
  assign o_done = i_rst_n ? done_r : '0;

`ifndef SYNTHESIS
  for (genvar q = 0; q < QUEUES; q++) begin : g_queue_assert
    a_one_turn :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {i_record_go[q], i_halt_go[q], i_drop_go[q]}
    ));
    a_skip_halted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) skip_r[q] |-> halt_r[q]);
  end
`endif

endmodule
