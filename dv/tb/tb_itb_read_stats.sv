// Read-beat waits of every unpack fetch, printed with +RDMA_STATS
module tb_itb_read_stats (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_active,
    input logic i_go,
    input logic i_beats_ok,
    input logic i_hold,
    input logic i_out_free
);

  longint unsigned cycles;
  longint unsigned busy;
  longint unsigned beat_wait;
  longint unsigned out_wait;
  longint unsigned idle;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycles <= 0;
      busy <= 0;
      beat_wait <= 0;
      out_wait <= 0;
      idle <= 0;
    end else begin
      cycles <= cycles + 1;
      if (i_go) busy <= busy + 1;
      else if (!i_active) idle <= idle + 1;
      else if (i_out_free && !i_hold && !i_beats_ok) beat_wait <= beat_wait + 1;
      else out_wait <= out_wait + 1;
    end
  end

  final begin
    if ($test$plusargs("RDMA_STATS") && cycles != 0)
      $display(
          "RDMA_STATS %m cycles %0d moving %0d beat_wait %0d held %0d no_row %0d",
          cycles,
          busy,
          beat_wait,
          out_wait,
          idle
      );
  end

endmodule

bind itb_unpack_fetch tb_itb_read_stats u_read_stats (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_active  (act_valid_r),
    .i_go      (go),
    .i_beats_ok(beats_ok),
    .i_hold    (i_hold),
    .i_out_free(!o_valid || i_ready)
);

// Longest runs without a write burst or a read request, with the cycle each ended
module tb_itb_port_gaps (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_write,
    input logic i_read,
    input logic i_desc_read,
    input logic i_segment
);

  longint unsigned cycle;
  longint unsigned write_last;
  longint unsigned write_gap;
  longint unsigned write_gap_end;
  longint unsigned read_last;
  longint unsigned read_gap;
  longint unsigned read_gap_end;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle <= 0;
      write_last <= 0;
      write_gap <= 0;
      write_gap_end <= 0;
      read_last <= 0;
      read_gap <= 0;
      read_gap_end <= 0;
    end else begin
      cycle <= cycle + 1;
      if (i_write) begin
        if (write_last != 0 && cycle - write_last > write_gap) begin
          write_gap <= cycle - write_last;
          write_gap_end <= cycle;
          if ($test$plusargs("RDMA_STATS"))
            $display(
                "RDMA_STATS write gap %0d cycles ending at cycle %0d (read gap %0d so far)",
                cycle - write_last,
                cycle,
                cycle - read_last
            );
        end
        write_last <= cycle;
      end
      if ($test$plusargs("RDMA_GAPS")) begin
        if (i_read && read_last != 0 && cycle - read_last > 100)
          $display("RDMA_GAPS read gap %0d ending at %0d", cycle - read_last, cycle);
        if (i_write && write_last != 0 && cycle - write_last > 150)
          $display("RDMA_GAPS write gap %0d ending at %0d", cycle - write_last, cycle);
        if (i_desc_read) $display("RDMA_GAPS descriptor read at %0d", cycle);
        if (i_segment) $display("RDMA_GAPS segment at %0d", cycle);
      end
      if (i_read) begin
        if (read_last != 0 && cycle - read_last > read_gap) begin
          read_gap <= cycle - read_last;
          read_gap_end <= cycle;
        end
        read_last <= cycle;
      end
    end
  end

  final begin
    if ($test$plusargs("RDMA_STATS") && cycle != 0)
      $display(
          "RDMA_STATS %m longest write gap %0d ending at %0d, longest read gap %0d ending at %0d",
          write_gap,
          write_gap_end,
          read_gap,
          read_gap_end
      );
  end

endmodule

bind itb_top tb_itb_port_gaps u_port_gaps (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_write(o_wr_awvalid && i_wr_awready),
    .i_read(o_rd_arvalid && i_rd_arready),
    .i_desc_read(o_rd_arvalid && i_rd_arready && o_rd_arid == '0),
    .i_segment(rdseg_valid && rdseg_ready)
);
