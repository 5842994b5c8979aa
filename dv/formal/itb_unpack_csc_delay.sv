// Gold side of make equiv-csc: the CSC read from git behind one input register stage
module itb_unpack_csc_delay
  import itb_pkg::*;
#(
    localparam int unsigned LANES = 8
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_en,
    input  itb_cscm_t   [      1:0] i_custom,
    input  logic                    i_valid,
    input  itb_argb_t   [LANES-1:0] i_px,
    input  itb_uvfrac_t [LANES-1:0] i_uv_frac,
    input  logic        [      3:0] i_n,
    input  logic                    i_eol,
    input  logic                    i_yuv,
    input  itb_fmt_e                i_fmt,
    input  itb_csc_e                i_csc,
    input  logic                    i_bank,
    output logic                    o_valid,
    output itb_argb_t   [LANES-1:0] o_px,
    output itb_qoff_t   [LANES-1:0] o_qoff,
    output logic        [      3:0] o_n,
    output logic                    o_eol,
    output itb_fmt_e                o_fmt
);

  itb_cscm_t   [      1:0] input_custom_r;
  logic                    input_valid_r;
  itb_argb_t   [LANES-1:0] input_px_r;
  itb_uvfrac_t [LANES-1:0] input_uv_frac_r;
  logic        [      3:0] input_n_r;
  logic                    input_eol_r;
  logic                    input_yuv_r;
  itb_fmt_e                input_fmt_r;
  itb_csc_e                input_csc_r;
  logic                    input_bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      input_valid_r <= 1'b0;
    end else if (i_en) begin
      input_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      input_custom_r  <= i_custom;
      input_px_r      <= i_px;
      input_uv_frac_r <= i_uv_frac;
      input_n_r       <= i_n;
      input_eol_r     <= i_eol;
      input_yuv_r     <= i_yuv;
      input_fmt_r     <= i_fmt;
      input_csc_r     <= i_csc;
      input_bank_r    <= i_bank;
    end
  end

  itb_unpack_csc u_csc (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_en     (i_en),
      .i_custom (input_custom_r),
      .i_valid  (input_valid_r),
      .i_px     (input_px_r),
      .i_uv_frac(input_uv_frac_r),
      .i_n      (input_n_r),
      .i_eol    (input_eol_r),
      .i_yuv    (input_yuv_r),
      .i_fmt    (input_fmt_r),
      .i_csc    (input_csc_r),
      .i_bank   (input_bank_r),
      .o_valid  (o_valid),
      .o_px     (o_px),
      .o_qoff   (o_qoff),
      .o_n      (o_n),
      .o_eol    (o_eol),
      .o_fmt    (o_fmt)
  );

endmodule
