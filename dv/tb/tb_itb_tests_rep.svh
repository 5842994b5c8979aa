// Tests of wide YUV420_2P repeat, included in tb_tests

    task automatic run_rep(string name, output bit known);
      known = 1'b0;
    endtask
