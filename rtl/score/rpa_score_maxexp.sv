// Exponent sums of a key row and their maximum, searched over two stages beside the key row.
module rpa_score_maxexp
  import rpa_pkg::*;
#(
    parameter  int unsigned Lanes       = NumLanes,
    parameter  int unsigned SumExpWidth = 9,
    parameter  int unsigned FlagLanes   = 4,
    parameter  int unsigned BlockLanes  = 16,
    localparam int unsigned ElemWidth   = 16,
    localparam int unsigned FieldWidth  = 8,
    localparam int unsigned RowBits     = Lanes * ElemWidth / 2,
    localparam int unsigned NumHalves   = 2,
    localparam int unsigned FlagGroups  = Lanes / FlagLanes,
    localparam int unsigned NumBlocks   = Lanes / BlockLanes
) (
    input logic clk,
    input logic [FlagGroups-1:0] bf16,
    input logic [FlagGroups-1:0] token_swap,  // FP8 with d = 64: take the token of the other half
    input logic [NumBlocks-1:0] second_half,  // BF16 with d = 128: elements 64 to 127
    input logic [RowBits-1:0] stage_row,
    input logic [Lanes-1:0][FieldWidth-1:0] query_field,
    input logic [Lanes-1:0] query_frac_zero,
    output logic [RowBits-1:0] key_row,  // lane order, one stage later
    output logic [NumHalves-1:0][SumExpWidth-1:0] half_max,  // second stage, combinational
    output logic [SumExpWidth-1:0] whole_max
);

  localparam int unsigned NumPairs = Lanes / 2;
  localparam int unsigned HalfPairs = NumPairs / NumHalves;
  localparam int unsigned GroupLanes = 4;
  localparam int unsigned NumGroups = Lanes / GroupLanes;
  localparam int unsigned HalfGroups = NumGroups / NumHalves;

  typedef logic [SumExpWidth-1:0] sum_exp_t;

  typedef sum_exp_t leaves_t[HalfGroups];

  function automatic sum_exp_t exp_max(input sum_exp_t a, input sum_exp_t b);
    return (a > b) ? a : b;
  endfunction

  // Balanced maximum of the first count leaves, count a power of two.
  function automatic sum_exp_t tree_max(input leaves_t leaves, input int unsigned count);
    leaves_t level;
    level = leaves;
    for (int unsigned span = count; span > 1; span = span / 2) begin
      for (int unsigned node = 0; node < span / 2; node++) begin
        level[node] = exp_max(level[2*node], level[2*node+1]);
      end
    end
    return level[0];
  endfunction

  // LANE ORDER
  // At FP8 with d = 64 a ring row holds two tokens, and both halves of the
  // array take the same token against heads h and h + 1. The lower half swaps
  // in the upper token for an odd token, and the upper half the lower token
  // for an even one.
  logic [RowBits-1:0] lane_row;

  for (genvar pair = 0; pair < NumPairs; pair++) begin : g_order
    localparam int unsigned Partner = (pair + HalfPairs) % NumPairs;

    assign lane_row[ElemWidth*pair+:ElemWidth] = token_swap[2*pair/FlagLanes]
        ? stage_row[ElemWidth*Partner+:ElemWidth] : stage_row[ElemWidth*pair+:ElemWidth];
  end

  // EXPONENT SUMS
  // A lane that is zero, NaN or infinite takes 0, below every live sum. With
  // BF16 keys one lane of a pair carries the pair: the even lane for elements
  // 0 to 63 and the odd lane for elements 64 to 127, matching the query layout.
  sum_exp_t lane_sum[Lanes];
  sum_exp_t group_max_d[NumGroups];
  sum_exp_t group_max_q[NumGroups];

  for (genvar pair = 0; pair < NumPairs; pair++) begin : g_pair
    logic [ElemWidth-1:0] key_bits;
    logic key_bf16_sign;
    logic [7:0] key_bf16_sig;
    logic [FieldWidth-1:0] key_bf16_field;
    logic key_bf16_nan;
    logic key_bf16_inf;

    assign key_bits = lane_row[ElemWidth*pair+:ElemWidth];

    rpa_elem_decode u_key_bf16 (
        .fmt     (FMT_BF16),
        .element (key_bits),
        .sign    (key_bf16_sign),
        .sig     (key_bf16_sig),
        .field   (key_bf16_field),
        .nan     (key_bf16_nan),
        .infinite(key_bf16_inf)
    );

    for (genvar side = 0; side < 2; side++) begin : g_side
      localparam int unsigned Lane = 2 * pair + side;

      logic key_fp8_sign;
      logic [7:0] key_fp8_sig;
      logic [FieldWidth-1:0] key_fp8_field;
      logic key_fp8_nan;
      logic key_fp8_inf;
      logic carrier;
      logic key_live;
      logic query_live;
      logic query_subnormal;
      logic merge_first;
      logic [FieldWidth-1:0] query_sum_field;
      logic [FieldWidth-1:0] key_field;

      rpa_elem_decode u_key_fp8 (
          .fmt     (FMT_FP8),
          .element ({8'h00, key_bits[8*side+:8]}),
          .sign    (key_fp8_sign),
          .sig     (key_fp8_sig),
          .field   (key_fp8_field),
          .nan     (key_fp8_nan),
          .infinite(key_fp8_inf)
      );

      assign carrier = (side == 1) == second_half[Lane/BlockLanes];
      assign query_subnormal = (query_field[Lane] == '0);
      assign query_live = (query_field[Lane] != '1) && !(query_subnormal && query_frac_zero[Lane]);
      assign query_sum_field = query_subnormal ? FieldWidth'(1) : query_field[Lane];

      always_comb begin
        if (bf16[Lane/FlagLanes]) begin
          key_live  = carrier && !key_bf16_nan && !key_bf16_inf && (key_bf16_sig != '0);
          key_field = key_bf16_field;
        end else begin
          key_live  = !key_fp8_nan && (key_fp8_sig != '0);
          key_field = key_fp8_field;
        end
      end

      // The second read of a BF16 row with d = 128 carries nothing in its even
      // lanes, and they take the group maxima of the first read instead. The
      // search then finds the maximum of both reads without a further level.
      assign merge_first = (side == 0) && second_half[Lane/BlockLanes];

      always_comb begin
        if (query_live && key_live) begin
          lane_sum[Lane] = SumExpWidth'(query_sum_field) + SumExpWidth'(key_field);
        end else if (merge_first) begin
          lane_sum[Lane] = group_max_q[Lane/GroupLanes];
        end else begin
          lane_sum[Lane] = '0;
        end
      end

      // Sign and infinity are decoded again beside the multiplier.
      /* verilator lint_off UNUSEDSIGNAL */
      logic unused_decode;
      assign unused_decode = key_fp8_sign ^ key_fp8_inf;
      /* verilator lint_on UNUSEDSIGNAL */
    end

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_key;
    assign unused_key = key_bf16_sign;
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // STAGE 1: MAXIMUM OF EACH GROUP OF FOUR LANES
  // The key row arrives from the staging macros about 220 ps into the cycle,
  // so stage 1 takes two comparison levels and stage 2 the other five.
  always_comb begin
    leaves_t leaves;
    for (int group = 0; group < int'(NumGroups); group++) begin
      leaves = '{default: '0};
      for (int lane = 0; lane < int'(GroupLanes); lane++) begin
        leaves[lane] = lane_sum[group*GroupLanes+lane];
      end
      group_max_d[group] = tree_max(leaves, GroupLanes);
    end
  end

  always_ff @(posedge clk) begin
    group_max_q <= group_max_d;
    key_row     <= lane_row;
  end

  // STAGE 2: HALF AND WHOLE MAXIMA
  always_comb begin
    leaves_t leaves;
    for (int half = 0; half < int'(NumHalves); half++) begin
      for (int group = 0; group < int'(HalfGroups); group++) begin
        leaves[group] = group_max_q[half*HalfGroups+group];
      end
      half_max[half] = tree_max(leaves, HalfGroups);
    end
  end

  assign whole_max = exp_max(half_max[0], half_max[1]);

endmodule
