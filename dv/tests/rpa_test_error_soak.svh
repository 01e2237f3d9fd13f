class rpa_test_error_soak extends rpa_error_point_base;
  rpa_tb_job soak_jobs[$];
  int expected_error[$];
  bit [1:0] irq_expected[NumCopies];

  function new(rpa_tb_env env);
    super.new(env);
  endfunction

  function automatic rpa_tb_job random_attention(string name, int copy);
    int op = chance(30) ? OpPartial : OpNorm;
    int fmt = rand_range(Fp8, Bf16);
    int head_dim = chance(50) ? 64 : 128;
    int heads = rand_range(1, 8);
    int unsigned first = chance(20) ? rand_range(900, 1100) : rand_range(0, 60);
    int unsigned tokens = rand_range(1, 110);
    int unsigned window = chance(20) ? first + rand_range(0, tokens) : 0;
    rpa_tb_job job;
    builder.duplicate_page = chance(20);
    job = builder.attention(name, copy, op, fmt, head_dim, heads, first, first + tokens, window);
    builder.duplicate_page = 1'b0;
    job.dump_json = op == OpNorm;
    return job;
  endfunction

  function automatic rpa_tb_job random_job(string name, int copy);
    if (chance(15)) return record_merge(name, copy, chance(50) ? 64 : 128, rand_range(1, 8),
                                        rand_range(1, 16));
    return random_attention(name, copy);
  endfunction

  // A read fault on a random burst of a kind the job reads
  function automatic bit random_read_error(rpa_tb_job job);
    int kinds[$];
    int list[$];
    int kind;
    int index;
    int beats;
    if (job.op() == 2) kinds = '{KindHeader, KindBody};
    else kinds = '{KindTable, KindQuery, KindKey, KindValue};
    kinds.shuffle();
    foreach (kinds[i]) begin
      kind_bursts(job, kinds[i], list);
      if (list.size() > 0) begin
        kind = kinds[i];
        break;
      end
    end
    if (list.size() == 0) return 1'b0;
    index = list[rand_range(0, list.size() - 1)];
    beats = tb_job_burst_beats(job.model_id, kind_category(kind), index);
    job.read_inject_category = kind_category(kind);
    job.read_inject_index = index;
    job.read_inject_beat = chance(30) ? -1 : rand_range(0, beats - 1);
    job.read_inject_resp = chance(50) ? RespSlverr : RespDecerr;
    job.read_inject_later = chance(15);
    return 1'b1;
  endfunction

  task automatic submit_random(int copy, int index);
    rpa_tb_job job = random_job($sformatf("soak_%0d_%0d", copy, index), copy);
    int roll = rand_range(0, 99);
    int error = 0;
    job.regs[REG_CFG][24] = chance(30);
    if (roll >= 50 && roll < 62) begin
      error = 3;
      if (chance(50)) job.write_inject_last = 1'b1;
      else job.write_inject_index = chance(70) ? 0 : 1;
      job.write_inject_resp = chance(50) ? RespSlverr : RespDecerr;
    end
    if (roll >= 62 && roll < 67) begin
      error = 1;
      if (chance(50)) job.regs[REG_CFG][1:0] = 2'd3;
      else job.regs[REG_CFG][19:16] = 4'd0;
    end
    board.prepare(job);
    if (roll < 35 && random_read_error(job)) error = 2;

    // A second write burst exists only from 257 output bytes on.
    if (error == 3 && job.write_inject_index == 1 && job.out_bytes() + job.get_addr(REG_OUT_LO) % 256 <= 256)
      job.write_inject_index = 0;
    ring(job);
    tb_note($sformatf("rung %s as model job %0d: error %0d, read fault kind %0d burst %0d beat %0d%s, write fault %0d%s",
                      job.describe(), job.model_id, error, job.read_inject_category,
                      job.read_inject_index, job.read_inject_beat,
                      job.read_inject_later ? " and later" : "", job.write_inject_index,
                      job.write_inject_last ? " last" : ""));
    soak_jobs.push_back(job);
    expected_error.push_back(error);
    if (job.regs[REG_CFG][24]) irq_expected[copy][error == 0 ? 0 : 1] = 1'b1;
  endtask

  task run();
    int jobs = 40;  // per copy, +SOAK_JOBS=N for a longer run
    int depth;
    void'($value$plusargs("SOAK_JOBS=%d", jobs));
    watchdog_cycles = 40_000 + 2_000 * longint'(jobs);
    board.job_timeout = 40_000;
    power_on();
    for (int copy = 0; copy < NumCopies; copy++) begin
      env.busy_port(copy);
      env.apb[copy].write_ok(AddrIrqEnable, 32'h3);
      phase_begin(copy);
    end

    // keep 6 to 16 jobs queued on each copy
    depth = rand_range(6, QueueDepth);
    tb_note($sformatf("queue depth %0d", depth));
    for (int index = 0; index < jobs; index++)
      for (int copy = 0; copy < NumCopies; copy++) begin
        while (board.pending[copy].size() >= depth) board.complete_oldest(copy);
        submit_random(copy, index);
      end
    fork
      board.drain(0);
      board.drain(1);
    join

    foreach (soak_jobs[i]) expect_error(soak_jobs[i], expected_error[i]);
    for (int copy = 0; copy < NumCopies; copy++) begin
      env.quiet_port(copy);
      expect_irq_status(copy, 32'(irq_expected[copy]), "IRQ_STATUS after the soak");
      if (env.apb[copy].vif.irq !== (irq_expected[copy] != 0))
        tb_error($sformatf("copy %0d: irq %0d after the soak", copy, env.apb[copy].vif.irq));
      phase_end(copy, "soak");
    end
    finish_checks(count);
  endtask
endclass
