class rpa_test_perf extends rpa_tb_test;
  function new(rpa_tb_env env);
    super.new(env);
  endfunction

  // Runs one job alone on copy 0 and returns its busy figures. The model's
  // burst list gives the beats that CNT_RBEATS must count.
  task automatic measure(rpa_tb_job job, output real port_busy, output real score_busy);
    longint cycles;
    longint rbeats;
    longint score;
    int beats;
    env.port[0].max_reads_outstanding = 0;
    env.apb[0].write_ok(AddrCntClear, 32'h1);
    env.read_counters(0, cycles, rbeats, score);
    if (cycles != 0 || rbeats != 0 || score != 0)
      tb_error($sformatf("counters read %0d %0d %0d after CNT_CLEAR", cycles, rbeats, score));
    board.prepare(job);
    beats = tb_job_beats_expected(job.model_id);
    board.ring(job);
    board.drain(0);
    env.read_counters(0, cycles, rbeats, score);
    if (rbeats != beats)
      tb_error($sformatf("%s: CNT_RBEATS %0d, the job reads %0d beats", job.name, rbeats, beats));
    port_busy  = cycles == 0 ? 0.0 : real'(rbeats) / real'(cycles);
    score_busy = cycles == 0 ? 0.0 : real'(score) / real'(cycles);
    $display(
        "PERF %s cycles %0d rbeats %0d score %0d port_busy %0.4f mult_busy %0.4f max_reads_outstanding %0d",
        job.name, cycles, rbeats, score, port_busy, score_busy, env.port[0].max_reads_outstanding);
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

  task run();
    setup();
    for (int heads = 1; heads <= 4; heads++) begin
      real   port_busy;
      real   score_busy;
      string name = $sformatf("perf_port_g%0d", heads);
      measure(builder.attention(name, 0, OpNorm, Fp8, 128, heads, 0, 4096), port_busy, score_busy);
      env.target(name, port_busy, 0.85);
    end
    finish_checks(4);
  endtask
endclass

class rpa_test_perf_mult extends rpa_test_perf;
  function new(rpa_tb_env env);
    super.new(env);
  endfunction

  task run();
    real port_busy;
    real score_busy;
    setup();
    measure(builder.attention("perf_mult_d128_g8", 0, OpNorm, Fp8, 128, 8, 0, 4096), port_busy,
            score_busy);
    env.target("perf_mult_d128_g8", score_busy, 0.90);
    measure(builder.attention("perf_mult_d64_g8", 0, OpNorm, Fp8, 64, 8, 0, 4096), port_busy,
            score_busy);
    finish_checks(2);
  endtask
endclass
