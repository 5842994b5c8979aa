// Field decode of a 256-byte descriptor slot into the job handed to the walker,
// with the control bits that stay in itb_desc
module itb_desc_decode
  import itb_pkg::*;
#(
    localparam int unsigned DESC_BITS = DESC_BYTES * 8,
    localparam int unsigned SLOT_W = ADDR_W - 8
) (
    // verilator lint_off UNUSEDSIGNAL
    // Reserved descriptor bits and the record words are not decoded
    input  logic     [DESC_BITS-1:0] i_raw,
    // verilator lint_on UNUSEDSIGNAL
    output itb_job_t                 o_job,
    output logic                     o_waive,
    output logic                     o_irq,
    output logic                     o_load_clut,
    output logic                     o_load_coef,
    output logic     [   SLOT_W-1:0] o_tables
);

  localparam int unsigned CTRL_WORD = 32'h80;
  localparam int unsigned TABLES_WORD = 32'h9C;
  localparam int unsigned BIT_WAIVE = 24;
  localparam int unsigned BIT_IRQ = 25;
  localparam int unsigned BIT_LOAD_CLUT = 27;
  localparam int unsigned BIT_LOAD_COEF = 28;

  function automatic logic [31:0] desc_word(logic [DESC_BITS-1:0] raw, int unsigned offset);
    return raw[offset*8+:32];
  endfunction

  // Reserved bits are not decoded
  // verilator lint_off UNUSEDSIGNAL
  function automatic itb_surf_t decode_surf(logic [DESC_BITS-1:0] raw, int unsigned offset);
    itb_surf_t surf;
    logic [31:0] format_word;
    format_word  = desc_word(raw, offset + 4);
    surf.base    = {format_word[7:0], desc_word(raw, offset)};
    surf.fmt     = itb_fmt_e'(format_word[12:8]);
    surf.premult = format_word[13];
    surf.solid   = format_word[14];
    surf.swizzle = format_word[23:16];
    surf.color   = desc_word(raw, offset);
    surf.stride  = desc_word(raw, offset + 8) [15:0];
    surf.stride1 = desc_word(raw, offset + 8) [31:16];
    surf.surf_w  = desc_word(raw, offset + 12) [COORD_W-1:0];
    surf.surf_h  = desc_word(raw, offset + 12) [16+:COORD_W];
    surf.x       = desc_word(raw, offset + 16) [COORD_W-1:0];
    surf.y       = desc_word(raw, offset + 16) [16+:COORD_W];
    surf.w       = desc_word(raw, offset + 20) [COORD_W-1:0];
    surf.h       = desc_word(raw, offset + 20) [16+:COORD_W];
    surf.base1   = {desc_word(raw, offset + 28) [7:0], desc_word(raw, offset + 24)};
    return surf;
  endfunction

  function automatic itb_axis_step_t decode_step(logic [DESC_BITS-1:0] raw, int unsigned offset,
                                                 logic poly);
    itb_axis_step_t axis;
    axis.step = desc_word(raw, offset) [STEP_W-1:0];
    axis.inv  = desc_word(raw, offset + 16);
    axis.poly = poly;
    return axis;
  endfunction

  // Job fields that come from the descriptor alone
  function automatic itb_job_t decode_job(logic [DESC_BITS-1:0] raw);
    itb_job_t job;
    logic [31:0] ctrl;
    logic [31:0] misc;
    ctrl            = desc_word(raw, CTRL_WORD);
    misc            = desc_word(raw, 32'h88);
    job             = '0;
    job.src1        = decode_surf(raw, 32'h00);
    job.src2        = decode_surf(raw, 32'h20);
    job.mask        = decode_surf(raw, 32'h40);
    job.dst         = decode_surf(raw, 32'h60);
    job.opkind      = itb_opkind_e'(ctrl[1:0]);
    job.pd          = itb_pd_e'(ctrl[7:4]);
    job.rop3        = ctrl[15:8];
    job.mode        = itb_mode_e'(ctrl[18:16]);
    job.src2_is_dst = ctrl[19];
    job.src1_en     = ctrl[20];
    job.src2_en     = ctrl[21];
    job.mask_en     = ctrl[22];
    job.repeat_en   = ctrl[23];
    job.dither      = ctrl[26];
    job.brush_org_y = ctrl[31:29];
    job.fill        = desc_word(raw, 32'h84);
    job.galpha      = misc[7:0];
    job.csc1        = itb_csc_e'(misc[11:8]);
    job.csc2        = itb_csc_e'(misc[15:12]);
    job.cscd        = itb_csc_e'(misc[19:16]);
    job.clip_en     = misc[23:20];
    job.brush_org_x = misc[30:28];
    job.brush_fg    = desc_word(raw, 32'h8C);
    job.brush_bg    = desc_word(raw, 32'h90);
    job.brush       = {desc_word(raw, 32'h98), desc_word(raw, 32'h94)};
    for (int k = 0; k < 4; k++) begin
      job.clip[k].x0 = desc_word(raw, 32'hA0 + 8 * k) [COORD_W-1:0];
      job.clip[k].y0 = desc_word(raw, 32'hA0 + 8 * k) [16+:COORD_W];
      job.clip[k].x1 = desc_word(raw, 32'hA4 + 8 * k) [COORD_W-1:0];
      job.clip[k].y1 = desc_word(raw, 32'hA4 + 8 * k) [16+:COORD_W];
    end
    job.s1_h = decode_step(raw, 32'hC0, misc[24]);
    job.s1_v = decode_step(raw, 32'hC4, misc[25]);
    job.s2_h = decode_step(raw, 32'hC8, misc[26]);
    job.s2_v = decode_step(raw, 32'hCC, misc[27]);
    return job;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  logic [31:0] ctrl;

  assign ctrl = desc_word(i_raw, CTRL_WORD);
  assign o_job = decode_job(i_raw);
  assign o_waive = ctrl[BIT_WAIVE];
  assign o_irq = ctrl[BIT_IRQ];
  assign o_load_clut = ctrl[BIT_LOAD_CLUT];
  assign o_load_coef = ctrl[BIT_LOAD_COEF];
  assign o_tables = desc_word(i_raw, TABLES_WORD);

endmodule
