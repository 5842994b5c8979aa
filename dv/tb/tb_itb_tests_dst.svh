// Top-level tests of destination formats, composition and walker orders, included in tb_tests

    task automatic run_dst(string name, output bit known);
      known = 1'b0;
    endtask
