// Tests of the QoS marking against the checker's bucket model, included in tb_tests

    // Bursts whose value is not QOS_IN of their queue, and bursts raised by inheritance,
    // below which the run checked too little
    localparam int QOS_MARK_MIN_RAISED = 100;
    localparam int QOS_MARK_MIN_INHERITED = 20;

    // MARK or CAP with random values, and a small rate and depth if asked. The real-time
    // queue keeps QOS_IN in the upper half, so the others often inherit its value.
    task automatic qos_random_contract(int q, bit bandwidth);
      int qos_in;
      qos_in = (q == 0) ? int'(tb_rng::range(8, 15)) : int'(tb_rng::range(0, 15));
      hyp.set_qos(q, qos_in, int'(tb_rng::range(0, 15)), tb_rng::chance(50) ? 1 : 2);
      if (bandwidth) hyp.set_bandwidth(q, int'(tb_rng::range(256, 2048)), int'(tb_rng::range(512, 4096)));
    endtask

    // Small rates and depths keep the buckets crossing zero, and a hypervisor thread
    // rewrites the contracts while the jobs run
    task automatic test_qos_mark_check(tb_mem_qos_e mode);
      int queues[4];
      bit done;

      queues = '{0, 4, 7, 12};
      tb_mem_cfg::set_qos(mode);
      tb_mem_cfg::min_latency = 20;
      tb_mem_cfg::max_latency = 250;
      tb_qos_stats::count_bursts_from_zero();

      foreach (queues[i]) begin
        setup(queues[i], 3, int'(tb_rng::range(1, 16)), i == 0);
        qos_random_contract(queues[i], 1);
      end

      done = 0;
      fork
        begin
          foreach (queues[i]) begin
            automatic int q = queues[i];
            fork
              begin
                tb_desc list[$];
                repeat (16) list.push_back(tb_rng::chance(50) ? random_mixed_job(40) : random_job(40));
                run_jobs(q, list);
              end
            join_none
          end
          wait fork;
          done = 1;
        end
        while (!done) begin
          repeat (int'(tb_rng::range(500, 4000))) @(posedge vif.clk);
          if (done) break;
          qos_random_contract(queues[tb_rng::range(0, 3)], tb_rng::chance(50));
        end
      join

      $display("PERF qos_mark_check %0d read and %0d write bursts checked, %0d not at QOS_IN, %0d inherited, %0d within a bound",
               tb_qos_stats::read_bursts, tb_qos_stats::write_bursts, tb_qos_stats::raised_bursts,
               tb_qos_stats::inherited_bursts, tb_qos_stats::bounded_bursts);
      $display("PERF qos_mark_check inherited on ID 0 to 5 and the write channel: %p",
               tb_qos_stats::inherited_on_path);
      if (tb_qos_stats::raised_bursts < QOS_MARK_MIN_RAISED)
        tb_run::fail($sformatf("only %0d bursts carried a value other than QOS_IN, at least %0d expected",
                               tb_qos_stats::raised_bursts, QOS_MARK_MIN_RAISED));
      if (tb_qos_stats::inherited_bursts < QOS_MARK_MIN_INHERITED)
        tb_run::fail($sformatf("only %0d bursts inherited a value above their own, at least %0d expected",
                               tb_qos_stats::inherited_bursts, QOS_MARK_MIN_INHERITED));
    endtask

    task automatic run_qos_mark(string name, output bit known);
      known = 1'b1;
      case (name)
        "qos_mark_check": test_qos_mark_check(MEM_QOS_PRIORITY);
        "qos_mark_check_starve": test_qos_mark_check(MEM_QOS_STARVE);
        default: known = 1'b0;
      endcase
    endtask
