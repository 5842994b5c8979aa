// One-read one-write RAM with one cycle read latency. Arrays of 4,096 bits and
// more are built from fakeregfile macros, smaller ones from flops. A read of the
// address written in the same cycle returns the old data.
module itb_ram_1r1w #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_wen,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_ren,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam bit USE_FLOPS = (DEPTH * WIDTH) < FLOP_MAX_BITS;

  // Macro choice
  localparam int unsigned MACRO_DEPTH = (DEPTH > 64) ? 128 : (DEPTH > 32) ? 64 : 32;
  localparam int unsigned MACRO_WIDTH = (MACRO_DEPTH == 32) ? 46 : 64;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (USE_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_wen) mem_r[i_waddr] <= i_wdata;
      if (i_ren) o_rdata <= mem_r[i_raddr];
    end
  end else begin : g_macro
    logic [ROWS-1:0][COLS*MACRO_WIDTH-1:0] row_rdata;
    logic [COLS*MACRO_WIDTH-1:0] wdata_wide;
    logic [ROW_W-1:0] wrow;
    logic [ROW_W-1:0] rrow;
    logic [ROW_W-1:0] rrow_r;
    logic [MACRO_ADDR_W-1:0] macro_waddr;
    logic [MACRO_ADDR_W-1:0] macro_raddr;

    // Shallow arrays use the low part of a deeper macro
    assign macro_waddr = MACRO_ADDR_W'(i_waddr);
    assign macro_raddr = MACRO_ADDR_W'(i_raddr);

    assign wdata_wide = (COLS * MACRO_WIDTH)'(i_wdata);
    assign wrow = (ROWS > 1) ? ROW_W'(i_waddr >> MACRO_ADDR_W) : '0;
    assign rrow = (ROWS > 1) ? ROW_W'(i_raddr >> MACRO_ADDR_W) : '0;

    always_ff @(posedge i_clk) begin
      if (i_ren) rrow_r <= rrow;
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic wen;
        logic ren;
        assign wen = i_wen && (wrow == ROW_W'(row));
        assign ren = i_ren && (rrow == ROW_W'(row));
        if (MACRO_DEPTH == 128) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (ren),
              .wen_in   (wen),
              .raddr_in (macro_raddr),
              .waddr_in (macro_waddr),
              .wdata_in (wdata_wide[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rdata_out(row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_DEPTH == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (ren),
              .wen_in   (wen),
              .raddr_in (macro_raddr),
              .waddr_in (macro_waddr),
              .wdata_in (wdata_wide[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rdata_out(row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (ren),
              .wen_in   (wen),
              .raddr_in (macro_raddr),
              .waddr_in (macro_waddr),
              .wdata_in (wdata_wide[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rdata_out(row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    assign o_rdata = WIDTH'(row_rdata[rrow_r]);
  end

`ifndef SYNTHESIS
  a_waddr_range :
  assert property (@(posedge i_clk) i_wen |-> 32'(i_waddr) < DEPTH);
  a_raddr_range :
  assert property (@(posedge i_clk) i_ren |-> 32'(i_raddr) < DEPTH);
`endif

endmodule
