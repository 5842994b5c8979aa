// Short jobs for the top level with a synthesized unit in place of its RTL, included in tb_tests

    // ARGB8888 copy of 64x16 pixels
    task automatic test_gl_copy();
      setup(0);
      run_one(0, copy_job(source_for(0, 64, 16), with_rect(surface(64, 16), 0, 0, 64, 16)));
    endtask

    // SRC_OVER of two ARGB8888 sources through an A8 mask
    task automatic test_gl_mask();
      tb_desc d;
      setup(1);
      d = blend_job(source_for(0, 32, 16, any_swizzle()), source_for(0, 32, 16, any_swizzle()),
                    with_rect(surface(36, 18), 2, 1, 32, 16), PD_SRC_OVER);
      d.src1.premul = 0;
      d.mask = with_rect(surface(34, 17, SWZ_ARGB, 0, FMT_A8), 1, 0, 32, 16);
      d.mask_en = 1;
      run_one(1, d);
    endtask

    // One 32x32 tile of a two-plane 4:2:0 source, rotated by 90 degrees
    task automatic test_gl_rotate_420();
      setup(2);
      run_one(2, src_job(FMT_YUV420_2P, 1, 32, 32));
    endtask

    task automatic run_gl(string name, output bit known);
      known = 1'b1;
      case (name)
        "gl_copy": test_gl_copy();
        "gl_mask": test_gl_mask();
        "gl_rotate_420": test_gl_rotate_420();
        default: known = 1'b0;
      endcase
    endtask
