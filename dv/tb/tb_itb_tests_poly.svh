// Tests of polyphase precision on YUV sources, included in tb_tests

    task automatic run_poly(string name, output bit known);
      known = 1'b0;
    endtask
