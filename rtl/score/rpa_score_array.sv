// The 128-lane score array: products, Emax, aligned sums and FP32 rounding of two halves.
module rpa_score_array
  import rpa_pkg::*;
#(
    localparam int unsigned ElemWidth = 16,
    localparam int unsigned RowBits   = NumLanes * ElemWidth,
    localparam int unsigned NumHalves = 2
) (
    input  logic                  clk,
    input  fmt_e                  fmt,
    input  logic                  dim128,
    input  logic  [  RowBits-1:0] query_row,
    input  logic  [  RowBits-1:0] key_row,
    output fp32_t [NumHalves-1:0] raw_score
);

  // ARRAY SIZES
  localparam int unsigned ProdWidth = 16;
  localparam int unsigned Frac = 8;
  localparam int unsigned LaneExpWidth = 10;
  localparam int unsigned AlignWidth = 5;
  localparam int unsigned CountWidth = $clog2(NumLanes / NumHalves + 1);
  localparam int unsigned SumWidth = 32;

  // Specials wait in a short delay line from the lane stage to the last tree stage.
  localparam int unsigned FlagDelay = 4;
  localparam int unsigned EmaxDelay = 2;

  typedef struct packed {
    logic nan;
    logic pos_inf;
    logic neg_inf;
  } special_t;

  logic [NumLanes-1:0] lane_sign;
  logic [NumLanes-1:0][ProdWidth-1:0] lane_prod;
  logic [NumLanes-1:0][LaneExpWidth-1:0] lane_exp;
  logic [NumHalves-1:0] half_nan;
  logic [NumHalves-1:0] half_pos_inf;
  logic [NumHalves-1:0] half_neg_inf;
  logic [NumLanes-1:0] align_sign;
  logic [NumLanes-1:0][ProdWidth-1:0] align_prod;
  logic [NumLanes-1:0][AlignWidth-1:0] align_shift;
  logic [NumHalves-1:0][LaneExpWidth-1:0] half_emax;
  logic [NumHalves-1:0][CountWidth-1:0] half_negatives;
  logic [NumHalves-1:0][SumWidth-1:0] half_sum;
  special_t [NumHalves-1:0] special;
  special_t [NumHalves-1:0] special_delay[FlagDelay];
  logic [NumHalves-1:0][LaneExpWidth-1:0] emax_delay[EmaxDelay];

  // STAGE 1: PRODUCTS
  rpa_score_lanes #(
      .ProdWidth   (ProdWidth),
      .LaneExpWidth(LaneExpWidth)
  ) u_lanes (
      .clk         (clk),
      .fmt         (fmt),
      .dim128      (dim128),
      .query_row   (query_row),
      .key_row     (key_row),
      .lane_sign   (lane_sign),
      .lane_prod   (lane_prod),
      .lane_exp    (lane_exp),
      .half_nan    (half_nan),
      .half_pos_inf(half_pos_inf),
      .half_neg_inf(half_neg_inf)
  );

  // STAGES 2 AND 3: EMAX AND SHIFTS
  rpa_score_maxexp #(
      .ProdWidth   (ProdWidth),
      .LaneExpWidth(LaneExpWidth),
      .AlignWidth  (AlignWidth),
      .CountWidth  (CountWidth)
  ) u_maxexp (
      .clk           (clk),
      .dim128        (dim128),
      .lane_sign     (lane_sign),
      .lane_prod     (lane_prod),
      .lane_exp      (lane_exp),
      .align_sign    (align_sign),
      .align_prod    (align_prod),
      .align_shift   (align_shift),
      .half_emax     (half_emax),
      .half_negatives(half_negatives)
  );

  // STAGES 4 AND 5: ALIGNED SUMS
  rpa_score_tree #(
      .ProdWidth (ProdWidth),
      .Frac      (Frac),
      .AlignWidth(AlignWidth),
      .CountWidth(CountWidth),
      .SumWidth  (SumWidth)
  ) u_tree (
      .clk           (clk),
      .dim128        (dim128),
      .align_sign    (align_sign),
      .align_prod    (align_prod),
      .align_shift   (align_shift),
      .half_negatives(half_negatives),
      .half_sum      (half_sum)
  );

  // SPECIALS AND EMAX DELAY
  always_comb begin
    for (int half = 0; half < NumHalves; half++) begin
      if (dim128) begin
        special[half].nan = |half_nan;
        special[half].pos_inf = |half_pos_inf;
        special[half].neg_inf = |half_neg_inf;
      end else begin
        special[half].nan = half_nan[half];
        special[half].pos_inf = half_pos_inf[half];
        special[half].neg_inf = half_neg_inf[half];
      end
    end
  end

  always_ff @(posedge clk) begin
    special_delay[0] <= special;
    for (int stage = 1; stage < FlagDelay; stage++) begin
      special_delay[stage] <= special_delay[stage-1];
    end
    emax_delay[0] <= half_emax;
    for (int stage = 1; stage < EmaxDelay; stage++) begin
      emax_delay[stage] <= emax_delay[stage-1];
    end
  end

  // STAGES N1 TO N4: ROUNDING
  for (genvar half = 0; half < NumHalves; half++) begin : g_norm
    rpa_score_norm #(
        .SumWidth    (SumWidth),
        .LaneExpWidth(LaneExpWidth),
        .Frac        (Frac)
    ) u_norm (
        .clk    (clk),
        .sum    (half_sum[half]),
        .emax   (emax_delay[EmaxDelay-1][half]),
        .nan    (special_delay[FlagDelay-1][half].nan),
        .pos_inf(special_delay[FlagDelay-1][half].pos_inf),
        .neg_inf(special_delay[FlagDelay-1][half].neg_inf),
        .result (raw_score[half])
    );
  end

endmodule
