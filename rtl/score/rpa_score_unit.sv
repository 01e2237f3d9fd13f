// Score unit: scaled base-2 attention scores of every query head against each staged key row.
module rpa_score_unit
  import rpa_pkg::*;
#(
    // At fewer lanes the unit scores head dimensions Lanes and Lanes / 2 in place of 128 and 64.
    parameter int unsigned Lanes = NumLanes
) (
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
  localparam int unsigned MinLanes = 32;
  localparam int unsigned ElemWidth = 16;
  localparam int unsigned FieldWidth = 8;
  localparam int unsigned QueryBits = Lanes * ElemWidth;
  localparam int unsigned NumHalves = 2;
  localparam int unsigned OutDepth = 32;  // above the issue-to-output latency of 14 cycles
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);

  // SUM AND SCALE WIDTHS
  localparam int unsigned SumFrac = 15;
  localparam int unsigned SumWidth = 39;
  localparam int unsigned LaneExpWidth = 10;
  localparam int unsigned ConstWidth = 32;
  localparam int unsigned ShiftBaseWidth = 10;
  localparam int unsigned KSigWidth = rpa_fp32_pkg::Fp32SigBits;

  typedef logic signed [ShiftBaseWidth-1:0] shift_base_t;

  // SCALE CONSTANTS
  // A head dimension below 64 takes the significand of 4 d and one more in
  // the exponent, because 1 / sqrt(d) doubles with every factor of four.
  function automatic logic [ConstWidth-1:0] scale_sig(input int unsigned dim);
    return ($clog2(HeadDimMax / dim) % 2 == 0) ? ScaleConst128 : ScaleConst64;
  endfunction

  function automatic int scale_exp(input int unsigned dim);
    return ScaleConstExp + int'($clog2(HeadDimMax / dim) / 2);
  endfunction

  localparam logic [ConstWidth-1:0] LongConstant = scale_sig(Lanes);
  localparam logic [ConstWidth-1:0] ShortConstant = scale_sig(Lanes / 2);

  // The score is round(S * C_sig * 2^sh) in steps of 2^-24, with
  // sh = Emax + E_K + exp(c_d) + 24 + 24 - SumFrac, and the scale path takes
  // the right shift ScoreWidth - sh as its base less Emax. E_K is the weight of
  // the LSB of the normalized K_SCALE significand.
  function automatic int shift_origin(input int unsigned dim);
    return int'(ScoreWidth + SumFrac) - int'(KSigWidth + ScoreFracBits) - scale_exp(dim);
  endfunction

  localparam int LongOrigin = shift_origin(Lanes);
  localparam int ShortOrigin = shift_origin(Lanes / 2);

  // C_sig = round(M_K * c_sig / 2^24) comes out of the scale path with Emax 0.
  localparam shift_base_t ConstantShift = shift_base_t'(ScoreWidth + KSigWidth);

  // LANE COUNT
  if ((Lanes < MinLanes) || (Lanes > HeadDimMax) || ((Lanes & (Lanes - 1)) != 0)) begin : g_lanes
    $fatal(
        1, "Lanes = %0d, a power of two from %0d to %0d is required", Lanes, MinLanes, HeadDimMax
    );
  end

  typedef enum logic [1:0] {
    CONST_IDLE,
    CONST_BUSY,
    CONST_READY
  } const_state_e;

  typedef struct packed {
    head_t head;
    row_t  token;
    row_t  row_first;
    row_t  row_last;
    logic  pair;
    logic  last;
  } transfer_t;

  typedef struct packed {
    score_t score1;
    score_t score0;
  } score_pair_t;

  // K_SCALE DECODE
  // A subnormal K_SCALE is normalized like any FP32 operand, so that C_sig
  // keeps its full width.
  rpa_fp32_pkg::fp32_operand_t k_operand;
  shift_base_t shift_base_d;

  assign k_operand = rpa_fp32_pkg::fp32_unpack(compute_job.desc.k_scale);
  assign shift_base_d = shift_base_t'(compute_job.desc.dim128 ? LongOrigin : ShortOrigin)
      - shift_base_t'(k_operand.exponent);

  // JOB FIELDS
  // The fields are registered, and a job starts one cycle after active rises.
  tag_t job_tag;
  fmt_e fmt;
  logic dim128;
  logic [3:0] heads;
  logic k_negative;  // K_SCALE, decoded
  logic k_nan;
  logic k_inf;
  logic k_zero;
  logic [KSigWidth-1:0] k_sig;
  shift_base_t shift_base;
  logic issue_split;  // own copies of the mode flags, away from the array's buffer tree
  logic issue_long;
  head_t issue_last_pass;
  logic load_short;
  logic active_q;
  head_t last_pass;
  logic job_done;
  logic job_live;
  logic job_clear;
  logic marker_sent;

  always_ff @(posedge clk) begin
    job_tag     <= compute_job.tag;
    fmt         <= compute_job.desc.fmt;
    dim128      <= compute_job.desc.dim128;
    heads       <= compute_job.desc.heads;
    k_negative  <= k_operand.sign;
    k_nan       <= k_operand.nan;
    k_inf       <= k_operand.infinite;
    k_zero      <= k_operand.zero;
    k_sig       <= k_operand.sig;
    shift_base  <= shift_base_d;
    issue_split <= (compute_job.desc.fmt == FMT_FP8) && !compute_job.desc.dim128;
    issue_long  <= (compute_job.desc.fmt == FMT_BF16) && compute_job.desc.dim128;
    load_short  <= (compute_job.desc.fmt == FMT_BF16) && !compute_job.desc.dim128;
    if ((compute_job.desc.fmt == FMT_FP8) && !compute_job.desc.dim128) begin
      issue_last_pass <= head_t'((compute_job.desc.heads - 4'd1) >> 1);
    end else begin
      issue_last_pass <= head_t'(compute_job.desc.heads - 4'd1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      job_done <= 1'b0;
    end else begin
      active_q <= compute_job.active;
      if (!compute_job.active) begin
        job_done <= 1'b0;
      end else if (marker_sent) begin
        job_done <= 1'b1;
      end
    end
  end

  assign job_live  = active_q && !job_done;
  assign job_clear = marker_sent || !compute_job.active;

  // One pass per head, or per head pair at FP8 with d = 64.
  always_comb begin
    if ((fmt == FMT_FP8) && !dim128) begin
      last_pass = head_t'((heads - 4'd1) >> 1);
    end else begin
      last_pass = head_t'(heads - 4'd1);
    end
  end

  // QUERY
  logic query_complete;
  logic query_mark_seen;
  logic query_abort;
  logic next_take;
  logic load_block;
  logic query_copy;
  logic [Lanes/2-1:0] use_next;
  logic next_ready;
  head_t next_pass;
  logic [Lanes-1:0][FieldWidth-1:0] query_field;
  logic [Lanes-1:0] query_frac_zero;
  logic [QueryBits-1:0] query_row;

  rpa_score_query #(
      .Lanes(Lanes)
  ) u_query (
      .clk            (clk),
      .rst_n          (rst_n),
      .query_in       (query_in),
      .job_live       (job_live),
      .job_tag        (job_tag),
      .fmt            (fmt),
      .dim128         (dim128),
      .short_load     (load_short),
      .heads          (heads),
      .last_pass      (last_pass),
      .job_clear      (job_clear),
      .job_release    (marker_sent),
      .query_complete (query_complete),
      .query_mark_seen(query_mark_seen),
      .query_abort    (query_abort),
      .next_take      (next_take),
      .load_block     (load_block),
      .copy           (query_copy),
      .use_next       (use_next),
      .next_ready     (next_ready),
      .next_pass      (next_pass),
      .query_field    (query_field),
      .query_frac_zero(query_frac_zero),
      .query_row      (query_row)
  );

  // JOB CONSTANT
  // C_sig goes through the scale path of score0 before the first row issues,
  // which saves a multiplier of its own.
  const_state_e const_state;
  logic const_inject;  // registered, so that it can steer the scale operands
  logic const_capture;
  logic [ConstWidth-1:0] job_constant;

  always_ff @(posedge clk) begin
    if (!rst_n || job_clear) begin
      const_state  <= CONST_IDLE;
      const_inject <= 1'b0;
    end else begin
      const_inject <= job_live && (const_state == CONST_IDLE) && !const_inject;
      if (const_inject) const_state <= CONST_BUSY;
      if (const_capture) const_state <= CONST_READY;
    end
  end

  // ROW ISSUE
  logic key_mark_seen;
  logic key_abort;
  logic page_busy;
  logic credit;
  logic issue;
  logic issue_out;
  logic issue_second_half;
  logic issue_odd_token;
  logic issue_fresh;
  logic transfer_push;
  transfer_t transfer_in;
  logic [OutCountWidth-1:0] transfers_held;

  assign credit = (transfers_held < OutCountWidth'(OutDepth));
  assign next_take = issue_fresh;

  rpa_score_issue u_issue (
      .clk               (clk),
      .rst_n             (rst_n),
      .job_live          (job_live),
      .job_tag           (job_tag),
      .split             (issue_split),
      .long_row          (issue_long),
      .heads             (heads),
      .last_pass         (issue_last_pass),
      .job_clear         (job_clear),
      .compute_ready     (query_complete && (const_state == CONST_READY)),
      .discard           (query_abort),
      .credit            (credit),
      .next_ready        (next_ready),
      .next_pass         (next_pass),
      .key_pages         (key_pages),
      .key_stage         (key_stage),
      .marker_seen       (key_mark_seen),
      .marker_abort      (key_abort),
      .page_busy         (page_busy),
      .issue             (issue),
      .issue_out         (issue_out),
      .issue_second_half (issue_second_half),
      .issue_odd_token   (issue_odd_token),
      .issue_fresh       (issue_fresh),
      .transfer_push     (transfer_push),
      .transfer_head     (transfer_in.head),
      .transfer_token    (transfer_in.token),
      .transfer_row_first(transfer_in.row_first),
      .transfer_row_last (transfer_in.row_last),
      .transfer_pair     (transfer_in.pair),
      .transfer_last     (transfer_in.last)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_start <= 1'b0;
    end else begin
      row_start <= issue;
    end
  end

  // SCORE ARRAY
  logic raw_valid;
  logic [NumHalves-1:0][SumWidth-1:0] raw_sum;
  logic [NumHalves-1:0][LaneExpWidth-1:0] raw_emax;
  logic [NumHalves-1:0] raw_nan;
  logic [NumHalves-1:0] raw_pos_inf;
  logic [NumHalves-1:0] raw_neg_inf;
  logic array_busy;

  rpa_score_array #(
      .Lanes       (Lanes),
      .Frac        (SumFrac),
      .SumWidth    (SumWidth),
      .LaneExpWidth(LaneExpWidth)
  ) u_array (
      .clk              (clk),
      .rst_n            (rst_n),
      .job_fmt          (compute_job.desc.fmt),
      .job_dim128       (compute_job.desc.dim128),
      .issue            (issue),
      .issue_out        (issue_out),
      .issue_second_half(issue_second_half),
      .issue_odd_token  (issue_odd_token),
      .issue_fresh      (issue_fresh),
      .stage_rdata      (key_stage.rdata),
      .query_field      (query_field),
      .query_frac_zero  (query_frac_zero),
      .query_row        (query_row),
      .query_use_next   (use_next),
      .query_copy       (query_copy),
      .query_load_block (load_block),
      .raw_valid        (raw_valid),
      .raw_sum          (raw_sum),
      .raw_emax         (raw_emax),
      .raw_nan          (raw_nan),
      .raw_pos_inf      (raw_pos_inf),
      .raw_neg_inf      (raw_neg_inf),
      .busy             (array_busy)
  );

  // SCALING
  logic [NumHalves-1:0] scale_in_valid;
  logic [NumHalves-1:0][SumWidth-1:0] scale_sum;
  logic [NumHalves-1:0][LaneExpWidth-1:0] scale_emax;
  logic [NumHalves-1:0] scale_sum_nan;
  logic [NumHalves-1:0] scale_sum_pos_inf;
  logic [NumHalves-1:0] scale_sum_neg_inf;
  logic [NumHalves-1:0][ConstWidth-1:0] scale_multiplier;
  logic [NumHalves-1:0] scale_negative;
  logic [NumHalves-1:0] scale_nan;
  logic [NumHalves-1:0] scale_inf;
  logic [NumHalves-1:0] scale_zero;
  shift_base_t [NumHalves-1:0] scale_shift_base;
  logic [NumHalves-1:0] scale_out_valid;
  logic [NumHalves-1:0] scale_out_constant;
  score_t [NumHalves-1:0] scaled;

  always_comb begin
    scale_in_valid    = {raw_valid, raw_valid || const_inject};
    scale_sum         = raw_sum;
    scale_emax        = raw_emax;
    scale_sum_nan     = raw_nan;
    scale_sum_pos_inf = raw_pos_inf;
    scale_sum_neg_inf = raw_neg_inf;
    scale_multiplier  = {2{job_constant}};
    scale_negative    = {2{k_negative}};
    scale_nan         = {2{k_nan}};
    scale_inf         = {2{k_inf}};
    scale_zero        = {2{k_zero}};
    scale_shift_base  = {2{shift_base}};
    if (const_inject) begin
      scale_sum[0]         = SumWidth'(k_sig);
      scale_emax[0]        = '0;
      scale_sum_nan[0]     = 1'b0;
      scale_sum_pos_inf[0] = 1'b0;
      scale_sum_neg_inf[0] = 1'b0;
      scale_multiplier[0]  = dim128 ? LongConstant : ShortConstant;
      scale_negative[0]    = 1'b0;
      scale_nan[0]         = 1'b0;
      scale_inf[0]         = 1'b0;
      scale_zero[0]        = 1'b0;
      scale_shift_base[0]  = ConstantShift;
    end
  end

  for (genvar half = 0; half < NumHalves; half++) begin : g_scale
    rpa_score_scale #(
        .SumWidth      (SumWidth),
        .LaneExpWidth  (LaneExpWidth),
        .ConstWidth    (ConstWidth),
        .ShiftBaseWidth(ShiftBaseWidth)
    ) u_scale (
        .clk           (clk),
        .rst_n         (rst_n),
        .in_valid      (scale_in_valid[half]),
        .in_constant   (const_inject),
        .sum           (scale_sum[half]),
        .emax          (scale_emax[half]),
        .sum_nan       (scale_sum_nan[half]),
        .sum_pos_inf   (scale_sum_pos_inf[half]),
        .sum_neg_inf   (scale_sum_neg_inf[half]),
        .multiplier    (scale_multiplier[half]),
        .scale_negative(scale_negative[half]),
        .scale_nan     (scale_nan[half]),
        .scale_inf     (scale_inf[half]),
        .scale_zero    (scale_zero[half]),
        .shift_base    (scale_shift_base[half]),
        .out_valid     (scale_out_valid[half]),
        .out_constant  (scale_out_constant[half]),
        .score         (scaled[half])
    );
  end

  assign const_capture = scale_out_valid[0] && scale_out_constant[0];

  // Half 1 never takes the constant, which its checker confirms.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_constant;
  assign unused_constant = scale_out_constant[1];
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (const_capture) job_constant <= scaled[0].value[ConstWidth-1:0];
  end

  // OUTPUT QUEUE
  // A transfer record is written at issue and reserves its entry, so the
  // score of every issued row finds room.
  transfer_t transfer_out;
  score_pair_t score_in;
  score_pair_t score_out;
  logic score_valid;

  // The score count is left to the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [OutCountWidth-1:0] scores_held;
  /* verilator lint_on UNUSEDSIGNAL */

  assign score_in.score0 = scaled[0];
  assign score_in.score1 = scaled[1];

  rpa_score_outq #(
      .Depth      (OutDepth),
      .RecordWidth($bits(transfer_t)),
      .ScoreWidth ($bits(score_pair_t))
  ) u_out_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .record_push (transfer_push),
      .record_in   (transfer_in),
      .score_push  (scale_out_valid[1]),
      .score_in    (score_in),
      .out_valid   (score_valid),
      .out_ready   (scores.ready),
      .out_record  (transfer_out),
      .out_score   (score_out),
      .records_held(transfers_held),
      .scores_held (scores_held)
  );

  // JOB END
  // The marker leaves once both input markers are in and every score of the job is out.
  logic marker_ready;

  assign marker_ready = job_live && query_mark_seen && key_mark_seen && !page_busy
      && (transfers_held == '0) && !array_busy;
  assign marker_sent = marker_ready && scores.ready;

  // SCORE STREAM
  always_comb begin
    scores.valid     = score_valid || marker_ready;
    scores.tag       = job_tag;
    scores.head      = transfer_out.head;
    scores.token     = transfer_out.token;
    scores.row_first = transfer_out.row_first;
    scores.row_last  = transfer_out.row_last;
    scores.pair      = transfer_out.pair;
    scores.last      = transfer_out.last;
    scores.score0    = score_out.score0;
    scores.score1    = score_out.score1;
    scores.mark      = MARK_DATA;
    if (!score_valid) begin
      scores.mark      = (query_abort || key_abort) ? MARK_ABORT : MARK_END;
      scores.head      = '0;
      scores.token     = '0;
      scores.row_first = '0;
      scores.row_last  = '0;
      scores.pair      = 1'b0;
      scores.last      = 1'b0;
      scores.score0    = ScoreZero;
      scores.score1    = ScoreZero;
    end
  end

endmodule
