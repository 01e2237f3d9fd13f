// Lane products of one key row, aligned to Emax and compressed to a few carry-save rows per half.
module rpa_score_lanes
  import rpa_pkg::*;
#(
    parameter  int unsigned Lanes       = NumLanes,
    parameter  int unsigned SumExpWidth = 9,
    parameter  int unsigned SumWidth    = 39,
    parameter  int unsigned Frac        = 15,
    parameter  int unsigned TreeRows    = 8,
    parameter  int unsigned CountWidth  = $clog2(Lanes / 2 + 1),
    parameter  int unsigned BlockLanes  = 16,
    localparam int unsigned ElemWidth   = 16,
    localparam int unsigned RowBits     = Lanes * ElemWidth / 2,
    localparam int unsigned QueryBits   = Lanes * ElemWidth,
    localparam int unsigned NumHalves   = 2,
    localparam int unsigned NumPairs    = Lanes / 2,
    localparam int unsigned NumBlocks   = Lanes / BlockLanes
) (
    input  logic                                                clk,
    input  logic [ NumPairs-1:0]                                bf16,
    input  logic [ NumPairs-1:0]                                sig_bf16,  // copy of bf16 for the multiplier operands
    input  logic [ NumPairs-1:0]                                second_half,
    input  logic [  RowBits-1:0]                                key_row,
    input  logic [QueryBits-1:0]                                query_row,
    input  logic [NumBlocks-1:0][SumExpWidth-1:0]               emax,
    output logic [NumHalves-1:0][   TreeRows-1:0][SumWidth-1:0] tree_rows,
    output logic [NumHalves-1:0][ CountWidth-1:0]               negatives,
    output logic [NumHalves-1:0]                                half_nan,
    output logic [NumHalves-1:0]                                half_pos_inf,
    output logic [NumHalves-1:0]                                half_neg_inf
);

  localparam int unsigned HalfLanes = Lanes / NumHalves;
  localparam int unsigned FieldWidth = 8;
  localparam int unsigned NibbleWidth = 4;
  localparam int unsigned NarrowWidth = 8 + NibbleWidth;
  localparam int unsigned ProdWidth = 16;
  localparam int unsigned AlignedWidth = ProdWidth + Frac;
  localparam int unsigned AmountWidth = $clog2(AlignedWidth + 1);  // all ones shifts everything out

  typedef logic [SumExpWidth-1:0] sum_exp_t;
  typedef logic [FieldWidth-1:0] field_t;
  typedef logic [SumExpWidth:0] distance_t;

  // Emax - query field - key field, from one carry-save step and a prefix
  // adder. A ripple carry here would be mapped to a chain of full-adder cells
  // that sits in front of the shifter.
  function automatic distance_t exp_distance(input sum_exp_t emax_value, input field_t query_field,
                                             input field_t key_field);
    distance_t a;
    distance_t b;
    distance_t c;
    distance_t sum_row;
    distance_t carry_row;
    a = distance_t'(emax_value);
    b = ~distance_t'(query_field);
    c = ~distance_t'(key_field);
    sum_row = a ^ b ^ c;
    carry_row = {sum_exp_t'((a & b) | (a & c) | (b & c)), 1'b1};
    return sum_row + carry_row + distance_t'(1);
  endfunction

  logic [Lanes-1:0] lane_sign;
  logic [Lanes-1:0] lane_nan;
  logic [Lanes-1:0] lane_inf;
  logic [Lanes-1:0][SumWidth-1:0] lane_row;

  // LANE PAIRS
  // FP8 keys give two 8 x 4 products. A BF16 key splits its significand over
  // the pair, and the even lane takes the exact 16-bit sum of both products.
  for (genvar pair = 0; pair < NumPairs; pair++) begin : g_pair
    localparam int unsigned Block = (2 * pair) / BlockLanes;

    logic [ElemWidth-1:0] query_pair;
    logic [ElemWidth-1:0] query_odd;
    logic [ElemWidth-1:0] key_bits;

    logic pair_sign;
    logic [7:0] pair_sig;
    logic [FieldWidth-1:0] pair_field;
    logic pair_nan;
    logic pair_inf;
    logic odd_sign;
    logic [7:0] odd_sig;
    logic [FieldWidth-1:0] odd_field;
    logic odd_nan;
    logic odd_inf;
    logic kb_sign;
    logic [7:0] kb_sig;
    logic [FieldWidth-1:0] kb_field;
    logic kb_nan;
    logic kb_inf;
    logic ke_sign;
    logic [7:0] ke_sig;
    logic [FieldWidth-1:0] ke_field;
    logic ke_nan;
    logic ke_inf;
    logic ko_sign;
    logic [7:0] ko_sig;
    logic [FieldWidth-1:0] ko_field;
    logic ko_nan;
    logic ko_inf;

    assign query_pair = second_half[pair] ? query_row[ElemWidth*(2*pair+1)+:ElemWidth]
                                    : query_row[ElemWidth*(2*pair)+:ElemWidth];
    assign query_odd = query_row[ElemWidth*(2*pair+1)+:ElemWidth];
    assign key_bits = key_row[ElemWidth*pair+:ElemWidth];

    // DECODE
    rpa_elem_decode u_query_pair (
        .fmt     (FMT_BF16),
        .element (query_pair),
        .sign    (pair_sign),
        .sig     (pair_sig),
        .field   (pair_field),
        .nan     (pair_nan),
        .infinite(pair_inf)
    );

    rpa_elem_decode u_query_odd (
        .fmt     (FMT_BF16),
        .element (query_odd),
        .sign    (odd_sign),
        .sig     (odd_sig),
        .field   (odd_field),
        .nan     (odd_nan),
        .infinite(odd_inf)
    );

    rpa_elem_decode u_key_bf16 (
        .fmt     (FMT_BF16),
        .element (key_bits),
        .sign    (kb_sign),
        .sig     (kb_sig),
        .field   (kb_field),
        .nan     (kb_nan),
        .infinite(kb_inf)
    );

    rpa_elem_decode u_key_even (
        .fmt     (FMT_FP8),
        .element ({8'h00, key_bits[7:0]}),
        .sign    (ke_sign),
        .sig     (ke_sig),
        .field   (ke_field),
        .nan     (ke_nan),
        .infinite(ke_inf)
    );

    rpa_elem_decode u_key_odd (
        .fmt     (FMT_FP8),
        .element ({8'h00, key_bits[15:8]}),
        .sign    (ko_sign),
        .sig     (ko_sig),
        .field   (ko_field),
        .nan     (ko_nan),
        .infinite(ko_inf)
    );

    // PRODUCTS
    logic [NibbleWidth-1:0] even_nibble;
    logic [NibbleWidth-1:0] odd_nibble;
    logic [7:0] odd_query_sig;
    logic [NarrowWidth-1:0] even_product;
    logic [NarrowWidth-1:0] odd_product;
    logic [ProdWidth-1:0] prod[2];

    assign even_nibble = sig_bf16[pair] ? kb_sig[7:4] : ke_sig[7:4];
    assign odd_nibble = sig_bf16[pair] ? kb_sig[3:0] : ko_sig[7:4];
    assign odd_query_sig = sig_bf16[pair] ? pair_sig : odd_sig;
    assign even_product = pair_sig * even_nibble;
    assign odd_product = odd_query_sig * odd_nibble;
    assign prod[0] = bf16[pair] ? {even_product, NibbleWidth'(0)} + ProdWidth'(odd_product)
                          : {even_product, NibbleWidth'(0)};
    assign prod[1] = bf16[pair] ? '0 : {odd_product, NibbleWidth'(0)};

    // SIGNS, EXPONENT SUMS AND SPECIAL VALUES
    logic [1:0] sign;
    logic [1:0] special;
    distance_t distance[2];
    logic even_key_zero;
    logic even_key_nan;
    logic even_key_inf;

    assign even_key_zero = bf16[pair] ? (kb_sig == '0) : (ke_sig == '0);
    assign even_key_nan = bf16[pair] ? kb_nan : ke_nan;
    assign even_key_inf = bf16[pair] && kb_inf;

    assign sign[0] = pair_sign ^ (bf16[pair] ? kb_sign : ke_sign);
    assign distance[0] = exp_distance(emax[Block], pair_field, bf16[pair] ? kb_field : ke_field);
    assign special[0] = pair_nan || pair_inf || even_key_nan || even_key_inf;
    assign lane_nan[2*pair] = pair_nan || even_key_nan || (pair_inf && even_key_zero)
        || (even_key_inf && (pair_sig == '0));
    assign lane_inf[2*pair] = pair_inf || even_key_inf;

    assign sign[1] = !bf16[pair] && (odd_sign ^ ko_sign);
    assign distance[1] = exp_distance(emax[Block], odd_field, ko_field);
    assign special[1] = !bf16[pair] && (odd_nan || odd_inf || ko_nan);
    assign lane_nan[2*pair+1] = !bf16[pair] && (odd_nan || ko_nan || (odd_inf && (ko_sig == '0)));
    assign lane_inf[2*pair+1] = !bf16[pair] && odd_inf;

    // ALIGNMENT
    // The product is shifted with zero fill and the sign applied after the
    // shift, which equals the sign-filled shift of the inverted product and
    // keeps the fill bits of the shifter constant. A special lane, or a shift
    // of the aligned width or more, leaves exactly zero.
    for (genvar side = 0; side < 2; side++) begin : g_align
      localparam int unsigned Lane = 2 * pair + side;

      logic [ AmountWidth-1:0] amount;
      logic [AlignedWidth-1:0] window;
      logic [AlignedWidth-1:0] aligned;

      assign amount = (special[side] || (distance[side][SumExpWidth:AmountWidth] != '0))
          ? '1 : distance[side][AmountWidth-1:0];
      assign window = {prod[side], Frac'(0)};
      assign aligned = (window >> amount) ^ {AlignedWidth{sign[side]}};
      assign lane_sign[Lane] = sign[side];
      assign lane_row[Lane] = SumWidth'(aligned);
    end

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_decode;
    assign unused_decode = ke_inf ^ ko_inf ^ (|ke_sig[3:0]) ^ (|ko_sig[3:0]);
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // HALF TREES
  logic [NumHalves-1:0][TreeRows-1:0][SumWidth-1:0] tree_rows_d;
  logic [NumHalves-1:0][CountWidth-1:0] negatives_d;
  logic [NumHalves-1:0] half_nan_d;
  logic [NumHalves-1:0] half_pos_inf_d;
  logic [NumHalves-1:0] half_neg_inf_d;

  for (genvar half = 0; half < NumHalves; half++) begin : g_half
    logic [HalfLanes-1:0][CountWidth-1:0] count_rows;
    logic [1:0][CountWidth-1:0] count_pair;
    logic [HalfLanes-1:0] sign_half;
    logic [HalfLanes-1:0] inf_half;

    rpa_csa_tree #(
        .Rows   (HalfLanes),
        .Width  (SumWidth),
        .OutRows(TreeRows)
    ) u_csa (
        .rows    (lane_row[half*HalfLanes+:HalfLanes]),
        .out_rows(tree_rows_d[half])
    );

    for (genvar lane = 0; lane < HalfLanes; lane++) begin : g_count
      assign count_rows[lane] = CountWidth'(lane_sign[half*HalfLanes+lane]);
    end

    rpa_csa_tree #(
        .Rows   (HalfLanes),
        .Width  (CountWidth),
        .OutRows(2)
    ) u_count (
        .rows    (count_rows),
        .out_rows(count_pair)
    );

    assign negatives_d[half] = count_pair[0] + count_pair[1];
    assign sign_half = lane_sign[half*HalfLanes+:HalfLanes];
    assign inf_half = lane_inf[half*HalfLanes+:HalfLanes];
    assign half_nan_d[half] = |lane_nan[half*HalfLanes+:HalfLanes];
    assign half_pos_inf_d[half] = |(inf_half & ~sign_half);
    assign half_neg_inf_d[half] = |(inf_half & sign_half);
  end

  // STAGE REGISTER
  always_ff @(posedge clk) begin
    tree_rows    <= tree_rows_d;
    negatives    <= negatives_d;
    half_nan     <= half_nan_d;
    half_pos_inf <= half_pos_inf_d;
    half_neg_inf <= half_neg_inf_d;
  end

endmodule
