// Tile, head state and ownership rules of the online softmax.
module rpa_softmax_chk
  import rpa_pkg::*;
  import rpa_softmax_pkg::*;
#(
    localparam int unsigned PageCountWidth = 32
) (
    input logic clk,
    input logic rst_n,

    // COMPUTE JOB
    input logic                      job_active,
    input tag_t                      job_tag,
    input logic [HeadCountWidth-1:0] heads,

    // SCORE LINK AND SKID BUFFER
    input logic  link_valid,
    input logic  link_ready,
    input mark_e link_mark,
    input logic  link_close,

    // SCORES TAKEN
    input logic  score_valid,
    input logic  score_ready,
    input mark_e score_mark,
    input logic  score_last,

    // P TILES
    input logic   [         1:0] tile_we,
    input logic                  tile_wbuf,
    input head_t  [         1:0] tile_whead,
    input row_t   [         1:0] tile_wtoken,
    input prob_t  [         1:0] tile_wprob,
    input logic                  tile_valid,
    input logic                  tile_ready,
    input mark_e                 tile_mark,
    input tag_t                  tile_tag,
    input logic                  tile_buffer,
    input shift_t [NumHeads-1:0] tile_shift,
    input logic   [NumHeads-1:0] tile_fresh,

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
    input logic                                group_push,
    input logic                                group_valid,
    input logic                                reading,
    input logic                                issue_last,
    input logic [PairWidth-1:0]                read_pair,
    input logic [          1:0]                tile_free,
    input logic [          1:0]                tile_done,
    input logic                                allocate,
    input logic                                alloc_tile,
    input logic                                sum_in_valid,
    input logic                                sum_in_first,
    input logic [PairWidth-1:0]                sum_in_pair,
    input logic [    Lanes-1:0][NexpWidth-1:0] sum_base,
    input logic                                update_in_valid,
    input logic                                update_valid
);

  localparam int unsigned TilePayloadWidth = $bits(
      {tile_mark, tile_tag, tile_buffer, tile_shift, tile_fresh}
  );
  localparam int unsigned StatePayloadWidth = $bits(
      {state_mark, state_tag, state_runmax, state_sum, state_empty, state_poison}
  );

  logic score_data;
  logic score_marker;
  logic tile_handoff;
  logic tile_marker;
  logic state_handoff;

  assign score_data = score_valid && score_ready && score_mark == MARK_DATA;
  assign score_marker = score_valid && score_ready && score_mark != MARK_DATA;
  assign tile_handoff = tile_valid && tile_ready && tile_mark == MARK_DATA;
  assign tile_marker = tile_valid && tile_ready && tile_mark != MARK_DATA;
  assign state_handoff = state_valid && state_ready;

  // HANDSHAKES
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

  // SCORE SKID
  // The skid buffer's own checker ties the registered ready to the room and
  // to close. Here close must be asserted whenever no job is active and from
  // the job's marker until active falls.
  logic link_marker_seen;

  always_ff @(posedge clk) begin
    if (!rst_n || !job_active) begin
      link_marker_seen <= 1'b0;
    end else if (link_valid && link_ready && link_mark != MARK_DATA) begin
      link_marker_seen <= 1'b1;
    end
  end

  score_link_close :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_close == (!job_active || link_marker_seen
          || (link_valid && link_ready && link_mark != MARK_DATA)));

  tile_write_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tile_we));

  // JOB TAGS
  tile_tag_of_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      tile_valid |-> job_active && tile_tag == job_tag);

  state_tag_of_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_valid |-> job_active && state_tag == job_tag);

  // TILE WRITES
  // The two writes of a cycle are heads 2p and 2p + 1 of one token, which the
  // tile owner places in different macros.
  tile_write_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      tile_we[1] |-> tile_we[0] && tile_whead[0][0] == 1'b0
          && tile_whead[1] == tile_whead[0] + head_t'(1) && tile_wtoken[1] == tile_wtoken[0]);

  tile_write_in_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      tile_we[0] |-> HeadCountWidth'(tile_whead[0]) + HeadCountWidth'(tile_we[1]) < heads);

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
      tile_we[0] |-> !owned[tile_wbuf]
          && !(tile_valid && tile_mark == MARK_DATA && tile_buffer == tile_wbuf));

  tile_write_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) tile_we[0] |-> !tile_free[tile_wbuf]);

  tile_free_not_done :
  assert property (@(posedge clk) disable iff (!rst_n) (tile_free & tile_done) == '0);

  allocate_free_tile :
  assert property (@(posedge clk) disable iff (!rst_n) allocate |-> tile_free[alloc_tile]);

  handoff_of_done_tile :
  assert property (@(posedge clk) disable iff (!rst_n) tile_handoff |-> tile_done[tile_buffer]);

  // PROBABILITY FORMAT
  // T[j] is at least 2^23 and Q at least 2^24, so every live probability
  // leaves the exponential with its top significand bit set. A zero that is
  // not attended carries no exponent.
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    live_prob_normalized :
    assert property (@(posedge clk) disable iff (!rst_n)
        tile_we[lane] |-> tile_wprob[lane].zero || tile_wprob[lane].sig[ProbSigWidth-1]);

    unattended_is_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        tile_we[lane] && !tile_wprob[lane].attended |-> tile_wprob[lane].zero
            && tile_wprob[lane].nexp == '0 && tile_wprob[lane].sig == '0);

    // The exponent of the page's largest score bounds every other one.
    exponent_base_holds :
    assert property (@(posedge clk) disable iff (!rst_n)
        sum_in_valid && !tile_wprob[lane].zero |->
            NexpWidth'(tile_wprob[lane].nexp) >= sum_base[lane]);
  end

  // HEAD PAIR FLOW
  group_push_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) group_push |-> !group_valid);

  // The page sums take the context of a head pair while the reader still
  // issues that pair.
  sum_context_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      sum_in_valid && sum_in_first |-> reading && !issue_last && read_pair == sum_in_pair);

  update_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_in_valid |-> ##ScaleAddLatency update_valid);

  // MARKERS AND PAGE COUNTS
  logic tile_marker_due;
  logic state_due;
  mark_e pending_mark;
  logic [PageCountWidth-1:0] pages_in;
  logic [PageCountWidth-1:0] pages_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tile_marker_due <= 1'b0;
      state_due       <= 1'b0;
      pending_mark    <= MARK_END;
      pages_in        <= '0;
      pages_out       <= '0;
    end else begin
      if (score_data && score_last) pages_in <= pages_in + 1'b1;
      if (tile_handoff) pages_out <= pages_out + 1'b1;
      if (score_marker) begin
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

