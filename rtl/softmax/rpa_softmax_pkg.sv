// Head-pair group record and score bounds shared by the parts of the online softmax.
package rpa_softmax_pkg;
  import rpa_pkg::*;

  // PAGE BUFFER
  // A word holds heads 2p and 2p + 1 of one token, so a pair transfer writes
  // one word and a read feeds both exponential lanes.
  localparam int unsigned Lanes = 2;
  localparam int unsigned PairWidth = HeadWidth - 1;
  localparam int unsigned HeadCountWidth = HeadWidth + 1;
  localparam int unsigned BufferWords = 2 * (NumHeads / Lanes) * PageTokens;
  localparam int unsigned WordAddrWidth = $clog2(BufferWords);
  localparam int unsigned WordWidth = Lanes * $bits(score_t);

  // SCORE BOUNDS
  localparam int unsigned FloorWidth = ScoreWidth - ScoreFracBits;
  localparam int unsigned NexpWidth = ProbExpWidth + 1;  // 255 marks a page below the cutoff

  typedef logic signed [FloorWidth-1:0] floor_t;

  typedef struct packed {
    logic    live;     // a finite score reached the lane
    logic    poison;   // a NaN or plus-infinity score reached the lane
    runmax_t ceiling;  // ceil of the largest finite score, saturated
    floor_t  floor;    // floor of the same score
  } lane_bounds_t;

  // One head pair of one page, complete in the page buffer.
  typedef struct packed {
    logic [PairWidth-1:0]     pair;
    logic                     bank;
    logic                     page_last;
    row_t                     row_first;
    row_t                     row_last;
    lane_bounds_t [Lanes-1:0] lanes;
  } group_t;

  // Ceil and floor of a finite score. The score range fits the floor exactly,
  // and only the ceiling saturates.
  function automatic lane_bounds_t score_bounds(input score_value_t value);
    localparam int unsigned RoundWidth = FloorWidth + 1;
    localparam runmax_t CeilingMax = runmax_t'(16'sh7FFF);
    localparam runmax_t CeilingMin = runmax_t'(-16'sh8000);
    lane_bounds_t bounds;
    floor_t down;
    logic fraction;
    logic signed [RoundWidth-1:0] up;
    down = value[ScoreWidth-1:ScoreFracBits];
    fraction = value[ScoreFracBits-1:0] != '0;
    up = RoundWidth'(down) + RoundWidth'(fraction);
    bounds.live = 1'b1;
    bounds.poison = 1'b0;
    bounds.floor = down;
    if (up > RoundWidth'(CeilingMax)) bounds.ceiling = CeilingMax;
    else if (up < RoundWidth'(CeilingMin)) bounds.ceiling = CeilingMin;
    else bounds.ceiling = runmax_t'(up);
    return bounds;
  endfunction

endpackage
