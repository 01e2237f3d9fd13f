class rpa_test_split_merge extends rpa_tb_test;
  int count;

  function new(rpa_tb_env env);
    super.new(env);
  endfunction

  // Partial jobs over the pieces of an unsplit job, alternating copies.
  function automatic void split(rpa_tb_job whole, int unsigned cuts[$], int first_copy,
                                ref rpa_tb_job pieces[$], output longint records,
                                output int unsigned stride);
    int unsigned bounds[$];
    bounds.push_back(whole.regs[REG_TOK_BEGIN]);
    foreach (cuts[i]) bounds.push_back(cuts[i]);
    bounds.push_back(whole.regs[REG_TOK_END]);
    records = builder.alloc_records(cuts.size() + 1, whole.head_dim(), whole.heads(), stride);
    for (int i = 0; i + 1 < bounds.size(); i++) begin
      rpa_tb_job piece = whole.clone($sformatf("%s_piece%0d", whole.name, i));
      piece.copy = (first_copy + i) % NumCopies;
      piece.regs[REG_CFG][1:0] = OpPartial;
      piece.regs[REG_TOK_BEGIN] = bounds[i];
      piece.regs[REG_TOK_END] = bounds[i+1];
      piece.set_addr(REG_OUT_LO, records + longint'(i) * stride);
      pieces.push_back(piece);
    end
  endfunction

  // Pieces of the other copy finish before the merge is queued. Pieces of
  // the merge copy stay queued ahead of it, so the merge has to wait for them.
  task automatic run_pieces(rpa_tb_job pieces[$], int merge_copy);
    fork
      begin
        foreach (pieces[i]) if (pieces[i].copy != merge_copy) board.submit(pieces[i]);
        board.drain(1 - merge_copy);
      end
      begin
        foreach (pieces[i]) if (pieces[i].copy == merge_copy) board.submit(pieces[i]);
      end
    join
    count += pieces.size();
  endtask

  task automatic merge_and_check(rpa_tb_job whole, rpa_tb_job merge, bit dump);
    board.submit(merge);
    board.drain(merge.copy);
    count++;
    expect_error(merge, 0);
    if (dump && status_error(merge) == 0 && json_path != "")
      tb_json_dump(json_path, merge.name, whole.packed_regs(), merge.get_addr(REG_OUT_LO));
  endtask

  task automatic plain_split(string name, int fmt, int head_dim, int heads, int unsigned first,
                             int unsigned last, int unsigned cuts[$], int merge_copy);
    rpa_tb_job whole;
    rpa_tb_job pieces[$];
    longint records;
    int unsigned stride;
    whole = builder.attention(name, 0, OpNorm, fmt, head_dim, heads, first, last);
    split(whole, cuts, merge_copy, pieces, records, stride);
    run_pieces(pieces, merge_copy);
    merge_and_check(whole, builder.merge(
                    {name, "_merge_a"}, merge_copy, head_dim, heads, records, pieces.size(), stride
                    ), 1'b1);
    merge_and_check(
        whole, builder.merge(
        {name, "_merge_b"}, 1 - merge_copy, head_dim, heads, records, pieces.size(), stride), 1'b1);
  endtask

  // Every piece before WIN_BEGIN is all masked and leaves empty heads. The
  // merge runs right after a normal job of its copy, so stale accumulators
  // would show.
  task automatic windowed_split(string name, int unsigned last, int unsigned window,
                                int unsigned cuts[$]);
    rpa_tb_job whole;
    rpa_tb_job pieces[$];
    longint records;
    int unsigned stride;
    whole = builder.attention(name, 0, OpNorm, Bf16, 128, 2, 0, last, window);
    split(whole, cuts, 1, pieces, records, stride);
    foreach (pieces[i]) pieces[i].copy = 1;
    run_pieces(pieces, 0);
    env.run_job(builder.attention({name, "_warm"}, 0, OpNorm, Bf16, 128, 2, 0, 60));
    count++;
    merge_and_check(whole, builder.merge({name, "_merge"}, 0, 128, 2, records, pieces.size(), stride
                    ), window < last);
  endtask

  task run();
    int unsigned no_cuts[$];
    watchdog_cycles = 1_500_000;
    power_on();
    env.quiet_port(0);
    env.quiet_port(1);
    env.port[0].b_delay_max = 30;
    env.port[1].reorder = 1'b1;
    env.port[1].interleave = 1'b1;
    builder.v_scale = 32'h3FC0_0000;
    plain_split("split_fp8", Fp8, 128, 4, 0, 300, '{75, 150, 230}, 0);
    plain_split("split_fp8_g1", Fp8, 128, 1, 5, 120, '{64}, 1);
    builder.v_scale = 32'h3E80_0000;
    plain_split("split_bf16", Bf16, 64, 3, 17, 260, '{40, 41, 200}, 1);
    builder.v_scale = 32'h4110_0000;
    plain_split("split_many", Fp8, 64, 8, 5, 290,
                '{20, 40, 60, 80, 100, 120, 140, 160, 180, 200, 220, 240, 250, 270, 280}, 0);
    builder.v_scale = 32'h3FC0_0000;
    plain_split("split_none", Bf16, 128, 2, 3, 90, no_cuts, 1);
    windowed_split("window_split", 200, 150, '{100});
    windowed_split("window_all_masked", 100, 150, '{50});
    builder.v_scale = 0;
    finish_checks(count);
  endtask
endclass
