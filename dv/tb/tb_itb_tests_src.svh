// Top-level tests of source formats, table loads and scaling, included in tb_tests

    task automatic run_src(string name, output bit known);
      known = 1'b0;
    endtask
