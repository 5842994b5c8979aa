// Tests of YUV read back and narrow YUV420_2P windows, included in tb_tests

    task automatic run_rb(string name, output bit known);
      known = 1'b0;
    endtask