endmodule

bind rpa_softmax rpa_softmax_chk u_softmax_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .job_active     (compute_job.active),
    .job_tag        (compute_job.tag),
    .heads          (heads),
    .link_valid     (scores.valid),
    .link_ready     (scores.ready),
    .link_mark      (scores.mark),
    .link_close     (link_close),
    .score_valid    (score_beat.valid),
    .score_ready    (score_beat.ready),
    .score_mark     (score_beat.mark),
    .score_last     (score_beat.last),
    .tile_we        (prob_tiles.we),
    .tile_wbuf      (prob_tiles.wbuf),
    .tile_whead     (prob_tiles.whead),
    .tile_wtoken    (prob_tiles.wtoken),
    .tile_wprob     (prob_tiles.wprob),
    .tile_valid     (prob_tiles.valid),
    .tile_ready     (prob_tiles.ready),
    .tile_mark      (prob_tiles.mark),
    .tile_tag       (prob_tiles.tag),
    .tile_buffer    (prob_tiles.buffer),
    .tile_shift     (prob_tiles.shift),
    .tile_fresh     (prob_tiles.fresh),
    .state_valid    (head_state.valid),
    .state_ready    (head_state.ready),
    .state_mark     (head_state.mark),
    .state_tag      (head_state.tag),
    .state_runmax   (head_state.runmax),
    .state_sum      (head_state.sum),
    .state_empty    (head_state.empty),
    .state_poison   (head_state.poison),
    .group_push     (u_intake.complete_q2),
    .group_valid    (group_valid),
    .reading        (u_reader.reading),
    .issue_last     (u_reader.issue_last),
    .read_pair      (u_reader.read_pair),
    .tile_free      (tile_free),
    .tile_done      (tile_done),
    .allocate       (allocate),
    .alloc_tile     (alloc_tile),
    .sum_in_valid   (exp_valid),
    .sum_in_first   (exp_first),
    .sum_in_pair    (exp_side.pair),
    .sum_base       (u_sum.base),
    .update_in_valid(u_sum.update_in_valid),
    .update_valid   (u_sum.update_valid)
);
