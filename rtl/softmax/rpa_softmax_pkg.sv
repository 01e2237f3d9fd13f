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
  localparam int unsigned WordWidth = Lanes * 32;

  // SCORE BOUNDS
  localparam int unsigned FloorWidth = RunMaxWidth + 1;
  localparam int unsigned NexpWidth = ProbExpWidth + 1;  // 256 marks a page below the cutoff

  typedef logic signed [FloorWidth-1:0] floor_t;

  typedef struct packed {
    logic    live;     // a finite score reached the lane
    logic    poison;   // a NaN or plus-infinity score reached the lane
    runmax_t ceiling;  // ceil of the largest finite score, saturated
    floor_t  floor;    // floor of the same score, saturated to the wider range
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

  // Ceil and floor of a finite FP32 score. Scores of 2^16 and above in
  // magnitude saturate both.
  function automatic lane_bounds_t score_bounds(input fp32_t score);
    localparam int unsigned SigBits = 24;
    localparam int unsigned FracBits = SigBits - 1;
    localparam int unsigned FieldBits = 8;
    localparam int unsigned WholeBits = 16;
    localparam int unsigned WideBits = FloorWidth + 1;
    localparam logic [FieldBits-1:0] FieldOne = 8'd127;
    localparam logic [FieldBits-1:0] FieldSaturate = 8'd143;
    localparam logic [FieldBits-1:0] FieldWhole = 8'd150;
    localparam runmax_t CeilingMax = runmax_t'(16'sh7FFF);
    localparam runmax_t CeilingMin = runmax_t'(-16'sh8000);
    localparam floor_t FloorMax = floor_t'(17'sh0FFFF);
    localparam floor_t FloorMin = floor_t'(-17'sh10000);
    lane_bounds_t bounds;
    logic [FieldBits-1:0] field;
    logic [SigBits-1:0] sig;
    logic [4:0] right_shift;
    logic [WholeBits-1:0] whole;
    logic fraction;
    logic signed [WideBits-1:0] up;
    floor_t down;
    field = score[30:FracBits];
    sig = {field != '0, score[FracBits-1:0]};
    right_shift = 5'(FieldWhole - field);
    whole = WholeBits'(sig >> right_shift);
    fraction = (sig & ~({SigBits{1'b1}} << right_shift)) != '0;
    if (field < FieldOne) begin
      whole = '0;
      fraction = sig != '0;
    end
    if (score[31]) begin
      up   = -WideBits'(whole);
      down = -FloorWidth'(whole) - FloorWidth'(fraction);
    end else begin
      up   = WideBits'(whole) + WideBits'(fraction);
      down = FloorWidth'(whole);
    end
    bounds.live   = 1'b1;
    bounds.poison = 1'b0;
    if (field >= FieldSaturate) begin
      bounds.ceiling = score[31] ? CeilingMin : CeilingMax;
      bounds.floor   = score[31] ? FloorMin : FloorMax;
    end else begin
      if (up > WideBits'(CeilingMax)) bounds.ceiling = CeilingMax;
      else if (up < WideBits'(CeilingMin)) bounds.ceiling = CeilingMin;
      else bounds.ceiling = runmax_t'(up);
      bounds.floor = down;
    end
    return bounds;
  endfunction

endpackage
