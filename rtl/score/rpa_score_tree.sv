// Aligns the lane products to Emax and sums each half exactly with carry-save trees.
module rpa_score_tree
  import rpa_pkg::*;
#(
    parameter int unsigned ProdWidth = 16,
    parameter int unsigned Frac = 8,
    parameter int unsigned AlignWidth = 5,
    parameter int unsigned CountWidth = 7,
    parameter int unsigned SumWidth = 32,
    localparam int unsigned NumHalves = 2
) (
    input  logic                                 clk,
    input  logic                                 dim128,
    input  logic [ NumLanes-1:0]                 align_sign,
    input  logic [ NumLanes-1:0][ ProdWidth-1:0] align_prod,
    input  logic [ NumLanes-1:0][AlignWidth-1:0] align_shift,
    input  logic [NumHalves-1:0][CountWidth-1:0] half_negatives,
    output logic [NumHalves-1:0][  SumWidth-1:0] half_sum         // two's complement
);

  localparam int unsigned HalfLanes = NumLanes / NumHalves;
  localparam int unsigned AlignedWidth = ProdWidth + Frac;
  localparam int unsigned TreeRows = HalfLanes + 1;
  localparam int unsigned MergeRows = 2 * NumHalves;

  // Each lane enters as {~s, A ^ s}, which equals (-1)^s * A + 2^24 - s. The
  // correction row adds back the sign count and removes 64 * 2^24 per half.
  localparam logic [SumWidth-1:0] HalfOffset = SumWidth'(HalfLanes) << AlignedWidth;

  // STAGE 4: ALIGN AND COMPRESS
  logic [NumHalves-1:0][SumWidth-1:0] tree_sum_d;
  logic [NumHalves-1:0][SumWidth-1:0] tree_carry_d;
  logic [NumHalves-1:0][SumWidth-1:0] tree_sum_q;
  logic [NumHalves-1:0][SumWidth-1:0] tree_carry_q;

  for (genvar half = 0; half < NumHalves; half++) begin : g_half
    logic [TreeRows-1:0][SumWidth-1:0] rows;

    for (genvar lane = 0; lane < HalfLanes; lane++) begin : g_lane
      localparam int unsigned Index = half * HalfLanes + lane;
      logic [AlignedWidth-1:0] aligned;
      assign aligned = {align_prod[Index], Frac'(0)} >> align_shift[Index];
      assign rows[lane] = SumWidth'({
        !align_sign[Index], aligned ^ {AlignedWidth{align_sign[Index]}}
      });
    end

    assign rows[HalfLanes] = SumWidth'(half_negatives[half]) - HalfOffset;

    rpa_score_csa #(
        .Rows (TreeRows),
        .Width(SumWidth)
    ) u_csa (
        .rows (rows),
        .sum  (tree_sum_d[half]),
        .carry(tree_carry_d[half])
    );
  end

  always_ff @(posedge clk) begin
    tree_sum_q   <= tree_sum_d;
    tree_carry_q <= tree_carry_d;
  end

  // STAGE 5: JOIN HALVES AND CARRY-PROPAGATE
  logic [MergeRows-1:0][SumWidth-1:0] merge_rows;
  logic [SumWidth-1:0] merge_sum;
  logic [SumWidth-1:0] merge_carry;
  logic [SumWidth-1:0] low_sum;
  logic [SumWidth-1:0] low_carry;
  logic [NumHalves-1:0][SumWidth-1:0] half_sum_d;

  assign merge_rows = {tree_carry_q[1], tree_sum_q[1], tree_carry_q[0], tree_sum_q[0]};

  rpa_score_csa #(
      .Rows (MergeRows),
      .Width(SumWidth)
  ) u_merge_csa (
      .rows (merge_rows),
      .sum  (merge_sum),
      .carry(merge_carry)
  );

  assign low_sum = dim128 ? merge_sum : tree_sum_q[0];
  assign low_carry = dim128 ? merge_carry : tree_carry_q[0];
  assign half_sum_d[0] = low_sum + low_carry;
  assign half_sum_d[1] = tree_sum_q[1] + tree_carry_q[1];

  always_ff @(posedge clk) begin
    half_sum <= half_sum_d;
  end

endmodule
