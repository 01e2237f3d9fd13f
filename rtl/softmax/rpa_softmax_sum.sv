// Page sums of the probabilities and the running sum update of every head.
module rpa_softmax_sum
  import rpa_pkg::*;
#(
    localparam int unsigned HeadCountWidth = HeadWidth + 1,
    localparam int unsigned PairWidth = HeadWidth - 1
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      clear,  // job end
    input logic [HeadCountWidth-1:0] heads,

    // PROBABILITIES IN HEAD-PAIR ORDER
    input logic                  in_valid,
    input logic                  in_pair,
    input logic                  in_tile,
    input logic  [PairWidth-1:0] in_pair_index,
    input row_t                  in_token,
    input prob_t                 in_prob0,
    input prob_t                 in_prob1,

    // PAGE SHIFTS OF EACH TILE BUFFER
    input shift_t [1:0][NumHeads-1:0] context_shift,

    output fp32_t [NumHeads-1:0] running_sum,
    output logic                 done,         // last head of a page updated
    output logic                 done_tile
);

  localparam int unsigned LaneExpWidth = 12;
  localparam int unsigned ProbExpOffset = ProbSigWidth - 1;
  localparam int unsigned SumFrac = 4;
  localparam row_t LastToken = row_t'(PageTokens - 1);

  typedef struct packed {
    logic [ProbSigWidth-1:0] sig;   // zero for a zero probability
    logic [ProbExpWidth-1:0] nexp;
  } entry_t;

  typedef struct packed {
    head_t head;
    logic  tile;
  } page_head_t;

  function automatic entry_t to_entry(input prob_t prob);
    entry_t entry;
    entry.sig  = prob.zero ? '0 : prob.sig;
    entry.nexp = prob.nexp;
    return entry;
  endfunction

  // TOKEN COLLECTION
  // The even head of a pair is summed as its last token arrives. The odd
  // head is copied aside and summed one cycle later, because the next pair
  // starts overwriting the collection registers at once.
  entry_t [PageTokens-2:0] even_entries;
  entry_t [PageTokens-2:0] odd_entries;
  entry_t [PageTokens-1:0] odd_snapshot;
  logic odd_pending;
  page_head_t odd_tag;
  logic page_end;

  assign page_end = in_valid && (in_token == LastToken);

  always_ff @(posedge clk) begin
    if (in_valid && !page_end) begin
      even_entries[in_token] <= to_entry(in_prob0);
      odd_entries[in_token]  <= to_entry(in_prob1);
    end
    if (page_end) begin
      odd_snapshot <= {to_entry(in_prob1), odd_entries};
      odd_tag      <= '{head: {in_pair_index, 1'b1}, tile: in_tile};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      odd_pending <= 1'b0;
    end else begin
      odd_pending <= page_end && in_pair;
    end
  end

  // PAGE SUM
  entry_t [PageTokens-1:0] sum_entries;
  page_head_t sum_tag;
  logic sum_in_valid;
  logic [PageTokens-1:0] lane_sign;
  logic [PageTokens-1:0][ProbSigWidth-1:0] lane_sig;
  logic [PageTokens-1:0][LaneExpWidth-1:0] lane_exp;
  logic sum_out_valid;
  fp32_t page_sum;

  always_comb begin
    if (odd_pending) begin
      sum_entries = odd_snapshot;
      sum_tag = odd_tag;
    end else begin
      sum_entries = {to_entry(in_prob0), even_entries};
      sum_tag = '{head: {in_pair_index, 1'b0}, tile: in_tile};
    end
    for (int token = 0; token < PageTokens; token++) begin
      lane_sig[token] = sum_entries[token].sig;
      lane_exp[token] = -LaneExpWidth'(sum_entries[token].nexp) - LaneExpWidth'(ProbExpOffset);
    end
  end

  assign sum_in_valid = odd_pending || page_end;
  assign lane_sign = '0;

  rpa_align_sum #(
      .Lanes   (PageTokens),
      .SigWidth(ProbSigWidth),
      .ExpWidth(LaneExpWidth),
      .Frac    (SumFrac)
  ) u_page_sum (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sum_in_valid),
      .lane_sign(lane_sign),
      .lane_sig (lane_sig),
      .lane_exp (lane_exp),
      .lane_nan ('0),
      .lane_inf ('0),
      .out_valid(sum_out_valid),
      .out_sum  (page_sum)
  );

  page_head_t [AlignSumLatency-1:0] sum_tag_q;

  always_ff @(posedge clk) begin
    sum_tag_q <= {sum_tag_q[AlignSumLatency-2:0], sum_tag};
  end

  // RUNNING SUM UPDATE
  // A head's sum stays +0 until its first live page, since every earlier page
  // adds +0, so the fresh page needs no copy path. 0 + sum is the sum exactly.
  page_head_t update_tag;
  fp32_t previous;
  shift_t previous_shift;
  logic update_valid;
  fp32_t updated;

  assign update_tag = sum_tag_q[AlignSumLatency-1];
  assign previous = running_sum[update_tag.head];
  assign previous_shift = context_shift[update_tag.tile][update_tag.head];

  rpa_fp32_scale_add u_update (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sum_out_valid),
      .a        (previous),
      .ka       (previous_shift),
      .b        (page_sum),
      .kb       ('0),
      .out_valid(update_valid),
      .result   (updated)
  );

  page_head_t [ScaleAddLatency-1:0] update_tag_q;

  always_ff @(posedge clk) begin
    update_tag_q <= {update_tag_q[ScaleAddLatency-2:0], update_tag};
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      running_sum <= '0;
    end else if (update_valid) begin
      running_sum[update_tag_q[ScaleAddLatency-1].head] <= updated;
    end
  end

  assign done = update_valid
      && (HeadCountWidth'(update_tag_q[ScaleAddLatency-1].head) == heads - HeadCountWidth'(1));
  assign done_tile = update_tag_q[ScaleAddLatency-1].tile;

endmodule
