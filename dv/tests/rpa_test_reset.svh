class rpa_test_reset extends rpa_tb_test;
  int count;

  function new(rpa_tb_env env);
    super.new(env);
  endfunction

  task automatic expect_reset_values(int copy);
    rpa_tb_apb_driver apb = env.apb[copy];
    apb.expect_read(AddrQueue, 32'h0, "QUEUE after reset");
    apb.expect_read(AddrIrqStatus, 32'h0, "IRQ_STATUS after reset");
    apb.expect_read(AddrIrqEnable, 32'h0, "IRQ_ENABLE after reset");
    apb.expect_read(AddrRefused, 32'h0, "REFUSED after reset");
    apb.expect_read(AddrCntCycles, 32'h0, "CNT_CYCLES after reset");
    apb.expect_read(AddrCntRbeats, 32'h0, "CNT_RBEATS after reset");
    apb.expect_read(AddrCntScore, 32'h0, "CNT_SCORE after reset");
    for (int i = 0; i < QueueDepth; i++)
      apb.expect_read(AddrJobStatus + 12'(4 * i), 32'h0, $sformatf("JOB_STATUS[%0d] after reset", i
                      ));
  endtask

  task automatic wait_reads(int port, int count);
    int waited = 0;
    while (tb_port_outstanding(
        port
    ) < count && waited < 50_000) begin
      env.apb[port].cycles(1);
      waited++;
    end
    if (tb_port_outstanding(port) < count)
      tb_error($sformatf("port %0d never had %0d read bursts outstanding", port, count));
  endtask

  task automatic wait_writes(int port, int count);
    longint start = env.port[port].aw_bursts;
    int waited = 0;
    while (env.port[port].aw_bursts < start + count && waited < 50_000) begin
      env.apb[port].cycles(1);
      waited++;
    end
    if (env.port[port].aw_bursts < start + count)
      tb_error($sformatf("port %0d never took %0d write bursts", port, count));
  endtask

  // Copy 0 carries traffic of its own until it is reset, and must come back
  // clean. The access after each release starts in the first cycle that
  // rst_n is high.
  task automatic copy0();
    rpa_tb_apb_driver apb = env.apb[0];
    bit [31:0] data;
    bit slverr;
    int reads0;
    int reads1;

    // reset in the read phase
    board.submit(builder.attention("doomed_norm", 0, OpNorm, Bf16, 128, 8, 0, 300));
    board.submit(builder.attention("doomed_partial", 0, OpPartial, Fp8, 64, 4, 0, 200));
    wait_reads(0, 8);
    apb.cycles(rand_range(0, 400));
    reads0 = tb_port_outstanding(0);
    reads1 = tb_port_outstanding(1);
    tb_note($sformatf(
            "resetting copy 0 with %0d read bursts outstanding, copy 1 with %0d", reads0, reads1));
    if (reads1 == 0) tb_error("copy 1 has no read in flight when copy 0 is reset");
    apb.reset(6, 1'b1, 1'b0, AddrId, 32'h0, data, slverr);
    board.forget_copy(0);
    if (slverr || data != IdValue)
      tb_error($sformatf(
               "ID read in the first cycle after reset: PSLVERR %0d data 0x%08h", slverr, data));
    expect_reset_values(0);

    // reset in the write phase, with write responses held back
    env.port[0].b_delay_min = 200;
    env.port[0].b_delay_max = 300;
    board.submit(builder.attention("doomed_writing", 0, OpPartial, Bf16, 128, 8, 0, 40));
    wait_writes(0, 2);
    tb_note($sformatf("resetting copy 0 with %0d write bursts taken", env.port[0].aw_bursts));
    apb.reset(3, 1'b1, 1'b1, AddrIrqEnable, 32'h3, data, slverr);
    board.forget_copy(0);
    env.port[0].b_delay_min = 0;
    env.port[0].b_delay_max = 20;
    if (slverr) tb_error("IRQ_ENABLE write in the first cycle after reset got PSLVERR");
    apb.expect_read(AddrIrqEnable, 32'h3, "IRQ_ENABLE written in the first cycle after reset");
    apb.write_ok(AddrIrqEnable, 32'h0);
    apb.expect_read(AddrQueue, 32'h0, "QUEUE after a reset in the write phase");

    env.run_job(builder.attention("after_reset_norm", 0, OpNorm, Bf16, 128, 8, 0, 100));
    env.run_job(builder.attention("after_reset_partial", 0, OpPartial, Fp8, 64, 3, 9, 80));
    count += 2;
  endtask

  task automatic copy1();
    rpa_tb_job job = builder.attention("copy1_long", 1, OpNorm, Fp8, 128, 4, 0, 1500);
    board.submit(job);
    board.drain(1);
    count++;
  endtask

  task run();
    watchdog_cycles = 1_500_000;
    power_on();
    env.busy_port(0);
    env.quiet_port(1);
    env.port[1].b_delay_max = 20;
    fork
      copy0();
      copy1();
    join
    finish_checks(count);
  endtask
endclass
