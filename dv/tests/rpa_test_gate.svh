// Runs on copy 0 alone, because the netlist build of the testbench has one
// engine and copy 1 never answers on APB.
class rpa_test_gate extends rpa_tb_test;
  int count;
  longint step_start;

  function new(rpa_tb_env env);
    super.new(env);
  endfunction

  function automatic void step_done(string name);
    tb_note($sformatf("step %s: %0d cycles", name, cycle_count - step_start));
    step_start = cycle_count;
  endfunction

  // NORMALIZED JOBS
  task automatic fp8_job();
    rpa_tb_job job = builder.attention("gate_fp8_d128_g8", 0, OpNorm, Fp8, 128, 8, 5, 45);
    job.dump_json = 1'b1;
    env.run_job(job);
    expect_error(job, 0);
    count++;
  endtask

  // Tokens 3 to 70 end in the middle of page 4, and the window from token 21
  // starts in the middle of page 1. G = 5 at d = 64 ends the output on a half
  // burst.
  task automatic bf16_job();
    rpa_tb_job job = builder.attention("gate_bf16_d64_g5", 0, OpNorm, Bf16, 64, 5, 3, 71, 21);
    job.dump_json = 1'b1;
    env.run_job(job);
    expect_error(job, 0);
    count++;
  endtask

  // SPLIT AND MERGE
  // Both partial jobs and the merge are queued together, so the merge reads
  // records that the jobs ahead of it on the same engine write. The cut at
  // token 50 lies inside page 3, which both halves read.
  task automatic split_merge();
    rpa_tb_job whole = builder.attention("gate_split", 0, OpNorm, Bf16, 128, 3, 7, 90);
    rpa_tb_job jobs[$];
    int unsigned bounds[3] = '{7, 50, 90};
    int unsigned stride;
    longint records = builder.alloc_records(2, 128, 3, stride);
    rpa_tb_job merge;

    for (int i = 0; i < 2; i++) begin
      rpa_tb_job half = whole.clone($sformatf("gate_split_half%0d", i));
      half.regs[REG_CFG][1:0]  = 2'(OpPartial);
      half.regs[REG_TOK_BEGIN] = bounds[i];
      half.regs[REG_TOK_END]   = bounds[i+1];
      half.set_addr(REG_OUT_LO, records + longint'(i) * stride);
      jobs.push_back(half);
    end
    merge = builder.merge("gate_merge", 0, 128, 3, records, 2, stride);
    jobs.push_back(merge);
    run_all(jobs);
    foreach (jobs[i]) expect_error(jobs[i], 0);
    count += jobs.size();

    // The merged output is also held against the float64 attention of the
    // whole range.
    if (status_error(merge) == 0 && json_path != "")
      tb_json_dump(json_path, merge.name, whole.packed_regs(), merge.get_addr(REG_OUT_LO));
  endtask

  // READ ERROR
  // The clean job is queued behind the failing one, so it starts while
  // reads of the failed job may still be in flight.
  task automatic read_error();
    rpa_tb_job failed = builder.attention("gate_key_error", 0, OpNorm, Fp8, 128, 2, 0, 80);
    rpa_tb_job clean = builder.attention("gate_after_error", 0, OpNorm, Bf16, 64, 3, 10, 60);
    int bursts;
    int index;

    board.prepare(failed);
    bursts = tb_job_burst_count(failed.model_id, CatKv);
    index  = bursts / 2;
    while (index < bursts - 1 && !key_burst(failed, index)) index++;
    if (bursts == 0 || !key_burst(failed, index))
      tb_error($sformatf("%s: no key burst to fail", failed.describe()));
    failed.read_inject_category = CatKv;
    failed.read_inject_index = index;
    failed.read_inject_resp = RespSlverr;
    board.ring(failed);
    clean.dump_json = 1'b1;
    board.submit(clean);
    board.drain(0);
    tb_note($sformatf("%s: SLVERR on key burst %0d of %0d KV bursts", failed.name, index, bursts));
    expect_error(failed, 2);
    expect_error(clean, 0);
    count += 2;
  endtask

  task run();
    watchdog_cycles = 200_000;
    env.reset_copy(0, 10);
    env.apb[0].expect_read(AddrId, IdValue, "ID");
    env.busy_port(0);
    step_start = cycle_count;

    fp8_job();
    step_done("fp8");
    bf16_job();
    step_done("bf16");
    split_merge();
    step_done("split_merge");
    read_error();
    step_done("read_error");
    finish_checks(count);
  endtask
endclass
