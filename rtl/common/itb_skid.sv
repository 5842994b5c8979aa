// Two-entry skid buffer: registered ready and data, full throughput, ready low in reset
module itb_skid #(
    parameter type T = logic [7:0]
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_valid,
    output logic o_ready,
    input  T     i_data,
    output logic o_valid,
    input  logic i_ready,
    output T     o_data
);

  T     main_r;
  T     skid_r;
  logic main_valid_r;
  logic skid_valid_r;

  assign o_ready = i_rst_n && !skid_valid_r;
  assign o_valid = main_valid_r;
  assign o_data  = main_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      main_valid_r <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      if (!main_valid_r || i_ready) begin
        main_valid_r <= skid_valid_r || i_valid;
        skid_valid_r <= 1'b0;
      end else if (i_valid && o_ready) begin
        skid_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!main_valid_r || i_ready) begin
      main_r <= skid_valid_r ? skid_r : i_data;
    end
    if (o_ready) skid_r <= i_data;
  end

`ifndef SYNTHESIS
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));
  a_skid_needs_main :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r |-> main_valid_r);
`endif

endmodule
