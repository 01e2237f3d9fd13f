`ifndef TB_VALUE_LANES
`define TB_VALUE_LANES 128
`endif

package tb_value_pkg;
  import rpa_pkg::*;

  // LANE COUNT
  localparam int unsigned Lanes = `TB_VALUE_LANES;
  localparam int unsigned ChunkBytes = Lanes / PageTokens;
  localparam int unsigned ChunkWidth = 8 * ChunkBytes;
  localparam int unsigned ReadWidth = PageTokens * ChunkWidth;
  localparam int unsigned RowElems = ChunkBytes;  // accumulator elements of a row
  localparam int unsigned RowDataWidth = 32 * RowElems;

  localparam int unsigned RowBytesMax = 256;
  localparam int unsigned BurstBytesTotal = 256 * Lanes / NumLanes;
  localparam int unsigned ModelProbBits = 33;  // zero, nexp and sig, as the model's DPI reads them
  localparam int unsigned ModelProbVectorBits = PageTokens * ModelProbBits;
  localparam int unsigned ValueVectorBits = PageTokens * 16;

  import "DPI-C" function int unsigned rpa_dpi_scale_add(
    input int unsigned a,
    input int unsigned ka,
    input int unsigned b,
    input int unsigned kb
  );
  import "DPI-C" function int unsigned rpa_dpi_value_partial(
    input bit [ModelProbVectorBits-1:0] probs,
    input bit [ValueVectorBits-1:0] values,
    input int unsigned fmt
  );

  typedef logic [AccRowWidth-1:0] acc_row_t;
  typedef logic [RowDataWidth-1:0] row_data_t;

  // RANDOM DRAWS
  function automatic int unsigned pick(input int unsigned range);
    return (range == 0) ? 0 : $urandom % range;
  endfunction

  function automatic bit chance(input int unsigned percent);
    return pick(100) < percent;
  endfunction

  // PROBABILITIES
  // A live probability has its significand MSB set, as the softmax produces.
  function automatic prob_t live_prob();
    prob_t prob;
    int unsigned roll;
    prob.attended = 1'b1;
    prob.zero = 1'b0;
    prob.sig = ProbSigWidth'((1 << (ProbSigWidth - 1)) + pick(1 << (ProbSigWidth - 1)));
    roll = pick(100);
    if (roll < 70) prob.nexp = ProbExpWidth'(pick(16));
    else if (roll < 90) prob.nexp = ProbExpWidth'(16 + pick(105));
    else prob.nexp = ProbExpWidth'(121 + pick(135));
    return prob;
  endfunction

  // An attended probability that underflowed carries random fields besides the flags.
  function automatic prob_t underflow_prob();
    prob_t prob;
    prob = prob_t'({$urandom, $urandom});
    prob.attended = 1'b1;
    prob.zero = 1'b1;
    return prob;
  endfunction

  // A token that is not attended carries random fields, zero bit included.
  function automatic prob_t masked_prob();
    prob_t prob;
    prob = prob_t'({$urandom, $urandom});
    prob.attended = 1'b0;
    return prob;
  endfunction

  // ELEMENTS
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

  function automatic logic [7:0] random_fp8(input bit special);
    logic [7:0] element;
    int unsigned roll;
    element = 8'($urandom);
    roll = pick(100);
    if (special && roll < 50) return {element[7], 7'h7F};
    if (roll < 12) element[6:3] = 4'h0;
    else if (roll < 16) element[6:0] = '0;
    else if (element[6:0] == 7'h7F) element[0] = 1'b0;
    return element;
  endfunction

  function automatic bit element_nan(input fmt_e fmt, input logic [15:0] element);
    if (fmt == FMT_BF16) return (element[14:7] == 8'hFF) && (element[6:0] != '0);
    return element[6:0] == 7'h7F;
  endfunction

  function automatic bit element_inf(input fmt_e fmt, input logic [15:0] element);
    return (fmt == FMT_BF16) && (element[14:7] == 8'hFF) && (element[6:0] == '0);
  endfunction

  // A chunk of stale data as an earlier job may leave it: NaN and infinities.
  function automatic logic [ChunkWidth-1:0] poison_chunk(input fmt_e fmt);
    logic [ChunkWidth-1:0] chunk;
    for (int index = 0; index < ChunkWidth / 16; index++) begin
      if (fmt == FMT_BF16) begin
        chunk[16*index+:16] = chance(50) ? 16'hFFC1 : (chance(50) ? 16'h7F80 : 16'hFF80);
      end else begin
        chunk[16*index+:16] = 16'hFF7F;
      end
    end
    return chunk;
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

  // EXPECTED PARTIAL
  // The reference model gives the aligned sum. It does not know the attended bit yet
  // and treats every zero probability as a zero lane, so an attended token whose
  // probability underflowed is passed as zero, which is right for a finite value. When
  // such a token holds NaN or infinity, the partial is NaN or an infinity whatever the
  // finite lanes hold (Raipur-ATTN numerics specification, Value accumulation), and it
  // is formed here from that rule alone.
  int rule_checks = 0;
  int masked_special_lanes = 0;
  int dropped_carry_lanes = 0;
  int dropped_carry_partials = 0;

  // DROPPED CARRIES
  // A BF16 lane aligns its halves H = P * (M >> 4) and L = P * (M mod 16) apart. The
  // lane counts where that differs from aligning 16 H + L as one product, with Emax
  // taken over the lanes of the whole products.
  function automatic void count_dropped_carries(input prob_t probs[PageTokens],
                                                input logic [15:0] values[PageTokens]);
    bit present[PageTokens];
    int exponent[PageTokens];
    longint unsigned significand[PageTokens];
    int largest;
    bit any;
    int lanes;
    any = 1'b0;
    largest = 0;
    for (int token = 0; token < PageTokens; token++) begin
      int field;
      field = int'(values[token][14:7]);
      significand[token] = ((field != 0) ? 128 : 0) + longint'(values[token][6:0]);
      present[token] = probs[token].attended && !probs[token].zero && (probs[token].sig != '0)
          && (field != 255) && (significand[token] != 0);
      exponent[token] = ((field == 0) ? 1 : field) - int'(probs[token].nexp);
      if (present[token] && (!any || exponent[token] > largest)) largest = exponent[token];
      any = any || present[token];
    end
    lanes = 0;
    for (int token = 0; token < PageTokens; token++) begin
      longint unsigned high;
      longint unsigned low;
      longint unsigned whole;
      longint unsigned apart;
      int distance;
      if (!present[token]) continue;
      distance = largest - exponent[token];
      high = longint'(probs[token].sig) * (significand[token] >> 4);
      low = longint'(probs[token].sig) * (significand[token] % 16);
      whole = (distance >= 64) ? 0 : ((16 * high + low) << 4) >> distance;
      apart = (distance >= 64) ? 0 : (((high << 8) >> distance) + ((low << 4) >> distance));
      if (whole != apart) lanes++;
    end
    dropped_carry_lanes += lanes;
    if (lanes != 0) dropped_carry_partials++;
  endfunction

  function automatic fp32_t expected_partial(input fmt_e fmt, input prob_t probs[PageTokens],
                                             input logic [15:0] values[PageTokens]);
    bit [ModelProbVectorBits-1:0] model_probs;
    bit [ValueVectorBits-1:0] model_values;
    bit nan;
    bit pos_inf;
    bit neg_inf;
    bit rule_only;
    fp32_t model;
    nan = 1'b0;
    pos_inf = 1'b0;
    neg_inf = 1'b0;
    rule_only = 1'b0;
    for (int token = 0; token < PageTokens; token++) begin
      prob_t prob;
      bit value_nan;
      bit value_inf;
      prob = probs[token];
      value_nan = element_nan(fmt, values[token]);
      value_inf = element_inf(fmt, values[token]);
      if (!prob.attended || prob.zero) begin
        model_probs[ModelProbBits*token+:ModelProbBits] = {1'b1, (ModelProbBits - 1)'(0)};
      end else begin
        model_probs[ModelProbBits*token+:ModelProbBits] = {1'b0, prob.nexp, prob.sig};
      end
      model_values[16*token+:16] = values[token];
      if (!prob.attended) begin
        if (value_nan || value_inf) masked_special_lanes++;
        continue;
      end
      if (prob.zero && (value_nan || value_inf)) rule_only = 1'b1;
      if (value_nan) begin
        nan = 1'b1;
      end else if (value_inf) begin
        if ((fmt == FMT_BF16) && values[token][15]) neg_inf = 1'b1;
        else pos_inf = 1'b1;
      end
    end
    if (fmt == FMT_BF16) count_dropped_carries(probs, values);
    model = rpa_dpi_value_partial(model_probs, model_values, int'(fmt));
    if (!rule_only) return model;
    rule_checks++;
    if (nan || (pos_inf && neg_inf)) return Fp32QuietNan;
    return pos_inf ? Fp32PosInf : Fp32NegInf;
  endfunction

  // The model's probability layout is fixed above. A known sum catches a change of it.
  function automatic bit model_layout_ok();
    prob_t probs[PageTokens];
    logic [15:0] values[PageTokens];
    for (int token = 0; token < PageTokens; token++) begin
      probs[token] = '0;
      probs[token].zero = 1'b1;
      values[token] = 16'h0038;  // FP8 1.0
    end
    probs[0] = '{attended: 1'b1, zero: 1'b0, nexp: 8'd0, sig: 24'h80_0000};
    probs[1] = '{attended: 1'b1, zero: 1'b0, nexp: 8'd1, sig: 24'h80_0000};
    return expected_partial(FMT_FP8, probs, values) == 32'h3FC0_0000;
  endfunction

  // ONE PAGE: TILE AND V ROWS
  class page_c;
    row_t first;
    row_t last;
    prob_t probs[NumHeads][PageTokens];
    shift_t shift[NumHeads];
    bit fresh[NumHeads];
    logic [7:0] bytes[PageTokens][RowBytesMax];
    bit poison_slot;  // the slot holds NaN and infinity from an earlier job

    function automatic logic [15:0] element(input fmt_e fmt, input int token, input int index);
      if (fmt == FMT_BF16) return {bytes[token][2*index+1], bytes[token][2*index]};
      return 16'(bytes[token][index]);
    endfunction
  endclass

  // ONE MERGE ADD
  class add_c;
    acc_row_t row;
    row_data_t data;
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

    function automatic int dim();
      return (dim128 ? 128 : 64) * Lanes / NumLanes;
    endfunction

    function automatic int row_bytes();
      return (fmt == FMT_BF16) ? 2 * dim() : dim();
    endfunction

    function automatic int chunks();
      return row_bytes() / ChunkBytes;
    endfunction

    function automatic int rows_per_head();
      return dim() / RowElems;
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

    // Pages with random rows, values and probabilities. special_percent is the chance
    // that a page carries NaN and infinity in its values, attended or not.
    function automatic void make_pages(input int count, input bit full_rows,
                                       input int unsigned special_percent);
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
        page.poison_slot = chance(40);
        special = chance(special_percent);
        /* verilator unroll_disable */
        for (int token = 0; token < PageTokens; token++) begin
          /* verilator unroll_disable */
          for (int index = 0; index < RowBytesMax / 2; index++) begin
            logic [15:0] value;
            if (fmt == FMT_BF16) begin
              value = random_bf16(special && chance(2));
            end else begin
              value = {random_fp8(special && chance(2)), random_fp8(special && chance(2))};
            end
            page.bytes[token][2*index]   = value[7:0];
            page.bytes[token][2*index+1] = value[15:8];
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
            masked = (token < int'(page.first)) || (token > int'(page.last)) || chance(10);
            if (empty || masked) page.probs[head][token] = masked_prob();
            else if (chance(12)) page.probs[head][token] = underflow_prob();
            else page.probs[head][token] = live_prob();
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
          for (int elem = 0; elem < RowElems; elem++) add.data[32*elem+:32] = random_fp32(1);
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
          for (int elem = 0; elem < RowElems; elem++) add.data[32*elem+:32] = random_fp32(1);
          adds.push_back(add);
        end
      end
    endfunction
  endclass

  // ACCUMULATOR MODEL
  class acc_model_c;
    fp32_t acc[AccRows][RowElems];
    bit known[AccRows];

    function new();
      for (int row = 0; row < AccRows; row++) known[row] = 1'b0;
    endfunction

    function automatic void apply_page(job_c job, page_c page);
      /* verilator unroll_disable */
      for (int head = 0; head < job.heads; head++) begin
        for (int row_elem = 0; row_elem < job.rows_per_head(); row_elem++) begin
          int row;
          row = head * job.rows_per_head() + row_elem;
          for (int elem = 0; elem < RowElems; elem++) begin
            logic [15:0] values[PageTokens];
            fp32_t partial;
            for (int token = 0; token < PageTokens; token++) begin
              values[token] = page.element(job.fmt, token, RowElems * row_elem + elem);
            end
            partial = expected_partial(job.fmt, page.probs[head], values);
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
      for (int elem = 0; elem < RowElems; elem++) begin
        fp32_t base;
        base = add.fresh ? Fp32PosZero : acc[add.row][elem];
        acc[add.row][elem] = rpa_dpi_scale_add(base, 0, add.data[32*elem+:32], int'(add.shift));
      end
      if (add.fresh) known[add.row] = 1'b1;
    endfunction

    function automatic void forget(job_c job);
      for (int row = 0; row < job.heads * job.rows_per_head(); row++) known[row] = 1'b0;
    endfunction

    function automatic row_data_t row_data(input int row);
      row_data_t data;
      for (int elem = 0; elem < RowElems; elem++) data[32*elem+:32] = acc[row][elem];
      return data;
    endfunction
  endclass

endpackage
