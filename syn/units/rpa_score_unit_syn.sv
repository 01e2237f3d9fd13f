// Flat-port wrapper of the score unit for synthesis on its own.
module rpa_score_unit_syn
  import rpa_pkg::*;
#(
    parameter  int unsigned Lanes   = 32,
    localparam int unsigned KeyBits = Lanes * 8
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        compute_job_active,
    input  tag_t                        compute_job_tag,
    input  desc_t                       compute_job_desc,
    input  logic                        query_valid,
    output logic                        query_ready,
    input  mark_e                       query_mark,
    input  tag_t                        query_tag,
    input  data_t                       query_data,
    input  logic                        key_page_valid,
    output logic                        key_page_ready,
    input  mark_e                       key_page_mark,
    input  tag_t                        key_page_tag,
    input  logic   [StageSlotWidth-1:0] key_page_slot,
    input  row_t                        key_page_first,
    input  row_t                        key_page_last,
    output logic                        key_stage_ren,
    output logic   [ StageRowWidth-1:0] key_stage_addr,
    input  logic   [       KeyBits-1:0] key_stage_rdata,
    output logic                        score_valid,
    input  logic                        score_ready,
    output mark_e                       score_mark,
    output tag_t                        score_tag,
    output head_t                       score_head,
    output row_t                        score_token,
    output row_t                        score_row_first,
    output row_t                        score_row_last,
    output logic                        score_pair,
    output logic                        score_last,
    output score_t                      score0,
    output score_t                      score1,
    output logic                        row_start
);

  // The completion fields of the compute job link belong to write-back.
  /* verilator lint_off UNUSEDSIGNAL */
  rpa_cjob_if compute_job ();
  /* verilator lint_on UNUSEDSIGNAL */
  rpa_beat_if query_in ();
  rpa_page_if key_pages ();
  rpa_stage_if #(.ReadWidth(KeyBits)) key_stage ();
  rpa_score_if scores ();

  assign compute_job.active = compute_job_active;
  assign compute_job.tag = compute_job_tag;
  assign compute_job.desc = compute_job_desc;

  assign query_in.valid = query_valid;
  assign query_ready = query_in.ready;
  assign query_in.mark = query_mark;
  assign query_in.tag = query_tag;
  assign query_in.data = query_data;

  assign key_pages.valid = key_page_valid;
  assign key_page_ready = key_pages.ready;
  assign key_pages.mark = key_page_mark;
  assign key_pages.tag = key_page_tag;
  assign key_pages.slot = key_page_slot;
  assign key_pages.first = key_page_first;
  assign key_pages.last = key_page_last;

  assign key_stage_ren = key_stage.ren;
  assign key_stage_addr = key_stage.addr;
  assign key_stage.rdata = key_stage_rdata;

  assign score_valid = scores.valid;
  assign scores.ready = score_ready;
  assign score_mark = scores.mark;
  assign score_tag = scores.tag;
  assign score_head = scores.head;
  assign score_token = scores.token;
  assign score_row_first = scores.row_first;
  assign score_row_last = scores.row_last;
  assign score_pair = scores.pair;
  assign score_last = scores.last;
  assign score0 = scores.score0;
  assign score1 = scores.score1;

  rpa_score_unit #(
      .Lanes(Lanes)
  ) u_unit (
      .clk        (clk),
      .rst_n      (rst_n),
      .compute_job(compute_job),
      .query_in   (query_in),
      .key_pages  (key_pages),
      .key_stage  (key_stage),
      .scores     (scores),
      .row_start  (row_start)
  );

endmodule
