// The score array: Emax search, lane products and the exact sums of two halves.
module rpa_score_array
  import rpa_pkg::*;
#(
    parameter  int unsigned Lanes        = NumLanes,
    parameter  int unsigned Frac         = 15,
    parameter  int unsigned SumWidth     = 39,
    parameter  int unsigned LaneExpWidth = 10,
    localparam int unsigned ElemWidth    = 16,
    localparam int unsigned FieldWidth   = 8,
    localparam int unsigned QueryBits    = Lanes * ElemWidth,
    localparam int unsigned KeyBits      = Lanes * ElemWidth / 2,
    localparam int unsigned NumHalves    = 2
) (
    input logic clk,
    input logic rst_n,
    input fmt_e job_fmt,    // job link, registered here
    input logic job_dim128,

    // ROW ISSUE
    input logic               issue,
    input logic               issue_out,          // the row completes a score
    input logic               issue_second_half,
    input logic               issue_odd_token,
    input logic               issue_fresh,        // first row of a new query row
    input logic [KeyBits-1:0] stage_rdata,

    // QUERY ROW REGISTERS
    input  logic [    Lanes-1:0][FieldWidth-1:0] query_field,
    input  logic [    Lanes-1:0]                 query_frac_zero,
    input  logic [QueryBits-1:0]                 query_row,
    output logic [  Lanes/2-1:0]                 query_use_next,
    output logic                                 query_copy,
    output logic                                 query_load_block,

    // EXACT HALF SUMS: S * 2^(Emax - Frac), or a special value
    output logic                                   raw_valid,
    output logic [NumHalves-1:0][    SumWidth-1:0] raw_sum,      // two's complement
    output logic [NumHalves-1:0][LaneExpWidth-1:0] raw_emax,     // signed
    output logic [NumHalves-1:0]                   raw_nan,
    output logic [NumHalves-1:0]                   raw_pos_inf,
    output logic [NumHalves-1:0]                   raw_neg_inf,
    output logic                                   busy
);

  // ARRAY SIZES
  localparam int unsigned SumExpWidth = 9;
  localparam int unsigned HalfLanes = Lanes / NumHalves;
  localparam int unsigned LaneTreeLevels = 4;
  localparam int unsigned TreeRows = rpa_csa_pkg::csa_rows_after(HalfLanes, LaneTreeLevels);
  localparam int unsigned CountWidth = $clog2(HalfLanes + 1);
  localparam int unsigned ProdWidth = 16;
  localparam int unsigned AlignedWidth = ProdWidth + Frac;
  localparam int unsigned NumPairs = Lanes / 2;
  localparam int unsigned FlagLanes = 4;
  localparam int unsigned FlagGroups = Lanes / FlagLanes;
  localparam int unsigned BlockLanes = 16;
  localparam int unsigned NumBlocks = Lanes / BlockLanes;
  localparam int unsigned HalfBlocks = NumBlocks / NumHalves;
  localparam int unsigned GroupWidth = 2 * ElemWidth;

  // Exponent sums are query field plus key field, and the lane exponent is the
  // sum less 268 for BF16 keys or 148 for FP8 keys.
  localparam logic [LaneExpWidth-1:0] Bf16SumBias = LaneExpWidth'(268);
  localparam logic [LaneExpWidth-1:0] Fp8SumBias = LaneExpWidth'(148);

  typedef logic [SumExpWidth-1:0] sum_exp_t;

  typedef struct packed {
    logic valid;
    logic out;
    logic second_half;
    logic odd_token;
    logic fresh;
  } row_info_t;

  // MODE FLAGS
  logic job_split;
  logic job_long;
  logic job_bf16;
  logic [2:0] split;  // FP8 with d = 64: two heads, two sums
  logic long_row;  // BF16 with d = 128: two reads a row and one extra stage
  logic bf16;

  assign job_split = (job_fmt == FMT_FP8) && !job_dim128;
  assign job_long  = (job_fmt == FMT_BF16) && job_dim128;
  assign job_bf16  = (job_fmt == FMT_BF16);

  // ROW INFORMATION
  row_info_t info_1;
  row_info_t info_2;
  row_info_t info_x;
  // Stage 3 reads only part of the row record.
  /* verilator lint_off UNUSEDSIGNAL */
  row_info_t info_3;
  /* verilator lint_on UNUSEDSIGNAL */
  logic info_4_valid;
  logic info_4_out;
  logic info_5_valid;
  logic info_5_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      info_1       <= '0;
      info_2       <= '0;
      info_x       <= '0;
      info_3       <= '0;
      info_4_valid <= 1'b0;
      info_4_out   <= 1'b0;
      info_5_valid <= 1'b0;
      info_5_out   <= 1'b0;
    end else begin
      info_1 <= '{
          valid: issue,
          out: issue && issue_out,
          second_half: issue && issue_second_half,
          odd_token: issue_odd_token,
          fresh: issue && issue_fresh
      };
      info_2 <= info_1;
      info_x <= info_2;
      info_3 <= long_row ? info_x : info_2;
      info_4_valid <= info_3.valid;
      info_4_out <= info_3.out;
      info_5_valid <= info_4_valid;
      info_5_out <= info_4_out;
    end
  end

  assign raw_valid = info_5_out;
  assign busy = info_1.valid || info_2.valid || info_x.valid || info_3.valid || info_4_valid
      || info_5_valid;

  assign query_copy = long_row ? info_x.fresh : info_2.fresh;
  assign query_load_block = long_row && info_1.fresh;

  // FLAG COPIES
  // Each lane group has its own copies of the mode and row flags, loaded from
  // the same inputs as the flags they replace, so that no copy drives more than
  // about 32 loads. A pair's significand selects, which the partial products of
  // its multipliers absorb, take a format flag copy of their own, so that the
  // buffer tree of the pair's other loads stays off the multipliers. The blocks
  // carry keep because yosys merges flip-flops that share a D input.
  logic [FlagGroups-1:0] token_swap_1;
  logic [FlagGroups-1:0] bf16_1;
  logic [FlagGroups-1:0] long_row_x;
  logic [NumBlocks-1:0] second_half_1;
  logic [NumPairs-1:0] bf16_3;
  logic [NumPairs-1:0] sig_bf16_3;
  logic [NumPairs-1:0] second_half_3;
  logic odd_token_d;
  logic second_half_d;
  logic second_half_3_d;
  logic use_next_d;

  assign odd_token_d = rst_n && issue_odd_token;
  assign second_half_d = rst_n && issue && issue_second_half;
  assign second_half_3_d = rst_n && (job_long ? info_x.second_half : info_2.second_half);

  // The row in X1 reads the next query register until the first row of its
  // head has moved into the multiply stage and the register has been copied.
  assign use_next_d = rst_n && ((issue && issue_fresh) || info_1.fresh
      || (job_long && info_2.fresh));

  (* keep *)
  always_ff @(posedge clk) begin
    split    <= {3{job_split}};
    long_row <= job_long;
    bf16     <= job_bf16;
  end

  for (genvar group = 0; group < FlagGroups; group++) begin : g_flag_group
    localparam bit Upper = group >= FlagGroups / NumHalves;

    (* keep *)
    always_ff @(posedge clk) begin
      token_swap_1[group] <= job_split && (odd_token_d != Upper);
      bf16_1[group]       <= job_bf16;
      long_row_x[group]   <= job_long;
    end
  end

  for (genvar block = 0; block < NumBlocks; block++) begin : g_flag_block
    (* keep *)
    always_ff @(posedge clk) second_half_1[block] <= second_half_d;
  end

  for (genvar pair = 0; pair < NumPairs; pair++) begin : g_flag_pair
    (* keep *)
    always_ff @(posedge clk) begin
      bf16_3[pair]         <= job_bf16;
      sig_bf16_3[pair]     <= job_bf16;
      second_half_3[pair]  <= second_half_3_d;
      query_use_next[pair] <= use_next_d;
    end
  end

  // STAGES 1 AND 2: EXPONENT MAXIMUM
  logic [KeyBits-1:0] key_2;
  logic [KeyBits-1:0] key_x;
  logic [KeyBits-1:0] key_3;
  sum_exp_t [NumHalves-1:0] half_max;
  sum_exp_t whole_max;
  sum_exp_t [NumHalves-1:0] emax_next;
  logic emax_load;
  sum_exp_t [NumBlocks-1:0] emax_3;
  sum_exp_t [NumHalves-1:0] emax_4;

  rpa_score_maxexp #(
      .Lanes      (Lanes),
      .SumExpWidth(SumExpWidth),
      .FlagLanes  (FlagLanes),
      .BlockLanes (BlockLanes)
  ) u_maxexp (
      .clk            (clk),
      .bf16           (bf16_1),
      .token_swap     (token_swap_1),
      .second_half    (second_half_1),
      .stage_row      (stage_rdata),
      .query_field    (query_field),
      .query_frac_zero(query_frac_zero),
      .key_row        (key_2),
      .half_max       (half_max),
      .whole_max      (whole_max)
  );

  // A BF16 row with d = 128 needs the Emax of both of its reads. Its first
  // read waits one extra stage, and the search of the second read already
  // covers the first.
  always_comb begin
    if (split[2]) begin
      emax_next = half_max;
    end else begin
      emax_next = {2{whole_max}};
    end
  end

  assign emax_load = !long_row || info_2.second_half;

  always_ff @(posedge clk) begin
    key_x  <= key_2;
    emax_4 <= {emax_3[HalfBlocks], emax_3[0]};
  end

  // Emax and the key row select have one copy per block or lane group.
  for (genvar block = 0; block < NumBlocks; block++) begin : g_emax
    (* keep *)
    always_ff @(posedge clk) begin
      if (emax_load) emax_3[block] <= emax_next[block/HalfBlocks];
    end
  end

  for (genvar group = 0; group < FlagGroups; group++) begin : g_key
    localparam int unsigned Low = GroupWidth * group;

    always_ff @(posedge clk) begin
      key_3[Low+:GroupWidth] <= long_row_x[group] ? key_x[Low+:GroupWidth] : key_2[Low+:GroupWidth];
    end
  end

  // STAGE 3: PRODUCTS, ALIGNMENT AND FIRST TREE LEVELS
  logic [NumHalves-1:0][TreeRows-1:0][SumWidth-1:0] tree_rows;
  logic [NumHalves-1:0][CountWidth-1:0] negatives;
  logic [NumHalves-1:0] half_nan;
  logic [NumHalves-1:0] half_pos_inf;
  logic [NumHalves-1:0] half_neg_inf;

  rpa_score_lanes #(
      .Lanes      (Lanes),
      .SumExpWidth(SumExpWidth),
      .BlockLanes (BlockLanes),
      .SumWidth   (SumWidth),
      .Frac       (Frac),
      .TreeRows   (TreeRows),
      .CountWidth (CountWidth)
  ) u_lanes (
      .clk         (clk),
      .bf16        (bf16_3),
      .sig_bf16    (sig_bf16_3),
      .second_half (second_half_3),
      .key_row     (key_3),
      .query_row   (query_row),
      .emax        (emax_3),
      .tree_rows   (tree_rows),
      .negatives   (negatives),
      .half_nan    (half_nan),
      .half_pos_inf(half_pos_inf),
      .half_neg_inf(half_neg_inf)
  );

  // STAGE 4: HALF SUMS, JOIN AND CARRY-PROPAGATE
  // A negative lane enters as its inverted aligned product without the sign
  // bit, which is its value plus 2^31 - 1. For n negative lanes the correction
  // row adds n - n * 2^31, whose two parts do not overlap.
  logic [NumHalves-1:0][1:0][SumWidth-1:0] half_pair;
  logic [4:0][SumWidth-1:0] join_rows;
  logic [1:0][SumWidth-1:0] join_pair;
  logic [NumHalves-1:0][SumWidth-1:0] sum_d;
  logic [NumHalves-1:0][SumWidth-1:0] sum_5;
  logic accumulate;  // BF16 with d = 128: second read, registered with stage 4
  logic [NumHalves-1:0] nan_d;
  logic [NumHalves-1:0] pos_inf_d;
  logic [NumHalves-1:0] neg_inf_d;
  logic [NumHalves-1:0] nan_5;
  logic [NumHalves-1:0] pos_inf_5;
  logic [NumHalves-1:0] neg_inf_5;
  logic [NumHalves-1:0][LaneExpWidth-1:0] emax_d;
  logic [NumHalves-1:0][LaneExpWidth-1:0] emax_5;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accumulate <= 1'b0;
    end else begin
      accumulate <= job_long && info_3.second_half;
    end
  end

  for (genvar half = 0; half < NumHalves; half++) begin : g_half
    logic [TreeRows:0][SumWidth-1:0] rows;
    logic [SumWidth-1:0] correction;

    assign correction = SumWidth'(negatives[half]) - (SumWidth'(negatives[half]) << AlignedWidth);
    assign rows = {correction, tree_rows[half]};

    rpa_csa_tree #(
        .Rows   (TreeRows + 1),
        .Width  (SumWidth),
        .OutRows(2)
    ) u_half_csa (
        .rows    (rows),
        .out_rows(half_pair[half])
    );

    assign emax_d[half] = LaneExpWidth'(emax_4[half]) - (bf16 ? Bf16SumBias : Fp8SumBias);
  end

  assign join_rows = {accumulate ? sum_5[0] : '0, half_pair[1], half_pair[0]};

  rpa_csa_tree #(
      .Rows   (5),
      .Width  (SumWidth),
      .OutRows(2)
  ) u_join_csa (
      .rows    (join_rows),
      .out_rows(join_pair)
  );

  // One carry-propagate adder serves the joined sum, or head h at FP8 with d = 64.
  logic [1:0][SumWidth-1:0] low_pair;

  assign low_pair[0] = split[0] ? half_pair[0][0] : join_pair[0];
  assign low_pair[1] = split[1] ? half_pair[0][1] : join_pair[1];
  assign sum_d[0] = low_pair[0] + low_pair[1];
  assign sum_d[1] = half_pair[1][0] + half_pair[1][1];

  always_comb begin
    if (split[2]) begin
      nan_d     = half_nan;
      pos_inf_d = half_pos_inf;
      neg_inf_d = half_neg_inf;
    end else begin
      nan_d     = {2{|half_nan || (accumulate && nan_5[0])}};
      pos_inf_d = {2{|half_pos_inf || (accumulate && pos_inf_5[0])}};
      neg_inf_d = {2{|half_neg_inf || (accumulate && neg_inf_5[0])}};
    end
  end

  always_ff @(posedge clk) begin
    sum_5     <= sum_d;
    nan_5     <= nan_d;
    pos_inf_5 <= pos_inf_d;
    neg_inf_5 <= neg_inf_d;
    emax_5    <= emax_d;
  end

  assign raw_sum = sum_5;
  assign raw_emax = emax_5;
  assign raw_nan = nan_5;
  assign raw_pos_inf = pos_inf_5;
  assign raw_neg_inf = neg_inf_5;

endmodule
