// Stream, credit, marker and masking rules of the score unit.
module rpa_score_unit_chk
  import rpa_pkg::*;
#(
    parameter int unsigned OutDepth = 14,
    parameter int unsigned CreditWidth = 4
) (
    input logic clk,
    input logic rst_n,

    // COMPUTE JOB
    input logic       job_active,
    input tag_t       job_tag,
    input fmt_e       job_fmt,
    input logic       job_dim128,
    input logic [3:0] job_heads,

    // QUERY STREAM
    input logic  query_valid,
    input logic  query_ready,
    input mark_e query_mark,
    input tag_t  query_tag,
    input data_t query_data,

    // K PAGES AND STAGING
    input logic                       page_valid,
    input logic                       page_ready,
    input mark_e                      page_mark,
    input tag_t                       page_tag,
    input logic  [StageSlotWidth-1:0] page_slot,
    input row_t                       page_first,
    input row_t                       page_last,
    input logic                       page_start,  // first row of a page taken up
    input logic                       page_drop,   // page retired unread after a query ABORT
    input logic                       stage_ren,
    input logic  [StageAddrWidth-1:0] stage_addr,

    // SCORE STREAM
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

    // INTERNAL
    input logic                   issue,
    input logic [CreditWidth-1:0] credits_used,
    input logic                   out_push,
    input logic                   out_push_ready,
    input logic                   row_push,
    input logic                   row_push_ready,
    input logic                   row_start
);

  localparam int unsigned PageQueueDepth = 4;
  localparam int unsigned PageSelWidth = $clog2(PageQueueDepth);
  localparam int unsigned ScoreCountWidth = 8;

  logic query_fire;
  logic page_fire;
  logic score_fire;
  logic score_data_fire;
  logic score_marker_fire;

  assign query_fire = query_valid && query_ready;
  assign page_fire = page_valid && page_ready;
  assign score_fire = score_valid && score_ready;
  assign score_data_fire = score_fire && (score_mark == MARK_DATA);
  assign score_marker_fire = score_fire && (score_mark != MARK_DATA);

  // HANDSHAKES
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

  rpa_handshake_chk #(
      .Width($bits(
          {score_mark, score_tag, score_head, score_token, score_pair, score_last, score0, score1}
      ))
  ) u_score_handshake (
      .clk(clk),
      .rst_n(rst_n),
      .valid(score_valid),
      .ready(score_ready),
      .payload({
        score_mark, score_tag, score_head, score_token, score_pair, score_last, score0, score1
      })
  );

  // JOB TAGS
  query_taken_for_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      query_fire |-> job_active && (query_tag == job_tag));

  page_taken_for_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      page_fire |-> job_active && (page_tag == job_tag));

  score_for_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      score_valid |-> job_active && (score_tag == job_tag));

  ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {query_ready, page_ready, stage_ren, row_start}
  ));

  // CREDITS
  credits_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) credits_used <= CreditWidth'(OutDepth));

  issue_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> credits_used < CreditWidth'(OutDepth));

  out_push_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_push_ready);

  row_push_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) row_push |-> row_push_ready);

  // ONE MARKER PER JOB
  logic marker_done;

  always_ff @(posedge clk) begin
    if (!rst_n || !job_active) begin
      marker_done <= 1'b0;
    end else if (score_marker_fire) begin
      marker_done <= 1'b1;
    end
  end

  nothing_after_marker :
  assert property (@(posedge clk) disable iff (!rst_n) marker_done |-> !score_valid);

  marker_mark_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      score_valid |-> (score_mark == MARK_DATA) || (score_mark == MARK_END)
      || (score_mark == MARK_ABORT));

  // STAGING READS
  // Reads stay inside the slot of the page at the stream head.
  logic [2:0] slot_shift;
  logic [StageSlotWidth-1:0] read_slot;

  assign slot_shift = 3'd5 + 3'(job_fmt == FMT_BF16) + 3'(job_dim128);
  assign read_slot  = StageSlotWidth'(stage_addr >> slot_shift);

  // A page with an attended row retires with the read of its last attended row.
  page_retires_at_last_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      page_fire && (page_mark == MARK_DATA) && !page_drop && (page_first <= page_last)
      |-> stage_ren);

  read_inside_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_ren |-> page_valid && (page_mark == MARK_DATA) && (read_slot == page_slot));

  // PAGES IN FLIGHT
  // Bounds are taken when a page starts, because the first scores of a page
  // leave before the page item is retired.
  logic [PageQueueDepth-1:0][2*RowWidth-1:0] page_bounds;
  logic [PageSelWidth-1:0] page_write;
  logic [PageSelWidth-1:0] page_read;
  logic [PageSelWidth:0] pages_held;
  logic [ScoreCountWidth-1:0] page_scores;
  logic [ScoreCountWidth-1:0] page_scores_next;
  logic page_push;
  logic page_pop;
  row_t head_first;
  row_t head_last;
  logic token_masked;

  assign page_push = page_start;
  assign page_pop = score_data_fire && score_last;
  assign {head_first, head_last} = page_bounds[page_read];
  assign token_masked = (score_token < head_first) || (score_token > head_last);
  assign page_scores_next = page_scores + (score_pair ? ScoreCountWidth'(2) : ScoreCountWidth'(1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      page_write  <= '0;
      page_read   <= '0;
      pages_held  <= '0;
      page_scores <= '0;
    end else begin
      if (page_push) begin
        page_bounds[page_write] <= {page_first, page_last};
        page_write <= page_write + 1'b1;
      end
      if (page_pop) page_read <= page_read + 1'b1;
      pages_held <= pages_held + (PageSelWidth + 1)'(page_push) - (PageSelWidth + 1)'(page_pop);
      if (score_data_fire) page_scores <= score_last ? '0 : page_scores_next;
    end
  end

  page_start_at_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      page_start |-> page_valid && (page_mark == MARK_DATA));

  page_queue_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      pages_held <= (PageSelWidth + 1)'(PageQueueDepth));

  scores_follow_pages :
  assert property (@(posedge clk) disable iff (!rst_n) score_data_fire |-> pages_held != '0);

  masked_rows_minus_infinity :
  assert property (@(posedge clk) disable iff (!rst_n)
      score_data_fire && token_masked |->
      (score0 == Fp32NegInf) && (!score_pair || (score1 == Fp32NegInf)));

  page_score_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      score_data_fire && score_last |->
      page_scores_next == ScoreCountWidth'({job_heads, 4'b0}));

  pages_done_at_marker :
  assert property (@(posedge clk) disable iff (!rst_n)
      score_marker_fire |-> (pages_held == '0) && (page_scores == '0));

  row_start_in_job :
  assert property (@(posedge clk) disable iff (!rst_n) row_start |-> job_active);

