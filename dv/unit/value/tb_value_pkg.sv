package tb_value_pkg;
  import rpa_pkg::*;

  localparam int unsigned MaxBeats = 8;
  localparam int unsigned ProbBits = $bits(prob_t);
  localparam int unsigned ProbVectorBits = PageTokens * ProbBits;
  localparam int unsigned ValueVectorBits = PageTokens * 16;

  import "DPI-C" function int unsigned rpa_dpi_scale_add(
    input int unsigned a,
    input int unsigned ka,
    input int unsigned b,
    input int unsigned kb
  );
  import "DPI-C" function int unsigned rpa_dpi_value_partial(
    input bit [ProbVectorBits-1:0] probs,
    input bit [ValueVectorBits-1:0] values,
    input int unsigned fmt
  );

  typedef logic [AccRowWidth-1:0] acc_row_t;

  // RANDOM DRAWS
  function automatic int unsigned pick(input int unsigned range);
    return (range == 0) ? 0 : $urandom % range;
  endfunction

  function automatic bit chance(input int unsigned percent);
    return pick(100) < percent;
  endfunction

  // A live probability has its significand MSB set, as the softmax produces.
  function automatic prob_t live_prob();
    prob_t prob;
    int unsigned roll;
    prob.zero = 1'b0;
    prob.sig = ProbSigWidth'((1 << (ProbSigWidth - 1)) + pick(1 << (ProbSigWidth - 1)));
    roll = pick(100);
    if (roll < 70) prob.nexp = ProbExpWidth'(pick(16));
    else if (roll < 90) prob.nexp = ProbExpWidth'(16 + pick(105));
    else prob.nexp = ProbExpWidth'(121 + pick(135));
    return prob;
  endfunction

  // Zero probabilities carry random fields, which the unit must ignore.
  function automatic prob_t zero_prob();
    prob_t prob;
    prob = prob_t'($urandom);
    prob.zero = 1'b1;
    return prob;
  endfunction

  function automatic logic [15:0] random_bf16(input bit special);
    logic [15:0] element;
    int unsigned roll;
    element = 16'($urandom);
    roll = pick(100);
    if (special && roll < 50)
      return chance(50) ? {element[15], 8'hFF, 7'h00} : {element[15], 8'hFF, 7'h41};
    if (roll < 10) element[14:7] = 8'h00;
    else if (roll < 14) element[14:0] = '0;
    else if (roll < 18) element[14:7] = 8'(240 + pick(15));
    else element[14:7] = 8'(107 + pick(40));
    return element;
  endfunction

  function automatic logic [15:0] random_fp8(input bit special);
    logic [7:0] element;
    int unsigned roll;
    element = 8'($urandom);
    roll = pick(100);
    if (special && roll < 50) return 16'({element[7], 7'h7F});
    if (roll < 12) element[6:3] = 4'h0;
    else if (roll < 16) element[6:0] = '0;
    else if (element[6:0] == 7'h7F) element[0] = 1'b0;
    return 16'(element);
  endfunction

  function automatic fp32_t random_fp32(input int unsigned special_percent);
    fp32_t value;
    int unsigned roll;
    value = $urandom;
    roll  = pick(100);
    if (roll < special_percent)
      return chance(50) ? {value[31], 8'hFF, 23'h0} : {value[31], 8'hFF, 23'h1234};
    roll = pick(100);
    if (roll < 10) value[30:23] = 8'h00;
    else if (roll < 14) value[30:0] = '0;
    else if (roll < 18) value[30:23] = 8'(240 + pick(15));
    else value[30:23] = 8'(107 + pick(40));
    return value;
  endfunction

  function automatic shift_t random_shift();
    int unsigned roll;
    roll = pick(100);
    if (roll < 45) return '0;
    if (roll < 75) return shift_t'(1 + pick(8));
    if (roll < 92) return shift_t'(9 + pick(52));
    return shift_t'(61 + pick(451));
  endfunction

  // ONE PAGE: TILE AND V ROWS
  class page_c;
    row_t first;
    row_t last;
    prob_t probs[NumHeads][PageTokens];
    shift_t shift[NumHeads];
    bit fresh[NumHeads];
    data_t rows[PageTokens][MaxBeats];
    bit poison_masked;  // masked rows are overwritten with NaN in staging

    function automatic logic [15:0] element(input fmt_e fmt, input int token, input int index);
      if (fmt == FMT_BF16) return rows[token][index/16][16*(index%16)+:16];
      return 16'(rows[token][index/32][8*(index%32)+:8]);
    endfunction

    function automatic data_t nan_beat(input fmt_e fmt);
      data_t beat;
      for (int half = 0; half < DataWidth / 16; half++)
      beat[16*half+:16] = (fmt == FMT_BF16) ? 16'hFFC1 : 16'h7F7F;
      return beat;
    endfunction
  endclass

  // ONE MERGE ADD
  class add_c;
    acc_row_t row;
    data_t data;
    shift_t shift;
    bit fresh;
  endclass

  // ONE JOB
  class job_c;
    int index;
    tag_t tag;
    fmt_e fmt;
    bit dim128;
    int heads;
    bit nogap;
    page_c pages[$];
    add_c adds[$];
    int tile_count;  // tiles sent before the marker
    int page_count;  // V pages sent before the marker
    mark_e tile_mark;
    mark_e page_mark;

    function automatic int row_beats_of();
      return int'(row_beats(fmt, dim128));
    endfunction

    function automatic int rows_per_head();
      return dim128 ? 16 : 8;
    endfunction

    function automatic mark_e end_mark();
      return (tile_mark == MARK_ABORT || page_mark == MARK_ABORT) ? MARK_ABORT : MARK_END;
    endfunction

    function automatic desc_t desc();
      desc_t value;
      value = '0;
      value.op = (pages.size() == 0 && adds.size() != 0) ? OP_MERGE : OP_ATTN_PARTIAL;
      value.fmt = fmt;
      value.dim128 = dim128;
      value.heads = 4'(heads);
      return value;
    endfunction

    function automatic void make_pages(input int count, input bit full_rows);
      bit started[NumHeads];
      for (int head = 0; head < NumHeads; head++) started[head] = 1'b0;
      for (int number = 0; number < count; number++) begin
        page_c page;
        bit special;
        page = new();
        if (full_rows || chance(30)) begin
          page.first = '0;
          page.last  = row_t'(PageTokens - 1);
        end else begin
          page.first = row_t'(pick(PageTokens));
          page.last  = row_t'(int'(page.first) + pick(PageTokens - int'(page.first)));
        end
        page.poison_masked = chance(50);
        special = chance(20);
        /* verilator unroll_disable */
        for (int token = 0; token < PageTokens; token++) begin
          for (int beat = 0; beat < MaxBeats; beat++) begin
            /* verilator unroll_disable */
            for (int index = 0; index < DataWidth / 16; index++) begin
              logic [15:0] value;
              bit rare;
              rare = special && chance(1);
              if (fmt == FMT_BF16) begin
                value = random_bf16(rare);
              end else begin
                value = {random_fp8(rare) [7:0], random_fp8(special && chance(1)) [7:0]};
              end
              page.rows[token][beat][16*index+:16] = value;
            end
          end
        end
        /* verilator unroll_disable */
        for (int head = 0; head < NumHeads; head++) begin
          bit empty;
          page.shift[head] = '0;
          page.fresh[head] = 1'b0;
          if (!started[head]) begin
            empty = chance(30);
            if (!empty) begin
              page.fresh[head] = 1'b1;
              started[head] = 1'b1;
            end
          end else begin
            empty = chance(10);
            if (!empty) page.shift[head] = random_shift();
          end
          for (int token = 0; token < PageTokens; token++) begin
            bit masked;
            masked = (token < int'(page.first)) || (token > int'(page.last));
            page.probs[head][token] = (empty || masked || chance(15)) ? zero_prob() : live_prob();
          end
        end
        pages.push_back(page);
      end
    endfunction

    // Record-like passes over the job's rows, then bursts on a few rows to
    // force back-to-back updates of one row.
    function automatic void make_adds(input int records);
      int rows;
      rows = heads * rows_per_head();
      /* verilator unroll_disable */
      for (int record = 0; record < records; record++) begin
        for (int row = 0; row < rows; row++) begin
          add_c add;
          add = new();
          add.row = acc_row_t'(row);
          add.fresh = (record == 0);
          add.shift = random_shift();
          /* verilator unroll_disable */
          for (int elem = 0; elem < AccPerRow; elem++) add.data[32*elem+:32] = random_fp32(1);
          adds.push_back(add);
        end
      end
      /* verilator unroll_disable */
      for (int burst = 0; burst < 6; burst++) begin
        acc_row_t row;
        row = acc_row_t'(pick(rows));
        for (int repeat_index = 0; repeat_index < 2 + pick(4); repeat_index++) begin
          add_c add;
          add = new();
          add.row = chance(80) ? row : acc_row_t'(pick(rows));
          add.fresh = chance(10);
          add.shift = random_shift();
          /* verilator unroll_disable */
          for (int elem = 0; elem < AccPerRow; elem++) add.data[32*elem+:32] = random_fp32(1);
          adds.push_back(add);
        end
      end
    endfunction
  endclass

  // ACCUMULATOR MODEL
  class acc_model_c;
    fp32_t acc[AccRows][AccPerRow];
    bit known[AccRows];

    function new();
      for (int row = 0; row < AccRows; row++) known[row] = 1'b0;
    endfunction

    function automatic void apply_page(job_c job, page_c page);
      int dim;
      dim = job.dim128 ? 128 : 64;
      /* verilator unroll_disable */
      for (int head = 0; head < job.heads; head++) begin
        bit [ProbVectorBits-1:0] probs;
        for (int token = 0; token < PageTokens; token++)
        probs[ProbBits*token+:ProbBits] = page.probs[head][token];
        for (int row_elem = 0; row_elem < dim / AccPerRow; row_elem++) begin
          int row;
          row = head * (dim / AccPerRow) + row_elem;
          for (int elem = 0; elem < AccPerRow; elem++) begin
            bit [ValueVectorBits-1:0] values;
            fp32_t partial;
            for (int token = 0; token < PageTokens; token++) begin
              values[16*token+:16] = page.element(job.fmt, token, AccPerRow * row_elem + elem);
            end
            partial = rpa_dpi_value_partial(probs, values, int'(job.fmt));
            if (page.fresh[head]) begin
              acc[row][elem] = partial;
            end else begin
              acc[row][elem] =
                  rpa_dpi_scale_add(acc[row][elem], int'(page.shift[head]), partial, 0);
            end
          end
          if (page.fresh[head]) known[row] = 1'b1;
        end
      end
    endfunction

    function automatic void apply_add(add_c add);
      for (int elem = 0; elem < AccPerRow; elem++) begin
        fp32_t base;
        base = add.fresh ? Fp32PosZero : acc[add.row][elem];
        acc[add.row][elem] = rpa_dpi_scale_add(base, 0, add.data[32*elem+:32], int'(add.shift));
      end
      if (add.fresh) known[add.row] = 1'b1;
    endfunction

    function automatic void forget(job_c job);
      for (int row = 0; row < job.heads * job.rows_per_head(); row++) known[row] = 1'b0;
    endfunction

    function automatic data_t row_data(input int row);
      data_t data;
      for (int elem = 0; elem < AccPerRow; elem++) data[32*elem+:32] = acc[row][elem];
      return data;
    endfunction
  endclass

endpackage
