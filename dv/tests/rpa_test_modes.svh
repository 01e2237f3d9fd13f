class rpa_test_modes extends rpa_tb_test;
  int jobs_per_copy = 36;
  int handoff_rounds = 6;
  int accepted;
  int refusals;

  // last mode of each copy
  int last_fmt[NumCopies];
  int last_dim[NumCopies];
  int last_heads[NumCopies];
  int last_kind[NumCopies];

  rpa_tb_job backlog[NumCopies][$];
  rpa_tb_job recent[$];  // attention jobs whose pages later jobs may share
  rpa_tb_job broken[$];  // descriptors that fail a check
  int made[NumCopies];
  bit long_done[NumCopies];

  // per job, by model id
  longint products[int];
  longint beats[int];
  int irq_bit[int];  // IRQ_STATUS bit the job sets, 0 without its enable
  bit seen_done[int];
  int last_state[int];
  bit uncertain[int];

  // interrupt and counter tracking per copy
  int live[NumCopies][$];  // jobs whose IRQ_STATUS bit may still be set
  int since_clear[NumCopies][$];  // jobs accepted since CNT_CLEAR
  longint clear_cycle[NumCopies];
  longint beats_base[NumCopies];
  longint last_counter[NumCopies][3];
  int rate_checks[NumCopies];

  // output words of refused descriptors
  longint refused_addr[$];
  bit [31:0] refused_words[$];

  function new(rpa_tb_env env);
    super.new(env);
  endfunction

  // ROW PRODUCTS OF A JOB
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

  // MODE PICKS
  // G changes on every job, format and d on most, and at least one of them.
  function automatic void pick_mode(int copy, output int fmt, output int head_dim,
                                    output int heads);
    bit flip_fmt = chance(75);
    bit flip_dim = chance(75);
    if (!flip_fmt && !flip_dim) flip_fmt = 1'b1;
    fmt = flip_fmt ? 1 - last_fmt[copy] : last_fmt[copy];
    head_dim = flip_dim ? 192 - last_dim[copy] : last_dim[copy];
    do heads = rand_range(1, 8); while (heads == last_heads[copy]);
    last_fmt[copy] = fmt;
    last_dim[copy] = head_dim;
    last_heads[copy] = heads;
  endfunction

  function automatic void pick_range(output int unsigned first, output int unsigned last,
                                     output int unsigned window);
    int unsigned base = 16 * (chance(85) ? rand_range(0, 40) : rand_range(0, 60000));
    int unsigned length;
    window = 0;
    randcase
      3: begin
        first = base + rand_range(0, 15);
        last  = first + 1;
      end
      1: begin
        first = base + 15;
        last  = first + 1;
      end
      2: begin
        first = base + rand_range(0, 40);
        last  = first;
      end
      1: begin
        first  = base + rand_range(0, 20);
        last   = first + rand_range(1, 40);
        window = last + (chance(50) ? 0 : rand_range(1, 40));
      end
      3: begin
        first  = base + rand_range(0, 30);
        last   = first + rand_range(1, 200);
        window = last - 1;
      end
      3: begin
        first = base + rand_range(0, 30);
        last  = int'(align_up(first + rand_range(1, 200), 16));
      end
      3: begin
        first = base + rand_range(0, 30);
        last  = int'(align_up(first + rand_range(1, 200), 16)) + 1;
      end
      1: begin
        first = base;
        last  = first + 16 * rand_range(1, 6);
      end
      4: begin
        first = base + rand_range(0, 30);
        last  = first + rand_range(2, 300);
        if (chance(40)) window = first + rand_range(0, last - first);
        else if (chance(20)) window = first - (first > 20 ? rand_range(1, 20) : first);
      end
    endcase
  endfunction

  function automatic void pick_profiles(output bit special);
    elem_profile_t plain = '{exp_lo: -3, exp_hi: 2, sign_mode: 0, special_permille: 0,
                             special_mask: 0};
    special = chance(10);
    builder.query_profile = plain;
    builder.query_profile.exp_hi = 1;
    builder.key_profile = plain;
    builder.value_profile = plain;
    if (special) begin
      builder.key_profile.special_permille = rand_range(1, 10);
      builder.key_profile.special_mask = SpecialNan | SpecialInf | SpecialSubnormal;
      builder.value_profile.special_permille = rand_range(1, 20);
      builder.value_profile.special_mask = SpecialNan | SpecialInf | SpecialSubnormal;
    end
  endfunction

  // zero leaves the pick to the builder
  function automatic bit [31:0] pick_scale(bit key);
    bit [31:0] scale = 32'h0;
    randcase
      5: ;
      1: scale = key ? 32'hBF80_0000 : 32'hC000_0000;
      1: scale = rand_fp32(key ? 120 : 118, key ? 127 : 131, 1'b1);
      1: scale = 32'h3F80_0000;
    endcase
    return scale;
  endfunction

  function automatic bit is_broken(rpa_tb_job job);
    foreach (broken[i]) if (broken[i] == job) return 1'b1;
    return 1'b0;
  endfunction

  function automatic rpa_tb_job fresh_attention(int copy, int op, string name, int fmt,
                                                int head_dim, int heads, int unsigned first,
                                                int unsigned last, int unsigned window);
    bit special;
    rpa_tb_job job;
    pick_profiles(special);
    builder.k_scale = pick_scale(1'b1);
    builder.v_scale = pick_scale(1'b0);
    builder.duplicate_page = chance(15);
    builder.page_repeat = chance(10) ? rand_range(1, 3) : 0;
    job = builder.attention(name, copy, op, fmt, head_dim, heads, first, last, window);
    builder.duplicate_page = 1'b0;
    builder.page_repeat = 0;
    builder.k_scale = 0;
    builder.v_scale = 0;
    job.dump_json = op == OpNorm && !special;
    recent.push_back(job);
    if (recent.size() > 12) void'(recent.pop_front());
    return job;
  endfunction

  // A job on the pages and block table of an earlier one, with its own
  // range inside the earlier range, its own G, scales, op and output.
  function automatic rpa_tb_job shared_attention(int copy, int op, string name);
    rpa_tb_job base = recent[rand_range(0, recent.size() - 1)];
    rpa_tb_job job = base.clone(name);
    longint first = base.regs[REG_TOK_BEGIN] > base.regs[REG_WIN_BEGIN] ?
        base.regs[REG_TOK_BEGIN] : base.regs[REG_WIN_BEGIN];
    longint last = base.regs[REG_TOK_END];
    int unsigned begin_token;
    int unsigned end_token;
    int heads;
    if (first >= last) return null;
    begin_token = int'(first + rand_range(0, int'(last - first - 1)));
    end_token = begin_token + rand_range(chance(20) ? 0 : 1, int'(last) - begin_token);
    do heads = rand_range(1, base.heads()); while (heads == last_heads[copy] && base.heads() > 1);
    job.copy = copy;
    job.dump_json = base.dump_json && op == OpNorm;
    job.set_cfg(op, base.fmt(), base.head_dim(), heads, 1'b0);
    job.regs[REG_TOK_BEGIN] = begin_token;
    job.regs[REG_TOK_END] = end_token;
    job.regs[REG_WIN_BEGIN] = chance(30) && end_token > 0 ? end_token - 1 : 0;
    job.regs[REG_K_SCALE] = builder.pick_k_scale();
    job.regs[REG_V_SCALE] = builder.pick_v_scale();
    job.set_addr(REG_OUT_LO, builder.alloc_out(op, job.out_bytes()));
    last_fmt[copy] = base.fmt();
    last_dim[copy] = base.head_dim();
    last_heads[copy] = heads;
    return job;
  endfunction

  function automatic rpa_tb_job attention_job(int copy, int op, string name,
                                              bit allow_long = 1'b0);
    int fmt;
    int head_dim;
    int heads;
    int unsigned first;
    int unsigned last;
    int unsigned window;
    rpa_tb_job job;
    if (recent.size() > 0 && chance(20)) begin
      job = shared_attention(copy, op, name);
      if (job != null) return job;
    end
    pick_mode(copy, fmt, head_dim, heads);
    pick_range(first, last, window);

    // One job of each copy spans 4,096 tokens. Its mode keeps it to 1 MB
    // of keys and values, so the test stays short.
    if (allow_long && !long_done[copy] && made[copy] >= jobs_per_copy / 3) begin
      long_done[copy] = 1'b1;
      head_dim = fmt == Fp8 ? 128 : 64;
      last_dim[copy] = head_dim;
      if (heads > 4) heads = rand_range(1, 4);
      last_heads[copy] = heads;
      first = 16 * rand_range(0, 8) + (copy == 0 ? 0 : rand_range(1, 15));
      last = first + 4096;
      window = 0;
    end
    return fresh_attention(copy, op, name, fmt, head_dim, heads, first, last, window);
  endfunction

  function automatic rpa_tb_job synthetic_merge(int copy, string name);
    int fmt;
    int head_dim;
    int heads;
    pick_mode(copy, fmt, head_dim, heads);
    return record_merge(copy, name, head_dim, heads);
  endfunction

  // merge of testbench records
  function automatic rpa_tb_job record_merge(int copy, string name, int head_dim, int heads);
    int count = chance(30) ? MaxPartials : rand_range(1, MaxPartials);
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

  // Partial jobs over pieces of one range and their merge, queued together.
  function automatic void queued_split(int copy, string name, ref rpa_tb_job jobs[$]);
    rpa_tb_job whole = attention_job(copy, OpNorm, name);
    int pieces = rand_range(2, 4);
    int unsigned stride;
    longint first = whole.regs[REG_TOK_BEGIN];
    longint last = whole.regs[REG_TOK_END];
    longint records = builder.alloc_records(pieces, whole.head_dim(), whole.heads(), stride);
    for (int i = 0; i < pieces; i++) begin
      rpa_tb_job piece = whole.clone($sformatf("%s_piece%0d", name, i));
      piece.regs[REG_CFG][1:0] = OpPartial;
      piece.regs[REG_TOK_BEGIN] = 32'(first + (last - first) * i / pieces);
      piece.regs[REG_TOK_END] = 32'(first + (last - first) * (i + 1) / pieces);
      piece.set_addr(REG_OUT_LO, records + longint'(i) * stride);
      jobs.push_back(piece);
    end
    jobs.push_back(builder.merge({name, "_merge"}, copy, whole.head_dim(), whole.heads(), records,
                                 pieces, stride));
  endfunction

  // A descriptor that fails one check, in a mode the last job did not have
  function automatic rpa_tb_job broken_job(int copy, string name);
    rpa_tb_job job;
    if (chance(30)) job = synthetic_merge(copy, name);
    else job = attention_job(copy, chance(50) ? OpNorm : OpPartial, name);
    break_descriptor(job);
    return job;
  endfunction

  function automatic void break_descriptor(rpa_tb_job job);
    broken.push_back(job);
    job.dump_json = 1'b0;
    if (job.op() == 2) begin
      if (chance(50)) job.regs[REG_PART_COUNT] = chance(50) ? 0 : 17 + rand_range(0, 14);
      else job.regs[REG_CFG][5:4] = 2'(rand_range(2, 3));
      return;
    end
    if (recent.size() > 0 && recent[$] == job) void'(recent.pop_back());
    case (rand_range(0, 5))
      0: job.regs[REG_CFG][1:0] = 2'd3;
      1: job.regs[REG_CFG][5:4] = 2'(rand_range(2, 3));
      2: job.regs[REG_CFG][15:8] = chance(50) ? 8'd96 : 8'd0;
      3: job.regs[REG_CFG][19:16] = chance(50) ? 4'd0 : 4'(rand_range(9, 15));
      4: job.regs[REG_TOK_BEGIN] = job.regs[REG_TOK_END] + 1;
      default: job.regs[REG_Q_LO] = job.regs[REG_Q_LO] + 32'h40;
    endcase
  endfunction

  function automatic int pick_kind();
    int kind = 0;
    randcase
      8: kind = 0;
      5: kind = 1;
      3: kind = 2;
      2: kind = 3;
      1: kind = 4;
    endcase
    return kind;
  endfunction

  // Adds the next group of jobs to the copy's backlog. The kind of job
  // changes from one group to the next.
  virtual function void next_group(int copy);
    string name = $sformatf("modes_c%0d_%0d", copy, made[copy]);
    int kind;
    rpa_tb_job jobs[$];
    do kind = pick_kind(); while (kind == last_kind[copy]);
    last_kind[copy] = kind;
    case (kind)
      0: jobs.push_back(attention_job(copy, OpNorm, name, 1'b1));
      1: jobs.push_back(attention_job(copy, OpPartial, name, 1'b1));
      2: jobs.push_back(synthetic_merge(copy, name));
      3: queued_split(copy, name, jobs);
      default: jobs.push_back(broken_job(copy, name));
    endcase
    foreach (jobs[i]) begin
      jobs[i].regs[REG_CFG][24] = chance(70);
      backlog[copy].push_back(jobs[i]);
    end
    made[copy]++;
  endfunction

  // STATUS SCAN
  // Reads every queued entry, newest first, as the scoreboard does, and
  // records the jobs seen done. A state may never go back.
  task automatic scan(int copy);
    int newer_state = 0;
    int running = 0;
    for (int i = board.pending[copy].size() - 1; i >= 0; i--) begin
      rpa_tb_job job = board.pending[copy][i];
      bit [31:0] status;
      int state;
      env.apb[copy].read_ok(AddrJobStatus + 12'(4 * job.slot), status);
      state = int'(status[1:0]);
      if (state == 0)
        tb_error($sformatf("%s: occupied entry %0d reads free", job.describe(), job.slot));
      if (state < newer_state)
        tb_error($sformatf("%s: entry %0d in state %0d behind a later entry in state %0d",
                           job.describe(), job.slot, state, newer_state));
      if (state < last_state[job.model_id])
        tb_error($sformatf("%s: entry %0d went from state %0d back to %0d", job.describe(),
                           job.slot, last_state[job.model_id], state));
      if (state == 2) running++;
      newer_state = state;
      last_state[job.model_id] = state;
      if (state == 3) seen_done[job.model_id] = 1'b1;
    end
    if (running > 1) tb_error($sformatf("copy %0d: %0d entries running at once", copy, running));
  endtask

  // INTERRUPT CHECK
  // A job seen done before a clear has its bit cleared. One first seen done
  // right after a clear may have completed on either side of it, so its bit
  // is allowed but not required until the next clear.
  task automatic check_irq(int copy);
    bit [31:0] required = 0;
    bit [31:0] allowed = 0;
    bit [31:0] value;
    for (int i = 0; i < live[copy].size(); i++) begin
      int id = live[copy][i];
      if (seen_done[id] && !uncertain[id]) required |= 32'(irq_bit[id]);
    end
    env.apb[copy].read_ok(AddrIrqStatus, value);
    scan(copy);
    for (int i = 0; i < live[copy].size(); i++) if (seen_done[live[copy][i]]) allowed |= 32'(irq_bit[live[copy][i]]);
    if ((required & ~value) != 0 || (value & ~allowed) != 0)
      tb_error($sformatf("copy %0d: IRQ_STATUS 0x%08h, completed jobs need 0x%h and allow 0x%h",
                         copy, value, required, allowed));
  endtask

  task automatic clear_irq(int copy);
    int kept[$];
    for (int i = 0; i < live[copy].size(); i++) if (!seen_done[live[copy][i]]) kept.push_back(live[copy][i]);
    live[copy] = kept;
    env.apb[copy].write_ok(AddrIrqStatus, 32'h3);
    scan(copy);
    for (int i = 0; i < live[copy].size(); i++) if (seen_done[live[copy][i]]) uncertain[live[copy][i]] = 1'b1;
  endtask

  // COUNTERS
  task automatic clear_counters(int copy);
    since_clear[copy].delete();
    env.apb[copy].write_ok(AddrCntClear, 32'h1);
    clear_cycle[copy] = cycle_count;
    beats_base[copy] = env.port[copy].r_beats;
    for (int i = 0; i < 3; i++) last_counter[copy][i] = 0;
  endtask

  task automatic check_counters(int copy);
    longint value[3];
    longint done_products = 0;
    longint all_products = 0;
    longint done_beats = 0;
    longint all_beats = 0;
    longint port_beats;
    for (int i = 0; i < since_clear[copy].size(); i++) begin
      int id = since_clear[copy][i];
      all_products += products[id];
      all_beats += beats[id];
      if (seen_done[id]) begin
        done_products += products[id];
        done_beats += beats[id];
      end
    end
    if (chance(20)) env.apb[copy].write_ok(AddrCntClear, $urandom & ~32'h1);
    env.read_counters(copy, value[0], value[1], value[2]);
    port_beats = env.port[copy].r_beats - beats_base[copy];
    foreach (value[i])
      if (value[i] < last_counter[copy][i])
        tb_error($sformatf("copy %0d: counter 0x%03h fell from %0d to %0d", copy,
                           AddrCntCycles + 4 * i, last_counter[copy][i], value[i]));
    if (value[0] > cycle_count - clear_cycle[copy] + 4)
      tb_error($sformatf("copy %0d: CNT_CYCLES %0d above the %0d cycles since CNT_CLEAR", copy,
                         value[0], cycle_count - clear_cycle[copy]));
    if (value[1] > port_beats || value[1] < done_beats || value[1] > all_beats)
      tb_error($sformatf(
               "copy %0d: CNT_RBEATS %0d, port has taken %0d, done jobs read %0d, queued jobs %0d",
               copy, value[1], port_beats, done_beats, all_beats));
    if (value[2] < done_products || value[2] > all_products)
      tb_error($sformatf("copy %0d: CNT_SCORE %0d outside %0d (done jobs) to %0d (all jobs)", copy,
                         value[2], done_products, all_products));
    foreach (value[i]) last_counter[copy][i] = value[i];
  endtask

  // While the oldest attention job runs, CNT_CYCLES counts every cycle. The
  // sample cycle of an APB read can move by a wait state, hence the slack.
  task automatic check_cycle_rate(int copy);
    rpa_tb_job job;
    bit [31:0] status_first;
    bit [31:0] first;
    bit [31:0] second;
    bit [31:0] status_last;
    longint first_cycle;
    longint gap;
    if (board.pending[copy].size() == 0) return;
    job = board.pending[copy][0];
    if (job.op() == 2 || products[job.model_id] == 0) return;
    env.apb[copy].read_ok(AddrJobStatus + 12'(4 * job.slot), status_first);
    if (status_first[1:0] != 2'd2) return;
    env.apb[copy].read_ok(AddrCntCycles, first);
    first_cycle = cycle_count;
    env.apb[copy].cycles(rand_range(1, 40));
    env.apb[copy].read_ok(AddrCntCycles, second);
    gap = cycle_count - first_cycle;
    env.apb[copy].read_ok(AddrJobStatus + 12'(4 * job.slot), status_last);
    if (status_last[1:0] != 2'd2) return;
    rate_checks[copy]++;
    if (longint'(second - first) < gap - 2 || longint'(second - first) > gap + 2)
      tb_error($sformatf("%s running: CNT_CYCLES grew by %0d in %0d cycles", job.describe(),
                         second - first, gap));
  endtask

  // SUBMISSION
  // Register bits above each field's width, which read back as zero and
  // must not reach the job
  function automatic void add_junk(rpa_tb_job job);
    job.regs[REG_CFG][31:25] = 7'($urandom);
    foreach (job.regs[i])
      if (desc_reg_mask(i) == 32'h0000_00FF) job.regs[i][31:8] = 24'($urandom);
    job.regs[REG_PART_COUNT][31:5] = 27'($urandom);
  endfunction

  task automatic accept(rpa_tb_job job);
    int id;
    if (chance(30)) add_junk(job);
    board.prepare(job);
    id = job.model_id;
    products[id] = is_broken(job) ? 0 : row_products(job);
    beats[id] = tb_job_beats_expected(id);
    irq_bit[id] = job.regs[REG_CFG][24] ? (is_broken(job) ? 2 : 1) : 0;
    last_state[id] = 1;
    board.ring(job);
    if (job.refused) begin
      tb_error($sformatf("%s refused with %0d entries queued", job.describe(),
                         board.pending[job.copy].size()));
      return;
    end
    live[job.copy].push_back(id);
    since_clear[job.copy].push_back(id);
    accepted++;
  endtask

  // A descriptor rung into the full queue. Its output region must keep its
  // contents, and the staging registers must keep the descriptor.
  task automatic refuse(int copy, int repeats);
    rpa_tb_job job;
    bit [31:0] refused_count;
    int kind = rand_range(0, 4);
    string name = $sformatf("refused_c%0d_%0d", copy, refusals);
    if (kind < 2) job = synthetic_merge(copy, name);
    else job = attention_job(copy, kind == 2 ? OpPartial : OpNorm, name);
    job.regs[REG_CFG][24] = 1'b1;
    for (int i = 0; i < job.out_bytes(); i += 4) begin
      refused_addr.push_back(job.get_addr(REG_OUT_LO) + i);
      refused_words.push_back(tb_mem_read32(job.get_addr(REG_OUT_LO) + i));
    end
    if (kind == 1 || kind == 4) break_descriptor(job);
    if (chance(30)) add_junk(job);
    env.apb[copy].read_ok(AddrRefused, refused_count);
    board.prepare(job);
    for (int i = 0; i < repeats; i++) begin
      board.ring(job);
      if (!job.refused) begin
        tb_error($sformatf("%s: doorbell into a full queue accepted", job.describe()));
        return;
      end
      refusals++;
    end
    env.apb[copy].expect_read(AddrRefused, refused_count + repeats, "REFUSED after refused doorbells");
    board.check_queue(copy);
    if (chance(50))
      for (int i = 0; i < NumDescRegs; i++)
        env.apb[copy].expect_read(AddrDesc + 12'(4 * i), job.regs[i] & desc_reg_mask(i),
                                  $sformatf("staging register %0d after a refused doorbell", i));
  endtask

  // Retires the oldest job once a scan has seen it done.
  task automatic retire_done(int copy);
    rpa_tb_job job = board.pending[copy][0];
    board.complete_oldest(copy);
    if (board.pending[copy].size() > 0 && board.pending[copy][0] == job)
      tb_error($sformatf("%s: seen done but not retired", job.describe()));
  endtask

  // STREAM OF ONE COPY
  // The queue is refilled as soon as an entry is retired, so it stays at 15
  // or 16 entries, and doorbells are refused while it is full.
  task automatic stream(int copy);
    int polls = 0;
    env.apb[copy].write_ok(AddrIrqEnable, 32'h3);
    env.apb[copy].write_ok(AddrIrqStatus, 32'h3);
    clear_counters(copy);
    while (made[copy] < jobs_per_copy || backlog[copy].size() > 0) begin
      while (board.pending[copy].size() < QueueDepth &&
             (backlog[copy].size() > 0 || made[copy] < jobs_per_copy)) begin
        if (backlog[copy].size() == 0) next_group(copy);
        accept(backlog[copy].pop_front());
      end
      if (board.pending[copy].size() == QueueDepth && chance(25))
        refuse(copy, chance(25) ? rand_range(2, 4) : 1);

      check_irq(copy);
      polls++;
      if (chance(50)) check_counters(copy);
      if (chance(20)) check_cycle_rate(copy);
      if (seen_done[board.pending[copy][0].model_id]) begin
        // full queue with its oldest entry done, so the refused doorbell
        // names a done entry
        if (board.pending[copy].size() == QueueDepth && chance(30)) refuse(copy, 1);
        retire_done(copy);
        if (chance(60)) clear_irq(copy);
      end else begin
        clear_irq(copy);
        env.apb[copy].cycles(rand_range(0, 200));
      end
    end
    tb_note($sformatf("copy %0d: %0d groups queued after %0d polls, %0d rate checks", copy,
                      made[copy], polls, rate_checks[copy]));
    wait_all_done(copy);
    final_counters(copy);
    board.drain(copy);
    for (int i = 0; i < QueueDepth; i++)
      env.apb[copy].expect_read(AddrJobStatus + 12'(4 * i), 32'h0, "JOB_STATUS after the stream");
    board.check_queue(copy);
  endtask

  task automatic wait_all_done(int copy);
    bit all_done;
    do begin
      check_irq(copy);
      all_done = 1'b1;
      for (int i = 0; i < board.pending[copy].size(); i++)
        if (!seen_done[board.pending[copy][i].model_id]) all_done = 1'b0;
      if (!all_done) begin
        check_counters(copy);
        env.apb[copy].cycles(rand_range(0, 200));
      end
    end while (!all_done);
  endtask

  // Every job is done but not retired. The counters must hold while no job
  // is dispatched and match the jobs exactly, and irq must follow
  // IRQ_STATUS.
  task automatic final_counters(int copy);
    longint value[3];
    longint later[3];
    longint all_products = 0;
    longint all_beats = 0;
    bit [31:0] status;
    for (int i = 0; i < since_clear[copy].size(); i++) begin
      all_products += products[since_clear[copy][i]];
      all_beats += beats[since_clear[copy][i]];
    end
    env.read_counters(copy, value[0], value[1], value[2]);
    env.apb[copy].cycles(300);
    env.read_counters(copy, later[0], later[1], later[2]);
    if (later[0] != value[0])
      tb_error($sformatf("copy %0d: CNT_CYCLES went from %0d to %0d with every job done", copy,
                         value[0], later[0]));
    if (value[1] != all_beats || value[1] != env.port[copy].r_beats - beats_base[copy])
      tb_error($sformatf("copy %0d: CNT_RBEATS %0d, the jobs read %0d and the port took %0d", copy,
                         value[1], all_beats, env.port[copy].r_beats - beats_base[copy]));
    if (value[2] != all_products)
      tb_error($sformatf("copy %0d: CNT_SCORE %0d, the job geometry gives %0d", copy, value[2],
                         all_products));
    tb_note($sformatf("copy %0d: CNT_CYCLES %0d CNT_RBEATS %0d CNT_SCORE %0d", copy, value[0],
                      value[1], value[2]));
    env.apb[copy].read_ok(AddrIrqStatus, status);
    if (env.apb[copy].vif.irq !== (status[1:0] != 0))
      tb_error($sformatf("copy %0d: irq %0b with IRQ_STATUS 0x%08h and both enables", copy,
                         env.apb[copy].vif.irq, status));
  endtask

  task automatic check_refused_outputs();
    int changed = 0;
    foreach (refused_addr[i])
      if (tb_mem_read32(refused_addr[i]) != int'(refused_words[i])) begin
        if (changed++ < 4)
          tb_error($sformatf("output word 0x%010h of a refused descriptor changed", refused_addr[i]));
      end
    tb_note($sformatf("%0d refused doorbells, %0d output words of refused descriptors unchanged",
                      refusals, refused_addr.size() - changed));
    if (refusals == 0) tb_error("no doorbell was refused");
  endtask

  // HANDOFF BETWEEN COPIES
  // Partial jobs on one copy, and the merge of their records rung on the
  // other copy as soon as irq shows the last of them done. Pieces
  // of the merge copy are queued ahead of the merge there.
  task automatic handoff(int round, int source);
    int target = 1 - source;
    string name = $sformatf("handoff_%0d", round);
    rpa_tb_job whole = attention_job(source, OpNorm, name);
    rpa_tb_job pieces[$];
    rpa_tb_job merge;
    rpa_tb_job last_piece;
    int count = rand_range(1, 4);
    int unsigned stride;
    longint first = whole.regs[REG_TOK_BEGIN];
    longint last = whole.regs[REG_TOK_END];
    longint records = builder.alloc_records(count, whole.head_dim(), whole.heads(), stride);
    longint rise;
    int waited = 0;

    for (int i = 0; i < count; i++) begin
      rpa_tb_job piece = whole.clone($sformatf("%s_piece%0d", name, i));
      piece.copy = source;
      piece.regs[REG_CFG][1:0] = OpPartial;
      piece.regs[REG_CFG][24] = 1'b0;
      piece.regs[REG_TOK_BEGIN] = 32'(first + (last - first) * i / count);
      piece.regs[REG_TOK_END] = 32'(first + (last - first) * (i + 1) / count);
      piece.set_addr(REG_OUT_LO, records + longint'(i) * stride);
      pieces.push_back(piece);
    end
    if (count > 1 && chance(40)) pieces[0].copy = target;
    foreach (pieces[i]) if (pieces[i].copy == source) last_piece = pieces[i];
    last_piece.regs[REG_CFG][24] = 1'b1;
    merge = builder.merge({name, "_merge"}, target, whole.head_dim(), whole.heads(), records,
                          count, stride);
    merge.regs[REG_CFG][24] = chance(50);

    env.apb[source].write_ok(AddrIrqStatus, 32'h3);
    env.apb[source].write_ok(AddrIrqEnable, 32'h1);
    foreach (pieces[i]) if (pieces[i].copy == target) board.submit(pieces[i]);
    board.prepare(merge);
    foreach (pieces[i]) if (pieces[i].copy == source) board.submit(pieces[i]);

    while (env.apb[source].vif.irq !== 1'b1 && waited < 200_000) begin
      env.apb[source].cycles(1);
      waited++;
    end
    rise = cycle_count;
    if (env.apb[source].vif.irq !== 1'b1) tb_error($sformatf("%s: irq never rose", name));
    board.ring(merge);
    if (tb_job_writes_done(last_piece.model_id) == 0)
      tb_error($sformatf("%s: irq before every write of %s was answered", name,
                         last_piece.describe()));
    tb_note($sformatf("%s: merge of %0d records on copy %0d rung %0d cycles after irq", name, count,
                      target, merge.doorbell_cycle - rise));

    fork
      board.drain(source);
      board.drain(target);
    join
    env.apb[source].expect_read(AddrIrqStatus, 32'h1, "IRQ_STATUS after the pieces");
    env.apb[source].write_ok(AddrIrqStatus, 32'h1);
    expect_error(merge, 0);
    if (whole.dump_json && status_error(merge) == 0 && json_path != "")
      tb_json_dump(json_path, merge.name, whole.packed_regs(), merge.get_addr(REG_OUT_LO));
    accepted += count + 1;
  endtask

  // INTERRUPT CLEARS AGAINST COMPLETIONS
  // IRQ_STATUS is cleared back to back while one job at a time completes. A
  // set that meets a clear in one cycle must win, so every completion shows
  // on irq for at least a cycle or leaves its bit set.
  task automatic clear_race(int copy, int rounds);
    rpa_tb_apb_driver apb = env.apb[copy];
    apb.write_ok(AddrIrqEnable, 32'h3);
    for (int round = 0; round < rounds; round++) begin
      string name = $sformatf("clear_race_c%0d_%0d", copy, round);
      rpa_tb_job job;
      bit [31:0] status;
      bit [31:0] value;
      bit seen_high = 1'b0;
      bit stop = 1'b0;
      int writes = 0;
      randcase
        3: job = attention_job(copy, OpNorm, name);
        2: job = attention_job(copy, OpPartial, name);
        2: job = synthetic_merge(copy, name);
        2: job = broken_job(copy, name);
      endcase
      job.regs[REG_CFG][24] = 1'b1;
      apb.write_ok(AddrIrqStatus, 32'h3);
      accepted++;
      fork
        while (!stop) begin
          apb.cycles(1);
          if (apb.vif.irq === 1'b1) seen_high = 1'b1;
        end
        begin
          board.submit(job);
          do begin
            apb.write_ok(AddrIrqStatus, 32'h3);
            if (++writes % 8 == 0) apb.read_ok(AddrJobStatus + 12'(4 * job.slot), status);
          end while (status[1:0] != 2'd3 && writes < 50_000);
          stop = 1'b1;
        end
      join
      apb.read_ok(AddrIrqStatus, value);
      if (!seen_high && value == 0)
        tb_error($sformatf("%s: completed under IRQ_STATUS clears without irq or a status bit",
                           job.describe()));
      board.drain(copy);
    end
  endtask

  task run();
    void'($value$plusargs("MODES_JOBS=%d", jobs_per_copy));
    void'($value$plusargs("MODES_ROUNDS=%d", handoff_rounds));
    watchdog_cycles = 60_000 + 3_000 * longint'(jobs_per_copy + handoff_rounds);
    power_on();
    for (int copy = 0; copy < NumCopies; copy++) begin
      env.quiet_port(copy);
      last_fmt[copy] = rand_range(Fp8, Bf16);
      last_dim[copy] = chance(50) ? 64 : 128;
      last_heads[copy] = 0;
      last_kind[copy] = -1;
    end
    env.port[0].ar_ready_pct = 70;
    env.port[0].reorder = 1'b1;
    env.port[0].b_delay_max = 20;
    env.busy_port(1);

    // both copies stream at once against the one memory
    fork
      stream(0);
      stream(1);
    join
    check_refused_outputs();

    // slow write responses on the source copy, a short read latency on the target
    env.port[0].b_delay_min = 20;
    env.port[0].b_delay_max = 120;
    env.port[1].b_delay_min = 20;
    env.port[1].b_delay_max = 120;
    env.port[0].read_latency = 3;
    env.port[1].read_latency = 3;
    for (int round = 0; round < handoff_rounds; round++) handoff(round, round % 2);
    fork
      clear_race(0, 2 * handoff_rounds);
      clear_race(1, 2 * handoff_rounds);
    join
    finish_checks(accepted);
  endtask
endclass

// Every ordered pair of modes back to back on both copies. A mode is the
// kind (normalized, partial, merge), the format and d, and the sequence of
// each copy is a de Bruijn sequence over the 12 modes, reversed on copy 1.
class rpa_test_modes_pairs extends rpa_test_modes;
  localparam int NumModes = 12;

  int plan[NumCopies][$];
  bit pair_seen[NumCopies][NumModes][NumModes];

  function new(rpa_tb_env env);
    super.new(env);
  endfunction

  function automatic void de_bruijn(ref int order[$]);
    bit used[NumModes][NumModes];
    bit extended;
    order = '{0};
    do begin
      int previous = order[$];
      extended = 1'b0;
      for (int mode = NumModes - 1; mode >= 0 && !extended; mode--)
        if (!used[previous][mode]) begin
          used[previous][mode] = 1'b1;
          order.push_back(mode);
          extended = 1'b1;
        end
    end while (extended);
  endfunction

  virtual function void next_group(int copy);
    int mode = plan[copy].pop_front();
    int kind = mode / 4;
    int fmt = (mode / 2) % 2;
    int head_dim = mode % 2 == 1 ? 128 : 64;
    int heads;
    int unsigned first;
    int unsigned last;
    int unsigned window;
    string name = $sformatf("pairs_c%0d_%0d_mode%0d", copy, made[copy], mode);
    rpa_tb_job job;
    if (made[copy] > 0) pair_seen[copy][last_kind[copy]][mode] = 1'b1;
    last_kind[copy] = mode;
    do heads = rand_range(1, 8); while (heads == last_heads[copy]);
    last_heads[copy] = heads;

    // a descriptor error now and then between two modes
    if (chance(6)) begin
      rpa_tb_job bad = broken_job(copy, {name, "_broken"});
      bad.regs[REG_CFG][24] = chance(70);
      backlog[copy].push_back(bad);
    end
    if (kind == 2) begin
      job = record_merge(copy, name, head_dim, heads);
      job.regs[REG_CFG][5:4] = 2'(fmt);
    end else begin
      pick_range(first, last, window);
      job = fresh_attention(copy, kind, name, fmt, head_dim, heads, first, last, window);
    end
    job.regs[REG_CFG][24] = chance(70);
    backlog[copy].push_back(job);
    made[copy]++;
  endfunction

  task run();
    int missing = 0;
    de_bruijn(plan[0]);
    for (int i = plan[0].size() - 1; i >= 0; i--) plan[1].push_back(plan[0][i]);
    jobs_per_copy = plan[0].size();
    watchdog_cycles = 60_000 + 1_200 * longint'(jobs_per_copy);
    power_on();
    for (int copy = 0; copy < NumCopies; copy++) begin
      env.quiet_port(copy);
      last_heads[copy] = 0;
    end
    env.port[0].reorder = 1'b1;
    env.port[0].b_delay_max = 20;
    env.port[1].interleave = 1'b1;
    env.port[1].reorder = 1'b1;
    env.port[1].ar_ready_pct = 60;
    env.port[1].read_latency = 30;

    fork
      stream(0);
      stream(1);
    join
    check_refused_outputs();
    for (int copy = 0; copy < NumCopies; copy++)
      for (int from = 0; from < NumModes; from++)
        for (int to = 0; to < NumModes; to++) missing += !pair_seen[copy][from][to];
    if (missing != 0) tb_error($sformatf("%0d mode pairs never ran back to back", missing));
    finish_checks(accepted);
  endtask
endclass
