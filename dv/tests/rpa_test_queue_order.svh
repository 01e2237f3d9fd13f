class rpa_test_queue_order extends rpa_tb_test;
  rpa_tb_apb_driver apb;
  bit watch_stop;

  function new(rpa_tb_env env);
    super.new(env);
    apb = env.apb[0];
  endfunction

  // Only the error interrupt is enabled, so irq rises when the first bad
  // descriptor completes. By then the long job must have every output
  // byte written and every write burst answered.
  task automatic watch_irq(rpa_tb_job long_job, rpa_tb_job bad);
    while (apb.vif.irq !== 1'b1 && !watch_stop) apb.cycles(1);
    if (apb.vif.irq !== 1'b1) begin
      tb_error("irq never rose for the descriptor errors");
      return;
    end
    tb_note($sformatf("irq rose %0d cycles after the doorbell of %s", cycle_count - bad.doorbell_cycle,
                      bad.name));
    if (tb_job_writes_done(long_job.model_id) == 0)
      tb_error($sformatf("%s: irq of a descriptor error before the write responses of %s",
                         bad.describe(), long_job.describe()));
  endtask

  // Each poll reads IRQ_STATUS, then the bad job, then the long job. If the
  // long job is not done at its read, it was not done at the earlier reads
  // either, so nothing behind it may have completed by then.
  task automatic poll_order(rpa_tb_job long_job, rpa_tb_job bad, output int waiting_polls);
    bit [31:0] irq_status;
    bit [31:0] bad_status;
    bit [31:0] long_status;
    longint start = cycle_count;
    waiting_polls = 0;
    do begin
      apb.read_ok(AddrIrqStatus, irq_status);
      apb.read_ok(AddrJobStatus + 12'(4 * bad.slot), bad_status);
      apb.read_ok(AddrJobStatus + 12'(4 * long_job.slot), long_status);
      if (long_status[1:0] != 2'd3) begin
        waiting_polls++;
        if (irq_status != 0)
          tb_error($sformatf("IRQ_STATUS 0x%08h while %s is not done", irq_status,
                             long_job.describe()));
        if (bad_status[1:0] != 2'd1)
          tb_error($sformatf("%s in state %0d while %s is not done", bad.describe(),
                             bad_status[1:0], long_job.describe()));
      end
      if (cycle_count - start > 400_000) begin
        tb_error($sformatf("%s not done after 400000 cycles", bad.describe()));
        break;
      end
      apb.cycles(64);
    end while (bad_status[1:0] != 2'd3);
  endtask

  task run();
    rpa_tb_job long_job;
    rpa_tb_job bad_op;
    rpa_tb_job bad_addr;
    rpa_tb_job after;
    rpa_tb_job jobs[$];
    int waiting_polls;

    watchdog_cycles = 1_000_000;
    power_on();
    env.quiet_port(0);
    apb.write_ok(AddrIrqEnable, 32'h2);

    long_job = builder.attention("long_4096", 0, OpNorm, Fp8, 128, 1, 0, 4096);
    bad_op = builder.attention("bad_op_behind_long", 0, OpNorm, Fp8, 64, 2, 0, 30);
    bad_op.regs[REG_CFG][1:0] = 2'd3;
    bad_addr = builder.attention("bad_q_addr_behind_long", 0, OpPartial, Bf16, 64, 2, 0, 30);
    bad_addr.regs[REG_Q_LO] = bad_addr.regs[REG_Q_LO] + 32'h40;
    after = builder.attention("good_behind_bad", 0, OpNorm, Fp8, 64, 2, 0, 30);
    jobs = '{long_job, bad_op, bad_addr, after};
    foreach (jobs[i]) begin
      jobs[i].regs[REG_CFG][24] = 1'b1;
      board.submit(jobs[i]);
    end

    fork
      watch_irq(long_job, bad_op);
      begin
        poll_order(long_job, bad_op, waiting_polls);
        apb.cycles(8);
        watch_stop = 1'b1;
      end
    join
    if (waiting_polls < 10)
      tb_error($sformatf("the bad descriptor waited only %0d polls behind the long job",
                         waiting_polls));

    board.drain(0);
    expect_error(long_job, 0);
    expect_error(bad_op, 1);
    expect_error(bad_addr, 1);
    expect_error(after, 0);
    apb.expect_read(AddrIrqStatus, 32'h3, "IRQ_STATUS after a good and a failed job");
    finish_checks(jobs.size());
  endtask
endclass
