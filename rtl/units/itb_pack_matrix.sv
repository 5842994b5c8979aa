// Conversion matrix of the packer. The head command's matrix is the identity for RGB,
// the BT.601 luma row for MONO8 and the preset or custom block of its CSCD for YUV. Custom
// blocks are copied from the table store into two local banks tagged with queue and load
// number, one beat per copy, and a copy for the head command may overlap the running tile.
// Each bank also keeps the rounding constant less M * P of its block, worked out in three
// stages after the beat, so the conversion never multiplies by the input offsets.
module itb_pack_matrix
  import itb_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // Head command
    input  logic                          i_valid,
    input  logic                          i_take,
    input  logic                          i_marker,
    input  itb_queue_t                    i_queue,
    input  itb_fmt_e                      i_fmt,
    input  itb_csc_e                      i_csc,
    input  logic           [LOADNO_W-1:0] i_load,
    output logic                          o_table_ready,
    output itb_csc_mat_t                  o_mat,
    output itb_pack_bias_t                o_bias,
    // Table bus
    output logic                          o_treq_valid,
    input  logic                          i_treq_ready,
    output itb_treq_t                     o_treq,
    input  logic                          i_tbeat_valid,
    input  itb_tbeat_t                    i_tbeat,
    input  logic                          i_tinval_valid,
    input  itb_queue_t                    i_tinval_queue
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned SLICE_W = 4;
  localparam int unsigned SLICES = CSC_COEF_W / SLICE_W;
  localparam int unsigned SLICE_PROD_W = CSC_COEF_W + SLICE_W + 1;
  localparam int unsigned BIAS_STAGES = 3;
  localparam logic signed [PACK_BIAS_W-1:0] MAT_ROUND = 1 <<< (PACK_MAT_FRAC_W - 1);

  function automatic logic yuv(itb_fmt_e fmt);
    return fmt == FMT_YUV444 || fmt == FMT_YUV422 || fmt == FMT_YUV420_2P;
  endfunction

  function automatic logic needs_table(logic marker, itb_fmt_e fmt, itb_csc_e csc);
    return !marker && yuv(fmt) && csc == CSC_CUSTOM;
  endfunction

  typedef logic signed [CSC_COEF_W-1:0] coef_t;
  typedef logic signed [SLICE_PROD_W-1:0] slice_prod_t;
  typedef logic signed [PACK_BIAS_W-1:0] bias_t;

  // Preset matrices of the destination, RGB in and YUV out
  function automatic itb_csc_mat_t preset(itb_csc_e csc);
    itb_csc_mat_t mat;
    coef_t table_value[9];
    logic limited;
    case (csc)
      CSC_BT601_FULL:
      table_value = '{
          16'sd2449,
          16'sd4809,
          16'sd934,
          -16'sd1382,
          -16'sd2714,
          16'sd4096,
          16'sd4096,
          -16'sd3430,
          -16'sd666
      };
      CSC_BT601_LIMIT:
      table_value = '{
          16'sd2104,
          16'sd4130,
          16'sd802,
          -16'sd1214,
          -16'sd2384,
          16'sd3598,
          16'sd3598,
          -16'sd3013,
          -16'sd585
      };
      CSC_BT709_FULL:
      table_value = '{
          16'sd1742,
          16'sd5859,
          16'sd591,
          -16'sd939,
          -16'sd3157,
          16'sd4096,
          16'sd4096,
          -16'sd3720,
          -16'sd376
      };
      CSC_BT709_LIMIT:
      table_value = '{
          16'sd1496,
          16'sd5032,
          16'sd508,
          -16'sd824,
          -16'sd2774,
          16'sd3598,
          16'sd3598,
          -16'sd3268,
          -16'sd330
      };
      CSC_BT2020_FULL:
      table_value = '{
          16'sd2152,
          16'sd5554,
          16'sd486,
          -16'sd1144,
          -16'sd2952,
          16'sd4096,
          16'sd4096,
          -16'sd3767,
          -16'sd329
      };
      CSC_BT2020_LIMIT:
      table_value = '{
          16'sd1848,
          16'sd4770,
          16'sd417,
          -16'sd1005,
          -16'sd2593,
          16'sd3598,
          16'sd3598,
          -16'sd3309,
          -16'sd289
      };
      // No conversion: Y from G, U from B, V from R
      default:
      table_value = '{
          16'sd0,
          16'sd8192,
          16'sd0,
          16'sd0,
          16'sd0,
          16'sd8192,
          16'sd8192,
          16'sd0,
          16'sd0
      };
    endcase
    limited = csc == CSC_BT601_LIMIT || csc == CSC_BT709_LIMIT || csc == CSC_BT2020_LIMIT;
    for (int unsigned row = 0; row < 3; row++) begin
      for (int unsigned col = 0; col < 3; col++) mat.m[row][col] = table_value[3*row+col];
      mat.p[row] = '0;
    end
    mat.q[0] = limited ? CSC_COEF_W'(16) : CSC_COEF_W'(0);
    mat.q[1] = (csc == CSC_NONE) ? CSC_COEF_W'(0) : CSC_COEF_W'(128);
    mat.q[2] = (csc == CSC_NONE) ? CSC_COEF_W'(0) : CSC_COEF_W'(128);
    return mat;
  endfunction

  function automatic itb_csc_mat_t identity();
    itb_csc_mat_t mat;
    mat = '0;
    for (int unsigned row = 0; row < 3; row++) mat.m[row][row] = CSC_COEF_W'(8192);
    return mat;
  endfunction

  // Custom block of the table store: M, P and Q as little-endian halfwords from byte 0
  function automatic itb_csc_mat_t unpack_table(logic [BEAT_W-1:0] data);
    itb_csc_mat_t mat;
    for (int unsigned row = 0; row < 3; row++) begin
      for (int unsigned col = 0; col < 3; col++) begin
        mat.m[row][col] = data[16*(3*row+col)+:CSC_COEF_W];
      end
      mat.p[row] = data[16*(9+row)+:CSC_COEF_W];
      mat.q[row] = data[16*(12+row)+:CSC_COEF_W];
    end
    return mat;
  endfunction

  // Custom matrix banks, tagged with queue and load number
  logic           [      BANKS-1:0]               bank_valid_r;
  itb_queue_t     [      BANKS-1:0]               bank_queue_r;
  logic           [      BANKS-1:0][LOADNO_W-1:0] bank_load_r;
  itb_csc_mat_t   [      BANKS-1:0]               bank_mat_r;
  itb_pack_bias_t [      BANKS-1:0]               bank_bias_r;
  logic           [BIAS_STAGES-1:0]               bias_step_r;
  logic                                           copy_done;
  logic                                           last_bank_r;
  logic                                           req_valid_r;
  logic                                           copy_busy_r;
  logic                                           copy_bank_r;
  logic                                           copy_dead_r;
  logic           [      BANKS-1:0]               bank_hit;
  logic                                           head_hit;
  logic                                           head_bank;
  logic                                           victim;

  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      bank_hit[bank] = bank_valid_r[bank] && bank_queue_r[bank] == i_queue &&
          bank_load_r[bank] == i_load;
    end
  end

  assign head_hit = bank_hit != '0;
  assign head_bank = bank_hit[1];
  assign o_table_ready = !needs_table(i_marker, i_fmt, i_csc) || head_hit;
  assign victim = !last_bank_r;
  assign o_treq_valid = req_valid_r;
  assign o_treq = '{queue: i_queue, kind: TBL_CSC};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_valid_r <= '0;
      bias_step_r  <= '0;
      last_bank_r  <= 1'b0;
      req_valid_r  <= 1'b0;
      copy_busy_r  <= 1'b0;
      copy_bank_r  <= 1'b0;
      copy_dead_r  <= 1'b0;
    end else begin
      if (req_valid_r) begin
        if (i_treq_ready) begin
          req_valid_r <= 1'b0;
          copy_busy_r <= 1'b1;
          copy_bank_r <= victim;
          copy_dead_r <= 1'b0;
        end
      end else if (i_valid && needs_table(
              i_marker, i_fmt, i_csc
          ) && !head_hit && !copy_busy_r) begin
        req_valid_r <= 1'b1;
      end

      if (i_tinval_valid) begin
        for (int unsigned bank = 0; bank < BANKS; bank++) begin
          if (bank_queue_r[bank] == i_tinval_queue) bank_valid_r[bank] <= 1'b0;
        end
        if (copy_busy_r && i_queue == i_tinval_queue) copy_dead_r <= 1'b1;
      end

      if (req_valid_r && i_treq_ready) bank_valid_r[victim] <= 1'b0;

      bias_step_r <= {bias_step_r[BIAS_STAGES-2:0], i_tbeat_valid && i_tbeat.last};

      if (copy_done) begin
        copy_busy_r <= 1'b0;
        bank_valid_r[copy_bank_r] <= !copy_dead_r && !(i_tinval_valid && i_queue == i_tinval_queue);
        last_bank_r <= copy_bank_r;
      end

      if (i_take && needs_table(i_marker, i_fmt, i_csc)) last_bank_r <= head_bank;
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_valid_r && i_treq_ready) begin
      bank_queue_r[victim] <= i_queue;
      bank_load_r[victim]  <= i_load;
    end
    if (i_tbeat_valid) bank_mat_r[copy_bank_r] <= unpack_table(i_tbeat.data);
  end

  // Bias of the copied block: slices of P, whole products, then the row sums. The copy
  // stays busy until the bias is written, so the bank cannot change under it.
  // The output offsets play no part in the bias
  // verilator lint_off UNUSEDSIGNAL
  itb_csc_mat_t                        copy_mat;
  // verilator lint_on UNUSEDSIGNAL
  slice_prod_t  [2:0][2:0][SLICES-1:0] slice_r;
  bias_t        [2:0][2:0]             prod_r;

  assign copy_mat  = bank_mat_r[copy_bank_r];
  assign copy_done = bias_step_r[BIAS_STAGES-1];

  always_ff @(posedge i_clk) begin
    for (int unsigned row = 0; row < 3; row++) begin
      for (int unsigned col = 0; col < 3; col++) begin
        for (int unsigned slice = 0; slice < SLICES; slice++) begin
          logic signed [SLICE_W:0] part;
          if (slice == SLICES - 1)
            part = (SLICE_W + 1)'($signed(copy_mat.p[col][slice*SLICE_W+:SLICE_W]));
          else part = {1'b0, copy_mat.p[col][slice*SLICE_W+:SLICE_W]};
          if (bias_step_r[0]) slice_r[row][col][slice] <= coef_t'(copy_mat.m[row][col]) * part;
        end
        if (bias_step_r[1]) begin
          prod_r[row][col] <= bias_t'(slice_r[row][col][0]) +
              (bias_t'(slice_r[row][col][1]) <<< SLICE_W) +
              (bias_t'(slice_r[row][col][2]) <<< (2 * SLICE_W)) +
              (bias_t'(slice_r[row][col][3]) <<< (3 * SLICE_W));
        end
      end
      if (copy_done) begin
        bank_bias_r[copy_bank_r][row] <= MAT_ROUND - prod_r[row][0] - prod_r[row][1] -
            prod_r[row][2];
      end
    end
  end

  // Matrix of the head command. The presets and the identity have no input offsets.
  always_comb begin
    if (!yuv(i_fmt)) o_mat = (i_fmt == FMT_MONO8) ? preset(CSC_BT601_FULL) : identity();
    else if (i_csc == CSC_CUSTOM) o_mat = bank_mat_r[head_bank];
    else o_mat = preset(i_csc);
    if (yuv(i_fmt) && i_csc == CSC_CUSTOM) o_bias = bank_bias_r[head_bank];
    else o_bias = {3{MAT_ROUND}};
  end

`ifndef SYNTHESIS
  a_table_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take && needs_table(
      i_marker, i_fmt, i_csc
  ) |-> head_hit);
  a_one_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_treq_valid |-> !copy_busy_r);
  a_treq_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_treq_valid && !i_treq_ready |=> o_treq_valid && $stable(
      o_treq
  ));
  a_tbeat_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tbeat_valid |-> copy_busy_r && i_tbeat.kind == TBL_CSC && i_tbeat.index == '0 &&
      i_tbeat.last && bias_step_r == '0);
  // verilator lint_off UNUSEDSIGNAL
  function automatic itb_pack_bias_t full_bias(itb_csc_mat_t mat);
    itb_pack_bias_t bias;
    for (int unsigned row = 0; row < 3; row++) begin
      bias[row] = MAT_ROUND;
      for (int unsigned col = 0; col < 3; col++) begin
        bias[row] = bias_t'(bias[row]) - bias_t'(coef_t'(mat.m[row][col])) *
            bias_t'(coef_t'(mat.p[col]));
      end
    end
    return bias;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  a_bias_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_take && !i_marker |-> o_bias == full_bias(
      o_mat
  ));
`endif

endmodule
