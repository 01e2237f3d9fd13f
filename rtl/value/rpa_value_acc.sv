// Value accumulator: probability tiles times V strips read from staging into FP32 accumulator rows.
module rpa_value_acc
  import rpa_pkg::*;
#(
    // A reduced count reads narrower strips and computes heads of dimension d * Lanes / 128.
    parameter int unsigned Lanes = NumLanes
) (
    input logic               clk,
    input logic               rst_n,
          rpa_cjob_if.unit    compute_job,
          rpa_ptile_if.dst    prob_tiles,
          rpa_page_if.dst     value_pages,
          rpa_stage_if.reader value_stage,
          rpa_acc_if.owner    acc
);

  localparam int unsigned Bytes = Lanes / PageTokens;
  localparam int unsigned Pairs = Bytes / 2;
  localparam int unsigned ReadWidth = PageTokens * 8 * Bytes;
  localparam int unsigned Elements = Bytes;  // accumulator elements of a row
  localparam int unsigned RowDataWidth = 32 * Elements;
  localparam int unsigned Halves = 2;
  localparam int unsigned StripWidth = 5;  // up to 32 chunks of a BF16 row at d = 128
  localparam int unsigned KeyWidth = 9;
  localparam int unsigned ReferenceWidth = KeyWidth + 1;
  localparam int unsigned LimitWidth = 11;
  localparam int unsigned ReferenceCopies = 4;  // group references, one per four tokens
  localparam int unsigned ProductWidth = ProbSigWidth + 4;
  localparam int unsigned SumWidth = ProductWidth + 13;
  localparam int unsigned LaneDepth = 5;  // issue to the accumulator read
  localparam int unsigned Flight = ScaleAddLatency + 1;
  localparam int unsigned HazardDepth = Flight;

  // LANE COUNT
  if ((Lanes < 2 * PageTokens) || (Lanes % (2 * PageTokens) != 0)) begin : g_lanes
    $fatal(1, "Lanes = %0d, a multiple of %0d is required", Lanes, 2 * PageTokens);
  end

  if (value_stage.ReadWidth != ReadWidth) begin : g_strip_width
    $fatal(1, "Lanes = %0d reads a %0d-bit strip", Lanes, ReadWidth);
  end

  if (acc.RowDataWidth != RowDataWidth) begin : g_row_width
    $fatal(1, "Lanes = %0d fills a %0d-bit accumulator row", Lanes, RowDataWidth);
  end

  // JOB
  // The descriptor fields are taken through a register. A job's first tile comes
  // well after the job starts, and the bound checker holds that no issue uses a
  // field of the previous job.
  logic bf16;
  logic dim128;
  head_t last_head_index;
  logic [StripWidth-1:0] last_strip_index;
  logic [2:0] strip_bits;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bf16             <= 1'b0;
      dim128           <= 1'b0;
      last_head_index  <= '0;
      strip_bits       <= 3'd3;
      last_strip_index <= StripWidth'(7);
    end else begin
      bf16 <= (compute_job.desc.fmt == FMT_BF16);
      dim128 <= compute_job.desc.dim128;
      last_head_index <= head_t'(compute_job.desc.heads - 4'd1);
      strip_bits <= 3'd3 + 3'(compute_job.desc.fmt == FMT_BF16) + 3'(compute_job.desc.dim128);
      last_strip_index <= StripWidth'((1 << (3 + int'(compute_job.desc.fmt == FMT_BF16)
          + int'(compute_job.desc.dim128))) - 1);
    end
  end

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
  logic end_take;

  assign tile_item = prob_tiles.valid && compute_job.active && (prob_tiles.tag == compute_job.tag)
      && !tile_marked;
  assign tile_data = tile_item && (prob_tiles.mark == MARK_DATA);
  assign tile_marker = tile_item && (prob_tiles.mark != MARK_DATA);
  assign page_item = value_pages.valid && compute_job.active
      && (value_pages.tag == compute_job.tag) && !page_marked;
  assign page_data = page_item && (value_pages.mark == MARK_DATA);
  assign page_marker = page_item && (value_pages.mark != MARK_DATA);
  assign aborting = tile_aborted || page_aborted;

  // ISSUE
  // Every head takes its turn on a strip before the next strip is read, so a
  // staging row is read on as many cycles in a row as there are heads.
  head_t head_count;
  logic [StripWidth-1:0] strip_count;
  logic last_head;
  logic last_strip;
  logic [AccRowWidth-1:0] issue_row;
  logic [Halves-1:0] issue_halves;
  logic issue_fresh;
  shift_t issue_shift;
  logic hazard;
  logic read_enable;
  logic issue;
  logic page_done;

  logic [LaneDepth-1:0] lane_valid;
  logic [LaneDepth-1:0][AccRowWidth-1:0] lane_row;
  logic [LaneDepth-1:0][Halves-1:0] lane_halves;
  logic [LaneDepth-1:0] lane_fresh;
  shift_t [LaneDepth-1:0] lane_shift;

  assign last_head  = (head_count == last_head_index);
  assign last_strip = (strip_count == last_strip_index);

  // The issue side decodes the format from the strip count width rather than from
  // the format register, whose fanout into the datapath is large and slow.
  logic issue_bf16;

  assign issue_bf16 = (strip_bits == 3'd5) || ((strip_bits == 3'd4) && !dim128);

  always_comb begin
    if (issue_bf16) begin
      issue_row = dim128 ? {head_count, strip_count[4:1]} : {1'b0, head_count, strip_count[3:1]};
      issue_halves = strip_count[0] ? 2'b10 : 2'b01;
    end else begin
      issue_row = dim128 ? {head_count, strip_count[3:0]} : {1'b0, head_count, strip_count[2:0]};
      issue_halves = 2'b11;
    end
  end

  assign issue_fresh = prob_tiles.fresh[head_count];
  assign issue_shift = prob_tiles.shift[head_count];

  // A row is held back while an update of the same half row issued in the last
  // HazardDepth cycles has not been written by the time of its own read.
  always_comb begin
    hazard = 1'b0;
    for (int stage = 0; stage < HazardDepth; stage++) begin
      hazard = hazard || (lane_valid[stage] && (lane_row[stage] == issue_row)
          && ((lane_halves[stage] & issue_halves) != '0));
    end
    hazard = hazard && !issue_fresh;
  end

  // The tile and staging reads go out without waiting for the hazard check, so the
  // macro read enables stay off the path to the ready outputs. A read in a hazard
  // stall cycle is simply repeated.
  assign read_enable = tile_data && page_data && !aborting;
  assign issue = read_enable && !hazard;
  assign page_done = issue && last_head && last_strip;

  // The attended bit of each probability already marks the page's rows, so the row
  // range of the V page item is read only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic page_rows_unused;
  assign page_rows_unused  = ^{value_pages.first, value_pages.last};
  /* verilator lint_on UNUSEDSIGNAL */

  assign prob_tiles.ready  = tile_marker || (tile_data && (aborting || page_done));
  assign value_pages.ready = page_marker || (page_data && (aborting || page_done));

  always_ff @(posedge clk) begin
    if (!rst_n || end_take) begin
      head_count  <= '0;
      strip_count <= '0;
    end else if (issue) begin
      head_count <= last_head ? '0 : head_count + head_t'(1);
      if (last_head) strip_count <= last_strip ? '0 : strip_count + StripWidth'(1);
    end
  end

  // STAGING READ
  // Slot s of the ring starts at row s times the chunks of a token row.
  assign value_stage.ren = read_enable;
  assign value_stage.addr = (StageRowWidth'(value_pages.slot) << strip_bits)
      | StageRowWidth'(strip_count);

  // P TILE
  prob_t [PageTokens-1:0] head_probs;

  rpa_value_tile u_tile (
      .clk    (clk),
      .we     (prob_tiles.we),
      .wbuf   (prob_tiles.wbuf),
      .whead  (prob_tiles.whead),
      .wtoken (prob_tiles.wtoken),
      .wprob  (prob_tiles.wprob),
      .re     (read_enable),
      .rbuf   (prob_tiles.buffer),
      .rhead  (head_count),
      .rrotate(strip_count[RowWidth-1:0] - {head_count, 1'b0}),
      .rprobs (head_probs)
  );

  // LANE CONTROL PIPELINE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_valid <= '0;
    end else begin
      lane_valid <= {lane_valid[LaneDepth-2:0], issue};
    end
  end

  always_ff @(posedge clk) begin
    lane_row    <= {lane_row[LaneDepth-2:0], issue_row};
    lane_halves <= {lane_halves[LaneDepth-2:0], issue_halves};
    lane_fresh  <= {lane_fresh[LaneDepth-2:0], issue_fresh};
    lane_shift  <= {lane_shift[LaneDepth-2:0], issue_shift};
  end

  // EXPONENT SEARCH AND PRODUCTS
  logic [PageTokens-1:0][Bytes-1:0][ProductWidth-1:0] product;
  logic [PageTokens-1:0][Bytes-1:0][KeyWidth-1:0] key;
  logic [PageTokens-1:0][Bytes-1:0] sign;
  logic [ReferenceCopies-1:0][Bytes-1:0][ReferenceWidth-1:0] key_reference;
  logic [Bytes-1:0] nan;
  logic [Bytes-1:0] pos_inf;
  logic [Bytes-1:0] neg_inf;

  // FORMAT FLAG COPIES
  // Each element of the front end and each pair of rounding lanes has its own
  // copy of the format flag, loaded like the flag itself, because one register
  // buffered to every load costs over a nanosecond. The significand select of
  // the lane products takes a second copy per element, which keeps the buffer
  // tree of the other loads off the product adders. The blocks carry keep
  // because yosys merges flip-flops that share a D input.
  logic [PageTokens-1:0][Pairs-1:0] front_bf16;
  logic [PageTokens-1:0][Pairs-1:0] mantissa_bf16;
  logic [Pairs-1:0] round_bf16;
  logic job_bf16;

  assign job_bf16 = rst_n && (compute_job.desc.fmt == FMT_BF16);

  for (genvar token = 0; token < PageTokens; token++) begin : g_front_flag
    for (genvar pair = 0; pair < Pairs; pair++) begin : g_pair
      (* keep *)
      always_ff @(posedge clk) front_bf16[token][pair] <= job_bf16;

      (* keep *)
      always_ff @(posedge clk) mantissa_bf16[token][pair] <= job_bf16;
    end
  end

  for (genvar pair = 0; pair < Pairs; pair++) begin : g_round_flag
    (* keep *)
    always_ff @(posedge clk) round_bf16[pair] <= job_bf16;
  end

  rpa_value_front #(
      .Lanes          (Lanes),
      .ReferenceCopies(ReferenceCopies)
  ) u_front (
      .clk          (clk),
      .bf16         (front_bf16),
      .mantissa_bf16(mantissa_bf16),
      .values       (value_stage.rdata),
      .probs        (head_probs),
      .product      (product),
      .key          (key),
      .sign         (sign),
      .key_reference(key_reference),
      .nan          (nan),
      .pos_inf      (pos_inf),
      .neg_inf      (neg_inf)
  );

  // PACK LIMITS
  // A partial is its magnitude times 2^K, with K the group key less 296 for FP8
  // and less 416 for BF16. The limit K + 165 is the left shift that puts 2^-149
  // on the kept LSB. It is taken from the registered group reference, which at
  // BF16 is four more in a low-byte lane, so that lane subtracts four more.
  localparam int unsigned Fp8LimitBias = 131;
  localparam int unsigned Bf16LimitBias = 251;
  localparam int unsigned Bf16LowLimitBias = Bf16LimitBias + 4;

  logic [Bytes-1:0][LimitWidth-1:0] limit_d;
  logic [Bytes-1:0][LimitWidth-1:0] limit_q;
  logic [Bytes-1:0] nan_q;
  logic [Bytes-1:0] pos_inf_q;
  logic [Bytes-1:0] neg_inf_q;

  for (genvar lane = 0; lane < Bytes; lane++) begin : g_limit
    localparam int unsigned Bf16Bias = (lane % 2 == 0) ? Bf16LowLimitBias : Bf16LimitBias;

    assign limit_d[lane] = LimitWidth'(key_reference[0][lane])
        - (round_bf16[lane/2] ? LimitWidth'(Bf16Bias) : LimitWidth'(Fp8LimitBias));
  end

  always_ff @(posedge clk) begin
    limit_q   <= limit_d;
    nan_q     <= nan;
    pos_inf_q <= pos_inf;
    neg_inf_q <= neg_inf;
  end

  // ALIGNED SUMS
  logic [Bytes-1:0][SumWidth-1:0] group_sum;
  logic [Bytes-1:0][SumWidth-1:0] group_carry;
  fp32_t [Bytes-1:0] partials;

  for (genvar pair = 0; pair < Pairs; pair++) begin : g_pair
    logic [1:0][PageTokens-1:0][ProductWidth-1:0] pair_product;
    logic [1:0][PageTokens-1:0][KeyWidth-1:0] pair_key;
    logic [1:0][PageTokens-1:0] pair_sign;
    logic [ReferenceCopies-1:0][1:0][ReferenceWidth-1:0] pair_reference;

    for (genvar side = 0; side < 2; side++) begin : g_side
      for (genvar token = 0; token < PageTokens; token++) begin : g_token
        assign pair_product[side][token] = product[token][2*pair+side];
        assign pair_key[side][token] = key[token][2*pair+side];
        assign pair_sign[side][token] = sign[token][2*pair+side];
      end

      for (genvar copy = 0; copy < ReferenceCopies; copy++) begin : g_copy
        assign pair_reference[copy][side] = key_reference[copy][2*pair+side];
      end
    end

    rpa_value_align #(
        .ReferenceCopies(ReferenceCopies)
    ) u_align (
        .clk          (clk),
        .product      (pair_product),
        .key          (pair_key),
        .sign         (pair_sign),
        .key_reference(pair_reference),
        .sum          ({group_sum[2*pair+1], group_sum[2*pair]}),
        .carry        ({group_carry[2*pair+1], group_carry[2*pair]})
    );

    rpa_value_round #(
        .Merge(1'b1)
    ) u_round_low (
        .clk        (clk),
        .bf16       (round_bf16[pair]),
        .sum        (group_sum[2*pair]),
        .carry      (group_carry[2*pair]),
        .other_sum  (group_sum[2*pair+1]),
        .other_carry(group_carry[2*pair+1]),
        .limit      (limit_q[2*pair]),
        .nan        (nan_q[2*pair]),
        .pos_inf    (pos_inf_q[2*pair]),
        .neg_inf    (neg_inf_q[2*pair]),
        .partial    (partials[2*pair])
    );

    rpa_value_round #(
        .Merge(1'b0)
    ) u_round_high (
        .clk        (clk),
        .bf16       (round_bf16[pair]),
        .sum        (group_sum[2*pair+1]),
        .carry      (group_carry[2*pair+1]),
        .other_sum  ('0),
        .other_carry('0),
        .limit      (limit_q[2*pair+1]),
        .nan        (nan_q[2*pair+1]),
        .pos_inf    (pos_inf_q[2*pair+1]),
        .neg_inf    (neg_inf_q[2*pair+1]),
        .partial    (partials[2*pair+1])
    );
  end

  // MERGE ADDS
  // A merge add is held off while any partial row is between issue and the
  // accumulator read, to keep the two paths from meeting at the read stage.
  logic lane_pending;
  logic merge_conflict;
  logic merge_take;
  logic [Flight-1:0] flight_valid;
  logic [Flight-1:0][AccRowWidth-1:0] flight_row;
  // The halves in flight are read only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Flight-1:0][Halves-1:0] flight_halves;
  /* verilator lint_on UNUSEDSIGNAL */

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
  logic [Halves-1:0] update_halves;
  shift_t update_shift;

  assign partial_update = lane_valid[LaneDepth-1];
  assign update_valid = partial_update || merge_take;
  assign update_read = partial_update ? !lane_fresh[LaneDepth-1] : !acc.afresh;
  assign update_row = partial_update ? lane_row[LaneDepth-1] : acc.arow;
  assign update_halves = partial_update ? lane_halves[LaneDepth-1] : '1;
  assign update_shift = partial_update ? lane_shift[LaneDepth-1] : acc.ashift;

  // The adders' own valids are read only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Elements-1:0] result_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  rpa_value_update #(
      .Lanes(Lanes)
  ) u_update (
      .clk          (clk),
      .rst_n        (rst_n),
      .bf16         (bf16),
      .update_valid (update_valid),
      .update_read  (update_read),
      .update_merge (!partial_update),
      .update_row   (update_row),
      .update_halves(update_halves),
      .update_shift (update_shift),
      .update_data  (acc.adata),
      .partials     (partials),
      .read_enable  (acc.ren),
      .read_row     (acc.raddr),
      .read_data    (acc.rdata),
      .flight_valid (flight_valid),
      .flight_row   (flight_row),
      .flight_halves(flight_halves),
      .result_valid (result_valid)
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
