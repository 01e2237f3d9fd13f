class rpa_test_underflow extends rpa_tb_test;
  int count;

  function new(rpa_tb_env env);
    super.new(env);
  endfunction

  // K_SCALE that puts the high token near a score of 400, for a key row of
  // 448 (FP8) or 512 (BF16) against a query of ones
  function automatic bit [31:0] gap_scale(int fmt, int head_dim);
    if (fmt == Fp8) return head_dim == 128 ? 32'h3D60_0F1B : 32'h3D9E_6F03;
    return head_dim == 128 ? 32'h3D44_0D37 : 32'h3D8A_A123;
  endfunction

  // One token scores about 400 above the rest. Every other token of its
  // page and of later pages is attended with a probability that underflows
  // to zero, and tokens of earlier pages are rescaled far below.
  function automatic rpa_tb_job peaked(string name, int op, int fmt, int head_dim, int heads,
                                       int unsigned tok_end, int high_token);
    rpa_tb_job job;
    longint query;
    builder.k_scale = gap_scale(fmt, head_dim);
    builder.key_profile.exp_lo = -3;
    builder.key_profile.exp_hi = -1;
    builder.masked_special_permille = 1000;
    job = builder.attention(name, 0, op, fmt, head_dim, heads, 0, tok_end);
    builder.k_scale = 0;
    builder.key_profile.exp_lo = -3;
    builder.key_profile.exp_hi = 2;
    builder.masked_special_permille = 150;

    query = job.get_addr(REG_Q_LO);
    for (int j = 0; j < heads * head_dim; j++) set_elem(query, Bf16, j, 16'h3F80);
    set_row(row_addr(job, 0, high_token), fmt, head_dim, fmt == Fp8 ? 8'h7E : 16'h4400);
    job.dump_json = op == OpNorm;
    return job;
  endfunction

  function automatic int out_elem(rpa_tb_job job, int head, int elem);
    longint out = job.get_addr(REG_OUT_LO);
    if (job.op() == OpPartial)
      return tb_mem_read32(out + 256 + 4 * (head * job.head_dim() + elem));
    return tb_mem_read32(out + 2 * (head * job.head_dim() + elem)) & 16'hFFFF;
  endfunction

  function automatic bit is_nan(rpa_tb_job job, int bits);
    if (job.op() == OpPartial) return bits[30:23] == 8'hFF && bits[22:0] != 0;
    return bits[14:7] == 8'hFF && bits[6:0] != 0;
  endfunction

  function automatic int infinity(rpa_tb_job job, bit negative);
    if (job.op() == OpPartial) return negative ? 32'hFF80_0000 : 32'h7F80_0000;
    return negative ? 16'hFF80 : 16'h7F80;
  endfunction

  // Expected output elements from the rule alone: kinds are 0 finite,
  // 1 NaN, 2 plus infinity and 3 minus infinity, for every head.
  task automatic run_checked(rpa_tb_job job, int kinds[int], bit nan_flag);
    int errors = 0;
    one(job);
    if (status_error(job) != 0) return;
    if (job.status[8] != nan_flag) begin
      tb_error($sformatf("%s: NaN flag %0d, the underflow rule gives %0d", job.describe(),
                         job.status[8], nan_flag));
    end
    for (int head = 0; head < job.heads(); head++)
      for (int elem = 0; elem < job.head_dim(); elem++) begin
        int kind = kinds.exists(elem) ? kinds[elem] : 0;
        int seen = out_elem(job, head, elem);
        bit ok;
        case (kind)
          1: ok = is_nan(job, seen);
          2: ok = seen == infinity(job, 1'b0);
          3: ok = seen == infinity(job, 1'b1);
          default: ok = !is_nan(job, seen) && seen != infinity(job, 1'b0) && seen != infinity(job, 1'b1);
        endcase
        if (!ok && errors++ == 0)
          tb_error($sformatf("%s: head %0d element %0d is 0x%0h, the underflow rule gives kind %0d",
                             job.describe(), head, elem, seen, kind));
      end
  endtask

  task automatic one(rpa_tb_job job);
    env.run_job(job);
    count++;
    expect_error(job, 0);
  endtask

  // NaN IN AN UNDERFLOWED TOKEN
  task automatic nan_values();
    rpa_tb_job job;
    int every[int];
    for (int j = 0; j < 128; j++) every[j] = 1;

    // token 33 lies in the page after the high token's page
    job = peaked("underflow_nan_fp8_d128", OpNorm, Fp8, 128, 2, 60, 18);
    set_row(row_addr(job, 1, 33), Fp8, 128, 8'h7F);
    run_checked(job, every, 1'b1);

    // tokens 36 and 43 share the high token's page
    job = peaked("underflow_nan_fp8_d64_partial", OpPartial, Fp8, 64, 8, 45, 40);
    set_row(row_addr(job, 1, 36), Fp8, 64, 8'hFF);
    set_row(row_addr(job, 1, 43), Fp8, 64, 8'h7F);
    run_checked(job, every, 1'b1);

    // one NaN element only, in a BF16 value
    begin
      int column[int];
      column[17] = 1;
      job = peaked("underflow_nan_bf16_d64", OpNorm, Bf16, 64, 3, 40, 21);
      set_elem(row_addr(job, 1, 30), Bf16, 17, 16'hFFC3);
      run_checked(job, column, 1'b1);
    end
  endtask

  // INFINITY IN AN UNDERFLOWED TOKEN
  task automatic infinite_values();
    rpa_tb_job job;
    int kinds[int];

    // tokens 7 and 9 share the high token's page, token 20 is a page later
    kinds[4] = 2;
    kinds[5] = 3;
    kinds[9] = 2;
    job = peaked("underflow_inf_bf16_d64", OpNorm, Bf16, 64, 2, 40, 5);
    set_elem(row_addr(job, 1, 7), Bf16, 4, 16'h7F80);
    set_elem(row_addr(job, 1, 9), Bf16, 5, 16'hFF80);
    set_elem(row_addr(job, 1, 20), Bf16, 9, 16'h7F80);
    run_checked(job, kinds, 1'b0);

    // Both infinities in underflowed tokens give NaN. Token 2 comes before
    // the high token with a normal probability, and its infinity survives
    // the rescale.
    kinds.delete();
    kinds[0] = 1;
    kinds[1] = 3;
    job = peaked("underflow_inf_cancel_bf16_d128", OpNorm, Bf16, 128, 3, 50, 30);
    set_elem(row_addr(job, 1, 31), Bf16, 0, 16'h7F80);
    set_elem(row_addr(job, 1, 45), Bf16, 0, 16'hFF80);
    set_elem(row_addr(job, 1, 2), Bf16, 1, 16'hFF80);
    run_checked(job, kinds, 1'b1);

    kinds.delete();
    kinds[7] = 3;
    job = peaked("underflow_inf_bf16_d128_partial", OpPartial, Bf16, 128, 1, 33, 16);
    set_elem(row_addr(job, 1, 32), Bf16, 7, 16'hFF80);
    run_checked(job, kinds, 1'b0);
  endtask

  task run();
    watchdog_cycles = 1_000_000;
    error_limit = 60;
    power_on();
    env.quiet_port(0);
    nan_values();
    infinite_values();
    finish_checks(count);
  endtask
endclass
