// Tests of the 16 KB tile read bound and wide alternating jobs, included in tb_tests

    task automatic run_bound(string name, output bit known);
      known = 1'b0;
    endtask
