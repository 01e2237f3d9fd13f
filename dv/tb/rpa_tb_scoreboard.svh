class rpa_tb_scoreboard;
  rpa_tb_apb_driver apb[NumCopies];
  rpa_tb_job pending[NumCopies][$];
  int tail[NumCopies];
  bit [31:0] staged[NumCopies][NumDescRegs];
  bit staged_valid[NumCopies];
  int poll_interval = 48;
  longint job_timeout = 400_000;
  bit check_queue_reg = 1;
  int jobs_checked;
  int jobs_failed;

  function new(rpa_tb_apb_driver apb0, rpa_tb_apb_driver apb1);
    apb[0] = apb0;
    apb[1] = apb1;
  endfunction

  // changed registers and a random few
  task automatic stage(rpa_tb_job job);
    int copy = job.copy;
    foreach (job.regs[i])
      if (!staged_valid[copy] || staged[copy][i] != job.regs[i] || chance(5)) begin
        apb[copy].write_ok(AddrDesc + 12'(4 * i), job.regs[i]);
        staged[copy][i] = job.regs[i];
      end
    staged_valid[copy] = 1'b1;
  endtask

  task automatic check_queue(int copy);
    bit [31:0] value;
    bit [31:0] expected;
    int count = pending[copy].size();
    int oldest = count > 0 ? pending[copy][0].slot : tail[copy];
    expected = 32'(count) | (32'(oldest) << 8) | (32'(tail[copy]) << 16) | (32'(count == QueueDepth) << 24);
    apb[copy].read_ok(AddrQueue, value);
    if (value !== expected)
      tb_error($sformatf("copy %0d: QUEUE reads 0x%08h, expected 0x%08h", copy, value, expected));
  endtask

  task automatic prepare(rpa_tb_job job);
    stage(job);
    job.model_id = tb_job_register(job.copy, job.packed_regs());
  endtask

  // A doorbell into a full queue must be refused.
  task automatic ring(rpa_tb_job job);
    int copy = job.copy;
    bit full = pending[copy].size() == QueueDepth;
    bit slverr;
    if (job.read_inject_category >= 0) begin
      tb_job_inject_read(job.model_id, job.read_inject_category, job.read_inject_index,
                         job.read_inject_resp, int'(job.read_inject_later));
      tb_job_inject_read_beat(job.model_id, job.read_inject_beat);
    end
    if (job.write_inject_index >= 0)
      tb_job_inject_write(job.model_id, job.write_inject_index, job.write_inject_resp);
    if (job.write_inject_last) tb_job_inject_write_last(job.model_id, job.write_inject_resp);
    apb[copy].write(AddrDoorbell, $urandom, slverr);
    job.doorbell_cycle = cycle_count;
    if (full || slverr) begin
      if (!full) tb_error($sformatf("doorbell of %s refused", job.describe()));
      if (!slverr) tb_error($sformatf("doorbell of %s into a full queue accepted", job.describe()));
      job.refused = 1'b1;
      tb_job_forget(job.model_id);
      return;
    end
    job.slot   = tail[copy];
    tail[copy] = (tail[copy] + 1) % QueueDepth;
    pending[copy].push_back(job);
    if (check_queue_reg) check_queue(copy);
  endtask

  task automatic submit(rpa_tb_job job);
    prepare(job);
    ring(job);
  endtask

  // Reads every queued entry, newest first. States must not increase along
  // the queue, and at most one entry may be running. Reading newest first
  // keeps that rule sound while states move on between reads.
  task automatic read_states(int copy, output bit [31:0] oldest_status);
    int last_state = 0;
    int running = 0;
    oldest_status = '0;
    for (int i = pending[copy].size() - 1; i >= 0; i--) begin
      bit [31:0] status;
      int state;
      rpa_tb_job job = pending[copy][i];
      apb[copy].read_ok(AddrJobStatus + 12'(4 * job.slot), status);
      state = int'(status[1:0]);
      if (state == 0)
        tb_error($sformatf("%s: occupied entry %0d reads free", job.describe(), job.slot));
      if (state < last_state)
        tb_error($sformatf(
                 "%s: entry %0d state %0d behind a later entry in state %0d",
                 job.describe(),
                 job.slot,
                 state,
                 last_state
                 ));
      if (state == 2) running++;
      last_state = state;
      oldest_status = status;
    end
    if (running > 1) tb_error($sformatf("copy %0d: %0d entries running at once", copy, running));
  endtask

  task automatic wait_oldest(int copy, output bit [31:0] status);
    longint start = cycle_count;
    forever begin
      read_states(copy, status);
      if (status[1:0] == 2'd3) break;
      if (cycle_count - start > job_timeout) begin
        tb_error($sformatf(
                 "%s: not done after %0d cycles (status 0x%08h)",
                 pending[copy][0].describe(),
                 job_timeout,
                 status
                 ));
        break;
      end
      apb[copy].cycles(poll_interval);
    end
  endtask

  // COMPLETION CHECKS
  function automatic void check_job(rpa_tb_job job, bit [31:0] status);
    int errors_before = error_count;
    int expected_nan;
    int expected_err = tb_job_evaluate(job.model_id, expected_nan);
    int err = int'(status[5:4]);
    bit nan = status[8];
    string what = job.describe();

    if (status[1:0] != 2'd3)
      tb_error($sformatf("%s: checked while in state %0d", what, status[1:0]));
    if ((status & ~32'h0000_0133) != 0)
      tb_error($sformatf("%s: JOB_STATUS 0x%08h has reserved bits set", what, status));
    if (err != expected_err)
      tb_error($sformatf("%s: error code %0d, expected %0d", what, err, expected_err));
    if (expected_err == 0 || expected_err == 3) begin
      if (nan != expected_nan[0])
        tb_error($sformatf("%s: NaN flag %0d, expected %0d", what, nan, expected_nan));
      if (tb_job_check_output(job.model_id) != 0)
        tb_error($sformatf("%s: output differs from the model", what));
    end else begin
      int written = tb_job_written_bytes(job.model_id);
      if (written != 0) tb_error($sformatf("%s: failed job wrote %0d output bytes", what, written));
      if (expected_err == 1 && nan)
        tb_error($sformatf("%s: NaN flag set on a descriptor error", what));
    end
    if (tb_job_check_reads(job.model_id) != 0)
      tb_error($sformatf("%s: read or write bursts incomplete", what));
    job.status = int'(status);
    jobs_checked++;
    if (error_count != errors_before) begin
      jobs_failed++;
      return;
    end
    if (job.dump_json && err == 0 && json_path != "")
      tb_json_dump(json_path, job.name, job.packed_regs(), job.get_addr(REG_OUT_LO));
    tb_note($sformatf("checked %s: error %0d NaN %0d", what, err, nan));
  endfunction

  task automatic retire_oldest(int copy);
    bit slverr;
    rpa_tb_job job = pending[copy][0];
    apb[copy].write(AddrRetire, $urandom, slverr);
    if (slverr) tb_error($sformatf("%s: RETIRE refused", job.describe()));
    void'(pending[copy].pop_front());
    tb_job_retire(job.model_id);
    apb[copy].expect_read(AddrJobStatus + 12'(4 * job.slot), 32'h0,
                          "JOB_STATUS of a retired entry");
    if (check_queue_reg) check_queue(copy);
  endtask

  task automatic complete_oldest(int copy);
    bit [31:0] status;
    rpa_tb_job job;
    if (pending[copy].size() == 0) return;
    job = pending[copy][0];
    wait_oldest(copy, status);
    if (status[1:0] != 2'd3) return;
    check_job(job, status);
    retire_oldest(copy);
  endtask

  task automatic drain(int copy);
    while (pending[copy].size() > 0) complete_oldest(copy);
  endtask

  // queue, staging and port records lost to a reset
  function void forget_copy(int copy);
    pending[copy].delete();
    tail[copy] = 0;
    staged_valid[copy] = 1'b0;
    tb_port_reset(copy);
  endfunction
endclass
