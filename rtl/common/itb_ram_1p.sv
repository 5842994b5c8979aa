// Single-port RAM with one cycle read latency and no write mask. Arrays of
// 4,096 bits and more are built from fakeram7 macros, smaller ones from flops.
module itb_ram_1p #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam bit USE_FLOPS = (DEPTH * WIDTH) < FLOP_MAX_BITS;

  // Macro choice
  localparam int unsigned MACRO_DEPTH = (DEPTH > 256) ? 2048 : (DEPTH > 64) ? 256 : 64;
  localparam int unsigned MACRO_WIDTH = (MACRO_DEPTH == 2048) ? 39 :
      ((MACRO_DEPTH == 256) && (WIDTH <= 32)) ? 32 : 256;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (USE_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) mem_r[i_addr] <= i_wdata;
        else o_rdata <= mem_r[i_addr];
      end
    end
  end else begin : g_macro
    logic [ROWS-1:0][COLS*MACRO_WIDTH-1:0] row_rdata;
    logic [COLS*MACRO_WIDTH-1:0] wdata_wide;
    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [ROW_W-1:0] row_sel;
    logic [ROW_W-1:0] row_sel_r;

    assign wdata_wide = (COLS * MACRO_WIDTH)'(i_wdata);
    assign macro_addr = MACRO_ADDR_W'(i_addr);
    assign row_sel = (ROWS > 1) ? ROW_W'(i_addr >> MACRO_ADDR_W) : '0;

    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) row_sel_r <= row_sel;
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic ce;
        assign ce = i_en && (row_sel == ROW_W'(row));
        if (MACRO_DEPTH == 2048) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk   (i_clk),
              .ce_in (ce),
              .we_in (i_we),
              .addr_in(macro_addr),
              .wd_in (wdata_wide[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_WIDTH == 32) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk   (i_clk),
              .ce_in (ce),
              .we_in (i_we),
              .addr_in(macro_addr),
              .wd_in (wdata_wide[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_DEPTH == 256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk   (i_clk),
              .ce_in (ce),
              .we_in (i_we),
              .addr_in(macro_addr),
              .wd_in (wdata_wide[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk   (i_clk),
              .ce_in (ce),
              .we_in (i_we),
              .addr_in(macro_addr),
              .wd_in (wdata_wide[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    assign o_rdata = WIDTH'(row_rdata[row_sel_r]);
  end

`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> 32'(i_addr) < DEPTH);
`endif

endmodule
