// Score unit: scaled base-2 attention scores of every query head against each staged key row.
module rpa_score_unit
  import rpa_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
           rpa_cjob_if.unit    compute_job,
           rpa_beat_if.dst     query_in,
           rpa_page_if.dst     key_pages,
           rpa_stage_if.reader key_stage,
           rpa_score_if.src    scores,
    output logic               row_start
);

  // PIPELINE AND OUTPUT SIZES
  localparam int unsigned ElemWidth = 16;
  localparam int unsigned RowBits = NumLanes * ElemWidth;
  localparam int unsigned NumHalves = 2;
  localparam int unsigned ArrayLatency = 9;
  localparam int unsigned ScoreLatency = ArrayLatency + Fp32MulLatency;
  localparam int unsigned OutDepth = ScoreLatency + 2;
  localparam int unsigned CreditWidth = $clog2(OutDepth + 1);
  localparam int unsigned QueryBeatWidth = $clog2(NumHeads * RowBits / DataWidth + 1);
  localparam int unsigned HeadBeatsLog = $clog2(HeadDimMax * ElemWidth / DataWidth);
  localparam int unsigned HeadCountWidth = HeadWidth + 1;
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);
  localparam row_t LastToken = '1;

  typedef enum logic [1:0] {
    CONST_IDLE,
    CONST_BUSY,
    CONST_READY
  } const_state_e;

  typedef struct packed {
    logic  masked;
    head_t head;
    row_t  token;
    logic  pair;
    logic  last;
  } score_info_t;

  typedef struct packed {
    head_t head;
    row_t  token;
    logic  pair;
    logic  last;
    fp32_t score0;
    fp32_t score1;
  } out_entry_t;

  // JOB FIELDS
  fmt_e fmt;
  logic dim128;
  logic [HeadCountWidth-1:0] heads;
  logic [HeadCountWidth-1:0] steps_per_row;  // array cycles per token row
  logic job_done;
  logic job_live;
  logic job_clear;

  assign fmt = compute_job.desc.fmt;
  assign dim128 = compute_job.desc.dim128;
  assign heads = compute_job.desc.heads;
  assign steps_per_row = dim128 ? heads : (heads + 1'b1) >> 1;
  assign job_live = compute_job.active && !job_done;

  // QUERY LOAD
  logic query_here;
  logic query_beat_take;
  logic query_mark_take;
  logic query_mark_seen;
  logic query_abort;
  logic query_full;
  logic [QueryBeatWidth-1:0] query_beats;
  logic [QueryBeatWidth-1:0] query_total;

  assign query_total = QueryBeatWidth'(heads) << (dim128 ? HeadBeatsLog : HeadBeatsLog - 1);
  assign query_full = (query_beats == query_total);
  assign query_here = job_live && query_in.valid && (query_in.tag == compute_job.tag);
  assign query_beat_take = query_here && (query_in.mark == MARK_DATA) && !query_full;
  assign query_mark_take = query_here && (query_in.mark != MARK_DATA) && !query_mark_seen;
  assign query_in.ready = query_beat_take || query_mark_take;

  always_ff @(posedge clk) begin
    if (!rst_n || job_clear) begin
      query_beats     <= '0;
      query_mark_seen <= 1'b0;
      query_abort     <= 1'b0;
    end else begin
      if (query_beat_take) query_beats <= query_beats + 1'b1;
      if (query_mark_take) begin
        query_mark_seen <= 1'b1;
        query_abort     <= (query_in.mark == MARK_ABORT);
      end
    end
  end

  head_t query_read_row;
  logic [RowBits-1:0] query_row;

  rpa_score_query_rf u_query_rf (
      .clk       (clk),
      .write_en  (query_beat_take),
      .write_beat(query_beats[QueryBeatWidth-2:0]),
      .write_data(query_in.data),
      .read_row  (query_read_row),
      .read_data (query_row)
  );

  // JOB CONSTANT
  // C = mul(K_SCALE, c_d) goes through the score0 multiplier before the first
  // row issues, which saves a multiplier of its own.
  const_state_e const_state;
  logic const_inject;
  logic [Fp32MulLatency-1:0] const_pending;
  logic const_capture;
  fp32_t job_constant;

  assign const_inject = job_live && (const_state == CONST_IDLE);

  always_ff @(posedge clk) begin
    if (!rst_n || job_clear) begin
      const_state   <= CONST_IDLE;
      const_pending <= '0;
    end else begin
      const_pending <= {const_pending[Fp32MulLatency-2:0], const_inject};
      if (const_inject) const_state <= CONST_BUSY;
      if (const_capture) const_state <= CONST_READY;
    end
  end

  // K ROWS
  logic key_mark_seen;
  logic key_abort;
  logic fetch_idle;
  logic row_valid;
  row_t row_token;
  logic row_masked;
  logic row_pop;
  logic [RowBits-1:0] key_row;

  rpa_score_fetch u_fetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_live     (job_live),
      .job_tag      (compute_job.tag),
      .fmt          (fmt),
      .dim128       (dim128),
      .compute_ready(query_full && (const_state == CONST_READY)),
      .discard      (query_abort),
      .job_clear    (job_clear),
      .key_pages    (key_pages),
      .key_stage    (key_stage),
      .marker_seen  (key_mark_seen),
      .marker_abort (key_abort),
      .idle         (fetch_idle),
      .row_valid    (row_valid),
      .row_token    (row_token),
      .row_masked   (row_masked),
      .row_pop      (row_pop),
      .row_data     (key_row)
  );

  // ROW SEQUENCER
  // One issue is one array cycle, with one head at d = 128 or heads 2c and
  // 2c + 1 at d = 64. An issue takes a credit for its output queue entry, which
  // lets the array run without stalls.
  head_t step;
  logic last_step;
  logic issue;
  logic [CreditWidth-1:0] credits_used;
  logic out_pop;
  score_info_t issue_info;

  assign last_step = (HeadCountWidth'(step) == steps_per_row - 1'b1);
  assign issue = row_valid && (credits_used < CreditWidth'(OutDepth));
  assign row_pop = issue && last_step;
  assign query_read_row = step;

  assign issue_info.masked = row_masked;
  assign issue_info.head = dim128 ? step : {step[1:0], 1'b0};
  assign issue_info.token = row_token;
  assign issue_info.pair = !dim128 && ({step, 1'b1} < heads);
  assign issue_info.last = (row_token == LastToken) && last_step;

  always_ff @(posedge clk) begin
    if (!rst_n || job_clear) begin
      step <= '0;
    end else if (issue) begin
      step <= last_step ? '0 : step + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credits_used <= '0;
    end else begin
      credits_used <= credits_used + CreditWidth'(issue) - CreditWidth'(out_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_start <= 1'b0;
    end else begin
      row_start <= issue && !row_masked;
    end
  end

  // SCORE ARRAY
  fp32_t [NumHalves-1:0] raw_score;
  logic [ArrayLatency-1:0] array_valid;
  score_info_t info_delay[ScoreLatency];

  rpa_score_array u_array (
      .clk      (clk),
      .fmt      (fmt),
      .dim128   (dim128),
      .query_row(query_row),
      .key_row  (key_row),
      .raw_score(raw_score)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      array_valid <= '0;
    end else begin
      array_valid <= {array_valid[ArrayLatency-2:0], issue};
    end
  end

  always_ff @(posedge clk) begin
    info_delay[0] <= issue_info;
    for (int stage = 1; stage < ScoreLatency; stage++) begin
      info_delay[stage] <= info_delay[stage-1];
    end
  end

  // SCALING
  logic raw_valid;
  fp32_t [NumHalves-1:0] mul_a;
  fp32_t [NumHalves-1:0] mul_b;
  logic [NumHalves-1:0] mul_in_valid;
  logic [NumHalves-1:0] mul_out_valid;
  fp32_t [NumHalves-1:0] scaled;

  assign raw_valid = array_valid[ArrayLatency-1];
  assign mul_a[0] = const_inject ? compute_job.desc.k_scale : raw_score[0];
  assign mul_b[0] = const_inject ? (dim128 ? Log2eOverSqrt128 : Log2eOverSqrt64) : job_constant;
  assign mul_in_valid[0] = raw_valid || const_inject;
  assign mul_a[1] = raw_score[1];
  assign mul_b[1] = job_constant;
  assign mul_in_valid[1] = raw_valid;

  for (genvar half = 0; half < NumHalves; half++) begin : g_scale
    rpa_fp32_mul u_mul (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (mul_in_valid[half]),
        .a        (mul_a[half]),
        .b        (mul_b[half]),
        .out_valid(mul_out_valid[half]),
        .result   (scaled[half])
    );
  end

  assign const_capture = const_pending[Fp32MulLatency-1] && mul_out_valid[0];

  always_ff @(posedge clk) begin
    if (const_capture) job_constant <= scaled[0];
  end

  // OUTPUT QUEUE
  score_info_t out_info;
  out_entry_t push_entry;
  out_entry_t head_entry;
  logic out_valid;

  // Credits reserve an entry for every issue. The ready output is left to the
  // bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic out_in_ready;
  logic [OutCountWidth-1:0] out_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign out_info = info_delay[ScoreLatency-1];
  assign push_entry.head = out_info.head;
  assign push_entry.token = out_info.token;
  assign push_entry.pair = out_info.pair;
  assign push_entry.last = out_info.last;
  assign push_entry.score0 = out_info.masked ? Fp32NegInf : scaled[0];
  assign push_entry.score1 = out_info.masked ? Fp32NegInf : scaled[1];

  rpa_fifo #(
      .Depth(OutDepth),
      .Width($bits(out_entry_t))
  ) u_out_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mul_out_valid[1]),
      .in_ready (out_in_ready),
      .in_data  (push_entry),
      .out_valid(out_valid),
      .out_ready(scores.ready),
      .out_data (head_entry),
      .count    (out_count)
  );

  assign out_pop = out_valid && scores.ready;

  // JOB END
  // The marker leaves once both input markers are in and every score of the job is out.
  logic marker_ready;
  logic marker_sent;

  assign marker_ready = job_live && query_mark_seen && key_mark_seen && fetch_idle && !row_valid
      && (credits_used == '0);
  assign marker_sent = marker_ready && scores.ready;
  assign job_clear = marker_sent || !compute_job.active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_done <= 1'b0;
    end else if (!compute_job.active) begin
      job_done <= 1'b0;
    end else if (marker_sent) begin
      job_done <= 1'b1;
    end
  end

  // SCORE STREAM
  always_comb begin
    scores.valid = out_valid || marker_ready;
    scores.tag   = compute_job.tag;
    if (out_valid) begin
      scores.mark   = MARK_DATA;
      scores.head   = head_entry.head;
      scores.token  = head_entry.token;
      scores.pair   = head_entry.pair;
      scores.last   = head_entry.last;
      scores.score0 = head_entry.score0;
      scores.score1 = head_entry.score1;
    end else begin
      scores.mark   = (query_abort || key_abort) ? MARK_ABORT : MARK_END;
      scores.head   = '0;
      scores.token  = '0;
      scores.pair   = 1'b0;
      scores.last   = 1'b0;
      scores.score0 = Fp32PosZero;
      scores.score1 = Fp32PosZero;
    end
  end

endmodule
