class rpa_test_corners extends rpa_tb_test;
  int count;

  function new(rpa_tb_env env);
    super.new(env);
  endfunction

  task automatic one(rpa_tb_job job);
    env.run_job(job);
    count++;
  endtask

  // TOKEN RANGES
  task automatic ranges();
    one(builder.attention("one_token", 0, OpNorm, Fp8, 128, 2, 0, 1));
    one(builder.attention("one_token_mid_page", 0, OpNorm, Bf16, 64, 3, 37, 38));
    one(builder.attention("tokens_17", 0, OpNorm, Bf16, 64, 4, 0, 17));
    one(builder.attention("page_plus_one", 0, OpNorm, Fp8, 64, 3, 0, 33));
    one(builder.attention("window_in_page", 0, OpNorm, Bf16, 128, 2, 0, 60, 21));
    one(builder.attention("begin_in_page", 0, OpNorm, Fp8, 128, 5, 5, 45));
    one(builder.attention("window_below_begin", 0, OpPartial, Fp8, 64, 2, 40, 70, 13));
  endtask

  // Empty jobs queued between normal ones, so their markers travel with
  // real traffic on both sides.
  task automatic empty_ranges();
    rpa_tb_job jobs[$];
    jobs.push_back(builder.attention("before_empty", 0, OpNorm, Fp8, 64, 2, 0, 50));
    jobs.push_back(builder.attention("empty_equal", 0, OpNorm, Bf16, 128, 3, 30, 30));
    jobs.push_back(builder.attention("empty_window", 0, OpNorm, Fp8, 64, 8, 10, 40, 40));
    jobs.push_back(builder.attention("empty_partial", 0, OpPartial, Fp8, 128, 3, 64, 64));
    jobs.push_back(builder.attention("after_empty", 0, OpNorm, Bf16, 64, 5, 3, 70));
    run_all(jobs);
    count += jobs.size();
  endtask

  // PAGES AND ADDRESSES
  task automatic pages();
    builder.duplicate_page = 1'b1;
    one(builder.attention("same_physical_page", 0, OpNorm, Fp8, 128, 2, 0, 64));
    one(builder.attention("same_physical_page_bf16", 0, OpPartial, Bf16, 64, 3, 7, 50));
    builder.duplicate_page   = 1'b0;

    // page numbers near 2^32, so n * PAGE_STRIDE passes 2^40
    builder.page_number_base = 64'hFFFF_FE00;
    one(builder.attention("large_page_numbers", 0, OpNorm, Bf16, 128, 2, 0, 40));
    builder.page_number_base = 0;

    // regions that wrap past the top of the address space
    begin
      longint saved = builder.cursor;
      builder.cursor = AddrMask + 1 - 24 * 1024;
      one(builder.attention("address_wrap", 0, OpNorm, Fp8, 128, 2, 0, 70));
      builder.cursor = saved;
    end
  endtask

  // Odd G at d = 64 ends on a half burst, at either 128-byte offset.
  task automatic short_writes();
    builder.odd_half_out   = 1'b1;
    builder.odd_half_query = 1'b1;
    one(builder.attention("g1_d64_odd_half", 0, OpNorm, Fp8, 64, 1, 0, 25));
    one(builder.attention("g3_d64_odd_half", 0, OpNorm, Bf16, 64, 3, 0, 25));
    one(builder.attention("g5_d64_odd_half", 0, OpNorm, Fp8, 64, 5, 0, 25));
    builder.odd_half_out   = 1'b0;
    builder.odd_half_query = 1'b0;
    one(builder.attention("g7_d64", 0, OpNorm, Bf16, 64, 7, 0, 25));

    // write responses far slower than the polling, so a job that is done
    // before its last B shows up
    env.port[0].b_delay_min = 1500;
    env.port[0].b_delay_max = 1600;
    one(builder.attention("slow_write_response", 0, OpPartial, Fp8, 128, 3, 0, 20));
    env.port[0].b_delay_min = 0;
    env.port[0].b_delay_max = 0;
  endtask

  // A BF16 page size right behind an FP8 one at d = 128 and FP8 again after
  // it, all queued, so the staging rings change size between jobs in flight.
  task automatic staging_sizes();
    rpa_tb_job jobs[$];
    jobs.push_back(builder.attention("fp8_before_bf16", 0, OpNorm, Fp8, 128, 8, 0, 48));
    jobs.push_back(builder.attention("bf16_after_fp8", 0, OpNorm, Bf16, 128, 1, 0, 1));
    jobs.push_back(builder.attention("fp8_after_bf16", 0, OpPartial, Fp8, 64, 2, 0, 40));
    run_all(jobs);
    count += jobs.size();
  endtask

  // Queries and outputs of G = 7, d = 64 packed at 896 bytes, so buffers
  // start off 256-byte boundaries and one of each crosses a 4 KiB boundary.
  task automatic packed_buffers();
    localparam int Packed = 896;
    rpa_tb_job jobs[$];
    longint queries = builder.alloc(3 * 4096, 4096) + 4096 - Packed - 384;
    longint outputs = builder.alloc(3 * 4096, 4096) + 4096 - Packed - 384;
    for (int i = 0; i < 5; i++) begin
      rpa_tb_job job = builder.attention(
          $sformatf("packed_%0d", i), 0, OpNorm, rand_range(Fp8, Bf16), 64, 7, 0, 30
      );
      builder.fill(queries + i * Packed, 7 * 64, Bf16, builder.query_profile);
      tb_mem_fill_bytes(outputs + i * Packed, Packed, int'($urandom));
      job.set_addr(REG_Q_LO, queries + i * Packed);
      job.set_addr(REG_OUT_LO, outputs + i * Packed);
      jobs.push_back(job);
    end
    run_all(jobs);
    count += jobs.size();
  endtask

  // SPECIAL VALUES
  task automatic specials();
    rpa_tb_job job;

    job = builder.attention("fp8_nan_key", 0, OpNorm, Fp8, 64, 2, 0, 40);
    set_elem(row_addr(job, 0, 10), Fp8, 3, 8'h7F);
    one(job);

    job = builder.attention("fp8_nan_value", 0, OpNorm, Fp8, 128, 3, 0, 40);
    set_elem(row_addr(job, 1, 12), Fp8, 5, 8'hFF);
    one(job);

    // tokens 1 and 30 share pages with attended rows but are masked
    job = builder.attention("fp8_nan_masked", 0, OpNorm, Fp8, 64, 2, 3, 29);
    set_row(row_addr(job, 0, 1), Fp8, 64, 8'h7F);
    set_row(row_addr(job, 1, 1), Fp8, 64, 8'hFF);
    set_row(row_addr(job, 0, 30), Fp8, 64, 8'hFF);
    set_row(row_addr(job, 1, 30), Fp8, 64, 8'h7F);
    one(job);

    job = builder.attention("bf16_inf_key", 0, OpNorm, Bf16, 64, 3, 0, 30);
    set_elem(row_addr(job, 0, 7), Bf16, 2, 16'h7F80);
    one(job);

    job = builder.attention("bf16_inf_value", 0, OpNorm, Bf16, 128, 2, 0, 30);
    set_elem(row_addr(job, 1, 9), Bf16, 4, 16'hFF80);
    one(job);

    job = builder.attention("bf16_inf_value_partial", 0, OpPartial, Bf16, 64, 2, 0, 30);
    set_elem(row_addr(job, 1, 20), Bf16, 6, 16'h7F80);
    one(job);

    // subnormal and zero elements everywhere
    builder.query_profile.special_permille = 300;
    builder.query_profile.special_mask = SpecialSubnormal | SpecialZero;
    builder.key_profile = builder.query_profile;
    builder.value_profile = builder.query_profile;
    one(builder.attention("subnormal_fp8", 0, OpNorm, Fp8, 128, 2, 0, 40));
    one(builder.attention("subnormal_bf16", 0, OpNorm, Bf16, 64, 3, 0, 40));
    builder.key_profile.special_permille   = 1000;
    builder.value_profile.special_permille = 1000;
    one(builder.attention("all_subnormal_kv", 0, OpNorm, Bf16, 64, 2, 0, 20));
    builder.query_profile.special_permille = 0;
    builder.key_profile.special_permille = 0;
    builder.value_profile.special_permille = 0;

    // one token with V = 2^-126, then a value scale that takes it below the
    // normal range
    builder.v_scale = 32'h3F80_0000;
    job = builder.attention("min_normal_value", 0, OpNorm, Bf16, 64, 2, 0, 1);
    set_row(row_addr(job, 1, 0), Bf16, 64, 16'h0080);
    one(job);
    builder.v_scale = 32'h3E80_0000;
    job = builder.attention("min_normal_value_scaled", 0, OpNorm, Bf16, 64, 2, 0, 1);
    set_row(row_addr(job, 1, 0), Bf16, 64, 16'h8080);
    one(job);
    builder.v_scale = 32'h0;
  endtask

  // One token scores far above the rest. Its key is 448 everywhere against a
  // query of ones, and K_SCALE sets its score near the wanted base-2 value.
  task automatic big_score(string name, bit [31:0] k_scale, int high_token, int tokens);
    rpa_tb_job job;
    longint query;
    builder.k_scale = k_scale;
    builder.key_profile.exp_lo = -3;
    builder.key_profile.exp_hi = -1;
    job = builder.attention(name, 0, OpNorm, Fp8, 128, 1, 0, tokens);
    query = job.get_addr(REG_Q_LO);
    for (int j = 0; j < 128; j++) set_elem(query, Bf16, j, 16'h3F80);
    set_row(row_addr(job, 0, high_token), Fp8, 128, 8'h7E);
    builder.k_scale = 0;
    builder.key_profile.exp_lo = -3;
    builder.key_profile.exp_hi = 2;
    one(job);
  endtask

  // Partial records with an empty head, a poisoned head and normal heads.
  // A query of -2^127 against positive keys overflows the raw score to minus
  // infinity, and +2^127 to plus infinity.
  task automatic partial_heads(int op);
    rpa_tb_job job;
    longint query;
    builder.key_profile.sign_mode = 1;
    job = builder.attention(op == OpPartial ? "partial_mixed_heads" : "norm_mixed_heads", 0, op,
                            Fp8, 64, 4, 0, 35);
    builder.key_profile.sign_mode = 0;
    query = job.get_addr(REG_Q_LO);
    for (int j = 0; j < 64; j++) begin
      set_elem(query, Bf16, 64 + j, 16'h7F00);
      set_elem(query, Bf16, 128 + j, 16'hFF00);
    end
    one(job);
  endtask

  // Merge of testbench records at the largest geometry, one record of each kind.
  task automatic merge_all_heads();
    int unsigned stride;
    longint records = builder.alloc_records(3, 128, 8, stride);
    for (int i = 0; i < 3; i++) builder.synth_record(records + longint'(i) * stride, 128, 8, i);
    one(builder.merge("merge_d128_g8", 0, 128, 8, records, 3, stride));
  endtask

  task run();
    watchdog_cycles = 1_500_000;
    power_on();
    env.quiet_port(0);
    ranges();
    empty_ranges();
    pages();
    short_writes();
    staging_sizes();
    packed_buffers();
    specials();
    big_score("shift_above_150", 32'h3D28_F5C3, 40, 48);
    big_score("shift_saturated", 32'h3DCC_CCCD, 40, 48);
    big_score("high_score_first", 32'h3D28_F5C3, 3, 60);
    partial_heads(OpPartial);
    partial_heads(OpNorm);
    one(builder.attention("partial_normal", 0, OpPartial, Bf16, 128, 8, 0, 45));
    one(builder.attention("partial_one_head", 0, OpPartial, Fp8, 128, 1, 0, 40));
    one(builder.attention("partial_one_head_d64", 0, OpPartial, Fp8, 64, 1, 3, 29));
    merge_all_heads();
    finish_checks(count);
  endtask
endclass
