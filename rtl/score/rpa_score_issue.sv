// Row sequencer: walks each K page head by head over its attended rows and reads them from staging.
module rpa_score_issue
  import rpa_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        job_live,
    input tag_t        job_tag,
    input logic        split,          // FP8 with d = 64: two heads a pass
    input logic        long_row,       // BF16 with d = 128: two reads a row
    input logic  [3:0] heads,
    input head_t       last_pass,
    input logic        job_clear,
    input logic        compute_ready,  // query row loaded once and job constant formed
    input logic        discard,        // query ABORT: pages not yet started are retired unread
    input logic        credit,         // room for one more score transfer
    input logic        next_ready,
    input head_t       next_pass,

    rpa_page_if.dst     key_pages,
    rpa_stage_if.reader key_stage,

    output logic marker_seen,
    output logic marker_abort,
    output logic page_busy,

    // ISSUED ROW
    output logic  issue,
    output logic  issue_out,
    output logic  issue_second_half,
    output logic  issue_odd_token,
    output logic  issue_fresh,
    output logic  transfer_push,       // one score transfer reserved
    output head_t transfer_head,
    output row_t  transfer_token,
    output row_t  transfer_row_first,
    output row_t  transfer_row_last,
    output logic  transfer_pair,
    output logic  transfer_last
);

  // PAGE AT THE STREAM HEAD
  // The item at the head is taken up one cycle after it appears, from
  // registered copies. Every output then starts at a flip-flop, at the cost of
  // one idle cycle between pages.
  logic page_here;
  logic held_data;
  logic held_marker;
  logic held_abort;
  logic [StageSlotWidth-1:0] page_slot;
  row_t page_first;
  row_t page_last;
  logic page_drop;
  logic marker_take;

  assign page_here = job_live && key_pages.valid && (key_pages.tag == job_tag) && !key_pages.ready;

  always_ff @(posedge clk) begin
    if (!rst_n || job_clear) begin
      held_data   <= 1'b0;
      held_marker <= 1'b0;
    end else begin
      held_data   <= page_here && (key_pages.mark == MARK_DATA);
      held_marker <= page_here && (key_pages.mark != MARK_DATA) && !marker_seen;
    end
  end

  always_ff @(posedge clk) begin
    if (page_here) begin
      held_abort <= (key_pages.mark == MARK_ABORT);
      page_slot  <= key_pages.slot;
      page_first <= key_pages.first;
      page_last  <= key_pages.last;
    end
  end

  assign page_drop   = held_data && discard && !page_busy;
  assign marker_take = held_marker;

  // ROW WALK
  // A long row (BF16, d = 128) is two reads in consecutive cycles, and its
  // second read is issued without further checks so that stage 2 can pair them.
  row_t  token_q;
  head_t pass_q;
  logic  second_q;
  head_t current_pass;
  logic  current_valid;

  row_t  row_token;
  head_t row_pass;
  logic  fresh;
  logic  row_go;
  logic  row_end;
  logic  last_token;
  logic  page_done;

  assign row_token = page_busy ? token_q : page_first;
  assign row_pass = page_busy ? pass_q : '0;
  assign fresh = !current_valid || (row_pass != current_pass);
  assign row_go = held_data && compute_ready && (page_busy || !discard) && credit && !second_q
      && (!fresh || (next_ready && (next_pass == row_pass)));

  assign issue = row_go || second_q;
  assign row_end = long_row ? second_q : row_go;
  assign last_token = (row_token == page_last);
  assign page_done = row_end && last_token && (row_pass == last_pass);

  always_ff @(posedge clk) begin
    if (!rst_n || job_clear) begin
      page_busy     <= 1'b0;
      token_q       <= '0;
      pass_q        <= '0;
      second_q      <= 1'b0;
      current_pass  <= '0;
      current_valid <= 1'b0;
      marker_seen   <= 1'b0;
      marker_abort  <= 1'b0;
    end else begin
      second_q <= long_row && row_go;
      if (row_go) begin
        current_pass  <= row_pass;
        current_valid <= 1'b1;
      end
      if (page_done) begin
        page_busy <= 1'b0;
      end else if (row_end) begin
        page_busy <= 1'b1;
        token_q   <= last_token ? page_first : row_token + 1'b1;
        pass_q    <= last_token ? row_pass + 1'b1 : row_pass;
      end else if (row_go) begin
        page_busy <= 1'b1;
        token_q   <= row_token;
        pass_q    <= row_pass;
      end
      if (marker_take) begin
        marker_seen  <= 1'b1;
        marker_abort <= held_abort;
      end
    end
  end

  assign key_pages.ready = page_done || page_drop || marker_take;

  // STAGING ADDRESS
  // A slot takes 64 / S rows: key row t at row t, at row t / 2 for FP8 with
  // d = 64, and at rows 2t and 2t + 1 for BF16 with d = 128.
  assign key_stage.ren   = issue;

  always_comb begin
    if (long_row) begin
      key_stage.addr = {page_slot[0], row_token, second_q};
    end else if (split) begin
      key_stage.addr = {page_slot, row_token[RowWidth-1:1]};
    end else begin
      key_stage.addr = {page_slot[1:0], row_token};
    end
  end

  assign issue_out = !long_row || second_q;
  assign issue_second_half = second_q;
  assign issue_odd_token = row_token[0];
  assign issue_fresh = row_go && fresh;

  // SCORE TRANSFER
  assign transfer_push = row_go;
  assign transfer_head = split ? {row_pass[HeadWidth-2:0], 1'b0} : row_pass;
  assign transfer_token = row_token;
  assign transfer_row_first = page_first;
  assign transfer_row_last = page_last;
  assign transfer_pair = split && ({1'b0, row_pass, 1'b1} < {1'b0, heads});
  assign transfer_last = last_token && (row_pass == last_pass);

endmodule
