module tb_score #(
    parameter int unsigned Lanes = rpa_pkg::NumLanes
);
  import rpa_pkg::*;

  // REFERENCE MODEL
  import "DPI-C" function void rpa_dpi_score(
    input bit [2047:0] query,
    input bit [2047:0] key,
    input int unsigned fmt,
    input int unsigned head_dim,
    input int unsigned k_scale,
    output bit [42:0] score
  );
  import "DPI-C" function int unsigned score_ref_decode(
    input int unsigned element,
    input int unsigned fmt
  );

  // TEST SIZES
  localparam int unsigned SweepJobs = 32;
  localparam int unsigned ExtraJobs = 12;
  localparam int unsigned AfterResetJobs = 4;
  localparam int unsigned ThroughputPages = 64;
  localparam int unsigned ShortPages = 24;
  localparam real MinBusy = 0.95;
  localparam real PageSlack = 1.02;  // steady-state page period against one row product a cycle
  localparam longint unsigned CycleLimit = 2_000_000;
  localparam longint unsigned JobCycleLimit = 60_000;
  localparam int unsigned ReportLimit = 10;
  localparam int unsigned RowBytes = 256;
  localparam int unsigned PageBytes = PageTokens * RowBytes;
  localparam int unsigned VectorBits = 2048;
  localparam int unsigned ElemBits = 16;
  localparam int unsigned KeyBits = Lanes * 8;
  localparam int unsigned RingRowBytes = KeyBits / 8;
  localparam int unsigned RingBurstBytes = BurstBytes * Lanes / NumLanes;
  localparam int unsigned ScoreBits = $bits(score_t);
  localparam int unsigned NumOutcomes = 7;

  typedef bit [ScoreBits-1:0] score_bits_t;

  typedef enum int unsigned {
    VALUES_NORMAL,
    VALUES_WIDE,
    VALUES_CANCEL,
    VALUES_SPECIAL,
    VALUES_TINY
  } values_e;

  typedef enum int unsigned {
    ENDING_NORMAL,
    ENDING_KEY_ABORT,
    ENDING_QUERY_ABORT,
    ENDING_MERGE
  } ending_e;

  typedef struct {
    head_t head;
    row_t  token;
    row_t  row_first;
    row_t  row_last;
    bit    pair;
    bit    last;
    score_bits_t score0;
    score_bits_t score1;
  } transfer_t;

  class score_job;
    int unsigned index;
    tag_t tag;
    fmt_e fmt;
    bit dim128;
    int unsigned heads;
    int unsigned dim;
    int unsigned passes;  // head passes per page
    int unsigned reads;  // staging reads per token row and pass
    bit [31:0] k_scale;
    values_e values;
    ending_e ending;
    int unsigned pages;  // pages sent ahead of the K marker
    int unsigned slot_base;
    int unsigned query_beats;  // beats sent ahead of the query marker
    bit early_query_mark;
    int unsigned input_idle;  // percent of idle cycles between input items
    int unsigned ready_rate;  // percent of cycles with scores.ready
    bit [15:0] query[];
    bit [7:0] rows[];  // staged rows, byte b of row r of page p at p * 4096 + r * 256 + b
    row_t first[];
    row_t last[];
  endclass

  // CLOCK, RESET AND LINKS
  logic clk;
  logic rst_n;
  longint unsigned cycle = 0;
  int errors;
  int reported;

  rpa_cjob_if compute_job ();
  rpa_beat_if query_in ();
  rpa_page_if key_pages ();
  rpa_stage_if #(.ReadWidth(KeyBits)) key_stage ();
  rpa_score_if scores ();
  logic row_start;

  initial clk = 1'b0;
  always #1 clk = !clk;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CycleLimit) $fatal(1, "cycle watchdog expired at cycle %0d", cycle);
  end

  rpa_score_unit #(
      .Lanes(Lanes)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .compute_job(compute_job),
      .query_in   (query_in),
      .key_pages  (key_pages),
      .key_stage  (key_stage),
      .scores     (scores),
      .row_start  (row_start)
  );

  assign compute_job.done = 1'b0;
  assign compute_job.done_err = ERR_NONE;
  assign compute_job.done_nan = 1'b0;

  // K STAGING RING MODEL
  // Sixteen 64-bit macros read as one 1,024-bit row, and a reduced build
  // reads a row of Lanes bytes. Page byte o of a slot sits in row
  // base + o / Lanes at bits 8 (o mod Lanes).
  logic [KeyBits-1:0] stage_mem[StageRows];

  always_ff @(posedge clk) begin
    if (key_stage.ren) key_stage.rdata <= stage_mem[key_stage.addr];
  end

  initial begin
    foreach (stage_mem[row]) begin
      for (int word = 0; word < int'(KeyBits / 32); word++) begin
        stage_mem[row][32*word+:32] = $urandom;
      end
    end
  end

  // ROW PRODUCT COUNTER
  longint unsigned row_starts = 0;

  always_ff @(posedge clk) begin
    if (row_start) row_starts <= row_starts + 1;
  end

  // QUERY BEATS OF A LATER JOB
  // Beats taken for a job other than the running one land in the second slot.
  longint unsigned early_query_beats = 0;

  always_ff @(posedge clk) begin
    if (query_in.valid && query_in.ready && (query_in.mark == MARK_DATA) && compute_job.active
        && (query_in.tag != compute_job.tag)) begin
      early_query_beats <= early_query_beats + 1;
    end
  end

  // SCORE READY
  int unsigned ready_rate;

  always_ff @(posedge clk) begin
    scores.ready <= ($urandom_range(99, 0) < ready_rate);
  end

  // REPORTING
  function automatic void fail(input string message);
    errors++;
    if (reported < ReportLimit) begin
      $display("ERROR cycle %0d: %s", cycle, message);
      reported++;
    end
  endfunction

  // ELEMENT GENERATORS
  function automatic bit chance(input int unsigned per_mille);
    return $urandom_range(999, 0) < per_mille;
  endfunction

  function automatic bit [15:0] special_bf16();
    case ($urandom_range(
        5, 0
    ))
      0: return 16'h7F80;
      1: return 16'hFF80;
      2: return {1'($urandom), 8'hFF, 7'($urandom_range(127, 1))};
      3: return 16'h0000;
      4: return 16'h8000;
      default: return {1'($urandom), 8'h00, 7'($urandom_range(127, 1))};
    endcase
  endfunction

  function automatic bit [7:0] special_fp8();
    case ($urandom_range(
        4, 0
    ))
      0: return 8'h7F;
      1: return 8'hFF;
      2: return {1'($urandom), 7'h00};
      3: return {1'($urandom), 7'h7E};
      default: return {1'($urandom), 4'h0, 3'($urandom_range(7, 1))};
    endcase
  endfunction

  // Specials sit mostly in the first lanes to let an infinity meet a zero.
  localparam int unsigned SpecialLanes = 4;
  int tiny_query_field;  // query exponent field in a tiny-product job
  int tiny_key_field;

  function automatic bit special_lane(input values_e values, input int unsigned lane);
    if (values != VALUES_SPECIAL) return 1'b0;
    return (lane < SpecialLanes) ? chance(300) : chance(4);
  endfunction

  function automatic int unsigned clamp_field(input int field, input int top);
    if (field < 0) return 0;
    if (field > top) return top;
    return field;
  endfunction

  function automatic bit [15:0] random_bf16(input values_e values, input int unsigned lane,
                                            input bit is_key);
    bit [7:0] field;
    if (special_lane(values, lane)) return special_bf16();
    case (values)
      VALUES_WIDE: field = 8'($urandom_range(254, 0));
      VALUES_TINY: begin
        field = 8'(clamp_field((is_key ? tiny_key_field : tiny_query_field) + $urandom_range(6, 0) -
                               3, 254));
      end
      default: field = 8'($urandom_range(134, 118));
    endcase
    if (chance(15)) field = 8'h00;
    return {1'($urandom), field, 7'($urandom)};
  endfunction

  function automatic bit [7:0] random_fp8(input values_e values, input int unsigned lane);
    bit [3:0] field;
    bit [2:0] frac;
    if (special_lane(values, lane)) return special_fp8();
    field = (values == VALUES_WIDE) ? 4'($urandom_range(15, 0)) : 4'($urandom_range(11, 3));
    if (chance(20)) field = 4'h0;
    frac = 3'($urandom);
    if ((field == 4'hF) && (frac == 3'h7)) frac = 3'h6;
    return {1'($urandom), field, frac};
  endfunction

  function automatic bit [31:0] random_k_scale();
    if (chance(940)) return {1'(chance(100)), 8'($urandom_range(134, 118)), 23'($urandom)};
    case ($urandom_range(
        5, 0
    ))
      0: return 32'h0000_0000;
      1: return 32'h7F80_0000;
      2: return 32'hFF80_0000;
      3: return 32'h7FC0_1234;
      4: return {9'h000, 23'($urandom_range(8388607, 1))};
      default: return {1'b0, 8'($urandom_range(250, 200)), 23'($urandom)};
    endcase
  endfunction

  // JOB BUILDER
  function automatic score_job make_job(input int unsigned index, input fmt_e fmt, input bit dim128,
                                        input int unsigned heads);
    score_job job;
    int unsigned elem_bytes;
    job = new();
    job.index = index;
    job.tag = tag_t'(index + 5);
    job.fmt = fmt;
    job.dim128 = dim128;
    job.heads = heads;
    job.dim = dim128 ? Lanes : Lanes / 2;
    job.passes = (fmt == FMT_FP8 && !dim128) ? (heads + 1) / 2 : heads;
    job.reads = (fmt == FMT_BF16 && dim128) ? 2 : 1;
    job.k_scale = random_k_scale();
    case ($urandom_range(
        11, 0
    ))
      0, 1: job.values = VALUES_WIDE;
      2: job.values = VALUES_CANCEL;
      3, 4: job.values = VALUES_SPECIAL;
      5, 6: job.values = VALUES_TINY;
      default: job.values = VALUES_NORMAL;
    endcase

    // Tiny jobs aim the product exponents near the FP32 subnormal range
    begin
      int target;
      target = -$urandom_range(165, 110);
      if (fmt == FMT_BF16) begin
        tiny_query_field = target / 2 + 127;
        tiny_key_field   = target - target / 2 + 127;
      end else begin
        tiny_query_field = target + 127;
        tiny_key_field   = 0;
      end
    end
    case ($urandom_range(
        19, 0
    ))
      0, 1, 2: job.ending = ENDING_KEY_ABORT;
      3, 4: job.ending = ENDING_QUERY_ABORT;
      5: job.ending = ENDING_MERGE;
      default: job.ending = ENDING_NORMAL;
    endcase
    job.pages = $urandom_range(5, 0);
    job.slot_base = $urandom_range(7, 0);
    job.query_beats = heads * job.dim / 16;
    job.early_query_mark = chance(300);

    // A query ABORT before the query is complete must retire any K page unread
    if (job.ending == ENDING_QUERY_ABORT) begin
      job.pages = $urandom_range(2, 0);
      job.query_beats = $urandom_range(job.query_beats - 1, 0);
      job.early_query_mark = 1'b1;
    end

    // A merge job brings only the two markers
    if (job.ending == ENDING_MERGE) begin
      job.pages = 0;
      job.query_beats = 0;
    end
    job.input_idle = chance(300) ? 0 : $urandom_range(60, 0);
    job.ready_rate = chance(300) ? 100 : $urandom_range(95, 20);

    // Query, with pairs of equal elements when products are meant to cancel
    job.query = new[heads * job.dim];
    foreach (job.query[i]) job.query[i] = random_bf16(job.values, i % job.dim, 1'b0);
    if (job.values == VALUES_CANCEL) begin
      for (int i = 0; i < int'(heads * job.dim); i += 2) job.query[i+1] = job.query[i];
    end

    // Zero query heads
    // Such a head has no live lane, which exercises the zero rule of the aligned sum.
    for (int head = 0; head < int'(heads); head++) begin
      if (chance(100)) begin
        for (int j = 0; j < int'(job.dim); j++) begin
          job.query[head*job.dim+j] = {1'($urandom), 15'h0000};
        end
      end
    end

    // Key rows, with junk in the rows outside the attended range
    elem_bytes = (fmt == FMT_BF16) ? 2 : 1;
    job.rows   = new[job.pages * PageBytes];
    job.first  = new[job.pages];
    job.last   = new[job.pages];
    for (int page = 0; page < int'(job.pages); page++) begin
      int unsigned a;
      int unsigned b;
      if (chance(450)) begin
        a = 0;
        b = 15;
      end else if (chance(400)) begin
        // One to four rows, where a head change cannot hide the query load
        a = $urandom_range(15, 0);
        b = a + $urandom_range(3, 0);
        if (b > 15) b = 15;
      end else begin
        a = $urandom_range(15, 0);
        b = $urandom_range(15, 0);
        if (a > b) {a, b} = {b, a};
      end
      job.first[page] = row_t'(a);
      job.last[page]  = row_t'(b);
      for (int row = 0; row < int'(PageTokens); row++) begin
        int unsigned base;
        bit attended;
        base = page * PageBytes + row * RowBytes;
        attended = (row >= int'(a)) && (row <= int'(b));
        for (int j = 0; j < int'(job.dim); j++) begin
          bit [15:0] elem;
          if (!attended) begin
            elem = chance(500) ? ((fmt == FMT_BF16) ? 16'h7FC1 : 16'h00FF) : 16'($urandom);
          end else if (fmt == FMT_BF16) begin
            elem = random_bf16(job.values, j, 1'b1);
          end else begin
            elem = {8'h00, random_fp8(job.values, j)};
          end
          if (attended && (job.values == VALUES_CANCEL) && (j % 2 == 1)) begin
            // Cancel exactly, or leave a small residue in one lane
            if (fmt == FMT_BF16) begin
              elem = {job.rows[base+2*(j-1)+1], job.rows[base+2*(j-1)]};
            end else begin
              elem = {8'h00, job.rows[base+j-1]};
            end
            elem[(fmt==FMT_BF16)?15 : 7] ^= 1'b1;
            if ((j == 1) && chance(400)) elem[0] ^= 1'b1;
          end
          if (elem_bytes == 2) begin
            job.rows[base+2*j]   = elem[7:0];
            job.rows[base+2*j+1] = elem[15:8];
          end else begin
            job.rows[base+j] = elem[7:0];
          end
        end

        // Zero key rows
        if (attended && chance(60)) begin
          for (int j = 0; j < int'(job.dim); j++) begin
            if (elem_bytes == 2) begin
              job.rows[base+2*j]   = 8'h00;
              job.rows[base+2*j+1] = {1'($urandom), 7'h00};
            end else begin
              job.rows[base+j] = {1'($urandom), 7'h00};
            end
          end
        end
      end
    end
    return job;
  endfunction

  function automatic score_job make_throughput_job(input int unsigned index, input bit dim128);
    score_job job;
    job = make_job(index, FMT_FP8, dim128, 8);
    job.k_scale = 32'h3F80_0000;
    job.values = VALUES_NORMAL;
    job.ending = ENDING_NORMAL;
    job.input_idle = 0;
    job.ready_rate = 100;
    job.early_query_mark = 1'b0;
    job.query_beats = job.heads * job.dim / 16;
    job.pages = ThroughputPages;
    job.rows = new[ThroughputPages * PageBytes];
    job.first = new[ThroughputPages];
    job.last = new[ThroughputPages];
    foreach (job.query[i]) job.query[i] = random_bf16(VALUES_NORMAL, 0, 1'b0);
    foreach (job.rows[i]) job.rows[i] = random_fp8(VALUES_NORMAL, 0);
    foreach (job.first[i]) begin
      job.first[i] = '0;
      job.last[i]  = '1;
    end
    return job;
  endfunction

  // Short pages at G = 8 show from how many rows a head change costs no cycle.
  function automatic score_job make_short_job(input int unsigned index, input fmt_e fmt,
                                              input bit dim128, input int unsigned rows);
    score_job job;
    job = make_throughput_job(index, dim128);
    job.fmt = fmt;
    job.passes = (fmt == FMT_FP8 && !dim128) ? 4 : 8;
    job.reads = (fmt == FMT_BF16 && dim128) ? 2 : 1;
    job.pages = ShortPages;
    foreach (job.rows[i])
    job.rows[i] = (fmt == FMT_BF16) ? 8'($urandom) : random_fp8(VALUES_NORMAL, 0);
    for (int page = 0; page < int'(ShortPages); page++) begin
      job.first[page] = row_t'(page % (PageTokens - rows + 1));
      job.last[page]  = row_t'(int'(job.first[page]) + rows - 1);
    end
    return job;
  endfunction

  // DIRECTED JOBS
  // Each directed job scores one full page for two heads, so that FP8 with
  // the short head dimension also checks score1.
  typedef enum int unsigned {
    DIRECTED_SCALE,    // special sums against one K_SCALE
    DIRECTED_RANGE,    // scores sweep across both saturation limits
    DIRECTED_DOMINANT  // one product 2^8 to 2^20 times the others
  } directed_e;

  localparam int unsigned DirectedHeads = 2;

  function automatic bit [15:0] bf16_code(input bit sign, input int exponent);
    return {sign, 8'(exponent + 127), 7'($urandom)};
  endfunction

  // FP8 field 0 is given a nonzero fraction, and field 15 no all-ones fraction.
  function automatic bit [7:0] fp8_code(input bit sign, input int exponent);
    int field;
    bit [2:0] frac;
    field = exponent + 7;
    frac  = 3'($urandom_range((field == 15) ? 6 : 7, (field == 0) ? 1 : 0));
    return {sign, 4'(field), frac};
  endfunction

  function automatic bit [15:0] key_code(input fmt_e fmt, input bit sign, input int exponent);
    return (fmt == FMT_BF16) ? bf16_code(sign, exponent) : {8'h00, fp8_code(sign, exponent)};
  endfunction

  function automatic bit [15:0] key_zero(input fmt_e fmt, input bit sign);
    return (fmt == FMT_BF16) ? {sign, 15'h0000} : {8'h00, sign, 7'h00};
  endfunction

  function automatic bit [15:0] key_nan(input fmt_e fmt, input bit sign);
    return (fmt == FMT_BF16) ? {sign, 15'h7FC1} : {8'h00, sign, 7'h7F};
  endfunction

  function automatic int small_exponent();
    return int'($urandom_range(4, 0)) - 2;
  endfunction

  function automatic void set_key(input score_job job, input int unsigned token,
                                  input int unsigned lane, input bit [15:0] elem);
    int unsigned base;
    base = token * RowBytes;
    if (job.fmt == FMT_BF16) begin
      job.rows[base+2*lane]   = elem[7:0];
      job.rows[base+2*lane+1] = elem[15:8];
    end else begin
      job.rows[base+lane] = elem[7:0];
    end
  endfunction

  function automatic bit [15:0] get_key(input score_job job, input int unsigned token,
                                        input int unsigned lane);
    int unsigned base;
    base = token * RowBytes;
    if (job.fmt == FMT_BF16) return {job.rows[base+2*lane+1], job.rows[base+2*lane]};
    return {8'h00, job.rows[base+lane]};
  endfunction

  // Head 0 holds equal neighbour pairs, so that a key row of opposite pairs
  // cancels exactly, and starts with 1.0. Head 1 has plus infinity in lane 0.
  function automatic void fill_scale_case(input score_job job);
    for (int j = 0; j < int'(job.dim); j += 2) begin
      job.query[j]   = (j == 0) ? 16'h3F80 : bf16_code(1'($urandom), small_exponent());
      job.query[j+1] = job.query[j];
    end
    for (int j = 0; j < int'(job.dim); j++) begin
      job.query[job.dim+j] = bf16_code(1'($urandom), small_exponent());
    end
    job.query[job.dim] = 16'h7F80;

    for (int token = 0; token < int'(PageTokens); token++) begin
      for (int j = 0; j < int'(job.dim); j++) begin
        set_key(job, token, j, key_code(job.fmt, 1'($urandom), small_exponent()));
      end
    end

    // Zero row, and -1.0 in one lane alone
    for (int j = 0; j < int'(job.dim); j++) begin
      set_key(job, 8, j, key_zero(job.fmt, 1'($urandom)));
      set_key(job, 9, j, key_zero(job.fmt, 1'b0));
      set_key(job, 14, j, key_zero(job.fmt, 1'b0));
    end
    set_key(job, 9, 0, (job.fmt == FMT_BF16) ? 16'hBF80 : 16'h00B8);

    // NaN lanes, and infinities of both signs
    set_key(job, 10, 1, key_nan(job.fmt, 1'b0));
    if (job.fmt == FMT_BF16) begin
      set_key(job, 11, 2, 16'h7F80);
      set_key(job, 11, 3, 16'hFF80);
      set_key(job, 12, 2, 16'hFF80);
    end else begin
      set_key(job, 11, 1, key_nan(job.fmt, 1'b1));
      set_key(job, 12, 0, key_zero(job.fmt, 1'b0));
    end

    // Exact cancellation of nonzero lanes
    for (int j = 0; j < int'(job.dim); j += 2) begin
      set_key(job, 13, j + 1, get_key(job, 13, j) ^ ((job.fmt == FMT_BF16) ? 16'h8000 : 16'h0080));
    end

    // Smallest key alone, and the largest key in lane 0
    set_key(job, 14, 0, 16'h0001);
    set_key(
        job, 15, 0,
        (job.fmt == FMT_BF16) ? {1'($urandom), 8'hFE, 7'($urandom)} : {8'h00, 1'($urandom), 7'h7E});
  endfunction

  // The product of lane 0 grows by one octave a token and crosses 2^16 near
  // token 8, with opposite signs for the two heads. The other lanes add
  // products about 2^-10 of it.
  function automatic void fill_range_case(input score_job job);
    int query_exp;
    query_exp = 15 + $clog2(job.dim) / 2;
    for (int head = 0; head < int'(DirectedHeads); head++) begin
      for (int j = 0; j < int'(job.dim); j++) begin
        job.query[head*job.dim+j] = bf16_code(1'($urandom), query_exp - 12 + small_exponent());
      end
      job.query[head*job.dim] = bf16_code(1'(head), query_exp);
    end
    for (int token = 0; token < int'(PageTokens); token++) begin
      for (int j = 0; j < int'(job.dim); j++) begin
        set_key(job, token, j, key_code(job.fmt, 1'($urandom), small_exponent() - 5));
      end
      set_key(job, token, 0, key_code(job.fmt, 1'b0, token - 7));
    end
  endfunction

  // Lane 0 is 2^12 in the query and 2^-4 to 2^8 in the key, against products
  // near 1 in every other lane. The last tokens repeat random ratios with the
  // other lanes all of the opposite sign.
  function automatic void fill_dominant_case(input score_job job);
    for (int head = 0; head < int'(DirectedHeads); head++) begin
      for (int j = 0; j < int'(job.dim); j++) begin
        job.query[head*job.dim+j] = bf16_code(1'($urandom), int'($urandom_range(1, 0)) - 1);
      end
      job.query[head*job.dim] = bf16_code(1'($urandom), 12);
    end
    for (int token = 0; token < int'(PageTokens); token++) begin
      bit lead_sign;
      int lead_exp;
      lead_sign = 1'($urandom);
      lead_exp  = (token <= 12) ? token - 4 : int'($urandom_range(8, 0)) - 4;
      for (int j = 1; j < int'(job.dim); j++) begin
        set_key(job, token, j, key_code(
                job.fmt, (token > 12) ? !lead_sign : 1'($urandom), int'($urandom_range(1, 0)) - 1));
      end
      set_key(job, token, 0, key_code(job.fmt, lead_sign, lead_exp));
    end
  endfunction

  function automatic score_job make_directed_job(input int unsigned index, input fmt_e fmt,
                                                 input bit dim128, input directed_e kind,
                                                 input bit [31:0] k_scale);
    score_job job;
    job = make_job(index, fmt, dim128, DirectedHeads);
    job.k_scale = k_scale;
    job.values = VALUES_NORMAL;
    job.ending = ENDING_NORMAL;
    job.pages = 1;
    job.query_beats = DirectedHeads * job.dim / 16;
    job.early_query_mark = 1'b0;
    job.query = new[DirectedHeads * job.dim];
    job.rows = new[PageBytes];
    job.first = new[1];
    job.last = new[1];
    job.first[0] = '0;
    job.last[0] = '1;
    case (kind)
      DIRECTED_SCALE: fill_scale_case(job);
      DIRECTED_RANGE: fill_range_case(job);
      default: fill_dominant_case(job);
    endcase
    return job;
  endfunction

  function automatic bit [31:0] normal_k_scale(input bit sign);
    return {sign, 8'($urandom_range(134, 118)), 23'($urandom)};
  endfunction

  // K_SCALE zero, subnormal, normal from the least to the largest, infinite and NaN.
  // At 2^-22 the -1.0 row of head 0 scores from -0.51 to -1.44 steps of 2^-24,
  // which round to one step below zero at every head dimension.
  function automatic void add_directed_jobs(input fmt_e fmt, input bit dim128,
                                            ref int unsigned index, ref score_job jobs[$]);
    bit [31:0] k_scales[$];
    k_scales = '{
        32'h0000_0000,
        32'h8000_0000,
        32'h0000_0001,
        32'h007F_FFFF,
        {9'h100, 23'($urandom_range(8388606, 2))},
        32'h0080_0000,
        32'h3480_0000,
        32'h7F7F_FFFF,
        32'hFF7F_FFFF,
        normal_k_scale(1'b0),
        normal_k_scale(1'b1),
        32'h7F80_0000,
        32'hFF80_0000,
        32'h7FC0_0000,
        32'hFF80_0001
    };
    foreach (k_scales[i]) begin
      jobs.push_back(make_directed_job(index, fmt, dim128, DIRECTED_SCALE, k_scales[i]));
      index++;
    end

    // Plus and minus one, then random normal values of both signs
    for (int variant = 0; variant < 4; variant++) begin
      bit sign;
      sign = variant[0];
      jobs.push_back(make_directed_job(
                     index,
                     fmt,
                     dim128,
                     DIRECTED_RANGE,
                     (variant < 2) ? {sign, 31'h3F80_0000} : normal_k_scale(
                         sign)
                     ));
      index++;
      jobs.push_back(make_directed_job(
                     index,
                     fmt,
                     dim128,
                     DIRECTED_DOMINANT,
                     (variant < 2) ? {sign, 31'h3F80_0000} : normal_k_scale(
                         sign)
                     ));
      index++;
    end
  endfunction

  // EXPECTED SCORES
  function automatic score_bits_t expected_score(input score_job job, input int unsigned page,
                                                 input int unsigned token, input int unsigned head);
    bit [VectorBits-1:0] query_vec;
    bit [VectorBits-1:0] key_vec;
    bit [42:0] score;
    int unsigned row_len;
    query_vec = '0;
    key_vec   = '0;
    for (int j = 0; j < int'(job.dim); j++)
    query_vec[ElemBits*j+:ElemBits] = job.query[head*job.dim+j];
    row_len = job.dim * ((job.fmt == FMT_BF16) ? 2 : 1);
    for (int b = 0; b < int'(row_len); b++) begin
      key_vec[8*b+:8] = job.rows[page*PageBytes+token*RowBytes+b];
    end
    rpa_dpi_score(query_vec, key_vec, (job.fmt == FMT_BF16) ? 1 : 0, job.dim, job.k_scale, score);
    return score;
  endfunction

  // Scores leave in page, head, token order, attended rows only.
  function automatic void build_expected(input score_job job, ref transfer_t expected[$]);
    bit split;
    split = (job.fmt == FMT_FP8) && !job.dim128;
    expected.delete();
    for (int page = 0; page < int'(job.pages); page++) begin
      for (int pass = 0; pass < int'(job.passes); pass++) begin
        for (int token = int'(job.first[page]); token <= int'(job.last[page]); token++) begin
          transfer_t item;
          item.head = head_t'(split ? 2 * pass : pass);
          item.token = row_t'(token);
          item.row_first = job.first[page];
          item.row_last = job.last[page];
          item.pair = split && (2 * pass + 1 < int'(job.heads));
          item.last = (token == int'(job.last[page])) && (pass == int'(job.passes) - 1);
          item.score0 = expected_score(job, page, token, int'(item.head));
          item.score1 = item.pair ? expected_score(job, page, token, int'(item.head) + 1) : '0;
          expected.push_back(item);
        end
      end
    end
  endfunction

  function automatic int unsigned page_transfers(input score_job job, input int unsigned pages);
    int unsigned count;
    count = 0;
    for (int page = 0; page < int'(pages); page++) begin
      count += (int'(job.last[page]) - int'(job.first[page]) + 1) * job.passes;
    end
    return count;
  endfunction

  // CNT_SCORE increments: one per staging read of an attended row and pass
  function automatic int unsigned real_rows(input score_job job, input int unsigned pages);
    return page_transfers(job, pages) * job.reads;
  endfunction

  // INPUT DRIVERS
  // Inputs change at the falling edge and handshakes are sampled at the rising edge.
  int unsigned pages_presented;  // jobs whose last data page has been presented

  task automatic query_idle(input int unsigned percent);
    while ($urandom_range(
        99, 0
    ) < percent) begin
      @(negedge clk);
      query_in.valid = 1'b0;
      @(posedge clk);
    end
  endtask

  task automatic page_idle(input int unsigned percent);
    while ($urandom_range(
        99, 0
    ) < percent) begin
      @(negedge clk);
      key_pages.valid = 1'b0;
      @(posedge clk);
    end
  endtask

  // Only the 8-beat bursts that hold attended rows are written, so the
  // other rows of the slot keep whatever an earlier page left there.
  task automatic stage_page(input score_job job, input int unsigned page, input int unsigned slot);
    int unsigned row_bytes;
    int unsigned base;
    int unsigned first_byte;
    int unsigned end_byte;
    row_bytes = job.dim * ((job.fmt == FMT_BF16) ? 2 : 1);
    base = slot * (StageRows / int'(stage_slots(job.fmt, job.dim128)));
    first_byte = (int'(job.first[page]) * row_bytes / RingBurstBytes) * RingBurstBytes;
    end_byte = ((int'(job.last[page]) + 1) * row_bytes + RingBurstBytes - 1) / RingBurstBytes
        * RingBurstBytes;
    for (int offset = int'(first_byte); offset < int'(end_byte); offset++) begin
      int unsigned token;
      token = offset / row_bytes;
      stage_mem[base+offset/RingRowBytes][8*(offset%RingRowBytes)+:8] =
          job.rows[page*PageBytes+token*RowBytes+offset%row_bytes];
    end
  endtask

  function automatic mark_e end_mark(input score_job job);
    return ((job.ending == ENDING_NORMAL) || (job.ending == ENDING_MERGE)) ? MARK_END : MARK_ABORT;
  endfunction

  task automatic drive_query(input score_job job);
    int unsigned index;
    index = job.index;
    for (int beat = 0; beat < int'(job.query_beats); beat++) begin
      data_t data;
      for (int k = 0; k < int'(DataWidth / ElemBits); k++) begin
        data[ElemBits*k+:ElemBits] = job.query[beat*(DataWidth/ElemBits)+k];
      end
      query_idle(job.input_idle);
      @(negedge clk);
      query_in.valid = 1'b1;
      query_in.mark  = MARK_DATA;
      query_in.tag   = job.tag;
      query_in.data  = data;
      @(posedge clk);
      while (!query_in.ready) @(posedge clk);
    end

    if (!job.early_query_mark) begin
      @(negedge clk);
      query_in.valid = 1'b0;
      wait (pages_presented > index);
    end
    query_idle(job.input_idle);
    @(negedge clk);
    query_in.valid = 1'b1;
    query_in.mark  = end_mark(job);
    query_in.tag   = job.tag;
    query_in.data  = data_t'({8{$urandom}});
    @(posedge clk);
    while (!query_in.ready) @(posedge clk);
    @(negedge clk);
    query_in.valid = 1'b0;
  endtask

  task automatic drive_pages(input score_job job);
    int unsigned slots;
    slots = int'(stage_slots(job.fmt, job.dim128));
    for (int page = 0; page < int'(job.pages); page++) begin
      int unsigned slot;
      slot = (job.slot_base + page) % slots;
      page_idle(job.input_idle);
      @(negedge clk);
      stage_page(job, page, slot);
      key_pages.valid = 1'b1;
      key_pages.mark  = MARK_DATA;
      key_pages.tag   = job.tag;
      key_pages.slot  = StageSlotWidth'(slot);
      key_pages.first = job.first[page];
      key_pages.last  = job.last[page];
      if (page == int'(job.pages) - 1) pages_presented = job.index + 1;
      @(posedge clk);
      while (!key_pages.ready) @(posedge clk);
    end
    pages_presented = job.index + 1;

    page_idle(job.input_idle);
    @(negedge clk);
    key_pages.valid = 1'b1;
    key_pages.mark  = end_mark(job);
    key_pages.tag   = job.tag;
    key_pages.slot  = '0;
    key_pages.first = '0;
    key_pages.last  = '0;
    @(posedge clk);
    while (!key_pages.ready) @(posedge clk);
    @(negedge clk);
    key_pages.valid = 1'b0;
  endtask

  // The query stream runs ahead of the pages, so the next job's query
  // arrives while the current job still computes.
  task automatic drive_inputs(input score_job jobs[$]);
    fork
      foreach (jobs[i]) drive_query(jobs[i]);
      foreach (jobs[i]) drive_pages(jobs[i]);
    join
  endtask

  // SCORE OUTCOMES
  typedef enum int unsigned {
    OUTCOME_POISON,
    OUTCOME_NEG_INF,
    OUTCOME_TOP,     // 2^16 - 2^-24
    OUTCOME_BOTTOM,  // -2^16
    OUTCOME_ZERO,
    OUTCOME_LEAST,   // -2^-24
    OUTCOME_FINITE
  } outcome_e;

  function automatic outcome_e outcome(input score_bits_t bits);
    score_t score;
    score = score_t'(bits);
    if (score.poison) return OUTCOME_POISON;
    if (score.neg_inf) return OUTCOME_NEG_INF;
    if (score.value == {1'b0, {(ScoreWidth - 1) {1'b1}}}) return OUTCOME_TOP;
    if (score.value == {1'b1, {(ScoreWidth - 1) {1'b0}}}) return OUTCOME_BOTTOM;
    if (score.value == '0) return OUTCOME_ZERO;
    if (score.value == '1) return OUTCOME_LEAST;
    return OUTCOME_FINITE;
  endfunction

  function automatic void report_outcomes(input longint unsigned counts[NumOutcomes]);
    $display(
        "  poison %0d, minus infinity %0d, top %0d, bottom %0d, zero %0d, -2^-24 %0d, other %0d",
        counts[OUTCOME_POISON], counts[OUTCOME_NEG_INF], counts[OUTCOME_TOP],
        counts[OUTCOME_BOTTOM], counts[OUTCOME_ZERO], counts[OUTCOME_LEAST],
        counts[OUTCOME_FINITE]);
  endfunction

  // SCORE CHECKER
  longint unsigned transfers_checked;
  longint unsigned scores_checked;
  longint unsigned outcomes_checked[NumOutcomes];
  real job_busy[$];
  real job_page_cycles[$];  // steady-state cycles between page ends

  task automatic check_job(input score_job job);
    transfer_t expected[$];
    int unsigned index;
    int unsigned pages_out;
    longint unsigned start_cycle;
    longint unsigned start_rows;
    longint unsigned job_cycles;
    longint unsigned job_rows;
    longint unsigned first_page_end;
    longint unsigned last_page_end;
    mark_e expected_mark;
    bit done;

    build_expected(job, expected);
    expected_mark = end_mark(job);

    @(negedge clk);
    compute_job.active = 1'b0;
    repeat ($urandom_range(3, 1)) @(negedge clk);
    compute_job.desc = '0;
    compute_job.desc.op = (job.ending == ENDING_MERGE) ? OP_MERGE : OP_ATTN_NORM;
    compute_job.desc.fmt = job.fmt;
    compute_job.desc.dim128 = job.dim128;
    compute_job.desc.heads = 4'(job.heads);
    compute_job.desc.k_scale = job.k_scale;
    compute_job.tag = job.tag;
    compute_job.active = 1'b1;
    ready_rate = job.ready_rate;
    @(posedge clk);
    start_cycle = cycle;
    start_rows = row_starts;

    index = 0;
    pages_out = 0;
    first_page_end = 0;
    last_page_end = 0;
    done = 0;
    while (!done) begin
      if (cycle - start_cycle > JobCycleLimit) begin
        $fatal(1, "job %0d stalled after %0d of %0d transfers", job.index, index, expected.size());
      end
      if (scores.valid && scores.ready) begin
        if (scores.tag != job.tag)
          fail($sformatf("job %0d: transfer with tag %0d", job.index, scores.tag));
        if (scores.mark == MARK_DATA) begin
          if (index >= expected.size()) begin
            fail($sformatf("job %0d: transfer beyond the %0d expected", job.index, expected.size()
                 ));
          end else begin
            transfer_t item;
            item = expected[index];
            transfers_checked++;
            scores_checked += item.pair ? 2 : 1;
            outcomes_checked[outcome(item.score0)]++;
            if (item.pair) outcomes_checked[outcome(item.score1)]++;
            if ((scores.head != item.head) || (scores.token != item.token)
                || (scores.pair != item.pair) || (scores.last != item.last)
                || (scores.row_first != item.row_first) || (scores.row_last != item.row_last)) begin
              fail($sformatf(
                   "job %0d transfer %0d: head %0d token %0d rows %0d-%0d pair %0d last %0d, expected %0d %0d %0d-%0d %0d %0d",
                   job.index,
                   index,
                   scores.head,
                   scores.token,
                   scores.row_first,
                   scores.row_last,
                   scores.pair,
                   scores.last,
                   item.head,
                   item.token,
                   item.row_first,
                   item.row_last,
                   item.pair,
                   item.last
                   ));
            end
            if (scores.score0 !== item.score0) begin
              fail($sformatf(
                   "job %0d transfer %0d (token %0d head %0d): score %011h, expected %011h",
                   job.index,
                   index,
                   item.token,
                   item.head,
                   scores.score0,
                   item.score0
                   ));
            end
            if (item.pair && (scores.score1 !== item.score1)) begin
              fail($sformatf(
                   "job %0d transfer %0d (token %0d head %0d): score %011h, expected %011h",
                   job.index,
                   index,
                   item.token,
                   item.head + 1,
                   scores.score1,
                   item.score1
                   ));
            end
            if (item.last) begin
              pages_out++;
              if (pages_out == 1) first_page_end = cycle;
              last_page_end = cycle;
            end
          end
          index++;
        end else begin
          if (scores.mark != expected_mark) begin
            fail($sformatf(
                 "job %0d: marker %s, expected %s",
                 job.index,
                 scores.mark.name(),
                 expected_mark.name()
                 ));
          end
          if (index != page_transfers(job, pages_out)) begin
            fail($sformatf("job %0d: marker after a partial page (%0d transfers)", job.index, index
                 ));
          end
          if ((job.ending == ENDING_NORMAL) && (pages_out != job.pages)) begin
            fail($sformatf("job %0d: %0d of %0d pages scored", job.index, pages_out, job.pages));
          end
          if ((job.ending == ENDING_QUERY_ABORT) && (pages_out != 0)) begin
            fail($sformatf("job %0d: %0d pages scored without a query", job.index, pages_out));
          end
          done = 1;
        end
      end
      @(posedge clk);
    end

    job_cycles = cycle - start_cycle;
    job_rows   = row_starts - start_rows;
    if (job_rows != longint'(real_rows(job, pages_out))) begin
      fail($sformatf(
           "job %0d: %0d row products counted, expected %0d",
           job.index,
           job_rows,
           real_rows(
               job, pages_out
           )
           ));
    end
    job_busy.push_back(real'(job_rows) / real'(job_cycles));
    job_page_cycles.push_back(
        (pages_out > 1) ? real'(last_page_end - first_page_end) / real'(pages_out - 1) : 0.0);

    // Nothing may follow the marker while the job stays active
    repeat (4) begin
      if (scores.valid) fail($sformatf("job %0d: transfer after the marker", job.index));
      @(posedge clk);
    end
  endtask

  task automatic check_jobs(input score_job jobs[$]);
    job_busy.delete();
    job_page_cycles.delete();
    foreach (jobs[i]) check_job(jobs[i]);
  endtask

  // DECODER SWEEP
  fmt_e decode_fmt;
  logic [15:0] decode_element;
  logic decode_sign;
  logic [7:0] decode_sig;
  logic [7:0] decode_field;
  logic decode_nan;
  logic decode_inf;

  rpa_elem_decode u_decode (
      .fmt     (decode_fmt),
      .element (decode_element),
      .sign    (decode_sign),
      .sig     (decode_sig),
      .field   (decode_field),
      .nan     (decode_nan),
      .infinite(decode_inf)
  );

  task automatic sweep_decoder();
    int unsigned codes;
    for (int fmt = 0; fmt < 2; fmt++) begin
      codes = (fmt == 1) ? 65536 : 256;
      for (int code = 0; code < int'(codes); code++) begin
        bit [31:0] want;
        bit [ 8:0] exponent;
        decode_fmt = (fmt == 1) ? FMT_BF16 : FMT_FP8;
        decode_element = 16'(code);
        #0.01;
        want = score_ref_decode(code, fmt);
        exponent = 9'(decode_field) - ((fmt == 1) ? 9'd134 : 9'd14);
        if ((decode_nan != want[30]) || (decode_inf != want[29])
            || (!want[30] && (decode_sign != want[31]))
            || (!want[30] && !want[29] && ((decode_sig != want[7:0]) || (exponent != want[16:8])))) begin
          fail($sformatf(
               "decode fmt %0d code %04h: sign %0d sig %02h exp %0d nan %0d inf %0d, model %08h",
               fmt,
               code,
               decode_sign,
               decode_sig,
               $signed(
                   exponent
               ),
               decode_nan,
               decode_inf,
               want
               ));
        end
      end
    end
  endtask

  // RESET
  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    compute_job.active = 1'b0;
    query_in.valid = 1'b0;
    key_pages.valid = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
  endtask

  // MAIN SEQUENCE
  initial begin
    score_job jobs[$];
    score_job tail[$];
    int unsigned index;
    longint unsigned directed_scores;
    longint unsigned directed_outcomes[NumOutcomes];

    errors = 0;
    reported = 0;
    ready_rate = 100;
    pages_presented = 0;
    transfers_checked = 0;
    scores_checked = 0;
    foreach (outcomes_checked[i]) outcomes_checked[i] = 0;
    compute_job.active = 1'b0;
    compute_job.tag = '0;
    compute_job.desc = '0;
    query_in.valid = 1'b0;
    query_in.mark = MARK_DATA;
    query_in.tag = '0;
    query_in.data = '0;
    key_pages.valid = 1'b0;
    key_pages.mark = MARK_DATA;
    key_pages.tag = '0;
    key_pages.slot = '0;
    key_pages.first = '0;
    key_pages.last = '0;
    rst_n = 1'b0;

    sweep_decoder();
    reset_dut();

    // Every format, head dimension and G once, then random ones
    index = 0;
    for (int combo = 0; combo < int'(SweepJobs); combo++) begin
      jobs.push_back(make_job(index, (combo[4] ? FMT_BF16 : FMT_FP8), combo[3], int'(combo[2:0]) + 1
                     ));
      index++;
    end
    for (int extra = 0; extra < int'(ExtraJobs); extra++) begin
      jobs.push_back(make_job(
                     index, (chance(500) ? FMT_BF16 : FMT_FP8), chance(500), $urandom_range(8, 1)));
      index++;
    end
    fork
      drive_inputs(jobs);
      check_jobs(jobs);
    join
    $display("random jobs: %0d, transfers %0d, scores %0d", jobs.size(), transfers_checked,
             scores_checked);
    report_outcomes(outcomes_checked);

    // Directed jobs in both formats and at both head dimensions. Every outcome
    // class must be reached, or the stimulus has lost its aim.
    jobs.delete();
    for (int combo = 0; combo < 4; combo++) begin
      add_directed_jobs((combo[1] ? FMT_BF16 : FMT_FP8), combo[0], index, jobs);
    end
    directed_scores = scores_checked;
    foreach (directed_outcomes[i]) directed_outcomes[i] = outcomes_checked[i];
    fork
      drive_inputs(jobs);
      check_jobs(jobs);
    join
    directed_scores = scores_checked - directed_scores;
    foreach (directed_outcomes[i])
    directed_outcomes[i] = outcomes_checked[i] - directed_outcomes[i];
    $display("directed jobs: %0d, scores %0d", jobs.size(), directed_scores);
    report_outcomes(directed_outcomes);
    foreach (directed_outcomes[i]) begin
      outcome_e kind;
      kind = outcome_e'(i);
      if (directed_outcomes[i] == 0)
        fail($sformatf("directed jobs reached no %s score", kind.name()));
    end

    // Reset in the middle of a job, then a clean job must follow
    tail.delete();
    do begin
      tail.delete();
      tail.push_back(make_job(index, FMT_FP8, 1'b1, 8));
    end while ((tail[0].ending != ENDING_NORMAL) || (tail[0].pages == 0));
    index++;
    fork
      drive_inputs(tail);
      check_jobs(tail);
      repeat ($urandom_range(400, 60)) @(posedge clk);
    join_any
    disable fork;
    reset_dut();
    pages_presented = index;

    jobs.delete();
    for (int extra = 0; extra < int'(AfterResetJobs); extra++) begin
      jobs.push_back(make_job(
                     index, (chance(500) ? FMT_BF16 : FMT_FP8), chance(500), $urandom_range(8, 1)));
      index++;
    end

    // Busy fraction of long FP8, G = 8 jobs with no stalls
    jobs.push_back(make_throughput_job(index, 1'b0));
    index++;
    jobs.push_back(make_throughput_job(index, 1'b1));
    index++;
    fork
      drive_inputs(jobs);
      check_jobs(jobs);
    join
    foreach (jobs[i]) begin
      real page_floor;
      if (i < int'(AfterResetJobs)) continue;
      page_floor = real'(PageTokens * jobs[i].passes * jobs[i].reads);
      $display(
          "FP8 d = %0d G = 8 over %0d pages: busy fraction %0.4f (limit %0.2f), %0.2f cycles a page (floor %0.0f)",
          jobs[i].dim, ThroughputPages, job_busy[i], MinBusy, job_page_cycles[i], page_floor);
      if (job_busy[i] < MinBusy)
        fail($sformatf("busy fraction %0.4f below %0.2f", job_busy[i], MinBusy));
      if (job_page_cycles[i] > page_floor * PageSlack)
        fail($sformatf(
             "%0.2f cycles a page, above %0.2f", job_page_cycles[i], page_floor * PageSlack));
    end

    // A head change is free from five attended rows (four reads load the next
    // query row), and from three rows for BF16 keys, whose query row takes two
    // reads at d = 64 and whose rows take two cycles at d = 128. A page change
    // costs one cycle, because a page item is taken up the cycle after it
    // appears.
    jobs.delete();
    for (int rows = 1; rows <= 6; rows++) begin
      jobs.push_back(make_short_job(index, FMT_FP8, 1'b1, rows));
      index++;
    end
    for (int rows = 2; rows <= 3; rows++) begin
      jobs.push_back(make_short_job(index, FMT_BF16, 1'b0, rows));
      index++;
      jobs.push_back(make_short_job(index, FMT_BF16, 1'b1, rows));
      index++;
    end
    fork
      drive_inputs(jobs);
      check_jobs(jobs);
    join
    foreach (jobs[i]) begin
      int unsigned rows;
      real page_floor;
      bit free_change;
      rows = int'(jobs[i].last[0]) - int'(jobs[i].first[0]) + 1;
      page_floor = real'(rows * jobs[i].passes * jobs[i].reads + 1);
      free_change = (jobs[i].fmt == FMT_BF16) ? (rows >= 3) : (rows >= 5);
      $display("%s d = %0d G = 8, pages of %0d rows: %0.2f cycles a page (floor %0.0f)",
               (jobs[i].fmt == FMT_BF16) ? "BF16" : "FP8", jobs[i].dim, rows, job_page_cycles[i],
               page_floor);
      if (free_change && (job_page_cycles[i] > page_floor))
        fail($sformatf(
             "%0.2f cycles a page of %0d rows, above %0.0f", job_page_cycles[i], rows, page_floor));
    end

    $display("query beats taken for the next job while a job ran: %0d", early_query_beats);
    if (early_query_beats == 0) fail("no query beat of a later job arrived during a job");
    $display("total: transfers %0d, scores %0d, errors %0d", transfers_checked, scores_checked,
             errors);
    if (errors != 0) $fatal(1, "score unit test FAILED with %0d errors", errors);
    $display("score unit test PASSED");
    $finish;
  end

endmodule
