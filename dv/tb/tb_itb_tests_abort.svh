// Tests of ABORT timing around the completion record, included in tb_tests

    task automatic run_abort(string name, output bit known);
      known = 1'b0;
    endtask
