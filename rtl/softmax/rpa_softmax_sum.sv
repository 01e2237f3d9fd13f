// Page sums of the probabilities, formed token by token, and the running sum of every head.
module rpa_softmax_sum
  import rpa_pkg::*;
  import rpa_softmax_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,  // job end

    // PROBABILITIES OF ONE HEAD PAIR IN TOKEN ORDER
    input logic                  in_valid,
    input logic                  in_first,     // token 0
    input logic                  in_last,      // token 15
    input logic  [PairWidth-1:0] in_pair,
    input logic                  in_present1,
    input prob_t [    Lanes-1:0] in_prob,

    // CONTEXT OF THE HEAD PAIR, SAMPLED WITH TOKEN 0
    input shift_t [Lanes-1:0]                group_shift,
    input logic   [Lanes-1:0][NexpWidth-1:0] group_nexp,

    output fp32_t [NumHeads-1:0] running_sum,
    output logic                 busy
);

  localparam int unsigned Frac = 4;
  localparam int unsigned AlignWidth = ProbSigWidth + Frac;
  localparam int unsigned TotalWidth = AlignWidth + RowWidth;
  localparam int unsigned DistanceWidth = ProbExpWidth;
  localparam int unsigned RoundExpWidth = NexpWidth + 2;
  localparam int unsigned ExpOffset = ProbSigWidth - 1 + Frac;

  typedef logic [TotalWidth-1:0] total_t;

  // CONTEXT
  shift_t [Lanes-1:0] shift;
  logic [Lanes-1:0][NexpWidth-1:0] nexp;

  always_ff @(posedge clk) begin
    if (in_valid && in_first) begin
      shift <= group_shift;
      nexp  <= group_nexp;
    end
  end

  // ALIGNED ACCUMULATION
  // The page's largest score fixes the largest probability exponent before
  // any probability arrives, so each one is aligned and added as it comes.
  logic [Lanes-1:0][NexpWidth-1:0] base;
  total_t [Lanes-1:0] accumulated;
  total_t [Lanes-1:0] total_d;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    logic [DistanceWidth-1:0] distance;
    logic [AlignWidth-1:0] aligned;
    total_t previous;

    assign base[lane] = in_first ? group_nexp[lane] : nexp[lane];
    assign distance   = in_prob[lane].nexp - base[lane][DistanceWidth-1:0];
    assign previous   = in_first ? '0 : accumulated[lane];

    always_comb begin
      aligned = {in_prob[lane].sig, Frac'(0)} >> distance;
      if (in_prob[lane].zero || distance >= DistanceWidth'(AlignWidth)) aligned = '0;
      total_d[lane] = previous + total_t'(aligned);
    end

    always_ff @(posedge clk) begin
      if (in_valid) accumulated[lane] <= total_d[lane];
    end
  end

  // ROUND, ONE HEAD A CYCLE
  logic round_pending;
  logic round_lane;
  logic round_present1;
  logic [PairWidth-1:0] round_pair;
  total_t [Lanes-1:0] round_total;
  logic [Lanes-1:0][NexpWidth-1:0] round_nexp;
  shift_t [Lanes-1:0] round_shift;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      round_pending <= 1'b0;
      round_lane    <= 1'b0;
    end else if (in_valid && in_last) begin
      round_pending <= 1'b1;
      round_lane    <= 1'b0;
    end else if (round_pending) begin
      round_pending <= !round_lane && round_present1;
      round_lane    <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_last) begin
      round_pair     <= in_pair;
      round_present1 <= in_present1;
      round_total    <= total_d;
      round_nexp     <= base;
      round_shift    <= shift;
    end
  end

  logic signed [RoundExpWidth-1:0] round_exp;
  fp32_t rounded;

  assign round_exp = -RoundExpWidth'(round_nexp[round_lane]) - RoundExpWidth'(ExpOffset);

  rpa_fp32_round #(
      .MagWidth(TotalWidth),
      .ExpWidth(RoundExpWidth)
  ) u_round (
      .sign     (1'b0),
      .magnitude(round_total[round_lane]),
      .exponent (round_exp),
      .result   (rounded)
  );

  logic   update_in_valid;
  head_t  update_head;
  fp32_t  page_sum;
  shift_t page_shift;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      update_in_valid <= 1'b0;
    end else begin
      update_in_valid <= round_pending;
    end
  end

  always_ff @(posedge clk) begin
    update_head <= {round_pair, round_lane};
    page_sum    <= rounded;
    page_shift  <= round_shift[round_lane];
  end

  // RUNNING SUM UPDATE
  // A head's sum stays +0 until its first live page, since every earlier page
  // adds +0, so the fresh page needs no copy path. 0 + sum is the sum exactly.
  logic update_valid;
  fp32_t updated;
  head_t [ScaleAddLatency-1:0] update_head_q;

  rpa_fp32_scale_add u_update (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (update_in_valid),
      .a        (running_sum[update_head]),
      .ka       (page_shift),
      .b        (page_sum),
      .kb       ('0),
      .out_valid(update_valid),
      .result   (updated)
  );

  always_ff @(posedge clk) begin
    update_head_q <= {update_head_q[ScaleAddLatency-2:0], update_head};
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      running_sum <= '0;
    end else if (update_valid) begin
      running_sum[update_head_q[ScaleAddLatency-1]] <= updated;
    end
  end

  // The scale-add pipeline keeps its own valid bits, and a job ends only
  // after they drain.
  logic [ScaleAddLatency-1:0] update_busy;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      update_busy <= '0;
    end else begin
      update_busy <= {update_busy[ScaleAddLatency-2:0], update_in_valid};
    end
  end

  assign busy = round_pending || update_in_valid || (update_busy != '0);

endmodule
