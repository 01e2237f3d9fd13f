// Protocol and pipeline invariants of the value accumulator.
module rpa_value_acc_chk
  import rpa_pkg::*;
#(
    parameter int unsigned Lanes = NumLanes,
    parameter int unsigned LaneDepth = 5,
    parameter int unsigned Flight = ScaleAddLatency + 1,
    parameter int unsigned Halves = 2,
    localparam int unsigned Elements = Lanes / PageTokens,
    localparam int unsigned RowDataWidth = 32 * Elements
) (
    input logic clk,
    input logic rst_n,

    // COMPUTE JOB
    input logic job_active,
    input tag_t job_tag,
    input logic [2:0] strip_bits,

    // P TILES
    input logic                  tile_valid,
    input logic                  tile_ready,
    input mark_e                 tile_mark,
    input tag_t                  tile_tag,
    input logic                  tile_buffer,
    input shift_t [NumHeads-1:0] tile_shift,
    input logic   [NumHeads-1:0] tile_fresh,
    input logic   [         1:0] tile_we,
    input logic                  tile_wbuf,
    input head_t  [         1:0] tile_whead,
    input row_t   [         1:0] tile_wtoken,
    input prob_t  [         1:0] tile_wprob,

    // V PAGES AND STAGING
    input logic                       page_valid,
    input logic                       page_ready,
    input mark_e                      page_mark,
    input tag_t                       page_tag,
    input logic  [StageSlotWidth-1:0] page_slot,
    input row_t                       page_first,
    input row_t                       page_last,
    input logic                       stage_ren,
    input logic  [ StageRowWidth-1:0] stage_addr,

    // ACCUMULATOR PORT
    input logic                      acc_ren,
    input logic                      acc_avalid,
    input logic                      acc_aready,
    input logic   [ AccRowWidth-1:0] acc_arow,
    input logic   [RowDataWidth-1:0] acc_adata,
    input shift_t                    acc_ashift,
    input logic                      acc_afresh,
    input logic                      acc_busy,
    input logic                      acc_evalid,
    input logic                      acc_eready,
    input mark_e                     acc_emark,
    input tag_t                      acc_etag,

    // INTERNAL
    input logic                                    issue,
    input logic                                    page_done,
    input logic [  LaneDepth-1:0]                  lane_valid,
    input logic                                    merge_take,
    input logic                                    update_valid,
    input logic                                    update_read,
    input logic [AccRowWidth-1:0]                  update_row,
    input logic [     Halves-1:0]                  update_halves,
    input logic [     Flight-1:0]                  flight_valid,
    input logic [     Flight-1:0][AccRowWidth-1:0] flight_row,
    input logic [     Flight-1:0][     Halves-1:0] flight_halves,
    input logic [   Elements-1:0]                  result_valid
);

  localparam int unsigned MarkWidth = $bits(mark_e);
  localparam int unsigned TilePayload = MarkWidth + TagWidth + 1 + NumHeads * ShiftWidth + NumHeads;
  localparam int unsigned PagePayload = MarkWidth + TagWidth + StageSlotWidth + 2 * RowWidth;
  localparam int unsigned AddPayload = AccRowWidth + RowDataWidth + ShiftWidth + 1;
  localparam int unsigned EndPayload = MarkWidth + TagWidth;

  // HANDSHAKES
  rpa_handshake_chk #(
      .Width(TilePayload)
  ) u_tile_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (tile_valid),
      .ready  (tile_ready),
      .payload({tile_mark, tile_tag, tile_buffer, tile_shift, tile_fresh})
  );

  rpa_handshake_chk #(
      .Width(PagePayload)
  ) u_page_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (page_valid),
      .ready  (page_ready),
      .payload({page_mark, page_tag, page_slot, page_first, page_last})
  );

  rpa_handshake_chk #(
      .Width(AddPayload)
  ) u_add_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (acc_avalid),
      .ready  (acc_aready),
      .payload({acc_arow, acc_adata, acc_ashift, acc_afresh})
  );

  rpa_handshake_chk #(
      .Width(EndPayload)
  ) u_end_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (acc_evalid),
      .ready  (acc_eready),
      .payload({acc_emark, acc_etag})
  );

  // CURRENT JOB ONLY
  tile_taken_in_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      tile_valid && tile_ready |-> job_active && (tile_tag == job_tag));

  page_taken_in_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      page_valid && page_ready |-> job_active && (page_tag == job_tag));

  page_rows_ordered :
  assert property (@(posedge clk) disable iff (!rst_n)
      page_valid && (page_mark == MARK_DATA) |-> page_first <= page_last);

  // TILE WRITES
  // The two writes of one cycle are heads h and h + 1 of one token, or tokens 2i
  // and 2i + 1 of one head, which the tile layout takes in one write per macro.
  logic [HeadWidth:0] first_head;
  logic [HeadWidth:0] second_head;

  assign first_head  = {1'b0, tile_whead[0]};
  assign second_head = {1'b0, tile_whead[1]};

  tile_write_pair_allowed :
  assert property (@(posedge clk) disable iff (!rst_n)
      &tile_we |-> ((tile_wtoken[0] == tile_wtoken[1])
                    && ((second_head == first_head + 1) || (first_head == second_head + 1)))
                   || ((tile_whead[0] == tile_whead[1])
                    && (tile_wtoken[0][RowWidth-1:1] == tile_wtoken[1][RowWidth-1:1])
                    && (tile_wtoken[0][0] != tile_wtoken[1][0])));

  // The tile keeps no leading significand bit and restores it from the zero bit.
  for (genvar lane = 0; lane < 2; lane++) begin : g_write_lane
    live_prob_normalized :
    assert property (@(posedge clk) disable iff (!rst_n)
        tile_we[lane] && tile_wprob[lane].attended && !tile_wprob[lane].zero
            |-> tile_wprob[lane].sig[ProbSigWidth-1]);
  end

  // From hand-over until it is taken, a tile's buffer belongs to the accumulator.
  presented_buffer_not_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      tile_valid && (tile_mark == MARK_DATA) && (|tile_we) |-> tile_wbuf != tile_buffer);

  // ISSUE
  issue_from_presented_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> tile_valid && (tile_mark == MARK_DATA) && (tile_tag == job_tag)
                && page_valid && (page_mark == MARK_DATA) && (page_tag == job_tag));

  // The descriptor fields are registered, so a job issues nothing in its first cycle.
  logic job_active_q;
  tag_t job_tag_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_active_q <= 1'b0;
      job_tag_q    <= '0;
    end else begin
      job_active_q <= job_active;
      job_tag_q    <= job_tag;
    end
  end

  issue_after_job_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> job_active_q && (job_tag_q == job_tag));

  tile_and_page_retire_together :
  assert property (@(posedge clk) disable iff (!rst_n) page_done |-> tile_ready && page_ready);

  issue_reads :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> stage_ren);

  staging_read_in_page_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_ren |-> page_valid && (page_mark == MARK_DATA)
                    && ((stage_addr >> strip_bits) == StageRowWidth'(page_slot)));

  // ACCUMULATOR HAZARDS
  logic row_in_flight;

  always_comb begin
    row_in_flight = 1'b0;
    for (int stage = 0; stage < Flight; stage++) begin
      row_in_flight = row_in_flight || (flight_valid[stage] && (flight_row[stage] == update_row)
          && ((flight_halves[stage] & update_halves) != '0));
    end
  end

  no_read_of_row_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_valid && update_read |-> !row_in_flight);

  single_update_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(lane_valid[LaneDepth-1] && merge_take));

  writeback_read_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) acc_ren |-> !acc_busy);

  add_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid == {Elements{flight_valid[Flight-1]}});

  // END EVENT
  // Jobs may follow each other with the compute job left active, so the end seen is
  // kept with its tag.
  logic ended;
  tag_t ended_tag;

  always_ff @(posedge clk) begin
    if (!rst_n || !job_active) begin
      ended <= 1'b0;
    end else if (acc_evalid && acc_eready) begin
      ended <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (acc_evalid && acc_eready) ended_tag <= job_tag;
  end

  one_end_per_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc_evalid |-> job_active && !(ended && (ended_tag == job_tag)));

  end_tag_current :
  assert property (@(posedge clk) disable iff (!rst_n) acc_evalid |-> acc_etag == job_tag);

  end_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n) acc_evalid |-> !acc_busy);

