// Top-level tests written for mutant survivors, included in tb_tests

    // The 1280x720 ARGB8888 copy of perf_copy, failing below the specified 3.6 px/clk
    task automatic test_copy_rate();
      tb_surf_t        src;
      tb_surf_t        dst;
      tb_desc          d;
      tb_job           job;
      longint unsigned start;
      real             rate;
      src = make_surf(alloc(1280 * 720 * 4), FMT_ARGB8888, 1280, 720);
      dst = make_surf(alloc(1280 * 720 * 4), FMT_ARGB8888, 1280, 720);
      d = copy_job(src, dst);
      tb_mem_cfg::no_backpressure(200);
      setup(0);
      job = cluster.submit(0, d);
      start = vif.cycle;
      cluster.doorbell(0);
      while (!vif.irq[0]) @(posedge vif.clk);
      rate = real'(d.dst.w * d.dst.h) / real'(vif.cycle - start);
      $display("PERF copy_rate %0.2f px/clk, target 3.6", rate);
      if (rate < 3.6)
        tb_run::fail($sformatf("1280x720 ARGB8888 copy at %0.2f px/clk, below the 3.6 target", rate));
      cluster.wait_idle(0);
    endtask

    task automatic run_mut(string name, output bit known);
      known = 1'b1;
      case (name)
        "copy_rate": test_copy_rate();
        default: known = 1'b0;
      endcase
    endtask
