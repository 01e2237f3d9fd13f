typedef struct {
  longint doorbell;
  longint access;  // first access-phase cycle of the timed access, -1 for none
  bit [31:0] rdata;
  bit slverr;
  longint irq_rise;  // cycles after the doorbell, -1 for none
  int irq_pulses;
  longint last_b;  // cycles after the doorbell
  bit [31:0] irq_status;
  bit irq_end;
} timed_run_t;

class rpa_test_rules extends rpa_tb_test;
  string cases[$];
  int count;
  rpa_tb_apb_driver apb;
  virtual rpa_tb_ctrl_if vif;
  virtual rpa_tb_port_cfg_if port;
  string summary[$];

  function new(rpa_tb_env env, string cases[$]);
    super.new(env);
    this.cases = cases;
    apb = env.apb[0];
    vif = env.apb[0].vif;
    port = env.port[0];
  endfunction

  // HELPERS
  function automatic rpa_tb_job record_merge(string name, int copy, int head_dim, int heads,
                                             int records);
    int unsigned stride;
    longint base = builder.alloc_records(records, head_dim, heads, stride);
    for (int i = 0; i < records; i++)
      builder.synth_record(base + longint'(i) * stride, head_dim, heads, 0);
    return builder.merge(name, copy, head_dim, heads, base, records, stride);
  endfunction

  function automatic apb_transfer_t transfer(bit write, bit [11:0] addr, bit [31:0] wdata = 0,
                                             bit [3:0] strb = 4'b1111);
    apb_transfer_t t;
    t.write = write;
    t.addr = addr;
    t.wdata = wdata;
    t.strb = write ? strb : 4'b0000;
    return t;
  endfunction

  function automatic void expect_transfer(apb_transfer_t t, bit slverr, string what,
                                          bit check_data = 0, bit [31:0] data = 0);
    if (t.slverr !== slverr)
      tb_error($sformatf("%s: %s of 0x%03h got PSLVERR %0d, expected %0d", what,
                         t.write ? "write" : "read", t.addr, t.slverr, slverr));
    if (check_data && t.rdata !== data)
      tb_error($sformatf("%s: read of 0x%03h returned 0x%08h, expected 0x%08h", what, t.addr,
                         t.rdata, data));
  endfunction

  function automatic bit [31:0] queue_value(int occupied, int oldest, int next);
    return 32'(occupied) | (32'(oldest) << 8) | (32'(next) << 16) | (32'(occupied == QueueDepth) << 24);
  endfunction

  function automatic void note(string text);
    summary.push_back(text);
    tb_note(text);
  endfunction

  function automatic longint last_access(bit [11:0] addr);
    for (int i = vif.access_cycles.size() - 1; i >= 0; i--)
      if (vif.access_addrs[i] == addr) return vif.access_cycles[i];
    return -1;
  endfunction

  // R beats the port took in cycles after first and before last
  function automatic longint beats_between(longint first, longint last);
    longint beats = 0;
    for (int i = port.r_beat_cycles.size() - 1; i >= 0; i--) begin
      if (port.r_beat_cycles[i] <= first) break;
      if (port.r_beat_cycles[i] < last) beats++;
    end
    return beats;
  endfunction

  function automatic bit beat_in(longint cycle);
    foreach (port.r_beat_cycles[i]) if (port.r_beat_cycles[i] == cycle) return 1'b1;
    return 1'b0;
  endfunction

  // first AR request after the given cycle for a read of the job other
  // than a block-table read
  function automatic longint first_read(rpa_tb_job job, longint after);
    bit wanted[longint];
    for (int category = CatQuery; category <= CatPartial; category++)
      for (int i = 0; i < tb_job_burst_count(job.model_id, category); i++)
        wanted[tb_job_burst_addr(job.model_id, category, i)] = 1'b1;
    foreach (port.ar_cycles[i])
      if (port.ar_cycles[i] > after && wanted.exists(port.ar_addrs[i])) return port.ar_cycles[i];
    return -1;
  endfunction

  function automatic longint last_response(longint until_cycle);
    for (int i = port.b_cycles.size() - 1; i >= 0; i--)
      if (port.b_cycles[i] < until_cycle) return port.b_cycles[i];
    return -1;
  endfunction

  task automatic wait_until(longint cycle);
    while (cycle_count < cycle) apb.cycles(1);
  endtask

  // The driver sets up in the cycle after the call, so the access phase
  // starts two cycles after the one in which it is called.
  task automatic access_at(longint first, bit write, bit [11:0] addr, bit [31:0] data,
                           output bit [31:0] rdata, output bit slverr, output longint seen);
    int index = vif.access_cycles.size();
    wait_until(first - 2);
    apb.access(write, addr, data, 4'b1111, rdata, slverr);
    seen = vif.access_cycles.size() > index ? vif.access_cycles[index] : -1;
  endtask

  // Reads the job's entry back to back until it is done. not_done is the
  // last access-phase cycle that saw it not done, done the first that saw
  // it done.
  task automatic poll_done(rpa_tb_job job, int limit, output longint not_done,
                           output longint done);
    longint start = cycle_count;
    not_done = -1;
    done = -1;
    while (cycle_count - start < limit) begin
      bit [31:0] status;
      int index = vif.access_cycles.size();
      apb.read_ok(AddrJobStatus + 12'(4 * job.slot), status);
      if (status[1:0] == 2'd3) begin
        done = vif.access_cycles[index];
        return;
      end
      not_done = vif.access_cycles[index];
    end
    tb_error($sformatf("%s: not done after %0d cycles", job.describe(), limit));
  endtask

  task automatic clear_idle();
    apb.write_ok(AddrCntClear, 32'h1);
    apb.expect_read(AddrCntCycles, 32'h0, "CNT_CYCLES with no job dispatched");
  endtask

  // One access driven by hand. rst_n falls in access-phase cycle fall (1 or
  // 2) and stays low for hold more cycles after the second. With held set,
  // psel and penable stay high through the reset, and the access is
  // expected to complete in the second cycle after the release.
  task automatic access_reset(bit write, bit [11:0] addr, bit [31:0] data, int fall, int hold,
                              bit held, output bit [31:0] rdata, output bit slverr,
                              output bit in_reset, output int after);
    while (apb.busy) @(negedge vif.clk);
    apb.busy = 1'b1;
    @(negedge vif.clk);
    apb.setup(write, addr, data, 4'b1111);
    @(negedge vif.clk);
    vif.penable = 1'b1;
    if (fall == 1) vif.rst_n = 1'b0;
    @(negedge vif.clk);
    in_reset = vif.done;
    if (fall == 2) vif.rst_n = 1'b0;
    @(negedge vif.clk);
    in_reset |= vif.done;
    if (!held) begin
      vif.psel = 1'b0;
      vif.penable = 1'b0;
    end
    repeat (hold) begin
      @(negedge vif.clk);
      in_reset |= vif.done;
    end
    vif.rst_n = 1'b1;
    after = 0;
    rdata = '0;
    slverr = 1'b0;
    if (held) begin
      do begin
        @(negedge vif.clk);
        after++;
      end while (!vif.done && after < 16);
      rdata = vif.done_rdata;
      slverr = vif.done_slverr;
      vif.psel = 1'b0;
      vif.penable = 1'b0;
    end
    apb.busy = 1'b0;
  endtask

  // W CHANNEL AHEAD OF AW
  task automatic write_order(int hold);
    string tag = hold == 1 ? "aw_after_w" : "aw_after_wlast";
    longint held = port.aw_held;
    longint bursts = port.aw_bursts;
    rpa_tb_job jobs[$];
    rpa_tb_job job;

    env.quiet_port(0);
    port.read_latency = 24;
    port.aw_hold = hold;
    job = builder.attention({tag, "_norm"}, 0, OpNorm, Bf16, 128, 8, 0, 70);
    job.dump_json = 1'b1;
    jobs.push_back(job);
    jobs.push_back(builder.attention({tag, "_partial"}, 0, OpPartial, Fp8, 64, 5, 3, 50));
    jobs.push_back(record_merge({tag, "_merge"}, 0, 128, 4, 3));
    run_all(jobs);
    foreach (jobs[i]) expect_error(jobs[i], 0);

    // slow and random write channels
    env.busy_port(0);
    port.aw_hold = hold;
    jobs.delete();
    jobs.push_back(builder.attention({tag, "_norm_busy"}, 0, OpNorm, Fp8, 64, 3, 0, 45));
    jobs.push_back(builder.attention({tag, "_partial_busy"}, 0, OpPartial, Bf16, 64, 8, 0, 20));
    jobs.push_back(record_merge({tag, "_merge_busy"}, 0, 64, 2, 5));
    run_all(jobs);
    foreach (jobs[i]) expect_error(jobs[i], 0);
    count += 6;

    note($sformatf("%s: %0d write bursts, AWREADY held back in %0d cycles with AWVALID high", tag,
                   port.aw_bursts - bursts, port.aw_held - held));
    if (port.aw_held == held) tb_error($sformatf("%s: AWREADY was never held back", tag));
    port.aw_hold = 0;
    env.quiet_port(0);
    if (port.w_first_beats == 0) tb_error("write order: no W burst seen");
    if (port.w_early != 0)
      tb_error($sformatf("write order: %0d of %0d W bursts valid before their AWVALID had been high a cycle",
                         port.w_early, port.w_first_beats));
  endtask

  // RREADY AND BREADY
  task automatic ready_rules();
    rpa_tb_job job;
    longint first = port.ready_first_checked;
    env.reset_copy(0, 1);
    env.reset_copy(0, 3);
    env.quiet_port(0);
    port.read_latency = 30;
    port.w_ready_pct = 50;
    port.b_delay_max = 30;
    job = builder.attention("ready_job", 0, OpPartial, Fp8, 128, 4, 0, 40);
    env.run_job(job);
    expect_error(job, 0);
    count++;
    env.quiet_port(0);
    if (port.ready_first_checked - first < 2)
      tb_error("ready rules: first cycles after reset not seen");
  endtask

  // APB TIMING
  // Every access of the test is watched for the wait state. Here every
  // register class is reached back to back, and irq shows the edge at
  // which IRQ_ENABLE and IRQ_STATUS writes take effect.
  task automatic apb_timing();
    rpa_tb_job flagged = builder.attention("apb_irq_job", 0, OpNorm, Fp8, 64, 1, 0, 20);
    rpa_tb_job bad = builder.attention("apb_desc_error", 0, OpNorm, Bf16, 64, 2, 0, 20);
    rpa_tb_job busy = builder.attention("apb_busy", 0, OpNorm, Fp8, 128, 2, 0, 1200);
    apb_transfer_t chain[$];
    bit [31:0] tok;
    int index;
    int rises;
    int falls;
    int start;
    int status_read;
    int retire_write;

    env.quiet_port(0);
    busy.dump_json = 1'b1;
    flagged.regs[REG_CFG][24] = 1'b1;
    apb.write_ok(AddrIrqEnable, 32'h0);
    env.run_job(flagged);
    expect_error(flagged, 0);
    apb.expect_read(AddrIrqStatus, 32'h1, "IRQ_STATUS before the timing chain");

    // irq against IRQ_ENABLE and IRQ_STATUS writes
    index = vif.access_cycles.size();
    rises = vif.irq_rises.size();
    falls = vif.irq_falls.size();
    chain.push_back(transfer(1'b1, AddrIrqEnable, 32'h1));
    chain.push_back(transfer(1'b0, AddrIrqEnable));
    chain.push_back(transfer(1'b1, AddrIrqStatus, 32'h1));
    chain.push_back(transfer(1'b0, AddrIrqStatus));
    chain.push_back(transfer(1'b1, AddrIrqEnable, 32'h0));
    apb.chain(chain);
    expect_transfer(chain[1], 1'b0, "IRQ_ENABLE after its write", 1'b1, 32'h1);
    expect_transfer(chain[3], 1'b0, "IRQ_STATUS after its clear", 1'b1, 32'h0);
    if (vif.irq_rises.size() != rises + 1 || vif.irq_falls.size() != falls + 1)
      tb_error($sformatf("IRQ_ENABLE and IRQ_STATUS writes gave %0d irq rises and %0d falls",
                         vif.irq_rises.size() - rises, vif.irq_falls.size() - falls));
    else begin
      longint enable_cycle = vif.access_cycles[index];
      longint clear_cycle = vif.access_cycles[index+2];
      if (vif.irq_rises[rises] != enable_cycle + 1)
        tb_error($sformatf("irq rose %0d cycles after the IRQ_ENABLE write cycle, expected 1",
                           vif.irq_rises[rises] - enable_cycle));
      if (vif.irq_falls[falls] != clear_cycle + 1)
        tb_error($sformatf("irq fell %0d cycles after the IRQ_STATUS write cycle, expected 1",
                           vif.irq_falls[falls] - clear_cycle));
    end

    // every register class back to back, with a long job running
    board.submit(busy);
    bad.regs[REG_CFG][1:0] = 2'd3;
    board.prepare(bad);
    tok = board.staged[0][REG_TOK_BEGIN];
    chain.delete();
    index = vif.access_cycles.size();
    start = board.tail[0];
    chain.push_back(transfer(1'b1, AddrDoorbell, $urandom));
    chain.push_back(transfer(1'b0, AddrQueue));
    chain.push_back(transfer(1'b0, AddrId));
    chain.push_back(transfer(1'b0, AddrRefused));
    chain.push_back(transfer(1'b1, AddrIrqEnable, 32'h0));
    chain.push_back(transfer(1'b0, AddrIrqEnable));
    chain.push_back(transfer(1'b1, AddrIrqStatus, 32'h0));
    chain.push_back(transfer(1'b0, AddrIrqStatus));
    chain.push_back(transfer(1'b0, AddrCntCycles));
    chain.push_back(transfer(1'b0, AddrCntRbeats));
    chain.push_back(transfer(1'b0, AddrCntScore));
    chain.push_back(transfer(1'b1, AddrCntClear, 32'h2));
    chain.push_back(transfer(1'b0, AddrCntClear));
    chain.push_back(transfer(1'b1, AddrDesc + 4 * REG_TOK_BEGIN, tok));
    chain.push_back(transfer(1'b0, AddrDesc + 4 * REG_TOK_BEGIN));
    chain.push_back(transfer(1'b0, 12'h030));
    chain.push_back(transfer(1'b1, 12'h094, 32'h1));
    chain.push_back(transfer(1'b1, AddrIrqEnable, 32'h3, 4'b0011));
    chain.push_back(transfer(1'b1, AddrId, 32'h0));
    chain.push_back(transfer(1'b0, AddrRetire));
    chain.push_back(transfer(1'b0, AddrDoorbell));
    status_read = chain.size();
    chain.push_back(transfer(1'b0, AddrJobStatus + 12'(4 * start)));
    retire_write = chain.size();
    chain.push_back(transfer(1'b1, AddrRetire, $urandom));
    chain.push_back(transfer(1'b0, AddrIrqEnable));
    apb.chain(chain);
    bad.slot = start;
    board.tail[0] = (start + 1) % QueueDepth;
    board.pending[0].push_back(bad);

    expect_transfer(chain[0], 1'b0, "DOORBELL");
    expect_transfer(chain[1], 1'b0, "QUEUE", 1'b1, queue_value(2, busy.slot, (start + 1) % QueueDepth));
    expect_transfer(chain[2], 1'b0, "ID", 1'b1, IdValue);
    expect_transfer(chain[3], 1'b0, "REFUSED", 1'b1, 32'h0);
    expect_transfer(chain[4], 1'b0, "IRQ_ENABLE write");
    expect_transfer(chain[5], 1'b0, "IRQ_ENABLE", 1'b1, 32'h0);
    expect_transfer(chain[6], 1'b0, "IRQ_STATUS write of zero");
    expect_transfer(chain[7], 1'b0, "IRQ_STATUS", 1'b1, 32'h0);
    for (int i = 8; i <= 10; i++) expect_transfer(chain[i], 1'b0, "counter read");
    expect_transfer(chain[11], 1'b0, "CNT_CLEAR with bit 0 clear");
    expect_transfer(chain[12], 1'b0, "CNT_CLEAR read", 1'b1, 32'h0);
    expect_transfer(chain[13], 1'b0, "staging write");
    expect_transfer(chain[14], 1'b0, "staging read", 1'b1, tok);
    expect_transfer(chain[15], 1'b1, "unmapped read", 1'b1, 32'h0);
    expect_transfer(chain[16], 1'b1, "unmapped write");
    expect_transfer(chain[17], 1'b1, "IRQ_ENABLE with strobes 0011");
    expect_transfer(chain[18], 1'b0, "ID write");
    expect_transfer(chain[19], 1'b0, "RETIRE read", 1'b1, 32'h0);
    expect_transfer(chain[20], 1'b0, "DOORBELL read", 1'b1, 32'h0);
    expect_transfer(chain[status_read], 1'b0, "JOB_STATUS");
    expect_transfer(chain[retire_write], 1'b1, "RETIRE with the oldest job running");
    expect_transfer(chain[retire_write+1], 1'b0, "IRQ_ENABLE at the end", 1'b1, 32'h0);
    for (int i = 1; i < chain.size(); i++)
      if (vif.access_cycles[index+i] != vif.access_cycles[index+i-1] + 3)
        tb_error($sformatf("back-to-back access %0d began its access phase %0d cycles after the one before",
                           i, vif.access_cycles[index+i] - vif.access_cycles[index+i-1]));
    board.drain(0);
    expect_error(busy, 0);
    expect_error(bad, 1);
    count += 3;
  endtask

  // OUTPUTS IN RESET
  // Reset falls in the second access-phase cycle of a read, when pready,
  // prdata and possibly pslverr would be driven, and while AR, AW and W are
  // all stalled with their valids high and irq is high.
  task automatic reset_outputs(bit stall_writes);
    rpa_tb_job flagged = builder.attention("reset_irq_job", 0, OpNorm, Fp8, 64, 1, 0, 20);
    rpa_tb_job writer = builder.attention("reset_writer", 0, OpPartial, Bf16, 128, 8, 0, 40);
    rpa_tb_job reader = builder.attention("reset_reader", 0, OpNorm, Fp8, 128, 4, 0, 600);
    longint target;
    bit [31:0] rdata;
    bit slverr;
    bit in_reset;
    int after;
    int waited = 0;

    env.quiet_port(0);
    port.read_latency = 20;
    flagged.regs[REG_CFG][24] = 1'b1;
    apb.write_ok(AddrIrqEnable, 32'h1);
    env.run_job(flagged);
    count++;
    if (stall_writes) begin
      port.aw_ready_pct = 0;
      port.w_ready_pct = 0;
    end
    board.submit(writer);
    board.submit(reader);
    target = port.r_beats + tb_job_beats_expected(writer.model_id);
    while (port.r_beats < target && waited < 50_000) begin
      apb.cycles(1);
      waited++;
    end
    port.hold_reads = 1'b1;
    waited = 0;
    while ((stall_writes ? port.valids_now != 3'b111 : !port.valids_now[2]) && waited < 20_000) begin
      apb.cycles(1);
      waited++;
    end
    if (vif.irq !== 1'b1) tb_error("reset outputs: irq low before the reset");

    access_reset(1'b0, AddrId, 32'h0, 2, 3, 1'b0, rdata, slverr, in_reset, after);
    board.forget_copy(0);
    if (in_reset) tb_error("reset outputs: an access completed with rst_n low");
    note($sformatf("reset outputs: arvalid %0d, awvalid %0d, wvalid %0d, irq 1 in the cycle before reset",
                   port.valids_at_reset[2], port.valids_at_reset[1], port.valids_at_reset[0]));
    if (stall_writes ? port.valids_at_reset != 3'b111 : !port.valids_at_reset[2])
      tb_error("reset outputs: the stalled valids were not high when reset fell");

    access_reset(1'b0, 12'h030, 32'h0, 2, 2, 1'b0, rdata, slverr, in_reset, after);
    board.forget_copy(0);
    if (in_reset) tb_error("reset outputs: an access completed with rst_n low");
    env.quiet_port(0);
    apb.expect_read(AddrQueue, 32'h0, "QUEUE after the resets");
    if (vif.irq !== 1'b0) tb_error("reset outputs: irq high after reset");
  endtask

  // RESET DURING AN ACCESS
  task automatic reset_access();
    rpa_tb_job job;
    rpa_tb_job zero;
    bit [31:0] rdata;
    bit slverr;
    bit in_reset;
    int after;
    longint reads;

    env.quiet_port(0);
    for (int fall = 1; fall <= 2; fall++) begin
      job = builder.attention($sformatf("doorbell_reset_%0d", fall), 0, OpNorm, Fp8, 64, 2, 0, 40);
      board.prepare(job);
      reads = port.ar_cycles.size();
      access_reset(1'b1, AddrDoorbell, $urandom, fall, 2, 1'b0, rdata, slverr, in_reset, after);
      board.forget_copy(0);
      tb_job_forget(job.model_id);
      if (in_reset)
        tb_error($sformatf("DOORBELL with reset in access cycle %0d completed", fall));
      apb.expect_read(AddrQueue, 32'h0, $sformatf("QUEUE after reset in DOORBELL cycle %0d", fall));
      apb.expect_read(AddrJobStatus, 32'h0, $sformatf("JOB_STATUS[0] after reset in DOORBELL cycle %0d",
                                                      fall));
      apb.expect_read(AddrDesc, 32'h0, "CFG after reset");
      apb.cycles(400);
      if (port.ar_cycles.size() != reads)
        tb_error($sformatf("reads issued after reset in DOORBELL cycle %0d", fall));
      apb.expect_read(AddrQueue, 32'h0, "QUEUE 400 cycles after the reset");
    end

    // DOORBELL held across the release
    job = builder.attention("doorbell_held", 0, OpNorm, Fp8, 64, 2, 0, 40);
    board.prepare(job);
    tb_job_forget(job.model_id);
    reads = port.ar_cycles.size();
    access_reset(1'b1, AddrDoorbell, $urandom, 2, 3, 1'b1, rdata, slverr, in_reset, after);
    board.forget_copy(0);
    if (in_reset) tb_error("held DOORBELL completed in reset");
    if (after != 2) tb_error($sformatf("held DOORBELL completed %0d cycles after the release, expected 2",
                                       after));
    if (slverr) tb_error("held DOORBELL got PSLVERR");
    zero = new("doorbell_held_zero");
    zero.copy = 0;
    foreach (zero.regs[i]) zero.regs[i] = 32'h0;
    zero.model_id = tb_job_register(0, zero.packed_regs());
    zero.slot = 0;
    board.tail[0] = 1;
    board.pending[0].push_back(zero);
    apb.expect_read(AddrDesc, 32'h0, "CFG after the held DOORBELL");
    board.check_queue(0);
    board.drain(0);
    expect_error(zero, 1);
    if (port.ar_cycles.size() != reads) tb_error("the all-zero descriptor read memory");
    count++;

    // reads held across the release
    apb.write_ok(12'(AddrDesc + 4 * REG_TOK_END), 32'h1234_5678);
    board.staged_valid[0] = 1'b0;
    access_reset(1'b0, 12'(AddrDesc + 4 * REG_TOK_END), 32'h0, 1, 2, 1'b1, rdata, slverr, in_reset, after);
    board.forget_copy(0);
    if (in_reset || after != 2 || slverr || rdata != 32'h0)
      tb_error($sformatf("held TOK_END read: in reset %0d, %0d cycles after release, PSLVERR %0d, data 0x%08h",
                         in_reset, after, slverr, rdata));
    access_reset(1'b0, AddrId, 32'h0, 2, 1, 1'b1, rdata, slverr, in_reset, after);
    board.forget_copy(0);
    if (in_reset || after != 2 || slverr || rdata != IdValue)
      tb_error($sformatf("held ID read: in reset %0d, %0d cycles after release, PSLVERR %0d, data 0x%08h",
                         in_reset, after, slverr, rdata));
    access_reset(1'b1, AddrIrqEnable, 32'h2, 1, 1, 1'b1, rdata, slverr, in_reset, after);
    board.forget_copy(0);
    if (in_reset || after != 2 || slverr)
      tb_error($sformatf("held IRQ_ENABLE write: in reset %0d, %0d cycles after release, PSLVERR %0d",
                         in_reset, after, slverr));
    apb.expect_read(AddrIrqEnable, 32'h2, "IRQ_ENABLE after a write held across reset");
    apb.write_ok(AddrIrqEnable, 32'h0);
  endtask

  // COUNTER CLEAR UNDER LOAD
  // A short read latency keeps R busy nearly every cycle, so beats fall in
  // the clear cycle and the one after it.
  task automatic counter_clear();
    rpa_tb_job job = builder.attention("clear_long", 0, OpNorm, Fp8, 128, 1, 0, 3000);
    longint start = port.r_beats;
    int lost = 0;
    int kept = 0;
    int waited = 0;
    bit [31:0] status;

    env.quiet_port(0);
    port.read_latency = 6;
    board.submit(job);
    while (port.r_beats < start + 200 && waited < 20_000) begin
      apb.cycles(1);
      waited++;
    end
    for (int round = 0; round < 16; round++) begin
      apb_transfer_t chain[$];
      int index = vif.access_cycles.size();
      longint clear;
      longint expected;
      chain.push_back(transfer(1'b1, AddrCntClear, 32'hFFFF_FFFF));
      chain.push_back(transfer(1'b0, AddrCntRbeats));
      chain.push_back(transfer(1'b0, AddrCntCycles));
      chain.push_back(transfer(1'b0, AddrCntScore));
      chain.push_back(transfer(1'b0, AddrCntRbeats));
      apb.chain(chain);
      clear = vif.access_cycles[index];
      expected = beats_between(clear, vif.access_cycles[index+1]);
      expect_transfer(chain[1], 1'b0, $sformatf("CNT_RBEATS after clear %0d", round), 1'b1,
                      32'(expected));
      expect_transfer(chain[2], 1'b0, $sformatf("CNT_CYCLES after clear %0d", round), 1'b1,
                      32'(vif.access_cycles[index+2] - clear - 1));
      if (chain[3].rdata > vif.access_cycles[index+3] - clear - 1)
        tb_error($sformatf("CNT_SCORE %0d after clear %0d, above the %0d cycles since", chain[3].rdata,
                           round, vif.access_cycles[index+3] - clear - 1));
      expect_transfer(chain[4], 1'b0, $sformatf("second CNT_RBEATS after clear %0d", round), 1'b1,
                      32'(beats_between(clear, vif.access_cycles[index+4])));
      lost += beat_in(clear);
      kept += beat_in(clear + 1);
      apb.cycles(rand_range(0, 6));
    end
    apb.read_ok(AddrJobStatus + 12'(4 * job.slot), status);
    if (status[1:0] == 2'd3) tb_error("counter clear: the job ended during the clears");
    note($sformatf("counter clear: R beat in the clear cycle %0d of 16, in the cycle after it %0d of 16",
                   lost, kept));
    if (lost == 0) tb_error("counter clear: no R beat fell in a clear cycle");
    board.drain(0);
    expect_error(job, 0);
    count++;
    env.quiet_port(0);
  endtask

  // CNT_CYCLES WINDOW
  // Dispatch lies between the third cycle after the doorbell cycle and the
  // cycle before the first non-table AR, and done between the last cycle
  // seen not done (or the last B response) and the cycle before the first
  // read that saw it done.
  function automatic void check_window(string what, longint value, longint doorbell,
                                       longint first_ar, longint done_low, longint done_high,
                                       output longint low, output longint high);
    low = done_low - (first_ar - 1);
    high = done_high - (doorbell + 3);
    if (first_ar < 0) tb_error($sformatf("%s: no AR of the job seen", what));
    if (value < low || value > high)
      tb_error($sformatf("%s: CNT_CYCLES %0d, expected %0d to %0d", what, value, low, high));
    else note($sformatf("%s: CNT_CYCLES %0d within %0d to %0d", what, value, low, high));
  endfunction

  task automatic cycle_window();
    rpa_tb_job single = builder.attention("window_single", 0, OpPartial, Bf16, 64, 3, 5, 90);
    rpa_tb_job bad = builder.attention("window_desc_error", 0, OpNorm, Fp8, 64, 2, 0, 30);
    rpa_tb_job first = builder.attention("window_first", 0, OpPartial, Bf16, 128, 8, 0, 40);
    rpa_tb_job second = builder.attention("window_second", 0, OpNorm, Fp8, 64, 4, 0, 120);
    bit [31:0] value;
    bit [31:0] status;
    longint doorbell;
    longint not_done;
    longint done;
    longint low;
    longint high;

    env.quiet_port(0);
    port.read_latency = 40;
    board.drain(0);

    // one job alone
    clear_idle();
    board.submit(single);
    doorbell = last_access(AddrDoorbell);
    poll_done(single, 50_000, not_done, done);
    apb.read_ok(AddrCntCycles, value);
    begin
      longint ar = first_read(single, doorbell);
      longint response = last_response(done);
      check_window("single job", value, doorbell, ar,
                   not_done > response ? not_done : response, done - 1, low, high);
    end
    board.drain(0);
    count++;

    // descriptor error
    clear_idle();
    bad.regs[REG_CFG][15:8] = 8'd96;
    board.submit(bad);
    board.wait_oldest(0, status);
    apb.expect_read(AddrCntCycles, 32'h0, "CNT_CYCLES after a descriptor-error job");
    board.drain(0);
    expect_error(bad, 1);
    count++;

    // two jobs overlapping, the first held on slow write responses
    port.b_delay_min = 400;
    port.b_delay_max = 400;
    clear_idle();
    board.submit(first);
    board.submit(second);
    begin
      longint doorbell_first = -1;
      longint doorbell_second = last_access(AddrDoorbell);
      longint first_ar;
      longint second_ar;
      longint first_not_done;
      longint first_done;
      longint first_low;
      longint overlap;
      for (int i = vif.access_cycles.size() - 1; i >= 0 && doorbell_first < 0; i--)
        if (vif.access_addrs[i] == AddrDoorbell && vif.access_cycles[i] < doorbell_second)
          doorbell_first = vif.access_cycles[i];
      poll_done(first, 50_000, first_not_done, first_done);
      poll_done(second, 50_000, not_done, done);
      apb.read_ok(AddrCntCycles, value);
      first_ar = first_read(first, doorbell_first);
      second_ar = first_read(second, doorbell_second);
      first_low = first_not_done > last_response(first_done) ? first_not_done : last_response(first_done);
      overlap = first_low - (second_ar - 1);
      if (not_done < first_low) not_done = first_low;
      if (not_done < last_response(done)) not_done = last_response(done);
      check_window("overlapping jobs", value, doorbell_first, first_ar, not_done, done - 1, low,
                   high);
      note($sformatf("overlapping jobs: at least %0d cycles with both jobs counted, a sum of the two windows would read at least %0d",
                     overlap, low + overlap));
      if (overlap <= 0) tb_error("overlapping jobs: the second job was not dispatched before the first was done");
      else if (low + overlap <= high)
        note("overlapping jobs: the overlap is too short to tell one count a cycle from two");
    end
    board.drain(0);
    count += 2;
    env.quiet_port(0);
  endtask

  // COMPLETION MEETS AN ACCESS
  // A dry run of the job gives the cycle in which irq rises. Each further
  // run repeats it after a reset with identical port timing and places one
  // access in the cycle before that, the completion cycle, or the one
  // after. The last write response and, where irq is enabled throughout,
  // the irq rise show whether the run matched the dry run.
  task automatic timed_run(rpa_tb_job base, string name, bit [31:0] enable, bit write,
                           bit [11:0] addr, bit [31:0] data, longint offset,
                           output timed_run_t result);
    rpa_tb_job job = base.clone(name);
    int rises;
    int falls;
    int responses;

    env.quiet_port(0);
    port.read_latency = 20;
    env.reset_copy(0, 4);
    apb.write_ok(AddrIrqEnable, enable);
    job.write_inject_last = base.write_inject_last;
    job.write_inject_resp = base.write_inject_resp;
    board.submit(job);
    result.doorbell = last_access(AddrDoorbell);
    rises = vif.irq_rises.size();
    falls = vif.irq_falls.size();
    responses = port.b_cycles.size();
    result.access = -1;
    if (offset >= 0)
      access_at(result.doorbell + offset, write, addr, data, result.rdata, result.slverr,
                result.access);
    wait_until(result.doorbell + (offset > 0 ? offset : 0) + 3000);
    result.irq_rise = vif.irq_rises.size() > rises ? vif.irq_rises[rises] - result.doorbell : -1;
    result.irq_pulses = vif.irq_rises.size() - rises;
    result.irq_end = vif.irq;
    result.last_b = port.b_cycles.size() > responses ? port.b_cycles[$] - result.doorbell : -1;
    apb.read_ok(AddrIrqStatus, result.irq_status);
    board.complete_oldest(0);
    count++;
  endtask

  task automatic meet_set(string tag, rpa_tb_job base, int error_code);
    timed_run_t dry;
    timed_run_t run;
    bit [31:0] bit_mask = error_code == 0 ? 32'h1 : 32'h2;
    longint rise;
    longint done;

    base.regs[REG_CFG][24] = 1'b1;
    timed_run(base, {tag, "_dry"}, bit_mask, 1'b0, 12'h0, 32'h0, -1, dry);
    if (dry.irq_rise < 0) begin
      tb_error($sformatf("%s: irq never rose in the dry run", tag));
      return;
    end
    rise = dry.irq_rise;
    done = rise - 1;
    note($sformatf("%s: dry run irq rise %0d cycles after the doorbell cycle, last B %0d", tag,
                   rise, dry.last_b));
    if (dry.irq_status != bit_mask)
      tb_error($sformatf("%s: IRQ_STATUS 0x%08h after the dry run", tag, dry.irq_status));

    // JOB_STATUS and IRQ_STATUS on either side of the done edge
    for (int side = 0; side < 2; side++) begin
      timed_run(base, $sformatf("%s_job_status_%0d", tag, side), bit_mask, 1'b0,
                AddrJobStatus, 32'h0, done + side, run);
      report_meet($sformatf("%s JOB_STATUS read at done%s", tag, side ? "+1" : ""), dry, run,
                  done + side, 1'b1);
      if (side == 0 && run.rdata[1:0] == 2'd3)
        tb_error($sformatf("%s: JOB_STATUS 0x%08h in the completion cycle reads done", tag, run.rdata));
      if (side == 1 && (run.rdata[1:0] != 2'd3 || run.rdata[5:4] != 2'(error_code)))
        tb_error($sformatf("%s: JOB_STATUS 0x%08h in the cycle after completion, expected done with error %0d",
                           tag, run.rdata, error_code));
      timed_run(base, $sformatf("%s_irq_status_%0d", tag, side), bit_mask, 1'b0,
                AddrIrqStatus, 32'h0, done + side, run);
      report_meet($sformatf("%s IRQ_STATUS read at done%s", tag, side ? "+1" : ""), dry, run,
                  done + side, 1'b1);
      if (run.rdata != (side ? bit_mask : 32'h0))
        tb_error($sformatf("%s: IRQ_STATUS 0x%08h read at done%s, expected 0x%08h", tag, run.rdata,
                           side ? "+1" : "", side ? bit_mask : 32'h0));
    end

    // W1C clear in the completion cycle
    timed_run(base, {tag, "_clear_meet"}, bit_mask, 1'b1, AddrIrqStatus, 32'h3, done, run);
    report_meet({tag, " IRQ_STATUS clear at done"}, dry, run, done, 1'b1);
    if (run.irq_status != bit_mask || run.irq_end !== 1'b1)
      tb_error($sformatf("%s: IRQ_STATUS 0x%08h and irq %0d after a clear in the completion cycle, expected the bit set",
                         tag, run.irq_status, run.irq_end));

    // IRQ_ENABLE set and cleared in the completion cycle
    timed_run(base, {tag, "_enable_meet"}, 32'h0, 1'b1, AddrIrqEnable, bit_mask, done, run);
    report_meet({tag, " IRQ_ENABLE set at done"}, dry, run, done, 1'b0);
    if (run.irq_rise != rise || run.irq_pulses != 1 || run.irq_end !== 1'b1)
      tb_error($sformatf("%s: IRQ_ENABLE set in the completion cycle, irq rose at %0d (%0d pulses), expected %0d",
                         tag, run.irq_rise, run.irq_pulses, rise));
    timed_run(base, {tag, "_disable_meet"}, bit_mask, 1'b1, AddrIrqEnable, 32'h0, done, run);
    report_meet({tag, " IRQ_ENABLE cleared at done"}, dry, run, done, 1'b0);
    if (run.irq_pulses != 0 || run.irq_status != bit_mask)
      tb_error($sformatf("%s: IRQ_ENABLE cleared in the completion cycle, %0d irq pulses and IRQ_STATUS 0x%08h",
                         tag, run.irq_pulses, run.irq_status));
    apb.write_ok(AddrIrqEnable, 32'h0);
  endtask

  function automatic void report_meet(string what, timed_run_t dry, timed_run_t run, longint offset,
                                      bit irq_witness);
    bit placed = run.access - run.doorbell == offset;
    bit same = run.last_b == dry.last_b && (!irq_witness || run.irq_rise == dry.irq_rise);
    note($sformatf("%s: access %0s, run %0s the dry run%0s", what,
                   placed ? "placed" : $sformatf("off by %0d", run.access - run.doorbell - offset),
                   same ? "matched" : "differed from", placed && same ? ", meeting reached" :
                   ", meeting NOT reached"));
    if (!placed || !same) tb_error($sformatf("%s: meeting not reached", what));
  endfunction

  task automatic irq_meet();
    rpa_tb_job good = builder.attention("meet_good", 0, OpNorm, Fp8, 64, 2, 0, 40);
    rpa_tb_job failing = builder.attention("meet_write_error", 0, OpPartial, Bf16, 64, 2, 0, 24);
    failing.write_inject_last = 1'b1;
    failing.write_inject_resp = RespSlverr;
    meet_set("meet_good", good, 0);
    meet_set("meet_error", failing, 3);
  endtask

  // MONITOR TOTALS
  function automatic void check_monitors();
    string text;
    foreach (cases[i]) begin
      case (cases[i])
        "ready_rules": begin
          for (int copy = 0; copy < NumCopies; copy++) begin
            if (env.port[copy].ready_low != 0)
              tb_error($sformatf("port %0d: rready or bready low in %0d of %0d cycles with rst_n high",
                                 copy, env.port[copy].ready_low, env.port[copy].ready_checked));
            note($sformatf("port %0d: rready and bready checked in %0d cycles, %0d of them first after reset",
                           copy, env.port[copy].ready_checked, env.port[copy].ready_first_checked));
          end
        end
        "apb_timing": begin
          for (int copy = 0; copy < NumCopies; copy++) begin
            if (env.apb[copy].vif.ready_wrong != 0)
              tb_error($sformatf("copy %0d: pready off the one-wait-state pattern in %0d cycles",
                                 copy, env.apb[copy].vif.ready_wrong));
            note($sformatf("copy %0d: pready checked in %0d cycles", copy,
                           env.apb[copy].vif.ready_checked));
          end
        end
        "reset_outputs", "reset_outputs_read", "reset_access": begin
          for (int copy = 0; copy < NumCopies; copy++) begin
            if (env.apb[copy].vif.reset_driven != 0 || env.port[copy].reset_driven != 0)
              tb_error($sformatf("copy %0d: outputs high in %0d APB and %0d AXI cycles with rst_n low",
                                 copy, env.apb[copy].vif.reset_driven, env.port[copy].reset_driven));
            if (env.apb[copy].vif.reset_regs != 0)
              tb_error($sformatf("copy %0d: prdata or pslverr set in %0d cycles after a reset edge",
                                 copy, env.apb[copy].vif.reset_regs));
            note($sformatf("copy %0d: outputs checked in %0d reset cycles over %0d resets", copy,
                           env.port[copy].reset_checked, env.port[copy].reset_entries));
          end
        end
        default: ;
      endcase
    end
  endfunction

  task run();
    watchdog_cycles = 400_000;
    board.job_timeout = watchdog_cycles;
    for (int copy = 0; copy < NumCopies; copy++) begin
      env.apb[copy].vif.log_accesses = 1'b1;
      env.port[copy].log_events = 1'b1;
      env.port[copy].strict_w_order = 1'b1;
    end
    power_on();
    foreach (cases[i]) begin
      tb_note($sformatf("case %s", cases[i]));
      case (cases[i])
        "write_order_w": write_order(1);
        "write_order_wlast": write_order(2);
        "ready_rules": ready_rules();
        "apb_timing": apb_timing();
        "reset_outputs": reset_outputs(1'b1);
        "reset_outputs_read": reset_outputs(1'b0);
        "reset_access": reset_access();
        "counter_clear": counter_clear();
        "cycle_window": cycle_window();
        "irq_meet": irq_meet();
        default: tb_error($sformatf("unknown case %s", cases[i]));
      endcase
    end
    check_monitors();
    finish_checks(count);
    foreach (summary[i]) $display("RULES %s", summary[i]);
  endtask
endclass
