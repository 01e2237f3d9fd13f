module tb_softmax;
  import rpa_pkg::*;

  localparam int unsigned ProbBits = $bits(prob_t);
  localparam int unsigned ModelProbBits = ProbBits - 1;  // zero, nexp, sig
  localparam int unsigned ModelVectorBits = PageTokens * ModelProbBits;
  localparam int unsigned ScoreBits = $bits(score_t);
  localparam int unsigned ScoreVectorBits = PageTokens * ScoreBits;

  // REFERENCE MODEL
  import "DPI-C" function void rpa_dpi_softmax_page(
    inout bit empty,
    inout bit poison,
    inout int runmax,
    inout int unsigned sum,
    input bit [ScoreVectorBits-1:0] scores,
    output bit [ModelVectorBits-1:0] probs,
    output int unsigned shift,
    output bit fresh
  );
  import "DPI-C" function longint softmax_tb_fixed(input real value);
  import "DPI-C" function int unsigned softmax_tb_exp2_entry(input int unsigned index);

  localparam int unsigned CycleLimit = 3000000;
  localparam int unsigned ReportLimit = 20;
  localparam int unsigned RandomJobs = 120;
  localparam int unsigned RatePages = 40;

  // SCORE RANGE
  localparam longint One = longint'(1) << ScoreFracBits;
  localparam longint ValueMax = (longint'(1) << (ScoreWidth - 1)) - 1;
  localparam longint ValueMin = -(longint'(1) << (ScoreWidth - 1));
  localparam int unsigned RemainderBits = 18;
  localparam longint RemainderMax = (longint'(1) << RemainderBits) - 1;
  localparam int Cutoff = 254;
  localparam score_t ScorePoison = '{poison: 1'b1, neg_inf: 1'b0, value: '0};

  // Two probabilities a cycle at FP8 with d = 64, measured from the first to
  // the last tile write of the job.
  localparam real PairRateMin = 1.9;

  // Cycles from the last score of a page to its tile hand-off when nothing
  // stalls. The reader starts the page's last head pair within 3 cycles,
  // issues 16 tokens, and the read and the exponential take 10 more.
  localparam int unsigned LatencyBound = 32;

  // The probability step reaches 2^24 - 1 only at f = 2^24 - 1, and the
  // clamp there never acts, so coverage asks for that significand.
  localparam int unsigned TopProbSig = (1 << ProbSigWidth) - 1;

  typedef enum int unsigned {
    PATTERN_RANDOM,
    PATTERN_RISING,
    PATTERN_FALLING,
    PATTERN_OUTLIER,
    PATTERN_SPECIAL,
    PATTERN_EXTREME,
    PATTERN_BOUNDARY,
    PATTERN_TINY,
    PATTERN_NEAR_INTEGER,
    PATTERN_MASKED,
    PATTERN_LIMITS,
    PATTERN_FRACTION,
    PATTERN_NEGATIVE,
    PATTERN_CLIMB,
    PATTERN_DEAD,
    PATTERN_COUNT
  } pattern_e;

  typedef enum int unsigned {
    READY_FAST,
    READY_RANDOM,
    READY_SLOW
  } ready_mode_e;

  typedef struct {
    mark_e mark;
    tag_t tag;
    head_t head;
    row_t token;
    row_t row_first;
    row_t row_last;
    logic pair;
    logic last;
    score_t score0;
    score_t score1;
    int gap;
    int job;
  } transfer_t;

  class job_c;
    int index;
    tag_t tag;
    int unsigned heads;
    fmt_e fmt;
    bit dim128;
    bit pairs;  // two heads of one token a transfer
    mark_e mark;
    int unsigned pages;
    bit partial;
    bit gaps;
    int rate_lane;  // -1, or 0 for d = 64 and 1 for d = 128
    ready_mode_e tile_mode;
    ready_mode_e state_mode;
    int row_first[$];
    int row_last[$];
    score_t scores[$];  // (page * NumHeads + head) * PageTokens + token
    bit [ProbBits-1:0] probs[$];
    int unsigned shift[$];  // page * NumHeads + head
    bit fresh[$];
    bit final_empty[NumHeads];
    bit final_poison[NumHeads];
    int final_runmax[NumHeads];
    int unsigned final_sum[NumHeads];
  endclass

  logic clk;
  logic rst_n;
  longint unsigned cycle;
  int errors;

  rpa_cjob_if compute_job ();
  rpa_score_if scores ();
  rpa_ptile_if prob_tiles ();
  rpa_head_if head_state ();

  rpa_softmax u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .compute_job(compute_job),
      .scores     (scores),
      .prob_tiles (prob_tiles),
      .head_state (head_state)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
    if (cycle > longint'(CycleLimit)) $fatal(1, "WATCHDOG: no completion after %0d cycles", cycle);
  end

  function automatic void fail(input string message);
    errors++;
    if (errors <= ReportLimit) $display("[%0d] ERROR %s", cycle, message);
  endfunction

  // SCORE PATTERNS
  function automatic real uniform(input real low, input real high);
    return low + (high - low) * (real'($urandom) / 4294967296.0);
  endfunction

  function automatic score_t score_at(input longint value);
    if (value > ValueMax) value = ValueMax;
    if (value < ValueMin) value = ValueMin;
    return '{poison: 1'b0, neg_inf: 1'b0, value: score_value_t'(value)};
  endfunction

  function automatic score_t score_in(input int whole, input longint fraction);
    return score_at(longint'(whole) * One + fraction);
  endfunction

  function automatic score_t score_of(input real value);
    return score_at(softmax_tb_fixed(value));
  endfunction

  function automatic bit is_finite(input score_t score);
    return !score.poison && !score.neg_inf;
  endfunction

  function automatic longint random_below(input longint limit);
    return longint'({$urandom, $urandom} >> 1) % limit;
  endfunction

  function automatic score_t special_score();
    return ($urandom_range(3) == 0) ? ScoreNegInf : ScorePoison;
  endfunction

  function automatic score_t tiny_score();
    case ($urandom_range(
        5
    ))
      0: return ScoreZero;
      1: return score_at(longint'($urandom_range(3)) - 2);
      2: return score_at(random_below(2 * One + 1) - One);
      3: return score_of(uniform(-1.0, 1.0) * (2.0 ** -$urandom_range(30)));
      4: return score_of(uniform(-0.99, 0.99));
      default: return score_at(-longint'($urandom_range(3)));
    endcase
  endfunction

  function automatic score_t near_integer_score();
    longint whole;
    whole = longint'($urandom_range(200)) - 100;
    if ($urandom_range(5) == 0) whole = ($urandom_range(1) == 0) ? 32767 : -32768;
    if ($urandom_range(9) == 0) whole = ($urandom_range(1) == 0) ? 65535 : -65536;
    case ($urandom_range(
        4
    ))
      0: return score_at(whole * One);
      1: return score_at(whole * One + (One >> $urandom_range(24, 1)));
      2: return score_at(whole * One - (One >> $urandom_range(24, 1)));
      3: return score_at(whole * One + One / 2);
      default: return score_at(whole * One - 1);
    endcase
  endfunction

  // Fractions at the edges of the table index and the remainder
  function automatic longint fraction_of_interest();
    case ($urandom_range(
        7
    ))
      0: return 0;
      1: return One - 1;
      2: return (longint'($urandom_range(63)) << RemainderBits) | RemainderMax;
      3: return (longint'(63) << RemainderBits) | random_below(RemainderMax + 1);
      4: return longint'($urandom_range(63)) << RemainderBits;
      5: return longint'($urandom_range(4, 1));
      6: return One - 1 - longint'($urandom_range(7));
      default: return random_below(One);
    endcase
  endfunction

  // Integer part of a page's anchor score. The anchor is placed on the first
  // attended row and every other score of the page stays below it, so the
  // page's m' equals this value.
  function automatic int anchor_whole(input bit empty, input int runmax, input real base);
    int whole;
    whole = runmax;
    if (empty) whole = int'(base);
    else if ($urandom_range(3) == 0) whole += int'($urandom_range(3, 1));
    if (whole > 32767) whole = 32767;
    if (whole < -32768) whole = -32768;
    return whole;
  endfunction

  // COVERAGE
  int cover_shift;
  int cover_shift_limit;
  int cover_late_fresh;
  int cover_cutoff;
  int cover_top_prob;
  int cover_deepest;
  int cover_poison;
  int cover_runmax_limit;
  int cover_rows_outside;
  int cover_unattended_inside;
  int cover_single_last_head;
  int cover_backpressure;
  int cover_bank_wait;
  int cover_pair_wait;
  int cover_score_top;
  int cover_score_bottom;
  int cover_clamped;
  int cover_cut_exact;
  int cover_cut_below;
  int cover_fraction_zero;
  int cover_fraction_full;
  int cover_remainder_full;
  int cover_index_top;
  int cover_negative_max;
  int cover_max_step;
  int cover_max_run;
  int cover_masked_page;
  int cover_poison_page;

  // Offsets X = (s - m') * 2^24 of one page, from the scores and the
  // running maximum m' after the page.
  function automatic void cover_page(input bit [ScoreVectorBits-1:0] page_scores, input int first,
                                     input int last, input bit was_empty, input int page_runmax);
    bit live;
    bit all_poison;
    longint page_max;
    longint run_max;
    int run;
    live = 1'b0;
    all_poison = 1'b1;
    page_max = 0;
    run_max = 0;
    run = 0;
    for (int token = first; token <= last; token++) begin
      score_t score;
      score = page_scores[ScoreBits*token+:ScoreBits];
      if (!score.poison) all_poison = 1'b0;
      if (is_finite(score)) begin
        longint value;
        longint offset;
        longint fraction;
        value  = longint'(score.value);
        offset = value - longint'(page_runmax) * One;
        if (offset > 0) begin
          cover_clamped++;
          offset = 0;
        end
        fraction = offset & (One - 1);
        if (value == ValueMax) cover_score_top++;
        if (value == ValueMin) cover_score_bottom++;
        if (offset == -longint'(Cutoff) * One) cover_cut_exact++;
        if (offset == -longint'(Cutoff) * One - 1) cover_cut_below++;
        if (offset >= -longint'(Cutoff) * One) begin
          if (offset < 0 && fraction == 0) cover_fraction_zero++;
          if (fraction == One - 1) cover_fraction_full++;
          if ((fraction & RemainderMax) == RemainderMax && fraction >> RemainderBits != 63)
            cover_remainder_full++;
          if (fraction >> RemainderBits == 63 && (fraction & RemainderMax) != RemainderMax)
            cover_index_top++;
        end
        if (!live || value > run_max) begin
          run_max = value;
          run++;
          if (run == 8) cover_max_run++;
        end else begin
          run = 0;
        end
        page_max = live ? ((value > page_max) ? value : page_max) : value;
        live = 1'b1;
      end
    end
    if (live && page_max < 0 && page_max % One != 0) cover_negative_max++;
    if (live && (page_max & (One - 1)) == 1) cover_max_step++;
    if (!live && !was_empty && !all_poison) cover_masked_page++;
    if (all_poison) cover_poison_page++;
  endfunction

  // Builds a job and its expected results from the reference model, page by page.
  function automatic job_c build_job(input int index, input int unsigned heads, input fmt_e fmt,
                                     input bit dim128, input int unsigned pages, input mark_e mark,
                                     input int forced_pattern, input bit full_rows = 1'b0);
    job_c job;
    bit empty[NumHeads];
    bit poison[NumHeads];
    int runmax[NumHeads];
    int unsigned sum[NumHeads];
    pattern_e pattern[NumHeads];
    real base[NumHeads];
    real step[NumHeads];
    real spread[NumHeads];

    job = new;
    job.index = index;
    job.tag = tag_t'(index);
    job.heads = heads;
    job.fmt = fmt;
    job.dim128 = dim128;
    job.pairs = fmt == FMT_FP8 && !dim128;
    job.pages = pages;
    job.mark = mark;
    job.partial = 1'b0;
    job.gaps = ($urandom_range(2) == 0);
    job.rate_lane = -1;
    job.tile_mode = ready_mode_e'($urandom_range(2));
    job.state_mode = ready_mode_e'($urandom_range(2));
    if (job.pairs && heads % 2 == 1 && heads > 1) cover_single_last_head++;

    for (int head = 0; head < NumHeads; head++) begin
      empty[head] = 1'b1;
      poison[head] = 1'b0;
      runmax[head] = 0;
      sum[head] = 0;
      pattern[head] = (forced_pattern >= 0) ? pattern_e'(forced_pattern)
          : pattern_e'($urandom_range(PATTERN_COUNT - 1));
      base[head] = uniform(-300.0, 300.0);
      if ($urandom_range(9) == 0) base[head] = uniform(-33000.0, 33000.0);
      step[head] = uniform(0.25, 60.0);
      case ($urandom_range(
          3
      ))
        0: spread[head] = 1.0;
        1: spread[head] = 12.0;
        2: spread[head] = 150.0;
        default: spread[head] = 800.0;
      endcase
    end

    for (int page = 0; page < pages; page++) begin
      int first;
      int last;
      first = 0;
      last  = PageTokens - 1;
      case (full_rows ? 15 : $urandom_range(
          15
      ))
        0: begin
          first = $urandom_range(PageTokens - 1);
          last  = $urandom_range(PageTokens - 1, first);
        end
        1: first = $urandom_range(PageTokens - 1);
        2: last = $urandom_range(PageTokens - 1);
        default: ;
      endcase
      if (first != 0 || last != PageTokens - 1) cover_rows_outside++;
      job.row_first.push_back(first);
      job.row_last.push_back(last);

      for (int head = 0; head < NumHeads; head++) begin
        bit [ScoreVectorBits-1:0] page_scores;
        bit [ModelVectorBits-1:0] page_probs;
        int unsigned page_shift;
        bit page_fresh;
        bit was_empty;
        int outlier;
        int anchor;
        int mode;
        longint climb_start;
        longint climb_step;
        outlier = ($urandom_range(1) == 0) ? $urandom_range(PageTokens - 1) : -1;
        anchor = anchor_whole(empty[head], runmax[head], base[head]);
        mode = $urandom_range(7);
        climb_start = softmax_tb_fixed(base[head] + page * step[head]);
        case ($urandom_range(
            4
        ))
          0: climb_step = 1;
          1: climb_step = One;
          2: climb_step = 3 * One / 8;
          3: climb_step = 40 * One;
          default: climb_step = 0;
        endcase
        was_empty = empty[head];

        for (int token = 0; token < PageTokens; token++) begin
          score_t score;
          real noise;
          longint cut;
          noise = uniform(-1.0, 1.0);
          cut   = longint'(anchor) * One - longint'(Cutoff) * One;
          case (pattern[head])
            PATTERN_RISING: score = score_of(base[head] + page * step[head] + 3.0 * noise);
            PATTERN_FALLING: score = score_of(base[head] - page * step[head] + 3.0 * noise);
            PATTERN_OUTLIER: begin
              score = score_of(base[head] + 2.0 * noise);
              if (token == outlier) score = score_of(base[head] + 200.0);
            end
            PATTERN_SPECIAL: begin
              score = score_of(base[head] + spread[head] * noise);
              if ($urandom_range(15) == 0) score = special_score();
            end
            PATTERN_EXTREME: begin
              score = score_of(uniform(-1.0e5, 1.0e5));
              if ($urandom_range(3) == 0) score = score_of(uniform(-1.0e6, 1.0e6));
            end
            PATTERN_BOUNDARY: begin
              if (token == first) score = score_at(longint'(anchor) * One);
              else if (mode < 2) score = score_at(cut);
              else if (mode < 4) score = score_at(cut - 1);
              else score = score_at(cut - 3 * One + random_below(6 * One + 1));
            end
            PATTERN_TINY: score = tiny_score();
            PATTERN_NEAR_INTEGER: score = near_integer_score();
            PATTERN_MASKED: score = ($urandom_range(3) == 0) ? score_of(base[head]) : ScoreNegInf;
            PATTERN_LIMITS: begin
              case (mode)
                0, 1, 2: begin
                  case ($urandom_range(
                      3
                  ))
                    0: score = score_at(ValueMax);
                    1: score = score_at(ValueMax - random_below(longint'(1) << 32));
                    2: score = score_at(longint'(32767) * One + random_below(One) - One / 2);
                    default:
                    score = score_in(32767 - int'($urandom_range(300)), fraction_of_interest());
                  endcase
                end
                3, 4, 5: begin
                  case ($urandom_range(
                      2
                  ))
                    0: score = score_at(ValueMin);
                    1: score = score_at(ValueMin + longint'($urandom_range(1000)));
                    default:
                    score = score_in(-32768 - int'($urandom_range(300)), fraction_of_interest());
                  endcase
                end
                6: score = ($urandom_range(1) == 0) ? score_at(ValueMax) : score_at(ValueMin);
                default: score = score_of(base[head] + spread[head] * noise);
              endcase
            end
            PATTERN_FRACTION: begin
              // From mode 4 the anchor lies just below its integer, so that
              // ceil(Mp) rounds up from the fractions of interest.
              if (token == first && mode < 4) score = score_in(anchor, 0);
              else if (token == first) score = score_in(anchor - 1, fraction_of_interest() | 1);
              else
                score = score_in(
                    anchor - int'($urandom_range(Cutoff + 1, 1)), fraction_of_interest()
                );
            end
            PATTERN_NEGATIVE: begin
              case (mode)
                0, 1: score = score_at(-random_below(One - 1) - 1);
                2, 3: score = score_in(-int'($urandom_range(40, 1)), fraction_of_interest());
                4, 5, 6: score = score_of(-uniform(1.0e-6, 300.0));
                default: score = score_of(-uniform(33000.0, 73000.0));
              endcase
            end
            PATTERN_CLIMB: score = score_at(climb_start + longint'(token) * climb_step);
            PATTERN_DEAD: begin
              case (mode)
                0, 1: score = ScoreNegInf;
                2: score = ScorePoison;
                3: score = special_score();
                default: score = score_of(base[head] + spread[head] * noise);
              endcase
            end
            default: score = score_of(base[head] + spread[head] * noise);
          endcase
          // Rows outside the attended range are not sent, so the model sees
          // minus infinity there.
          if (token < first || token > last || head >= int'(heads)) score = ScoreNegInf;
          page_scores[ScoreBits*token+:ScoreBits] = score;
          job.scores.push_back(score);
        end

        if (head < int'(heads)) begin
          rpa_dpi_softmax_page(empty[head], poison[head], runmax[head], sum[head], page_scores,
                               page_probs, page_shift, page_fresh);
          if (page_shift == ShiftMax) cover_shift_limit++;
          else if (page_shift != 0) cover_shift++;
          if (page_fresh && page > 0) cover_late_fresh++;
          if (runmax[head] == 32767 || runmax[head] == -32768) cover_runmax_limit++;
          cover_page(page_scores, first, last, was_empty, runmax[head]);
        end else begin
          page_probs = '0;
          for (int token = 0; token < PageTokens; token++) begin
            page_probs[ModelProbBits*token+ModelProbBits-1] = 1'b1;
          end
          page_shift = 0;
          page_fresh = 1'b0;
        end

        // The attended bit follows the score after the poison step: set for
        // every finite score, clear for masked rows and special values.
        for (int token = 0; token < PageTokens; token++) begin
          score_t score;
          bit [ModelProbBits-1:0] model;
          bit attended;
          score = page_scores[ScoreBits*token+:ScoreBits];
          model = page_probs[ModelProbBits*token+:ModelProbBits];
          attended = is_finite(score);
          job.probs.push_back({attended, model});
          if (head < int'(heads)) begin
            if (attended && model[ModelProbBits-1]) cover_cutoff++;
            if (!attended && token >= first && token <= last) cover_unattended_inside++;
            if (!model[ModelProbBits-1] && model[ProbSigWidth-1:0] >= ProbSigWidth'(TopProbSig))
              cover_top_prob++;
            if (!model[ModelProbBits-1] && model[ModelProbBits-2-:ProbExpWidth] == ProbExpWidth'(Cutoff))
              cover_deepest++;
          end
        end
        job.shift.push_back(page_shift);
        job.fresh.push_back(page_fresh);
      end
    end

    for (int head = 0; head < NumHeads; head++) begin
      job.final_empty[head]  = (head >= int'(heads)) || empty[head];
      job.final_poison[head] = (head < int'(heads)) && poison[head];
      if (job.final_poison[head] && mark == MARK_END) cover_poison++;
      job.final_runmax[head] = runmax[head];
      job.final_sum[head] = sum[head];
    end
    return job;
  endfunction

  // JOB LIST
  job_c jobs[$];
  transfer_t transfers[$];

  // Page, head, token order over the attended rows, with heads h and h + 1 of
  // one token together at FP8 with d = 64. A partial page before an ABORT
  // stops part way.
  function automatic void add_transfers(input job_c job);
    int pages_sent;
    int step;
    step = job.pairs ? 2 : 1;
    pages_sent = job.pages + (job.partial ? 1 : 0);
    for (int page = 0; page < pages_sent; page++) begin
      int first;
      int last;
      int total;
      int cut;
      int sent;
      if (page < int'(job.pages)) begin
        first = job.row_first[page];
        last  = job.row_last[page];
      end else begin
        first = $urandom_range(PageTokens - 2);
        last  = $urandom_range(PageTokens - 1, first + 1);
      end
      total = (last - first + 1) * ((int'(job.heads) + step - 1) / step);
      cut   = (page < int'(job.pages)) ? total : $urandom_range(total - 1, 1);
      sent  = 0;
      for (int head = 0; head < int'(job.heads) && sent < cut; head += step) begin
        for (int token = first; token <= last && sent < cut; token++) begin
          transfer_t item;
          int slot;
          slot = (page * NumHeads + head) * PageTokens + token;
          item.mark = MARK_DATA;
          item.tag = job.tag;
          item.head = head_t'(head);
          item.token = row_t'(token);
          item.row_first = row_t'(first);
          item.row_last = row_t'(last);
          item.pair = job.pairs && (head + 1 < int'(job.heads));
          item.last = (token == last) && (head + step >= int'(job.heads));
          if (page < int'(job.pages)) begin
            item.score0 = job.scores[slot];
            item.score1 = item.pair ? job.scores[slot+PageTokens] : score_t'({$urandom, $urandom});
          end else begin
            item.score0 = score_of(uniform(-50.0, 50.0));
            item.score1 = special_score();
          end
          item.gap = (job.gaps && $urandom_range(3) == 0) ? $urandom_range(5, 1) : 0;
          item.job = job.index;
          transfers.push_back(item);
          sent++;
        end
      end
    end
    begin
      transfer_t marker;
      marker.mark = job.mark;
      marker.tag = job.tag;
      marker.head = head_t'($urandom);
      marker.token = row_t'($urandom);
      marker.row_first = row_t'($urandom);
      marker.row_last = row_t'($urandom);
      marker.pair = 1'($urandom);
      marker.last = 1'($urandom);
      marker.score0 = score_t'({$urandom, $urandom});
      marker.score1 = score_t'({$urandom, $urandom});
      marker.gap = job.gaps ? $urandom_range(3) : 0;
      marker.job = job.index;
      transfers.push_back(marker);
    end
  endfunction

  function automatic void add_job(input job_c job);
    jobs.push_back(job);
    add_transfers(job);
  endfunction

  function automatic fmt_e geometry_fmt(input int geometry);
    return (geometry / 2 == 0) ? FMT_FP8 : FMT_BF16;
  endfunction

  initial begin
    job_c job;

    // Every head count in every geometry, one pattern at a time
    for (int heads = 1; heads <= NumHeads; heads++) begin
      for (int geometry = 0; geometry < 4; geometry++) begin
        job = build_job(
            jobs.size(),
            heads,
            geometry_fmt(
                geometry
            ),
            geometry[0],
            $urandom_range(
                6, 2
            ),
            MARK_END,
            (heads * 4 + geometry) % PATTERN_COUNT
        );
        add_job(job);
      end
    end

    // Patterns that need many pages to show their effect
    for (int pattern = 0; pattern < PATTERN_COUNT; pattern++) begin
      job = build_job(
          jobs.size(),
          $urandom_range(
              NumHeads, 1
          ),
          fmt_e'($urandom_range(
              1
          )),
          1'($urandom),
          12,
          MARK_END,
          pattern
      );
      add_job(job);
    end

    // Empty jobs and aborts, also in the middle of a page
    job = build_job(jobs.size(), 3, FMT_FP8, 1'b0, 0, MARK_END, -1);
    add_job(job);
    job = build_job(jobs.size(), 8, FMT_FP8, 1'b1, 0, MARK_ABORT, -1);
    add_job(job);
    job = build_job(jobs.size(), 5, FMT_FP8, 1'b0, 3, MARK_ABORT, -1);
    add_job(job);
    job = build_job(jobs.size(), 6, FMT_FP8, 1'b0, 2, MARK_ABORT, -1);
    job.partial = 1'b1;
    add_job(job);
    job = build_job(jobs.size(), 7, FMT_BF16, 1'b1, 1, MARK_ABORT, -1);
    job.partial = 1'b1;
    add_job(job);

    // Sustained rate at G = 8 with no backpressure: two scores a cycle at
    // FP8 with d = 64, one at d = 128
    for (int lane = 0; lane < 2; lane++) begin
      job = build_job(jobs.size(), NumHeads, FMT_FP8, lane[0], RatePages, MARK_END, PATTERN_RANDOM,
                      1'b1);
      job.gaps = 1'b0;
      job.rate_lane = lane;
      job.tile_mode = READY_FAST;
      job.state_mode = READY_FAST;
      add_job(job);
    end

    for (int count = 0; count < RandomJobs; count++) begin
      job = build_job(
          jobs.size(),
          $urandom_range(
              NumHeads, 1
          ),
          fmt_e'($urandom_range(
              1
          )),
          1'($urandom),
          $urandom_range(
              10
          ),
          ($urandom_range(
              9
          ) == 0) ? MARK_ABORT : MARK_END,
          -1
      );
      if (job.mark == MARK_ABORT && $urandom_range(1) == 0) job.partial = 1'b1;
      add_job(job);
    end
  end

  // SCORE SOURCE
  // The next job's transfers are offered as soon as the previous marker is
  // taken, while the compute job link may still show the old job.
  int gap_left;
  bit source_loaded;
  int unsigned transfers_taken;

  always @(posedge clk) begin
    if (!rst_n) begin
      scores.valid <= 1'b0;
      source_loaded = 1'b0;
      gap_left = 0;
    end else begin
      if (scores.valid && scores.ready) begin
        void'(transfers.pop_front());
        transfers_taken++;
        source_loaded = 1'b0;
        if (transfers.size() != 0) gap_left = transfers[0].gap;
      end
      if (!source_loaded) begin
        scores.valid <= 1'b0;
        if (gap_left > 0) begin
          gap_left--;
        end else if (transfers.size() != 0) begin
          scores.valid     <= 1'b1;
          scores.mark      <= transfers[0].mark;
          scores.tag       <= transfers[0].tag;
          scores.head      <= transfers[0].head;
          scores.token     <= transfers[0].token;
          scores.row_first <= transfers[0].row_first;
          scores.row_last  <= transfers[0].row_last;
          scores.pair      <= transfers[0].pair;
          scores.last      <= transfers[0].last;
          scores.score0    <= transfers[0].score0;
          scores.score1    <= transfers[0].score1;
          source_loaded = 1'b1;
        end
      end
    end
  end

  // COMPUTE JOB LINK
  int current;
  bit tile_marker_seen;
  bit state_seen;
  bit all_done;

  initial begin
    desc_t desc;
    current = -1;
    all_done = 1'b0;
    compute_job.active = 1'b0;
    compute_job.tag = '0;
    compute_job.desc = '0;
    wait (rst_n);
    wait (jobs.size() != 0);
    for (int index = 0; index < jobs.size(); index++) begin
      repeat ($urandom_range(3, 1)) @(posedge clk);
      desc = '0;
      desc.heads = 4'(jobs[index].heads);
      desc.dim128 = jobs[index].dim128;
      desc.fmt = jobs[index].fmt;
      tile_marker_seen = 1'b0;
      state_seen = 1'b0;
      current = index;
      compute_job.tag <= jobs[index].tag;
      compute_job.desc <= desc;
      compute_job.active <= 1'b1;
      @(posedge clk);
      while (!(tile_marker_seen && state_seen)) @(posedge clk);
      repeat ($urandom_range(4)) @(posedge clk);
      compute_job.active <= 1'b0;
    end
    @(posedge clk);
    all_done = 1'b1;
  end

  // RATE AND LATENCY
  longint unsigned first_take[2];
  longint unsigned last_take[2];
  int unsigned data_taken[2];
  longint unsigned first_write[2];
  longint unsigned last_write[2];
  int unsigned probs_written[2];
  int unsigned rate_pages[2];
  longint unsigned page_end_take[$];
  longint unsigned worst_latency[2];
  longint unsigned last_handoff[2];
  longint unsigned widest_gap[2];

  always @(posedge clk) begin
    if (rst_n && current >= 0 && jobs[current].rate_lane >= 0) begin
      int lane;
      lane = jobs[current].rate_lane;
      if (scores.valid && scores.ready && scores.mark == MARK_DATA) begin
        if (data_taken[lane] == 0) first_take[lane] = cycle;
        last_take[lane] = cycle;
        data_taken[lane]++;
        if (scores.last) page_end_take.push_back(cycle);
      end
      if (prob_tiles.we != '0) begin
        if (probs_written[lane] == 0) first_write[lane] = cycle;
        last_write[lane] = cycle;
        probs_written[lane] += $countones(prob_tiles.we);
      end
      if (prob_tiles.valid && prob_tiles.ready && prob_tiles.mark == MARK_DATA) begin
        longint unsigned latency;
        latency = cycle - page_end_take.pop_front();
        if (latency > worst_latency[lane]) worst_latency[lane] = latency;
        if (rate_pages[lane] >= 2 && cycle - last_handoff[lane] > widest_gap[lane]) begin
          widest_gap[lane] = cycle - last_handoff[lane];
        end
        last_handoff[lane] = cycle;
        rate_pages[lane]++;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && scores.valid && !scores.ready && scores.mark == MARK_DATA && u_dut.job_match) begin
      cover_backpressure++;
      if (!u_dut.u_intake.page_open && u_dut.u_intake.held[u_dut.u_intake.write_bank])
        cover_bank_wait++;
      if (u_dut.u_intake.ends_group && !u_dut.u_intake.group_room) cover_pair_wait++;
    end
  end

  // P TILE SINK
  bit [ProbBits-1:0] tile_memory[2][NumHeads][PageTokens];
  bit tile_written[2][NumHeads][PageTokens];
  bit tile_owned[2];
  int tile_delay;
  int unsigned tile_page;
  int unsigned pages_checked;
  int unsigned probs_checked;

  function automatic int ready_delay(input ready_mode_e mode);
    case (mode)
      READY_FAST: return 0;
      READY_RANDOM: return $urandom_range(6);
      default: return ($urandom_range(1) == 0) ? $urandom_range(4) : $urandom_range(150, 30);
    endcase
  endfunction

  assign prob_tiles.ready = prob_tiles.valid && tile_delay == 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      tile_delay <= 0;
      tile_owned = '{default: 0};
      tile_page  = 0;
      for (int buffer = 0; buffer < 2; buffer++) begin
        for (int head = 0; head < NumHeads; head++) begin
          for (int token = 0; token < PageTokens; token++) tile_written[buffer][head][token] = 1'b0;
        end
      end
    end else begin
      // Two writes of one cycle: heads h and h + 1 of one token, or tokens
      // 2i and 2i + 1 of one head.
      if (prob_tiles.we == 2'b11) begin
        bit heads_of_token;
        bit tokens_of_head;
        heads_of_token = prob_tiles.wtoken[0] == prob_tiles.wtoken[1]
            && int'(prob_tiles.whead[1]) == int'(prob_tiles.whead[0]) + 1;
        tokens_of_head = prob_tiles.whead[0] == prob_tiles.whead[1] && !prob_tiles.wtoken[0][0]
            && int'(prob_tiles.wtoken[1]) == int'(prob_tiles.wtoken[0]) + 1;
        if (!heads_of_token && !tokens_of_head) begin
          fail($sformatf(
               "tile writes (%0d, %0d) and (%0d, %0d) in one cycle",
               prob_tiles.whead[0],
               prob_tiles.wtoken[0],
               prob_tiles.whead[1],
               prob_tiles.wtoken[1]
               ));
        end
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (prob_tiles.we[lane]) begin
          int head;
          int token;
          head  = int'(prob_tiles.whead[lane]);
          token = int'(prob_tiles.wtoken[lane]);
          if (tile_owned[prob_tiles.wbuf])
            fail($sformatf("write into owned buffer %0d", prob_tiles.wbuf));
          if (tile_written[prob_tiles.wbuf][head][token]) begin
            fail($sformatf(
                 "second write of buffer %0d head %0d token %0d", prob_tiles.wbuf, head, token));
          end
          tile_written[prob_tiles.wbuf][head][token] = 1'b1;
          tile_memory[prob_tiles.wbuf][head][token]  = prob_tiles.wprob[lane];
        end
      end

      if (prob_tiles.valid && prob_tiles.mark == MARK_DATA) tile_owned[prob_tiles.buffer] = 1'b1;

      if (prob_tiles.valid && prob_tiles.ready) begin
        job_c job;
        job = jobs[current];
        if (prob_tiles.tag != job.tag) fail("P tile tag");
        if (prob_tiles.mark == MARK_DATA) begin
          int buffer;
          buffer = int'(prob_tiles.buffer);
          if (tile_page >= job.pages) begin
            fail($sformatf("job %0d: extra page item", current));
          end else begin
            for (int head = 0; head < NumHeads; head++) begin
              int slot;
              slot = tile_page * NumHeads + head;
              if (prob_tiles.shift[head] != shift_t'(job.shift[slot])
                  || prob_tiles.fresh[head] != job.fresh[slot]) begin
                fail($sformatf(
                     "job %0d page %0d head %0d: shift %0d fresh %0d, expected %0d %0d",
                     current,
                     tile_page,
                     head,
                     prob_tiles.shift[head],
                     prob_tiles.fresh[head],
                     job.shift[slot],
                     job.fresh[slot]
                     ));
              end
              for (int token = 0; token < PageTokens; token++) begin
                bit [ProbBits-1:0] expected;
                expected = job.probs[slot*PageTokens+token];
                if (head >= int'(job.heads)) begin
                  if (tile_written[buffer][head][token]) fail("write to a head beyond G");
                end else if (!tile_written[buffer][head][token]) begin
                  fail($sformatf(
                       "job %0d page %0d head %0d token %0d: not written",
                       current,
                       tile_page,
                       head,
                       token
                       ));
                end else if (tile_memory[buffer][head][token] != expected) begin
                  fail($sformatf(
                       "job %0d page %0d head %0d token %0d: prob %08h, expected %08h",
                       current,
                       tile_page,
                       head,
                       token,
                       tile_memory[buffer][head][token],
                       expected
                       ));
                end else begin
                  probs_checked++;
                end
                tile_written[buffer][head][token] = 1'b0;
              end
            end
            pages_checked++;
          end
          tile_page++;
          tile_owned[buffer] = 1'b0;
        end else begin
          if (prob_tiles.mark != job.mark) fail($sformatf("job %0d: P tile marker", current));
          if (tile_page != job.pages) begin
            fail($sformatf(
                 "job %0d: %0d pages before the marker, expected %0d", current, tile_page, job.pages
                 ));
          end
          // Writes of an aborted partial page are left in the buffer.
          for (int buffer = 0; buffer < 2; buffer++) begin
            for (int head = 0; head < NumHeads; head++) begin
              for (int token = 0; token < PageTokens; token++) begin
                if (tile_written[buffer][head][token] && !job.partial) begin
                  fail($sformatf("job %0d: write of no page", current));
                end
                tile_written[buffer][head][token] = 1'b0;
              end
            end
          end
          tile_page = 0;
          tile_marker_seen = 1'b1;
        end
        // The delay after a marker belongs to the next job's first tile.
        if (prob_tiles.mark != MARK_DATA && current + 1 < jobs.size()) begin
          tile_delay <= ready_delay(jobs[current+1].tile_mode);
        end else begin
          tile_delay <= ready_delay(job.tile_mode);
        end
      end else if (prob_tiles.valid && tile_delay > 0) begin
        tile_delay <= tile_delay - 1;
      end
    end
  end

  // HEAD STATE SINK
  int state_delay;
  int unsigned heads_checked;

  assign head_state.ready = head_state.valid && state_delay == 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_delay <= 0;
    end else if (head_state.valid && head_state.ready) begin
      job_c job;
      fp32_t [NumHeads-1:0] sums;
      job  = jobs[current];
      sums = head_state.sum;
      if (head_state.tag != job.tag || head_state.mark != job.mark) begin
        fail($sformatf(
             "job %0d: head state mark %0d tag %0d", current, head_state.mark, head_state.tag));
      end
      if (!tile_marker_seen && job.mark == MARK_END && tile_page != job.pages) begin
        fail($sformatf("job %0d: head state before every page", current));
      end
      if (job.mark == MARK_END) begin
        for (int head = 0; head < NumHeads; head++) begin
          if (head_state.empty[head] != job.final_empty[head]
              || head_state.poison[head] != job.final_poison[head]) begin
            fail($sformatf(
                 "job %0d head %0d: empty %0d poison %0d, expected %0d %0d",
                 current,
                 head,
                 head_state.empty[head],
                 head_state.poison[head],
                 job.final_empty[head],
                 job.final_poison[head]
                 ));
          end else if (!job.final_empty[head] && !job.final_poison[head]) begin
            if (int'(head_state.runmax[head]) != job.final_runmax[head]
                || sums[head] != job.final_sum[head]) begin
              fail($sformatf(
                   "job %0d head %0d: runmax %0d sum %08h, expected %0d %08h",
                   current,
                   head,
                   head_state.runmax[head],
                   sums[head],
                   job.final_runmax[head],
                   job.final_sum[head]
                   ));
            end else begin
              heads_checked++;
            end
          end
        end
      end
      state_seen = 1'b1;
      state_delay <= ready_delay(job.state_mode);
    end else if (head_state.valid && state_delay > 0) begin
      state_delay <= state_delay - 1;
    end
  end

  // EXP2 TABLE
  // Every entry is compared directly, since one entry off by one changes
  // only about one probability in 256 that use it.
  logic [5:0] table_index;
  logic [27:0] table_value;
  int unsigned table_checked;

  rpa_exp2_table u_table (
      .index(table_index),
      .value(table_value)
  );

  initial begin
    table_checked = 0;
    for (int index = 0; index < 64; index++) begin
      table_index = 6'(index);
      #1;
      if (32'(table_value) != softmax_tb_exp2_entry(index)) begin
        fail($sformatf(
             "T[%0d] = %0d, expected %0d", index, table_value, softmax_tb_exp2_entry(index)));
      end
      table_checked++;
    end
  end

  // COMPLETION
  function automatic void require_coverage(input string name, input int count);
    $display("coverage %-30s %0d", name, count);
    if (count == 0) fail($sformatf("coverage hole: %s", name));
  endfunction

  initial begin
    errors = 0;
    wait (all_done);
    repeat (10) @(posedge clk);
    if (transfers.size() != 0) fail($sformatf("%0d score transfers never taken", transfers.size()));
    if (prob_tiles.valid || head_state.valid) fail("output valid after the last job");
    $display("jobs %0d, pages %0d, probabilities %0d, final heads %0d", jobs.size(), pages_checked,
             probs_checked, heads_checked);
    for (int lane = 0; lane < 2; lane++) begin
      int unsigned transfers_per_page;
      longint unsigned span;
      longint unsigned write_span;
      real rate;
      transfers_per_page = (lane == 0) ? NumHeads / 2 * PageTokens : NumHeads * PageTokens;
      span = last_take[lane] - first_take[lane] + 1;
      write_span = last_write[lane] - first_write[lane] + 1;
      rate = real'(probs_written[lane]) / real'(write_span);
      $display("FP8, G = 8, d = %0d: %0d transfers in %0d cycles, %0d pages",
               (lane == 0) ? 64 : 128, data_taken[lane], span, rate_pages[lane]);
      $display("  %0d probabilities in %0d cycles (%0.3f a cycle)", probs_written[lane],
               write_span, rate);
      $display("  widest hand-off gap %0d, worst latency from last score to hand-off %0d",
               widest_gap[lane], worst_latency[lane]);
      if (data_taken[lane] != RatePages * transfers_per_page) fail("rate job incomplete");
      if (probs_written[lane] != RatePages * NumHeads * PageTokens)
        fail("rate job probability count");
      if (span != longint'(data_taken[lane])) fail("score intake stalled at G = 8");
      if (widest_gap[lane] > longint'(transfers_per_page))
        fail("page hand-off slower than the score rate");
      if (worst_latency[lane] > longint'(LatencyBound))
        fail($sformatf("page latency %0d above %0d", worst_latency[lane], LatencyBound));
      if (lane == 0 && rate < PairRateMin) fail("below two probabilities a cycle");
    end
    if (pages_checked == 0 || probs_checked == 0 || heads_checked == 0 || table_checked != 64) begin
      fail("nothing was checked");
    end
    require_coverage("shifts 1 to 510", cover_shift);
    require_coverage("shift limit 511", cover_shift_limit);
    require_coverage("fresh after masked pages", cover_late_fresh);
    require_coverage("attended below the cutoff", cover_cutoff);
    require_coverage("largest probabilities", cover_top_prob);
    require_coverage("probabilities at 2^-277", cover_deepest);
    require_coverage("poisoned heads", cover_poison);
    require_coverage("running maximum at its limit", cover_runmax_limit);
    require_coverage("rows outside the range", cover_rows_outside);
    require_coverage("unattended rows inside", cover_unattended_inside);
    require_coverage("single last head of a pair", cover_single_last_head);
    require_coverage("score backpressure cycles", cover_backpressure);
    require_coverage("waits for a page buffer bank", cover_bank_wait);
    require_coverage("waits for the reader", cover_pair_wait);
    require_coverage("scores at 2^16 - 2^-24", cover_score_top);
    require_coverage("scores at -2^16", cover_score_bottom);
    require_coverage("scores above m'", cover_clamped);
    require_coverage("X = -254 * 2^24", cover_cut_exact);
    require_coverage("X = -254 * 2^24 - 1", cover_cut_below);
    require_coverage("f = 0 below m'", cover_fraction_zero);
    require_coverage("f = 2^24 - 1", cover_fraction_full);
    require_coverage("r = 2^18 - 1", cover_remainder_full);
    require_coverage("j = 63", cover_index_top);
    require_coverage("negative page maxima", cover_negative_max);
    require_coverage("maxima 2^-24 above an integer", cover_max_step);
    require_coverage("runs of 8 new maxima", cover_max_run);
    require_coverage("masked pages of a live head", cover_masked_page);
    require_coverage("poisoned pages", cover_poison_page);
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
