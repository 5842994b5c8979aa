// Local CLUT and custom CSC banks of one source pipe, copied from the table store of
// itb_desc. Each kind has two banks tagged with queue and load number. A tile that finds
// no valid bank with its tag copies into the bank the running tile does not use, once no
// row still in flight reads that bank. The CLUT is kept four times so that four lanes
// look up per clock, and each copy holds both banks as 64 words of eight entries.
module itb_unpack_table
  import itb_pkg::*;
#(
    localparam int unsigned CLUT_LANES  = 4,
    localparam int unsigned CLUT_ADDR_W = 6
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    // Table need of a tile's first row
    input  logic                                         i_need_valid,
    input  itb_tbl_e                                     i_need_kind,
    input  itb_queue_t                                   i_need_queue,
    input  logic       [  LOADNO_W-1:0]                  i_need_load,
    output logic                                         o_need_ready,
    output logic                                         o_need_bank,
    input  logic                                         i_need_take,
    // Rows reading a bank: taken at intake, done at their last read
    input  logic                                         i_row_take,
    input  itb_tbl_e                                     i_row_take_kind,
    input  logic                                         i_row_take_bank,
    input  logic                                         i_clut_done,
    input  logic                                         i_clut_done_bank,
    input  logic                                         i_csc_done,
    input  logic                                         i_csc_done_bank,
    // Table bus
    output logic                                         o_treq_valid,
    input  logic                                         i_treq_ready,
    output itb_treq_t                                    o_treq,
    input  logic                                         i_tbeat_valid,
    input  itb_tbeat_t                                   i_tbeat,
    input  logic                                         i_tinval_valid,
    input  itb_queue_t                                   i_tinval_queue,
    // CLUT lookups
    input  logic                                         i_clut_ren,
    input  logic       [CLUT_LANES-1:0][CLUT_ADDR_W-1:0] i_clut_raddr,
    output logic       [CLUT_LANES-1:0][     BEAT_W-1:0] o_clut_rdata,
    // Custom CSC blocks
    output itb_cscm_t  [           1:0]                  o_custom
);

  localparam int unsigned KINDS = 2;
  localparam int unsigned KIND_CLUT = 0;
  localparam int unsigned KIND_CSC = 1;
  localparam int unsigned ROWS_W = 6;

  typedef enum logic [1:0] {
    CP_IDLE = 2'd0,
    CP_REQ  = 2'd1,
    CP_DATA = 2'd2
  } copy_state_e;

  // Bank tags
  logic       [KINDS-1:0][1:0]               valid_r;
  itb_queue_t [KINDS-1:0][1:0]               queue_r;
  logic       [KINDS-1:0][1:0][LOADNO_W-1:0] load_r;
  logic       [KINDS-1:0]                    cur_r;
  logic       [KINDS-1:0][1:0][  ROWS_W-1:0] rows_r;

  logic                                      need_kind;
  logic       [      1:0]                    match;

  assign need_kind = (i_need_kind == TBL_CSC);

  always_comb begin
    for (int unsigned bank = 0; bank < 2; bank++) begin
      match[bank] = valid_r[need_kind][bank] && queue_r[need_kind][bank] == i_need_queue &&
          load_r[need_kind][bank] == i_need_load;
    end
  end

  assign o_need_ready = i_need_valid && (match != '0);
  assign o_need_bank  = !match[0];

  // Copy control
  copy_state_e                state_r;
  logic                       copy_kind_r;
  logic                       copy_bank_r;
  logic                       copy_stale_r;
  itb_queue_t                 copy_queue_r;
  logic        [LOADNO_W-1:0] copy_load_r;
  logic                       start;
  logic                       target;
  logic                       beat_take;
  logic                       beat_last;

  assign target = !cur_r[need_kind];
  assign start     = (state_r == CP_IDLE) && i_need_valid && (match == '0) &&
      (rows_r[need_kind][target] == '0);
  assign beat_take = (state_r == CP_DATA) && i_tbeat_valid;
  assign beat_last = beat_take && i_tbeat.last;

  assign o_treq_valid = (state_r == CP_REQ);
  assign o_treq = '{queue: copy_queue_r, kind: copy_kind_r ? TBL_CSC : TBL_CLUT};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= CP_IDLE;
    end else begin
      case (state_r)
        CP_IDLE: if (start) state_r <= CP_REQ;
        CP_REQ:  if (i_treq_ready) state_r <= CP_DATA;
        CP_DATA: if (beat_last) state_r <= CP_IDLE;
        default: state_r <= CP_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      copy_kind_r  <= need_kind;
      copy_bank_r  <= target;
      copy_queue_r <= i_need_queue;
      copy_load_r  <= i_need_load;
    end
  end

  // A reload of the queue that lands during the copy leaves the bank unmatched
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start) begin
      copy_stale_r <= 1'b0;
    end else if (i_tinval_valid && i_tinval_queue == copy_queue_r && state_r != CP_IDLE) begin
      copy_stale_r <= 1'b1;
    end
  end

  // Tags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      cur_r   <= '0;
      queue_r <= '0;
      load_r  <= '0;
    end else begin
      for (int unsigned kind = 0; kind < KINDS; kind++) begin
        for (int unsigned bank = 0; bank < 2; bank++) begin
          if (i_tinval_valid && queue_r[kind][bank] == i_tinval_queue) valid_r[kind][bank] <= 1'b0;
        end
      end
      if (start) valid_r[need_kind][target] <= 1'b0;
      if (beat_last && !copy_stale_r && !(i_tinval_valid && i_tinval_queue == copy_queue_r)) begin
        valid_r[copy_kind_r][copy_bank_r] <= 1'b1;
        queue_r[copy_kind_r][copy_bank_r] <= copy_queue_r;
        load_r[copy_kind_r][copy_bank_r]  <= copy_load_r;
      end
      if (i_need_take) cur_r[need_kind] <= o_need_bank;
    end
  end

  // Rows in flight per bank
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rows_r <= '0;
    end else begin
      for (int unsigned bank = 0; bank < 2; bank++) begin
        rows_r[KIND_CLUT][bank] <= rows_r[KIND_CLUT][bank] +
            ROWS_W'(i_row_take && i_row_take_kind == TBL_CLUT && i_row_take_bank == 1'(bank)) -
            ROWS_W'(i_clut_done && i_clut_done_bank == 1'(bank));
        rows_r[KIND_CSC][bank] <= rows_r[KIND_CSC][bank] +
            ROWS_W'(i_row_take && i_row_take_kind == TBL_CSC && i_row_take_bank == 1'(bank)) -
            ROWS_W'(i_csc_done && i_csc_done_bank == 1'(bank));
      end
    end
  end

  // CLUT copies
  logic                   clut_wen;
  logic [CLUT_ADDR_W-1:0] clut_waddr;

  assign clut_wen   = beat_take && !copy_kind_r;
  assign clut_waddr = {copy_bank_r, i_tbeat.index};

  for (genvar lane = 0; lane < CLUT_LANES; lane++) begin : g_clut
    itb_ram_1r1w #(
        .DEPTH(2 * TBL_CLUT_BEATS),
        .WIDTH(BEAT_W)
    ) u_clut (
        .i_clk  (i_clk),
        .i_wen  (clut_wen),
        .i_waddr(clut_waddr),
        .i_wdata(i_tbeat.data),
        .i_ren  (i_clut_ren),
        .i_raddr(i_clut_raddr[lane]),
        .o_rdata(o_clut_rdata[lane])
    );
  end

  // Custom CSC blocks
  always_ff @(posedge i_clk) begin
    if (beat_take && copy_kind_r) begin
      o_custom[copy_bank_r] <= itb_cscm_t'(i_tbeat.data[$bits(itb_cscm_t)-1:0]);
    end
  end

`ifndef SYNTHESIS
  a_treq_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_treq_valid && !i_treq_ready |=> o_treq_valid && $stable(
      o_treq
  ));
  a_beat_solicited :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tbeat_valid |-> state_r == CP_DATA);
  a_beat_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_take |-> i_tbeat.kind == (copy_kind_r ? TBL_CSC : TBL_CLUT));
  a_csc_one_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_take && copy_kind_r |-> i_tbeat.last && i_tbeat.index == '0);
  a_rows_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clut_done |-> rows_r[KIND_CLUT][i_clut_done_bank] != '0);
  a_take_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_need_take |-> o_need_ready);
  a_copy_target_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clut_ren |-> !(state_r == CP_DATA && !copy_kind_r &&
      i_clut_raddr[0][CLUT_ADDR_W-1] == copy_bank_r));
`endif

endmodule
