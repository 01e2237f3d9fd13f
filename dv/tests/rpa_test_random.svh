class rpa_test_random extends rpa_tb_test;
  int submitted;
  int jobs_per_copy = 10;

  function new(rpa_tb_env env);
    super.new(env);
  endfunction

  function automatic void pick_profiles(output bit special);
    elem_profile_t plain = '{
        exp_lo: -3,
        exp_hi: 2,
        sign_mode: 0,
        special_permille: 0,
        special_mask: 0
    };
    special = chance(20);
    builder.query_profile = plain;
    builder.query_profile.exp_hi = 1;
    builder.key_profile = plain;
    builder.value_profile = plain;
    if (chance(30)) begin
      builder.key_profile.special_permille = rand_range(20, 200);
      builder.key_profile.special_mask = SpecialSubnormal | SpecialZero;
    end
    if (special) begin
      builder.key_profile.special_permille = rand_range(1, 20);
      builder.key_profile.special_mask = SpecialNan | SpecialInf | SpecialSubnormal;
      builder.value_profile.special_permille = rand_range(1, 20);
      builder.value_profile.special_mask = SpecialNan | SpecialInf | SpecialSubnormal;
    end
  endfunction

  function automatic rpa_tb_job random_attention(int copy, int op, string name);
    int fmt = rand_range(Fp8, Bf16);
    int head_dim = chance(50) ? 64 : 128;
    int heads = rand_range(1, 8);
    int unsigned first;
    int unsigned tokens;
    int unsigned window = 0;
    bit special;
    rpa_tb_job job;
    randcase
      6: first = rand_range(0, 64);
      2: first = rand_range(0, 2000);
      2: first = rand_range(0, 1 << 20);
    endcase
    tokens = chance(8) ? 0 : rand_range(1, 200);
    if (chance(40)) begin
      int back = chance(30) ? rand_range(0, 20) : 0;
      longint start = longint'(first) + rand_range(0, tokens + 10) - back;
      window = start < 0 ? 0 : int'(start);
    end
    pick_profiles(special);
    builder.duplicate_page = chance(10);
    job = builder.attention(name, copy, op, fmt, head_dim, heads, first, first + tokens, window);
    builder.duplicate_page = 1'b0;
    job.dump_json = op == OpNorm && !special;
    return job;
  endfunction

  // merge of testbench records
  function automatic rpa_tb_job synthetic_merge(int copy, string name);
    int head_dim = chance(50) ? 64 : 128;
    int heads = rand_range(1, 8);
    int count = rand_range(1, MaxPartials);
    int unsigned stride;
    longint records = builder.alloc_records(count, head_dim, heads, stride);
    for (int i = 0; i < count; i++) begin
      int kind;
      randcase
        6: kind = 0;
        1: kind = 1;
        3: kind = 2;
      endcase
      builder.synth_record(records + longint'(i) * stride, head_dim, heads, kind);
    end
    return builder.merge(name, copy, head_dim, heads, records, count, stride);
  endfunction

  // Partial jobs over pieces of one sequence, then their merge, all queued
  // on one copy, so the merge reads records that jobs ahead of it write.
  task automatic queued_split(int copy, string name, ref rpa_tb_job jobs[$]);
    rpa_tb_job whole = random_attention(copy, OpNorm, name);
    int pieces = rand_range(2, 4);
    int unsigned stride;
    int unsigned first = whole.regs[REG_TOK_BEGIN];
    int unsigned last = whole.regs[REG_TOK_END];
    longint records = builder.alloc_records(pieces, whole.head_dim(), whole.heads(), stride);
    rpa_tb_job merge;
    for (int i = 0; i < pieces; i++) begin
      rpa_tb_job piece = whole.clone($sformatf("%s_piece%0d", name, i));
      piece.regs[REG_CFG][1:0]  = OpPartial;
      piece.regs[REG_TOK_BEGIN] = first + (last - first) * i / pieces;
      piece.regs[REG_TOK_END]   = first + (last - first) * (i + 1) / pieces;
      piece.set_addr(REG_OUT_LO, records + longint'(i) * stride);
      jobs.push_back(piece);
    end
    merge = builder.merge({name, "_merge"}, copy, whole.head_dim(), whole.heads(), records, pieces,
                          stride);
    jobs.push_back(merge);
  endtask

  // random bus errors
  function automatic void add_bus_error(rpa_tb_job job);
    int categories[$];
    int resp = chance(50) ? RespSlverr : RespDecerr;
    randcase
      88: ;
      8: begin
        for (int c = CatTable; c <= CatPartial; c++)
        if (tb_job_burst_count(job.model_id, c) > 0) categories.push_back(c);
        if (categories.size() > 0) begin
          job.read_inject_category = categories[rand_range(0, categories.size()-1)];
          job.read_inject_index =
              rand_range(0, tb_job_burst_count(job.model_id, job.read_inject_category) - 1);
          job.read_inject_resp = resp;
        end
      end
      4: begin
        job.write_inject_index = rand_range(0, job.out_bytes() / 256);
        job.write_inject_resp  = resp;
      end
    endcase
  endfunction

  task automatic stream(int copy);
    int window = rand_range(1, 10);
    int made = 0;
    while (made < jobs_per_copy) begin
      rpa_tb_job jobs[$];
      string name = $sformatf("random_c%0d_%0d", copy, made);
      randcase
        50: jobs.push_back(random_attention(copy, OpNorm, name));
        25: jobs.push_back(random_attention(copy, OpPartial, name));
        12: jobs.push_back(synthetic_merge(copy, name));
        13: queued_split(copy, name, jobs);
      endcase
      foreach (jobs[i]) begin
        while (board.pending[copy].size() >= window) board.complete_oldest(copy);
        if (chance(3)) jobs[i].regs[REG_CFG][1:0] = 2'd3;
        board.prepare(jobs[i]);
        add_bus_error(jobs[i]);
        board.ring(jobs[i]);
        submitted++;
      end
      made++;
    end
    board.drain(copy);
  endtask

  task run();
    void'($value$plusargs("JOBS=%d", jobs_per_copy));
    watchdog_cycles = 3_000_000 + 200_000 * longint'(jobs_per_copy);
    power_on();
    env.busy_port(0);
    env.busy_port(1);
    for (int copy = 0; copy < NumCopies; copy++)
      tb_note($sformatf(
              "port %0d: latency %0d arready %0d%% R gaps %0d%% awready %0d%% wready %0d%% B delay up to %0d",
              copy,
              env.port[copy].read_latency,
              env.port[copy].ar_ready_pct,
              env.port[copy].r_gap_pct,
              env.port[copy].aw_ready_pct,
              env.port[copy].w_ready_pct,
              env.port[copy].b_delay_max
              ));
    fork
      stream(0);
      stream(1);
    join
    finish_checks(submitted);
  endtask
endclass
