// Two-deep row staging of the fetch and the window. A taken row waits in the next slot
// and moves to the active slot when the active row ends, so the next row's setup is
// ready on the cycle the previous row's last group leaves.
module itb_unpack_rows #(
    parameter type T = logic [7:0]
) (
    input  logic i_clk,
    input  logic i_rst_n,
    // Row commands
    input  logic i_row_valid,
    output logic o_row_ready,
    input  T     i_row,
    // Active row and its end
    input  logic i_row_end,
    output logic o_load,
    output T     o_next,
    output logic o_act_valid,
    output T     o_act
);

  T     next_r;
  logic next_valid_r;
  T     act_r;
  logic act_valid_r;
  logic take_row;

  assign o_load      = !act_valid_r || i_row_end;
  assign o_row_ready = !next_valid_r || o_load;
  assign take_row    = i_row_valid && o_row_ready;
  assign o_next      = next_r;
  assign o_act_valid = act_valid_r;
  assign o_act       = act_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_valid_r <= 1'b0;
      act_valid_r  <= 1'b0;
    end else begin
      if (take_row) begin
        next_valid_r <= 1'b1;
      end else if (o_load) begin
        next_valid_r <= 1'b0;
      end
      if (o_load) act_valid_r <= next_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_row) next_r <= i_row;
    if (o_load) act_r <= next_r;
  end

`ifndef SYNTHESIS
  a_end_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_row_end |-> act_valid_r);
  a_row_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_row_valid && !o_row_ready |=> i_row_valid && $stable(
      i_row
  ));
`endif

endmodule
