// Tests of polyphase precision on YUV sources, included in tb_tests

    // Polyphase on both axes of YUV422 and YUV420_2P sources, every CSC selection at
    // steps 0.5, 0.75, 1.5 and 2. The vertical step is the next one of the list. Every
    // case runs with the windowed sinc and with the sharpened sinc of DC gain 1.5, whose
    // taps near 2.0 multiply any error of the converted samples.
    task automatic test_poly_sweep();
      tb_desc list[$];
      tb_desc d;
      int formats[2];
      bit [31:0] steps[4];
      formats = '{FMT_YUV422, FMT_YUV420_2P};
      steps = '{32'h0080_0000, 32'h00C0_0000, 32'h0180_0000, 32'h0200_0000};
      setup(12);
      foreach (formats[f]) begin
        for (int code = CSC_NONE; code <= CSC_CUSTOM; code++) begin
          foreach (steps[i]) begin
            for (int kind = 1; kind <= 2; kind++) begin
              d = poly_job(formats[f], int'(tb_rng::range(14, 26)), int'(tb_rng::range(8, 14)), steps[i],
                           steps[(i+1)%4], 2'b11, kind);
              d.csc1 = 4'(code);
              list.push_back(d);
            end
          end
        end
      end
      run_src_jobs(12, list);
    endtask

    task automatic run_poly(string name, output bit known);
      known = 1'b1;
      case (name)
        "poly_sweep": test_poly_sweep();
        default: known = 1'b0;
      endcase
    endtask
