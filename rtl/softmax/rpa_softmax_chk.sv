// Protocol and ownership rules of the online softmax.
module rpa_softmax_chk
  import rpa_pkg::*;
#(
    localparam int unsigned HeadCountWidth = HeadWidth + 1,
    localparam int unsigned PageCountWidth = 32
) (
    input logic clk,
    input logic rst_n,

    // COMPUTE JOB
    input logic                      job_active,
    input tag_t                      job_tag,
    input logic [HeadCountWidth-1:0] heads,

    // SCORES
    input logic  score_valid,
    input logic  score_ready,
    input mark_e score_mark,
    input tag_t  score_tag,
    input head_t score_head,
    input row_t  score_token,
    input logic  score_pair,
    input logic  score_last,
    input fp32_t score0,
    input fp32_t score1,

    // P TILES
    input logic                      tile_we,
    input logic                      tile_wbuf,
    input head_t                     tile_whead,
    input logic                      tile_wpair,
    input logic                      tile_zero0,
    input logic                      tile_zero1,
    input logic   [ProbSigWidth-1:0] tile_sig0,
    input logic   [ProbSigWidth-1:0] tile_sig1,
    input logic                      tile_valid,
    input logic                      tile_ready,
    input mark_e                     tile_mark,
    input tag_t                      tile_tag,
    input logic                      tile_buffer,
    input shift_t [    NumHeads-1:0] tile_shift,
    input logic   [    NumHeads-1:0] tile_fresh,

    // HEAD STATE
    input logic                   state_valid,
    input logic                   state_ready,
    input mark_e                  state_mark,
    input tag_t                   state_tag,
    input runmax_t [NumHeads-1:0] state_runmax,
    input fp32_t   [NumHeads-1:0] state_sum,
    input logic    [NumHeads-1:0] state_empty,
    input logic    [NumHeads-1:0] state_poison,

    // INTERNAL STATE
    input logic [1:0] tile_free,
    input logic [1:0] tile_done,
    input logic       start,
    input logic       alloc_tile,
    input logic       sum_in_valid,
    input logic       sum_out_valid,
    input logic       update_valid
);

  localparam int unsigned ScorePayloadWidth = $bits(
      {score_mark, score_tag, score_head, score_token, score_pair, score_last, score0, score1}
  );
  localparam int unsigned TilePayloadWidth = $bits(
      {tile_mark, tile_tag, tile_buffer, tile_shift, tile_fresh}
  );
  localparam int unsigned StatePayloadWidth = $bits(
      {state_mark, state_tag, state_runmax, state_sum, state_empty, state_poison}
  );

  logic score_take;
  logic score_data;
  logic score_marker;
  logic tile_handoff;
  logic tile_marker;
  logic state_handoff;

  assign score_take = score_valid && score_ready;
  assign score_data = score_take && score_mark == MARK_DATA;
  assign score_marker = score_take && score_mark != MARK_DATA;
  assign tile_handoff = tile_valid && tile_ready && tile_mark == MARK_DATA;
  assign tile_marker = tile_valid && tile_ready && tile_mark != MARK_DATA;
  assign state_handoff = state_valid && state_ready;

  // HANDSHAKES
  rpa_handshake_chk #(
      .Width(ScorePayloadWidth)
  ) u_score_handshake (
      .clk(clk),
      .rst_n(rst_n),
      .valid(score_valid),
      .ready(score_ready),
      .payload({
        score_mark, score_tag, score_head, score_token, score_pair, score_last, score0, score1
      })
  );

  rpa_handshake_chk #(
      .Width(TilePayloadWidth)
  ) u_tile_handshake (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (tile_valid),
      .ready  (tile_ready),
      .payload({tile_mark, tile_tag, tile_buffer, tile_shift, tile_fresh})
  );

  rpa_handshake_chk #(
      .Width(StatePayloadWidth)
  ) u_state_handshake (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (state_valid),
      .ready  (state_ready),
      .payload({state_mark, state_tag, state_runmax, state_sum, state_empty, state_poison})
  );

  ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(score_ready));

  tile_write_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tile_we));

  // JOB TAGS
  score_taken_for_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      score_take |-> job_active && score_tag == job_tag);

  tile_tag_of_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      tile_valid |-> job_active && tile_tag == job_tag);

  state_tag_of_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_valid |-> job_active && state_tag == job_tag);

  // SCORE SHAPE
  score_head_in_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      score_data |-> HeadCountWidth'(score_head) + HeadCountWidth'(score_pair) < heads);

  score_pair_even :
  assert property (@(posedge clk) disable iff (!rst_n) score_data && score_pair |-> !score_head[0]);

  // TILE BUFFER OWNERSHIP
  // A buffer belongs to the value accumulator from the cycle its page item is
  // raised until the item is taken.
  logic [1:0] owned;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned <= '0;
    end else begin
      for (int buffer = 0; buffer < 2; buffer++) begin
        if (tile_valid && tile_mark == MARK_DATA && tile_buffer == 1'(buffer))
          owned[buffer] <= 1'b1;
        if (tile_handoff && tile_buffer == 1'(buffer)) owned[buffer] <= 1'b0;
      end
    end
  end

  tile_write_not_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      tile_we |-> !owned[tile_wbuf]
          && !(tile_valid && tile_mark == MARK_DATA && tile_buffer == tile_wbuf));

  tile_write_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) tile_we |-> !tile_free[tile_wbuf]);

  tile_write_in_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      tile_we |-> HeadCountWidth'(tile_whead) + HeadCountWidth'(tile_wpair) < heads
          && !tile_whead[0]);

  tile_free_not_done :
  assert property (@(posedge clk) disable iff (!rst_n) (tile_free & tile_done) == '0);

  start_on_free_tile :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> tile_free[alloc_tile]);

  handoff_of_done_tile :
  assert property (@(posedge clk) disable iff (!rst_n) tile_handoff |-> tile_done[tile_buffer]);

  // PROBABILITY FORMAT
  // T[j] is at least 2^23 and Q at least 2^24, so every live probability
  // leaves the exponential with its top significand bit set.
  live_prob_normalized :
  assert property (@(posedge clk) disable iff (!rst_n)
      tile_we |-> (tile_zero0 || tile_sig0[ProbSigWidth-1])
          && (!tile_wpair || tile_zero1 || tile_sig1[ProbSigWidth-1]));

  // MARKERS AND PAGE COUNTS
  logic page_open;
  logic tile_marker_due;
  logic state_due;
  mark_e pending_mark;
  logic [PageCountWidth-1:0] pages_in;
  logic [PageCountWidth-1:0] pages_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      page_open       <= 1'b0;
      tile_marker_due <= 1'b0;
      state_due       <= 1'b0;
      pending_mark    <= MARK_END;
      pages_in        <= '0;
      pages_out       <= '0;
    end else begin
      if (score_data) begin
        page_open <= !score_last;
        if (score_last) pages_in <= pages_in + 1'b1;
      end
      if (tile_handoff) pages_out <= pages_out + 1'b1;
      if (score_marker) begin
        page_open       <= 1'b0;
        tile_marker_due <= 1'b1;
        state_due       <= 1'b1;
        pending_mark    <= score_mark;
      end
      if (tile_marker) begin
        tile_marker_due <= 1'b0;
        pages_in        <= '0;
        pages_out       <= '0;
      end
      if (state_handoff) state_due <= 1'b0;
    end
  end

  end_after_whole_pages :
  assert property (@(posedge clk) disable iff (!rst_n)
      score_marker && score_mark == MARK_END |-> !page_open);

  one_marker_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      score_marker |-> !tile_marker_due && !state_due);

  tile_marker_follows_scores :
  assert property (@(posedge clk) disable iff (!rst_n)
      tile_valid && tile_mark != MARK_DATA |-> tile_marker_due && tile_mark == pending_mark);

  state_follows_scores :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_valid |-> state_due && state_mark == pending_mark);

  pages_not_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) pages_out <= pages_in);

  every_page_handed_over :
  assert property (@(posedge clk) disable iff (!rst_n)
      tile_marker |-> pages_out == pages_in && tile_done == '0);

  // PAGE SUM PIPELINE
  page_sum_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      sum_in_valid |-> ##AlignSumLatency sum_out_valid);

  update_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      sum_out_valid |-> ##ScaleAddLatency update_valid);

endmodule

bind rpa_softmax rpa_softmax_chk u_softmax_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .job_active   (compute_job.active),
    .job_tag      (compute_job.tag),
    .heads        (heads),
    .score_valid  (scores.valid),
    .score_ready  (scores.ready),
    .score_mark   (scores.mark),
    .score_tag    (scores.tag),
    .score_head   (scores.head),
    .score_token  (scores.token),
    .score_pair   (scores.pair),
    .score_last   (scores.last),
    .score0       (scores.score0),
    .score1       (scores.score1),
    .tile_we      (prob_tiles.we),
    .tile_wbuf    (prob_tiles.wbuf),
    .tile_whead   (prob_tiles.whead),
    .tile_wpair   (prob_tiles.wpair),
    .tile_zero0   (prob_tiles.wprob0.zero),
    .tile_zero1   (prob_tiles.wprob1.zero),
    .tile_sig0    (prob_tiles.wprob0.sig),
    .tile_sig1    (prob_tiles.wprob1.sig),
    .tile_valid   (prob_tiles.valid),
    .tile_ready   (prob_tiles.ready),
    .tile_mark    (prob_tiles.mark),
    .tile_tag     (prob_tiles.tag),
    .tile_buffer  (prob_tiles.buffer),
    .tile_shift   (prob_tiles.shift),
    .tile_fresh   (prob_tiles.fresh),
    .state_valid  (head_state.valid),
    .state_ready  (head_state.ready),
    .state_mark   (head_state.mark),
    .state_tag    (head_state.tag),
    .state_runmax (head_state.runmax),
    .state_sum    (head_state.sum),
    .state_empty  (head_state.empty),
    .state_poison (head_state.poison),
    .tile_free    (tile_free),
    .tile_done    (tile_done),
    .start        (start),
    .alloc_tile   (alloc_tile),
    .sum_in_valid (u_sum.sum_in_valid),
    .sum_out_valid(u_sum.sum_out_valid),
    .update_valid (u_sum.update_valid)
);
