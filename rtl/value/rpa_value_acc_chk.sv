// Protocol and pipeline invariants of the value accumulator.
module rpa_value_acc_chk
  import rpa_pkg::*;
#(
    parameter int unsigned LaneDepth = AlignSumLatency + 1,
    parameter int unsigned Flight = ScaleAddLatency + 1,
    parameter int unsigned StripHalves = 2
) (
    input logic clk,
    input logic rst_n,

    // COMPUTE JOB
    input logic job_active,
    input tag_t job_tag,

    // P TILES
    input logic                  tile_valid,
    input logic                  tile_ready,
    input mark_e                 tile_mark,
    input tag_t                  tile_tag,
    input logic                  tile_buffer,
    input shift_t [NumHeads-1:0] tile_shift,
    input logic   [NumHeads-1:0] tile_fresh,
    input logic                  tile_we,
    input logic                  tile_wbuf,

    // V PAGES AND STAGING
    input logic                       page_valid,
    input logic                       page_ready,
    input mark_e                      page_mark,
    input tag_t                       page_tag,
    input logic  [StageSlotWidth-1:0] page_slot,
    input row_t                       page_first,
    input row_t                       page_last,
    input logic                       stage_ren,

    // ACCUMULATOR PORT
    input logic                     acc_ren,
    input logic                     acc_avalid,
    input logic                     acc_aready,
    input logic   [AccRowWidth-1:0] acc_arow,
    input data_t                    acc_adata,
    input shift_t                   acc_ashift,
    input logic                     acc_afresh,
    input logic                     acc_busy,
    input logic                     acc_evalid,
    input logic                     acc_eready,
    input mark_e                    acc_emark,
    input tag_t                     acc_etag,

    // INTERNAL
    input logic                                    issue,
    input logic                                    sel_buffer,
    input logic [  LaneDepth-1:0]                  lane_valid,
    input logic                                    merge_take,
    input logic                                    update_valid,
    input logic                                    update_read,
    input logic [AccRowWidth-1:0]                  update_row,
    input logic [     Flight-1:0]                  flight_valid,
    input logic [     Flight-1:0][AccRowWidth-1:0] flight_row,
    input logic [  AccPerRow-1:0]                  sum_valid,
    input logic [  AccPerRow-1:0]                  result_valid,
    input logic [StripHalves-1:0]                  strip_full,
    input logic                                    strip_read_ptr,
    input logic                                    strip_release,
    input logic                                    strip_fill_end,
    input logic                                    strip_fill_half
);

  localparam int unsigned MarkWidth = $bits(mark_e);
  localparam int unsigned TilePayload = MarkWidth + TagWidth + 1 + NumHeads * ShiftWidth + NumHeads;
  localparam int unsigned PagePayload = MarkWidth + TagWidth + StageSlotWidth + 2 * RowWidth;
  localparam int unsigned AddPayload = AccRowWidth + DataWidth + ShiftWidth + 1;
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

  // TILE BUFFER OWNERSHIP
  // From hand-over until it is taken, a tile's buffer belongs to the accumulator.
  presented_buffer_not_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      tile_valid && (tile_mark == MARK_DATA) && tile_we |-> tile_wbuf != tile_buffer);

  issue_from_presented_tile :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> tile_valid && (tile_mark == MARK_DATA) && (tile_tag == job_tag));

  selected_buffer_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && !tile_ready |=> lane_valid[0] && tile_valid && (sel_buffer == tile_buffer));

  // STRIP RING
  strip_release_of_full_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      strip_release |-> strip_full[strip_read_ptr]);

  strip_fill_of_free_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      strip_fill_end |-> !strip_full[strip_fill_half]);

  staging_read_for_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_ren |-> page_valid && (page_mark == MARK_DATA) && (page_tag == job_tag));

  // ACCUMULATOR HAZARDS
  logic row_in_flight;

  always_comb begin
    row_in_flight = 1'b0;
    for (int stage = 0; stage < Flight; stage++) begin
      row_in_flight = row_in_flight || (flight_valid[stage] && (flight_row[stage] == update_row));
    end
  end

  no_read_of_row_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_valid && update_read |-> !row_in_flight);

  single_update_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(lane_valid[LaneDepth-1] && merge_take));

  writeback_read_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) acc_ren |-> !acc_busy);

  // PRIMITIVE LATENCIES
  logic partial_update_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      partial_update_q <= 1'b0;
    end else begin
      partial_update_q <= lane_valid[LaneDepth-1];
    end
  end

  partial_latency :
  assert property (@(posedge clk) disable iff (!rst_n) sum_valid == {AccPerRow{partial_update_q}});

  add_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid == {AccPerRow{flight_valid[Flight-1]}});

  // END EVENT
  logic ended;

  always_ff @(posedge clk) begin
    if (!rst_n || !job_active) begin
      ended <= 1'b0;
    end else if (acc_evalid && acc_eready) begin
      ended <= 1'b1;
    end
  end

  one_end_per_job :
  assert property (@(posedge clk) disable iff (!rst_n) acc_evalid |-> !ended && job_active);

  end_tag_current :
  assert property (@(posedge clk) disable iff (!rst_n) acc_evalid |-> acc_etag == job_tag);

  end_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n) !acc_evalid ##1 acc_evalid |-> !acc_busy);


endmodule

bind rpa_value_acc rpa_value_acc_chk #(
    .LaneDepth(LaneDepth),
    .Flight   (Flight)
) u_value_acc_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .job_active     (compute_job.active),
    .job_tag        (compute_job.tag),
    .tile_valid     (prob_tiles.valid),
    .tile_ready     (prob_tiles.ready),
    .tile_mark      (prob_tiles.mark),
    .tile_tag       (prob_tiles.tag),
    .tile_buffer    (prob_tiles.buffer),
    .tile_shift     (prob_tiles.shift),
    .tile_fresh     (prob_tiles.fresh),
    .tile_we        (prob_tiles.we),
    .tile_wbuf      (prob_tiles.wbuf),
    .page_valid     (value_pages.valid),
    .page_ready     (value_pages.ready),
    .page_mark      (value_pages.mark),
    .page_tag       (value_pages.tag),
    .page_slot      (value_pages.slot),
    .page_first     (value_pages.first),
    .page_last      (value_pages.last),
    .stage_ren      (value_stage.ren),
    .acc_ren        (acc.ren),
    .acc_avalid     (acc.avalid),
    .acc_aready     (acc.aready),
    .acc_arow       (acc.arow),
    .acc_adata      (acc.adata),
    .acc_ashift     (acc.ashift),
    .acc_afresh     (acc.afresh),
    .acc_busy       (acc.busy),
    .acc_evalid     (acc.evalid),
    .acc_eready     (acc.eready),
    .acc_emark      (acc.emark),
    .acc_etag       (acc.etag),
    .issue          (issue),
    .sel_buffer     (sel_buffer),
    .lane_valid     (lane_valid),
    .merge_take     (merge_take),
    .update_valid   (update_valid),
    .update_read    (update_read),
    .update_row     (update_row),
    .flight_valid   (flight_valid),
    .flight_row     (flight_row),
    .sum_valid      (sum_valid),
    .result_valid   (result_valid),
    .strip_full     (u_strip.full),
    .strip_read_ptr (u_strip.read_ptr),
    .strip_release  (strip_release),
    .strip_fill_end (u_strip.fill_valid && u_strip.fill_last),
    .strip_fill_half(u_strip.fill_half)
);
