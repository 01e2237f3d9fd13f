localparam int KindTable = 0;
localparam int KindQuery = 1;
localparam int KindKey = 2;
localparam int KindValue = 3;
localparam int KindHeader = 4;
localparam int KindBody = 5;
localparam int NumKinds = 6;

localparam int AtFirst = 0;
localparam int AtMiddle = 1;
localparam int AtLast = 2;

function automatic string kind_name(int kind);
  case (kind)
    KindTable: return "table";
    KindQuery: return "query";
    KindKey: return "key";
    KindValue: return "value";
    KindHeader: return "header";
    default: return "body";
  endcase
endfunction

function automatic string point_name(int where);
  case (where)
    AtFirst: return "first";
    AtMiddle: return "middle";
    default: return "last";
  endcase
endfunction

function automatic int kind_category(int kind);
  case (kind)
    KindTable: return CatTable;
    KindQuery: return CatQuery;
    KindKey, KindValue: return CatKv;
    default: return CatPartial;
  endcase
endfunction

// Shared by the error point tests: read and write faults at chosen bursts
// and beats, with the interrupt and counter checks around them.
class rpa_error_point_base extends rpa_tb_test;
  int count;
  rpa_tb_job phase_jobs[NumCopies][$];
  longint phase_beats[NumCopies];
  longint phase_start[NumCopies];

  function new(rpa_tb_env env);
    super.new(env);
  endfunction

  // JOB SHAPES
  function automatic rpa_tb_job record_merge(string name, int copy, int head_dim, int heads,
                                             int records);
    int unsigned stride;
    longint base = builder.alloc_records(records, head_dim, heads, stride);
    for (int i = 0; i < records; i++) builder.synth_record(base + i * stride, head_dim, heads, 0);
    return builder.merge(name, copy, head_dim, heads, base, records, stride);
  endfunction

  // Three table blocks: pages 63 to 128 use blocks 0, 1 and 2.
  function automatic rpa_tb_job read_shape(int kind, int where, string name, int copy);
    case (kind)
      KindTable:
      return builder.attention(name, copy, where == AtMiddle ? OpPartial : OpNorm, Fp8, 64, 2,
                               1008, 2064);
      KindQuery:
      return builder.attention(name, copy, OpNorm, where == AtFirst ? Bf16 : Fp8, 128, 8, 0, 40);
      KindKey, KindValue:
      return builder.attention(name, copy, where == AtLast ? OpPartial : OpNorm,
                               where == AtMiddle ? Fp8 : Bf16, 128, 3, 7, 60);
      default: return record_merge(name, copy, 128, 3, 3);
    endcase
  endfunction

  // Same format, d and G as the failed job, so it runs on the staging slots
  // and head registers that the failed job left behind.
  function automatic rpa_tb_job follower(rpa_tb_job failed, string name);
    rpa_tb_job job;
    if (failed.op() == 2) return record_merge(name, failed.copy, failed.head_dim(), failed.heads(), 3);
    job = builder.attention(name, failed.copy, OpNorm, failed.fmt(), failed.head_dim(),
                            failed.heads(), 3, 50);
    job.dump_json = 1'b1;
    return job;
  endfunction

  // ERROR PLACEMENT
  function automatic void kind_bursts(rpa_tb_job job, int kind, ref int list[$]);
    int category = kind_category(kind);
    int total = tb_job_burst_count(job.model_id, category);
    int records = int'(job.regs[REG_PART_COUNT]);
    list.delete();
    for (int i = 0; i < total; i++)
      case (kind)
        KindKey: if (key_burst(job, i)) list.push_back(i);
        KindValue: if (!key_burst(job, i)) list.push_back(i);
        KindHeader: if (i < records) list.push_back(i);
        KindBody: if (i >= records) list.push_back(i);
        default: list.push_back(i);
      endcase
  endfunction

  // The job must be prepared, so that the model lists its bursts.
  function automatic void place_read_error(rpa_tb_job job, int kind, int where, int beat_where,
                                           int resp);
    int list[$];
    int index;
    int beats;
    kind_bursts(job, kind, list);
    if (list.size() < 3) begin
      tb_error($sformatf("%s: %0d %s bursts, the case needs 3", job.describe(), list.size(),
                         kind_name(kind)));
      if (list.size() == 0) return;
    end
    index = where == AtFirst ? list[0] : (where == AtLast ? list[$] : list[list.size()/2]);
    beats = tb_job_burst_beats(job.model_id, kind_category(kind), index);
    job.read_inject_category = kind_category(kind);
    job.read_inject_index = index;
    job.read_inject_resp = resp;
    job.read_inject_beat = beat_where == AtFirst ? 0 : (beat_where == AtLast ? beats - 1 : beats / 2);
  endfunction

  task automatic wait_injected(rpa_tb_job job, output int outstanding);
    longint start = cycle_count;
    outstanding = tb_job_inject_outstanding(job.model_id);
    while (outstanding < 0 && cycle_count - start < 200_000) begin
      env.apb[job.copy].cycles(8);
      outstanding = tb_job_inject_outstanding(job.model_id);
    end
    if (outstanding < 0) tb_error($sformatf("%s: the error burst was never issued", job.describe()));
  endtask

  // INTERRUPT
  task automatic wait_irq(int copy, bit level, int limit);
    int waited = 0;
    while (env.apb[copy].vif.irq !== level && waited < limit) begin
      env.apb[copy].cycles(1);
      waited++;
    end
    if (env.apb[copy].vif.irq !== level)
      tb_error($sformatf("copy %0d: irq did not go to %0d within %0d cycles", copy, level, limit));
  endtask

  // The job is the only one with its interrupt enable among the jobs ahead
  // of it, so irq rises at its completion. By then every read burst of the
  // job must have returned its last beat, and a job that writes must have
  // every write burst answered.
  task automatic watch_completion(rpa_tb_job job, int limit);
    int outstanding;
    wait_irq(job.copy, 1'b1, limit);
    outstanding = tb_job_reads_outstanding(job.model_id);
    if (outstanding != 0)
      tb_error($sformatf("%s: irq rose with %0d of its read bursts outstanding", job.describe(),
                         outstanding));
    if (job.write_inject_index >= 0 || job.write_inject_last)
      if (tb_job_writes_done(job.model_id) == 0)
        tb_error($sformatf("%s: irq rose before every write burst was answered", job.describe()));
  endtask

  task automatic expect_irq_status(int copy, bit [31:0] expected, string what);
    env.apb[copy].expect_read(AddrIrqStatus, expected, what);
  endtask

  task automatic clear_irq(int copy);
    env.apb[copy].write_ok(AddrIrqStatus, 32'h3);
    env.apb[copy].expect_read(AddrIrqStatus, 32'h0, "IRQ_STATUS after clearing");
  endtask

  // COUNTERS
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

  // Counters are cleared while the copy is idle.
  task automatic phase_begin(int copy);
    env.apb[copy].write_ok(AddrCntClear, 32'h1);
    phase_jobs[copy].delete();
    phase_beats[copy] = env.port[copy].r_beats;
    phase_start[copy] = cycle_count;
  endtask

  task automatic add(rpa_tb_job job);
    board.submit(job);
    phase_jobs[job.copy].push_back(job);
    count++;
  endtask

  task automatic ring(rpa_tb_job job);
    board.ring(job);
    phase_jobs[job.copy].push_back(job);
    count++;
  endtask

  // A job with a read error may stop anywhere in its pages, so it bounds
  // CNT_SCORE from above only.
  task automatic phase_end(int copy, string phase);
    longint cycles;
    longint rbeats;
    longint score;
    longint products = 0;
    longint products_max = 0;
    longint beats = env.port[copy].r_beats - phase_beats[copy];
    longint elapsed = cycle_count - phase_start[copy];
    env.read_counters(copy, cycles, rbeats, score);
    foreach (phase_jobs[copy][i]) begin
      rpa_tb_job job = phase_jobs[copy][i];
      int err = status_error(job);
      if (job.refused || err == 1) continue;
      if (err == 2) products_max += row_products(job);
      else products += row_products(job);
    end
    if (rbeats != beats)
      tb_error($sformatf("%s, copy %0d: CNT_RBEATS %0d, the port sent %0d beats", phase, copy,
                         rbeats, beats));
    if (score < products || score > products + products_max)
      tb_error($sformatf("%s, copy %0d: CNT_SCORE %0d, the jobs give %0d to %0d row products",
                         phase, copy, score, products, products + products_max));
    if (cycles < 1 || cycles > elapsed)
      tb_error($sformatf("%s, copy %0d: CNT_CYCLES %0d outside 1 to %0d", phase, copy, cycles,
                         elapsed));
    tb_note($sformatf("%s, copy %0d: %0d jobs, CNT_RBEATS %0d CNT_SCORE %0d CNT_CYCLES %0d", phase,
                      copy, phase_jobs[copy].size(), rbeats, score, cycles));
  endtask

  // READ FAULT WITH A FOLLOWER
  // The failed job alone raises the error bit, and the follower the done
  // bit after it.
  task automatic read_case(int kind, int where, int beat_where, int resp);
    string name = $sformatf("%s_%s_beat_%s", kind_name(kind), point_name(where),
                            point_name(beat_where));
    rpa_tb_job failed = read_shape(kind, where, name, 0);
    rpa_tb_job next = follower(failed, {name, "_next"});
    int outstanding;

    failed.regs[REG_CFG][24] = 1'b1;
    next.regs[REG_CFG][24] = 1'b1;
    board.prepare(failed);
    place_read_error(failed, kind, where, beat_where, resp);
    ring(failed);
    add(next);
    fork
      watch_completion(failed, 300_000);
      begin
        wait_injected(failed, outstanding);
        board.drain(0);
      end
    join
    tb_note($sformatf("%s: %s on beat %0d of burst %0d, %0d other bursts outstanding", name,
                      resp == RespSlverr ? "SLVERR" : "DECERR", failed.read_inject_beat,
                      failed.read_inject_index, outstanding));
    expect_error(failed, 2);
    expect_error(next, 0);
    expect_irq_status(0, 32'h3, {name, ": IRQ_STATUS"});
    clear_irq(0);
    wait_irq(0, 1'b0, 4);
  endtask

  // WRITE FAULT WITH A FOLLOWER
  task automatic write_case(string name, rpa_tb_job failed, bit last, int resp);
    rpa_tb_job next = builder.attention({name, "_next"}, 0, OpNorm, Bf16, 64, 5, 0, 37);
    failed.regs[REG_CFG][24] = 1'b1;
    next.dump_json = 1'b1;
    if (last) failed.write_inject_last = 1'b1;
    else failed.write_inject_index = 0;
    failed.write_inject_resp = resp;
    add(failed);
    add(next);
    fork
      watch_completion(failed, 300_000);
      board.drain(0);
    join
    expect_error(failed, 3);
    expect_error(next, 0);
    expect_irq_status(0, 32'h2, {name, ": IRQ_STATUS"});
    clear_irq(0);
    wait_irq(0, 1'b0, 4);
  endtask
endclass

class rpa_test_error_points extends rpa_error_point_base;
  function new(rpa_tb_env env);
    super.new(env);
  endfunction

  // READ FAULTS AT EVERY POINT
  // Each kind gets every beat position once over its three bursts. With
  // +ERROR_SWEEP every burst takes every beat position and both responses.
  task automatic read_points();
    bit sweep = $test$plusargs("ERROR_SWEEP");
    phase_begin(0);
    env.port[0].b_delay_max = 60;
    for (int kind = 0; kind < NumKinds; kind++)
      for (int where = AtFirst; where <= AtLast; where++)
        if (sweep) begin
          for (int beat_where = AtFirst; beat_where <= AtLast; beat_where++) begin
            read_case(kind, where, beat_where, RespSlverr);
            read_case(kind, where, beat_where, RespDecerr);
          end
        end else
          read_case(kind, where, (where + kind) % 3,
                    (where + kind) % 2 == 0 ? RespSlverr : RespDecerr);
    env.quiet_port(0);
    phase_end(0, "read points");
  endtask

  // TABLE READ-AHEAD FAULTS
  // The failed job's pages 63 and 64 sit in two table blocks. Its table
  // read must be taken while the long job ahead still owes reads.
  task automatic read_ahead_case(string name, int where, bit descriptor_error, int resp);
    rpa_tb_job running = builder.attention({name, "_running"}, 0, OpNorm, Fp8, 128, 4, 0, 320);
    rpa_tb_job failed = builder.attention(name, 0, where == AtLast ? OpPartial : OpNorm, Bf16, 64,
                                          2, 1008, 1040);
    rpa_tb_job next;
    int list[$];
    int outstanding;
    int owed;

    running.dump_json = 1'b1;
    failed.regs[REG_CFG][24] = 1'b1;
    add(running);
    if (descriptor_error) begin
      rpa_tb_job bad = running.clone({name, "_descriptor"});
      bad.regs[REG_CFG][1:0] = 2'd3;
      add(bad);
    end
    board.prepare(failed);
    kind_bursts(failed, KindTable, list);
    if (list.size() != 2)
      tb_error($sformatf("%s: %0d table bursts, the case needs 2", failed.describe(), list.size()));
    failed.read_inject_category = CatTable;
    failed.read_inject_index = where == AtFirst ? list[0] : list[$];
    failed.read_inject_beat = where == AtFirst ? 0 : 7;
    failed.read_inject_resp = resp;
    ring(failed);
    next = follower(failed, {name, "_next"});
    add(next);

    fork
      watch_completion(failed, 300_000);
      begin
        wait_injected(failed, outstanding);
        owed = tb_job_inject_owed_ahead(failed.model_id);
        board.drain(0);
      end
    join
    tb_note($sformatf("%s: table burst %0d failed while the job ahead owed %0d bursts", name,
                      failed.read_inject_index, owed));
    if (owed <= 0)
      tb_error($sformatf("%s: the failing table read was not issued ahead of %s", name,
                         running.name));
    expect_error(running, 0);
    expect_error(failed, 2);
    expect_error(next, 0);
    expect_irq_status(0, 32'h2, {name, ": IRQ_STATUS"});
    clear_irq(0);
  endtask

  task automatic read_ahead();
    phase_begin(0);
    read_ahead_case("ahead_table_first", AtFirst, 1'b0, RespDecerr);
    read_ahead_case("ahead_table_last", AtLast, 1'b0, RespSlverr);
    read_ahead_case("ahead_behind_descriptor_error", AtFirst, 1'b1, RespSlverr);
    phase_end(0, "read-ahead");
  endtask

  // WRITE FAULTS ON THE FIRST AND LAST RESPONSE
  // Slow write responses keep later bursts in flight when the first
  // response carries the error.
  task automatic write_points();
    phase_begin(0);
    env.port[0].b_delay_min = 150;
    env.port[0].b_delay_max = 400;
    for (int point = 0; point < 2; point++) begin
      bit last = point == 1;
      int resp = last ? RespDecerr : RespSlverr;
      string point = last ? "last" : "first";
      write_case({"write_norm_", point}, builder.attention(
                 {"write_norm_", point}, 0, OpNorm, Fp8, 128, 8, 0, 45), last, resp);
      write_case({"write_partial_", point}, builder.attention(
                 {"write_partial_", point}, 0, OpPartial, Bf16, 64, 3, 10, 58), last, resp);
      write_case({"write_merge_", point}, record_merge({"write_merge_", point}, 0, 128, 5, 4),
                 last, resp == RespSlverr ? RespDecerr : RespSlverr);
    end
    env.quiet_port(0);
    phase_end(0, "write points");
  endtask

  // INTERRUPT ENABLES
  task automatic irq_enables();
    rpa_tb_job job;
    rpa_tb_apb_driver apb = env.apb[0];
    phase_begin(0);

    // error bit set but not enabled
    apb.write_ok(AddrIrqEnable, 32'h1);
    job = builder.attention("irq_masked_error", 0, OpNorm, Fp8, 64, 2, 0, 40);
    job.regs[REG_CFG][24] = 1'b1;
    board.prepare(job);
    place_read_error(job, KindValue, AtMiddle, AtMiddle, RespDecerr);
    ring(job);
    add(builder.attention("irq_masked_error_next", 0, OpNorm, Fp8, 64, 2, 5, 30));
    board.drain(0);
    expect_irq_status(0, 32'h2, "IRQ_STATUS after a masked error");
    if (apb.vif.irq !== 1'b0) tb_error("irq high while only the done bit is enabled");
    apb.write_ok(AddrIrqEnable, 32'h3);
    wait_irq(0, 1'b1, 4);
    apb.write_ok(AddrIrqStatus, 32'h1);
    expect_irq_status(0, 32'h2, "IRQ_STATUS after clearing the done bit");
    if (apb.vif.irq !== 1'b1) tb_error("irq fell when the done bit was cleared");
    apb.write_ok(AddrIrqStatus, 32'h2);
    wait_irq(0, 1'b0, 4);

    // errors of jobs without their enable set nothing
    job = builder.attention("irq_off_read_error", 0, OpNorm, Bf16, 64, 1, 0, 40);
    board.prepare(job);
    place_read_error(job, KindKey, AtLast, AtLast, RespSlverr);
    ring(job);
    job = builder.attention("irq_off_write_error", 0, OpPartial, Fp8, 64, 1, 0, 40);
    job.write_inject_index = 0;
    job.write_inject_resp = RespSlverr;
    add(job);
    board.drain(0);
    expect_irq_status(0, 32'h0, "IRQ_STATUS after errors without their enable");
    if (apb.vif.irq !== 1'b0) tb_error("irq high after errors without their enable");

    // done bit masked, then an enabled write error raises irq
    apb.write_ok(AddrIrqEnable, 32'h2);
    job = builder.attention("irq_masked_done", 0, OpNorm, Fp8, 64, 2, 0, 20);
    job.regs[REG_CFG][24] = 1'b1;
    add(job);
    board.drain(0);
    expect_irq_status(0, 32'h1, "IRQ_STATUS after a masked good job");
    if (apb.vif.irq !== 1'b0) tb_error("irq high while only the error bit is enabled");
    job = builder.attention("irq_write_error", 0, OpNorm, Bf16, 128, 2, 0, 20);
    job.regs[REG_CFG][24] = 1'b1;
    job.write_inject_last = 1'b1;
    job.write_inject_resp = RespDecerr;
    add(job);
    fork
      watch_completion(job, 100_000);
      board.drain(0);
    join
    expect_irq_status(0, 32'h3, "IRQ_STATUS after a good job and a write error");
    clear_irq(0);
    wait_irq(0, 1'b0, 4);
    apb.write_ok(AddrIrqEnable, 32'h3);
    phase_end(0, "interrupt enables");
  endtask

  // MIXED QUEUE
  // Fourteen jobs in one queue on a busy port, with two pairs of failing
  // jobs back to back and merges of records that jobs of the same queue
  // write.
  task automatic mixed_queue(int copy, bit [31:0] irq_expected);
    int unsigned stride;
    longint records = builder.alloc_records(2, 128, 4, stride);
    rpa_tb_job job;

    job = builder.attention("mixed_clean_first", copy, OpNorm, Fp8, 64, 3, 0, 70);
    job.dump_json = 1'b1;
    job.regs[REG_CFG][24] = irq_expected[0];
    add(job);

    job = builder.attention("mixed_key_first", copy, OpNorm, Bf16, 128, 2, 5, 60);
    board.prepare(job);
    place_read_error(job, KindKey, AtFirst, AtMiddle, RespSlverr);
    ring(job);
    job = builder.attention("mixed_value_last", copy, OpNorm, Bf16, 128, 2, 0, 40);
    board.prepare(job);
    place_read_error(job, KindValue, AtLast, AtFirst, RespDecerr);
    ring(job);

    job = builder.attention("mixed_partial_0", copy, OpPartial, Fp8, 128, 4, 0, 40);
    job.set_addr(REG_OUT_LO, records);
    add(job);

    job = builder.attention("mixed_write_first", copy, OpNorm, Bf16, 64, 4, 0, 30);
    job.write_inject_index = 0;
    job.write_inject_resp = RespDecerr;
    add(job);

    job = builder.attention("mixed_descriptor", copy, OpNorm, Fp8, 64, 2, 0, 30);
    job.regs[REG_CFG][15:8] = 8'd96;
    add(job);

    job = builder.attention("mixed_query_middle", copy, OpNorm, Fp8, 128, 8, 0, 20);
    job.regs[REG_CFG][24] = irq_expected[1];
    board.prepare(job);
    place_read_error(job, KindQuery, AtMiddle, AtLast, RespSlverr);
    ring(job);

    job = builder.attention("mixed_partial_1", copy, OpPartial, Fp8, 128, 4, 40, 90);
    job.set_addr(REG_OUT_LO, records + stride);
    add(job);

    add(builder.merge("mixed_merge", copy, 128, 4, records, 2, stride));

    // every burst from the failing one on answers with the error
    job = builder.merge("mixed_merge_body_last", copy, 128, 4, records, 2, stride);
    board.prepare(job);
    place_read_error(job, KindBody, AtLast, AtLast, RespDecerr);
    job.read_inject_later = 1'b1;
    ring(job);
    job = builder.attention("mixed_table_first", copy, OpNorm, Fp8, 64, 2, 1008, 2064);
    board.prepare(job);
    place_read_error(job, KindTable, AtFirst, AtFirst, RespSlverr);
    ring(job);

    job = builder.attention("mixed_clean_bf16", copy, OpNorm, Bf16, 128, 1, 3, 33);
    job.dump_json = 1'b1;
    add(job);

    job = builder.attention("mixed_write_last", copy, OpPartial, Bf16, 64, 2, 0, 50);
    job.write_inject_last = 1'b1;
    job.write_inject_resp = RespSlverr;
    add(job);

    job = builder.attention("mixed_clean_last", copy, OpNorm, Fp8, 64, 8, 17, 80);
    job.dump_json = 1'b1;
    add(job);
  endtask

  task automatic mixed_queues();
    bit [31:0] expected[NumCopies] = '{32'h3, 32'h2};
    for (int copy = 0; copy < NumCopies; copy++) begin
      env.apb[copy].write_ok(AddrIrqEnable, 32'h3);
      phase_begin(copy);
      env.busy_port(copy);
    end
    for (int copy = 0; copy < NumCopies; copy++) mixed_queue(copy, expected[copy]);
    fork
      board.drain(0);
      board.drain(1);
    join
    foreach (phase_jobs[copy, i]) begin
      rpa_tb_job job = phase_jobs[copy][i];
      int expected_error = 0;
      if (job.read_inject_category >= 0) expected_error = 2;
      else if (job.write_inject_index >= 0 || job.write_inject_last) expected_error = 3;
      else if (job.regs[REG_CFG][15:8] == 8'd96) expected_error = 1;
      expect_error(job, expected_error);
    end
    for (int copy = 0; copy < NumCopies; copy++) begin
      env.quiet_port(copy);
      expect_irq_status(copy, expected[copy], "IRQ_STATUS after the mixed queue");
      if (env.apb[copy].vif.irq !== 1'b1) tb_error($sformatf("copy %0d: irq low after the mixed queue", copy));
      clear_irq(copy);
      wait_irq(copy, 1'b0, 4);
      phase_end(copy, "mixed queue");
    end
  endtask

  // FAULTS THAT LEAVE STATE BEHIND
  // The job behind has had its table read ahead when the running job fails
  // on a key burst. Its table blocks must survive the abort, and with
  // next_fails set its own read-ahead fails too.
  task automatic fail_after_read_ahead(string name, bit next_fails);
    rpa_tb_job running = builder.attention(name, 0, OpNorm, Fp8, 128, 4, 0, 320);
    rpa_tb_job ahead = builder.attention({name, "_ahead"}, 0, OpNorm, Bf16, 64, 2, 1008, 1040);
    rpa_tb_job next = builder.attention({name, "_next"}, 0, OpPartial, Fp8, 128, 4, 30, 75);
    int outstanding;
    int tables;

    board.prepare(running);
    place_read_error(running, KindKey, AtMiddle, AtLast, RespSlverr);
    ring(running);
    board.prepare(ahead);
    if (next_fails) begin
      ahead.read_inject_category = CatTable;
      ahead.read_inject_index = 1;
      ahead.read_inject_beat = 3;
      ahead.read_inject_resp = RespDecerr;
    end else ahead.dump_json = 1'b1;
    ring(ahead);
    add(next);
    fork
      begin
        wait_injected(running, outstanding);
        tables = tb_job_reads_issued(ahead.model_id);
      end
      board.drain(0);
    join
    tb_note($sformatf("%s: key burst %0d failed after %0d reads of the job behind", name,
                      running.read_inject_index, tables));
    if (tables < 1)
      tb_error($sformatf("%s: the job behind read no table block before the failure", name));
    expect_error(running, 2);
    expect_error(ahead, next_fails ? 2 : 0);
    expect_error(next, 0);
  endtask

  // Pages staged ahead of the failing page are never consumed, and the
  // jobs behind use other page sizes, so the rings must drain on the abort.
  task automatic ring_sizes_after_failure();
    rpa_tb_job job;
    job = builder.attention("staged_value_failure", 0, OpNorm, Bf16, 64, 2, 0, 120);
    board.prepare(job);
    place_read_error(job, KindValue, AtMiddle, AtFirst, RespSlverr);
    ring(job);
    job = builder.attention("staged_next_fp8_d64", 0, OpNorm, Fp8, 64, 3, 0, 50);
    job.dump_json = 1'b1;
    add(job);
    job = builder.attention("staged_key_failure", 0, OpPartial, Fp8, 64, 5, 9, 130);
    board.prepare(job);
    place_read_error(job, KindKey, AtMiddle, AtMiddle, RespDecerr);
    ring(job);
    job = builder.attention("staged_next_bf16_d128", 0, OpNorm, Bf16, 128, 2, 4, 40);
    job.dump_json = 1'b1;
    add(job);
    job = builder.attention("staged_next_fp8_d128", 0, OpNorm, Fp8, 128, 1, 0, 33);
    job.dump_json = 1'b1;
    add(job);
    board.drain(0);
  endtask

  // A failed partial job leaves the record in place that the merge behind
  // it reads, so the merge sees the record as it was before.
  task automatic merge_behind_failure();
    int unsigned stride;
    longint records = builder.alloc_records(3, 64, 3, stride);
    rpa_tb_job job;
    for (int i = 0; i < 3; i++) builder.synth_record(records + i * stride, 64, 3, 0);
    job = builder.attention("record_0", 0, OpPartial, Bf16, 64, 3, 0, 40);
    job.set_addr(REG_OUT_LO, records);
    add(job);
    job = builder.attention("record_1_failed", 0, OpPartial, Bf16, 64, 3, 40, 90);
    job.set_addr(REG_OUT_LO, records + stride);
    board.prepare(job);
    place_read_error(job, KindKey, AtLast, AtFirst, RespDecerr);
    ring(job);
    add(builder.merge("merge_behind_failure", 0, 64, 3, records, 3, stride));
    job = builder.merge("merge_failed_header", 0, 64, 3, records, 3, stride);
    board.prepare(job);
    place_read_error(job, KindHeader, AtLast, AtLast, RespSlverr);
    ring(job);
    job = builder.attention("after_failed_merge", 0, OpNorm, Bf16, 64, 3, 0, 30);
    job.dump_json = 1'b1;
    add(job);
    board.drain(0);
  endtask

  task automatic state_after_failure();
    phase_begin(0);
    fail_after_read_ahead("fail_after_read_ahead", 1'b0);
    fail_after_read_ahead("both_fail_after_read_ahead", 1'b1);
    ring_sizes_after_failure();
    merge_behind_failure();
    phase_end(0, "state after failure");
  endtask

  // NAN FLAG OF A FAILED JOB
  // The clean twin reads the same NaN and must set its flag. The failing
  // twin writes nothing, so its flag stays clear.
  task automatic nan_twins(rpa_tb_job clean, int kind);
    rpa_tb_job failed = clean.clone({clean.name, "_failed"});
    failed.set_addr(REG_OUT_LO, builder.alloc_out(failed.op(), failed.out_bytes()));
    add(clean);
    board.drain(0);
    if (clean.status >= 0 && clean.status[8] !== 1'b1)
      tb_error($sformatf("%s: NaN flag clear, the case needs a NaN", clean.describe()));
    board.prepare(failed);
    place_read_error(failed, kind, AtLast, AtLast, RespSlverr);
    ring(failed);
    board.drain(0);
    expect_error(failed, 2);
    if (failed.status >= 0 && failed.status[8] !== 1'b0)
      tb_error($sformatf("%s: NaN flag set on a read error", failed.describe()));
  endtask

  task automatic nan_flags();
    rpa_tb_job job;
    phase_begin(0);

    // a NaN key in token 2 poisons every head
    job = builder.attention("nan_key", 0, OpNorm, Bf16, 64, 2, 0, 80);
    set_row(row_addr(job, 1'b0, 2), Bf16, 64, 16'h7FC1);
    nan_twins(job, KindValue);

    job = builder.attention("nan_key_partial", 0, OpPartial, Fp8, 128, 3, 5, 70);
    set_row(row_addr(job, 1'b0, 20), Fp8, 128, 8'h7F);
    nan_twins(job, KindKey);

    // a NaN m in the header of record 0
    job = record_merge("nan_record", 0, 64, 2, 3);
    tb_mem_write32(job.get_addr(REG_PART_LO), 32'h7FC0_0000);
    nan_twins(job, KindBody);
    phase_end(0, "NaN flags");
  endtask

  // SET AND CLEAR IN ONE CYCLE
  // IRQ_STATUS is cleared back to back while the job completes. A set that
  // meets a clear must win, so irq must be seen high at least once. Whether
  // the two meet depends on the APB phase, so the rounds vary the job.
  task automatic irq_race(int round);
    rpa_tb_apb_driver apb = env.apb[0];
    bit failing = round % 2 == 1;
    bit [31:0] status_bit = failing ? 32'h2 : 32'h1;
    rpa_tb_job job = builder.attention($sformatf("irq_race_%0d", round), 0, OpNorm, Fp8, 64, 2,
                                       0, 20 + round);
    bit seen = 1'b0;
    bit stop = 1'b0;
    job.regs[REG_CFG][24] = 1'b1;
    board.prepare(job);
    if (failing) place_read_error(job, KindValue, AtFirst, AtFirst, RespSlverr);
    apb.write_ok(AddrIrqEnable, status_bit);
    ring(job);
    fork
      while (!stop) apb.write_ok(AddrIrqStatus, status_bit);
      begin
        longint start = cycle_count;
        while (!seen && cycle_count - start < 20_000) begin
          apb.cycles(1);
          seen = apb.vif.irq === 1'b1;
        end
        stop = 1'b1;
      end
    join
    if (!seen)
      tb_error($sformatf("%s: irq never rose while IRQ_STATUS was cleared back to back",
                         job.describe()));
    board.drain(0);
    clear_irq(0);
  endtask

  task automatic irq_races();
    phase_begin(0);
    for (int round = 0; round < 8; round++) irq_race(round);
    env.apb[0].write_ok(AddrIrqEnable, 32'h3);
    phase_end(0, "interrupt races");
  endtask

  task run();
    watchdog_cycles = $test$plusargs("ERROR_SWEEP") ? 400_000 : 160_000;
    board.job_timeout = 40_000;
    power_on();
    env.quiet_port(0);
    env.quiet_port(1);
    env.apb[0].write_ok(AddrIrqEnable, 32'h3);
    read_points();
    read_ahead();
    state_after_failure();
    nan_flags();
    write_points();
    irq_enables();
    irq_races();
    mixed_queues();
    finish_checks(count);
  endtask
endclass
