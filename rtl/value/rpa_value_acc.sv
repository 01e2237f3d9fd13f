// Value accumulator: probability tiles times V strips into FP32 accumulator rows.
module rpa_value_acc
  import rpa_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
          rpa_cjob_if.unit    compute_job,
          rpa_ptile_if.dst    prob_tiles,
          rpa_page_if.dst     value_pages,
          rpa_stage_if.reader value_stage,
          rpa_acc_if.owner    acc
);

  localparam int unsigned GroupElems = AccPerRow;
  localparam int unsigned ElemWidth = 16;
  localparam int unsigned GroupWidth = 2;
  localparam int unsigned BeatWidth = 3;
  localparam int unsigned ElemRowWidth = 4;  // accumulator row within a head
  localparam int unsigned LaneDepth = AlignSumLatency + 1;  // issue to the accumulator read
  localparam int unsigned Flight = ScaleAddLatency + 1;
  localparam int unsigned HazardDepth = Flight;

  // JOB
  fmt_e fmt;
  logic dim128;
  head_t last_head_index;
  logic [GroupWidth-1:0] last_group_index;
  logic [BeatWidth-1:0] last_strip_index;

  assign fmt = compute_job.desc.fmt;
  assign dim128 = compute_job.desc.dim128;
  assign last_head_index = head_t'(compute_job.desc.heads - 4'd1);
  assign last_group_index = (fmt == FMT_BF16) ? GroupWidth'(1) : GroupWidth'(3);
  assign last_strip_index = BeatWidth'(row_beats(fmt, dim128) - 4'd1);

  // STREAM ITEMS
  logic tile_item;
  logic tile_data;
  logic tile_marker;
  logic page_item;
  logic page_data;
  logic page_marker;
  logic tile_marked;
  logic tile_aborted;
  logic page_marked;
  logic page_aborted;
  logic aborting;

  assign tile_item = prob_tiles.valid && compute_job.active && (prob_tiles.tag == compute_job.tag)
      && !tile_marked;
  assign tile_data = tile_item && (prob_tiles.mark == MARK_DATA);
  assign tile_marker = tile_item && (prob_tiles.mark != MARK_DATA);
  assign page_item = value_pages.valid && compute_job.active
      && (value_pages.tag == compute_job.tag) && !page_marked;
  assign page_data = page_item && (value_pages.mark == MARK_DATA);
  assign page_marker = page_item && (value_pages.mark != MARK_DATA);
  assign aborting = tile_aborted || page_aborted;

  // V STRIPS
  logic end_take;
  logic page_done;
  logic strip_ready;
  logic strip_half;
  logic strip_release;
  logic sel_half;
  logic [GroupWidth-1:0] sel_group;
  logic [PageTokens-1:0][GroupElems-1:0][ElemWidth-1:0] group_values;

  rpa_value_strip u_strip (
      .clk          (clk),
      .rst_n        (rst_n),
      .fmt          (fmt),
      .dim128       (dim128),
      .flush        (end_take),
      .page_valid   (page_data && !aborting),
      .page_slot    (value_pages.slot),
      .page_first   (value_pages.first),
      .page_last    (value_pages.last),
      .page_done    (page_done),
      .stage_ren    (value_stage.ren),
      .stage_addr   (value_stage.addr),
      .stage_rdata  (value_stage.rdata),
      .strip_ready  (strip_ready),
      .strip_half   (strip_half),
      .strip_release(strip_release),
      .read_half    (sel_half),
      .read_group   (sel_group),
      .read_values  (group_values)
  );

  assign value_pages.ready = page_marker || (page_data && (aborting || page_done));

  // P TILE
  logic sel_buffer;
  head_t sel_head;
  prob_t [PageTokens-1:0] head_probs;

  rpa_value_tile u_tile (
      .clk   (clk),
      .we    (prob_tiles.we),
      .wbuf  (prob_tiles.wbuf),
      .whead (prob_tiles.whead),
      .wtoken(prob_tiles.wtoken),
      .wpair (prob_tiles.wpair),
      .wprob0(prob_tiles.wprob0),
      .wprob1(prob_tiles.wprob1),
      .rbuf  (sel_buffer),
      .rhead (sel_head),
      .rprobs(head_probs)
  );

  // ISSUE
  // Every head takes its turn on a group of 8 elements before the next group
  // starts. A strip therefore lasts heads times groups cycles, which hides the
  // load of the other half at G = 8.
  head_t head_count;
  logic [GroupWidth-1:0] group_count;
  logic [BeatWidth-1:0] strip_count;
  logic last_head;
  logic last_group;
  logic last_strip;
  logic [ElemRowWidth-1:0] elem_row;
  logic [AccRowWidth-1:0] issue_row;
  logic issue_fresh;
  shift_t issue_shift;
  logic hazard;
  logic issue;
  logic tile_done;

  logic [LaneDepth-1:0] lane_valid;
  logic [LaneDepth-1:0][AccRowWidth-1:0] lane_row;
  logic [LaneDepth-1:0] lane_fresh;
  shift_t [LaneDepth-1:0] lane_shift;

  assign last_head = (head_count == last_head_index);
  assign last_group = (group_count == last_group_index);
  assign last_strip = (strip_count == last_strip_index);

  assign elem_row = (fmt == FMT_BF16) ? {strip_count, group_count[0]}
      : {strip_count[1:0], group_count};
  assign issue_row = dim128 ? {head_count, elem_row} : {1'b0, head_count, elem_row[2:0]};
  assign issue_fresh = prob_tiles.fresh[head_count];
  assign issue_shift = prob_tiles.shift[head_count];

  // A row is held back while the same row was issued in the last HazardDepth
  // cycles, because its accumulator read LaneDepth cycles later would come before
  // that update is written.
  always_comb begin
    hazard = 1'b0;
    for (int stage = 0; stage < HazardDepth; stage++) begin
      hazard = hazard || (lane_valid[stage] && (lane_row[stage] == issue_row));
    end
    hazard = hazard && !issue_fresh;
  end

  assign issue = tile_data && !aborting && strip_ready && !hazard;
  assign strip_release = issue && last_head && last_group;
  assign tile_done = strip_release && last_strip;

  assign prob_tiles.ready = tile_marker || (tile_data && (aborting || tile_done));

  always_ff @(posedge clk) begin
    if (!rst_n || end_take) begin
      head_count  <= '0;
      group_count <= '0;
      strip_count <= '0;
    end else if (issue) begin
      head_count <= last_head ? '0 : head_count + head_t'(1);
      if (last_head) begin
        group_count <= last_group ? '0 : group_count + GroupWidth'(1);
        if (last_group) strip_count <= last_strip ? '0 : strip_count + BeatWidth'(1);
      end
    end
  end

  // LANE PIPELINE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_valid <= '0;
    end else begin
      lane_valid <= {lane_valid[LaneDepth-2:0], issue};
    end
  end

  always_ff @(posedge clk) begin
    lane_row   <= {lane_row[LaneDepth-2:0], issue_row};
    lane_fresh <= {lane_fresh[LaneDepth-2:0], issue_fresh};
    lane_shift <= {lane_shift[LaneDepth-2:0], issue_shift};
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      sel_buffer <= prob_tiles.buffer;
      sel_head   <= head_count;
      sel_half   <= strip_half;
      sel_group  <= group_count;
    end
  end

  // The primitives' own valids are read only by the bound checker, which holds
  // them against the package latencies that the lane and flight pipelines assume.
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [GroupElems-1:0] sum_valid;
  logic  [ AccPerRow-1:0] result_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  fp32_t [GroupElems-1:0] sums;

  rpa_value_lanes u_lanes (
      .clk      (clk),
      .rst_n    (rst_n),
      .fmt      (fmt),
      .in_valid (lane_valid[0]),
      .in_probs (head_probs),
      .in_values(group_values),
      .out_valid(sum_valid),
      .out_sums (sums)
  );

  // MERGE ADDS
  // A merge add is held off while any partial row is between issue and the
  // accumulator read, to keep the two paths from meeting at the read stage.
  logic lane_pending;
  logic merge_conflict;
  logic merge_take;
  logic [Flight-1:0] flight_valid;
  logic [Flight-1:0][AccRowWidth-1:0] flight_row;

  assign lane_pending = |lane_valid;

  always_comb begin
    merge_conflict = 1'b0;
    for (int stage = 0; stage < Flight; stage++) begin
      merge_conflict = merge_conflict || (flight_valid[stage] && (flight_row[stage] == acc.arow));
    end
    merge_conflict = merge_conflict && !acc.afresh;
  end

  assign acc.aready = !lane_pending && !merge_conflict && !acc.ren;
  assign merge_take = acc.avalid && acc.aready;

  // ACCUMULATOR UPDATE
  logic partial_update;
  logic update_valid;
  logic update_read;
  logic [AccRowWidth-1:0] update_row;
  shift_t update_shift;

  assign partial_update = lane_valid[LaneDepth-1];
  assign update_valid = partial_update || merge_take;
  assign update_read = partial_update ? !lane_fresh[LaneDepth-1] : !acc.afresh;
  assign update_row = partial_update ? lane_row[LaneDepth-1] : acc.arow;
  assign update_shift = partial_update ? lane_shift[LaneDepth-1] : acc.ashift;

  rpa_value_update u_update (
      .clk         (clk),
      .rst_n       (rst_n),
      .update_valid(update_valid),
      .update_read (update_read),
      .update_merge(!partial_update),
      .update_row  (update_row),
      .update_shift(update_shift),
      .update_data (acc.adata),
      .sums        (sums),
      .read_enable (acc.ren),
      .read_row    (acc.raddr),
      .read_data   (acc.rdata),
      .flight_valid(flight_valid),
      .flight_row  (flight_row),
      .result_valid(result_valid)
  );

  assign acc.busy = lane_pending || (|flight_valid);

  // JOB END
  logic  end_valid;
  mark_e end_mark;

  assign end_take = end_valid && acc.eready;

  always_ff @(posedge clk) begin
    if (!rst_n || end_take) begin
      tile_marked  <= 1'b0;
      tile_aborted <= 1'b0;
      page_marked  <= 1'b0;
      page_aborted <= 1'b0;
    end else begin
      if (tile_marker) begin
        tile_marked  <= 1'b1;
        tile_aborted <= (prob_tiles.mark == MARK_ABORT);
      end
      if (page_marker) begin
        page_marked  <= 1'b1;
        page_aborted <= (value_pages.mark == MARK_ABORT);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || end_take) begin
      end_valid <= 1'b0;
      end_mark  <= MARK_END;
    end else if (tile_marked && page_marked && !acc.busy && !end_valid) begin
      end_valid <= 1'b1;
      end_mark  <= aborting ? MARK_ABORT : MARK_END;
    end
  end

  assign acc.evalid = end_valid;
  assign acc.emark  = end_mark;
  assign acc.etag   = compute_job.tag;

endmodule
