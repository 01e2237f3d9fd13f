class rpa_test_online extends rpa_tb_test;
  int count;

  function new(rpa_tb_env env);
    super.new(env);
  endfunction

  function automatic real decode(int fmt, int bits);
    int  exponent;
    int  mantissa;
    real value;
    if (fmt == Bf16) begin
      exponent = (bits >> 7) & 255;
      mantissa = bits & 127;
      if (exponent == 0) value = mantissa / 128.0 * 2.0 ** -126;
      else value = (1.0 + mantissa / 128.0) * 2.0 ** (exponent - 127);
      return bits[15] ? -value : value;
    end
    exponent = (bits >> 3) & 15;
    mantissa = bits & 7;
    if (exponent == 0) value = mantissa / 8.0 * 2.0 ** -6;
    else value = (1.0 + mantissa / 8.0) * 2.0 ** (exponent - 7);
    return bits[7] ? -value : value;
  endfunction

  function automatic int elem(longint row, int fmt, int index);
    if (fmt == Bf16) return tb_mem_read32(row + 2 * index) & 16'hFFFF;
    return tb_mem_read32(row + index) & 8'hFF;
  endfunction

  // ONLINE RESCALING
  // The score order follows query head 0 only. The other heads of the group
  // see the same rows in an unrelated order.
  task automatic score_orders(string name, int fmt);
    localparam int HeadDim = 128;
    localparam int Tokens = 200;
    rpa_tb_job job;
    longint query;
    int words = HeadDim * (fmt == Bf16 ? 2 : 1) / 4;
    int keys[Tokens][$];
    int values[Tokens][$];
    real score[Tokens];
    int order[$];
    string suffix[3] = '{"rising", "falling", "unsorted"};

    job   = builder.attention(name, 0, OpNorm, fmt, HeadDim, 4, 0, Tokens);
    query = job.get_addr(REG_Q_LO);

    // snapshot rows and rough scores
    for (int t = 0; t < Tokens; t++) begin
      longint key_row = row_addr(job, 0, t);
      longint value_row = row_addr(job, 1, t);
      for (int w = 0; w < words; w++) begin
        keys[t].push_back(tb_mem_read32(key_row + 4 * w));
        values[t].push_back(tb_mem_read32(value_row + 4 * w));
      end
      score[t] = 0.0;
      for (int j = 0; j < HeadDim; j++)
      score[t] += decode(Bf16, elem(query, Bf16, j)) * decode(fmt, elem(key_row, fmt, j));
    end

    // ascending score order
    for (int t = 0; t < Tokens; t++) begin
      int position = order.size();
      while (position > 0 && score[order[position-1]] > score[t]) position--;
      order.insert(position, t);
    end

    for (int run = 0; run < 3; run++) begin
      rpa_tb_job copy_job = job.clone($sformatf("%s_%s", name, suffix[run]));
      int source[$] = order;
      if (run == 1) source.reverse();
      if (run == 2) source.shuffle();

      for (int t = 0; t < Tokens; t++) begin
        longint key_row = row_addr(job, 0, t);
        longint value_row = row_addr(job, 1, t);
        for (int w = 0; w < words; w++) begin
          tb_mem_write32(key_row + 4 * w, keys[source[t]][w]);
          tb_mem_write32(value_row + 4 * w, values[source[t]][w]);
        end
      end

      copy_job.dump_json = 1'b1;
      env.run_job(copy_job);
      count++;
      expect_error(copy_job, 0);
    end
  endtask

  // MERGE WITH EMPTY AND POISONED RECORDS
  // Records 0 to 14 split the windowed job exactly, so the merge over them is
  // dumped against it. Record 15 repeats tokens 100 to 109 with a NaN key,
  // and the merge over all 16 is checked against the model only.
  task automatic merge_records();
    localparam int HeadDim = 128;
    localparam int Heads = 4;
    int unsigned cuts[$] = '{10, 20, 30, 40, 40, 90, 130, 130, 170, 200, 230, 250, 265, 265};
    int unsigned bounds[$];
    rpa_tb_job whole;
    rpa_tb_job pieces[$];
    rpa_tb_job poisoned;
    rpa_tb_job clean_merge;
    rpa_tb_job full_merge;
    longint records;
    longint out;
    int unsigned stride;

    // pieces below WIN_BEGIN are fully masked
    whole   = builder.attention("merge16", 0, OpNorm, Fp8, HeadDim, Heads, 0, 280, 40);
    records = builder.alloc_records(16, HeadDim, Heads, stride);
    bounds.push_back(0);
    foreach (cuts[i]) bounds.push_back(cuts[i]);
    bounds.push_back(280);
    for (int i = 0; i + 1 < bounds.size(); i++) begin
      rpa_tb_job piece = whole.clone($sformatf("merge16_piece%0d", i));
      piece.copy = i % NumCopies;
      piece.regs[REG_CFG][1:0] = OpPartial;
      piece.regs[REG_TOK_BEGIN] = bounds[i];
      piece.regs[REG_TOK_END] = bounds[i+1];
      piece.set_addr(REG_OUT_LO, records + longint'(i) * stride);
      pieces.push_back(piece);
    end
    run_all(pieces);
    count += pieces.size();

    clean_merge = builder.merge("merge16_clean", 1, HeadDim, Heads, records, 15, stride);
    env.run_job(clean_merge);
    count++;
    expect_error(clean_merge, 0);
    if (status_error(clean_merge) == 0 && json_path != "")
      tb_json_dump(json_path, clean_merge.name, whole.packed_regs(), clean_merge.get_addr(REG_OUT_LO
                   ));

    // Poison after the clean dump, because the dump reads K and V from memory.
    poisoned = whole.clone("merge16_poisoned");
    poisoned.regs[REG_CFG][1:0] = OpPartial;
    poisoned.regs[REG_TOK_BEGIN] = 100;
    poisoned.regs[REG_TOK_END] = 110;
    poisoned.set_addr(REG_OUT_LO, records + 15 * longint'(stride));
    set_elem(row_addr(poisoned, 0, 104), Fp8, 7, 8'h7F);
    env.run_job(poisoned);
    count++;

    full_merge = builder.merge("merge16_full", 0, HeadDim, Heads, records, 16, stride);
    env.run_job(full_merge);
    count++;
    expect_error(full_merge, 0);

    // The key row is shared by the group, so every head is poisoned.
    if (status_error(full_merge) == 0 && full_merge.status[8] != 1'b1)
      tb_error($sformatf("%s: NaN flag clear", full_merge.describe()));
    out = full_merge.get_addr(REG_OUT_LO);
    for (int w = 0; w < Heads * HeadDim / 2; w++) begin
      int seen = tb_mem_read32(out + 4 * w);
      if (seen != 32'h7FC0_7FC0) begin
        tb_error(
            $sformatf(
            "%s: output word %0d is 0x%08h, expected 0x7fc07fc0", full_merge.describe(), w, seen));
        break;
      end
    end
  endtask

  task run();
    power_on();
    env.quiet_port(0);
    env.quiet_port(1);
    score_orders("online_fp8", Fp8);
    score_orders("online_bf16", Bf16);
    merge_records();
    finish_checks(count);
  endtask
endclass
