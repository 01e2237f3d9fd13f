// Flat-port wrapper of the online softmax for synthesis on its own.
module rpa_softmax_syn
  import rpa_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   compute_job_active,
    input  tag_t                   compute_job_tag,
    input  desc_t                  compute_job_desc,
    input  logic                   score_valid,
    output logic                   score_ready,
    input  mark_e                  score_mark,
    input  tag_t                   score_tag,
    input  head_t                  score_head,
    input  row_t                   score_token,
    input  row_t                   score_row_first,
    input  row_t                   score_row_last,
    input  logic                   score_pair,
    input  logic                   score_last,
    input  score_t                 score0,
    input  score_t                 score1,
    output logic    [         1:0] tile_we,
    output logic                   tile_wbuf,
    output head_t   [         1:0] tile_whead,
    output row_t    [         1:0] tile_wtoken,
    output prob_t   [         1:0] tile_wprob,
    output logic                   tile_valid,
    input  logic                   tile_ready,
    output mark_e                  tile_mark,
    output tag_t                   tile_tag,
    output logic                   tile_buffer,
    output shift_t  [NumHeads-1:0] tile_shift,
    output logic    [NumHeads-1:0] tile_fresh,
    output logic                   state_valid,
    input  logic                   state_ready,
    output mark_e                  state_mark,
    output tag_t                   state_tag,
    output runmax_t [NumHeads-1:0] state_runmax,
    output fp32_t   [NumHeads-1:0] state_sum,
    output logic    [NumHeads-1:0] state_empty,
    output logic    [NumHeads-1:0] state_poison
);

  rpa_cjob_if compute_job ();
  rpa_score_if scores ();
  rpa_ptile_if prob_tiles ();
  rpa_head_if head_state ();

  // COMPUTE JOB
  assign compute_job.active = compute_job_active;
  assign compute_job.tag = compute_job_tag;
  assign compute_job.desc = compute_job_desc;

  // SCORES
  assign scores.valid = score_valid;
  assign score_ready = scores.ready;
  assign scores.mark = score_mark;
  assign scores.tag = score_tag;
  assign scores.head = score_head;
  assign scores.token = score_token;
  assign scores.row_first = score_row_first;
  assign scores.row_last = score_row_last;
  assign scores.pair = score_pair;
  assign scores.last = score_last;
  assign scores.score0 = score0;
  assign scores.score1 = score1;

  // P TILES
  assign tile_we = prob_tiles.we;
  assign tile_wbuf = prob_tiles.wbuf;
  assign tile_whead = prob_tiles.whead;
  assign tile_wtoken = prob_tiles.wtoken;
  assign tile_wprob = prob_tiles.wprob;
  assign tile_valid = prob_tiles.valid;
  assign prob_tiles.ready = tile_ready;
  assign tile_mark = prob_tiles.mark;
  assign tile_tag = prob_tiles.tag;
  assign tile_buffer = prob_tiles.buffer;
  assign tile_shift = prob_tiles.shift;
  assign tile_fresh = prob_tiles.fresh;

  // HEAD STATE
  assign state_valid = head_state.valid;
  assign head_state.ready = state_ready;
  assign state_mark = head_state.mark;
  assign state_tag = head_state.tag;
  assign state_runmax = head_state.runmax;
  assign state_sum = head_state.sum;
  assign state_empty = head_state.empty;
  assign state_poison = head_state.poison;

  rpa_softmax u_unit (
      .clk        (clk),
      .rst_n      (rst_n),
      .compute_job(compute_job),
      .scores     (scores),
      .prob_tiles (prob_tiles),
      .head_state (head_state)
  );

endmodule
