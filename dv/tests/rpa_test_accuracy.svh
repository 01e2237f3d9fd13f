// Accuracy families for the float64 check. Every element comes from integer
// arithmetic alone, so a C++ program rebuilds the same jobs bit for bit.
localparam bit [63:0] GaussianSeed = 64'd2;
localparam bit [63:0] ChannelSeed = 64'd3;
localparam int AccuracyDim = 64;
localparam int AccuracyBatch = 8;

// Jobs 0 to 199 of seed 2, and every job of seed 2 in indices 0 to 19999
// that has an element beyond 2 ulp when scores are rounded to FP32
localparam int GaussianRange = 200;
localparam int GaussianListed[21] = '{
    28,
    987,
    1751,
    2749,
    3418,
    5670,
    5693,
    6034,
    8671,
    9302,
    9718,
    10375,
    10969,
    11195,
    12031,
    12782,
    14058,
    16013,
    17016,
    18459,
    19294
};

// Jobs 0 to 399 of seed 3. With scores rounded to FP32 they keep 99.84% of
// their elements within 2 ulp and put 19 beyond 4 ulp.
localparam int ChannelRange = 400;

// Generator shared by the accuracy tests
class rpa_test_accuracy_base extends rpa_tb_test;
  int count;
  bit [63:0] state;

  function new(rpa_tb_env env);
    super.new(env);
  endfunction

  // GENERATOR
  // splitmix64, one stream per seed and job index
  function automatic void start(bit [63:0] seed, int index);
    state = (seed << 32) | 64'(index);
  endfunction

  function automatic bit [63:0] next();
    bit [63:0] z;
    state += 64'h9E37_79B9_7F4A_7C15;
    z = state;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function automatic longint uniform();
    return longint'(next() >> 32);
  endfunction

  // Irwin-Hall sum of twelve 32-bit draws, N(0, 1) in units of 2^-32
  function automatic longint normal();
    longint sum = 0;
    for (int i = 0; i < 12; i++) sum += uniform();
    return sum - 6 * (longint'(1) << 32);
  endfunction

  // RNE of value * 2^exp to BF16 or FP8 E4M3, subnormals included. FP8
  // takes the low byte.
  function automatic bit [15:0] elem_round(longint value, int exp, int fmt);
    int fraction_bits = fmt == Bf16 ? 7 : 3;
    int bias = fmt == Bf16 ? 127 : 7;
    int sign_bit = fmt == Bf16 ? 15 : 7;
    bit sign = value < 0;
    longint magnitude = sign ? -value : value;
    int msb = 0;
    int quantum;
    int drop;
    longint kept;
    if (magnitude == 0) return 16'(sign) << sign_bit;
    while ((magnitude >> (msb + 1)) != 0) msb++;
    quantum = msb + exp - fraction_bits;
    if (quantum < 1 - bias - fraction_bits) quantum = 1 - bias - fraction_bits;
    drop = quantum - exp;
    if (drop <= 0) kept = magnitude << -drop;
    else if (drop >= 63) kept = 0;
    else begin
      longint rest;
      longint half;
      kept = magnitude >> drop;
      rest = magnitude - (kept << drop);
      half = longint'(1) << (drop - 1);
      if (rest > half || (rest == half && kept[0])) kept++;
    end
    if (kept >= (longint'(2) << fraction_bits)) begin
      kept >>= 1;
      quantum++;
    end
    if (kept < (longint'(1) << fraction_bits)) return (16'(sign) << sign_bit) | 16'(kept);
    return (16'(sign) << sign_bit) | (16'(quantum + fraction_bits + bias) << fraction_bits) |
        16'(kept - (longint'(1) << fraction_bits));
  endfunction

  function automatic bit [15:0] bf16_round(longint value, int exp);
    return elem_round(value, exp, Bf16);
  endfunction

  // GENERATOR CHECKS
  // Elements of a BF16 job, as the C++ generator gives them
  function automatic void expect_elem(rpa_tb_job job, bit value, int token, int elem,
                                      bit [15:0] expected);
    longint row = token < 0 ? job.get_addr(REG_Q_LO) : row_addr(job, value, longint'(token));
    bit [15:0] seen = 16'(tb_mem_read32(row + 2 * elem));
    if (seen != expected)
      tb_error($sformatf(
               "%s: generated element 0x%04h, the recipe gives 0x%04h", job.name, seen, expected));
  endfunction

  function automatic void expect_tokens(rpa_tb_job job, int tokens, bit [31:0] k_scale);
    if (job.regs[REG_TOK_END] != tokens || job.regs[REG_K_SCALE] != k_scale)
      tb_error($sformatf(
               "%s: %0d tokens and K_SCALE 0x%08h, the recipe gives %0d and 0x%08h",
               job.name,
               job.regs[REG_TOK_END],
               job.regs[REG_K_SCALE],
               tokens,
               k_scale
               ));
  endfunction
endclass

class rpa_test_accuracy extends rpa_test_accuracy_base;
  string family;

  function new(rpa_tb_env env, string family);
    super.new(env);
    this.family = family;
  endfunction

  // JOBS
  function automatic rpa_tb_job blank_job(string name, int copy, int tokens, bit [31:0] k_scale);
    rpa_tb_job job;
    builder.k_scale = k_scale;
    builder.v_scale = 32'h3F80_0000;
    job = builder.attention(name, copy, OpNorm, Bf16, AccuracyDim, 1, 0, tokens);
    builder.k_scale = 0;
    builder.v_scale = 0;
    job.dump_json = 1'b1;
    return job;
  endfunction

  // Element 0 of the query and of every key is fixed in the channel family
  // and takes no draw.
  function automatic rpa_tb_job gaussian_job(bit channel, int index, int copy);
    int tokens;
    bit [31:0] k_scale = 32'h4131_7218;
    rpa_tb_job job;
    longint query;
    start(channel ? ChannelSeed : GaussianSeed, index);
    tokens = 16 + int'(uniform() % 200);
    if (!channel) k_scale = {bf16_round(4 + uniform() % 13, 0), 16'h0};

    job   = blank_job($sformatf("accuracy_%s_%0d", family, index), copy, tokens, k_scale);
    query = job.get_addr(REG_Q_LO);
    for (int j = 0; j < AccuracyDim; j++) begin
      bit [15:0] bits = 16'h3F80;
      if (!channel || j != 0) bits = bf16_round(normal(), channel ? -35 : -32);
      set_elem(query, Bf16, j, bits);
    end

    for (int t = 0; t < tokens; t++) begin
      longint row = row_addr(job, 0, t);
      for (int j = 0; j < AccuracyDim; j++) begin
        bit [15:0] bits = 16'h4200;
        if (!channel || j != 0) bits = bf16_round(normal(), -32);
        set_elem(row, Bf16, j, bits);
      end
    end

    for (int t = 0; t < tokens; t++) begin
      longint row = row_addr(job, 1, t);
      for (int j = 0; j < AccuracyDim; j++) set_elem(row, Bf16, j, bf16_round(normal(), -32));
    end
    return job;
  endfunction

  // 64 query elements, then the keys and the values of tokens 0 to 11 in
  // element order, each a multiple of 1/64 from an LCG
  function automatic rpa_tb_job recipe_job();
    longint x = 9019;
    rpa_tb_job job = blank_job("accuracy_recipe", 0, 12, 32'h4140_0000);
    longint rows[2*12+1];
    rows[0] = job.get_addr(REG_Q_LO);
    for (int t = 0; t < 12; t++) begin
      rows[1+t]  = row_addr(job, 0, t);
      rows[13+t] = row_addr(job, 1, t);
    end
    foreach (rows[r]) begin
      for (int j = 0; j < AccuracyDim; j++) begin
        x = (x * 1103515245 + 12345) % (longint'(1) << 31);
        set_elem(rows[r], Bf16, j, bf16_round(((x >> 16) % 255) - 127, -6));
      end
    end
    return job;
  endfunction

  // GENERATOR CHECKS
  // First job of each family
  function automatic void check_generator(rpa_tb_job job, int index);
    case (family)
      "recipe": begin
        expect_elem(job, 0, -1, 0, 16'h3F4C);
        expect_elem(job, 0, 0, 0, 16'hBF94);
        expect_elem(job, 1, 11, 63, 16'h3F64);
      end
      "gaussian": begin
        if (index != 0) return;
        expect_tokens(job, 170, 32'h4140_0000);
        expect_elem(job, 0, -1, 1, 16'hBF59);
        expect_elem(job, 0, 0, 0, 16'hBFE8);
        expect_elem(job, 1, 169, 63, 16'hBF52);
      end
      default: begin
        if (index != 0) return;
        expect_tokens(job, 145, 32'h4131_7218);
        expect_elem(job, 0, -1, 1, 16'h3D9E);
        expect_elem(job, 0, 0, 1, 16'h3FB4);
        expect_elem(job, 1, 144, 63, 16'hBFB6);
      end
    endcase
  endfunction

  // RUNS
  // Batches alternate the jobs over both copies.
  task automatic run_family(int indices[$]);
    for (int first = 0; first < indices.size(); first += AccuracyBatch) begin
      rpa_tb_job batch[$];
      for (int i = first; i < first + AccuracyBatch && i < indices.size(); i++) begin
        rpa_tb_job job;
        if (family == "recipe") job = recipe_job();
        else job = gaussian_job(family == "channel", indices[i], i % NumCopies);
        check_generator(job, indices[i]);
        batch.push_back(job);
      end
      run_all(batch);
      count += batch.size();
      foreach (batch[i]) expect_error(batch[i], 0);
    end
  endtask

  task run();
    int indices[$];
    case (family)
      "recipe": indices.push_back(0);
      "gaussian": begin
        for (int i = 0; i < GaussianRange; i++) indices.push_back(i);
        foreach (GaussianListed[i]) begin
          if (GaussianListed[i] >= GaussianRange) indices.push_back(GaussianListed[i]);
        end
      end
      default:  for (int i = 0; i < ChannelRange; i++) indices.push_back(i);
    endcase
    watchdog_cycles = 20_000 + 20_000 * longint'(indices.size());
    power_on();
    env.quiet_port(0);
    env.quiet_port(1);
    run_family(indices);
    finish_checks(count);
  endtask
endclass
