// Query slot, staging read, job constant, output queue and marker rules of the score unit.
module rpa_score_unit_chk
  import rpa_pkg::*;
#(
    parameter int unsigned OutDepth = 14,
    parameter int unsigned CountWidth = 4,
    parameter int unsigned BeatCountWidth = 7,
    parameter int unsigned ConstWidth = 32
) (
    input logic clk,
    input logic rst_n,

    // COMPUTE JOB
    input logic job_active,
    input tag_t job_tag,
    input logic job_live,
    input fmt_e fmt,
    input logic dim128,

    // QUERY STREAM AND SLOTS
    input logic                       query_valid,
    input logic                       query_ready,
    input mark_e                      query_mark,
    input tag_t                       query_tag,
    input data_t                      query_data,
    input logic  [               1:0] slot_used,
    input tag_t                       slot_tag_0,
    input tag_t                       slot_tag_1,
    input logic  [BeatCountWidth-1:0] slot_beats_0,
    input logic  [BeatCountWidth-1:0] slot_beats_1,
    input logic  [               1:0] slot_mark,
    input logic                       query_complete,
    input logic                       store_re,
    input logic                       next_ready,
    input logic                       next_take,

    // K PAGES AND STAGING
    input logic                       page_valid,
    input logic                       page_ready,
    input mark_e                      page_mark,
    input tag_t                       page_tag,
    input logic  [StageSlotWidth-1:0] page_slot,
    input row_t                       page_first,
    input row_t                       page_last,
    input logic                       stage_ren,
    input logic  [ StageRowWidth-1:0] stage_addr,

    // JOB CONSTANT
    input logic                    const_ready,
    input logic                    const_capture,
    input logic   [ConstWidth-1:0] job_constant,
    input logic                    k_zero,
    input score_t                  constant_score,
    input logic                    half_one_constant,

    // OUTPUT
    input logic                    score_valid,
    input logic                    score_ready,
    input mark_e                   score_mark,
    input score_t                  score0,
    input score_t                  score1,
    input logic   [CountWidth-1:0] transfers_held,
    input logic   [CountWidth-1:0] scores_held,
    input logic                    transfer_push,
    input logic                    score_push,
    input logic                    marker_sent,
    input logic                    row_start
);

  localparam int unsigned MaxBeats = NumHeads * HeadDimMax * 16 / DataWidth;

  logic query_fire;
  logic page_fire;
  logic score_fire;

  assign query_fire = query_valid && query_ready;
  assign page_fire  = page_valid && page_ready;
  assign score_fire = score_valid && score_ready;

  // INPUT HANDSHAKES
  rpa_handshake_chk #(
      .Width($bits({query_mark, query_tag, query_data}))
  ) u_query_handshake (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (query_valid),
      .ready  (query_ready),
      .payload({query_mark, query_tag, query_data})
  );

  rpa_handshake_chk #(
      .Width($bits({page_mark, page_tag, page_slot, page_first, page_last}))
  ) u_page_handshake (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (page_valid),
      .ready  (page_ready),
      .payload({page_mark, page_tag, page_slot, page_first, page_last})
  );

  page_rows_ordered :
  assert property (@(posedge clk) disable iff (!rst_n)
      page_valid && (page_mark == MARK_DATA) |-> page_first <= page_last);

  // QUERY SLOTS
  // Two slots never hold one job, a slot takes no more than a whole query,
  // and a beat never follows the marker of its slot.
  logic [1:0] tag_hit;

  assign tag_hit = {
    slot_used[1] && (slot_tag_1 == query_tag), slot_used[0] && (slot_tag_0 == query_tag)
  };

  slot_tags_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      (slot_used == 2'b11) |-> (slot_tag_0 != slot_tag_1));

  slot_beats_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      (slot_beats_0 <= BeatCountWidth'(MaxBeats)) && (slot_beats_1 <= BeatCountWidth'(MaxBeats)));

  query_item_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      query_fire |-> (tag_hit != '0) || (slot_used != 2'b11));

  no_beat_after_marker :
  assert property (@(posedge clk) disable iff (!rst_n)
      query_fire && (query_mark == MARK_DATA) |-> (tag_hit & slot_mark) == '0);

  store_read_of_complete_query :
  assert property (@(posedge clk) disable iff (!rst_n) store_re |-> job_live && query_complete);

  next_taken_when_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) next_take |-> next_ready);

  // K PAGES AND STAGING READS
  // A read addresses the slot of the live page at the stream head.
  logic [StageSlotWidth-1:0] read_slot;

  always_comb begin
    if ((fmt == FMT_BF16) && dim128) begin
      read_slot = StageSlotWidth'(stage_addr[StageRowWidth-1]);
    end else if ((fmt == FMT_FP8) && !dim128) begin
      read_slot = stage_addr[StageRowWidth-1-:3];
    end else begin
      read_slot = StageSlotWidth'(stage_addr[StageRowWidth-1-:2]);
    end
  end

  page_taken_for_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      page_fire |-> job_active && (page_tag == job_tag));

  stage_read_of_live_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_ren |-> job_live && page_valid && (page_mark == MARK_DATA) && (page_tag == job_tag)
      && (read_slot == page_slot));

  stage_address_known :
  assert property (@(posedge clk) disable iff (!rst_n) stage_ren |-> !$isunknown(stage_addr));

  // JOB CONSTANT
  // C_sig is a plain 32-bit integer, zero exactly when K_SCALE is zero.
  localparam int unsigned ScoreHighBits = ScoreWidth - ConstWidth;

  constant_is_integer :
  assert property (@(posedge clk) disable iff (!rst_n)
      const_capture |-> !constant_score.poison && !constant_score.neg_inf
      && (constant_score.value[ScoreWidth-1-:ScoreHighBits] == '0));

  constant_zero_with_scale :
  assert property (@(posedge clk) disable iff (!rst_n)
      const_ready |-> ((job_constant == '0) == k_zero));

  constant_in_half_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !half_one_constant);

  // SCORES
  // At most one flag is set, and a flagged score has a zero value. A marker
  // carries zero scores.
  function automatic bit score_well_formed(input score_t score);
    return !(score.poison && score.neg_inf)
        && (!(score.poison || score.neg_inf) || (score.value == '0));
  endfunction

  data_scores_well_formed :
  assert property (@(posedge clk) disable iff (!rst_n)
      score_valid && (score_mark == MARK_DATA) |-> score_well_formed(
      score0
  ) && score_well_formed(
      score1
  ));

  marker_scores_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      score_valid && (score_mark != MARK_DATA) |-> (score0 == ScoreZero) && (score1 == ScoreZero));

  // OUTPUT QUEUES AND CREDITS
  // Every score in flight holds a reserved transfer entry.
  transfers_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) transfers_held <= CountWidth'(OutDepth));

  scores_within_transfers :
  assert property (@(posedge clk) disable iff (!rst_n) scores_held <= transfers_held);

  transfer_push_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      transfer_push |-> transfers_held < CountWidth'(OutDepth));

  score_push_has_record :
  assert property (@(posedge clk) disable iff (!rst_n) score_push |-> scores_held < transfers_held);

  // JOB END
  marker_after_last_score :
  assert property (@(posedge clk) disable iff (!rst_n)
      score_valid && (score_mark != MARK_DATA) |-> (transfers_held == '0) && (scores_held == '0));

  marker_frees_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      marker_sent |-> score_fire && ((slot_used[0] && (slot_tag_0 == job_tag))
      || (slot_used[1] && (slot_tag_1 == job_tag))));

  controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {query_ready, page_ready, stage_ren, score_valid, row_start}
  ));

  row_start_in_job :
  assert property (@(posedge clk) disable iff (!rst_n) row_start |-> job_active);

endmodule

bind rpa_score_unit rpa_score_unit_chk #(
    .OutDepth      (OutDepth),
    .CountWidth    (OutCountWidth),
    .BeatCountWidth(7),
    .ConstWidth    (ConstWidth)
) u_score_unit_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .job_active       (compute_job.active),
    .job_tag          (compute_job.tag),
    .job_live         (job_live),
    .fmt              (fmt),
    .dim128           (dim128),
    .query_valid      (query_in.valid),
    .query_ready      (query_in.ready),
    .query_mark       (query_in.mark),
    .query_tag        (query_in.tag),
    .query_data       (query_in.data),
    .slot_used        (u_query.slot_used),
    .slot_tag_0       (u_query.slot_tag[0]),
    .slot_tag_1       (u_query.slot_tag[1]),
    .slot_beats_0     (u_query.slot_beats[0]),
    .slot_beats_1     (u_query.slot_beats[1]),
    .slot_mark        (u_query.slot_mark),
    .query_complete   (query_complete),
    .store_re         (u_query.store_re),
    .next_ready       (next_ready),
    .next_take        (next_take),
    .page_valid       (key_pages.valid),
    .page_ready       (key_pages.ready),
    .page_mark        (key_pages.mark),
    .page_tag         (key_pages.tag),
    .page_slot        (key_pages.slot),
    .page_first       (key_pages.first),
    .page_last        (key_pages.last),
    .stage_ren        (key_stage.ren),
    .stage_addr       (key_stage.addr),
    .const_ready      (const_state == CONST_READY),
    .const_capture    (const_capture),
    .job_constant     (job_constant),
    .k_zero           (k_zero),
    .constant_score   (scaled[0]),
    .half_one_constant(scale_out_valid[1] && scale_out_constant[1]),
    .score_valid      (scores.valid),
    .score_ready      (scores.ready),
    .score_mark       (scores.mark),
    .score0           (scores.score0),
    .score1           (scores.score1),
    .transfers_held   (transfers_held),
    .scores_held      (scores_held),
    .transfer_push    (transfer_push),
    .score_push       (scale_out_valid[1]),
    .marker_sent      (marker_sent),
    .row_start        (row_start)
);
