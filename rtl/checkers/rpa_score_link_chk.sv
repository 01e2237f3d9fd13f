// Score link rules: handshake, page, head and token order, page ends and job markers.
module rpa_score_link_chk
  import rpa_pkg::*;
#(
    localparam int unsigned HeadCountWidth = HeadWidth + 1
) (
    input logic clk,
    input logic rst_n,

    // COMPUTE JOB
    input logic                      job_active,
    input tag_t                      job_tag,
    input logic [HeadCountWidth-1:0] heads,
    input fmt_e                      fmt,
    input logic                      dim128,

    // SCORES
    input logic   valid,
    input logic   ready,
    input mark_e  mark,
    input tag_t   tag,
    input head_t  head,
    input row_t   token,
    input row_t   row_first,
    input row_t   row_last,
    input logic   pair,
    input logic   last,
    input score_t score0,
    input score_t score1
);

  logic take;
  logic data_take;
  logic marker_take;
  logic [HeadCountWidth-1:0] heads_used;
  logic pair_allowed;

  assign take = valid && ready;
  assign data_take = take && mark == MARK_DATA;
  assign marker_take = take && mark != MARK_DATA;
  assign heads_used = HeadCountWidth'(head) + HeadCountWidth'(pair) + HeadCountWidth'(1);
  assign pair_allowed = fmt == FMT_FP8 && !dim128 && !head[0];

  // HANDSHAKE
  // The scores are payload only on data transfers.
  logic [$bits({mark, tag})-1:0] marker_payload;
  logic [$bits({head, token, row_first, row_last, pair, last, score0, score1})-1:0] data_payload;

  assign marker_payload = {mark, tag};
  assign data_payload   = {head, token, row_first, row_last, pair, last, score0, score1};

  valid_holds :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> valid);

  marker_holds :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> $stable(marker_payload));

  data_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid && !ready && mark == MARK_DATA |=> $stable(
      data_payload
  ));

  valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid));

  ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ready));

  marker_known :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> !$isunknown(marker_payload));

  data_known :
  assert property (@(posedge clk) disable iff (!rst_n) valid && mark == MARK_DATA |-> !$isunknown(
      data_payload
  ));

  // TRANSFER SHAPE
  mark_known_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid |-> mark == MARK_DATA || mark == MARK_END || mark == MARK_ABORT);

  head_in_job :
  assert property (@(posedge clk) disable iff (!rst_n) data_take |-> heads_used <= heads);

  pair_only_where_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) data_take && pair |-> pair_allowed);

  token_in_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_take |-> row_first <= token && token <= row_last);

  last_on_page_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_take |-> last == (token == row_last && heads_used == heads));

  // ORDER
  // Each page starts at head 0 and row_first, and each transfer is followed by
  // the next token of its head, or by row_first of the next head.
  logic  page_open;
  head_t next_head;
  row_t  next_token;
  row_t  page_first;
  row_t  page_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      page_open <= 1'b0;
    end else if (marker_take) begin
      page_open <= 1'b0;
    end else if (data_take) begin
      page_open  <= !last;
      page_first <= row_first;
      page_last  <= row_last;
      if (token == row_last) begin
        next_head  <= head_t'(heads_used);
        next_token <= row_first;
      end else begin
        next_head  <= head;
        next_token <= token + row_t'(1);
      end
    end
  end

  page_starts_at_head_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_take && !page_open |-> head == '0 && token == row_first);

  page_rows_fixed :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_take && page_open |-> row_first == page_first && row_last == page_last);

  page_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_take && page_open |-> head == next_head && token == next_token);

  end_after_whole_pages :
  assert property (@(posedge clk) disable iff (!rst_n)
      marker_take && mark == MARK_END |-> !page_open);

  // JOB MARKERS
  // A job's transfers are taken while its compute job is active, and one
  // marker closes it.
  logic marker_seen;

  always_ff @(posedge clk) begin
    if (!rst_n || !job_active) begin
      marker_seen <= 1'b0;
    end else if (marker_take) begin
      marker_seen <= 1'b1;
    end
  end

  taken_for_active_job :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> job_active && tag == job_tag);

  one_marker_per_job :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !marker_seen);

endmodule

// The interface carries no clock or reset, and a module cannot be bound into
// an interface, so the checker sits at the receiving end, where the compute
// job gives G and the format.
bind rpa_softmax rpa_score_link_chk u_score_link_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .job_active(compute_job.active),
    .job_tag   (compute_job.tag),
    .heads     (compute_job.desc.heads),
    .fmt       (compute_job.desc.fmt),
    .dim128    (compute_job.desc.dim128),
    .valid     (scores.valid),
    .ready     (scores.ready),
    .mark      (scores.mark),
    .tag       (scores.tag),
    .head      (scores.head),
    .token     (scores.token),
    .row_first (scores.row_first),
    .row_last  (scores.row_last),
    .pair      (scores.pair),
    .last      (scores.last),
    .score0    (scores.score0),
    .score1    (scores.score1)
);
