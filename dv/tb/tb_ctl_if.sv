// Register port, reset and interrupts as seen by the host models
`timescale 1ns / 1ps

interface tb_ctl_if (
    input logic clk
);
  logic                                rst_n;
  logic                                awvalid;
  logic                                awready;
  logic [tb_itb_pkg::AXIL_ADDR_W-1:0]  awaddr;
  logic [           2:0]               awprot;
  logic                                wvalid;
  logic                                wready;
  logic [          31:0]               wdata;
  logic [           3:0]               wstrb;
  logic                                bvalid;
  logic                                bready;
  logic [           1:0]               bresp;
  logic                                arvalid;
  logic                                arready;
  logic [tb_itb_pkg::AXIL_ADDR_W-1:0]  araddr;
  logic [           2:0]               arprot;
  logic                                rvalid;
  logic                                rready;
  logic [          31:0]               rdata;
  logic [           1:0]               rresp;
  logic [tb_itb_pkg::QUEUES-1:0]       irq;
  longint unsigned                     cycle;

  // Cycles of the latest software abort pulse, completion record write and record
  // notice of each queue inside itb_top, kept by the testbench top
  longint unsigned                     abort_cycle[tb_itb_pkg::QUEUES];
  longint unsigned                     record_in_cycle[tb_itb_pkg::QUEUES];
  longint unsigned                     notice_cycle[tb_itb_pkg::QUEUES];
endinterface
