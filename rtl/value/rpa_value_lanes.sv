// Forms 128 probability times value lanes and reduces each group of 16 tokens to one FP32 partial.
module rpa_value_lanes
  import rpa_pkg::*;
#(
    localparam int unsigned GroupElems = 8,
    localparam int unsigned ElemWidth  = 16
) (
    input logic clk,
    input logic rst_n,
    input fmt_e fmt,

    // SELECTED HEAD AND GROUP
    input logic                                                  in_valid,
    input prob_t [PageTokens-1:0]                                in_probs,
    input logic  [PageTokens-1:0][GroupElems-1:0][ElemWidth-1:0] in_values,

    // PARTIALS
    output logic  [GroupElems-1:0] out_valid,
    output fp32_t [GroupElems-1:0] out_sums
);

  localparam int unsigned DecodeSigWidth = 8;
  localparam int unsigned DecodeExpWidth = 9;
  localparam int unsigned LaneSigWidth = ProbSigWidth + DecodeSigWidth;
  localparam int unsigned LaneExpWidth = 12;
  localparam int unsigned PartialFrac = 4;
  localparam int unsigned ProbExpOffset = ProbSigWidth - 1;  // LSB weight 2^(-nexp - offset)

  typedef logic signed [LaneExpWidth-1:0] lane_exp_t;

  logic [PageTokens-1:0][GroupElems-1:0] value_sign;
  logic [PageTokens-1:0][GroupElems-1:0][DecodeSigWidth-1:0] value_sig;
  logic signed [DecodeExpWidth-1:0] value_exp[PageTokens][GroupElems];
  logic [PageTokens-1:0][GroupElems-1:0] value_nan;
  logic [PageTokens-1:0][GroupElems-1:0] value_inf;

  logic [GroupElems-1:0][PageTokens-1:0] sign_d;
  logic [GroupElems-1:0][PageTokens-1:0][LaneSigWidth-1:0] sig_d;
  logic [GroupElems-1:0][PageTokens-1:0][LaneExpWidth-1:0] exp_d;
  logic [GroupElems-1:0][PageTokens-1:0] nan_d;
  logic [GroupElems-1:0][PageTokens-1:0] inf_d;

  logic product_valid;
  logic [GroupElems-1:0][PageTokens-1:0] sign_q;
  logic [GroupElems-1:0][PageTokens-1:0][LaneSigWidth-1:0] sig_q;
  logic [GroupElems-1:0][PageTokens-1:0][LaneExpWidth-1:0] exp_q;
  logic [GroupElems-1:0][PageTokens-1:0] nan_q;
  logic [GroupElems-1:0][PageTokens-1:0] inf_q;

  // VALUE DECODE
  for (genvar token = 0; token < PageTokens; token++) begin : g_token
    for (genvar elem = 0; elem < GroupElems; elem++) begin : g_elem
      rpa_elem_decode u_decode (
          .fmt    (fmt),
          .element(in_values[token][elem]),
          .sign   (value_sign[token][elem]),
          .sig    (value_sig[token][elem]),
          .exp    (value_exp[token][elem]),
          .nan    (value_nan[token][elem]),
          .inf    (value_inf[token][elem])
      );
    end
  end

  // LANE PRODUCTS
  // A zero probability forces a zero lane, which keeps a masked token's stale
  // value (NaN and infinity included) out of the sum.
  always_comb begin
    for (int token = 0; token < PageTokens; token++) begin
      logic [ProbSigWidth-1:0] prob_sig;
      logic prob_live;
      lane_exp_t prob_exp;
      prob_live = !in_probs[token].zero;
      prob_sig  = prob_live ? in_probs[token].sig : '0;
      prob_exp  = -lane_exp_t'(in_probs[token].nexp) - lane_exp_t'(ProbExpOffset);
      for (int elem = 0; elem < GroupElems; elem++) begin
        sign_d[elem][token] = value_sign[token][elem];
        sig_d[elem][token] = LaneSigWidth'(prob_sig) * LaneSigWidth'(value_sig[token][elem]);
        exp_d[elem][token] = prob_exp + lane_exp_t'(value_exp[token][elem]);
        nan_d[elem][token] = prob_live
            && (value_nan[token][elem] || (value_inf[token][elem] && (prob_sig == '0)));
        inf_d[elem][token] = prob_live && value_inf[token][elem] && (prob_sig != '0);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_valid <= 1'b0;
    end else begin
      product_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      sign_q <= sign_d;
      sig_q  <= sig_d;
      exp_q  <= exp_d;
      nan_q  <= nan_d;
      inf_q  <= inf_d;
    end
  end

  // ALIGNED SUMS
  for (genvar elem = 0; elem < GroupElems; elem++) begin : g_sum
    rpa_align_sum #(
        .Lanes   (PageTokens),
        .SigWidth(LaneSigWidth),
        .ExpWidth(LaneExpWidth),
        .Frac    (PartialFrac)
    ) u_align_sum (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (product_valid),
        .lane_sign(sign_q[elem]),
        .lane_sig (sig_q[elem]),
        .lane_exp (exp_q[elem]),
        .lane_nan (nan_q[elem]),
        .lane_inf (inf_q[elem]),
        .out_valid(out_valid[elem]),
        .out_sum  (out_sums[elem])
    );
  end

endmodule
