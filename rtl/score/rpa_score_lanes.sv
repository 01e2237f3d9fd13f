// Lane products of one query row and one key row, with NaN and infinity flags per half.
module rpa_score_lanes
  import rpa_pkg::*;
#(
    parameter int unsigned ProdWidth = 16,
    parameter int unsigned LaneExpWidth = 10,
    localparam int unsigned ElemWidth = 16,
    localparam int unsigned ByteWidth = 8,
    localparam int unsigned RowBits = NumLanes * ElemWidth,
    localparam int unsigned NumHalves = 2
) (
    input  logic                                   clk,
    input  fmt_e                                   fmt,
    input  logic                                   dim128,
    input  logic [  RowBits-1:0]                   query_row,
    input  logic [  RowBits-1:0]                   key_row,
    output logic [ NumLanes-1:0]                   lane_sign,
    output logic [ NumLanes-1:0][   ProdWidth-1:0] lane_prod,
    output logic [ NumLanes-1:0][LaneExpWidth-1:0] lane_exp,
    output logic [NumHalves-1:0]                   half_nan,
    output logic [NumHalves-1:0]                   half_pos_inf,
    output logic [NumHalves-1:0]                   half_neg_inf
);

  localparam int unsigned HalfLanes = NumLanes / NumHalves;
  localparam int unsigned DecSigWidth = 8;
  localparam int unsigned DecExpWidth = 9;

  // Zero and special lanes take the most negative exponent to stay out of the Emax search.
  localparam logic [LaneExpWidth-1:0] DeadExp = {1'b1, {(LaneExpWidth - 1) {1'b0}}};

  logic [NumLanes-1:0] sign_d;
  logic [NumLanes-1:0][ProdWidth-1:0] prod_d;
  logic [NumLanes-1:0][LaneExpWidth-1:0] exp_d;
  logic [NumLanes-1:0] nan_d;
  logic [NumLanes-1:0] inf_d;
  logic [NumHalves-1:0] half_nan_d;
  logic [NumHalves-1:0] half_pos_inf_d;
  logic [NumHalves-1:0] half_neg_inf_d;

  // PER-LANE PRODUCTS
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    localparam int unsigned ShortLane = (lane >= HalfLanes) ? lane - HalfLanes : lane;

    logic [ElemWidth-1:0] key_bf16;
    logic [ByteWidth-1:0] key_fp8;
    logic [ElemWidth-1:0] key_elem;
    logic query_sign;
    logic [DecSigWidth-1:0] query_sig;
    logic signed [DecExpWidth-1:0] query_exp;
    logic query_nan;
    logic query_inf;
    logic key_sign;
    logic [DecSigWidth-1:0] key_sig;
    logic signed [DecExpWidth-1:0] key_exp;
    logic key_nan;
    logic key_inf;
    logic live;

    // At d = 64 the upper lanes hold a second head against the same key elements.
    assign key_bf16 = dim128 ? key_row[ElemWidth*lane+:ElemWidth]
                             : key_row[ElemWidth*ShortLane+:ElemWidth];
    assign key_fp8 = dim128 ? key_row[ByteWidth*lane+:ByteWidth]
                            : key_row[ByteWidth*ShortLane+:ByteWidth];
    assign key_elem = (fmt == FMT_BF16) ? key_bf16 : ElemWidth'(key_fp8);

    rpa_elem_decode u_query_decode (
        .fmt    (FMT_BF16),
        .element(query_row[ElemWidth*lane+:ElemWidth]),
        .sign   (query_sign),
        .sig    (query_sig),
        .exp    (query_exp),
        .nan    (query_nan),
        .inf    (query_inf)
    );

    rpa_elem_decode u_key_decode (
        .fmt    (fmt),
        .element(key_elem),
        .sign   (key_sign),
        .sig    (key_sig),
        .exp    (key_exp),
        .nan    (key_nan),
        .inf    (key_inf)
    );

    // Specials decode with a normal significand, and only a zero operand has a
    // zero significand.
    assign nan_d[lane] = query_nan || key_nan
        || (query_inf && (key_sig == '0)) || (key_inf && (query_sig == '0));
    assign inf_d[lane] = query_inf || key_inf;
    assign live = !(query_nan || key_nan || query_inf || key_inf)
        && (query_sig != '0) && (key_sig != '0);

    assign sign_d[lane] = query_sign ^ key_sign;
    assign prod_d[lane] = live ? ProdWidth'(query_sig * key_sig) : '0;
    assign exp_d[lane] = live ? LaneExpWidth'(query_exp) + LaneExpWidth'(key_exp) : DeadExp;
  end

  // SPECIAL VALUES PER HALF
  for (genvar half = 0; half < NumHalves; half++) begin : g_half
    logic [HalfLanes-1:0] nan_half;
    logic [HalfLanes-1:0] inf_half;
    logic [HalfLanes-1:0] sign_half;

    assign nan_half = nan_d[half*HalfLanes+:HalfLanes];
    assign inf_half = inf_d[half*HalfLanes+:HalfLanes];
    assign sign_half = sign_d[half*HalfLanes+:HalfLanes];
    assign half_nan_d[half] = |nan_half;
    assign half_pos_inf_d[half] = |(inf_half & ~sign_half);
    assign half_neg_inf_d[half] = |(inf_half & sign_half);
  end

  // STAGE REGISTER
  always_ff @(posedge clk) begin
    lane_sign    <= sign_d;
    lane_prod    <= prod_d;
    lane_exp     <= exp_d;
    half_nan     <= half_nan_d;
    half_pos_inf <= half_pos_inf_d;
    half_neg_inf <= half_neg_inf_d;
  end

endmodule