endmodule

bind rpa_value_acc rpa_value_acc_chk #(
    .Lanes    (Lanes),
    .LaneDepth(LaneDepth),
    .Flight   (Flight),
    .Halves   (Halves)
) u_value_acc_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .job_active   (compute_job.active),
    .job_tag      (compute_job.tag),
    .strip_bits   (strip_bits),
    .tile_valid   (prob_tiles.valid),
    .tile_ready   (prob_tiles.ready),
    .tile_mark    (prob_tiles.mark),
    .tile_tag     (prob_tiles.tag),
    .tile_buffer  (prob_tiles.buffer),
    .tile_shift   (prob_tiles.shift),
    .tile_fresh   (prob_tiles.fresh),
    .tile_we      (prob_tiles.we),
    .tile_wbuf    (prob_tiles.wbuf),
    .tile_whead   (prob_tiles.whead),
    .tile_wtoken  (prob_tiles.wtoken),
    .tile_wprob   (prob_tiles.wprob),
    .page_valid   (value_pages.valid),
    .page_ready   (value_pages.ready),
    .page_mark    (value_pages.mark),
    .page_tag     (value_pages.tag),
    .page_slot    (value_pages.slot),
    .page_first   (value_pages.first),
    .page_last    (value_pages.last),
    .stage_ren    (value_stage.ren),
    .stage_addr   (value_stage.addr),
    .acc_ren      (acc.ren),
    .acc_avalid   (acc.avalid),
    .acc_aready   (acc.aready),
    .acc_arow     (acc.arow),
    .acc_adata    (acc.adata),
    .acc_ashift   (acc.ashift),
    .acc_afresh   (acc.afresh),
    .acc_busy     (acc.busy),
    .acc_evalid   (acc.evalid),
    .acc_eready   (acc.eready),
    .acc_emark    (acc.emark),
    .acc_etag     (acc.etag),
    .issue        (issue),
    .page_done    (page_done),
    .lane_valid   (lane_valid),
    .merge_take   (merge_take),
    .update_valid (update_valid),
    .update_read  (update_read),
    .update_row   (update_row),
    .update_halves(update_halves),
    .flight_valid (flight_valid),
    .flight_row   (flight_row),
    .flight_halves(flight_halves),
    .result_valid (result_valid)
);
