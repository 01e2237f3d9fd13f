// Largest product exponent of each half and the alignment shift of every lane.
module rpa_score_maxexp
  import rpa_pkg::*;
#(
    parameter int unsigned ProdWidth = 16,
    parameter int unsigned LaneExpWidth = 10,
    parameter int unsigned AlignWidth = 5,
    parameter int unsigned CountWidth = 7,
    localparam int unsigned NumHalves = 2
) (
    input  logic                                   clk,
    input  logic                                   dim128,
    input  logic [ NumLanes-1:0]                   lane_sign,
    input  logic [ NumLanes-1:0][   ProdWidth-1:0] lane_prod,
    input  logic [ NumLanes-1:0][LaneExpWidth-1:0] lane_exp,
    output logic [ NumLanes-1:0]                   align_sign,
    output logic [ NumLanes-1:0][   ProdWidth-1:0] align_prod,
    output logic [ NumLanes-1:0][  AlignWidth-1:0] align_shift,
    output logic [NumHalves-1:0][LaneExpWidth-1:0] half_emax,
    output logic [NumHalves-1:0][  CountWidth-1:0] half_negatives  // lanes with sign set
);

  localparam int unsigned HalfLanes = NumLanes / NumHalves;
  localparam int unsigned GroupLanes = 16;
  localparam int unsigned NumGroups = NumLanes / GroupLanes;
  localparam int unsigned GroupLevels = $clog2(GroupLanes);
  localparam int unsigned HalfGroups = NumGroups / NumHalves;
  localparam int unsigned HalfLevels = $clog2(HalfGroups);
  localparam int unsigned DiffWidth = LaneExpWidth + 1;

  typedef logic signed [LaneExpWidth-1:0] lane_exp_t;
  typedef logic signed [DiffWidth-1:0] diff_t;

  function automatic lane_exp_t exp_max(input lane_exp_t a, input lane_exp_t b);
    return (a > b) ? a : b;
  endfunction

  // STAGE 2: MAXIMUM OF EACH 16-LANE GROUP
  lane_exp_t group_max_d[NumGroups];
  lane_exp_t group_max_q[NumGroups];
  logic [NumLanes-1:0] sign_q;
  logic [NumLanes-1:0][ProdWidth-1:0] prod_q;
  logic [NumLanes-1:0][LaneExpWidth-1:0] exp_q;

  always_comb begin
    lane_exp_t level_max[GroupLevels+1][GroupLanes];
    for (int group = 0; group < NumGroups; group++) begin
      for (int lane = 0; lane < GroupLanes; lane++) begin
        level_max[0][lane] = lane_exp[group*GroupLanes+lane];
      end
      for (int level = 0; level < GroupLevels; level++) begin
        for (int node = 0; node < (GroupLanes >> (level + 1)); node++) begin
          level_max[level+1][node] = exp_max(level_max[level][2*node], level_max[level][2*node+1]);
        end
        for (int node = GroupLanes >> (level + 1); node < GroupLanes; node++) begin
          level_max[level+1][node] = '0;
        end
      end
      group_max_d[group] = level_max[GroupLevels][0];
    end
  end

  always_ff @(posedge clk) begin
    group_max_q <= group_max_d;
    sign_q      <= lane_sign;
    prod_q      <= lane_prod;
    exp_q       <= lane_exp;
  end

  // STAGE 3: HALF MAXIMA AND SHIFTS
  lane_exp_t half_max[NumHalves];
  lane_exp_t whole_max;
  lane_exp_t emax_d[NumHalves];
  logic [NumLanes-1:0][AlignWidth-1:0] shift_d;
  logic [NumHalves-1:0][CountWidth-1:0] negatives_d;

  always_comb begin
    lane_exp_t level_max[HalfLevels+1][HalfGroups];
    for (int half = 0; half < NumHalves; half++) begin
      for (int group = 0; group < HalfGroups; group++) begin
        level_max[0][group] = group_max_q[half*HalfGroups+group];
      end
      for (int level = 0; level < HalfLevels; level++) begin
        for (int node = 0; node < (HalfGroups >> (level + 1)); node++) begin
          level_max[level+1][node] = exp_max(level_max[level][2*node], level_max[level][2*node+1]);
        end
        for (int node = HalfGroups >> (level + 1); node < HalfGroups; node++) begin
          level_max[level+1][node] = '0;
        end
      end
      half_max[half] = level_max[HalfLevels][0];
    end
  end

  assign whole_max = exp_max(half_max[0], half_max[1]);

  for (genvar half = 0; half < NumHalves; half++) begin : g_half_emax
    assign emax_d[half] = dim128 ? whole_max : half_max[half];
  end

  // Any shift of the aligned width or more leaves zero and is clamped to all ones.
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_shift
    localparam int unsigned Half = (lane >= HalfLanes) ? 1 : 0;
    diff_t diff;
    assign diff = DiffWidth'(emax_d[Half]) - DiffWidth'(lane_exp_t'(exp_q[lane]));
    assign shift_d[lane] = (diff[DiffWidth-1:AlignWidth] != '0) ? '1 : diff[AlignWidth-1:0];
  end

  for (genvar half = 0; half < NumHalves; half++) begin : g_count
    logic [HalfLanes-1:0][CountWidth-1:0] count_rows;
    logic [CountWidth-1:0] count_sum;
    logic [CountWidth-1:0] count_carry;

    for (genvar lane = 0; lane < HalfLanes; lane++) begin : g_row
      assign count_rows[lane] = CountWidth'(sign_q[half*HalfLanes+lane]);
    end

    rpa_score_csa #(
        .Rows (HalfLanes),
        .Width(CountWidth)
    ) u_count_csa (
        .rows (count_rows),
        .sum  (count_sum),
        .carry(count_carry)
    );

    assign negatives_d[half] = count_sum + count_carry;
  end

  always_ff @(posedge clk) begin
    align_sign     <= sign_q;
    align_prod     <= prod_q;
    align_shift    <= shift_d;
    half_negatives <= negatives_d;
    for (int half = 0; half < NumHalves; half++) begin
      half_emax[half] <= emax_d[half];
    end
  end

endmodule
