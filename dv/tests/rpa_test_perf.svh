class rpa_test_perf extends rpa_tb_test;
  function new(rpa_tb_env env);
    super.new(env);
  endfunction

  // Row products that CNT_SCORE must count for a job without error
  function automatic longint row_products(rpa_tb_job job);
    longint first = job.regs[REG_TOK_BEGIN] > job.regs[REG_WIN_BEGIN] ?
        job.regs[REG_TOK_BEGIN] : job.regs[REG_WIN_BEGIN];
    longint last = longint'(job.regs[REG_TOK_END]);
    longint total = 0;
    if (job.op() == 2 || first >= last) return 0;
    for (longint page = first / 16; page <= (last - 1) / 16; page++) begin
      longint low = first > page * 16 ? first : page * 16;
      longint high = last < page * 16 + 16 ? last : page * 16 + 16;
      longint rows = high - low;
      if (job.fmt() == Fp8 && job.head_dim() == 64) total += rows * ((job.heads() + 1) / 2);
      else if (job.fmt() == Bf16 && job.head_dim() == 128) total += 2 * rows * job.heads();
      else total += rows * job.heads();
    end
    return total;
  endfunction

  task automatic clear_counters();
    longint cycles;
    longint rbeats;
    longint score;
    env.port[0].max_reads_outstanding = 0;
    env.apb[0].write_ok(AddrCntClear, 32'h1);
    env.read_counters(0, cycles, rbeats, score);
    if (cycles != 0 || rbeats != 0 || score != 0)
      tb_error($sformatf("counters read %0d %0d %0d after CNT_CLEAR", cycles, rbeats, score));
    env.apb[0].write_ok(AddrIrqStatus, 32'h3);
    env.apb[0].write_ok(AddrIrqEnable, 32'h1);
  endtask

  // Drains copy 0 while watching irq, and returns the cycle in which irq
  // was first seen high. Only the last job of a measurement enables its
  // interrupt, so the rise marks its completion.
  task automatic drain_timed(string name, output longint stop);
    bit drained = 1'b0;
    bit rose = 1'b0;
    stop = cycle_count;
    fork
      begin
        while (env.apb[0].vif.irq !== 1'b1 && !drained) env.apb[0].cycles(1);
        stop = cycle_count;
        rose = env.apb[0].vif.irq === 1'b1;
      end
      begin
        board.drain(0);
        env.apb[0].cycles(8);
        drained = 1'b1;
      end
    join
    if (!rose) tb_error($sformatf("%s: irq did not rise at completion", name));
    env.apb[0].write_ok(AddrIrqStatus, 32'h1);
  endtask

  // Counter checks and figures of one measurement. The figures divide the
  // testbench counts by the cycles from the first doorbell to the rise of
  // irq, which contain the start and the write-back tail.
  task automatic report(string name, longint elapsed, longint beats, longint products,
                        longint beats_seen, output real port_busy, output real mult_busy);
    longint cycles;
    longint rbeats;
    longint score;
    env.read_counters(0, cycles, rbeats, score);
    if (rbeats != beats)
      tb_error($sformatf("%s: CNT_RBEATS %0d, the jobs read %0d beats", name, rbeats, beats));
    if (beats_seen != beats)
      tb_error($sformatf("%s: the port accepted %0d R beats, the jobs read %0d", name, beats_seen,
                         beats));
    if (score != products)
      tb_error($sformatf("%s: CNT_SCORE %0d, the job geometry gives %0d row products", name, score,
                         products));
    if (cycles == 0 || cycles > elapsed)
      tb_error($sformatf("%s: CNT_CYCLES %0d outside 1 to %0d, the cycles from doorbell to irq",
                         name, cycles, elapsed));
    port_busy = elapsed == 0 ? 0.0 : real'(beats_seen) / real'(elapsed);
    mult_busy = elapsed == 0 ? 0.0 : real'(products) / real'(elapsed);
    $display(
        "PERF %s cycles %0d rbeats %0d row_products %0d port_busy %0.4f mult_busy %0.4f cnt_cycles %0d counter_port_busy %0.4f counter_mult_busy %0.4f max_reads_outstanding %0d",
        name, elapsed, beats_seen, products, port_busy, mult_busy, cycles,
        cycles == 0 ? 0.0 : real'(rbeats) / real'(cycles),
        cycles == 0 ? 0.0 : real'(score) / real'(cycles), env.port[0].max_reads_outstanding);
  endtask

  // One job alone on copy 0
  task automatic measure(rpa_tb_job job, output real port_busy, output real mult_busy);
    longint start;
    longint stop;
    longint beats_before;
    int beats;
    clear_counters();
    job.regs[REG_CFG][24] = 1'b1;
    board.prepare(job);
    beats = tb_job_beats_expected(job.model_id);
    beats_before = env.port[0].r_beats;
    board.ring(job);
    start = job.doorbell_cycle;
    drain_timed(job.name, stop);
    report(job.name, stop - start, beats, row_products(job), env.port[0].r_beats - beats_before,
           port_busy, mult_busy);
  endtask

  task automatic setup();
    watchdog_cycles = 1_500_000;
    power_on();
    env.quiet_port(0);
    board.poll_interval = 1000;
    board.job_timeout   = 1_000_000;
  endtask
endclass

class rpa_test_perf_port extends rpa_test_perf;
  function new(rpa_tb_env env);
    super.new(env);
  endfunction

  // Back-to-back 64-token jobs, the queue kept full
  task automatic job_stream(int count, output real port_busy);
    longint start;
    longint stop;
    longint beats_before;
    longint beats = 0;
    longint products = 0;
    int fewest_queued = QueueDepth;
    real mult_busy;
    clear_counters();
    beats_before = env.port[0].r_beats;
    board.poll_interval = 32;
    for (int i = 0; i < count; i++) begin
      rpa_tb_job job = builder.attention($sformatf("perf_stream_%0d", i), 0, OpNorm, Fp8, 128, 4, 0,
                                         64);
      if (i == count - 1) job.regs[REG_CFG][24] = 1'b1;
      while (board.pending[0].size() >= QueueDepth) board.complete_oldest(0);
      if (i >= QueueDepth && board.pending[0].size() < fewest_queued)
        fewest_queued = board.pending[0].size();
      board.prepare(job);
      beats += tb_job_beats_expected(job.model_id);
      products += row_products(job);
      board.ring(job);
      if (i == 0) start = job.doorbell_cycle;
    end
    drain_timed("perf_stream_g4", stop);
    board.poll_interval = 1000;
    tb_note($sformatf("perf_stream_g4: at least %0d jobs queued at every doorbell after the first %0d",
                      fewest_queued, QueueDepth));
    report("perf_stream_g4", stop - start, beats, products, env.port[0].r_beats - beats_before,
           port_busy, mult_busy);
  endtask

  task run();
    localparam int StreamJobs = 64;
    real port_busy;
    real mult_busy;
    setup();
    for (int heads = 1; heads <= 4; heads++) begin
      string name = $sformatf("perf_port_g%0d", heads);
      measure(builder.attention(name, 0, OpNorm, Fp8, 128, heads, 0, 4096), port_busy, mult_busy);
      env.target(name, port_busy, 0.85);
    end
    job_stream(StreamJobs, port_busy);
    finish_checks(4 + StreamJobs);
  endtask
endclass

class rpa_test_perf_mult extends rpa_test_perf;
  function new(rpa_tb_env env);
    super.new(env);
  endfunction

  task run();
    real port_busy;
    real mult_busy;
    setup();
    measure(builder.attention("perf_mult_d128_g8", 0, OpNorm, Fp8, 128, 8, 0, 4096), port_busy,
            mult_busy);
    env.target("perf_mult_d128_g8", mult_busy, 0.90);

    // reported figures without a target
    measure(builder.attention("perf_mult_d64_g8", 0, OpNorm, Fp8, 64, 8, 0, 4096), port_busy,
            mult_busy);
    measure(builder.attention("perf_mult_bf16_d128_g8", 0, OpNorm, Bf16, 128, 8, 0, 4096),
            port_busy, mult_busy);
    finish_checks(3);
  endtask
endclass
