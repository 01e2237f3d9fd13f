// Output kinds of one head, as the numerics rules give them
localparam int HeadFinite = 0;
localparam int HeadNan = 1;
localparam int HeadZero = 2;
localparam int HeadNotFinite = 3;

class rpa_test_numerics_base extends rpa_tb_test;
  int count;

  function new(rpa_tb_env env);
    super.new(env);
  endfunction

  task automatic one(rpa_tb_job job);
    env.run_job(job);
    count++;
    expect_error(job, 0);
  endtask

  // BF16 bits of a value that BF16 holds exactly
  function automatic bit [15:0] bf16(real value);
    bit [63:0] bits = $realtobits(value);
    int field = int'(bits[62:52]) - 1023 + 127;
    if (value == 0.0) return {bits[63], 15'h0};
    if (bits[44:0] != 0 || field < 1 || field > 254)
      tb_error($sformatf("score %f has no exact BF16 encoding", value));
    return {bits[63], 8'(field), bits[51:45]};
  endfunction

  function automatic void set_query(rpa_tb_job job, bit [15:0] bits);
    longint query = job.get_addr(REG_Q_LO);
    for (int j = 0; j < job.heads() * job.head_dim(); j++) set_elem(query, Bf16, j, bits);
  endfunction

  function automatic void set_head_query(rpa_tb_job job, int head, bit [15:0] bits);
    longint query = job.get_addr(REG_Q_LO);
    for (int j = 0; j < job.head_dim(); j++) set_elem(query, Bf16, head * job.head_dim() + j, bits);
  endfunction

  function automatic void set_token(rpa_tb_job job, longint token, int key_bits, int value_bits);
    set_row(row_addr(job, 0, token), job.fmt(), job.head_dim(), key_bits);
    set_row(row_addr(job, 1, token), job.fmt(), job.head_dim(), value_bits);
  endfunction

  function automatic int out_elem(rpa_tb_job job, int head, int elem);
    longint out = job.get_addr(REG_OUT_LO);
    if (job.op() == OpPartial)
      return tb_mem_read32(out + 256 + 4 * (head * job.head_dim() + elem));
    return tb_mem_read32(out + 2 * (head * job.head_dim() + elem)) & 16'hFFFF;
  endfunction

  function automatic int out_header(rpa_tb_job job, int word);
    return tb_mem_read32(job.get_addr(REG_OUT_LO) + 4 * word);
  endfunction

  // Every element of a head against its kind, independent of the model
  function automatic void expect_head(rpa_tb_job job, int head, int kind, bit [127:0] skip = '0);
    bit partial = job.op() == OpPartial;
    for (int elem = 0; elem < job.head_dim(); elem++) begin
      int bits = out_elem(job, head, elem);
      int field = partial ? (bits >> 23) & 255 : (bits >> 7) & 255;
      int fraction = partial ? bits & 32'h7F_FFFF : bits & 16'h7F;
      bit nan = field == 255 && fraction != 0;
      bit ok;
      if (skip[elem]) continue;
      case (kind)
        HeadNan: ok = nan;
        HeadZero: ok = bits == 0;
        HeadNotFinite: ok = field == 255;
        default: ok = field != 255;
      endcase
      if (!ok) begin
        tb_error($sformatf("%s: head %0d element %0d is 0x%0h, the rules give kind %0d",
                           job.describe(), head, elem, bits, kind));
        return;
      end
    end
  endfunction

  function automatic void expect_word(rpa_tb_job job, string what, int seen, int expected);
    if (seen != expected)
      tb_error($sformatf("%s: %s is 0x%08h, the rules give 0x%08h", job.describe(), what, seen,
                         expected));
  endfunction

  function automatic void expect_header(rpa_tb_job job, int head, bit [31:0] m, bit [31:0] l);
    expect_word(job, $sformatf("m of head %0d", head), out_header(job, head), int'(m));
    expect_word(job, $sformatf("l of head %0d", head), out_header(job, 8 + head), int'(l));
  endfunction

  // Header word that the rules bound but do not fix
  function automatic void expect_between(rpa_tb_job job, string what, int seen, real low, real high,
                                         bit whole = 1'b0);
    real value = bits_real(seen, -1);
    if (seen[30:23] == 8'hFF || value < low || value > high || (whole && value != $floor(value)))
      tb_error($sformatf("%s: %s is 0x%08h, the rules give a %s from %0g to %0g", job.describe(), what,
                         seen, whole ? "whole number" : "value", low, high));
  endfunction

  // Elements [first, last) of a head, all one word
  function automatic void expect_elems(rpa_tb_job job, int head, int first, int last, int expected);
    for (int elem = first; elem < last; elem++) begin
      int seen = out_elem(job, head, elem);
      if (seen != expected) begin
        tb_error($sformatf("%s: head %0d element %0d is 0x%0h, the rules give 0x%0h", job.describe(),
                           head, elem, seen, expected));
        return;
      end
    end
  endfunction

  function automatic int nan_word(rpa_tb_job job);
    return job.op() == OpPartial ? 32'h7FC0_0000 : 16'h7FC0;
  endfunction

  function automatic int minus_inf_word(rpa_tb_job job);
    return job.op() == OpPartial ? 32'hFF80_0000 : 16'hFF80;
  endfunction

  // Head in which one token of a BF16 job weighs one and every other token
  // zero, so each element is the token's value times V_SCALE rounded once.
  // A merge rounds the FP32 body of the partial again to BF16.
  function automatic void expect_one_token(rpa_tb_job job, int head, rpa_tb_job source, longint token,
                                           bit [127:0] skip = '0);
    longint row = row_addr(source, 1, token);
    real scale = bits_real(source.regs[REG_V_SCALE], -1);
    for (int elem = 0; elem < job.head_dim(); elem++) begin
      real product = bits_real(tb_mem_read32(row + 2 * elem) & 16'hFFFF, Bf16) * scale;
      int seen = out_elem(job, head, elem);
      bit [31:0] expected;
      if (skip[elem]) continue;
      case (job.op())
        OpPartial: expected = round_exact(product, 23);
        OpNorm: expected = round_exact(product, 7);
        default: expected = round_exact(bits_real(round_exact(product, 23), -1), 7);
      endcase
      if (seen != int'(expected)) begin
        tb_error($sformatf("%s: head %0d element %0d is 0x%0h, token %0d alone gives 0x%0h",
                           job.describe(), head, elem, seen, token, expected));
        return;
      end
    end
  endfunction

  function automatic rpa_tb_job as_partial(rpa_tb_job job, string name);
    rpa_tb_job partial = job.clone(name);
    partial.regs[REG_CFG][1:0] = OpPartial;
    partial.set_addr(REG_OUT_LO, builder.alloc_out(OpPartial, partial.out_bytes()));
    return partial;
  endfunction

  // Exact RNE of a real to a format with 8 exponent bits and gradual
  // underflow (7 fraction bits for BF16, 23 for FP32). An exact zero gives +0.
  function automatic bit [31:0] round_exact(real value, int fraction_bits);
    bit [63:0] bits = $realtobits(value);
    bit sign = bits[63];
    int exp = int'(bits[62:52]) - 1023;
    longint sig = {12'h001, bits[51:0]};
    int quantum;
    int drop;
    longint kept;
    longint rest;
    longint half;
    if (value == 0.0) return 0;
    quantum = exp - fraction_bits;
    if (quantum < -126 - fraction_bits) quantum = -126 - fraction_bits;
    drop = quantum - (exp - 52);
    if (drop >= 54) return 32'(sign) << (fraction_bits + 8);
    kept = sig >>> drop;
    rest = sig - (kept << drop);
    half = longint'(1) << (drop - 1);
    if (rest > half || (rest == half && kept[0])) kept++;
    if (kept >= (longint'(2) << fraction_bits)) begin
      kept >>>= 1;
      quantum++;
    end
    if (kept < (longint'(1) << fraction_bits))
      return (32'(sign) << (fraction_bits + 8)) | 32'(kept);
    if (quantum + fraction_bits + 127 >= 255)
      return (32'(sign) << (fraction_bits + 8)) | (32'hFF << fraction_bits);
    return (32'(sign) << (fraction_bits + 8)) | (32'(quantum + fraction_bits + 127) << fraction_bits) |
        32'(kept - (longint'(1) << fraction_bits));
  endfunction

  function automatic real bits_real(bit [31:0] bits, int fmt);
    bit [63:0] wide;
    int field;
    if (fmt == Fp8) begin
      field = int'(bits[6:3]);
      return (bits[7] ? -1.0 : 1.0) * (field == 0 ? real'(bits[2:0]) * 2.0 ** -9 :
                                        (8.0 + real'(bits[2:0])) * 2.0 ** (field - 10));
    end
    if (fmt == Bf16) bits = {bits[15:0], 16'h0};
    field = int'(bits[30:23]);
    if (field == 0) return (bits[31] ? -1.0 : 1.0) * real'(bits[22:0]) * 2.0 ** -149;
    wide = {bits[31], 11'(field - 127 + 1023), bits[22:0], 29'h0};
    return $bitstoreal(wide);
  endfunction

  // SCORE CONTROL
  // K_SCALE whose job constant is 1 + 5 * 2^-31 at d = 64 and 1 - 80 * 2^-31
  // at d = 128. No K_SCALE gives exactly 1, so a score can lie a few steps of
  // 2^-24 off its raw sum.
  function automatic bit [31:0] unit_scale(int head_dim);
    return head_dim == 64 ? 32'h40B1_7218 : 32'h40FA_F232;
  endfunction

  // BF16 job in which head h scores token t with key[t][h] + key[t][h + 8],
  // from a query of 1.0 at those two elements and zero elsewhere
  function automatic rpa_tb_job scored(string name, int op, int head_dim, int heads,
                                       int unsigned tok_begin, int unsigned tok_end,
                                       int unsigned win_begin = 0);
    rpa_tb_job job;
    longint query;
    builder.k_scale = unit_scale(head_dim);
    job = builder.attention(name, 0, op, Bf16, head_dim, heads, tok_begin, tok_end, win_begin);
    builder.k_scale = 0;
    query = job.get_addr(REG_Q_LO);
    for (int h = 0; h < heads; h++)
      for (int j = 0; j < head_dim; j++)
        set_elem(query, Bf16, h * head_dim + j, j == h || j == h + 8 ? 16'h3F80 : 16'h0000);
    return job;
  endfunction

  function automatic void set_score(rpa_tb_job job, int head, longint token, bit [15:0] high,
                                    bit [15:0] low = 16'h0000);
    longint row = row_addr(job, 0, token);
    set_elem(row, Bf16, head, high);
    set_elem(row, Bf16, head + 8, low);
  endfunction

  // SPLIT JOBS
  // Partial job over [first, last) of a whole job, with its own block table,
  // page scatter and stride. The attended rows are copied from the whole job
  // and every other row of its pages holds NaN and infinity.
  function automatic rpa_tb_job piece_of(rpa_tb_job whole, string name, int copy,
                                         int unsigned first, int unsigned last, longint record);
    rpa_tb_job piece;
    int unsigned window = whole.regs[REG_WIN_BEGIN];
    int row_bytes = whole.head_dim() * (whole.fmt() == Bf16 ? 2 : 1);
    builder.masked_special_permille = 1000;
    builder.page_number_base = chance(25) ? 64'hFFFF_FF00 : 0;
    piece = builder.attention(name, copy, OpPartial, whole.fmt(), whole.head_dim(), whole.heads(),
                              first, last, window);
    builder.masked_special_permille = 150;
    builder.page_number_base = 0;
    piece.regs[REG_K_SCALE] = whole.regs[REG_K_SCALE];
    piece.regs[REG_V_SCALE] = whole.regs[REG_V_SCALE];
    piece.set_addr(REG_Q_LO, whole.get_addr(REG_Q_LO));
    piece.set_addr(REG_OUT_LO, record);
    for (longint t = first > window ? first : window; t < longint'(last); t++)
      for (int value = 0; value < 2; value++) begin
        longint from = row_addr(whole, value[0], t);
        longint to = row_addr(piece, value[0], t);
        for (int b = 0; b < row_bytes; b += 4) tb_mem_write32(to + b, tb_mem_read32(from + b));
      end
    return piece;
  endfunction

  // Pieces of the other copy finish first, and pieces of the merge copy stay
  // queued ahead of the merge.
  task automatic split_and_merge(rpa_tb_job whole, int unsigned cuts[$], int merge_copy,
                                 bit dump, output rpa_tb_job merge);
    int unsigned bounds[$];
    int unsigned stride;
    longint records;
    rpa_tb_job pieces[$];
    bounds.push_back(whole.regs[REG_TOK_BEGIN]);
    foreach (cuts[i]) bounds.push_back(cuts[i]);
    bounds.push_back(whole.regs[REG_TOK_END]);
    records = builder.alloc_records(bounds.size() - 1, whole.head_dim(), whole.heads(), stride);
    for (int i = 0; i + 1 < bounds.size(); i++)
      pieces.push_back(piece_of(whole, $sformatf("%s_piece%0d", whole.name, i), (merge_copy + i) % 2,
                                bounds[i], bounds[i+1], records + longint'(i) * stride));
    fork
      begin
        foreach (pieces[i]) if (pieces[i].copy != merge_copy) board.submit(pieces[i]);
        board.drain(1 - merge_copy);
      end
      foreach (pieces[i]) if (pieces[i].copy == merge_copy) board.submit(pieces[i]);
    join
    count += pieces.size();
    merge = builder.merge({whole.name, "_merge"}, merge_copy, whole.head_dim(), whole.heads(), records,
                          pieces.size(), stride);
    one(merge);
    if (dump && status_error(merge) == 0 && json_path != "")
      tb_json_dump(json_path, merge.name, whole.packed_regs(), merge.get_addr(REG_OUT_LO));
  endtask

  // MERGE RECORDS
  function automatic void put_head(longint record, int head_dim, int head, bit [31:0] m,
                                   bit [31:0] l, int body_kind);
    tb_mem_write32(record + 4 * head, int'(m));
    tb_mem_write32(record + 32 + 4 * head, int'(l));
    for (int j = 0; j < head_dim; j++) begin
      bit [31:0] body;
      case (body_kind)
        1: body = 32'h7FC0_0000 | 32'($urandom_range(255, 1));
        2: body = j % 2 ? 32'hFF80_0000 : 32'h7F80_0000;
        3: body = j % 4 ? rand_fp32(118, 134, 1'b1) : 32'h0;
        4: body = rand_fp32(0, 254, 1'b1);
        default: body = rand_fp32(118, 134, 1'b1);
      endcase
      tb_mem_write32(record + 256 + 4 * (head * head_dim + j), int'(body));
    end
  endfunction

  function automatic void clear_header(longint record);
    for (int h = 0; h < NumHeads; h++) begin
      tb_mem_write32(record + 4 * h, 32'hFF80_0000);
      tb_mem_write32(record + 32 + 4 * h, 0);
    end
    for (int b = 64; b < 256; b += 4) tb_mem_write32(record + b, 0);
  endfunction
endclass

class rpa_test_numerics_extremes extends rpa_test_numerics_base;
  function new(rpa_tb_env env);
    super.new(env);
  endfunction

  // MASKED SPECIALS
  // Rows outside the attended range but in a read page hold NaN and
  // infinity in keys and values, and must reach no output.
  task automatic masked_specials();
    rpa_tb_job job;
    builder.masked_special_permille = 1000;

    job = builder.attention("masked_fp8_d64", 0, OpNorm, Fp8, 64, 3, 6, 29);
    for (int t = 0; t < 6; t++) set_token(job, t, t % 2 ? 8'h7F : 8'hFF, t % 2 ? 8'hFF : 8'h7F);
    for (int t = 29; t < 32; t++) set_token(job, t, 8'hFF, 8'h7F);
    job.dump_json = 1'b1;
    one(job);
    expect_head(job, 2, HeadFinite);

    job = builder.attention("masked_window_bf16_d64", 0, OpNorm, Bf16, 64, 4, 0, 75, 37);
    for (int t = 32; t < 37; t++) set_token(job, t, t % 2 ? 16'h7F80 : 16'h7FC1, 16'hFFFF);
    for (int t = 75; t < 80; t++) set_token(job, t, 16'hFF80, t % 2 ? 16'h7F80 : 16'hFF80);
    job.dump_json = 1'b1;
    one(job);
    expect_head(job, 0, HeadFinite);

    job = builder.attention("masked_window_fp8_d128", 0, OpPartial, Fp8, 128, 2, 9, 50, 21);
    for (int t = 16; t < 21; t++) set_token(job, t, 8'h7F, 8'hFF);
    for (int t = 50; t < 64; t++) set_token(job, t, 8'hFF, 8'h7F);
    one(job);
    expect_head(job, 1, HeadFinite);

    job = builder.attention("masked_bf16_d128", 0, OpNorm, Bf16, 128, 2, 17, 18);
    for (int t = 16; t < 32; t++) if (t != 17) set_token(job, t, 16'h7F80, 16'h7FC0);
    job.dump_json = 1'b1;
    one(job);
    expect_head(job, 1, HeadFinite);
    builder.masked_special_permille = 150;
  endtask

  // SCORE LIMITS
  // Queries of +-2^60 against keys below 2^-57 give scores below 2100 in
  // magnitude. A key row of 2^60 takes the raw score to +-2^127, and the
  // score saturates. The top limit lifts m to 32767 and weighs one. The
  // bottom limit leaves the token attended with zero probability, so its NaN
  // and infinite values still reach the output.
  function automatic rpa_tb_job limit_job(string name, int op, int unsigned tok_end);
    rpa_tb_job job;
    builder.k_scale = 32'h4180_0000;
    builder.key_profile.exp_lo = -63;
    builder.key_profile.exp_hi = -58;
    job = builder.attention(name, 0, op, Bf16, 128, 3, 3, tok_end);
    builder.k_scale = 0;
    builder.key_profile.exp_lo = -3;
    builder.key_profile.exp_hi = 2;
    set_head_query(job, 0, 16'h5D80);
    set_head_query(job, 1, 16'hDD80);
    set_head_query(job, 2, 16'h5D80);
    return job;
  endfunction

  // Token 20 holds one key in every element, NaN values in elements 0 to 63
  // and minus infinity above. Head 2 reads key element 0 alone.
  function automatic void set_one_row(rpa_tb_job job, bit [15:0] key);
    longint query = job.get_addr(REG_Q_LO);
    for (int j = 1; j < 128; j++) set_elem(query, Bf16, 256 + j, 16'h0000);
    set_row(row_addr(job, 0, 20), Bf16, 128, key);
    for (int j = 0; j < 128; j++) set_elem(row_addr(job, 1, 20), Bf16, j, j < 64 ? 16'h7FC0 : 16'hFF80);
  endfunction

  // Page 0 with NaN values and page 2 with minus infinity
  function automatic void set_limit_pages(rpa_tb_job job, bit [15:0] key);
    for (int t = 3; t < 16; t++) set_token(job, t, key, 16'h7FC0);
    for (int t = 32; t < 48; t++) set_token(job, t, key, 16'hFF80);
  endfunction

  function automatic void expect_row_values(rpa_tb_job job, int head);
    expect_elems(job, head, 0, 64, nan_word(job));
    expect_elems(job, head, 64, 128, minus_inf_word(job));
  endfunction

  // Head whose maximum comes from ordinary scores and whose top token
  // weighs at least 0.5
  function automatic void expect_ordinary_header(rpa_tb_job job, int head, int tokens);
    expect_between(job, $sformatf("m of head %0d", head), out_header(job, head), -2100, 2100, 1'b1);
    expect_between(job, $sformatf("l of head %0d", head), out_header(job, 8 + head), 0.5, tokens);
  endfunction

  task automatic score_limits();
    rpa_tb_job job;

    // token 20 weighs one in heads 0 and 2 and zero in head 1, and its
    // values reach all three
    job = limit_job("saturated_one_row", OpNorm, 70);
    set_one_row(job, 16'h5D80);
    one(job);
    for (int h = 0; h < 3; h++) expect_row_values(job, h);
    job = as_partial(job, "saturated_one_row_partial");
    one(job);
    for (int h = 0; h < 3; h++) expect_row_values(job, h);
    expect_header(job, 0, 32'h46FF_FE00, 32'h3F80_0000);
    expect_header(job, 2, 32'h46FF_FE00, 32'h3F80_0000);
    expect_ordinary_header(job, 1, 67);

    // a whole page at the bottom limit in head 1, first in the job and again
    // between ordinary pages, and 29 tokens of weight one in heads 0 and 2
    job = limit_job("saturated_pages", OpPartial, 64);
    set_limit_pages(job, 16'h5D80);
    one(job);
    expect_ordinary_header(job, 1, 32);
    expect_head(job, 1, HeadNan);
    expect_header(job, 0, 32'h46FF_FE00, 32'h41E8_0000);
    expect_header(job, 2, 32'h46FF_FE00, 32'h41E8_0000);
    expect_head(job, 2, HeadNan);

    // every token at the bottom limit in head 1: attended, but l = 0
    job = limit_job("saturated_all_low", OpPartial, 40);
    for (int t = 3; t < 40; t++) set_token(job, t, 16'h5D80, 16'h7FC0);
    one(job);
    expect_header(job, 1, 32'hC700_0000, 32'h0);
    expect_head(job, 1, HeadNan);
    expect_header(job, 0, 32'h46FF_FE00, 32'h4214_0000);
    expect_head(job, 0, HeadNan);

    job = limit_job("saturated_all_low_norm", OpNorm, 40);
    for (int t = 3; t < 40; t++) set_token(job, t, 16'h5D80, 16'h7FC0);
    one(job);
    expect_head(job, 1, HeadZero);
    expect_head(job, 0, HeadNan);

    // Largest finite K_SCALE. Every score saturates or is zero, so each
    // probability is 0 or 1 and l counts tokens. Token 20 lifts head 0 to
    // the top.
    builder.k_scale = 32'h7F7F_FFFF;
    one(builder.attention("saturated_max_scale", 0, OpNorm, Fp8, 64, 8, 0, 45));
    job = builder.attention("saturated_max_scale_partial", 0, OpPartial, Bf16, 64, 4, 5, 45);
    builder.k_scale = 0;
    set_head_query(job, 0, 16'h3F80);
    set_row(row_addr(job, 0, 20), Bf16, 64, 16'h3F80);
    one(job);
    expect_word(job, "m of head 0", out_header(job, 0), 32'h46FF_FE00);
    for (int h = 0; h < 4; h++)
      expect_between(job, $sformatf("l of head %0d", h), out_header(job, 8 + h), h == 0 ? 1 : 0, 40, 1'b1);
  endtask

  // INFINITE KEYS
  // The same rows with a key of plus infinity give infinite raw scores. Plus
  // infinity poisons heads 0 and 2, and minus infinity masks the token in
  // head 1, values and all. Head 2 of the one-row job meets the infinity
  // with zero query elements, so its raw score is NaN.
  task automatic infinite_keys();
    rpa_tb_job job;

    job = limit_job("inf_key_one_row", OpNorm, 70);
    set_one_row(job, 16'h7F80);
    one(job);
    expect_head(job, 0, HeadNan);
    expect_head(job, 1, HeadFinite);
    expect_head(job, 2, HeadNan);
    job = as_partial(job, "inf_key_one_row_partial");
    one(job);
    expect_header(job, 0, 32'h7FC0_0000, 32'h7FC0_0000);
    expect_header(job, 2, 32'h7FC0_0000, 32'h7FC0_0000);
    expect_ordinary_header(job, 1, 67);
    expect_head(job, 1, HeadFinite);

    // a whole page masked in head 1, first in the job and again between
    // attended pages
    job = limit_job("inf_key_masked_pages", OpPartial, 64);
    set_limit_pages(job, 16'h7F80);
    one(job);
    expect_ordinary_header(job, 1, 32);
    expect_head(job, 1, HeadFinite);
    expect_header(job, 2, 32'h7FC0_0000, 32'h7FC0_0000);
    expect_head(job, 2, HeadNan);

    // every token masked in head 1: read but empty
    job = limit_job("inf_key_all_masked", OpPartial, 40);
    for (int t = 3; t < 40; t++) set_token(job, t, 16'h7F80, 16'h7FC0);
    one(job);
    expect_header(job, 1, 32'hFF80_0000, 32'h0);
    expect_head(job, 1, HeadZero);
    expect_header(job, 0, 32'h7FC0_0000, 32'h7FC0_0000);
    expect_head(job, 0, HeadNan);

    job = limit_job("inf_key_all_masked_norm", OpNorm, 40);
    for (int t = 3; t < 40; t++) set_token(job, t, 16'h7F80, 16'h7FC0);
    one(job);
    expect_head(job, 1, HeadZero);
    expect_head(job, 0, HeadNan);

    // one NaN key element poisons every head
    job = builder.attention("nan_key_bf16", 0, OpPartial, Bf16, 128, 3, 0, 40);
    set_elem(row_addr(job, 0, 25), Bf16, 77, 16'hFFC1);
    one(job);
    for (int h = 0; h < 3; h++) begin
      expect_header(job, h, 32'h7FC0_0000, 32'h7FC0_0000);
      expect_head(job, h, HeadNan);
    end
  endtask

  // SCORE PATTERNS
  // One head per pattern. Tokens 70 and 71 hold NaN and minus infinity in
  // value columns 5 and 6, and pages 0 and 2 hold them in column 63.
  function automatic rpa_tb_job patterns(string name, int op);
    rpa_tb_job job = scored(name, op, 64, 8, 3, 80);

    // 0: one score far above, the rest just inside and just outside the
    // probability range. The 2^-20 added to -254 makes up for the job
    // constant lying above 1.
    for (int t = 3; t < 80; t++)
      set_score(job, 0, t, t % 2 ? bf16(-255) : bf16(-254), t % 2 ? 16'h0000 : bf16(2.0 ** -20));
    set_score(job, 0, 41, bf16(0.5));

    // 1: scores above the saturated running maximum all weigh one
    set_score(job, 1, 10, bf16(32768));
    set_score(job, 1, 30, 16'h5015);
    set_score(job, 1, 50, 16'h7F7F);
    set_score(job, 1, 51, bf16(32640), bf16(127));

    // 2: every score below -33023, so every probability underflows
    for (int t = 3; t < 80; t++) set_score(job, 2, t, t % 3 ? bf16(-33024) : 16'hFF7F);
    set_elem(row_addr(job, 1, 70), Bf16, 5, 16'h7FC0);
    set_elem(row_addr(job, 1, 71), Bf16, 6, 16'hFF80);

    // 3: a running sum in the FP32 subnormals
    for (int t = 3; t < 80; t++) set_score(job, 3, t, bf16(-32768), t % 5 ? bf16(-140) : bf16(-136));

    // 4: signed zeros and BF16 subnormal scores
    for (int t = 3; t < 80; t++)
      case (t % 4)
        0: set_score(job, 4, t, 16'h0000, 16'h8000);
        1: set_score(job, 4, t, 16'h8000, 16'h8000);
        2: set_score(job, 4, t, 16'h8001, 16'h0000);
        default: set_score(job, 4, t, 16'h0001, 16'h8000);
      endcase

    // 5: page maxima that rise by 511, by 512 and by far more
    for (int t = 3; t < 80; t++) set_score(job, 5, t, bf16(-1024), bf16(-(t % 7)));
    set_score(job, 5, 20, bf16(-512));
    set_score(job, 5, 40, bf16(-1));
    set_score(job, 5, 50, bf16(-255));
    set_score(job, 5, 70, bf16(40960));

    // 6: page 0 and page 2 at the bottom limit, attended with zero
    // probability, so column 63 still takes their NaN and infinite values
    for (int t = 3; t < 16; t++) set_score(job, 6, t, 16'hFF7F, 16'hFF7F);
    for (int t = 32; t < 48; t++) set_score(job, 6, t, 16'hFF7F, 16'hFF7F);
    for (int t = 3; t < 16; t++) set_elem(row_addr(job, 1, t), Bf16, 63, 16'h7FC0);
    for (int t = 32; t < 48; t++) set_elem(row_addr(job, 1, t), Bf16, 63, 16'hFF80);

    // 7: a raw score past FP32 on page 3 saturates, so token 55 alone
    // weighs one
    set_score(job, 7, 55, 16'h7F7F, 16'h7F7F);
    return job;
  endfunction

  // Head 7 of a pattern job or of its merge. Token 55 gives every column but
  // the three that carry NaN and minus infinity.
  function automatic void expect_pattern_top(rpa_tb_job job, rpa_tb_job source);
    bit [127:0] special_columns = (128'h1 << 5) | (128'h1 << 6) | (128'h1 << 63);
    expect_one_token(job, 7, source, 55, special_columns);
    expect_elems(job, 7, 5, 6, nan_word(job));
    expect_elems(job, 7, 6, 7, minus_inf_word(job));
    expect_elems(job, 7, 63, 64, nan_word(job));
  endfunction

  // Columns 5, 6 and 63 carry NaN and infinite values into every head
  task automatic score_patterns();
    bit [127:0] special_columns = (128'h1 << 5) | (128'h1 << 6) | (128'h1 << 63);
    rpa_tb_job whole = patterns("patterns_norm", OpNorm);
    rpa_tb_job job = whole;
    one(job);
    expect_head(job, 0, HeadFinite, special_columns);
    expect_head(job, 1, HeadFinite, special_columns);
    expect_head(job, 2, HeadZero);
    expect_head(job, 3, HeadNotFinite);
    expect_head(job, 4, HeadFinite, special_columns);
    expect_head(job, 6, HeadFinite, special_columns);
    expect_elems(job, 6, 63, 64, 16'h7FC0);
    expect_pattern_top(job, whole);

    job = as_partial(whole, "patterns_partial");
    one(job);
    expect_word(job, "m of head 1", out_header(job, 1), 32'h46FF_FE00);
    expect_header(job, 2, 32'hC700_0000, 32'h0);
    expect_header(job, 7, 32'h46FF_FE00, 32'h3F80_0000);
    expect_pattern_top(job, whole);
  endtask

  // Scores within range, so float64 attention applies
  task automatic ranged_patterns();
    rpa_tb_job job = scored("patterns_in_range", OpNorm, 128, 3, 0, 90, 7);
    for (int t = 7; t < 90; t++) set_score(job, 0, t, t % 2 ? bf16(-255) : bf16(-254));
    set_score(job, 0, 50, bf16(0.5));
    for (int t = 7; t < 90; t++) set_score(job, 1, t, 16'h8001, t % 3 ? 16'h0000 : 16'h0001);
    for (int t = 7; t < 90; t++) set_score(job, 2, t, bf16(-1024), bf16(-(t % 5)));
    set_score(job, 2, 33, bf16(-512));
    set_score(job, 2, 60, bf16(0));
    job.dump_json = 1'b1;
    one(job);
  endtask

  // SCALES
  task automatic key_scales();
    bit [31:0] ranged[4] = '{32'h0000_0000, 32'h8000_0000, 32'h0000_0001, 32'h007F_FFFF};
    bit [31:0] special[3] = '{32'h7F80_0000, 32'hFF80_0000, 32'hFFC0_1234};
    bit [31:0] infinite[2] = '{32'h7F80_0000, 32'hFF80_0000};
    foreach (ranged[i]) begin
      rpa_tb_job job = builder.attention($sformatf("k_scale_%08h", ranged[i]), 0, OpNorm, i % 2 ? Fp8 : Bf16,
                                         64, 3, 5, 44);
      job.regs[REG_K_SCALE] = ranged[i];
      job.dump_json = 1'b1;
      one(job);
    end

    // head 0 scores below zero, head 1 above and head 2 exactly zero
    builder.key_profile.sign_mode = 1;
    foreach (special[i]) begin
      rpa_tb_job job = builder.attention($sformatf("k_scale_%08h", special[i]), 0, i == 1 ? OpPartial : OpNorm,
                                         Fp8, 128, 3, 0, 40);
      set_head_query(job, 0, 16'hBF80);
      set_head_query(job, 1, 16'h3F80);
      set_head_query(job, 2, 16'h8000);
      job.regs[REG_K_SCALE] = special[i];
      one(job);
      expect_head(job, 2, HeadNan);
      expect_head(job, i == 1 ? 1 : 0, special[i] == 32'hFFC0_1234 ? HeadNan : HeadZero);
      expect_head(job, i == 1 ? 0 : 1, HeadNan);
    end
    builder.key_profile.sign_mode = 0;

    // Every raw score has the sign that an infinite K_SCALE sends to minus
    // infinity, but for one token in heads 1 to 4. Heads 1 and 2 hold a zero
    // raw score (signed zeros, and 1.5 - 1.5), head 3 a subnormal of the
    // other sign and head 4 a subnormal of the same sign.
    foreach (infinite[i]) begin
      bit sign = infinite[i][31];
      rpa_tb_job job = scored($sformatf("k_scale_%08h_zero_raw", infinite[i]), OpPartial, 64, 5, 0, 40);
      job.regs[REG_K_SCALE] = infinite[i];
      for (int t = 0; t < 40; t++)
        for (int h = 0; h < 5; h++) set_score(job, h, t, {~sign, 15'h4000});
      set_score(job, 1, 17, 16'h0000, 16'h8000);
      set_score(job, 2, 33, bf16(1.5), bf16(-1.5));
      set_score(job, 3, 9, {sign, 15'h0001});
      set_score(job, 4, 25, {~sign, 15'h0001});
      one(job);
      for (int h = 0; h < 5; h++) begin
        bit poisoned = h >= 1 && h <= 3;
        expect_header(job, h, poisoned ? 32'h7FC0_0000 : 32'hFF80_0000, poisoned ? 32'h7FC0_0000 : 32'h0);
        expect_head(job, h, poisoned ? HeadNan : HeadZero);
      end
    end

    // NaN K_SCALE on an empty range reads nothing and leaves heads empty
    begin
      rpa_tb_job job = builder.attention("k_scale_nan_empty", 0, OpNorm, Bf16, 64, 2, 30, 30);
      job.regs[REG_K_SCALE] = 32'h7FC0_0000;
      one(job);
      expect_head(job, 1, HeadZero);
    end
  endtask

  task automatic value_scales();
    bit [31:0] scales[9] = '{
        32'h0000_0000, 32'h8000_0000, 32'h0000_0001, 32'h0040_0000, 32'h0080_0000,
        32'h7F7F_FFFF, 32'h7F80_0000, 32'hFF80_0000, 32'h7FFF_FFFF
    };
    foreach (scales[i]) begin
      bit ranged = i < 5;
      rpa_tb_job job = builder.attention($sformatf("v_scale_%08h", scales[i]), 0, OpNorm, i % 2 ? Fp8 : Bf16,
                                         i % 3 ? 64 : 128, 2, 2, 50);
      job.regs[REG_V_SCALE] = scales[i];
      job.dump_json = ranged;
      one(job);
      if (scales[i] == 32'h7FFF_FFFF) expect_head(job, 1, HeadNan);
      if (scales[i][30:0] == 0) expect_head(job, 0, HeadZero);
      job = as_partial(job, $sformatf("v_scale_%08h_partial", scales[i]));
      one(job);
    end

    // a zero scale against infinite values gives NaN, and a zero value
    // against an infinite scale too
    begin
      rpa_tb_job job = builder.attention("v_scale_zero_inf_value", 0, OpNorm, Bf16, 64, 2, 0, 20);
      set_elem(row_addr(job, 1, 4), Bf16, 3, 16'h7F80);
      job.regs[REG_V_SCALE] = 32'h0;
      one(job);
      job = builder.attention("v_scale_inf_zero_value", 0, OpNorm, Bf16, 64, 2, 0, 20);
      for (int t = 0; t < 20; t++) set_elem(row_addr(job, 1, t), Bf16, 9, t % 2 ? 16'h8000 : 16'h0000);
      job.regs[REG_V_SCALE] = 32'h7F80_0000;
      one(job);
      if (out_elem(job, 0, 9) != 16'h7FC0)
        tb_error($sformatf("%s: zero column times infinity is 0x%04h", job.describe(), out_elem(job, 0, 9)));
    end
  endtask

  // ZERO AND SUBNORMAL INPUTS
  task automatic small_inputs();
    rpa_tb_job job;
    elem_profile_t query_profile = builder.query_profile;
    elem_profile_t key_profile = builder.key_profile;
    elem_profile_t value_profile = builder.value_profile;

    job = builder.attention("query_zero_fp8", 0, OpNorm, Fp8, 128, 3, 0, 50);
    set_query(job, 16'h0000);
    set_head_query(job, 1, 16'h8000);
    job.dump_json = 1'b1;
    one(job);

    job = builder.attention("query_zero_bf16", 0, OpNorm, Bf16, 64, 2, 11, 60, 13);
    set_query(job, 16'h8000);
    job.dump_json = 1'b1;
    one(job);

    // zero times an infinite key is NaN
    job = builder.attention("query_zero_inf_key", 0, OpNorm, Bf16, 64, 2, 0, 30);
    set_query(job, 16'h0000);
    set_elem(row_addr(job, 0, 12), Bf16, 7, 16'hFF80);
    job.dump_json = 1'b1;
    one(job);
    expect_head(job, 1, HeadNan);

    // subnormal queries, keys and values, lifted by V_SCALE
    builder.query_profile.special_permille = 1000;
    builder.query_profile.special_mask = SpecialSubnormal;
    builder.value_profile = builder.query_profile;
    builder.v_scale = 32'h7B80_0000;
    job = builder.attention("subnormal_query_values", 0, OpNorm, Bf16, 128, 2, 0, 40);
    job.dump_json = 1'b1;
    one(job);
    builder.key_profile = builder.query_profile;
    builder.query_profile.special_permille = 0;
    builder.query_profile.exp_lo = 90;
    builder.query_profile.exp_hi = 100;
    job = builder.attention("subnormal_keys", 0, OpNorm, Bf16, 64, 3, 0, 40);
    job.dump_json = 1'b1;
    one(job);
    builder.query_profile = query_profile;
    builder.key_profile = key_profile;
    builder.value_profile = value_profile;
    builder.v_scale = 0;
  endtask

  // E4M3 CODES
  task automatic fp8_codes();
    rpa_tb_job job;

    // NaN in one value column each, largest magnitudes elsewhere
    job = builder.attention("fp8_nan_value_codes", 0, OpNorm, Fp8, 128, 2, 0, 50);
    set_elem(row_addr(job, 1, 3), Fp8, 5, 8'h7F);
    set_elem(row_addr(job, 1, 33), Fp8, 100, 8'hFF);
    for (int t = 0; t < 50; t += 3) begin
      set_elem(row_addr(job, 1, t), Fp8, 6, t % 2 ? 8'h7E : 8'hFE);
      set_elem(row_addr(job, 0, t), Fp8, 7, t % 2 ? 8'hFE : 8'h7E);
    end
    job.dump_json = 1'b1;
    one(job);
    if (out_elem(job, 1, 5) != 16'h7FC0 || out_elem(job, 0, 100) != 16'h7FC0)
      tb_error($sformatf("%s: NaN value columns are 0x%04h and 0x%04h", job.describe(),
                         out_elem(job, 1, 5), out_elem(job, 0, 100)));
    if (out_elem(job, 0, 6) == 16'h7FC0)
      tb_error($sformatf("%s: 0xFE and 0x7E values give NaN", job.describe()));

    job = builder.attention("fp8_nan_key_ff", 0, OpPartial, Fp8, 64, 3, 0, 33);
    set_elem(row_addr(job, 0, 32), Fp8, 63, 8'hFF);
    one(job);
    expect_head(job, 2, HeadNan);
  endtask

  // MERGES OF 16 RECORDS
  task automatic merge_extremes(int head_dim);
    int unsigned stride;
    longint records = builder.alloc_records(16, head_dim, 8, stride);
    bit [31:0] odd_maxima[8] = '{
        32'h4060_0000, 32'hBF00_0000, 32'h0000_0001, 32'h8000_0001,
        32'h5015_02F9, 32'hD015_02F9, 32'h7F80_0000, 32'hFF80_0000
    };
    for (int i = 0; i < 16; i++) begin
      longint record = records + longint'(i) * stride;
      bit [31:0] l = rand_fp32(127, 134, 1'b0);
      clear_header(record);

      // 0: every record empty, bodies NaN
      put_head(record, head_dim, 0, 32'hFF80_0000, 32'h0, 1);

      // 1: one record poisoned by m
      put_head(record, head_dim, 1, i == 9 ? 32'h7FC0_0000 : rand_fp32(128, 135, 1'b1), l, 0);

      // 2: empty but for a record poisoned by l
      put_head(record, head_dim, 2, 32'hFF80_0000, i == 12 ? 32'hFFC0_0001 : 32'h0, 1);

      // 3: maxima across the whole saturation range
      put_head(record, head_dim, 3, i == 0 ? 32'h46FF_FE00 : (i == 15 ? 32'hC700_0000 : rand_fp32(128, 141, 1'b1)),
               l, 0);

      // 4: maxima that are not integers, and zero sums with NaN bodies
      if (i < 8) put_head(record, head_dim, 4, odd_maxima[i], l, 0);
      else put_head(record, head_dim, 4, rand_fp32(120, 133, 1'b1), i % 2 ? 32'h8000_0000 : 32'h0, 1);

      // 5: the leading record has a subnormal sum, the rest lie far below
      put_head(record, head_dim, 5, i == 6 ? 32'h4400_0000 : 32'h4300_0000 - 32'(i) * 32'h0008_0000,
               i == 6 ? 32'h0001_2345 : l, i == 6 ? 3 : 0);

      // 6: one infinite sum, one infinite body
      put_head(record, head_dim, 6, 32'h4100_0000, i == 4 ? 32'h7F80_0000 : l, i == 11 ? 2 : 0);

      // 7: shifts of 511 and past it against sums near the FP32 top
      put_head(record, head_dim, 7, i % 2 ? (i % 4 == 1 ? 32'h0 : 32'hC400_0000) : 32'h43FF_8000,
               i % 2 ? 32'h7F7F_FFFF : l, 0);
    end
    begin
      rpa_tb_job merge = builder.merge($sformatf("merge16_d%0d", head_dim), 1, head_dim, 8, records, 16,
                                       stride);
      one(merge);
      expect_head(merge, 0, HeadZero);
      expect_head(merge, 1, HeadNan);
      expect_head(merge, 2, HeadNan);
      expect_head(merge, 3, HeadFinite);
      expect_head(merge, 5, HeadNotFinite);
    end
  endtask

  // Engine records of 16 pieces of one job, a few of them before the window
  task automatic split_sixteen();
    rpa_tb_job whole;
    rpa_tb_job merge;
    int unsigned cuts[$] = '{19, 50, 83, 100, 121, 135, 170, 171, 190, 222, 250, 283, 310, 347, 380};
    whole = builder.attention("split16", 0, OpNorm, Fp8, 128, 4, 3, 401, 109);
    whole.dump_json = 1'b1;
    one(whole);
    split_and_merge(whole, cuts, 1, 1'b1, merge);

    // the same with every pattern of the pattern job, f64 unchecked
    whole = patterns("split16_patterns", OpNorm);
    one(whole);
    cuts = '{5, 9, 13, 21, 27, 33, 37, 41, 47, 53, 56, 61, 66, 71, 75};
    split_and_merge(whole, cuts, 0, 1'b0, merge);
    expect_head(merge, 2, HeadZero);
    expect_pattern_top(merge, whole);

    // infinite keys poison pieces of heads 0 and 2 and empty pieces of head 1
    whole = limit_job("split16_inf_keys", OpNorm, 64);
    set_limit_pages(whole, 16'h7F80);
    one(whole);
    cuts = '{4, 7, 13, 16, 19, 25, 31, 32, 33, 40, 47, 48, 50, 57, 62};
    split_and_merge(whole, cuts, 1, 1'b0, merge);
    expect_head(merge, 0, HeadNan);
    expect_head(merge, 1, HeadFinite);
    expect_head(merge, 2, HeadNan);
  endtask

  // A piece whose every score lies at the bottom limit has l = 0, so the
  // merge ignores its NaN body, which the whole job passes on.
  task automatic split_limits();
    rpa_tb_job whole = limit_job("split_saturated_pages", OpNorm, 64);
    rpa_tb_job merge;
    set_limit_pages(whole, 16'h5D80);
    one(whole);
    expect_head(whole, 1, HeadNan);
    split_and_merge(whole, '{9, 16, 21, 32, 40, 48, 55}, 0, 1'b0, merge);
    expect_head(merge, 0, HeadNan);
    expect_head(merge, 1, HeadFinite);
    expect_head(merge, 2, HeadNan);
  endtask

  // Two pieces on the two copies, cut inside a page and inside a burst
  task automatic split_two();
    rpa_tb_job whole;
    rpa_tb_job merge;
    whole = builder.attention("split2_bf16", 0, OpNorm, Bf16, 128, 2, 5, 203);
    whole.dump_json = 1'b1;
    one(whole);
    split_and_merge(whole, '{87}, 0, 1'b1, merge);
    split_and_merge(whole, '{150}, 1, 1'b1, merge);

    whole = builder.attention("split2_fp8", 0, OpNorm, Fp8, 64, 5, 0, 120, 10);
    whole.dump_json = 1'b1;
    one(whole);
    split_and_merge(whole, '{45}, 1, 1'b1, merge);
  endtask

  // OUTPUT ROUNDING
  // One token scored zero has probability 1 and l = 1, so each output
  // element is its value times V_SCALE rounded once. The elements are
  // checked against that product here as well as against the model.
  task automatic output_rounding(int fmt, int op);
    bit [31:0] scales[12] = '{
        32'h3F80_8000, 32'h3F81_8000, 32'h3F80_7FFF, 32'h3B80_0000, 32'h3B80_0001, 32'h3F7F_FFFF,
        32'h0080_0000, 32'h0000_0001, 32'h7F00_0000, 32'h3F80_0001, 32'h0040_0001, 32'hBF80_8000
    };
    bit [15:0] bf16_values[14] = '{
        16'h7F7F, 16'hFF7F, 16'h0080, 16'h8080, 16'h0001, 16'h8001, 16'h007F,
        16'h3F80, 16'hBF80, 16'h3F81, 16'h3FFF, 16'h4040, 16'h0000, 16'h8000
    };
    bit [7:0] fp8_values[10] = '{8'h7E, 8'hFE, 8'h08, 8'h88, 8'h01, 8'h81, 8'h38, 8'h39, 8'h00, 8'h80};
    foreach (scales[i]) begin
      rpa_tb_job job = builder.attention($sformatf("round_%s_%s_%08h", fmt_name(fmt), op == OpPartial ? "partial" : "norm",
                                                   scales[i]), 0, op, fmt, 128, 1, 7, 8);
      longint row = row_addr(job, 1, 7);
      int errors = 0;
      job.regs[REG_K_SCALE] = 32'h0;
      job.regs[REG_V_SCALE] = scales[i];
      for (int j = 0; j < 128; j++) begin
        int bits;
        if (fmt == Bf16) bits = j < 14 ? bf16_values[j] : {1'($urandom), 8'(rand_range(1, 254)), 7'($urandom)};
        else bits = j < 10 ? fp8_values[j] : {1'($urandom), 7'(rand_range(0, 125))};
        set_elem(row, fmt, j, bits);
      end
      one(job);
      for (int j = 0; j < 128; j++) begin
        int bits = fmt == Bf16 ? tb_mem_read32(row + 2 * j) & 16'hFFFF : tb_mem_read32(row + j) & 8'hFF;
        real product = bits_real(bits, fmt) * bits_real(scales[i], -1);
        bit [31:0] expected = round_exact(product, op == OpPartial ? 23 : 7);
        int seen = out_elem(job, 0, j);
        if (seen != int'(expected) && errors++ == 0)
          tb_error($sformatf("%s: element %0d is 0x%0h, value 0x%0h times V_SCALE rounds to 0x%0h",
                             job.describe(), j, seen, bits, expected));
      end
    end
  endtask

  // LARGE SCORES IN RANGE
  // Scores near +-30,000 with exact low parts, so float64 attention applies
  task automatic large_scores();
    bit [15:0] bases[8] = '{16'h46EA, 16'hC6EA, 16'h4680, 16'hC6A0, 16'h4480, 16'h4600, 16'hC600, 16'h0000};
    rpa_tb_job job = scored("large_scores", OpNorm, 64, 8, 0, 100, 21);
    for (int t = 21; t < 100; t++)
      for (int h = 0; h < 8; h++)
        set_score(job, h, t, bases[h], {1'($urandom), 8'(rand_range(127, 135)), 7'($urandom)});
    job.dump_json = 1'b1;
    one(job);
  endtask

  // RANDOM EXTREMES
  // Each head takes a score class, a few tokens per head another class,
  // and a job in range is dumped for the float64 check.
  function automatic void random_score(rpa_tb_job job, int head, longint token, int score_class,
                                       int sign_mode, ref bit in_range);
    bit sign = sign_mode == 0 ? 1'($urandom) : sign_mode == 2;
    int exp;
    case (score_class)
      1: exp = rand_range(7, 10);
      2: exp = rand_range(12, 13);
      3: exp = rand_range(15, 30);
      4: exp = rand_range(31, 127);
      5: begin
        set_score(job, head, token, {sign, 8'h0, 7'($urandom)}, {1'($urandom), 8'h0, 7'($urandom)});
        return;
      end
      6: begin
        set_score(job, head, token, {sign, 15'h7F7F}, {sign, 15'h7F7F});
        in_range = 1'b0;
        return;
      end
      default: exp = rand_range(-2, 3);
    endcase
    if (score_class == 3 || score_class == 4) in_range = 1'b0;
    set_score(job, head, token, {sign, 8'(exp + 127), 7'($urandom)},
              chance(20) ? 16'h0 : {1'($urandom), 8'(rand_range(exp - 14, exp - 1) + 127), 7'($urandom)});
  endfunction

  function automatic rpa_tb_job sweep_scored(int n);
    bit [31:0] scales[8] = '{
        32'h0000_0000, 32'h8000_0000, 32'h0000_0001, 32'h0040_0000,
        32'h7F7F_FFFF, 32'h7F80_0000, 32'hFF80_0000, 32'h7FC0_0000
    };
    int heads = rand_range(1, 8);
    int head_dim = chance(50) ? 64 : 128;
    int op = chance(30) ? OpPartial : OpNorm;
    int unsigned first = rand_range(0, 40);
    int unsigned last = first + rand_range(1, 70);
    int unsigned window = chance(40) ? rand_range(first, last) : 0;
    int unsigned attended = first > window ? first : window;
    bit in_range = 1'b1;
    rpa_tb_job job = scored($sformatf("sweep_%0d", n), op, head_dim, heads, first, last, window);
    job.copy = n % 2;
    for (int h = 0; h < heads; h++) begin
      int score_class = rand_range(0, 5);
      int sign_mode = rand_range(0, 2);
      for (longint t = attended; t < longint'(last); t++) begin
        int token_class = score_class;
        if (chance(4)) token_class = chance(20) ? 6 : rand_range(0, 5);
        random_score(job, h, t, token_class, sign_mode, in_range);
      end
    end

    // A special value only meets the builder's scale, because a w that
    // rounds to zero turns its infinity into NaN.
    if (chance(25)) begin
      int pick = rand_range(0, 7);
      job.regs[REG_V_SCALE] = scales[pick];
      if (pick >= 4) in_range = 1'b0;
    end else if (chance(12) && attended < last)
      set_elem(row_addr(job, 1, rand_range(attended, last - 1)), Bf16, rand_range(0, head_dim - 1),
               chance(50) ? 16'hFFC1 : {1'($urandom), 15'h7F80});
    job.dump_json = op == OpNorm && in_range;
    return job;
  endfunction

  // Scales of any exponent and sign against inputs of a random spread
  function automatic rpa_tb_job sweep_scaled(int n);
    elem_profile_t key_profile = builder.key_profile;
    rpa_tb_job job;
    builder.k_scale = rand_fp32(0, 254, 1'b1);
    builder.v_scale = rand_fp32(40, 220, 1'b1);
    builder.key_profile.exp_lo = rand_range(-6, 0);
    builder.key_profile.exp_hi = builder.key_profile.exp_lo + rand_range(0, 8);
    builder.key_profile.special_permille = rand_range(0, 30);
    builder.key_profile.special_mask = SpecialSubnormal | SpecialZero;
    job = builder.attention($sformatf("sweep_scaled_%0d", n), n % 2, chance(30) ? OpPartial : OpNorm,
                            rand_range(Fp8, Bf16), chance(50) ? 64 : 128, rand_range(1, 8),
                            rand_range(0, 30), rand_range(31, 90), chance(30) ? rand_range(0, 60) : 0);
    builder.key_profile = key_profile;
    builder.k_scale = 0;
    builder.v_scale = 0;
    return job;
  endfunction

  function automatic bit [31:0] pick_max();
    case (rand_range(0, 9))
      0: return {1'($urandom), 31'h7F80_0000};
      1: return chance(50) ? 32'h7FC0_0000 : {1'($urandom), 8'hFF, 23'($urandom_range(32'h7F_FFFF, 1))};
      2: return chance(50) ? 32'h46FF_FE00 : 32'hC700_0000;
      3: return chance(50) ? 32'h4700_0000 : 32'hC700_0100;
      4: return {1'($urandom), 8'h0, 23'($urandom)};
      5: return rand_fp32(150, 254, 1'b1);
      6: return rand_fp32(100, 130, 1'b1);
      default: return rand_fp32(120, 141, 1'b1);
    endcase
  endfunction

  function automatic bit [31:0] pick_sum();
    case (rand_range(0, 11))
      0: return {1'($urandom), 31'h0};
      1: return {1'b0, 8'h0, 23'($urandom)};
      2: return chance(50) ? 32'h7F7F_FFFF : 32'h7F80_0000;
      3: return chance(70) ? 32'hFF80_0001 : 32'h7FC0_0000;
      4: return rand_fp32(100, 140, 1'b1);
      5: return rand_fp32(200, 254, 1'b0);
      default: return rand_fp32(100, 140, 1'b0);
    endcase
  endfunction

  // Records of random extreme headers and bodies, written by the testbench
  function automatic rpa_tb_job sweep_merge(int n);
    int heads = rand_range(1, 8);
    int head_dim = chance(50) ? 64 : 128;
    int records = chance(50) ? 16 : rand_range(1, 16);
    int unsigned stride;
    longint base = builder.alloc_records(records, head_dim, heads, stride);
    for (int i = 0; i < records; i++) begin
      longint record = base + longint'(i) * stride;
      clear_header(record);
      for (int h = 0; h < heads; h++)
        put_head(record, head_dim, h, pick_max(), pick_sum(), chance(70) ? 0 : rand_range(1, 4));
    end
    return builder.merge($sformatf("sweep_merge_%0d", n), n % 2, head_dim, heads, base, records, stride);
  endfunction

  // Jobs go in batches of up to six across both copies, so each runs right
  // behind another extreme job without a drained queue between them.
  task automatic sweep(int jobs);
    int n = 0;
    builder.masked_special_permille = 1000;
    while (n < jobs) begin
      rpa_tb_job batch[$];
      int size = rand_range(1, 6);
      for (int copy = 0; copy < NumCopies; copy++)
        if (chance(50)) env.busy_port(copy);
        else begin
          env.quiet_port(copy);
          env.port[copy].read_latency = rand_range(1, 200);
        end
      for (int i = 0; i < size && n < jobs; i++) begin
        int kind = rand_range(0, 9);
        batch.push_back(kind < 6 ? sweep_scored(n) : (kind < 8 ? sweep_scaled(n) : sweep_merge(n)));
        n++;
      end
      run_all(batch);
      count += batch.size();
      foreach (batch[i]) expect_error(batch[i], 0);
    end
    builder.masked_special_permille = 150;
  endtask

  task run();
    int sweep_jobs = 30;
    void'($value$plusargs("SWEEP=%d", sweep_jobs));
    watchdog_cycles = 600_000 + 5_000 * longint'(sweep_jobs);
    board.job_timeout = 100_000;
    error_limit = 60;
    power_on();
    env.quiet_port(0);
    env.quiet_port(1);
    env.port[1].reorder = 1'b1;
    env.port[1].interleave = 1'b1;
    env.port[1].read_latency = 40;
    masked_specials();
    score_limits();
    infinite_keys();
    score_patterns();
    ranged_patterns();
    key_scales();
    value_scales();
    small_inputs();
    fp8_codes();
    merge_extremes(64);
    merge_extremes(128);
    split_two();
    split_sixteen();
    split_limits();
    output_rounding(Bf16, OpNorm);
    output_rounding(Bf16, OpPartial);
    output_rounding(Fp8, OpNorm);
    output_rounding(Fp8, OpPartial);
    large_scores();
    sweep(sweep_jobs);
    finish_checks(count);
  endtask
endclass
