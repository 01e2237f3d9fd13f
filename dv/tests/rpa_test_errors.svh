class rpa_test_errors extends rpa_tb_test;
  int count;
  rpa_tb_apb_driver apb;

  function new(rpa_tb_env env);
    super.new(env);
    apb = env.apb[0];
  endfunction

  // REGISTER ACCESS
  task automatic registers();
    bit [11:0] unmapped[8] = '{
        12'h01C,
        12'h030,
        12'h03C,
        12'h094,
        12'h0FC,
        12'h140,
        12'h800,
        12'hFFC
    };
    bit [11:0] write_only[3] = '{AddrDoorbell, AddrRetire, AddrCntClear};
    bit [31:0] data;
    bit slverr;

    apb.expect_read(AddrId | 12'h003, IdValue, "ID with paddr[1:0] set");
    apb.expect_read(AddrRefused, 32'h0, "REFUSED after reset");
    foreach (unmapped[i]) begin
      apb.read(unmapped[i], data, slverr);
      if (!slverr || data != 0)
        tb_error($sformatf(
                 "read of unmapped 0x%03h: PSLVERR %0d data 0x%08h", unmapped[i], slverr, data));
      apb.write(unmapped[i], $urandom, slverr);
      if (!slverr)
        tb_error($sformatf("write to unmapped 0x%03h completed without PSLVERR", unmapped[i]));
    end
    foreach (write_only[i]) apb.expect_read(write_only[i], 32'h0, "write-only register");
    board.check_queue(0);

    // staging read-back
    for (int i = 0; i < NumDescRegs; i++) begin
      bit [11:0] addr = AddrDesc + 12'(4 * i);
      bit [31:0] value = $urandom;
      apb.write_ok(addr, 32'hFFFF_FFFF);
      apb.expect_read(addr, desc_reg_mask(i), $sformatf("staging register %0d after all ones", i));
      apb.write_ok(addr, value);
      apb.expect_read(addr, value & desc_reg_mask(i), $sformatf("staging register %0d", i));
    end
    board.staged_valid[0] = 1'b0;

    // partial strobes are refused and change nothing
    apb.write_ok(AddrDesc, 32'h0001_4000);
    apb.access(1'b1, AddrDesc, 32'h0008_8011, 4'b0011, data, slverr);
    if (!slverr) tb_error("CFG write with strobes 0011 completed without PSLVERR");
    apb.expect_read(AddrDesc, 32'h0001_4000, "CFG after a refused write");
    apb.access(1'b1, AddrIrqEnable, 32'h3, 4'b0001, data, slverr);
    if (!slverr) tb_error("IRQ_ENABLE write with strobes 0001 completed without PSLVERR");
    apb.expect_read(AddrIrqEnable, 32'h0, "IRQ_ENABLE after a refused write");
    apb.access(1'b1, AddrDoorbell, 32'h1, 4'b1110, data, slverr);
    if (!slverr) tb_error("DOORBELL with strobes 1110 completed without PSLVERR");
    board.check_queue(0);
  endtask

  // INTERRUPT
  task automatic wait_irq(bit level, int limit);
    int waited = 0;
    while (apb.vif.irq !== level && waited < limit) begin
      apb.cycles(1);
      waited++;
    end
    if (apb.vif.irq !== level)
      tb_error($sformatf("irq did not go to %0d within %0d cycles", level, limit));
  endtask

  task automatic interrupts();
    rpa_tb_job job;

    apb.write_ok(AddrIrqEnable, 32'h3);
    apb.expect_read(AddrIrqEnable, 32'h3, "IRQ_ENABLE");
    job = builder.attention("irq_done", 0, OpNorm, Fp8, 64, 2, 0, 30);
    job.regs[REG_CFG][24] = 1'b1;
    board.submit(job);
    wait_irq(1'b1, 100_000);
    apb.expect_read(AddrIrqStatus, 32'h1, "IRQ_STATUS after a good job");
    apb.write_ok(AddrIrqStatus, 32'h2);
    apb.expect_read(AddrIrqStatus, 32'h1, "IRQ_STATUS after clearing the other bit");
    apb.write_ok(AddrIrqStatus, 32'h1);
    apb.expect_read(AddrIrqStatus, 32'h0, "IRQ_STATUS after clearing");
    wait_irq(1'b0, 4);
    board.drain(0);
    count++;

    job = builder.attention("irq_error", 0, OpNorm, Fp8, 64, 2, 0, 30);
    job.regs[REG_CFG] = job.regs[REG_CFG] | 32'h0100_0003;
    board.submit(job);
    wait_irq(1'b1, 10_000);
    apb.expect_read(AddrIrqStatus, 32'h2, "IRQ_STATUS after a descriptor error");
    apb.write_ok(AddrIrqStatus, 32'h3);
    wait_irq(1'b0, 4);
    board.drain(0);
    count++;

    job = builder.attention("irq_disabled_job", 0, OpNorm, Fp8, 64, 2, 0, 30);
    env.run_job(job);
    apb.expect_read(AddrIrqStatus, 32'h0, "IRQ_STATUS after a job without its enable");
    if (apb.vif.irq !== 1'b0) tb_error("irq high without a status bit");
    count++;

    apb.write_ok(AddrIrqEnable, 32'h0);
    job = builder.attention("irq_masked", 0, OpNorm, Bf16, 64, 1, 0, 20);
    job.regs[REG_CFG][24] = 1'b1;
    env.run_job(job);
    apb.expect_read(AddrIrqStatus, 32'h1, "IRQ_STATUS with IRQ_ENABLE clear");
    if (apb.vif.irq !== 1'b0) tb_error("irq high while IRQ_ENABLE is clear");
    apb.write_ok(AddrIrqEnable, 32'h1);
    wait_irq(1'b1, 4);
    apb.write_ok(AddrIrqStatus, 32'h1);
    wait_irq(1'b0, 4);
    apb.write_ok(AddrIrqEnable, 32'h0);
    count++;
  endtask

  // READ ERRORS
  // other port bursts in flight when the error burst is taken
  task automatic wait_error_issued(rpa_tb_job job, output int outstanding);
    int waited = 0;
    outstanding = tb_job_inject_outstanding(job.model_id);
    while (outstanding < 0 && waited < 200_000) begin
      apb.cycles(8);
      waited += 8;
      outstanding = tb_job_inject_outstanding(job.model_id);
    end
    if (outstanding < 0)
      tb_error($sformatf("%s: the error burst was never issued", job.describe()));
  endtask

  task automatic read_error(string name, rpa_tb_job job, int category, int position, int resp,
                            int min_outstanding);
    rpa_tb_job next = builder.attention({name, "_next"}, 0, OpNorm, Fp8, 64, 3, 0, 90);
    int bursts;
    int outstanding;
    board.prepare(job);
    bursts = tb_job_burst_count(job.model_id, category);
    if (bursts == 0)
      tb_error($sformatf("%s: no burst of category %0d to fail", job.describe(), category));
    job.read_inject_category = category;
    job.read_inject_index = position < 0 ? bursts / 2 : (position < bursts ? position : bursts - 1);

    // move to a K burst when a key burst is wanted
    if (category == CatKv)
      while (job.read_inject_index < bursts - 1 && !key_burst(
          job, job.read_inject_index
      ))
        job.read_inject_index++;
    job.read_inject_resp = resp;
    board.ring(job);
    board.submit(next);
    wait_error_issued(job, outstanding);
    tb_note($sformatf(
            "%s: error on burst %0d of %0d with %0d other bursts outstanding",
            name,
            job.read_inject_index,
            bursts,
            outstanding
            ));
    if (outstanding < min_outstanding)
      tb_error($sformatf(
               "%s: only %0d bursts outstanding at the error, the case needs %0d",
               name,
               outstanding,
               min_outstanding
               ));
    board.drain(0);
    expect_error(job, 2);
    expect_error(next, 0);
    count += 2;
  endtask

  task automatic read_errors();
    int unsigned stride;
    longint records;
    rpa_tb_job job;

    read_error("key_error", builder.attention("key_error", 0, OpNorm, Bf16, 128, 2, 0, 400), CatKv,
               -1, RespSlverr, 4);

    // entries of pages 62 and 63 sit in the first table block, 64 to 68 in the second
    read_error("table_error", builder.attention("table_error", 0, OpNorm, Fp8, 64, 2, 1000, 1100),
               CatTable, 1, RespDecerr, 0);
    read_error("first_table_error", builder.attention(
               "first_table_error", 0, OpPartial, Fp8, 128, 1, 0, 80), CatTable, 0, RespSlverr, 0);
    read_error("query_error", builder.attention("query_error", 0, OpNorm, Fp8, 128, 8, 0, 60),
               CatQuery, 7, RespSlverr, 0);

    records = builder.alloc_records(4, 64, 2, stride);
    for (int i = 0; i < 4; i++) builder.synth_record(records + i * stride, 64, 2, 0);
    job = builder.merge("partial_read_error", 0, 64, 2, records, 4, stride);
    read_error("partial_read_error", job, CatPartial, 5, RespDecerr, 0);
  endtask

  // Every burst of the failed job from the first error on answers with an
  // error. The next doorbell reuses the failed job's entry as soon as it is
  // retired, so a late error response must not reach the new job.
  task automatic entry_reuse();
    rpa_tb_job failed = builder.attention("errors_to_the_end", 0, OpNorm, Bf16, 128, 4, 0, 300);
    rpa_tb_job reuse = builder.attention("entry_reuse", 0, OpNorm, Fp8, 64, 2, 0, 60);
    bit [31:0] status;
    int outstanding;

    board.prepare(failed);
    failed.read_inject_category = CatKv;
    failed.read_inject_index = tb_job_burst_count(failed.model_id, CatKv) / 3;
    failed.read_inject_resp = RespSlverr;
    failed.read_inject_later = 1'b1;
    board.ring(failed);
    for (int i = 1; i < QueueDepth; i++) begin
      rpa_tb_job filler = failed.clone($sformatf("reuse_filler_%0d", i));
      filler.regs[REG_CFG][1:0] = 2'd3;
      board.submit(filler);
    end
    board.prepare(reuse);
    wait_error_issued(failed, outstanding);
    tb_note($sformatf(
            "errors_to_the_end: first error with %0d other bursts outstanding", outstanding));

    do apb.read_ok(AddrJobStatus + 12'(4 * failed.slot), status); while (status[1:0] != 2'd3);
    board.complete_oldest(0);
    board.ring(reuse);
    if (reuse.slot != failed.slot)
      tb_error($sformatf(
               "entry_reuse took entry %0d, not the failed entry %0d", reuse.slot, failed.slot));
    board.drain(0);
    expect_error(failed, 2);
    expect_error(reuse, 0);
    count += QueueDepth + 1;
  endtask

  // WRITE ERRORS
  task automatic write_errors();
    rpa_tb_job job;
    job = builder.attention("write_error", 0, OpNorm, Fp8, 128, 8, 0, 50);
    job.write_inject_index = 1;
    job.write_inject_resp = RespSlverr;
    env.run_job(job);
    expect_error(job, 3);

    job = builder.attention("write_error_header", 0, OpPartial, Bf16, 64, 3, 0, 50);
    job.write_inject_index = 0;
    job.write_inject_resp = RespDecerr;
    env.run_job(job);
    expect_error(job, 3);

    job = builder.attention("write_error_last", 0, OpNorm, Fp8, 64, 3, 0, 20);
    job.write_inject_index = 1;
    job.write_inject_resp = RespSlverr;
    env.run_job(job);
    expect_error(job, 3);
    count += 3;
  endtask

  // DESCRIPTOR CHECKS
  function automatic rpa_tb_job broken(rpa_tb_job base, string name, int reg_index,
                                       bit [31:0] value);
    rpa_tb_job job = base.clone(name);
    job.regs[reg_index] = value;
    return job;
  endfunction

  task automatic descriptor_errors();
    rpa_tb_job norm = builder.attention("desc_norm", 0, OpNorm, Fp8, 64, 2, 0, 20);
    rpa_tb_job part = builder.attention("desc_partial", 0, OpPartial, Fp8, 64, 2, 0, 20);
    rpa_tb_job merge;
    rpa_tb_job bad[$];
    rpa_tb_job good[$];
    int unsigned stride;
    longint records = builder.alloc_records(2, 64, 2, stride);
    bit [31:0] cfg = norm.regs[REG_CFG];
    for (int i = 0; i < 2; i++) builder.synth_record(records + i * stride, 64, 2, 0);
    merge = builder.merge("desc_merge", 0, 64, 2, records, 2, stride);

    bad.push_back(broken(norm, "op_3", REG_CFG, cfg | 32'h3));
    bad.push_back(broken(norm, "fmt_2", REG_CFG, (cfg & ~32'h30) | 32'h20));
    bad.push_back(broken(part, "fmt_3_partial", REG_CFG, part.regs[REG_CFG] | 32'h30));
    bad.push_back(broken(merge, "fmt_3_merge", REG_CFG, merge.regs[REG_CFG] | 32'h30));
    bad.push_back(broken(norm, "d_96", REG_CFG, (cfg & ~32'hFF00) | 32'h6000));
    bad.push_back(broken(norm, "d_0", REG_CFG, cfg & ~32'hFF00));
    bad.push_back(broken(norm, "d_255", REG_CFG, cfg | 32'hFF00));
    bad.push_back(broken(norm, "g_0", REG_CFG, cfg & ~32'hF_0000));
    bad.push_back(broken(norm, "g_9", REG_CFG, (cfg & ~32'hF_0000) | 32'h9_0000));
    bad.push_back(broken(merge, "g_15_merge", REG_CFG, merge.regs[REG_CFG] | 32'hF_0000));
    bad.push_back(broken(norm, "tok_end_below_begin", REG_TOK_BEGIN, norm.regs[REG_TOK_END] + 1));
    bad.push_back(broken(norm, "bt_addr_4", REG_BT_LO, norm.regs[REG_BT_LO] + 4));
    bad.push_back(broken(norm, "k_base_32", REG_K_LO, norm.regs[REG_K_LO] + 32));
    bad.push_back(broken(part, "v_base_128", REG_V_LO, part.regs[REG_V_LO] + 128));
    bad.push_back(broken(norm, "page_stride_64", REG_PAGE_STRIDE, norm.regs[REG_PAGE_STRIDE] + 64));
    bad.push_back(broken(norm, "q_addr_64", REG_Q_LO, norm.regs[REG_Q_LO] + 64));
    bad.push_back(broken(norm, "out_addr_64", REG_OUT_LO, norm.regs[REG_OUT_LO] + 64));
    bad.push_back(broken(part, "partial_out_addr_128", REG_OUT_LO, part.regs[REG_OUT_LO] + 128));
    bad.push_back(broken(merge, "merge_out_addr_32", REG_OUT_LO, merge.regs[REG_OUT_LO] + 32));
    bad.push_back(broken(merge, "part_count_0", REG_PART_COUNT, 0));
    bad.push_back(broken(merge, "part_count_17", REG_PART_COUNT, 17));
    bad.push_back(broken(merge, "part_addr_128", REG_PART_LO, merge.regs[REG_PART_LO] + 128));
    bad.push_back(broken(merge, "part_stride_16", REG_PART_STRIDE, merge.regs[REG_PART_STRIDE] + 16
                  ));

    // fields that an op does not use are not checked
    good.push_back(broken(norm, "norm_part_count_0", REG_PART_COUNT, 0));
    good.push_back(broken(part, "partial_part_addr_8", REG_PART_LO, 32'h0000_0008));
    good.push_back(broken(merge, "merge_bt_addr_4", REG_BT_LO, 32'h0000_0004));
    good.push_back(broken(merge, "merge_tok_end_below", REG_TOK_END, 0));
    good.push_back(broken(merge, "merge_q_addr_2", REG_Q_LO, 32'h0000_0002));
    good.push_back(broken(norm, "norm_part_stride_8", REG_PART_STRIDE, 32'h8));
    foreach (good[i])
      good[i].set_addr(REG_OUT_LO, builder.alloc_out(good[i].op(), good[i].out_bytes()));

    // a batch of bad descriptors, with good jobs in between
    for (int i = 0; i < bad.size(); i++) begin
      if (i % 4 == 0 && i / 4 < good.size()) board.submit(good[i/4]);
      board.submit(bad[i]);
      if (board.pending[0].size() >= 12) board.drain(0);
    end
    board.drain(0);
    foreach (bad[i]) expect_error(bad[i], 1);
    foreach (good[i]) expect_error(good[i], 0);
    count += bad.size() + good.size();
  endtask

  // QUEUE FULL
  task automatic queue_full();
    rpa_tb_job stalled = builder.attention("stalled", 0, OpNorm, Fp8, 64, 1, 0, 30);
    rpa_tb_job extra = builder.attention("refused", 0, OpNorm, Fp8, 64, 1, 0, 30);
    bit [31:0] refused_before;
    bit [31:0] queue_value;
    bit slverr;

    env.port[0].hold_reads = 1'b1;
    board.submit(stalled);
    for (int i = 1; i < QueueDepth; i++) begin
      rpa_tb_job job = stalled.clone($sformatf("filler_%0d", i));
      job.regs[REG_CFG] = job.regs[REG_CFG] | 32'h3;
      board.submit(job);
    end
    apb.read_ok(AddrQueue, queue_value);
    if (queue_value[24] !== 1'b1 || queue_value[4:0] != 5'd16)
      tb_error($sformatf("QUEUE 0x%08h with 16 entries occupied", queue_value));

    apb.write(AddrRetire, 32'h1, slverr);
    if (!slverr) tb_error("RETIRE of a running entry completed without PSLVERR");
    board.check_queue(0);

    apb.read_ok(AddrRefused, refused_before);
    board.submit(extra);
    if (!extra.refused) tb_error("doorbell into a full queue was not refused");
    apb.expect_read(AddrRefused, refused_before + 1, "REFUSED after a refused doorbell");
    board.check_queue(0);

    env.port[0].hold_reads = 1'b0;
    board.drain(0);
    count += QueueDepth;
    apb.write(AddrRetire, 32'h1, slverr);
    if (!slverr) tb_error("RETIRE of an empty queue completed without PSLVERR");
    board.check_queue(0);
  endtask

  task run();
    watchdog_cycles = 2_000_000;
    power_on();
    env.quiet_port(0);
    registers();
    interrupts();
    read_errors();
    entry_reuse();
    write_errors();
    descriptor_errors();
    queue_full();
    finish_checks(count);
  endtask
endclass
