// Page walker: read commands of the current job, with table reads running one job ahead.
module rpa_page_walker
  import rpa_pkg::*;
(
    input logic clk,
    input logic rst_n,

    rpa_job_if.dst   job,
    rpa_rdcmd_if.src read_cmd,
    rpa_beat_if.dst  table_in
);

  // GEOMETRY
  localparam int unsigned QueueSlots = 8;
  localparam int unsigned CreditWidth = $clog2(QueueSlots + 1);
  localparam int unsigned BlockAddrWidth = AddrWidth - 8;  // address in 256-byte units
  localparam int unsigned RowAddrWidth = AddrWidth - 7;  // address in 128-byte units
  localparam int unsigned StrideWidth = 32 - 8;
  localparam int unsigned PageWidth = TokenWidth - RowWidth;
  localparam int unsigned EntryWidth = $clog2(DataWidth / 32);  // table entry inside a beat
  localparam int unsigned BeatWidth = $clog2(BurstBeats);  // beat inside a table block
  localparam int unsigned BlockPageWidth = EntryWidth + BeatWidth;
  localparam int unsigned BlockWidth = PageWidth - BlockPageWidth;
  localparam int unsigned BeatCountWidth = 9;

  localparam logic [BeatCountWidth-1:0] TableBeats = BeatCountWidth'(BurstBeats);
  localparam logic [BeatCountWidth-1:0] HeaderBeats = BeatCountWidth'(2);
  localparam row_t LastRow = row_t'(PageTokens - 1);

  typedef enum logic [2:0] {
    WALK_IDLE,
    WALK_QUERY,
    WALK_PAGES,
    WALK_HEADERS,
    WALK_BODIES,
    WALK_END
  } walk_state_e;

  walk_state_e                      state;

  logic                             job_take;
  logic                             credit_ok;
  logic                             pipe_pages;
  logic                             room;
  logic                             present;
  logic                             table_issue;
  logic                             walk_issue;
  logic                             page_issue;
  logic                             end_issue;
  logic                             issue;
  logic                             walk_abort;
  logic                             query_hold;
  rd_cmd_t                          issue_cmd;

  // TABLE FETCHER STATE
  logic                             table_start;
  logic                             table_kill;
  logic                             table_active;
  logic                             table_for_intake;
  logic                             table_first;  // no block of the job requested yet
  logic                             table_parity;  // bit 0 of the next block index
  tag_t                             table_tag;
  fmt_e                             table_fmt;
  logic                             table_dim128;
  logic        [BlockAddrWidth-1:0] table_addr;
  logic        [    BlockWidth-1:0] table_left;  // blocks after the one at table_addr

  // OFFERED JOB
  // An offer holds its fields until it is taken, so its page range is worked
  // out and its table blocks are requested while the current job walks.
  logic        [    TokenWidth-1:0] offer_begin;
  logic        [    TokenWidth-1:0] offer_last;
  logic                             offer_empty;
  logic                             offer_merge;
  logic                             offer_hit;

  logic                             intake_valid;
  logic                             intake_started;  // its table reads have begun
  logic                             intake_failed;
  logic                             intake_tables;
  logic                             intake_empty;
  logic        [     PageWidth-1:0] intake_page;
  logic        [     PageWidth-1:0] intake_last_page;
  row_t                             intake_first_row;
  row_t                             intake_last_row;

  assign offer_begin = (job.desc.win_begin > job.desc.tok_begin) ? job.desc.win_begin
                                                                 : job.desc.tok_begin;
  assign offer_last = job.desc.tok_end - 1'b1;
  assign offer_empty = (job.desc.tok_begin >= job.desc.tok_end)
      || (job.desc.win_begin >= job.desc.tok_end);
  assign offer_merge = (job.desc.op == OP_MERGE);
  assign offer_hit = read_cmd.fail && intake_valid && (read_cmd.fail_tag == job.tag);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      intake_valid   <= 1'b0;
      intake_started <= 1'b0;
      intake_failed  <= 1'b0;
    end else if (job_take) begin
      intake_valid   <= 1'b0;
      intake_started <= 1'b0;
      intake_failed  <= 1'b0;
    end else begin
      if (job.valid) intake_valid <= 1'b1;
      if (table_start) intake_started <= 1'b1;
      if (offer_hit) intake_failed <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (job.valid && !intake_valid) begin
      intake_page      <= offer_begin[TokenWidth-1:RowWidth];
      intake_last_page <= offer_last[TokenWidth-1:RowWidth];
      intake_first_row <= offer_begin[RowWidth-1:0];
      intake_last_row  <= offer_last[RowWidth-1:0];
      intake_empty     <= offer_empty;
      intake_tables    <= !offer_merge && !offer_empty;
    end
  end

  // TABLE READS
  // The fetcher serves the walking job until its last block is requested,
  // then the offered job. A block is requested only into a free buffer slot,
  // and a job holds two blocks at most.
  assign table_start = intake_valid && intake_tables && !intake_started && !intake_failed
      && !offer_hit && !table_active;
  assign table_kill = read_cmd.fail && (read_cmd.fail_tag == table_tag);
  assign query_hold = table_active && !table_for_intake && table_first;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_active     <= 1'b0;
      table_for_intake <= 1'b0;
      table_first      <= 1'b0;
    end else begin
      if (table_start) table_active <= 1'b1;
      else if (table_kill || (table_issue && (table_left == '0))) table_active <= 1'b0;
      if (table_start) table_for_intake <= !job_take;
      else if (job_take) table_for_intake <= 1'b0;
      if (table_start) table_first <= 1'b1;
      else if (table_issue) table_first <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (table_start) begin
      table_tag <= job.tag;
      table_parity <= intake_page[BlockPageWidth];
      table_fmt <= job.desc.fmt;
      table_dim128 <= job.desc.dim128;
      table_addr   <= job.desc.bt_addr[AddrWidth-1:8]
          + BlockAddrWidth'(intake_page[PageWidth-1:BlockPageWidth]);
      table_left   <= intake_last_page[PageWidth-1:BlockPageWidth]
          - intake_page[PageWidth-1:BlockPageWidth];
    end else if (table_issue) begin
      table_addr   <= table_addr + 1'b1;
      table_left   <= table_left - 1'b1;
      table_parity <= !table_parity;
    end
  end

  // JOB TAKE
  // A job is taken once the last page command of the previous one has left
  // the address pipeline, because the pipeline reads the job constants.
  assign job.ready = intake_valid && (state == WALK_IDLE) && !pipe_pages;
  assign job_take  = job.valid && job.ready;

  // WALKING JOB
  tag_t                      walk_tag;
  fmt_e                      walk_fmt;
  logic                      walk_dim128;
  logic [               3:0] walk_heads;
  logic                      walk_empty;
  logic [  RowAddrWidth-1:0] q_row;
  logic [BlockAddrWidth-1:0] k_block;
  logic [BlockAddrWidth-1:0] v_block;
  logic [   StrideWidth-1:0] stride_blocks;
  logic [BlockAddrWidth-1:0] part_block;
  logic [               4:0] part_count;
  logic [   StrideWidth-1:0] part_stride_blocks;

  // Only the block numbers of the bases and strides are kept. The descriptor
  // checks guarantee their alignment.
  always_ff @(posedge clk) begin
    if (job_take) begin
      walk_tag           <= job.tag;
      walk_fmt           <= job.desc.fmt;
      walk_dim128        <= job.desc.dim128;
      walk_heads         <= job.desc.heads;
      walk_empty         <= intake_empty;
      q_row              <= job.desc.q_addr[AddrWidth-1:7];
      k_block            <= job.desc.k_base[AddrWidth-1:8];
      v_block            <= job.desc.v_base[AddrWidth-1:8];
      stride_blocks      <= job.desc.page_stride[31:8];
      part_block         <= job.desc.part_addr[AddrWidth-1:8];
      part_count         <= job.desc.part_count;
      part_stride_blocks <= job.desc.part_stride[31:8];
    end
  end

  // WALK STATE
  logic [     PageWidth-1:0] page;
  logic [     PageWidth-1:0] last_page;
  row_t                      first_row;
  row_t                      last_row;
  logic                      first_pending;
  logic                      last_page_now;
  logic                      block_used_up;
  logic [BlockAddrWidth-1:0] record_block;
  logic [               4:0] records_left;

  assign last_page_now = (page == last_page);
  assign block_used_up = (page[BlockPageWidth-1:0] == '1);

  // A failure ends the walk at once unless its RD_END is already leaving.
  // Queued commands of the failed job are removed even after the walk has
  // moved on, so its RD_END is the next command of the job on the link.
  assign walk_abort = read_cmd.fail && (read_cmd.fail_tag == walk_tag)
      && (state != WALK_IDLE) && !end_issue;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= WALK_IDLE;
    end else if (job_take) begin
      if (intake_failed || offer_hit) state <= WALK_END;
      else if (offer_merge) state <= WALK_HEADERS;
      else state <= WALK_QUERY;
    end else if (walk_abort) begin
      state <= WALK_END;
    end else begin
      unique case (state)
        WALK_IDLE:    ;
        WALK_QUERY:   if (walk_issue) state <= walk_empty ? WALK_END : WALK_PAGES;
        WALK_PAGES:   if (page_issue && last_page_now) state <= WALK_END;
        WALK_HEADERS: if (walk_issue && (records_left == 5'd1)) state <= WALK_BODIES;
        WALK_BODIES:  if (walk_issue && (records_left == 5'd1)) state <= WALK_END;
        WALK_END:     if (walk_issue) state <= WALK_IDLE;
        default:      state <= WALK_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (job_take) begin
      page          <= intake_page;
      last_page     <= intake_last_page;
      first_row     <= intake_first_row;
      last_row      <= intake_last_row;
      first_pending <= 1'b1;
    end else if (page_issue) begin
      page          <= page + 1'b1;
      first_pending <= 1'b0;
    end
  end

  // MERGE RECORDS
  always_ff @(posedge clk) begin
    if (job_take) begin
      record_block <= job.desc.part_addr[AddrWidth-1:8];
      records_left <= job.desc.part_count;
    end else if (walk_issue && ((state == WALK_HEADERS) || (state == WALK_BODIES))) begin
      if ((state == WALK_HEADERS) && (records_left == 5'd1)) begin
        record_block <= part_block + 1'b1;
        records_left <= part_count;
      end else begin
        record_block <= record_block + BlockAddrWidth'(part_stride_blocks);
        records_left <= records_left - 1'b1;
      end
    end
  end

  // COMMAND CHOICE
  // A table block goes first whenever the buffer has room for it.
  always_comb begin
    issue_cmd   = '0;
    table_issue = 1'b0;
    walk_issue  = 1'b0;
    page_issue  = 1'b0;
    end_issue   = 1'b0;
    if (table_active && room) begin
      issue_cmd.kind   = RD_TABLE;
      issue_cmd.tag    = table_tag;
      issue_cmd.fmt    = table_fmt;
      issue_cmd.dim128 = table_dim128;
      issue_cmd.addr   = {table_addr, 8'h00};
      issue_cmd.beats  = TableBeats;
      table_issue      = credit_ok && !table_kill;
    end else begin
      issue_cmd.tag    = walk_tag;
      issue_cmd.fmt    = walk_fmt;
      issue_cmd.dim128 = walk_dim128;
      unique case (state)
        WALK_QUERY: begin
          issue_cmd.kind  = RD_QUERY;
          issue_cmd.addr  = {q_row, 7'h00};
          issue_cmd.beats = BeatCountWidth'(walk_heads) << (walk_dim128 ? 3 : 2);
          walk_issue      = credit_ok && !query_hold;
        end
        WALK_PAGES: begin
          issue_cmd.kind  = RD_PAGE;
          issue_cmd.first = first_pending ? first_row : '0;
          issue_cmd.last  = last_page_now ? last_row : LastRow;
          page_issue      = credit_ok && present;
          walk_issue      = page_issue;
        end
        WALK_HEADERS: begin
          issue_cmd.kind  = RD_PARTIAL;
          issue_cmd.addr  = {record_block, 8'h00};
          issue_cmd.beats = HeaderBeats;
          walk_issue      = credit_ok;
        end
        WALK_BODIES: begin
          issue_cmd.kind  = RD_PARTIAL;
          issue_cmd.addr  = {record_block, 8'h00};
          issue_cmd.beats = BeatCountWidth'(walk_heads) << (walk_dim128 ? 4 : 3);
          walk_issue      = credit_ok;
        end
        WALK_END: begin
          issue_cmd.kind = RD_END;
          walk_issue     = credit_ok;
          end_issue      = credit_ok;
        end
        default: ;
      endcase
    end
  end

  assign issue = table_issue || walk_issue;

  // ENTRY BUFFER
  data_t table_rdata;

  assign table_in.ready = 1'b1;

  rpa_page_walker_entries u_entries (
      .clk           (clk),
      .rst_n         (rst_n),
      .beat_valid    (table_in.valid),
      .beat_mark     (table_in.mark),
      .beat_tag      (table_in.tag),
      .beat_data     (table_in.data),
      .room          (room),
      .reserve       (table_issue),
      .reserve_tag   (table_tag),
      .reserve_parity(table_parity),
      .walk_tag      (walk_tag),
      .walk_parity   (page[BlockPageWidth]),
      .walk_beat     (page[EntryWidth+:BeatWidth]),
      .present       (present),
      .read          (page_issue),
      .used_up       (block_used_up),
      .release_walk  (end_issue),
      .rdata         (table_rdata),
      .kill          (read_cmd.fail),
      .kill_tag      (read_cmd.fail_tag)
  );

  // ADDRESS PIPELINE
  logic    pipe_valid;
  logic    pipe_live;
  rd_cmd_t pipe_cmd;

  rpa_page_walker_pipe u_pipe (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (issue),
      .in_cmd       (issue_cmd),
      .in_entry     (page[EntryWidth-1:0]),
      .table_rdata  (table_rdata),
      .k_block      (k_block),
      .v_block      (v_block),
      .stride_blocks(stride_blocks),
      .kill         (read_cmd.fail),
      .kill_tag     (read_cmd.fail_tag),
      .out_valid    (pipe_valid),
      .out_live     (pipe_live),
      .out_cmd      (pipe_cmd),
      .page_busy    (pipe_pages)
  );

  // COMMAND QUEUE
  logic                   queue_pop;
  logic [CreditWidth-1:0] queue_count;
  logic [CreditWidth-1:0] credits;

  rpa_page_walker_queue #(
      .Depth(QueueSlots)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pipe_valid),
      .in_live  (pipe_live),
      .in_cmd   (pipe_cmd),
      .kill     (read_cmd.fail),
      .kill_tag (read_cmd.fail_tag),
      .out_valid(read_cmd.valid),
      .out_ready(read_cmd.ready),
      .out_cmd  (read_cmd.cmd),
      .pop      (queue_pop),
      .count    (queue_count)
  );

  // Credits cover the pipeline and the queue together.
  assign credit_ok = (credits < CreditWidth'(QueueSlots));

  always_ff @(posedge clk) begin
    if (!rst_n) credits <= '0;
    else credits <= credits + CreditWidth'(issue) - CreditWidth'(queue_pop);
  end

  // UNUSED FIELDS
  logic unused_fields;

  assign unused_fields = ^{
    job.desc.irq_en,
    job.desc.k_scale,
    job.desc.v_scale,
    job.desc.out_addr,
    job.desc.bt_addr[7:0],
    job.desc.k_base[7:0],
    job.desc.v_base[7:0],
    job.desc.page_stride[7:0],
    job.desc.q_addr[6:0],
    job.desc.part_addr[7:0],
    job.desc.part_stride[7:0],
    queue_count
  };

endmodule
