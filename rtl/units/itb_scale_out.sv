// Output queue of a scaler engine. The engine claims a place in the queue when it issues
// the work of a beat and pushes the beat when it leaves the pipeline, so a full queue stalls
// the engine at issue and never mid-pipeline. Beats are assembled lane by lane, and the
// lanes not written keep their previous values. The head of the queue is a register of its
// own, which a beat enters straight when the queue behind it is empty, so the output leaves
// from a flop with no added latency.
module itb_scale_out
  import itb_pkg::*;
#(
    parameter  int unsigned DEPTH  = 8,
    parameter  int unsigned LANE_W = PX_W,
    parameter  type         BEAT_T = itb_px4_t,
    localparam int unsigned LANES  = 4
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // Places in the queue
    input  logic                          i_claim,
    output logic                          o_credit,
    // Beat assembly
    input  logic  [LANES-1:0]             i_lane_en,
    input  logic  [LANES-1:0][LANE_W-1:0] i_lane_px,
    input  logic                          i_push,
    input  logic  [      2:0]             i_n,
    input  logic                          i_eol,
    input  logic                          i_eot,
    // Output beats
    output logic                          o_px_valid,
    input  logic                          i_px_ready,
    output BEAT_T                         o_px,
    output logic                          o_idle
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic  [COUNT_W-1:0]             used_r;
  logic                            queue_ready;
  logic  [COUNT_W-1:0]             queue_count;
  logic  [  LANES-1:0][LANE_W-1:0] asm_r;
  BEAT_T                           beat;

  // Credit. Places claimed and beats queued are counted together, so the engine's issue
  // decision sees one compare on a flop.
  assign o_credit = (32'(used_r) < DEPTH);
  assign o_idle   = (used_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r <= '0;
    end else begin
      used_r <= used_r + COUNT_W'(i_claim) - COUNT_W'(o_px_valid && i_px_ready);
    end
  end

  // Assembly
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      beat.px[lane] = i_lane_en[lane] ? i_lane_px[lane] : asm_r[lane];
    end
    beat.n   = i_n;
    beat.eol = i_eol;
    beat.eot = i_eot;
  end

  always_ff @(posedge i_clk) begin
    if (i_lane_en != '0) asm_r <= beat.px;
  end

  // Queue with its head in a register
  itb_head_fifo #(
      .T    (BEAT_T),
      .DEPTH(DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_push),
      .o_ready(queue_ready),
      .i_data (beat),
      .o_valid(o_px_valid),
      .i_ready(i_px_ready),
      .o_data (o_px),
      .o_count(queue_count)
  );

`ifndef SYNTHESIS
  // Places claimed and not pushed yet
  logic [COUNT_W-1:0] inflight_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inflight_r <= '0;
    end else begin
      inflight_r <= inflight_r + COUNT_W'(i_claim) - COUNT_W'(i_push);
    end
  end

  a_used_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(used_r) == 32'(inflight_r) + 32'(queue_count));
  a_claim_has_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_claim |-> o_credit);
  a_push_claimed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> inflight_r != '0 || i_claim);
  a_push_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> queue_ready);
  a_eot_with_eol :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push && i_eot |-> i_eol);
  a_n_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push |-> i_n != '0 && i_n <= 3'(LANES));

  // Every counted lane of a pushed beat is written after the previous push, so a lane
  // kept from an earlier beat or from before reset lies past the count
  logic [LANES-1:0] written_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_push) begin
      written_r <= '0;
    end else begin
      written_r <= written_r | i_lane_en;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_counted_lane
    a_counted_lane_written :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_push && 3'(lane) < i_n |-> written_r[lane] || i_lane_en[lane]);
  end
`endif

endmodule
