class rpa_test_stale_staging extends rpa_tb_test;
  int count;

  function new(rpa_tb_env env);
    super.new(env);
  endfunction

  function automatic int nan_code(int fmt, int token);
    if (fmt == Bf16) return token % 2 == 0 ? 16'h7FC1 : 16'hFF81;
    return token % 2 == 0 ? 8'h7F : 8'hFF;
  endfunction

  // FIRST JOBS AFTER POWER-UP
  // Page 1 of each job has one attended row, so the rest of its staging
  // slot still holds the power-up contents of the RAM. Both copies start
  // from their own random state.
  task automatic power_up_jobs();
    rpa_tb_job jobs[$];
    jobs.push_back(builder.attention("power_up_fp8_d128", 0, OpNorm, Fp8, 128, 4, 0, 17));
    jobs.push_back(builder.attention("power_up_fp8_d64", 1, OpPartial, Fp8, 64, 8, 0, 17));
    jobs[0].dump_json = 1'b1;
    run_all(jobs);
    count += jobs.size();
  endtask

  // NaN LEFT BY AN EARLIER JOB
  // The first job fills every row of 16 pages with NaN values (and keys,
  // if asked), so every slot of the staging ring holds NaN. The second job
  // has the same page geometry and masked rows at the start or end of a
  // page, and its masked rows in memory hold NaN and infinity too.
  task automatic after_nan(string name, int fmt, int head_dim, int heads, bit nan_keys, int op,
                           int unsigned tok_begin, int unsigned tok_end,
                           int unsigned win_begin = 0);
    localparam int FillTokens = 256;
    rpa_tb_job jobs[$];
    rpa_tb_job fill = builder.attention({name, "_fill"}, 0, OpNorm, fmt, head_dim, heads, 0,
                                        FillTokens);
    rpa_tb_job job;
    for (int t = 0; t < FillTokens; t++) begin
      set_row(row_addr(fill, 1, t), fmt, head_dim, nan_code(fmt, t));
      if (nan_keys) set_row(row_addr(fill, 0, t), fmt, head_dim, nan_code(fmt, t + 1));
    end
    fill.dump_json = 1'b1;

    builder.masked_special_permille = 1000;
    job = builder.attention(name, 0, op, fmt, head_dim, heads, tok_begin, tok_end, win_begin);
    builder.masked_special_permille = 150;
    job.dump_json = op == OpNorm;

    jobs.push_back(fill);
    jobs.push_back(job);
    run_all(jobs);
    count += jobs.size();
    expect_error(fill, 0);
    expect_error(job, 0);
    if (status_error(job) == 0 && job.status[8])
      tb_error($sformatf("%s: NaN flag set by masked rows", job.describe()));
  endtask

  task run();
    watchdog_cycles = 1_000_000;
    power_on();
    env.quiet_port(0);
    env.quiet_port(1);
    power_up_jobs();

    after_nan("end_in_page_fp8_d128", Fp8, 128, 2, 1'b0, OpNorm, 0, 41);
    after_nan("window_in_page_fp8_d128", Fp8, 128, 3, 1'b1, OpPartial, 0, 50, 21);
    after_nan("begin_in_page_fp8_d64", Fp8, 64, 8, 1'b0, OpNorm, 3, 41);
    after_nan("window_in_page_fp8_d64", Fp8, 64, 3, 1'b1, OpPartial, 0, 50, 21);
    after_nan("end_in_page_bf16_d64", Bf16, 64, 4, 1'b0, OpNorm, 0, 41);
    after_nan("window_in_page_bf16_d64", Bf16, 64, 2, 1'b1, OpPartial, 0, 50, 21);
    after_nan("begin_in_page_bf16_d128", Bf16, 128, 1, 1'b0, OpNorm, 3, 41);
    after_nan("window_in_page_bf16_d128", Bf16, 128, 5, 1'b1, OpPartial, 0, 50, 21);

    // busy port, so the second job's reads overlap the first job's compute
    env.busy_port(0);
    after_nan("end_in_page_fp8_d128_busy", Fp8, 128, 8, 1'b0, OpNorm, 16, 39);
    finish_checks(count);
  endtask
endclass
