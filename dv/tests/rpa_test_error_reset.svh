localparam int NoRelease = -2;  // reset with no B response placed around it

class rpa_test_error_reset extends rpa_error_point_base;
  string cases[$];

  function new(rpa_tb_env env, string cases[$]);
    super.new(env);
    this.cases = cases;
  endfunction

  // HELPERS
  function automatic apb_transfer_t transfer(bit write, bit [11:0] addr, bit [31:0] wdata = 0);
    apb_transfer_t t;
    t.write = write;
    t.addr = addr;
    t.wdata = wdata;
    t.strb = write ? 4'b1111 : 4'b0000;
    return t;
  endfunction

  function automatic void expect_transfer(apb_transfer_t t, bit [31:0] data, string what);
    if (t.slverr) tb_error($sformatf("%s: access to 0x%03h got PSLVERR", what, t.addr));
    if (!t.write && t.rdata !== data)
      tb_error($sformatf("%s: read of 0x%03h returned 0x%08h, expected 0x%08h", what, t.addr,
                         t.rdata, data));
  endfunction

  task automatic wait_done(rpa_tb_job job, longint limit, output bit [31:0] status);
    longint start = cycle_count;
    do begin
      env.apb[job.copy].read_ok(AddrJobStatus + 12'(4 * job.slot), status);
      if (status[1:0] == 2'd3) return;
      env.apb[job.copy].cycles(16);
    end while (cycle_count - start < limit);
    tb_error($sformatf("%s: not done after %0d cycles (status 0x%08h)", job.describe(), limit,
                       status));
  endtask

  // A long clean job on the other copy, which must be reading when this
  // copy is reset and must finish as if nothing had happened. Its counters
  // are cleared first, so they must match its own job exactly.
  task automatic start_other(int copy, string name, output rpa_tb_job job);
    job = builder.attention({name, "_other_copy"}, copy, OpNorm, Fp8, 128, 4, 0, 1600);
    job.regs[REG_CFG][24] = 1'b1;
    job.dump_json = 1'b1;
    env.apb[copy].write_ok(AddrIrqEnable, 32'h1);
    phase_begin(copy);
    add(job);
  endtask

  task automatic finish_other(rpa_tb_job job);
    board.drain(job.copy);
    expect_error(job, 0);
    expect_irq_status(job.copy, 32'h1, {job.name, ": IRQ_STATUS"});
    if (env.apb[job.copy].vif.irq !== 1'b1)
      tb_error($sformatf("%s: irq low after its completion", job.describe()));
    clear_irq(job.copy);
    phase_end(job.copy, job.name);
  endtask

  function automatic void expect_other_busy(rpa_tb_job job, string what);
    int outstanding = tb_job_reads_outstanding(job.model_id);
    if (outstanding <= 0)
      tb_error($sformatf("%s: %s has no read in flight at the reset", what, job.name));
  endfunction

  // RESET VALUES
  task automatic expect_reset_values(int copy, bit [31:0] irq_enable, string what);
    rpa_tb_apb_driver apb = env.apb[copy];
    apb.expect_read(AddrQueue, 32'h0, {"QUEUE after ", what});
    apb.expect_read(AddrIrqStatus, 32'h0, {"IRQ_STATUS after ", what});
    apb.expect_read(AddrIrqEnable, irq_enable, {"IRQ_ENABLE after ", what});
    apb.expect_read(AddrRefused, 32'h0, {"REFUSED after ", what});
    apb.expect_read(AddrCntCycles, 32'h0, {"CNT_CYCLES after ", what});
    apb.expect_read(AddrCntRbeats, 32'h0, {"CNT_RBEATS after ", what});
    apb.expect_read(AddrCntScore, 32'h0, {"CNT_SCORE after ", what});
    for (int i = 0; i < QueueDepth; i++)
      apb.expect_read(AddrJobStatus + 12'(4 * i), 32'h0, $sformatf("JOB_STATUS[%0d] after %s", i,
                                                                   what));
    for (int i = 0; i < NumDescRegs; i++)
      apb.expect_read(AddrDesc + 12'(4 * i), 32'h0, $sformatf("staging register %0d after %s", i,
                                                              what));
    if (apb.vif.irq !== 1'b0) tb_error($sformatf("copy %0d: irq high after %s", copy, what));
  endtask

  // RESET WITH AN ACCESS IN THE FIRST CYCLE AFTER IT
  // The call must come at a negative edge. b_release places the one write
  // response that B holds: -1 hands it over at the edge before the first
  // reset edge, 0 shows it at that edge, 1 releases it for the edge after.
  task automatic reset_copy(int copy, int hold, bit enable_first, int slot, string what,
                            int b_release = NoRelease);
    rpa_tb_apb_driver apb = env.apb[copy];
    virtual rpa_tb_port_cfg_if port = env.port[copy];
    apb_transfer_t chain[$];
    bit [31:0] irq_enable = enable_first ? 32'h3 : 32'h0;
    longint port_driven = port.reset_driven;
    longint apb_driven = apb.vif.reset_driven;
    longint regs_set = apb.vif.reset_regs;
    int b_before = port.b_cycles.size();

    chain.push_back(enable_first ? transfer(1'b1, AddrIrqEnable, 32'h3) : transfer(1'b0, AddrId));
    chain.push_back(transfer(1'b0, AddrIrqStatus));
    chain.push_back(transfer(1'b0, AddrQueue));
    chain.push_back(transfer(1'b0, AddrJobStatus + 12'(4 * slot)));
    chain.push_back(transfer(1'b0, AddrCntRbeats));
    chain.push_back(transfer(1'b0, AddrIrqEnable));

    case (b_release)
      -1: begin
        port.b_credit = 1;
        apb.cycles(1);
        apb.chain(chain, hold);
      end
      0: begin
        port.b_credit = 1;
        apb.chain(chain, hold);
      end
      1:
      fork
        apb.chain(chain, hold);
        begin
          apb.cycles(1);
          port.b_credit = 1;
        end
      join
      default: apb.chain(chain, hold);
    endcase
    board.forget_copy(copy);
    port.b_credit = -1;
    port.hold_read_ids = '0;

    // placement of the held response
    if (b_release != NoRelease) begin
      longint last_b = port.b_cycles.size() > b_before ? port.b_cycles[$] : -1;
      bit taken_before = last_b == port.reset_edge - 1;
      tb_note($sformatf("%s: reset edge %0d, last B at %0d, bvalid at the reset edge %0d", what,
                        port.reset_edge, last_b, port.bvalid_at_reset));
      if (taken_before != (b_release == -1) || port.bvalid_at_reset != (b_release == 0))
        tb_error($sformatf("%s: held B response not placed at offset %0d from the reset", what,
                           b_release));
    end

    expect_transfer(chain[0], IdValue, {what, ": first access after reset"});
    expect_transfer(chain[1], 32'h0, {what, ": IRQ_STATUS right after reset"});
    expect_transfer(chain[2], 32'h0, {what, ": QUEUE right after reset"});
    expect_transfer(chain[3], 32'h0, {what, ": JOB_STATUS of the lost job right after reset"});
    expect_transfer(chain[4], 32'h0, {what, ": CNT_RBEATS right after reset"});
    expect_transfer(chain[5], irq_enable, {what, ": IRQ_ENABLE right after reset"});
    if (port.reset_driven != port_driven)
      tb_error($sformatf("%s: an AXI valid or ready of copy %0d high during reset", what, copy));
    if (apb.vif.reset_driven != apb_driven)
      tb_error($sformatf("%s: pready or irq of copy %0d high during reset", what, copy));
    if (apb.vif.reset_regs != regs_set)
      tb_error($sformatf("%s: prdata or pslverr of copy %0d set after a reset edge", what, copy));
    expect_reset_values(copy, irq_enable, what);
  endtask

  // JOBS AFTER RESET
  // The counters start from the reset, so CNT_RBEATS and CNT_SCORE must
  // match this phase exactly.
  task automatic jobs_after_reset(int copy, rpa_tb_job shape, string what);
    rpa_tb_job first = follower(shape, {what, "_after"});
    rpa_tb_job second = builder.attention({what, "_after_partial"}, copy, OpPartial, Bf16, 64, 3,
                                          5, 70);
    phase_jobs[copy].delete();
    phase_beats[copy] = env.port[copy].r_beats;
    phase_start[copy] = cycle_count;
    env.apb[copy].write_ok(AddrIrqEnable, 32'h3);
    first.regs[REG_CFG][24] = 1'b1;
    add(first);
    if (first.slot != 0)
      tb_error($sformatf("%s: first job after reset took entry %0d", what, first.slot));
    add(second);
    board.drain(copy);
    expect_error(first, 0);
    expect_error(second, 0);
    expect_irq_status(copy, 32'h1, {what, ": IRQ_STATUS after the jobs"});
    if (env.apb[copy].vif.irq !== 1'b1) tb_error($sformatf("%s: irq low after the jobs", what));
    clear_irq(copy);
    wait_irq(copy, 1'b0, 4);
    phase_end(copy, {what, " after reset"});
  endtask

  // READ ERROR PENDING IN THE REORDER BUFFER
  // Once the error burst is taken, R is held for every other ID. Bursts
  // issued before it then stay open, so its beats are in the engine but
  // cannot have been used when the reset falls.
  task automatic read_pending(string name, int copy, int kind, int resp, int beat_where,
                              int hold);
    rpa_tb_apb_driver apb = env.apb[copy];
    virtual rpa_tb_port_cfg_if port = env.port[copy];
    rpa_tb_job failed = builder.attention(name, copy, OpNorm, Bf16, 128, 2, 0, 400);
    rpa_tb_job behind = builder.attention({name, "_behind"}, copy, OpPartial, Fp8, 64, 3, 0, 90);
    rpa_tb_job other;
    longint errors_before = port.error_ars;
    longint start;
    bit [31:0] status;

    start_other(1 - copy, name, other);
    apb.write_ok(AddrIrqEnable, 32'h3);
    failed.regs[REG_CFG][24] = 1'b1;
    board.prepare(failed);
    place_read_error(failed, kind, AtMiddle, beat_where < 0 ? AtFirst : beat_where, resp);
    if (beat_where < 0) failed.read_inject_beat = -1;
    board.ring(failed);
    board.submit(behind);
    start = cycle_count;

    while (port.error_ars == errors_before && cycle_count - start < 200_000) apb.cycles(1);
    if (port.error_ars == errors_before) tb_error($sformatf("%s: error burst never issued", name));
    port.hold_read_ids = ~(8'(1) << port.error_ar_id);
    start = cycle_count;
    while (port.error_burst_open && cycle_count - start < 20_000) apb.cycles(1);
    if (port.error_burst_open) tb_error($sformatf("%s: error burst never delivered", name));
    apb.cycles(rand_range(0, 24));

    apb.read_ok(AddrJobStatus + 12'(4 * failed.slot), status);
    if (status[1:0] == 2'd0 || status[1:0] == 2'd3)
      tb_error($sformatf("%s: state %0d with its earlier bursts still open", failed.describe(),
                         status[1:0]));
    expect_irq_status(copy, 32'h0, {name, ": IRQ_STATUS before the reset"});
    if (apb.vif.irq !== 1'b0) tb_error($sformatf("%s: irq high before the reset", name));
    tb_note($sformatf("%s: %s on burst %0d (id %0d) delivered, %0d earlier and %0d later bursts open",
                      name, resp == RespSlverr ? "SLVERR" : "DECERR", failed.read_inject_index,
                      port.error_ar_id, port.reads_before_error, port.reads_after_error));
    if (port.reads_before_error == 0)
      tb_error($sformatf("%s: no earlier burst open, the error data could have been used", name));
    if (port.reads_after_error == 0) tb_error($sformatf("%s: no later burst outstanding", name));
    expect_other_busy(other, name);

    reset_copy(copy, hold, 1'b0, failed.slot, name);
    jobs_after_reset(copy, failed, name);
    finish_other(other);
  endtask

  task automatic read_cases();
    read_pending("pending_key_slverr", 0, KindKey, RespSlverr, -1, 1);
    read_pending("pending_value_decerr", 0, KindValue, RespDecerr, AtLast, rand_range(2, 6));
    read_pending("pending_key_decerr_copy1", 1, KindKey, RespDecerr, AtFirst, 3);
  endtask

  // WRITE ERROR AT THE RESET
  // B is held from the start. With the error on the first burst it heads
  // the held responses, and with the error on the last burst the others
  // are let through while the job still writes.
  task automatic write_at_reset(string name, int copy, bit last, int offset);
    rpa_tb_apb_driver apb = env.apb[copy];
    virtual rpa_tb_port_cfg_if port = env.port[copy];
    rpa_tb_job failed = last ? builder.attention(name, copy, OpPartial, Bf16, 64, 3, 0, 50) :
        builder.attention(name, copy, OpNorm, Fp8, 128, 8, 0, 45);
    rpa_tb_job other;
    longint start = cycle_count;
    bit ready = 1'b0;

    start_other(1 - copy, name, other);
    port.log_events = 1'b1;
    apb.write_ok(AddrIrqEnable, 32'h3);
    failed.regs[REG_CFG][24] = 1'b1;
    failed.write_inject_resp = RespSlverr;
    if (last) failed.write_inject_last = 1'b1;
    else failed.write_inject_index = 0;
    port.b_credit = 0;
    board.submit(failed);

    while (!ready && cycle_count - start < 100_000) begin
      apb.cycles(1);
      if (last) begin
        if (tb_job_written_bytes(failed.model_id) < failed.out_bytes()) port.b_credit = port.b_queued;
        else ready = port.b_credit == 0 && port.b_queued == 1 && !port.w_in_burst;
      end else ready = port.b_queued >= 1;
    end
    if (!ready) tb_error($sformatf("%s: the error response never came up on B", name));
    apb.cycles(rand_range(0, 8));
    if (port.b_queued < 1 || port.b_credit != 0)
      tb_error($sformatf("%s: %0d responses queued with credit %0d before the reset", name,
                         port.b_queued, port.b_credit));
    tb_note($sformatf("%s: %0d write bursts open, %0d responses held, B placed at %0d", name,
                      port.writes_outstanding, port.b_queued, offset));
    expect_other_busy(other, name);

    reset_copy(copy, rand_range(1, 4), 1'b0, failed.slot, name, offset);
    port.log_events = 1'b0;
    jobs_after_reset(copy, failed, name);
    finish_other(other);
  endtask

  function automatic string offset_name(int offset);
    case (offset)
      -1: return "before";
      0: return "at";
      default: return "after";
    endcase
  endfunction

  task automatic write_cases();
    for (int offset = -1; offset <= 1; offset++) begin
      write_at_reset({"b_first_", offset_name(offset)}, 0, 1'b0, offset);
      write_at_reset({"b_last_", offset_name(offset)}, offset == 0 ? 1 : 0, 1'b1, offset);
    end
  endtask

  // RESET WITH THE ERROR INTERRUPT RAISED
  task automatic irq_read_error(string name, int copy);
    rpa_tb_apb_driver apb = env.apb[copy];
    rpa_tb_job failed = builder.attention(name, copy, OpNorm, Fp8, 128, 2, 0, 80);
    rpa_tb_job running = builder.attention({name, "_running"}, copy, OpNorm, Bf16, 128, 4, 0, 600);
    rpa_tb_job other;
    bit [31:0] status;

    start_other(1 - copy, name, other);
    apb.write_ok(AddrIrqEnable, 32'h3);
    failed.regs[REG_CFG][24] = 1'b1;
    board.prepare(failed);
    place_read_error(failed, KindKey, AtMiddle, AtFirst, RespSlverr);
    board.ring(failed);
    board.submit(running);
    wait_irq(copy, 1'b1, 200_000);
    apb.expect_read(AddrJobStatus + 12'(4 * failed.slot), 32'h23, {name, ": JOB_STATUS"});
    expect_irq_status(copy, 32'h2, {name, ": IRQ_STATUS before the reset"});
    apb.cycles(rand_range(0, 200));
    apb.read_ok(AddrJobStatus + 12'(4 * running.slot), status);
    if (status[1:0] == 2'd3 || tb_job_reads_outstanding(running.model_id) <= 0)
      tb_error($sformatf("%s: not reading at the reset (status 0x%08h)", running.describe(),
                         status));
    if (apb.vif.irq !== 1'b1) tb_error($sformatf("%s: irq low before the reset", name));
    expect_other_busy(other, name);

    reset_copy(copy, rand_range(1, 5), 1'b1, failed.slot, name);
    if (apb.vif.irq !== 1'b0) tb_error($sformatf("%s: irq high with IRQ_ENABLE set after reset", name));
    jobs_after_reset(copy, failed, name);
    finish_other(other);
  endtask

  // Copy 0 holds a done interrupt of its own, which must stay raised
  // through the reset of copy 1 and its error interrupt.
  task automatic irq_write_error_copy1();
    string name = "irq_write_error_copy1";
    rpa_tb_job good = builder.attention({name, "_good"}, 0, OpNorm, Bf16, 64, 2, 0, 30);
    rpa_tb_job running = builder.attention({name, "_running"}, 0, OpNorm, Fp8, 128, 4, 0, 1600);
    rpa_tb_job failed = builder.attention(name, 1, OpPartial, Fp8, 64, 4, 0, 40);
    int nan;
    int low_cycles = 0;
    bit stop = 1'b0;

    env.apb[0].write_ok(AddrIrqEnable, 32'h1);
    phase_begin(0);
    good.regs[REG_CFG][24] = 1'b1;
    add(good);
    add(running);
    wait_irq(0, 1'b1, 100_000);
    expect_irq_status(0, 32'h1, {name, ": copy 0 IRQ_STATUS"});

    env.apb[1].write_ok(AddrIrqEnable, 32'h2);
    failed.regs[REG_CFG][24] = 1'b1;
    failed.write_inject_index = 0;
    failed.write_inject_resp = RespSlverr;
    board.submit(failed);
    wait_irq(1, 1'b1, 100_000);
    expect_irq_status(1, 32'h2, {name, ": IRQ_STATUS before the reset"});
    void'(tb_job_evaluate(failed.model_id, nan));
    env.apb[1].expect_read(AddrJobStatus + 12'(4 * failed.slot), 32'h33 | (32'(nan) << 8),
                           {name, ": JOB_STATUS"});
    if (tb_job_reads_outstanding(running.model_id) <= 0)
      tb_error($sformatf("%s: copy 0 not reading at the reset", name));

    fork
      while (!stop) begin
        env.apb[0].cycles(1);
        if (env.apb[0].vif.irq !== 1'b1) low_cycles++;
      end
      begin
        env.apb[1].cycles(rand_range(1, 30));
        reset_copy(1, 2, 1'b0, failed.slot, name);
        stop = 1'b1;
      end
    join
    if (low_cycles != 0)
      tb_error($sformatf("%s: copy 0 irq low for %0d cycles around the reset of copy 1", name,
                         low_cycles));
    expect_irq_status(0, 32'h1, {name, ": copy 0 IRQ_STATUS after the reset of copy 1"});
    jobs_after_reset(1, failed, name);
    board.drain(0);
    expect_error(good, 0);
    expect_error(running, 0);
    clear_irq(0);
    phase_end(0, {name, " copy 0"});
  endtask

  task automatic irq_cases();
    irq_read_error("irq_read_error", 0);
    irq_write_error_copy1();
    irq_read_error("irq_read_error_copy1", 1);
  endtask

  // DESCRIPTOR ERROR, THEN RESET
  // With next_wait -1 no job follows before the reset. Otherwise the next
  // job is rung, and the reset falls next_wait cycles after its doorbell,
  // or once it has issued a read for next_wait 1000.
  task automatic descriptor_case(string name, int copy, int next_wait);
    rpa_tb_apb_driver apb = env.apb[copy];
    virtual rpa_tb_port_cfg_if port = env.port[copy];
    rpa_tb_job bad = builder.attention(name, copy, OpNorm, Bf16, 64, 2, 0, 40);
    rpa_tb_job next = builder.attention({name, "_next"}, copy, OpNorm, Fp8, 128, 4, 0, 300);
    rpa_tb_job other;
    bit [31:0] status;
    int ars;
    longint aws;

    start_other(1 - copy, name, other);
    apb.write_ok(AddrIrqEnable, 32'h3);
    bad.regs[REG_CFG][15:8] = 8'd96;
    bad.regs[REG_CFG][24] = 1'b1;
    board.submit(bad);
    wait_done(bad, 10_000, status);
    if (status != 32'h13)
      tb_error($sformatf("%s: JOB_STATUS 0x%08h, expected 0x00000013", bad.describe(), status));
    expect_irq_status(copy, 32'h2, {name, ": IRQ_STATUS before the reset"});
    if (apb.vif.irq !== 1'b1) tb_error($sformatf("%s: irq low before the reset", name));

    if (next_wait >= 0) begin
      board.check_queue_reg = 1'b0;
      board.submit(next);
      board.check_queue_reg = 1'b1;
      if (next_wait == 1000) begin
        while (tb_job_reads_issued(next.model_id) == 0 && cycle_count - next.doorbell_cycle < 20_000)
          apb.cycles(1);
        if (tb_job_reads_issued(next.model_id) == 0)
          tb_error($sformatf("%s: no read before the reset", next.describe()));
      end else apb.cycles(next_wait);
    end else board.check_queue(copy);
    expect_other_busy(other, name);

    port.log_events = 1'b1;
    reset_copy(copy, rand_range(1, 4), next_wait == 0, next_wait >= 0 ? next.slot : bad.slot, name);

    // the lost job must not start
    ars = port.ar_cycles.size();
    aws = port.aw_bursts;
    apb.cycles(400);
    if (port.ar_cycles.size() != ars || port.aw_bursts != aws)
      tb_error($sformatf("%s: %0d reads and %0d writes after reset with the queue empty", name,
                         port.ar_cycles.size() - ars, port.aw_bursts - aws));
    port.log_events = 1'b0;
    jobs_after_reset(copy, next, name);
    finish_other(other);
  endtask

  task automatic descriptor_cases();
    descriptor_case("descriptor_then_reset", 0, -1);
    descriptor_case("descriptor_next_rung", 0, 0);
    descriptor_case("descriptor_next_reading", 0, 1000);
    descriptor_case("descriptor_next_queued_copy1", 1, rand_range(1, 6));
  endtask

  task run();
    watchdog_cycles = 1_500_000;
    board.job_timeout = 200_000;
    power_on();
    env.quiet_port(0);
    env.quiet_port(1);
    foreach (cases[i]) begin
      tb_note($sformatf("case %s", cases[i]));
      case (cases[i])
        "read": read_cases();
        "write": write_cases();
        "irq": irq_cases();
        "descriptor": descriptor_cases();
        default: tb_error($sformatf("unknown case %s", cases[i]));
      endcase
    end
    finish_checks(count);
  endtask
endclass
