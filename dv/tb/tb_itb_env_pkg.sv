// Scoreboard, register driver, host and hypervisor models
`timescale 1ns / 1ps

package tb_itb_env_pkg;
  import tb_itb_pkg::*;
  import tb_itb_ref_pkg::*;
  import tb_itb_dump_pkg::*;

  // Test identity and the first failure
  class tb_run;
    static string test_name = "";
    static int unsigned seed = 0;
    static int errors = 0;
    static int max_errors = 1;
    static longint unsigned watchdog = 3_000_000;
    static string first_error = "";
    static int verbose = 0;

    static function void fail(string msg);
      errors++;
      if (errors <= 20 || errors <= max_errors) $display("ERROR [%0t] %s", $time, msg);
      if (first_error == "") first_error = msg;
    endfunction

    static function void note(string msg);
      $display("[%0t] %s: %s", $time, test_name, msg);
    endfunction

    // A named check neither ends nor fails the test. dv/run_tests.sh turns each CHECK line
    // into a result of its own, so the known-failure list can name one check of a run.
    static function void check(string name, bit passed, string msg);
      if (passed) $display("CHECK-PASS %s", name);
      else $display("CHECK-FAIL %s %s", name, msg);
    endfunction
  endclass

  // QoS arbitration of the memory model's read data and write responses
  typedef enum int {
    MEM_QOS_NONE,
    MEM_QOS_PRIORITY,
    MEM_QOS_STARVE
  } tb_mem_qos_e;

  // Memory model timing, set by plusargs or by a test
  class tb_mem_cfg;
    static int fixed_latency = 0;
    static int fixed_write_latency = 0;
    static int min_latency = 50;
    static int max_latency = 400;
    static int ready_percent = 75;
    static int gap_percent = 20;
    static tb_mem_qos_e qos_mode = MEM_QOS_NONE;
    static int qos_threshold = 8;

    // Slow write range: extra response latency for bursts that start inside it
    static longint unsigned slow_lo = 0;
    static longint unsigned slow_hi = 0;
    static int slow_latency = 0;

    static function void from_plusargs();
      int value;
      string mode;
      if ($value$plusargs("MEM_LATENCY=%d", value)) fixed_latency = value;
      if ($value$plusargs("MEM_WRITE_LATENCY=%d", value)) fixed_write_latency = value;
      if ($test$plusargs("MEM_NO_BACKPRESSURE")) begin
        ready_percent = 100;
        gap_percent = 0;
      end
      if ($value$plusargs("MEM_QOS=%s", mode)) begin
        if (mode == "none") qos_mode = MEM_QOS_NONE;
        else if (mode == "priority") qos_mode = MEM_QOS_PRIORITY;
        else if (mode == "starve") qos_mode = MEM_QOS_STARVE;
        else tb_run::fail($sformatf("+MEM_QOS=%s: expected none, priority or starve", mode));
      end
      if ($value$plusargs("MEM_QOS_THRESHOLD=%d", value)) qos_threshold = value;
    endfunction

    static function void set_qos(tb_mem_qos_e mode, int threshold = 8);
      qos_mode = mode;
      qos_threshold = threshold;
    endfunction

    static function void slow_range(longint unsigned lo, longint unsigned bytes, int extra);
      slow_lo = lo;
      slow_hi = lo + bytes;
      slow_latency = extra;
    endfunction

    static function void no_slow_range();
      slow_lo = 0;
      slow_hi = 0;
      slow_latency = 0;
    endfunction

    static function int write_extra(longint unsigned addr);
      return (addr >= slow_lo && addr < slow_hi) ? slow_latency : 0;
    endfunction

    static function void no_backpressure(int latency);
      fixed_latency = latency;
      ready_percent = 100;
      gap_percent = 0;
    endfunction

    static function int latency();
      if (fixed_latency > 0) return fixed_latency;
      return int'(tb_rng::range(min_latency, max_latency));
    endfunction

    // Write responses take the read latency unless a write latency of their own is set
    static function int write_latency();
      if (fixed_write_latency > 0) return fixed_write_latency;
      return latency();
    endfunction

    static function bit ready();
      return tb_rng::chance(ready_percent);
    endfunction

    static function bit gap();
      return gap_percent > 0 && tb_rng::chance(gap_percent);
    endfunction
  endclass

  // Figures of the QoS checker for the tests: bytes charged to each queue's byte
  // bucket since the window opened (all charges, and tiles alone), the largest tile
  // charge, the model's buckets and the bursts checked, in total and per queue and value
  class tb_qos_stats;
    static longint unsigned window_start = 0;
    static longint unsigned charged[QUEUES];
    static longint unsigned tile_charged[QUEUES];
    static longint unsigned largest_tile[QUEUES];
    static longint bucket[QUEUES];
    static longint unsigned bursts[QUEUES][16];
    static longint unsigned read_bursts = 0;
    static longint unsigned write_bursts = 0;
    static longint unsigned raised_bursts = 0;
    static longint unsigned inherited_bursts = 0;
    static longint unsigned inherited_on_path[7];
    static longint unsigned bounded_bursts = 0;

    static function void open_window(longint unsigned cycle);
      window_start = cycle;
      charged = '{default: 0};
      tile_charged = '{default: 0};
      largest_tile = '{default: 0};
    endfunction

    static function void count_bursts_from_zero();
      bursts = '{default: '{default: 0}};
      read_bursts = 0;
      write_bursts = 0;
      raised_bursts = 0;
      inherited_bursts = 0;
      inherited_on_path = '{default: 0};
      bounded_bursts = 0;
    endfunction

    // Bound on the tile bytes of a capped queue over the window
    static function longint unsigned cap_bound(int q, int rate, int depth, longint unsigned cycle);
      return 64'(rate) * (cycle - window_start) / 256 + 64'(depth) + largest_tile[q];
    endfunction
  endclass

  // One burst on a manager port
  typedef struct {
    longint unsigned cycle;
    longint unsigned addr;
    int              beats;
  } tb_burst_t;

  // Read bursts at the port by ARID and stream ID, with the cycle of each last beat
  typedef struct {
    longint unsigned ar_cycle;
    longint unsigned last_cycle;
    int              id;
    bit [SID_W-1:0]  sid;
    longint unsigned addr;
    int              beats;
  } tb_stream_read_t;

  class tb_stream_reads;
    static bit on = 0;
    static tb_stream_read_t log[$];
    static int open_bursts[1 << ID_W][$];

    static function void clear();
      log.delete();
      foreach (open_bursts[id]) open_bursts[id].delete();
    endfunction

    static function void issued(int id, bit [SID_W-1:0] sid, longint unsigned addr, int beats,
                                longint unsigned cycle);
      if (!on) return;
      log.push_back('{ar_cycle: cycle, last_cycle: 0, id: id, sid: sid, addr: addr,
                    beats: beats});
      open_bursts[id].push_back(log.size() - 1);
    endfunction

    // Data of one ID returns in request order, so a last beat ends the oldest open burst of its ID
    static function void last_beat(int id, longint unsigned cycle);
      int index;
      if (!on || open_bursts[id].size() == 0) return;
      index = open_bursts[id].pop_front();
      log[index].last_cycle = cycle;
    endfunction
  endclass

  // One submitted job and what the scoreboard knows about it
  class tb_job;
    static int next_serial = 0;
    int              serial;
    int              queue;
    int              index;
    longint unsigned slot;
    tb_desc          d;
    bit [SID_W-1:0]  sid;
    bit [2:0]        prot;
    bit [31:0]       exp[];
    bit              bytewise;
    bit [7:0]        exp_bytes[longint unsigned];
    longint unsigned stream_read_bytes[READ_STREAMS];
    bit              check_data;
    longint unsigned snap_lo;
    bit [7:0]        snap[];
    bit [31:0]       written[longint unsigned];
    longint unsigned bytes_written;
    longint unsigned window_bytes;
    bit              record_seen;
    bit [255:0]      record;
    bit              expect_fault;
    bit              rejected;
    bit              prepared;
    tb_job           prev;
    int              outstanding_writes;
    int              outstanding_reads;
    longint unsigned stop_cycle;
    bit              reads_surfaces;
    bit              first_mismatch_seen;
    string           mismatch;
    longint unsigned submit_cycle;
    longint unsigned first_read_cycle;
    longint unsigned first_write_cycle;
    longint unsigned last_b_cycle;
    longint unsigned record_cycle;
    longint unsigned desc_read_cycle;
    longint unsigned desc_done_cycle;

    function new();
      serial = next_serial++;
      check_data = 1;
      reads_surfaces = 1;
    endfunction

    function string name();
      return $sformatf("job %0d (queue %0d index %0d)", serial, queue, index);
    endfunction

    function bit in_dst_surface(longint unsigned addr, output int x, output int y);
      longint unsigned off;
      if (addr < d.dst.base) return 0;
      off = addr - d.dst.base;
      y = int'(off / 64'(d.dst.stride));
      x = int'((off % 64'(d.dst.stride)) / 64'((bytes_per_pixel(d.dst.fmt) > 0) ? bytes_per_pixel(d.dst.fmt) : 1));
      return y < d.dst.height && x < d.dst.width;
    endfunction

    function bit in_window(longint unsigned addr, output int x, output int y);
      if (bytewise) begin
        x = 0;
        y = 0;
        void'(in_dst_surface(addr, x, y));
        return !rejected && exp_bytes.exists(addr);
      end
      if (rejected || !in_dst_surface(addr, x, y)) return 0;
      return tb_ref::in_window(d, x, y);
    endfunction

    function bit [7:0] expected_byte(longint unsigned addr, int x, int y);
      longint unsigned off;
      if (bytewise) return exp_bytes[addr];
      off = addr - d.dst.base;
      return exp[(y - d.dst.y) * d.dst.w + (x - d.dst.x)][(off%4)*8+:8];
    endfunction

    function bit in_record(longint unsigned addr);
      return !rejected && addr >= slot + RECORD_OFFSET && addr < slot + DESC_BYTES;
    endfunction

    // Some byte of [lo, hi) is in the window
    function bit window_meets(longint unsigned lo, longint unsigned hi);
      int x;
      int y;
      if (rejected) return 0;
      for (longint unsigned a = lo; a < hi; a += bytewise ? 1 : 4)
        if (in_window(a, x, y)) return 1;
      return 0;
    endfunction

    function void stop_writes(longint unsigned cycle);
      if (stop_cycle == 0) stop_cycle = cycle;
    endfunction

    // Every beat of [lo, hi) holds a pixel byte of the surface
    static function bit surf_has(tb_surf_t s, longint unsigned lo, longint unsigned hi);
      longint unsigned row;
      longint unsigned row_bytes;
      longint unsigned y_first;
      longint unsigned y_last;
      bit hit;
      if (s.solid || s.height == 0 || s.width == 0 || s.stride == 0) return 0;
      row_bytes = tb_itb_pkg::row_bytes(s.fmt, s.width);
      for (longint unsigned b = lo; b < hi; b += 32) begin
        if (b + 32 <= s.base) return 0;
        y_first = (b > s.base) ? (b - s.base) / 64'(s.stride) : 0;
        y_last = (b + 31 - s.base) / 64'(s.stride);
        if (y_last >= 64'(s.height)) y_last = 64'(s.height) - 1;
        hit = 0;
        for (longint unsigned y = y_first; y <= y_last && !hit; y++) begin
          row = s.base + y * 64'(s.stride);
          if (row < b + 32 && row + row_bytes > b) hit = 1;
        end
        if (!hit) return 0;
      end
      return 1;
    endfunction

    // Chroma plane of a two-plane 4:2:0 surface as a surface of byte pairs
    static function tb_surf_t chroma_plane(tb_surf_t s);
      tb_surf_t c;
      c = s;
      c.fmt = FMT_A8;
      c.base = s.base1;
      c.stride = s.stride1;
      c.width = ((s.width + 1) / 2) * 2;
      c.height = (s.height + 1) / 2;
      if (s.fmt != FMT_YUV420_2P) c.solid = 1;
      return c;
    endfunction

    // Bytes [lo, hi) are something this job may read on stream ID id, or on any stream for -1
    function bit may_read(longint unsigned lo, longint unsigned hi, int id = -1);
      bit any;
      bit one_source;
      any = id < 0;
      one_source = tb_ref::reads_src1(d) && !tb_ref::reads_src2(d) && !tb_ref::reads_back(d);
      if (!rejected && reads_surfaces && d.op != OP_FILL) begin
        if ((any || id == 2 || (id == 4 && one_source)) && tb_ref::reads_src1(d) &&
            surf_has(chroma_plane(d.src1), lo, hi))
          return 1;
        if ((any || id == 4) && tb_ref::reads_src2(d) && surf_has(chroma_plane(d.src2), lo, hi)) return 1;
        if ((any || id == 4) && tb_ref::reads_back(d) && surf_has(chroma_plane(d.dst), lo, hi)) return 1;
      end
      if ((any || id == 0) && lo >= (slot & ~64'h1F) && hi <= slot + DESC_BYTES) return 1;
      if (rejected) return 0;
      if ((any || id == 0) && d.load_clut && lo >= d.table_addr && hi <= d.table_addr + 64'h400) return 1;
      if ((any || id == 0) && d.load_coef && lo >= d.table_addr + 64'h400 && hi <= d.table_addr + 64'hA20)
        return 1;
      if (!reads_surfaces || d.op == OP_FILL) return 0;
      if ((any || id == 1) && tb_ref::reads_src1(d) && surf_has(d.src1, lo, hi)) return 1;
      if ((any || id == 3) && tb_ref::reads_src1(d) && !tb_ref::reads_src2(d) && !tb_ref::reads_back(d) &&
          surf_has(d.src1, lo, hi))
        return 1;
      if ((any || id == 3) && tb_ref::reads_src2(d) && surf_has(d.src2, lo, hi)) return 1;
      if ((any || id == 3) && tb_ref::reads_back(d) && surf_has(tb_ref::dst_plane(d), lo, hi)) return 1;
      if ((any || id == 5) && tb_ref::reads_mask(d) && surf_has(d.mask, lo, hi)) return 1;
      return 0;
    endfunction

    // Bytes [lo, hi) lie in an enabled surface of a FILL job, which reads nothing
    function bit reads_unused(longint unsigned lo, longint unsigned hi);
      if (rejected || d.op != OP_FILL) return 0;
      if (d.src1_en && surf_has(d.src1, lo, hi)) return 1;
      if (d.src2_en && !d.src2_is_dst && surf_has(d.src2, lo, hi)) return 1;
      if (d.src2_en && d.src2_is_dst && surf_has(tb_ref::dst_plane(d), lo, hi)) return 1;
      if (d.mask_en && surf_has(d.mask, lo, hi)) return 1;
      return 0;
    endfunction
  endclass

  // Scoreboard over the memory model's traffic and each job's result
  class tb_scoreboard;
    static tb_job jobs[$];
    static tb_job history[$];
    static bit [SID_W-1:0] live_sid[QUEUES];
    static bit [2:0] live_prot[QUEUES];
    static longint unsigned reads[QUEUES];
    static longint unsigned read_bursts;
    static longint unsigned write_bursts;
    static int max_snapshot = 1 << 20;
    static longint unsigned queue_read_bytes[QUEUES];
    static longint unsigned queue_write_bytes[QUEUES];
    static bit stream_check = 1;

    // ARID 0 bursts at their address handshake, kept while id0_log_on is set
    static bit id0_log_on = 0;
    static tb_burst_t id0_log[$];
    static tb_job last_owner;
    static tb_tables tables[QUEUES];
    static int rd_cap[QUEUES] = '{default: 88};

    // Bursts on the manager ports still waiting for their last beat or response
    static int reads_out;
    static int writes_out;

    // Queues that may show a fault: an expected fault, a wait for one, or an ABORT
    static bit fault_allowed[QUEUES];

    // Write beats at a change of queue, for the switch gap
    static longint unsigned w_last_cycle;
    static int w_last_queue;
    static int w_switches;
    static longint unsigned w_switch_end[$];
    static longint unsigned w_switch_gap[$];

    static function void reset_live();
      for (int q = 0; q < QUEUES; q++) begin
        live_sid[q] = SID_W'(q);
        live_prot[q] = PROT_RESET;
      end
    endfunction

    // Register a submitted job
    static function void add(tb_job job);
      job.window_bytes = 0;
      job.bytewise = !job.rejected && job.d.dst.fmt != FMT_ARGB8888;
      if (job.bytewise) begin
        tb_ref::dst_bytes(job.d, 0, job.exp_bytes);
        job.window_bytes = job.exp_bytes.size();
      end else if (!job.rejected)
        for (int y = job.d.dst.y; y < job.d.dst.y + job.d.dst.h; y++)
          for (int x = job.d.dst.x; x < job.d.dst.x + job.d.dst.w; x++)
            if (tb_ref::in_window(job.d, x, y)) job.window_bytes += 4;
      foreach (jobs[i])
        if (jobs[i].queue == job.queue) job.prev = jobs[i];
      jobs.push_back(job);
      history.push_back(job);
    endfunction

    // The expected result and the snapshot are taken when the job first reads a
    // surface or writes, so a job that depends on the previous job of its queue
    // through the fence sees that job's result.
    static function void prepare(tb_job job);
      longint unsigned lo;
      longint unsigned hi;
      if (job.prepared) return;
      job.prepared = 1;
      if (tb_dump::active()) tb_dump::capture(job.serial, job.d);
      tb_ref::not_modelled = "";
      if (job.check_data && job.bytewise) begin
        tb_ref::dst_bytes(job.d, 1, job.exp_bytes);
        if (tb_ref::not_modelled != "")
          tb_run::fail($sformatf("%s uses a feature the reference model does not cover: %s",
                                 job.name(), tb_ref::not_modelled));
      end else if (job.check_data) begin
        tb_ref::compute(job.d, job.exp);
        if (tb_ref::not_modelled != "")
          tb_run::fail($sformatf("%s uses a feature the reference model does not cover: %s",
                                 job.name(), tb_ref::not_modelled));
      end
      if (job.d.dst.height > 0) begin
        lo = (job.d.dst.base >= 64) ? job.d.dst.base - 64 : 0;
        hi = job.d.dst.base + 64'(job.d.dst.stride) * 64'(job.d.dst.height) + 64;

        // The chroma plane of a 4:2:0 destination joins the snapshot when the span stays small
        if (job.d.dst.fmt == FMT_YUV420_2P && job.d.dst.stride1 > 0) begin
          longint unsigned lo1;
          longint unsigned hi1;
          lo1 = (job.d.dst.base1 >= 64) ? job.d.dst.base1 - 64 : 0;
          hi1 = job.d.dst.base1 + 64'(job.d.dst.stride1) * 64'((job.d.dst.height + 1) / 2) + 64;
          if (lo < lo1) lo1 = lo;
          if (hi > hi1) hi1 = hi;
          if (hi1 - lo1 <= 64'(max_snapshot)) begin
            lo = lo1;
            hi = hi1;
          end
        end
        if (hi - lo <= 64'(max_snapshot)) begin
          job.snap_lo = lo;
          job.snap = new[hi - lo];
          foreach (job.snap[i]) job.snap[i] = tb_memory::rd8(lo + 64'(i));
        end
      end
    endfunction

    // A job that is run again after RESUME starts its checks afresh
    static function void restart(tb_job job);
      job.prepared = 0;
      job.written.delete();
      job.bytes_written = 0;
      job.first_mismatch_seen = 0;
      job.stop_cycle = 0;
      job.record_seen = 0;
      job.first_read_cycle = 0;
      job.first_write_cycle = 0;
      job.desc_read_cycle = 0;
      job.desc_done_cycle = 0;
    endfunction

    // Another job of the test wrote this byte
    static function bit written_by_other(tb_job job, longint unsigned addr);
      foreach (history[i])
        if (history[i] != job && history[i].written.exists(addr >> 5) &&
            history[i].written[addr>>5][addr%32])
          return 1;
      return 0;
    endfunction

    static function void remove(tb_job job);
      foreach (jobs[i])
        if (jobs[i] == job) begin
          jobs.delete(i);
          return;
        end
    endfunction

    static function void describe_surf(string name, tb_surf_t s);
      $display("    %s base 0x%010h %0dx%0d stride %0d rect (%0d,%0d) %0dx%0d fmt %0d%s", name, s.base,
               s.width, s.height, s.stride, s.x, s.y, s.w, s.h, s.fmt, s.solid ? " solid" : "");
    endfunction

    static function void describe_job(tb_job job);
      $display("  %s slot 0x%010h %s src1_en %0d src2_en %0d src2_is_dst %0d mask_en %0d%s", job.name(),
               job.slot, job.d.describe(), job.d.src1_en, job.d.src2_en, job.d.src2_is_dst,
               job.d.mask_en, job.rejected ? " (to be rejected)" : "");
      describe_surf("src1", job.d.src1);
      describe_surf("src2", job.d.src2);
      describe_surf("mask", job.d.mask);
      describe_surf("dst ", job.d.dst);
    endfunction

    // Some job in flight may read the burst under this stream ID and PROT. Returns the
    // queue of a surface read, or -1.
    static function int on_read(int id, longint unsigned addr, int beats, bit [SID_W-1:0] user,
                                bit [2:0] prot, longint unsigned cycle);
      longint unsigned hi;
      tb_job owner;
      int candidates;
      int match_id;
      hi = addr + 64'(beats * 32);
      read_bursts++;
      if (id == 0 && id0_log_on) id0_log.push_back('{cycle: cycle, addr: addr, beats: beats});
      owner = null;
      last_owner = null;
      candidates = 0;

      // Match on the stream the ID names, and failing that, report it and match on any stream
      match_id = id;
      foreach (jobs[i]) if (jobs[i].may_read(addr, hi, id)) candidates++;
      if (candidates == 0) begin
        match_id = -1;
        foreach (jobs[i]) if (jobs[i].may_read(addr, hi)) candidates++;
        if (candidates > 0 && stream_check)
          tb_run::fail($sformatf("read of 0x%010h (%0d beats) on ID %0d, which names another stream of its job",
                                 addr, beats, id));
      end
      if (candidates == 0) begin
        foreach (jobs[i])
          if (jobs[i].reads_unused(addr, hi)) begin
            tb_run::fail($sformatf("%s reads 0x%010h (%0d beats, ID %0d) of an enabled surface, but a FILL reads nothing",
                                   jobs[i].name(), addr, beats, id));
            return -1;
          end
        tb_run::fail($sformatf("read of 0x%010h (%0d beats, ID %0d) belongs to no job in flight",
                               addr, beats, id));
        foreach (jobs[i]) describe_job(jobs[i]);
        return -1;
      end
      foreach (jobs[i]) begin
        if (!jobs[i].may_read(addr, hi, match_id)) continue;
        if (user == jobs[i].sid && prot == jobs[i].prot) owner = jobs[i];
        else if (addr >= jobs[i].slot && hi <= jobs[i].slot + DESC_BYTES &&
                 user == live_sid[jobs[i].queue] && prot == live_prot[jobs[i].queue])
          owner = jobs[i];
        if (owner != null) break;
      end
      if (owner == null) begin
        tb_run::fail($sformatf("read of 0x%010h (ID %0d) carries ARUSER 0x%0h ARPROT %0d, not its job's",
                               addr, id, user, prot));
        return -1;
      end
      queue_read_bytes[owner.queue] += 64'(beats * 32);
      if (id >= 0 && id < READ_STREAMS) owner.stream_read_bytes[id] += 64'(beats * 32);
      last_owner = owner;
      if (id == 0 && owner.desc_read_cycle == 0 && addr >= owner.slot && hi <= owner.slot + 64'(DESC_BYTES))
        owner.desc_read_cycle = cycle;
      if (id == 0) return -1;
      if (owner.first_read_cycle == 0) owner.first_read_cycle = cycle;

      // The fence holds the read until the previous job has issued and completed every write
      if (candidates == 1 && !owner.d.fence_waive && owner.prev != null && !owner.prev.expect_fault &&
          (owner.prev.outstanding_writes > 0 || owner.prev.bytes_written < owner.prev.window_bytes))
        tb_run::fail($sformatf("%s reads 0x%010h while %s still has writes to issue or answer",
                               owner.name(), addr, owner.prev.name()));
      if (candidates == 1) prepare(owner);
      return owner.queue;
    endfunction

    // Read bursts in flight per job

    static function void read_issued(tb_job job);
      reads_out++;
      if (job != null) job.outstanding_reads++;
    endfunction

    // The last descriptor burst of a job marks the end of its fetch
    static function void read_done(tb_job job, int id, longint unsigned addr, longint unsigned cycle);
      reads_out--;
      if (job == null) return;
      job.outstanding_reads--;
      if (id == 0 && addr >= job.slot && addr < job.slot + 64'(DESC_BYTES)) job.desc_done_cycle = cycle;
    endfunction

    // Write bursts in flight per queue, in AW order, for the fence
    static tb_job aw_owner[QUEUES][$];

    // Write bursts per queue at their AW and B handshakes
    static longint unsigned aw_bursts[QUEUES];
    static longint unsigned b_bursts[QUEUES];

    static function void on_b(int queue, longint unsigned cycle = 0);
      tb_job job;
      writes_out--;
      b_bursts[queue]++;
      if (aw_owner[queue].size() == 0) return;
      job = aw_owner[queue].pop_front();
      if (job != null) begin
        job.outstanding_writes--;

        // The record is issued after every data response, so this keeps the last data response
        if (!job.record_seen) job.last_b_cycle = cycle;
      end
    endfunction

    static function void clear_bus();
      reads_out = 0;
      writes_out = 0;
      for (int q = 0; q < QUEUES; q++) begin
        aw_owner[q].delete();
        b_bursts[q] = aw_bursts[q];
      end
    endfunction

    // An error response stops the writes of the job that owns the burst
    static function void on_read_error(longint unsigned addr, int beats, longint unsigned cycle);
      foreach (jobs[i])
        if (jobs[i].may_read(addr, addr + 64'(beats * 32))) jobs[i].stop_writes(cycle);
    endfunction

    static function void on_write_error(int queue, longint unsigned addr, int beats,
                                        longint unsigned cycle);
      foreach (jobs[i])
        if (jobs[i].queue == queue && jobs[i].window_meets(addr, addr + 64'(beats * 32)))
          jobs[i].stop_writes(cycle);
    endfunction

    // No write burst of a stopped job more than WRITE_STOP_CYCLES after the event
    static function void on_aw(int queue, longint unsigned addr, int beats, longint unsigned cycle);
      tb_job owner;
      write_bursts++;
      writes_out++;
      aw_bursts[queue]++;
      owner = null;
      foreach (jobs[i])
        if (jobs[i].queue == queue && !jobs[i].record_seen &&
            (jobs[i].window_meets(addr, addr + 64'(beats * 32)) ||
             (addr >= jobs[i].slot && addr < jobs[i].slot + DESC_BYTES))) begin
          owner = jobs[i];
          break;
        end
      if (owner != null) owner.outstanding_writes++;
      aw_owner[queue].push_back(owner);
      foreach (jobs[i])
        if (jobs[i].queue == queue && jobs[i].stop_cycle != 0 &&
            cycle > jobs[i].stop_cycle + WRITE_STOP_CYCLES &&
            jobs[i].window_meets(addr, addr + 64'(beats * 32)))
          tb_run::fail($sformatf("%s: write burst to 0x%010h at cycle %0d, %0d cycles after its fault or abort",
                                 jobs[i].name(), addr, cycle, cycle - jobs[i].stop_cycle));
    endfunction

    // Every strobed byte belongs to an open job of the queue named by AWID
    static function void on_write(int queue, longint unsigned addr, bit [255:0] data,
                                  bit [31:0] strb, bit [SID_W-1:0] user, bit [2:0] prot,
                                  longint unsigned cycle);
      longint unsigned a;
      int x;
      int y;
      tb_job owner;
      bit [7:0] expected;
      queue_write_bytes[queue] += 64'($countones(strb));
      if (w_last_cycle != 0 && queue != w_last_queue) begin
        w_switches++;
        w_switch_end.push_back(cycle);
        w_switch_gap.push_back(cycle - w_last_cycle);
      end
      w_last_cycle = cycle;
      w_last_queue = queue;
      for (int b = 0; b < 32; b++) begin
        if (!strb[b]) continue;
        a = addr + 64'(b);
        owner = null;
        foreach (jobs[i]) begin
          if (jobs[i].queue != queue || jobs[i].record_seen) continue;
          if (jobs[i].in_record(a)) begin
            owner = jobs[i];
            break;
          end
          if (jobs[i].in_window(a, x, y) && !(jobs[i].written.exists(a >> 5) &&
                                               jobs[i].written[a>>5][a%32])) begin
            owner = jobs[i];
            break;
          end
        end
        if (owner == null) begin
          foreach (jobs[i])
            if (jobs[i].queue == queue && !jobs[i].record_seen && jobs[i].in_window(a, x, y)) begin
              tb_run::fail($sformatf("%s: byte 0x%010h pixel (%0d,%0d) written twice",
                                     jobs[i].name(), a, x, y));
              return;
            end
          tb_run::fail($sformatf("write to 0x%010h by queue %0d is outside every window of its jobs",
                                 a, queue));
          foreach (jobs[i]) if (jobs[i].queue == queue) describe_job(jobs[i]);
          return;
        end
        if (user != owner.sid || prot != owner.prot) begin
          tb_run::fail($sformatf("%s: write to 0x%010h carries AWUSER 0x%0h AWPROT %0d, expected 0x%0h %0d",
                                 owner.name(), a, user, prot, owner.sid, owner.prot));
          return;
        end
        if (owner.in_record(a)) begin
          owner.record[(a-owner.slot-RECORD_OFFSET)*8+:8] = data[b*8+:8];
          if (a == owner.slot + DESC_BYTES - 1) begin
            owner.record_seen = 1;
            owner.record_cycle = cycle;
          end
          continue;
        end
        prepare(owner);
        if (owner.first_write_cycle == 0) owner.first_write_cycle = cycle;
        if (!owner.written.exists(a >> 5)) owner.written[a>>5] = 0;
        owner.written[a>>5][a%32] = 1'b1;
        if (tb_dump::active()) tb_dump::wrote(owner.serial, a, data[b*8+:8]);
        owner.bytes_written++;
        if (owner.check_data && !owner.first_mismatch_seen) begin
          expected = owner.expected_byte(a, x, y);
          if (expected != data[b*8+:8]) begin
            owner.first_mismatch_seen = 1;
            owner.mismatch = $sformatf(
                "test %s seed %0d %s: first wrong byte 0x%010h pixel (%0d,%0d) expected 0x%02h actual 0x%02h (pixel expected 0x%08h)",
                tb_run::test_name, tb_run::seed, owner.name(), a, x, y, expected, data[b*8+:8],
                owner.bytewise ? 32'h0 : owner.exp[(y-owner.d.dst.y)*owner.d.dst.w+(x-owner.d.dst.x)]);
            tb_run::fail(owner.mismatch);
          end
        end
      end
    endfunction

    // Record, every window byte once and the memory around a completed job
    static function bit check_complete(tb_job job);
      bit [7:0] actual;
      bit [7:0] expected;
      longint unsigned a;
      int x;
      int y;
      bit ok;
      ok = 1;
      prepare(job);
      if (!job.record_seen) begin
        tb_run::fail($sformatf("%s: HEAD passed the job but no completion record was written", job.name()));
        ok = 0;
      end else begin
        if (job.record[31:0] != RECORD_DONE || job.record[63:32] != 32'(job.index) ||
            job.record[95:64] != 32'(job.window_bytes) || job.record[255:96] != 0) begin
          tb_run::fail($sformatf("%s: record %h, expected DONE, index %0d, %0d bytes",
                                 job.name(), job.record, job.index, job.window_bytes));
          ok = 0;
        end
      end
      if (job.bytes_written != job.window_bytes) begin
        tb_run::fail($sformatf("%s: %0d bytes written, %0d expected (%s)", job.name(),
                               job.bytes_written, job.window_bytes, job.d.describe()));
        ok = 0;
      end
      if (job.snap.size() > 0) begin
        foreach (job.snap[i]) begin
          a = job.snap_lo + 64'(i);
          actual = tb_memory::rd8(a);
          if (job.check_data && job.in_window(a, x, y)) expected = job.expected_byte(a, x, y);
          else if (job.in_window(a, x, y)) expected = actual;
          else expected = job.snap[i];
          if (actual != expected && !written_by_other(job, a)) begin
            void'(job.in_dst_surface(a, x, y));
            tb_run::fail($sformatf(
                "test %s seed %0d %s: first wrong byte 0x%010h pixel (%0d,%0d) expected 0x%02h actual 0x%02h",
                tb_run::test_name, tb_run::seed, job.name(), a, x, y, expected, actual));
            ok = 0;
            break;
          end
        end
      end
      if (tb_dump::active()) begin
        bit other[];
        other = new[job.snap.size()];
        foreach (other[i]) other[i] = written_by_other(job, job.snap_lo + 64'(i));
        tb_dump::finish(tb_run::test_name, tb_run::seed, job.serial, job.queue, job.index, job.d,
                        job.snap_lo, job.snap, other);
      end
      return ok;
    endfunction

    // A faulted job wrote only window bytes, each at most once, and no record
    static function bit check_faulted(tb_job job);
      bit [7:0] actual;
      longint unsigned a;
      int x;
      int y;
      prepare(job);
      if (job.record_seen) begin
        tb_run::fail($sformatf("%s faulted but wrote a completion record", job.name()));
        return 0;
      end
      foreach (job.snap[i]) begin
        a = job.snap_lo + 64'(i);
        if (job.in_window(a, x, y)) continue;
        actual = tb_memory::rd8(a);
        if (actual != job.snap[i] && !written_by_other(job, a)) begin
          tb_run::fail($sformatf("%s: byte 0x%010h outside the window changed", job.name(), a));
          return 0;
        end
      end
      return 1;
    endfunction
  endclass

  // AXI4-Lite driver shared by every host, one access at a time
  class tb_axil;
    virtual tb_ctl_if vif;
    semaphore lock;
    int max_wait = 20000;
    bit random_delays = 1;

    function new(virtual tb_ctl_if vif);
      this.vif = vif;
      lock = new(1);
    endfunction

    task automatic idle();
      vif.awvalid = 0;
      vif.wvalid = 0;
      vif.bready = 0;
      vif.arvalid = 0;
      vif.rready = 0;
      vif.awaddr = 0;
      vif.araddr = 0;
      vif.wdata = 0;
      vif.wstrb = 0;
      vif.awprot = 0;
      vif.arprot = 0;
    endtask

    task automatic write(int addr, bit [31:0] data, bit [3:0] strb, bit [2:0] prot,
                         output bit [1:0] resp);
      bit aw_done;
      bit w_done;
      int w_delay;
      int waited;
      lock.get();
      @(negedge vif.clk);
      w_delay = random_delays ? int'(tb_rng::range(0, 2)) : 0;
      if (addr / QUEUE_PAGE < QUEUES && addr % QUEUE_PAGE == REG_CTRL && (data & CTRL_ABORT) != 0)
        tb_scoreboard::fault_allowed[addr/QUEUE_PAGE] = 1;
      vif.awvalid = 1;
      vif.awaddr = AXIL_ADDR_W'(addr);
      vif.awprot = prot;
      vif.wdata = data;
      vif.wstrb = strb;
      vif.wvalid = (w_delay == 0);
      aw_done = 0;
      w_done = 0;
      waited = 0;
      while (!(aw_done && w_done)) begin
        @(posedge vif.clk);
        if (vif.awvalid && vif.awready) aw_done = 1;
        if (vif.wvalid && vif.wready) w_done = 1;
        @(negedge vif.clk);
        if (aw_done) vif.awvalid = 0;
        if (w_done) vif.wvalid = 0;
        else if (waited + 1 >= w_delay) vif.wvalid = 1;
        if (++waited > max_wait) begin
          tb_run::fail($sformatf("AXI4-Lite write to 0x%05h not accepted", addr));
          break;
        end
      end
      vif.bready = 1;
      waited = 0;
      do begin
        @(posedge vif.clk);
        if (++waited > max_wait) begin
          tb_run::fail($sformatf("AXI4-Lite write to 0x%05h gets no response", addr));
          break;
        end
      end while (!vif.bvalid);
      resp = vif.bresp;
      @(negedge vif.clk);
      vif.bready = 0;
      lock.put();
    endtask

    task automatic read(int addr, bit [2:0] prot, output bit [31:0] data, output bit [1:0] resp);
      int waited;
      lock.get();
      @(negedge vif.clk);
      vif.arvalid = 1;
      vif.araddr = AXIL_ADDR_W'(addr);
      vif.arprot = prot;
      waited = 0;
      do begin
        @(posedge vif.clk);
        if (++waited > max_wait) begin
          tb_run::fail($sformatf("AXI4-Lite read of 0x%05h not accepted", addr));
          break;
        end
      end while (!vif.arready);
      @(negedge vif.clk);
      vif.arvalid = 0;
      if (random_delays) repeat (tb_rng::range(0, 2)) @(negedge vif.clk);
      vif.rready = 1;
      waited = 0;
      do begin
        @(posedge vif.clk);
        if (++waited > max_wait) begin
          tb_run::fail($sformatf("AXI4-Lite read of 0x%05h gets no data", addr));
          break;
        end
      end while (!vif.rvalid);
      data = vif.rdata;
      resp = vif.rresp;
      @(negedge vif.clk);
      vif.rready = 0;
      lock.put();
    endtask
  endclass

  // Software view of one queue
  class tb_queue;
    int              q;
    longint unsigned ring_base;
    int              ring_log2;
    int              head;
    int              tail;
    tb_job           open[$];
    int              completed;

    function int ring_size();
      return 1 << ring_log2;
    endfunction

    function longint unsigned slot(int index);
      return ring_base + 64'(index) * DESC_BYTES;
    endfunction
  endclass

  // One virtual machine with its queues, their pages and rings
  class tb_host;
    string            name;
    tb_axil           bus;
    virtual tb_ctl_if vif;
    tb_queue          queues[int];
    bit [2:0]         prot;

    function new(string name, tb_axil bus, virtual tb_ctl_if vif);
      this.name = name;
      this.bus = bus;
      this.vif = vif;
      prot = 3'b010;
    endfunction

    task automatic wr(int q, int offset, bit [31:0] data);
      bit [1:0] resp;
      bus.write(q * QUEUE_PAGE + offset, data, 4'hF, prot, resp);
      if (resp != RESP_OKAY)
        tb_run::fail($sformatf("%s: write of queue %0d register 0x%03h answered %0d", name, q, offset,
                               resp));
    endtask

    task automatic rd(int q, int offset, output bit [31:0] data);
      bit [1:0] resp;
      bus.read(q * QUEUE_PAGE + offset, prot, data, resp);
      if (resp != RESP_OKAY)
        tb_run::fail($sformatf("%s: read of queue %0d register 0x%03h answered %0d", name, q, offset,
                               resp));
    endtask

    task automatic setup_queue(int q, longint unsigned ring_base, int ring_log2, int weight = 1,
                               bit rt = 0);
      tb_queue s;
      s = new();
      s.q = q;
      s.ring_base = ring_base;
      s.ring_log2 = ring_log2;
      queues[q] = s;
      wr(q, REG_CTRL, 0);
      wr(q, REG_RING_BASE_LO, ring_base[31:0]);
      wr(q, REG_RING_BASE_HI, {24'h0, ring_base[39:32]});
      wr(q, REG_RING_SIZE, ring_log2);
      wr(q, REG_WEIGHT, weight);
      wr(q, REG_CLASS, {31'h0, rt});
      wr(q, REG_IRQ_ENABLE, IRQ_DONE | IRQ_FAULT);
      rd(q, REG_HEAD, s.head);
      s.tail = s.head;
      wr(q, REG_TAIL, s.tail);
      wr(q, REG_CTRL, CTRL_ENABLE);
    endtask

    // Place a descriptor at TAIL and register the job, without the doorbell
    function tb_job submit(int q, tb_desc d, bit expect_fault = 0, bit rejected = 0);
      tb_queue s;
      tb_job job;
      bit [31:0] words[DESC_WORDS];
      s = queues[q];
      if (((s.tail + 1) % s.ring_size()) == s.head % s.ring_size())
        tb_run::fail($sformatf("%s: queue %0d ring is full in the testbench", name, q));
      job = new();
      job.queue = q;
      job.index = s.tail;
      job.slot = s.slot(s.tail);
      job.d = d;
      job.sid = tb_scoreboard::live_sid[q];
      job.prot = tb_scoreboard::live_prot[q];
      job.expect_fault = expect_fault || rejected;
      if (job.expect_fault) tb_scoreboard::fault_allowed[q] = 1;
      job.rejected = rejected;
      job.reads_surfaces = !rejected;
      job.check_data = !rejected;
      job.submit_cycle = vif.cycle;

      // Table loads take effect in ring order, and a rejected job loads nothing
      if (tb_scoreboard::tables[q] == null) tb_scoreboard::tables[q] = new();
      if (!rejected && (d.load_clut || d.load_coef))
        tb_scoreboard::tables[q] = tb_scoreboard::tables[q].loaded(d.table_addr, d.load_clut, d.load_coef);
      d.tables = tb_scoreboard::tables[q];
      d.pack(words);
      for (int i = 0; i < DESC_WORDS; i++) tb_memory::wr32(job.slot + 64'(i * 4), words[i]);
      tb_scoreboard::add(job);
      if ($test$plusargs("VERBOSE")) tb_scoreboard::describe_job(job);
      s.open.push_back(job);
      s.tail = (s.tail + 1) % s.ring_size();
      return job;
    endfunction

    task automatic doorbell(int q);
      wr(q, REG_TAIL, queues[q].tail);
    endtask

    // Check every job that HEAD has moved past
    task automatic collect(int q);
      tb_queue s;
      bit [31:0] head;
      tb_job job;
      s = queues[q];
      rd(q, REG_HEAD, head);
      while (s.head != int'(head) && s.open.size() > 0) begin
        job = s.open.pop_front();
        if (job.expect_fault) tb_run::fail($sformatf("%s completed but was expected to fault", job.name()));
        void'(tb_scoreboard::check_complete(job));
        tb_scoreboard::remove(job);
        s.head = (s.head + 1) % s.ring_size();
        s.completed++;
      end
    endtask

    // Wait until every open job of the queue has completed, serving interrupts
    task automatic wait_idle(int q, int max_cycles = 2000000);
      tb_queue s;
      bit [31:0] status;
      bit [31:0] word;
      int waited;
      s = queues[q];
      waited = 0;
      while (s.open.size() > 0) begin
        while (!vif.irq[q]) begin
          @(posedge vif.clk);
          if (++waited > max_cycles) begin
            rd(q, REG_STATUS, status);
            tb_run::fail($sformatf("%s: queue %0d has %0d open jobs and no interrupt after %0d cycles (STATUS 0x%0h)",
                                   name, q, s.open.size(), max_cycles, status));
            return;
          end
        end
        rd(q, REG_IRQ_STATUS, status);
        wr(q, REG_IRQ_STATUS, status);
        if (status & IRQ_FAULT) begin
          bit [31:0] index;
          string what;
          rd(q, REG_FAULT_SYN, word);
          rd(q, REG_FAULT_INDEX, index);
          what = "";
          foreach (s.open[i])
            if (s.open[i].index == int'(index)) what = {s.open[i].name(), ", ", s.open[i].d.describe()};
          tb_run::fail($sformatf("%s: queue %0d faulted unexpectedly with syndrome 0x%02h at index %0d (%s)",
                                 name, q, word[7:0], index, what));
          return;
        end
        collect(q);
        waited = 0;
        if (tb_run::errors >= tb_run::max_errors) return;
      end
      check_quiet();
    endtask

    // Every queue without an allowed fault shows none, running or idle
    task automatic check_quiet();
      bit [31:0] syn;
      bit [31:0] status;
      for (int q = 0; q < QUEUES; q++) begin
        if (tb_scoreboard::fault_allowed[q]) continue;
        rd(q, REG_FAULT_SYN, syn);
        rd(q, REG_IRQ_STATUS, status);
        if (tb_scoreboard::fault_allowed[q]) continue;
        if (syn[7:0] != 0 || (status & IRQ_FAULT) != 0)
          tb_run::fail($sformatf("%s: queue %0d shows a fault nobody expected (FAULT_SYN 0x%02h, IRQ_STATUS 0x%0h)",
                                 name, q, syn[7:0], status));
      end
    endtask

    // Wait for the queue to halt and return the fault registers
    task automatic wait_fault(int q, output int syn, output longint unsigned addr, output int index,
                              input int max_cycles = 2000000);
      bit [31:0] status;
      bit [31:0] lo;
      bit [31:0] hi;
      bit [31:0] word;
      int waited;
      waited = 0;
      syn = -1;
      addr = 0;
      index = -1;
      tb_scoreboard::fault_allowed[q] = 1;
      forever begin
        while (!vif.irq[q]) begin
          @(posedge vif.clk);
          if (++waited > max_cycles) begin
            tb_run::fail($sformatf("%s: queue %0d never halted", name, q));
            return;
          end
        end
        rd(q, REG_IRQ_STATUS, status);
        wr(q, REG_IRQ_STATUS, status);
        if (status & IRQ_DONE) collect(q);
        if (status & IRQ_FAULT) break;
        if (queues[q].open.size() == 0) begin
          tb_run::fail($sformatf("%s: queue %0d completed its jobs without the expected fault", name, q));
          return;
        end
      end
      rd(q, REG_STATUS, status);
      if (status[3:0] != ST_HALT || !status[STATUS_HALTED_BIT])
        tb_run::fail($sformatf("%s: queue %0d raised FAULT but STATUS is 0x%0h", name, q, status));
      rd(q, REG_FAULT_SYN, word);
      syn = word[7:0];
      rd(q, REG_FAULT_ADDR_LO, lo);
      rd(q, REG_FAULT_ADDR_HI, hi);
      addr = {hi[7:0], lo};
      rd(q, REG_FAULT_INDEX, word);
      index = word[11:0];
      collect(q);
    endtask

    // Take the failed job off the software ring after RESUME
    function tb_job drop_failed(int q);
      tb_queue s;
      tb_job job;
      s = queues[q];
      job = s.open.pop_front();
      void'(tb_scoreboard::check_faulted(job));
      tb_scoreboard::remove(job);
      s.head = (s.head + 1) % s.ring_size();
      foreach (s.open[i])
        if (!s.open[i].record_seen) tb_scoreboard::restart(s.open[i]);
      return job;
    endfunction
  endclass

  // The hypervisor owns the secure page
  class tb_hypervisor;
    tb_axil bus;
    bit [2:0] prot;

    function new(tb_axil bus);
      this.bus = bus;
      prot = 3'b000;
    endfunction

    task automatic set_stream(int q, bit [SID_W-1:0] sid, bit [2:0] axprot);
      bit [1:0] resp;
      bus.write(SECURE_PAGE + q * SECURE_STRIDE + SEC_STREAM_ID, 32'(sid), 4'hF, prot, resp);
      if (resp != RESP_OKAY) tb_run::fail($sformatf("secure STREAM_ID write of queue %0d answered %0d", q, resp));
      bus.write(SECURE_PAGE + q * SECURE_STRIDE + SEC_PROT, 32'(axprot), 4'hF, prot, resp);
      if (resp != RESP_OKAY) tb_run::fail($sformatf("secure PROT write of queue %0d answered %0d", q, resp));
      tb_scoreboard::live_sid[q] = sid;
      tb_scoreboard::live_prot[q] = axprot;
    endtask

    task automatic write(int offset, bit [31:0] data);
      bit [1:0] resp;
      bus.write(SECURE_PAGE + offset, data, 4'hF, prot, resp);
      if (resp != RESP_OKAY) tb_run::fail($sformatf("secure write of 0x%0h answered %0d", offset, resp));
    endtask

    // QOS word: QOS_IN, QOS_OVER, mode and WR_CAP
    task automatic set_qos(int q, int qos_in, int qos_over, int mode, int wr_cap = 28);
      write(q * SECURE_STRIDE + SEC_QOS, {10'h0, 6'(wr_cap), 6'h0, 2'(mode), 4'(qos_over), 4'(qos_in)});
    endtask

    task automatic set_bandwidth(int q, int rate, int depth);
      write(q * SECURE_STRIDE + SEC_BW_RATE, 32'(rate));
      write(q * SECURE_STRIDE + SEC_BW_DEPTH, 32'(depth));
    endtask
  endclass

endpackage
