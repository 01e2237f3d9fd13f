// Sums lane products exactly after aligning them to the largest exponent, then rounds to FP32.
module rpa_align_sum
  import rpa_pkg::*;
#(
    parameter int unsigned Lanes = 16,
    parameter int unsigned SigWidth = 24,
    parameter int unsigned ExpWidth = 12,  // two's complement lane exponents
    parameter int unsigned Frac = 4
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            in_valid,
    input  logic  [Lanes-1:0]               lane_sign,
    input  logic  [Lanes-1:0][SigWidth-1:0] lane_sig,
    input  logic  [Lanes-1:0][ExpWidth-1:0] lane_exp,
    input  logic  [Lanes-1:0]               lane_nan,
    input  logic  [Lanes-1:0]               lane_inf,   // infinity with sign lane_sign
    output logic                            out_valid,
    output fp32_t                           out_sum
);

  // MAXIMUM TREE SHAPE
  localparam int unsigned TreeLevels = (Lanes > 1) ? $clog2(Lanes) : 1;
  localparam int unsigned TreeLeaves = 1 << TreeLevels;
  localparam int unsigned FirstLevels = (TreeLevels + 1) / 2;
  localparam int unsigned Groups = TreeLeaves >> FirstLevels;
  localparam int unsigned SecondLevels = TreeLevels - FirstLevels;

  // ALIGNMENT AND SUM WIDTHS
  localparam int unsigned AlignWidth = SigWidth + Frac;
  localparam int unsigned DistanceWidth = ExpWidth + 1;
  localparam int unsigned AlignShiftWidth = $clog2(AlignWidth);
  localparam int unsigned SumWidth = AlignWidth + $clog2(Lanes + 1) + 1;
  localparam int unsigned MagWidth = SumWidth - 1;
  localparam int unsigned CountWidth = $clog2(Lanes + 1);
  localparam int unsigned RoundExpWidth = ExpWidth + 1;

  // CARRY-SAVE TREE SHAPE
  localparam int unsigned CsaInputs = Lanes + 1;

  function automatic int unsigned rows_after(input int unsigned rows, input int unsigned levels);
    int unsigned count;
    count = rows;
    for (int unsigned level = 0; level < levels; level++) begin
      count = 2 * (count / 3) + (count % 3);
    end
    return count;
  endfunction

  function automatic int unsigned csa_depth(input int unsigned rows);
    int unsigned count;
    int unsigned levels;
    count  = rows;
    levels = 0;
    while (count > 2) begin
      count = 2 * (count / 3) + (count % 3);
      levels++;
    end
    return levels;
  endfunction

  localparam int unsigned CsaLevels = csa_depth(CsaInputs);

  typedef logic signed [ExpWidth-1:0] exp_t;
  typedef logic signed [DistanceWidth-1:0] distance_t;
  typedef logic [SumWidth-1:0] sum_t;

  typedef struct packed {
    logic present;   // finite lane with a non-zero significand
    exp_t exponent;
  } candidate_t;

  typedef struct packed {
    logic nan;
    logic pos_inf;
    logic neg_inf;
  } special_t;

  function automatic candidate_t larger(input candidate_t left, input candidate_t right);
    if (left.present && (!right.present || left.exponent >= right.exponent)) return left;
    return right;
  endfunction

  logic [5:0] valid_q;

  // STAGE 1: CLASSIFY AND FIRST MAXIMUM LEVELS
  logic [Lanes-1:0] present_d;
  special_t special_d;
  candidate_t first_tree[FirstLevels+1][TreeLeaves];
  candidate_t [Groups-1:0] group_max_d;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      present_d[lane] = !lane_nan[lane] && !lane_inf[lane] && (lane_sig[lane] != '0);
    end
    special_d.nan = |lane_nan;
    special_d.pos_inf = |(lane_inf & ~lane_sign);
    special_d.neg_inf = |(lane_inf & lane_sign);
  end

  always_comb begin
    for (int leaf = 0; leaf < TreeLeaves; leaf++) begin
      first_tree[0][leaf] = '0;
      if (leaf < Lanes) begin
        first_tree[0][leaf].present  = present_d[leaf];
        first_tree[0][leaf].exponent = exp_t'(lane_exp[leaf]);
      end
    end
    for (int level = 1; level <= FirstLevels; level++) begin
      for (int node = 0; node < TreeLeaves; node++) begin
        first_tree[level][node] = '0;
        if (node < (TreeLeaves >> level)) begin
          first_tree[level][node] =
              larger(first_tree[level-1][2*node], first_tree[level-1][2*node+1]);
        end
      end
    end
    for (int group = 0; group < Groups; group++) begin
      group_max_d[group] = first_tree[FirstLevels][group];
    end
  end

  logic [Lanes-1:0] sign_q1;
  logic [Lanes-1:0][SigWidth-1:0] sig_q1;
  logic [Lanes-1:0][ExpWidth-1:0] exp_q1;
  logic [Lanes-1:0] present_q1;
  special_t special_q1;
  candidate_t [Groups-1:0] group_max_q1;

  always_ff @(posedge clk) begin
    sign_q1      <= lane_sign;
    sig_q1       <= lane_sig;
    exp_q1       <= lane_exp;
    present_q1   <= present_d;
    special_q1   <= special_d;
    group_max_q1 <= group_max_d;
  end

  // STAGE 2: REMAINING MAXIMUM LEVELS
  candidate_t second_tree[SecondLevels+1][Groups];
  exp_t max_exp_d;

  always_comb begin
    for (int group = 0; group < Groups; group++) begin
      second_tree[0][group] = group_max_q1[group];
    end
    for (int level = 1; level <= SecondLevels; level++) begin
      for (int node = 0; node < Groups; node++) begin
        second_tree[level][node] = '0;
        if (node < (Groups >> level)) begin
          second_tree[level][node] =
              larger(second_tree[level-1][2*node], second_tree[level-1][2*node+1]);
        end
      end
    end
    max_exp_d = second_tree[SecondLevels][0].exponent;
  end

  logic [Lanes-1:0] sign_q2;
  logic [Lanes-1:0][SigWidth-1:0] sig_q2;
  logic [Lanes-1:0][ExpWidth-1:0] exp_q2;
  logic [Lanes-1:0] present_q2;
  special_t special_q2;
  exp_t max_exp_q2;

  always_ff @(posedge clk) begin
    sign_q2    <= sign_q1;
    sig_q2     <= sig_q1;
    exp_q2     <= exp_q1;
    present_q2 <= present_q1;
    special_q2 <= special_q1;
    max_exp_q2 <= max_exp_d;
  end

  // STAGE 3: ALIGN AND SIGN EACH LANE
  // Negative lanes are inverted here and their +1 is added as one extra
  // carry-save row, which keeps the negation out of the lane path.
  sum_t [Lanes-1:0] lane_term_d;
  logic [CountWidth-1:0] negatives_d;

  always_comb begin
    negatives_d = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      distance_t distance;
      logic [AlignWidth-1:0] aligned;
      logic negative;
      distance = distance_t'(max_exp_q2) - distance_t'($signed(exp_q2[lane]));
      aligned  = {sig_q2[lane], Frac'(0)} >> distance[AlignShiftWidth-1:0];
      if (!present_q2[lane] || (distance >= distance_t'(AlignWidth))) aligned = '0;
      negative = present_q2[lane] && sign_q2[lane];
      lane_term_d[lane] = negative ? ~sum_t'(aligned) : sum_t'(aligned);
      negatives_d = negatives_d + CountWidth'(negative);
    end
  end

  sum_t [Lanes-1:0] lane_term_q3;
  logic [CountWidth-1:0] negatives_q3;
  special_t special_q3;
  exp_t max_exp_q3;

  always_ff @(posedge clk) begin
    lane_term_q3 <= lane_term_d;
    negatives_q3 <= negatives_d;
    special_q3   <= special_q2;
    max_exp_q3   <= max_exp_q2;
  end

  // STAGE 4: CARRY-SAVE REDUCTION
  for (genvar level = 0; level <= CsaLevels; level++) begin : g_csa
    localparam int unsigned Rows = rows_after(CsaInputs, level);
    sum_t row[Rows];

    if (level == 0) begin : g_inputs
      for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
        assign row[lane] = lane_term_q3[lane];
      end
      assign row[Lanes] = sum_t'(negatives_q3);
    end else begin : g_compress
      localparam int unsigned PrevRows = rows_after(CsaInputs, level - 1);
      localparam int unsigned Triples = PrevRows / 3;
      for (genvar triple = 0; triple < Triples; triple++) begin : g_triple
        sum_t x;
        sum_t y;
        sum_t z;
        assign x = g_csa[level-1].row[3*triple];
        assign y = g_csa[level-1].row[3*triple+1];
        assign z = g_csa[level-1].row[3*triple+2];
        assign row[2*triple] = x ^ y ^ z;
        assign row[2*triple+1] = ((x & y) | (x & z) | (y & z)) << 1;
      end
      for (genvar rest = 0; rest < PrevRows - 3 * Triples; rest++) begin : g_pass
        assign row[2*Triples+rest] = g_csa[level-1].row[3*Triples+rest];
      end
    end
  end

  sum_t partial_sum_q4;
  sum_t partial_carry_q4;
  special_t special_q4;
  exp_t max_exp_q4;

  if (rows_after(CsaInputs, CsaLevels) > 1) begin : g_two_rows
    always_ff @(posedge clk) begin
      partial_sum_q4   <= g_csa[CsaLevels].row[0];
      partial_carry_q4 <= g_csa[CsaLevels].row[1];
    end
  end else begin : g_one_row
    always_ff @(posedge clk) begin
      partial_sum_q4   <= g_csa[CsaLevels].row[0];
      partial_carry_q4 <= '0;
    end
  end

  always_ff @(posedge clk) begin
    special_q4 <= special_q3;
    max_exp_q4 <= max_exp_q3;
  end

  // STAGE 5: FINAL ADD AND MAGNITUDE
  // Both S and -S are formed from the carry-save pair in parallel, so the
  // magnitude costs a select rather than a second carry chain.
  sum_t positive_total;
  logic [MagWidth-1:0] negative_total;
  logic sign_d;
  logic [MagWidth-1:0] magnitude_d;

  assign positive_total = partial_sum_q4 + partial_carry_q4;
  assign negative_total = MagWidth'(~partial_sum_q4) + MagWidth'(~partial_carry_q4) + MagWidth'(2);
  assign sign_d = positive_total[SumWidth-1];
  assign magnitude_d = sign_d ? negative_total : positive_total[MagWidth-1:0];

  logic sign_q5;
  logic [MagWidth-1:0] magnitude_q5;
  special_t special_q5;
  exp_t max_exp_q5;

  always_ff @(posedge clk) begin
    sign_q5      <= sign_d;
    magnitude_q5 <= magnitude_d;
    special_q5   <= special_q4;
    max_exp_q5   <= max_exp_q4;
  end

  // STAGE 6: ROUND AND SPECIALS
  logic signed [RoundExpWidth-1:0] round_exp;
  fp32_t rounded;
  fp32_t sum_d;

  assign round_exp = RoundExpWidth'(max_exp_q5) - RoundExpWidth'(Frac);

  rpa_fp32_round #(
      .MagWidth(MagWidth),
      .ExpWidth(RoundExpWidth)
  ) u_round (
      .sign     (sign_q5),
      .magnitude(magnitude_q5),
      .exponent (round_exp),
      .result   (rounded)
  );

  always_comb begin
    if (special_q5.nan || (special_q5.pos_inf && special_q5.neg_inf)) begin
      sum_d = Fp32QuietNan;
    end else if (special_q5.pos_inf) begin
      sum_d = Fp32PosInf;
    end else if (special_q5.neg_inf) begin
      sum_d = Fp32NegInf;
    end else begin
      sum_d = rounded;
    end
  end

  always_ff @(posedge clk) begin
    out_sum <= sum_d;
  end

  // VALID PIPELINE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[4:0], in_valid};
    end
  end

  assign out_valid = valid_q[5];

endmodule