endmodule

bind rpa_score_unit rpa_score_unit_chk #(
    .OutDepth   (OutDepth),
    .CreditWidth(CreditWidth)
) u_score_unit_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .job_active    (compute_job.active),
    .job_tag       (compute_job.tag),
    .job_fmt       (compute_job.desc.fmt),
    .job_dim128    (compute_job.desc.dim128),
    .job_heads     (compute_job.desc.heads),
    .query_valid   (query_in.valid),
    .query_ready   (query_in.ready),
    .query_mark    (query_in.mark),
    .query_tag     (query_in.tag),
    .query_data    (query_in.data),
    .page_valid    (key_pages.valid),
    .page_ready    (key_pages.ready),
    .page_mark     (key_pages.mark),
    .page_tag      (key_pages.tag),
    .page_slot     (key_pages.slot),
    .page_first    (key_pages.first),
    .page_last     (key_pages.last),
    .page_start    (u_fetch.page_fresh && (u_fetch.skip_row || u_fetch.read_go)),
    .page_drop     (u_fetch.page_drop),
    .stage_ren     (key_stage.ren),
    .stage_addr    (key_stage.addr),
    .score_valid   (scores.valid),
    .score_ready   (scores.ready),
    .score_mark    (scores.mark),
    .score_tag     (scores.tag),
    .score_head    (scores.head),
    .score_token   (scores.token),
    .score_pair    (scores.pair),
    .score_last    (scores.last),
    .score0        (scores.score0),
    .score1        (scores.score1),
    .issue         (issue),
    .credits_used  (credits_used),
    .out_push      (mul_out_valid[1]),
    .out_push_ready(out_in_ready),
    .row_push      (u_fetch.push_pending),
    .row_push_ready(u_fetch.queue_in_ready),
    .row_start     (row_start)
);
