// Read bytes of every planned tile against the 16 KB tile bound

package tb_itb_tile_bound_pkg;
  longint unsigned worst_bytes;
  longint unsigned tiles;
  longint unsigned over;

  // A test clears the figures before the jobs it reports on
  function automatic void clear();
    worst_bytes = 0;
    tiles = 0;
    over = 0;
  endfunction
endpackage

// We sit on the walker's charge, which walks each plan's rows as the read
// segments will and counts whole 32-byte beats of luma, chroma and mask rows,
// the way the read DMA fetches them. The charge adds the destination bytes on
// top, so the read bytes are kept here apart from them.
module tb_itb_tile_bound #(
    parameter int unsigned CHARGE_W = 16,
    parameter int unsigned LIMIT = 16384
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input logic                i_load,
    input logic                i_add,
    input logic [CHARGE_W-1:0] i_bytes,
    input logic                i_done,
    input logic                i_eoj,
    input logic [         3:0] i_queue
);

  longint unsigned sum;
  longint unsigned job_worst[16];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum <= 0;
    end else if (i_load) begin
      sum <= 0;
    end else if (i_add) begin
      sum <= sum + longint'(i_bytes);
    end
  end

  // The figures are shared with the tests, which clear them, so they take
  // blocking assignments
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      foreach (job_worst[queue]) job_worst[queue] = 0;
    end else if (i_done && i_eoj) begin
      // +TILE_JOBS gives the worst tile of every job at its end-of-job marker
      if ($test$plusargs("TILE_JOBS"))
        $display("TILE_JOB %m queue %0d worst %0d read bytes", i_queue, job_worst[i_queue]);
      job_worst[i_queue] = 0;
    end else if (i_done && sum > job_worst[i_queue]) begin
      job_worst[i_queue] = sum;
    end
  end

  always @(posedge i_clk) begin
    if (i_rst_n && i_done) begin
      tb_itb_tile_bound_pkg::tiles++;
      if (sum > tb_itb_tile_bound_pkg::worst_bytes) tb_itb_tile_bound_pkg::worst_bytes = sum;
      if (sum > longint'(LIMIT)) begin
        tb_itb_tile_bound_pkg::over++;
        $error("%m: tile of queue %0d plans %0d read bytes, above the %0d-byte tile bound",
               i_queue, sum, LIMIT);
      end
    end
  end

  final begin
    if ($test$plusargs("TILE_STATS"))
      $display(
          "TILE_STATS %m %0d tiles, worst %0d read bytes",
          tb_itb_tile_bound_pkg::tiles,
          tb_itb_tile_bound_pkg::worst_bytes
      );
  end

endmodule

bind itb_walk_charge tb_itb_tile_bound #(
    .CHARGE_W(itb_pkg::WALK_CHARGE_W),
    .LIMIT   (itb_pkg::TILE_MAX_READ_BYTES)
) u_tile_bound (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_load (charge_load),
    .i_add  (sum_valid_r),
    .i_bytes(row_charge),
    .i_done (o_done),
    .i_eoj  (i_plan.eoj),
    .i_queue(i_plan.owner)
);
