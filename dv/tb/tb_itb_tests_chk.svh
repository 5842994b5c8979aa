// Jobs dumped for the NumPy and ffmpeg checks, included in tb_tests

    task automatic run_chk(string name, output bit known);
      known = 1'b0;
    endtask
