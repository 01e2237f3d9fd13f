class rpa_test_bus_edges extends rpa_tb_test;
  int count;
  rpa_tb_apb_driver apb;
  bit [31:0] irq_enable;  // IRQ_ENABLE of copy 0 as last written
  longint clear_cycle_lo;  // copy 0 CNT_CLEAR access, cycles and port beats around it
  longint clear_cycle_hi;
  longint clear_beats_lo;
  longint clear_beats_hi;

  function new(rpa_tb_env env);
    super.new(env);
    apb = env.apb[0];
  endfunction

  // HELPERS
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
      tb_error($sformatf("%s: %s of 0x%03h strobes %04b got PSLVERR %0d, expected %0d", what,
                         t.write ? "write" : "read", t.addr, t.strb, t.slverr, slverr));
    if (check_data && t.rdata !== data)
      tb_error($sformatf("%s: read of 0x%03h returned 0x%08h, expected 0x%08h", what, t.addr,
                         t.rdata, data));
  endfunction

  task automatic expect_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb, bit slverr,
                              string what);
    apb_transfer_t t = transfer(1'b1, addr, data, strb);
    apb.access(1'b1, addr, data, strb, t.rdata, t.slverr);
    expect_transfer(t, slverr, what);
  endtask

  task automatic read_state(rpa_tb_job job, output int state);
    bit [31:0] status;
    env.apb[job.copy].read_ok(AddrJobStatus + 12'(4 * job.slot), status);
    state = int'(status[1:0]);
  endtask

  task automatic wait_outstanding(int copy, int target, int limit, output int reached);
    int waited = 0;
    while (tb_port_outstanding(copy) < target && waited < limit) begin
      env.apb[copy].cycles(1);
      waited++;
    end
    reached = tb_port_outstanding(copy);
  endtask

  task automatic wait_beats(int copy, longint target, int limit);
    int waited = 0;
    while (env.port[copy].r_beats < target && waited < limit) begin
      env.apb[copy].cycles(1);
      waited++;
    end
    if (env.port[copy].r_beats < target)
      tb_error($sformatf("port %0d: %0d R beats after %0d cycles, expected %0d", copy,
                         env.port[copy].r_beats, limit, target));
  endtask

  // Page reads need the block table, so R is held only once the table and
  // query beats of the job are in. A beat or two of the first K page may
  // slip through, which starts no row product.
  task automatic hold_after_lookup(rpa_tb_job job, longint beats);
    longint target = beats + 8 * tb_job_burst_count(job.model_id, CatTable) +
        2 * job.heads() * job.head_dim() / 32;
    wait_beats(job.copy, target, 50_000);
    env.port[job.copy].hold_responses = 1'b1;
  endtask

  // COUNTERS AGAINST THE PORT
  task automatic clear_counters();
    clear_cycle_lo = cycle_count;
    clear_beats_lo = env.port[0].r_beats;
    apb.write_ok(AddrCntClear, 32'h1);
    clear_cycle_hi = cycle_count;
    clear_beats_hi = env.port[0].r_beats;
  endtask

  // The counter samples at some edge of the access, and the clear took
  // effect at some edge of its own access, so the bounds span both.
  task automatic check_rbeats(string what);
    bit [31:0] value;
    longint low = env.port[0].r_beats - clear_beats_hi;
    longint high;
    apb.read_ok(AddrCntRbeats, value);
    high = env.port[0].r_beats - clear_beats_lo;
    if (value < low || value > high)
      tb_error($sformatf("%s: CNT_RBEATS %0d, the port took %0d to %0d beats since the clear", what,
                         value, low, high));
  endtask

  // With running set, a job was dispatched and not done from the clear to
  // the read, so every cycle counts.
  task automatic check_cycles(string what, bit running);
    bit [31:0] value;
    longint low = cycle_count - clear_cycle_hi - 1;
    longint high;
    apb.read_ok(AddrCntCycles, value);
    high = cycle_count - clear_cycle_lo + 1;
    if (value > high || (running && value < low))
      tb_error($sformatf("%s: CNT_CYCLES %0d, expected %0d to %0d", what, value,
                         running ? low : 0, high));
  endtask

  // Every entry is read. Entries of the given jobs must be occupied and not
  // done, every other entry free.
  task automatic check_entries(string what, rpa_tb_job busy[$]);
    for (int entry = 0; entry < QueueDepth; entry++) begin
      bit [31:0] status;
      int owner = -1;
      foreach (busy[i]) if (busy[i].slot == entry) owner = i;
      apb.read_ok(AddrJobStatus + 12'(4 * entry), status);
      if (owner < 0 && status != 0)
        tb_error($sformatf("%s: free entry %0d reads 0x%08h", what, entry, status));
      if (owner >= 0 && (status[1:0] == 2'd0 || status[1:0] == 2'd3 || status[5:4] != 0))
        tb_error($sformatf("%s: entry %0d of %s reads 0x%08h", what, entry, busy[owner].name,
                           status));
    end
  endtask

  // Polls the entries of the jobs until all are done. A job may not read done
  // before its last write response, nor while a read burst of its own is
  // still out.
  task automatic watch_completion(string what, rpa_tb_job jobs[$], int limit);
    bit seen_done[$];
    int done = 0;
    longint start = cycle_count;
    foreach (jobs[i]) seen_done.push_back(1'b0);
    while (done < jobs.size() && cycle_count - start < limit) begin
      foreach (jobs[i]) begin
        int state;
        if (seen_done[i]) continue;
        read_state(jobs[i], state);
        if (state != 3) continue;
        seen_done[i] = 1'b1;
        done++;
        if (writes_open(jobs[i]))
          tb_error($sformatf("%s: %s reads done before its last write response", what,
                             jobs[i].describe()));
        if (tb_job_reads_outstanding(jobs[i].model_id) != 0)
          tb_error($sformatf("%s: %s reads done with %0d of its read bursts outstanding", what,
                             jobs[i].describe(), tb_job_reads_outstanding(jobs[i].model_id)));
      end
      apb.cycles(8);
    end
    if (done < jobs.size()) tb_error($sformatf("%s: jobs not done after %0d cycles", what, limit));
  endtask

  // A job that writes must have every output byte written and every write
  // burst answered. The port state only moves forward, so a job seen done
  // with a write still open was done early.
  function automatic bit writes_open(rpa_tb_job job);
    if (job.read_inject_category >= 0) return 1'b0;
    return tb_job_writes_done(job.model_id) == 0;
  endfunction

  // R INTERLEAVE AND GAPS
  // Short latencies keep several IDs ready at once, so beats of different
  // bursts alternate on R between long gaps.
  task automatic interleave();
    rpa_tb_job jobs[$];
    rpa_tb_job late[$];
    rpa_tb_job job;
    for (int copy = 0; copy < NumCopies; copy++) begin
      env.busy_port(copy);
      env.port[copy].r_gap_pct = rand_range(40, 70);
      env.port[copy].read_latency = rand_range(1, 24);
    end
    job = builder.attention("interleave_fp8", 0, OpNorm, Fp8, 128, 8, 0, 70);
    job.dump_json = 1'b1;
    jobs.push_back(job);
    jobs.push_back(builder.attention("interleave_partial", 0, OpPartial, Bf16, 64, 3, 5, 90));
    jobs.push_back(record_merge("interleave_merge", 0, 128, 2, 6));
    job = builder.attention("interleave_window", 0, OpNorm, Bf16, 128, 1, 30, 130, 41);
    job.dump_json = 1'b1;
    jobs.push_back(job);
    job = builder.attention("interleave_bf16", 1, OpNorm, Bf16, 64, 5, 0, 100);
    job.dump_json = 1'b1;
    jobs.push_back(job);
    job = builder.attention("interleave_fp8_d64", 1, OpNorm, Fp8, 64, 7, 17, 80);
    job.dump_json = 1'b1;
    jobs.push_back(job);
    run_all(jobs);

    // beats in the cycle after the AR, an ID switch on every beat
    for (int copy = 0; copy < NumCopies; copy++) begin
      env.port[copy].r_gap_pct = 0;
      env.port[copy].read_latency = 0;
      env.port[copy].ar_ready_pct = 100;
    end
    job = builder.attention("interleave_zero_latency", 0, OpNorm, Bf16, 128, 6, 11, 150);
    job.dump_json = 1'b1;
    late.push_back(job);
    late.push_back(builder.attention("interleave_zero_latency_partial", 1, OpPartial, Fp8, 128,
                                     8, 0, 120));
    run_all(late);
    foreach (late[i]) jobs.push_back(late[i]);
    foreach (jobs[i]) expect_error(jobs[i], 0);
    count += jobs.size();
  endtask

  // R HELD WITH EVERY SLOT OUTSTANDING
  task automatic held_checks(rpa_tb_job first, rpa_tb_job second);
    rpa_tb_job busy[$] = '{first, second};
    bit [31:0] value;
    longint hold_end = cycle_count + 4000;

    check_rbeats("R held");
    apb.expect_read(AddrCntScore, 32'h0, "CNT_SCORE with R held since the clear");
    check_cycles("R held", 1'b1);

    // read-only registers ignore writes
    expect_write(AddrCntRbeats, 32'hFFFF_FFFF, 4'b1111, 1'b0, "CNT_RBEATS");
    apb.expect_read(AddrCntRbeats, 32'h0, "CNT_RBEATS after a write to it");
    expect_write(AddrCntScore, 32'h1234_5678, 4'b0101, 1'b0, "CNT_SCORE");
    apb.expect_read(AddrCntScore, 32'h0, "CNT_SCORE after a write to it");
    expect_write(AddrCntCycles, 32'h0, 4'b1111, 1'b0, "CNT_CYCLES");
    check_cycles("CNT_CYCLES after a write to it", 1'b1);
    expect_write(AddrId, 32'h0, 4'b1111, 1'b0, "ID");
    apb.expect_read(AddrId, IdValue, "ID after a write to it");
    expect_write(AddrRefused, 32'h0000_FFFF, 4'b1111, 1'b0, "REFUSED");
    apb.expect_read(AddrRefused, 32'h0, "REFUSED after a write to it");
    expect_write(AddrQueue, 32'h0100_0F10, 4'b1111, 1'b0, "QUEUE");
    board.check_queue(0);
    for (int entry = 0; entry < QueueDepth; entry++)
      expect_write(AddrJobStatus + 12'(4 * entry), entry[0] ? 32'h0 : 32'hFFFF_FFFF,
                   4'(rand_range(0, 15)), 1'b0, "JOB_STATUS");
    check_entries("R held", busy);

    // nothing moves while R is held
    while (cycle_count < hold_end) begin
      apb.cycles(500);
      if (tb_port_outstanding(0) != RobSlots)
        tb_error($sformatf("R held: %0d read bursts outstanding, expected %0d",
                           tb_port_outstanding(0), RobSlots));
      apb.expect_read(AddrCntRbeats, 32'h0, "CNT_RBEATS with R held");
      apb.expect_read(AddrCntScore, 32'h0, "CNT_SCORE with R held");
      check_cycles("R held", 1'b1);
    end
    check_entries("R held", busy);
    board.check_queue(0);
  endtask

  task automatic held_responses();
    rpa_tb_job first;
    rpa_tb_job second;
    longint expected_beats;
    longint expected_products;
    longint cycles;
    longint rbeats;
    longint score;
    longint beats = env.port[0].r_beats;
    int reached;

    env.quiet_port(0);
    env.port[0].read_latency = 16;
    env.port[0].max_reads_outstanding = 0;
    first = builder.attention("held_long", 0, OpNorm, Fp8, 128, 4, 3, 700);
    first.dump_json = 1'b1;
    second = builder.attention("held_next", 0, OpPartial, Bf16, 64, 6, 20, 150);
    board.submit(first);
    board.submit(second);
    expected_beats = tb_job_beats_expected(first.model_id) + tb_job_beats_expected(second.model_id);
    expected_products = row_products(first) + row_products(second);

    hold_after_lookup(first, beats);
    wait_outstanding(0, RobSlots, 20_000, reached);
    if (reached != RobSlots)
      tb_error($sformatf("R held: %0d read bursts outstanding, expected %0d", reached, RobSlots));
    clear_counters();
    held_checks(first, second);
    tb_note($sformatf("R held for 4000 cycles with %0d bursts outstanding, at most %0d",
                      tb_port_outstanding(0), env.port[0].max_reads_outstanding));

    // every ID ready at once on release
    env.port[0].read_latency = 0;
    env.port[0].reorder = 1'b1;
    env.port[0].interleave = 1'b1;
    env.port[0].hold_responses = 1'b0;
    board.drain(0);
    env.read_counters(0, cycles, rbeats, score);
    if (rbeats != env.port[0].r_beats - clear_beats_lo)
      tb_error($sformatf("CNT_RBEATS %0d after the held jobs, the port took %0d", rbeats,
                         env.port[0].r_beats - clear_beats_lo));
    if (env.port[0].r_beats - beats != expected_beats)
      tb_error($sformatf("port took %0d R beats for the held jobs, expected %0d",
                         env.port[0].r_beats - beats, expected_beats));
    if (score != expected_products)
      tb_error($sformatf("CNT_SCORE %0d after the held jobs, expected %0d", score,
                         expected_products));
    if (cycles == 0 || cycles > cycle_count - clear_cycle_lo)
      tb_error($sformatf("CNT_CYCLES %0d after the held jobs, %0d cycles since the clear", cycles,
                         cycle_count - clear_cycle_lo));
    apb.cycles(500);
    apb.expect_read(AddrCntCycles, 32'(cycles), "CNT_CYCLES with every job done");
    expect_error(first, 0);
    expect_error(second, 0);
    count += 2;
  endtask

  // READ ERROR WITH R HELD
  // The failed burst sits among the held ones, and the rest trickle back
  // after the release, so the job must stay open until the last beat.
  task automatic held_read_error();
    rpa_tb_job job = builder.attention("held_read_error", 0, OpNorm, Fp8, 128, 2, 0, 400);
    rpa_tb_job watched[$];
    longint beats = env.port[0].r_beats;
    int reached;

    env.quiet_port(0);
    env.port[0].read_latency = 16;
    board.prepare(job);
    job.read_inject_category = CatKv;
    job.read_inject_index = 2;
    job.read_inject_resp = RespSlverr;
    board.ring(job);
    hold_after_lookup(job, beats);
    wait_outstanding(0, RobSlots, 20_000, reached);
    if (reached != RobSlots)
      tb_error($sformatf("held read error: %0d read bursts outstanding, expected %0d", reached,
                         RobSlots));
    if (tb_job_inject_outstanding(job.model_id) < 0)
      tb_error("held read error: the error burst is not among the held bursts");
    apb.cycles(1000);
    env.port[0].r_gap_pct = 90;
    env.port[0].hold_responses = 1'b0;
    watched.push_back(job);
    watch_completion("held read error", watched, 100_000);
    board.drain(0);
    expect_error(job, 2);
    count++;
  endtask

  // ERROR ON ONE BEAT
  // Only one beat of the failing burst carries the error, the others are
  // OKAY. The job behind must come through clean.
  task automatic beat_error(string name, rpa_tb_job job, int category, int index, int beat);
    rpa_tb_job next = builder.attention({name, "_next"}, 0, OpNorm, Bf16, 64, 3, 0, 70);
    rpa_tb_job watched[$];
    int bursts;
    env.busy_port(0);
    board.prepare(job);
    bursts = tb_job_burst_count(job.model_id, category);
    job.read_inject_category = category;
    job.read_inject_index = index < bursts ? index : bursts - 1;
    if (category == CatKv)
      while (job.read_inject_index < bursts - 1 && !key_burst(job, job.read_inject_index))
        job.read_inject_index++;
    job.read_inject_beat = beat;
    if (beat >= tb_job_burst_beats(job.model_id, category, job.read_inject_index))
      job.read_inject_beat = tb_job_burst_beats(job.model_id, category, job.read_inject_index) - 1;
    job.read_inject_resp = chance(50) ? RespSlverr : RespDecerr;
    board.ring(job);
    next.dump_json = 1'b1;
    board.submit(next);
    watched = '{job, next};
    watch_completion(name, watched, 200_000);
    board.drain(0);
    expect_error(job, 2);
    expect_error(next, 0);
    count += 2;
  endtask

  task automatic beat_errors();
    beat_error("last_beat_key", builder.attention("last_beat_key", 0, OpNorm, Fp8, 128, 3, 0, 200),
               CatKv, 9, 7);
    beat_error("middle_beat_table", builder.attention(
               "middle_beat_table", 0, OpPartial, Bf16, 64, 2, 2000, 2100), CatTable, 1, 3);
    beat_error("last_beat_query", builder.attention("last_beat_query", 0, OpNorm, Bf16, 128, 8, 0,
                                                    50), CatQuery, 3, 7);
    beat_error("last_beat_record", record_merge("last_beat_record", 0, 128, 4, 5), CatPartial, 7,
               7);
  endtask

  // A write error while every write response is slow. Every burst is still
  // written, and the job ends only after the last response.
  task automatic write_error_slow_b();
    rpa_tb_job job = builder.attention("write_error_slow_b", 0, OpPartial, Fp8, 64, 7, 0, 45);
    rpa_tb_job next = builder.attention("write_error_slow_b_next", 0, OpNorm, Bf16, 128, 2, 0,
                                        60);
    rpa_tb_job watched[$];
    env.quiet_port(0);
    env.port[0].b_delay_min = 800;
    env.port[0].b_delay_max = 2000;
    job.write_inject_index = 1;
    job.write_inject_resp = RespSlverr;
    next.dump_json = 1'b1;
    board.submit(job);
    board.submit(next);
    watched = '{job, next};
    watch_completion("write error with slow B", watched, 200_000);
    board.drain(0);
    expect_error(job, 3);
    expect_error(next, 0);
    count += 2;
  endtask

  // ARREADY LOW
  task automatic ar_starved();
    rpa_tb_job job = builder.attention("starved", 0, OpNorm, Bf16, 128, 3, 0, 90);
    rpa_tb_job other = builder.attention("starved_other_copy", 1, OpNorm, Fp8, 128, 6, 0, 300);
    rpa_tb_job busy[$] = '{job};
    longint beats;
    bit [31:0] rbeats;

    env.quiet_port(0);
    env.busy_port(1);
    env.port[0].hold_reads = 1'b1;
    job.dump_json = 1'b1;
    other.dump_json = 1'b1;
    board.submit(other);
    board.submit(job);
    beats = env.port[0].r_beats;
    apb.read_ok(AddrCntRbeats, rbeats);
    repeat (16) begin
      apb.cycles(500);
      check_entries("ARREADY low", busy);
      apb.expect_read(AddrCntRbeats, rbeats, "CNT_RBEATS with ARREADY low");
      if (env.port[0].r_beats != beats) tb_error("ARREADY low: R beats without a read burst");
    end
    env.port[0].hold_reads = 1'b0;
    board.drain(0);
    board.drain(1);
    expect_error(job, 0);
    expect_error(other, 0);
    count += 2;
  endtask

  // WRITE CHANNEL STALLS
  // One channel at a time is stopped for a long stretch once the job and the
  // job behind it have read everything.
  task automatic write_stall(string name, int channel);
    rpa_tb_job job;
    rpa_tb_job behind;
    rpa_tb_job watched[$];
    longint beats = env.port[0].r_beats;
    longint aw_start;
    longint w_start;

    env.quiet_port(0);
    env.port[0].read_latency = 40;
    env.port[0].max_writes_outstanding = 0;
    case (channel)
      0: env.port[0].aw_ready_pct = 0;
      1: env.port[0].w_ready_pct = 0;
      default: begin
        env.port[0].b_delay_min = 1500;
        env.port[0].b_delay_max = 3000;
      end
    endcase
    job = builder.attention(name, 0, OpPartial, Bf16, 128, 8, 0, 60);
    behind = builder.attention({name, "_behind"}, 0, OpNorm, Fp8, 64, 2, 0, 40);
    behind.dump_json = 1'b1;
    board.submit(job);
    board.submit(behind);
    watched = '{job, behind};

    if (channel < 2) begin
      wait_beats(0, beats + tb_job_beats_expected(job.model_id) +
                 tb_job_beats_expected(behind.model_id), 50_000);
      aw_start = env.port[0].aw_bursts;
      w_start  = env.port[0].w_beats;
      clear_counters();
      repeat (10) begin
        apb.cycles(500);
        check_entries(name, watched);
        check_cycles(name, 1'b1);
        apb.expect_read(AddrCntRbeats, 32'h0, {"CNT_RBEATS in ", name});
        if (channel == 0 && env.port[0].aw_bursts != aw_start)
          tb_error($sformatf("%s: AW taken with AWREADY low", name));
        if (channel == 1 && env.port[0].w_beats != w_start)
          tb_error($sformatf("%s: W beat taken with WREADY low", name));
      end
      tb_note($sformatf("%s: released after 5000 cycles with %0d write bursts open", name,
                        env.port[0].writes_outstanding));
      env.port[0].aw_ready_pct = 100;
      env.port[0].w_ready_pct  = 100;
    end

    watch_completion(name, watched, 200_000);
    tb_note($sformatf("%s: at most %0d write bursts open", name,
                      env.port[0].max_writes_outstanding));
    board.drain(0);
    expect_error(job, 0);
    expect_error(behind, 0);
    count += 2;
  endtask

  // REGISTER ACCESS UNDER LOAD
  task automatic sweep_reads(rpa_tb_job busy[$]);
    bit [31:0] value;
    apb.expect_read(AddrId, IdValue, "ID under load");
    apb.expect_read(AddrId | 12'h002, IdValue, "ID with paddr[1] set");
    board.check_queue(0);
    apb.expect_read(AddrIrqStatus, 32'h0, "IRQ_STATUS under load");
    apb.expect_read(AddrIrqEnable, irq_enable, "IRQ_ENABLE under load");
    apb.expect_read(AddrRefused, 32'h0, "REFUSED under load");
    check_rbeats("under load");
    check_cycles("under load", 1'b1);
    apb.expect_read(AddrDoorbell, 32'h0, "DOORBELL read");
    apb.expect_read(AddrRetire, 32'h0, "RETIRE read");
    apb.expect_read(AddrCntClear, 32'h0, "CNT_CLEAR read");
    board.check_queue(0);
    check_rbeats("after reads of the write-only registers");
    for (int i = 0; i < NumDescRegs; i++)
      apb.expect_read(AddrDesc + 12'(4 * i), board.staged[0][i] & desc_reg_mask(i),
                      $sformatf("staging register %0d under load", i));
    check_entries("under load", busy);
  endtask

  task automatic sweep_writes(rpa_tb_job busy[$]);
    bit [11:0] unmapped[$] = '{
        12'h01C, 12'h030, 12'h038, 12'h03C, 12'h094, 12'h0F8, 12'h140, 12'h17C,
        12'h208, 12'h408, 12'h808, 12'hC08, 12'h80C, 12'h82C, 12'h810, 12'h814,
        12'h840, 12'h904, 12'hFFC
    };
    bit [11:0] writable[$] = '{AddrIrqEnable, AddrIrqStatus, AddrDoorbell, AddrCntClear};
    bit [31:0] cfg = board.staged[0][REG_CFG];

    // unmapped addresses, some of them a mapped offset with a high bit set
    foreach (unmapped[i]) begin
      apb_transfer_t t = transfer(1'b0, unmapped[i]);
      apb.read(unmapped[i], t.rdata, t.slverr);
      expect_transfer(t, 1'b1, "unmapped read", 1'b1, 32'h0);
      expect_write(unmapped[i], 32'hFFFF_FFFF, 4'b1111, 1'b1, "unmapped write");
    end
    board.check_queue(0);
    apb.expect_read(AddrIrqStatus, 32'h0, "IRQ_STATUS after unmapped writes");
    apb.expect_read(AddrIrqEnable, irq_enable, "IRQ_ENABLE after unmapped writes");
    apb.expect_read(AddrDesc, cfg & desc_reg_mask(REG_CFG), "CFG after unmapped writes");
    check_rbeats("after unmapped writes");
    check_cycles("after unmapped writes", 1'b1);

    // partial strobes on writable registers
    foreach (writable[i]) begin
      bit [3:0] strb = 4'(rand_range(0, 14));
      if (writable[i] == AddrCntClear) strb = 4'b0001;
      expect_write(writable[i], 32'hFFFF_FFFF, strb, 1'b1, "partial strobes");
    end
    for (int i = 0; i < NumDescRegs; i += 4)
      expect_write(AddrDesc + 12'(4 * i), ~board.staged[0][i], 4'(rand_range(0, 14)), 1'b1,
                   "partial strobes");
    board.check_queue(0);
    apb.expect_read(AddrRefused, 32'h0, "REFUSED after a doorbell with partial strobes");
    apb.expect_read(AddrIrqEnable, irq_enable, "IRQ_ENABLE after partial strobes");
    for (int i = 0; i < NumDescRegs; i++)
      apb.expect_read(AddrDesc + 12'(4 * i), board.staged[0][i] & desc_reg_mask(i),
                      $sformatf("staging register %0d after partial strobes", i));
    expect_write(AddrCntClear, 32'hFFFF_FFFE, 4'b1111, 1'b0, "CNT_CLEAR with bit 0 clear");
    check_rbeats("after refused and empty counter clears");
    check_cycles("after refused and empty counter clears", 1'b1);

    // read-only registers
    expect_write(AddrId, 32'h0, 4'b1111, 1'b0, "ID");
    expect_write(AddrQueue, 32'hFFFF_FFFF, 4'b1111, 1'b0, "QUEUE");
    expect_write(AddrRefused, 32'h1, 4'b0001, 1'b0, "REFUSED");
    expect_write(AddrCntRbeats, 32'h0, 4'b1111, 1'b0, "CNT_RBEATS");
    expect_write(AddrCntScore, 32'h0, 4'b1111, 1'b0, "CNT_SCORE");
    expect_write(AddrCntCycles, 32'h0, 4'b1100, 1'b0, "CNT_CYCLES");
    for (int entry = 0; entry < QueueDepth; entry++)
      expect_write(AddrJobStatus + 12'(4 * entry), $urandom, 4'b1111, 1'b0, "JOB_STATUS");
    sweep_reads(busy);
  endtask

  // Transfers back to back, psel high throughout. Each one is checked
  // against the one before it, so a flag or data left over from the
  // previous access shows.
  task automatic sweep_chains(rpa_tb_job busy[$]);
    apb_transfer_t chain[$];
    bit [31:0] tok = $urandom;
    bit [31:0] status_before;

    chain.push_back(transfer(1'b1, AddrIrqEnable, 32'h2));
    chain.push_back(transfer(1'b0, AddrIrqEnable));
    chain.push_back(transfer(1'b0, 12'h030));
    chain.push_back(transfer(1'b0, AddrId));
    chain.push_back(transfer(1'b1, 12'h094, 32'h1));
    chain.push_back(transfer(1'b1, AddrDesc + 4 * REG_TOK_BEGIN, tok));
    chain.push_back(transfer(1'b0, AddrDesc + 4 * REG_TOK_BEGIN));
    chain.push_back(transfer(1'b1, AddrDesc + 4 * REG_TOK_BEGIN, ~tok, 4'b0111));
    chain.push_back(transfer(1'b0, AddrDesc + 4 * REG_TOK_BEGIN + 1));
    chain.push_back(transfer(1'b1, AddrId, 32'h0));
    chain.push_back(transfer(1'b0, AddrQueue));
    chain.push_back(transfer(1'b1, AddrIrqEnable, 32'h0));
    chain.push_back(transfer(1'b0, AddrIrqEnable));
    chain.push_back(transfer(1'b0, AddrCntClear));
    chain.push_back(transfer(1'b0, AddrRefused));
    apb.chain(chain);
    irq_enable = 32'h0;
    board.staged[0][REG_TOK_BEGIN] = tok;

    expect_transfer(chain[0], 1'b0, "chain IRQ_ENABLE write");
    expect_transfer(chain[1], 1'b0, "chain IRQ_ENABLE read", 1'b1, 32'h2);
    expect_transfer(chain[2], 1'b1, "chain unmapped read", 1'b1, 32'h0);
    expect_transfer(chain[3], 1'b0, "chain ID read after an error", 1'b1, IdValue);
    expect_transfer(chain[4], 1'b1, "chain unmapped write");
    expect_transfer(chain[5], 1'b0, "chain TOK_BEGIN write after an error");
    expect_transfer(chain[6], 1'b0, "chain TOK_BEGIN read", 1'b1, tok);
    expect_transfer(chain[7], 1'b1, "chain TOK_BEGIN write with strobes 0111");
    expect_transfer(chain[8], 1'b0, "chain TOK_BEGIN read after a refused write", 1'b1, tok);
    expect_transfer(chain[9], 1'b0, "chain ID write");
    expect_transfer(chain[10], 1'b0, "chain QUEUE read");
    expect_transfer(chain[11], 1'b0, "chain IRQ_ENABLE write");
    expect_transfer(chain[12], 1'b0, "chain IRQ_ENABLE read", 1'b1, 32'h0);
    expect_transfer(chain[13], 1'b0, "chain CNT_CLEAR read", 1'b1, 32'h0);
    expect_transfer(chain[14], 1'b0, "chain REFUSED read", 1'b1, 32'h0);
    if (chain[10].rdata[4:0] != 5'(board.pending[0].size()))
      tb_error($sformatf("chain QUEUE read 0x%08h with %0d entries occupied", chain[10].rdata,
                         board.pending[0].size()));

    // staging registers written and read back to back
    chain.delete();
    for (int i = 0; i < NumDescRegs; i++) chain.push_back(transfer(1'b1, AddrDesc + 12'(4 * i), $urandom));
    for (int i = 0; i < NumDescRegs; i++) chain.push_back(transfer(1'b0, AddrDesc + 12'(4 * i)));
    apb.chain(chain);
    for (int i = 0; i < NumDescRegs; i++) begin
      expect_transfer(chain[i], 1'b0, "chain staging write");
      expect_transfer(chain[NumDescRegs+i], 1'b0, $sformatf("chain staging read %0d", i), 1'b1,
                      chain[i].wdata & desc_reg_mask(i));
      board.staged[0][i] = chain[i].wdata;
    end
    check_entries("after the chains", busy);
    check_rbeats("after the chains");
    check_cycles("after the chains", 1'b1);
  endtask

  // A job whose reserved CFG bits and upper address bits are set must run
  // as the masked descriptor.
  function automatic rpa_tb_job reserved_bits(string name);
    rpa_tb_job job = builder.attention(name, 0, OpNorm, Bf16, 64, 4, 9, 75);
    job.regs[REG_CFG] = job.regs[REG_CFG] | (32'($urandom) & ~32'h010F_FF33) | 32'h0000_000C;
    foreach (job.regs[i])
      if (desc_reg_mask(i) == 32'h0000_00FF) job.regs[i] = job.regs[i] | (32'($urandom) << 8);
    job.regs[REG_PART_COUNT] = $urandom;
    job.dump_json = 1'b1;
    return job;
  endfunction

  task automatic register_sweep();
    rpa_tb_job long_job = builder.attention("sweep_long", 0, OpNorm, Fp8, 128, 8, 0, 500);
    rpa_tb_job partial = builder.attention("sweep_partial", 0, OpPartial, Fp8, 64, 5, 30, 140);
    rpa_tb_job masked = reserved_bits("sweep_reserved_bits");
    rpa_tb_job last = builder.attention("sweep_irq", 0, OpNorm, Fp8, 64, 1, 0, 20);
    rpa_tb_job busy[$];
    bit [31:0] status;
    int state;

    env.busy_port(0);
    long_job.dump_json = 1'b1;
    last.regs[REG_CFG][24] = 1'b1;
    busy = '{long_job, partial, masked, last};
    foreach (busy[i]) board.submit(busy[i]);
    wait_beats(0, env.port[0].r_beats + 16, 20_000);
    clear_counters();

    sweep_reads(busy);
    sweep_writes(busy);
    sweep_chains(busy);
    read_state(long_job, state);
    if (state == 3) tb_error("register sweep: the long job ended before the sweep did");

    // refused RETIRE of a done entry
    board.wait_oldest(0, status);
    expect_write(AddrRetire, 32'h1, 4'b0111, 1'b1, "RETIRE with strobes 0111");
    apb.expect_read(AddrJobStatus + 12'(4 * long_job.slot), status,
                    "JOB_STATUS after a refused RETIRE");
    board.check_queue(0);
    board.drain(0);

    // refused clear of IRQ_STATUS
    apb.expect_read(AddrIrqStatus, 32'h1, "IRQ_STATUS after the interrupting job");
    expect_write(AddrIrqStatus, 32'h1, 4'b0001, 1'b1, "IRQ_STATUS with strobes 0001");
    apb.expect_read(AddrIrqStatus, 32'h1, "IRQ_STATUS after a refused clear");
    apb.write_ok(AddrIrqStatus, 32'h1);
    apb.expect_read(AddrIrqStatus, 32'h0, "IRQ_STATUS after its clear");
    check_rbeats("after the sweep jobs");
    foreach (busy[i]) expect_error(busy[i], 0);
    count += busy.size();
  endtask

  // QUEUE ACCESS BACK TO BACK
  // Staging writes and doorbells come back to back, so a doorbell must copy
  // the staging registers as they stand in its own access.
  function automatic void stage_transfers(rpa_tb_job job, ref apb_transfer_t chain[$]);
    foreach (job.regs[i])
      if (!board.staged_valid[0] || board.staged[0][i] != job.regs[i]) begin
        chain.push_back(transfer(1'b1, AddrDesc + 12'(4 * i), job.regs[i]));
        board.staged[0][i] = job.regs[i];
      end
    board.staged_valid[0] = 1'b1;
  endfunction

  function automatic rpa_tb_job variant(rpa_tb_job base, string name, int heads, int tok_end);
    rpa_tb_job job = base.clone(name);
    job.regs[REG_CFG][19:16] = 4'(heads);
    job.regs[REG_TOK_END] = tok_end;
    job.set_addr(REG_OUT_LO, builder.alloc_out(job.op(), job.out_bytes()));
    return job;
  endfunction

  function automatic void accept(rpa_tb_job job);
    job.slot = board.tail[0];
    board.tail[0] = (board.tail[0] + 1) % QueueDepth;
    board.pending[0].push_back(job);
  endfunction

  function automatic bit [31:0] queue_value(int occupied, int oldest, int next);
    return 32'(occupied) | (32'(oldest) << 8) | (32'(next) << 16) | (32'(occupied == QueueDepth) << 24);
  endfunction

  task automatic doorbell_chain();
    rpa_tb_job first = builder.attention("chain_first", 0, OpNorm, Fp8, 64, 2, 0, 40);
    rpa_tb_job second = variant(first, "chain_second", 1, 23);
    rpa_tb_job third = variant(second, "chain_third", 1, 23);
    rpa_tb_job jobs[$] = '{first, second, third};
    apb_transfer_t chain[$];
    int queue_read[3];
    int status_read[3];
    int start = board.tail[0];

    env.quiet_port(0);
    foreach (jobs[i]) jobs[i].model_id = tb_job_register(0, jobs[i].packed_regs());
    foreach (jobs[i]) begin
      stage_transfers(jobs[i], chain);
      chain.push_back(transfer(1'b1, AddrDoorbell, $urandom));
      queue_read[i] = chain.size();
      chain.push_back(transfer(1'b0, AddrQueue));
      status_read[i] = chain.size();
      chain.push_back(transfer(1'b0, AddrJobStatus + 12'(4 * ((start + i) % QueueDepth))));
    end
    apb.chain(chain);
    foreach (jobs[i]) accept(jobs[i]);

    foreach (chain[i]) if (chain[i].write) expect_transfer(chain[i], 1'b0, "doorbell chain");
    foreach (jobs[i]) begin
      expect_transfer(chain[queue_read[i]], 1'b0, $sformatf("QUEUE right after doorbell %0d", i),
                      1'b1, queue_value(i + 1, start, (start + i + 1) % QueueDepth));
      expect_transfer(chain[status_read[i]], 1'b0, $sformatf("JOB_STATUS right after doorbell %0d",
                                                             i));
      if (chain[status_read[i]].rdata[1:0] == 2'd0)
        tb_error($sformatf("entry %0d reads free right after its doorbell", jobs[i].slot));
    end
    board.drain(0);
    foreach (jobs[i]) expect_error(jobs[i], 0);
    count += jobs.size();
  endtask

  // A full queue of finished descriptor errors. RETIRE and DOORBELL
  // alternate back to back, and the doorbell after the last free entry is
  // taken is refused.
  task automatic retire_chain();
    rpa_tb_job base = builder.attention("retire_chain_base", 0, OpNorm, Bf16, 64, 2, 0, 30);
    rpa_tb_job late = variant(base, "retire_chain_late", 2, 30);
    rpa_tb_job fillers[$];
    apb_transfer_t chain[$];
    bit [31:0] refused;
    bit [31:0] status;
    int oldest;
    int queue_read;
    int refilled_read;

    env.quiet_port(0);
    board.drain(0);
    for (int i = 0; i < QueueDepth; i++) begin
      rpa_tb_job job = base.clone($sformatf("retire_chain_filler_%0d", i));
      job.regs[REG_CFG][1:0] = 2'd3;
      board.submit(job);
      fillers.push_back(job);
    end
    oldest = fillers[0].slot;
    board.wait_oldest(0, status);
    board.check_job(fillers[0], status);
    repeat (20) begin
      apb.read_ok(AddrJobStatus + 12'(4 * fillers[1].slot), status);
      if (status[1:0] == 2'd3) break;
    end
    board.check_job(fillers[1], status);
    apb.read_ok(AddrRefused, refused);
    base.model_id = tb_job_register(0, base.packed_regs());
    late.model_id = tb_job_register(0, late.packed_regs());

    stage_transfers(base, chain);
    chain.push_back(transfer(1'b1, AddrRetire, $urandom));
    chain.push_back(transfer(1'b1, AddrDoorbell, $urandom));
    queue_read = chain.size();
    chain.push_back(transfer(1'b0, AddrQueue));
    chain.push_back(transfer(1'b1, AddrRetire, $urandom));
    refilled_read = chain.size();
    chain.push_back(transfer(1'b0, AddrJobStatus + 12'(4 * oldest)));
    chain.push_back(transfer(1'b0, AddrJobStatus + 12'(4 * ((oldest + 1) % QueueDepth))));
    stage_transfers(late, chain);
    chain.push_back(transfer(1'b1, AddrDoorbell, $urandom));
    chain.push_back(transfer(1'b1, AddrDoorbell, $urandom));
    chain.push_back(transfer(1'b0, AddrRefused));
    chain.push_back(transfer(1'b0, AddrQueue));
    apb.chain(chain);

    for (int i = 0; i < 2; i++) begin
      tb_job_retire(board.pending[0][0].model_id);
      void'(board.pending[0].pop_front());
    end
    accept(base);
    accept(late);
    foreach (chain[i]) begin
      bit refused_doorbell = i == chain.size() - 3;
      if (chain[i].write) expect_transfer(chain[i], refused_doorbell, "retire chain");
    end
    expect_transfer(chain[queue_read], 1'b0, "QUEUE after RETIRE and DOORBELL", 1'b1,
                    queue_value(QueueDepth, (oldest + 1) % QueueDepth, (oldest + 1) % QueueDepth));
    expect_transfer(chain[refilled_read], 1'b0, "JOB_STATUS of the refilled entry");
    if (chain[refilled_read].rdata[1:0] == 2'd0) tb_error("retire chain: refilled entry reads free");
    expect_transfer(chain[refilled_read+1], 1'b0, "JOB_STATUS of the retired entry", 1'b1, 32'h0);
    expect_transfer(chain[chain.size()-2], 1'b0, "REFUSED after a refused doorbell", 1'b1,
                    refused + 1);
    expect_transfer(chain[chain.size()-1], 1'b0, "QUEUE full again", 1'b1,
                    queue_value(QueueDepth, (oldest + 2) % QueueDepth, (oldest + 2) % QueueDepth));
    board.drain(0);
    expect_error(base, 0);
    expect_error(late, 0);
    count += QueueDepth + 2;
  endtask

  // RESET IN TRAFFIC
  task automatic expect_reset_values(string what);
    apb.expect_read(AddrQueue, 32'h0, {"QUEUE after ", what});
    apb.expect_read(AddrIrqStatus, 32'h0, {"IRQ_STATUS after ", what});
    apb.expect_read(AddrRefused, 32'h0, {"REFUSED after ", what});
    apb.expect_read(AddrCntCycles, 32'h0, {"CNT_CYCLES after ", what});
    apb.expect_read(AddrCntScore, 32'h0, {"CNT_SCORE after ", what});
    for (int i = 0; i < QueueDepth; i++)
      apb.expect_read(AddrJobStatus + 12'(4 * i), 32'h0, $sformatf("JOB_STATUS[%0d] after %s", i,
                                                                   what));
  endtask

  // Stops W in the middle of a burst. A beat may still be taken in the cycle
  // after wready is dropped, so the stop is retried until a burst stays open.
  task automatic stop_mid_burst(string what, longint aw_target);
    int tries = 0;
    int waited = 0;
    env.port[0].w_ready_pct = 30;
    while (tries < 50 && waited < 100_000) begin
      while (!(env.port[0].w_in_burst && env.port[0].aw_bursts >= aw_target) && waited < 100_000) begin
        apb.cycles(1);
        waited++;
      end
      env.port[0].w_ready_pct = 0;
      apb.cycles(3);
      if (env.port[0].w_in_burst) return;
      env.port[0].w_ready_pct = 30;
      tries++;
    end
    tb_error($sformatf("%s: no write burst stopped half way", what));
  endtask

  task automatic jobs_after_reset(string what);
    rpa_tb_job jobs[$];
    rpa_tb_job job;
    longint beats = env.port[0].r_beats;
    longint products = 0;
    bit [31:0] value;

    env.busy_port(0);
    job = builder.attention({what, "_norm"}, 0, OpNorm, Bf16, 64, 5, 0, 100);
    job.dump_json = 1'b1;
    jobs.push_back(job);
    jobs.push_back(builder.attention({what, "_partial"}, 0, OpPartial, Fp8, 128, 2, 7, 80));
    jobs.push_back(record_merge({what, "_merge"}, 0, 64, 3, 3));
    foreach (jobs[i]) products += row_products(jobs[i]);
    run_all(jobs);
    foreach (jobs[i]) expect_error(jobs[i], 0);
    count += jobs.size();
    apb.read_ok(AddrCntRbeats, value);
    if (value != env.port[0].r_beats - beats)
      tb_error($sformatf("%s: CNT_RBEATS %0d, the port took %0d beats since the reset", what,
                         value, env.port[0].r_beats - beats));
    apb.expect_read(AddrCntScore, 32'(products), {"CNT_SCORE of the jobs after ", what});
  endtask

  // Writes are open with their responses held back, a W burst stands half
  // way, and every read slot is held, when a one-cycle reset hits. The access
  // chain starts in the first cycle after it.
  task automatic reset_in_traffic();
    rpa_tb_job writer = builder.attention("reset_writer", 0, OpPartial, Bf16, 128, 8, 0, 40);
    rpa_tb_job reader = builder.attention("reset_reader", 0, OpNorm, Fp8, 128, 8, 0, 900);
    rpa_tb_job other = builder.attention("reset_other_copy", 1, OpNorm, Bf16, 128, 4, 0, 600);
    apb_transfer_t chain[$];
    bit [31:0] cfg = 32'h0105_4011;
    longint aw_start = env.port[0].aw_bursts;
    int reached;

    env.quiet_port(0);
    env.busy_port(1);
    env.port[0].read_latency = 16;
    env.port[0].b_delay_min = 100_000;
    env.port[0].b_delay_max = 100_000;
    other.dump_json = 1'b1;
    board.submit(other);
    board.submit(writer);
    board.submit(reader);
    stop_mid_burst("reset in traffic", aw_start + 2);
    env.port[0].hold_responses = 1'b1;
    wait_outstanding(0, RobSlots, 30_000, reached);
    tb_note($sformatf("resetting copy 0 with %0d read bursts, %0d write bursts open, W half way %0d",
                      reached, env.port[0].writes_outstanding, env.port[0].w_in_burst));
    if (reached == 0 || env.port[0].writes_outstanding == 0 || !env.port[0].w_in_burst)
      tb_error("reset in traffic: the ports are not busy at the reset");

    chain.push_back(transfer(1'b0, AddrId));
    chain.push_back(transfer(1'b0, AddrQueue));
    chain.push_back(transfer(1'b1, AddrDesc, cfg));
    chain.push_back(transfer(1'b0, AddrDesc));
    chain.push_back(transfer(1'b0, AddrCntRbeats));
    chain.push_back(transfer(1'b0, AddrJobStatus + 12'(4 * reader.slot)));
    chain.push_back(transfer(1'b0, 12'h030));
    chain.push_back(transfer(1'b1, AddrIrqEnable, 32'h1));
    chain.push_back(transfer(1'b0, AddrIrqEnable));
    apb.chain(chain, 1);
    board.forget_copy(0);
    env.quiet_port(0);
    expect_transfer(chain[0], 1'b0, "ID in the first cycle after reset", 1'b1, IdValue);
    expect_transfer(chain[1], 1'b0, "QUEUE after reset", 1'b1, 32'h0);
    expect_transfer(chain[2], 1'b0, "CFG write after reset");
    expect_transfer(chain[3], 1'b0, "CFG after reset", 1'b1, cfg & desc_reg_mask(REG_CFG));
    expect_transfer(chain[4], 1'b0, "CNT_RBEATS after reset", 1'b1, 32'h0);
    expect_transfer(chain[5], 1'b0, "JOB_STATUS of the reader after reset", 1'b1, 32'h0);
    expect_transfer(chain[6], 1'b1, "unmapped read after reset", 1'b1, 32'h0);
    expect_transfer(chain[7], 1'b0, "IRQ_ENABLE write after reset");
    expect_transfer(chain[8], 1'b0, "IRQ_ENABLE after reset", 1'b1, 32'h1);
    apb.write_ok(AddrIrqEnable, 32'h0);
    irq_enable = 32'h0;
    expect_reset_values("a one-cycle reset");
    jobs_after_reset("one_cycle_reset");
    board.drain(1);
    expect_error(other, 0);
    count++;
  endtask

  // The other copy keeps reading and writing the shared memory through the
  // reset, with its write port slow.
  task automatic reset_in_write_burst();
    rpa_tb_job writer = builder.attention("burst_writer", 0, OpPartial, Fp8, 128, 6, 0, 30);
    rpa_tb_job other = builder.attention("burst_other_copy", 1, OpPartial, Bf16, 64, 8, 0, 500);
    apb_transfer_t chain[$];
    longint aw_start = env.port[0].aw_bursts;

    env.quiet_port(0);
    env.busy_port(1);
    env.port[1].w_ready_pct = 40;
    board.submit(other);
    board.submit(writer);
    stop_mid_burst("reset in a write burst", aw_start + 1);
    tb_note($sformatf("resetting copy 0 in a write burst with %0d write bursts open",
                      env.port[0].writes_outstanding));
    chain.push_back(transfer(1'b1, AddrIrqEnable, 32'h3));
    chain.push_back(transfer(1'b0, AddrIrqStatus));
    chain.push_back(transfer(1'b0, AddrQueue));
    apb.chain(chain, rand_range(2, 5));
    board.forget_copy(0);
    env.quiet_port(0);
    expect_transfer(chain[0], 1'b0, "IRQ_ENABLE write in the first cycle after reset");
    expect_transfer(chain[1], 1'b0, "IRQ_STATUS after reset", 1'b1, 32'h0);
    expect_transfer(chain[2], 1'b0, "QUEUE after reset", 1'b1, 32'h0);
    if (apb.vif.irq !== 1'b0) tb_error("irq high after reset with IRQ_ENABLE set");
    apb.write_ok(AddrIrqEnable, 32'h0);
    expect_reset_values("a reset in a write burst");
    jobs_after_reset("write_burst_reset");
    board.drain(1);
    expect_error(other, 0);
    count++;
  endtask

  task run();
    watchdog_cycles = 250_000;
    power_on();
    interleave();
    held_responses();
    held_read_error();
    beat_errors();
    write_error_slow_b();
    ar_starved();
    write_stall("aw_stall", 0);
    write_stall("w_stall", 1);
    write_stall("b_stall", 2);
    register_sweep();
    doorbell_chain();
    retire_chain();
    reset_in_traffic();
    reset_in_write_burst();
    finish_checks(count);
  endtask
endclass
