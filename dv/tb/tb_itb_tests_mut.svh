// Top-level tests written for mutant survivors, included in tb_tests

    // The 1280x720 ARGB8888 copy of perf_copy at the allocator's own bases, failing below
    // the specified 3.6 px/clk
    task automatic test_copy_rate();
      tb_surf_t src;
      tb_surf_t dst;
      src = make_surf(alloc(1280 * 720 * 4), FMT_ARGB8888, 1280, 720);
      dst = make_surf(alloc(1280 * 720 * 4), FMT_ARGB8888, 1280, 720);
      measure("copy_rate", copy_job(src, dst), 3.6, $sformatf("src1 0x%0h, dst 0x%0h", src.base, dst.base));
    endtask

    task automatic run_mut(string name, output bit known);
      known = 1'b1;
      case (name)
        "copy_rate": test_copy_rate();
        default: known = 1'b0;
      endcase
    endtask
