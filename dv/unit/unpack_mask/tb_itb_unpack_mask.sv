// Unit testbench of the mask expander: A8 and A1 rows at any byte and bit offset, solid
// masks, edge replication, backpressure and reset in mid-traffic
module tb_itb_unpack_mask;
  import itb_pkg::*;

  localparam int unsigned TIMEOUT = 2000000;
  localparam int unsigned PHASES = 8;
  localparam int unsigned ROWS_PER_PHASE = 300;

  typedef struct packed {
    logic [3:0][7:0] alpha;
    logic [2:0]      n;
    logic            eol;
    logic            eot;
  } group_t;

  logic       clk;
  logic       rst_n;
  logic       row_valid;
  logic       row_ready;
  itb_uprow_t row;
  logic       beat_valid;
  logic       beat_ready;
  itb_rbeat_t beat;
  logic       px_valid;
  logic       px_ready;
  itb_px4_t   px;
  logic       tile_done;

  itb_unpack_mask u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_row_valid (row_valid),
      .o_row_ready (row_ready),
      .i_row       (row),
      .i_beat_valid(beat_valid),
      .o_beat_ready(beat_ready),
      .i_beat      (beat),
      .o_px_valid  (px_valid),
      .i_px_ready  (px_ready),
      .o_px        (px),
      .o_tile_done (tile_done)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  itb_uprow_t          row_q          [$];
  logic        [255:0] beat_q         [$];
  group_t              exp_q          [$];

  int unsigned         errors = 0;
  int unsigned         groups_out = 0;
  int unsigned         rows_a1 = 0;
  int unsigned         rows_a8 = 0;
  int unsigned         gap_pct = 0;

  // Reference: alpha of fetched pixel index of a row, from the row's bytes
  function automatic int alpha_of(ref byte unsigned bytes[], input int fmt, input int offset,
                                  input int bitoff, input int index);
    int bit_index;
    if (fmt == FMT_A8) return bytes[offset+index];
    bit_index = 8 * offset + bitoff + index;
    return ((bytes[bit_index/8] >> (7 - bit_index % 8)) & 1) ? 255 : 0;
  endfunction

  task automatic make_row(input logic last);
    itb_uprow_t   r;
    byte unsigned bytes[];
    int fmt, offset, bitoff, fetched, left, right, total, span, out_px;
    int alphas[$];
    group_t group;
    r = '0;
    fmt = ($urandom_range(0, 1) == 0) ? FMT_A8 : FMT_A1;
    offset = $urandom_range(0, 31);
    bitoff = (fmt == FMT_A1) ? $urandom_range(0, 7) : 0;
    fetched = ($urandom_range(0, 9) == 0) ? $urandom_range(100, 1024) : $urandom_range(1, 40);
    left = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 15) : 0;
    right = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 40) : 0;
    r.fmt = itb_fmt_e'(fmt);
    r.solid = ($urandom_range(0, 15) == 0);
    r.color = $urandom();
    r.last = last;
    alphas = {};
    if (r.solid) begin
      offset  = 0;
      bitoff  = 0;
      fetched = 0;
      right   = $urandom_range(1, 40);
    end else begin
      span  = (fmt == FMT_A8) ? offset + fetched : offset + (bitoff + fetched + 7) / 8;
      bytes = new[((span + 31) / 32) * 32];
      foreach (bytes[index]) bytes[index] = 8'($urandom());
      for (int beat_index = 0; beat_index < bytes.size() / 32; beat_index++) begin
        logic [255:0] data;
        for (int index = 0; index < 32; index++) data[8*index+:8] = bytes[32*beat_index+index];
        beat_q.push_back(data);
      end
      for (int index = 0; index < fetched; index++) begin
        alphas.push_back(alpha_of(bytes, fmt, offset, bitoff, index));
      end
      if (fmt == FMT_A1) rows_a1++;
      else rows_a8++;
    end
    r.offset = 5'(offset);
    r.bitoff = 3'(bitoff);
    r.px = ROWPX_W'(fetched);
    r.rep_l = 4'(left);
    r.rep_r = ROWPX_W'(right);
    row_q.push_back(r);

    total  = left + fetched + right;
    out_px = 0;
    group  = '0;
    for (int index = 0; index < total; index++) begin
      int value;
      if (r.solid) value = r.color[31:24];
      else if (index < left) value = alphas[0];
      else if (index >= left + fetched) value = alphas[fetched-1];
      else value = alphas[index-left];
      group.alpha[out_px] = 8'(value);
      out_px++;
      if (out_px == 4 || index == total - 1) begin
        group.n   = 3'(out_px);
        group.eol = (index == total - 1);
        group.eot = group.eol && last;
        exp_q.push_back(group);
        group  = '0;
        out_px = 0;
      end
    end
  endtask

  // Drivers: valid holds until taken
  logic row_gap;
  logic beat_gap;
  logic out_gap;
  logic row_hold;
  logic beat_hold;

  always @(posedge clk) begin
    row_gap  <= ($urandom_range(0, 99) < gap_pct);
    beat_gap <= ($urandom_range(0, 99) < gap_pct);
    out_gap  <= ($urandom_range(0, 99) < gap_pct);
    if (!rst_n) begin
      row_hold  <= 1'b0;
      beat_hold <= 1'b0;
    end else begin
      row_hold  <= row_valid && !row_ready;
      beat_hold <= beat_valid && !beat_ready;
      if (row_valid && row_ready) void'(row_q.pop_front());
      if (beat_valid && beat_ready) void'(beat_q.pop_front());
    end
  end

  always_comb begin
    row_valid = rst_n && (row_q.size() != 0) && (row_hold || !row_gap);
    beat_valid = rst_n && (beat_q.size() != 0) && (beat_hold || !beat_gap);
    row = (row_q.size() != 0) ? row_q[0] : '0;
    beat.data = (beat_q.size() != 0) ? beat_q[0] : '0;
    beat.err = 1'b0;
    px_ready = !out_gap;
  end

  // Output check
  always @(posedge clk) begin
    if (rst_n && px_valid && px_ready) begin
      group_t expected;
      groups_out++;
      if (exp_q.size() == 0) begin
        $display("ERROR: output group with none expected");
        errors++;
      end else begin
        expected = exp_q.pop_front();
        if (px.n != expected.n || px.eol != expected.eol || px.eot != expected.eot) begin
          $display("ERROR: group %0d n/eol/eot %0d/%0d/%0d, expected %0d/%0d/%0d", groups_out,
                   px.n, px.eol, px.eot, expected.n, expected.eol, expected.eot);
          errors++;
        end
        for (int lane = 0; lane < 4; lane++) begin
          if (lane < int'(expected.n) && px.px[lane] !== {expected.alpha[lane], 24'h0}) begin
            $display("ERROR: group %0d lane %0d got %08h, expected alpha %02h", groups_out, lane,
                     px.px[lane], expected.alpha[lane]);
            errors++;
          end
        end
      end
      if (errors > 20) begin
        $display("TEST FAILED (%0d errors)", errors);
        $finish;
      end
    end
  end

  initial begin
    int unsigned seed;
    int guard;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    for (int phase = 0; phase < PHASES; phase++) begin
      gap_pct = (phase % 2 == 0) ? 0 : $urandom_range(10, 60);
      for (int index = 0; index < ROWS_PER_PHASE; index++) make_row($urandom_range(0, 3) == 0);
      if (phase % 4 == 3) begin
        repeat ($urandom_range(100, 1500)) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b0;
        repeat (3) @(posedge clk);
        @(negedge clk);
        row_q.delete();
        beat_q.delete();
        exp_q.delete();
        rst_n = 1'b1;
        $display("reset in mid-traffic");
      end else begin
        guard = 0;
        while ((row_q.size() != 0 || exp_q.size() != 0) && guard < 200000) begin
          @(posedge clk);
          guard++;
        end
        if (row_q.size() != 0 || exp_q.size() != 0 || beat_q.size() != 0) begin
          $display("ERROR: phase %0d did not drain", phase);
          errors++;
        end
      end
    end
    $display("groups %0d, A8 rows %0d, A1 rows %0d", groups_out, rows_a8, rows_a1);
    if (rows_a1 == 0 || rows_a8 == 0) begin
      $display("ERROR: a mask format never ran");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  initial begin
    #(2 * TIMEOUT);
    $display("TEST FAILED (time-out)");
    $finish;
  end

endmodule
