// Tests of the QoS marking against the checker's bucket model, included in tb_tests

    // Bursts whose value is not QOS_IN of their queue, and bursts raised by inheritance,
    // below which the run checked too little
    localparam int QOS_MARK_MIN_RAISED = 100;
    localparam int QOS_MARK_MIN_INHERITED = 20;

    // MARK or CAP with random values, and a small rate and depth if asked. The real-time
    // queue keeps QOS_IN in the upper half, so the others often inherit its value.
    task automatic qos_random_contract(int q, bit bandwidth, int max_rate = 2048);
      int qos_in;
      qos_in = (q == 0) ? int'(tb_rng::range(8, 15)) : int'(tb_rng::range(0, 15));
      hyp.set_qos(q, qos_in, int'(tb_rng::range(0, 15)), tb_rng::chance(50) ? 1 : 2);
      if (bandwidth)
        hyp.set_bandwidth(q, int'(tb_rng::range(max_rate / 8, max_rate)), int'(tb_rng::range(512, 4096)));
    endtask

    // Small rates and depths keep the buckets crossing zero, and a hypervisor thread
    // rewrites the contracts while the jobs run. Queue 0, when listed, is real-time.
    task automatic qos_mark_run(tb_mem_qos_e mode, int queues[], int jobs, int max_size,
                                int max_rate = 2048, int max_gap = 4000);
      bit done;

      tb_mem_cfg::set_qos(mode);
      tb_mem_cfg::min_latency = 20;
      tb_mem_cfg::max_latency = 250;
      tb_qos_stats::count_bursts_from_zero();

      foreach (queues[i]) begin
        setup(queues[i], 3, int'(tb_rng::range(1, 16)), queues[i] == 0);
        qos_random_contract(queues[i], 1, max_rate);
      end

      done = 0;
      fork
        begin
          foreach (queues[i]) begin
            automatic int q = queues[i];
            fork
              begin
                tb_desc list[$];
                repeat (jobs)
                list.push_back(tb_rng::chance(50) ? random_mixed_job(max_size) : random_job(max_size));
                run_jobs(q, list);
              end
            join_none
          end
          wait fork;
          done = 1;
        end
        while (!done) begin
          repeat (int'(tb_rng::range(max_gap / 8, max_gap))) @(posedge vif.clk);
          if (done) break;
          qos_random_contract(queues[tb_rng::range(0, queues.size() - 1)], tb_rng::chance(50), max_rate);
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

    // Eight best-effort queues with short rings of small jobs keep their descriptor
    // fetches and table loads queued together on ARID 0. Low rates and frequent
    // rewrites change the values while a fetch waits.
    task automatic test_qos_mark_id0();
      qos_mark_run(MEM_QOS_PRIORITY, '{1, 3, 5, 8, 10, 13, 14, 15}, 32, 8, 256, 400);
      if (tb_qos_stats::inherited_on_path[0] == 0)
        tb_run::fail("no burst on ARID 0 inherited a value above its queue's own");
    endtask

    task automatic run_qos_mark(string name, output bit known);
      known = 1'b1;
      case (name)
        "qos_mark_check": qos_mark_run(MEM_QOS_PRIORITY, '{0, 4, 7, 12}, 16, 40);
        "qos_mark_check_starve": qos_mark_run(MEM_QOS_STARVE, '{0, 4, 7, 12}, 16, 40);
        "qos_mark_id0": test_qos_mark_id0();
        default: known = 1'b0;
      endcase
    endtask
