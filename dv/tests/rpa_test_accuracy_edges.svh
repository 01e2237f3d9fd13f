localparam bit [63:0] SubnormalKSeed = 64'd4;
localparam bit [63:0] TinyScoresSeed = 64'd5;
localparam bit [63:0] SubnormalVSeed = 64'd6;
localparam int SubnormalKJobs = 16;
localparam int TinyScoresJobs = 8;
localparam int SubnormalVJobs = 12;

class rpa_test_accuracy_edges extends rpa_test_accuracy_base;
  string family;

  function new(rpa_tb_env env, string family);
    super.new(env);
    this.family = family;
  endfunction

  // JOBS
  function automatic rpa_tb_job edge_job(string name, int copy, int fmt, int head_dim, int heads,
                                         int tokens, bit [31:0] k_scale, bit [31:0] v_scale);
    rpa_tb_job job = builder.attention(name, copy, OpNorm, fmt, head_dim, heads, 0, tokens);
    job.regs[REG_K_SCALE] = k_scale;
    job.regs[REG_V_SCALE] = v_scale;
    job.dump_json = 1'b1;
    return job;
  endfunction

  // BF16 job of two tokens at d = 64, G = 1. Only element 0 of the query and
  // of each key is non-zero, and each value row holds one word.
  function automatic rpa_tb_job short_job(bit [31:0] k_scale, bit [31:0] v_scale, bit [15:0] query,
                                          bit [15:0] key0, bit [15:0] key1, bit [15:0] value0,
                                          bit [15:0] value1);
    rpa_tb_job job = edge_job({"accuracy_", family, "_short"}, 0, Bf16, 64, 1, 2, k_scale, v_scale);
    longint query_row = job.get_addr(REG_Q_LO);
    set_row(query_row, Bf16, 64, 0);
    set_elem(query_row, Bf16, 0, int'(query));
    set_row(row_addr(job, 0, 0), Bf16, 64, 0);
    set_row(row_addr(job, 0, 1), Bf16, 64, 0);
    set_elem(row_addr(job, 0, 0), Bf16, 0, int'(key0));
    set_elem(row_addr(job, 0, 1), Bf16, 0, int'(key1));
    set_row(row_addr(job, 1, 0), Bf16, 64, int'(value0));
    set_row(row_addr(job, 1, 1), Bf16, 64, int'(value1));
    return job;
  endfunction

  // Query elements N(0, 1) * 2^exp
  function automatic void fill_query(rpa_tb_job job, int exp);
    longint query = job.get_addr(REG_Q_LO);
    for (int j = 0; j < job.heads() * job.head_dim(); j++)
      set_elem(query, Bf16, j, int'(bf16_round(normal(), exp - 32)));
  endfunction

  // Key (value = 0) or value rows N(0, 1) * 2^exp, token by token
  function automatic void fill_rows(rpa_tb_job job, bit value, int exp);
    for (int t = 0; t < int'(job.regs[REG_TOK_END]); t++) begin
      longint row = row_addr(job, value, longint'(t));
      for (int j = 0; j < job.head_dim(); j++)
        set_elem(row, job.fmt(), j, int'(elem_round(normal(), exp - 32, job.fmt())));
    end
  endfunction

  // K_SCALE = M_K * 2^-149 with M_K drawn evenly over its eight octaves. The
  // query and key exponents add up to 150 less the octave, so the base-2
  // scores have a standard deviation of about 3 to 6 at every M_K.
  function automatic rpa_tb_job subnormal_k_job(int index);
    int head_dim = index % 2 == 1 ? 128 : 64;
    int heads = 1 + (index / 2) % 2;
    int tokens;
    int octave;
    int m_k;
    int query_exp;
    rpa_tb_job job;
    start(SubnormalKSeed, index);
    tokens = 16 + int'(uniform() % 100);
    octave = int'(uniform() % 8);
    m_k = (1 << octave) + int'(uniform() % (1 << octave));
    query_exp = (150 - octave) / 2;

    job = edge_job($sformatf("accuracy_subnormal_k_%0d", index), index % NumCopies, Bf16, head_dim,
                   heads, tokens, 32'(m_k), 32'h3F80_0000);
    fill_query(job, query_exp);
    fill_rows(job, 0, 150 - octave - query_exp);
    fill_rows(job, 1, 0);
    return job;
  endfunction

  // Subnormal queries of either sign give scores far below 2^-24. On every
  // even element the value of an odd token negates the token before it, so
  // those elements of the exact attention are zero.
  function automatic rpa_tb_job tiny_scores_job(int index);
    int fmt = index % 2 == 1 ? Fp8 : Bf16;
    int head_dim = (index / 2) % 2 == 1 ? 128 : 64;
    int heads = 1 + (index / 4) % 2;
    bit [15:0] sign = fmt == Bf16 ? 16'h8000 : 16'h0080;
    bit [15:0] previous[128];
    int tokens;
    bit [31:0] k_scale;
    longint query;
    rpa_tb_job job;
    start(TinyScoresSeed, index);
    tokens = 16 * (2 + int'(uniform() % 3));
    k_scale = {bf16_round(1 + uniform() % 8, 0), 16'h0};

    job = edge_job($sformatf("accuracy_tiny_scores_%0d", index), index % NumCopies, fmt, head_dim,
                   heads, tokens, k_scale, 32'h3F80_0000);
    query = job.get_addr(REG_Q_LO);
    for (int j = 0; j < heads * head_dim; j++) begin
      longint draw = uniform();
      set_elem(query, Bf16, j, int'({draw[31], 8'h0, 7'(1 + draw % 127)}));
    end
    fill_rows(job, 0, 0);

    for (int t = 0; t < tokens; t++) begin
      longint row = row_addr(job, 1, longint'(t));
      for (int j = 0; j < head_dim; j++) begin
        if (t % 2 == 1 && j % 2 == 0) previous[j] ^= sign;
        else previous[j] = elem_round(normal(), -32, fmt);
        set_elem(row, fmt, j, int'(previous[j]));
      end
    end
    return job;
  endfunction

  // V_SCALE = M_V * 2^-149 against values N(0, 1) * 2^100 to 2^110, which
  // keeps every output a normal BF16 number and the accumulators finite
  function automatic rpa_tb_job subnormal_v_job(int index);
    int head_dim = index % 2 == 1 ? 128 : 64;
    int heads = 1 + (index / 2) % 2;
    int tokens;
    bit [31:0] k_scale;
    bit [31:0] v_scale;
    int value_exp;
    rpa_tb_job job;
    start(SubnormalVSeed, index);
    tokens = 16 + int'(uniform() % 100);
    k_scale = {bf16_round(1 + uniform() % 8, 0), 16'h0};
    v_scale = 32'(1 + uniform() % 255);
    value_exp = 100 + int'(uniform() % 11);

    job = edge_job($sformatf("accuracy_subnormal_v_%0d", index), index % NumCopies, Bf16, head_dim,
                   heads, tokens, k_scale, v_scale);
    fill_query(job, 0);
    fill_rows(job, 0, 0);
    fill_rows(job, 1, value_exp);
    return job;
  endfunction

  function automatic rpa_tb_job family_job(int index);
    case (family)
      "subnormal_k": return subnormal_k_job(index);
      "tiny_scores": return tiny_scores_job(index);
      default: return subnormal_v_job(index);
    endcase
  endfunction

  function automatic void report_job(rpa_tb_job job);
    tb_note($sformatf("%s: %s, d = %0d, G = %0d, %0d tokens, K_SCALE 0x%08h, V_SCALE 0x%08h",
                      job.name, fmt_name(job.fmt()), job.head_dim(), job.heads(),
                      job.regs[REG_TOK_END], job.regs[REG_K_SCALE], job.regs[REG_V_SCALE]));
  endfunction

  // GENERATOR CHECKS
  // First job of each family
  function automatic void check_generator(rpa_tb_job job, int index);
    if (index != 0) return;
    case (family)
      "subnormal_k": begin
        expect_tokens(job, 43, 32'h0000_0001);
        expect_elem(job, 0, -1, 1, 16'hE519);
        expect_elem(job, 0, 0, 0, 16'h642F);
        expect_elem(job, 1, 42, 63, 16'hBEA8);
      end
      "tiny_scores": begin
        expect_tokens(job, 64, 32'h40E0_0000);
        expect_elem(job, 0, -1, 1, 16'h0023);
        expect_elem(job, 1, 0, 0, 16'h3FD8);
        expect_elem(job, 1, 1, 0, 16'hBFD8);
        expect_elem(job, 1, 63, 63, 16'h3E4C);
      end
      default: begin
        expect_tokens(job, 106, 32'h4080_0000);
        expect_elem(job, 0, -1, 1, 16'h3DBE);
        expect_elem(job, 1, 105, 63, 16'h74E6);
        if (job.regs[REG_V_SCALE] != 32'h0000_003D)
          tb_error($sformatf("%s: V_SCALE 0x%08h, the recipe gives 0x0000003d", job.name,
                             job.regs[REG_V_SCALE]));
      end
    endcase
  endfunction

  // OUTPUT CHECKS
  function automatic bit [15:0] out_elem(rpa_tb_job job, int index);
    return 16'(tb_mem_read32(job.get_addr(REG_OUT_LO) + 2 * index));
  endfunction

  function automatic void expect_all(rpa_tb_job job, bit [15:0] expected);
    for (int i = 0; i < job.heads() * job.head_dim(); i++) begin
      bit [15:0] seen = out_elem(job, i);
      if (seen != expected) begin
        tb_error($sformatf("%s: element %0d is 0x%04h, the rules give 0x%04h", job.describe(), i, seen,
                           expected));
        return;
      end
    end
  endfunction

  function automatic real bf16_real(bit [15:0] bits);
    real magnitude = real'(bits[6:0]) * 2.0 ** -133;
    if (bits[14:7] != 0)
      magnitude = $bitstoreal({1'b0, 11'(int'(bits[14:7]) + 896), bits[6:0], 45'h0});
    return bits[15] ? -magnitude : magnitude;
  endfunction

  // Every element within ulps BF16 ulp of a positive value
  function automatic void expect_near(rpa_tb_job job, real expected, real ulps);
    real ulp = 2.0 ** -133;
    while (ulp * 256.0 <= expected) ulp *= 2.0;
    for (int i = 0; i < job.heads() * job.head_dim(); i++) begin
      bit [15:0] seen = out_elem(job, i);
      real value = bf16_real(seen);
      real distance = (value > expected ? value - expected : expected - value) / ulp;
      if (seen[14:7] == 8'hFF || distance > ulps) begin
        tb_error($sformatf("%s: element %0d is 0x%04h, %0.2f ulp from the exact %0.9e",
                           job.describe(), i, seen, distance, expected));
        return;
      end
    end
  endfunction

  // RUNS
  // The exact answers are 1 / (1 + e^8) for subnormal_k, zero for
  // tiny_scores and 2^-29 for subnormal_v.
  task automatic run_short();
    rpa_tb_job job;
    case (family)
      "subnormal_k":
      job = short_job(32'h0000_0001, 32'h3F80_0000, 16'h6780, 16'h6500, 16'h0000, 16'h0000, 16'h3F80);
      "tiny_scores":
      job = short_job(32'h3F80_0000, 32'h3F80_0000, 16'h0001, 16'h3F80, 16'hBF80, 16'h3F80, 16'hBF80);
      default:
      job = short_job(32'h3F80_0000, 32'h0000_0001, 16'h0000, 16'h0000, 16'h0000, 16'h7B80, 16'h7B80);
    endcase
    run_all('{job});
    count++;
    expect_error(job, 0);
    case (family)
      "subnormal_k": expect_near(job, 1.0 / (1.0 + $exp(8.0)), 4.0);
      "tiny_scores": expect_all(job, 16'h0000);
      default: expect_all(job, 16'h3100);
    endcase
  endtask

  task automatic run_family(int jobs);
    for (int first = 0; first < jobs; first += AccuracyBatch) begin
      rpa_tb_job batch[$];
      for (int index = first; index < first + AccuracyBatch && index < jobs; index++) begin
        rpa_tb_job job = family_job(index);
        check_generator(job, index);
        report_job(job);
        batch.push_back(job);
      end
      run_all(batch);
      count += batch.size();
      foreach (batch[i]) expect_error(batch[i], 0);
    end
  endtask

  task run();
    int jobs = SubnormalVJobs;
    if (family == "subnormal_k") jobs = SubnormalKJobs;
    if (family == "tiny_scores") jobs = TinyScoresJobs;
    watchdog_cycles = 20_000 + 20_000 * longint'(jobs);
    power_on();
    env.quiet_port(0);
    env.quiet_port(1);
    run_short();
    run_family(jobs);
    finish_checks(count);
  endtask
endclass
