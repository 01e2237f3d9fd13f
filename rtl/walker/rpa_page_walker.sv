// Page walker: turns one read job at a time into read commands for the reader.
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
  localparam int unsigned StrideWidth = 32 - 8;
  localparam int unsigned PageWidth = TokenWidth - RowWidth;
  localparam int unsigned EntryWidth = $clog2(DataWidth / 32);  // table entry inside a beat
  localparam int unsigned BeatWidth = $clog2(BurstBeats);  // beat inside a table block
  localparam int unsigned BlockPageWidth = EntryWidth + BeatWidth;
  localparam int unsigned BlockWidth = PageWidth - BlockPageWidth;
  localparam int unsigned BufferBlocks = 2;
  localparam int unsigned BufferBeats = BufferBlocks * BurstBeats;
  localparam int unsigned SlotWidth = $clog2(BufferBeats);
  localparam int unsigned DistanceWidth = SlotWidth + 2;
  localparam int unsigned BeatCountWidth = 9;

  localparam logic [BeatCountWidth-1:0] TableBeats = BeatCountWidth'(BurstBeats);
  localparam logic [BeatCountWidth-1:0] HeaderBeats = BeatCountWidth'(2);
  localparam row_t LastRow = row_t'(PageTokens - 1);

  typedef enum logic [3:0] {
    WALK_IDLE,
    WALK_RANGE,
    WALK_SETUP,
    WALK_FIRST_TABLE,
    WALK_QUERY,
    WALK_PAGES,
    WALK_HEADERS,
    WALK_BODIES,
    WALK_END
  } walk_state_e;

  walk_state_e                      state;

  // JOB FIELDS
  tag_t                             job_tag;
  op_e                              job_op;
  fmt_e                             job_fmt;
  logic                             job_dim128;
  logic        [               3:0] job_heads;
  logic        [    TokenWidth-1:0] tok_begin;
  logic        [    TokenWidth-1:0] tok_end;
  logic        [    TokenWidth-1:0] win_begin;
  logic        [BlockAddrWidth-1:0] bt_block;
  logic        [BlockAddrWidth-1:0] k_block;
  logic        [BlockAddrWidth-1:0] v_block;
  logic        [   StrideWidth-1:0] stride_blocks;
  addr_t                            q_addr;
  logic        [BlockAddrWidth-1:0] part_block;
  logic        [               4:0] part_count;
  logic        [   StrideWidth-1:0] part_stride_blocks;

  logic                             job_take;
  logic                             pipe_busy;

  // A new job waits until the address pipeline has drained, because the
  // pipeline reads the job constants.
  assign job.ready = (state == WALK_IDLE) && !pipe_busy;
  assign job_take  = job.valid && job.ready;

  // Only the 256-byte block numbers of the bases and strides are kept. The
  // descriptor checks guarantee their alignment.
  always_ff @(posedge clk) begin
    if (job_take) begin
      job_tag            <= job.tag;
      job_op             <= job.desc.op;
      job_fmt            <= job.desc.fmt;
      job_dim128         <= job.desc.dim128;
      job_heads          <= job.desc.heads;
      tok_begin          <= job.desc.tok_begin;
      tok_end            <= job.desc.tok_end;
      win_begin          <= job.desc.win_begin;
      bt_block           <= job.desc.bt_addr[AddrWidth-1:8];
      k_block            <= job.desc.k_base[AddrWidth-1:8];
      v_block            <= job.desc.v_base[AddrWidth-1:8];
      stride_blocks      <= job.desc.page_stride[31:8];
      q_addr             <= job.desc.q_addr;
      part_block         <= job.desc.part_addr[AddrWidth-1:8];
      part_count         <= job.desc.part_count;
      part_stride_blocks <= job.desc.part_stride[31:8];
    end
  end

  // ATTENDED RANGE
  logic [TokenWidth-1:0] attend_begin;
  logic [TokenWidth-1:0] last_token;
  logic                  range_empty;

  always_ff @(posedge clk) begin
    if (state == WALK_RANGE) begin
      attend_begin <= (win_begin > tok_begin) ? win_begin : tok_begin;
      last_token   <= tok_end - 1'b1;
    end
  end

  assign range_empty = (attend_begin >= tok_end);

  // WALK STATE
  logic                         issue;
  logic                         table_issue;
  logic                         page_issue;
  logic                         end_issue;
  logic                         abort;
  logic                         credit_ok;
  logic                         table_room;
  logic                         entry_present;
  logic                         last_page_now;
  logic    [   CreditWidth-1:0] credits;
  logic                         queue_pop;
  rd_cmd_t                      issue_cmd;

  logic    [     PageWidth-1:0] page;
  logic    [     PageWidth-1:0] last_page;
  row_t                         first_row;
  row_t                         last_row;
  logic                         first_pending;
  logic                         skip_table;
  logic    [    BlockWidth-1:0] table_block;
  logic    [    BlockWidth-1:0] last_block;
  logic    [BlockAddrWidth-1:0] table_addr;
  logic                         tables_left;
  logic    [               1:0] reserved;  // table blocks requested and not yet used up
  logic    [ DistanceWidth-1:0] arrived;  // table beats written, modulo 2^DistanceWidth
  logic    [ DistanceWidth-1:0] needed;  // beat that holds the entry of page
  logic    [ DistanceWidth-1:0] distance;
  logic    [     SlotWidth-1:0] write_slot;
  logic                         table_write;
  logic    [BlockAddrWidth-1:0] record_block;
  logic    [               4:0] records_left;
  logic                         block_used_up;

  // The difference of the two short counters is exact because arrivals lead
  // the needed beat by at most BufferBeats and trail it by less than that.
  assign distance      = arrived - needed;
  assign entry_present = !distance[DistanceWidth-1] && (distance != '0);
  assign credit_ok     = (credits < CreditWidth'(QueueSlots));
  assign table_room    = tables_left && (reserved < 2'(BufferBlocks));
  assign last_page_now = (page == last_page);
  assign block_used_up = (page[BlockPageWidth-1:0] == '1);

  // COMMAND CHOICE
  always_comb begin
    issue_cmd        = '0;
    issue_cmd.tag    = job_tag;
    issue_cmd.fmt    = job_fmt;
    issue_cmd.dim128 = job_dim128;
    issue            = 1'b0;
    table_issue      = 1'b0;
    page_issue       = 1'b0;
    end_issue        = 1'b0;
    unique case (state)
      WALK_FIRST_TABLE: begin
        issue_cmd.kind  = RD_TABLE;
        issue_cmd.addr  = {table_addr, 8'h00};
        issue_cmd.beats = TableBeats;
        issue           = credit_ok;
        table_issue     = credit_ok;
      end
      WALK_QUERY: begin
        issue_cmd.kind  = RD_QUERY;
        issue_cmd.addr  = q_addr;
        issue_cmd.beats = BeatCountWidth'(job_heads) << (job_dim128 ? 3 : 2);
        issue           = credit_ok;
      end
      WALK_PAGES: begin
        if (table_room) begin
          issue_cmd.kind  = RD_TABLE;
          issue_cmd.addr  = {table_addr, 8'h00};
          issue_cmd.beats = TableBeats;
          issue           = credit_ok;
          table_issue     = credit_ok;
        end else begin
          issue_cmd.kind  = RD_PAGE;
          issue_cmd.first = first_pending ? first_row : '0;
          issue_cmd.last  = last_page_now ? last_row : LastRow;
          issue           = credit_ok && entry_present;
          page_issue      = credit_ok && entry_present;
        end
      end
      WALK_HEADERS: begin
        issue_cmd.kind  = RD_PARTIAL;
        issue_cmd.addr  = {record_block, 8'h00};
        issue_cmd.beats = HeaderBeats;
        issue           = credit_ok;
      end
      WALK_BODIES: begin
        issue_cmd.kind  = RD_PARTIAL;
        issue_cmd.addr  = {record_block, 8'h00};
        issue_cmd.beats = BeatCountWidth'(job_heads) << (job_dim128 ? 4 : 3);
        issue           = credit_ok;
      end
      WALK_END: begin
        issue_cmd.kind = RD_END;
        issue          = credit_ok;
        end_issue      = credit_ok;
      end
      default: ;
    endcase
  end

  // A failure ends the walk at once unless its RD_END is already leaving.
  // Queued commands of the failed job are removed even after the walk has
  // moved on. Its RD_END is then always the next command on the link.
  assign abort = read_cmd.fail && (read_cmd.fail_tag == job_tag)
      && (state != WALK_IDLE) && !end_issue;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= WALK_IDLE;
    end else if (abort) begin
      state <= WALK_END;
    end else begin
      unique case (state)
        WALK_IDLE:        if (job_take) state <= WALK_RANGE;
        WALK_RANGE:       state <= WALK_SETUP;
        WALK_SETUP: begin
          if (job_op == OP_MERGE) state <= WALK_HEADERS;
          else if (range_empty) state <= WALK_QUERY;
          else state <= WALK_FIRST_TABLE;
        end
        WALK_FIRST_TABLE: if (issue) state <= WALK_QUERY;
        WALK_QUERY:       if (issue) state <= skip_table ? WALK_END : WALK_PAGES;
        WALK_PAGES:       if (page_issue && last_page_now) state <= WALK_END;
        WALK_HEADERS:     if (issue && (records_left == 5'd1)) state <= WALK_BODIES;
        WALK_BODIES:      if (issue && (records_left == 5'd1)) state <= WALK_END;
        WALK_END:         if (issue) state <= WALK_IDLE;
        default:          state <= WALK_IDLE;
      endcase
    end
  end

  // PAGE AND TABLE PROGRESS
  always_ff @(posedge clk) begin
    if (state == WALK_SETUP) begin
      page <= attend_begin[TokenWidth-1:RowWidth];
      last_page <= last_token[TokenWidth-1:RowWidth];
      first_row <= attend_begin[RowWidth-1:0];
      last_row <= last_token[RowWidth-1:0];
      skip_table <= range_empty;
      table_block <= attend_begin[TokenWidth-1:RowWidth+BlockPageWidth];
      last_block <= last_token[TokenWidth-1:RowWidth+BlockPageWidth];
      table_addr <= bt_block + BlockAddrWidth'(attend_begin[TokenWidth-1:RowWidth+BlockPageWidth]);
      first_pending <= 1'b1;
    end else begin
      if (table_issue) begin
        table_block <= table_block + 1'b1;
        table_addr  <= table_addr + 1'b1;
      end
      if (page_issue) begin
        page          <= page + 1'b1;
        first_pending <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tables_left <= 1'b0;
      reserved    <= '0;
      arrived     <= '0;
      needed      <= '0;
      write_slot  <= '0;
    end else if (state == WALK_SETUP) begin
      tables_left <= 1'b1;
      reserved    <= '0;
      arrived     <= '0;
      needed      <= DistanceWidth'(attend_begin[RowWidth+EntryWidth+:BeatWidth]);
      write_slot  <= {attend_begin[RowWidth+BlockPageWidth], BeatWidth'(0)};
    end else begin
      if (table_issue && (table_block == last_block)) tables_left <= 1'b0;
      reserved <= reserved + 2'(table_issue) - 2'(page_issue && block_used_up);
      if (page_issue && (page[EntryWidth-1:0] == '1)) needed <= needed + 1'b1;
      if (table_write) begin
        arrived    <= arrived + 1'b1;
        write_slot <= write_slot + 1'b1;
      end
    end
  end

  // MERGE RECORDS
  always_ff @(posedge clk) begin
    if (state == WALK_SETUP) begin
      record_block <= part_block;
      records_left <= part_count;
    end else if (issue && ((state == WALK_HEADERS) || (state == WALK_BODIES))) begin
      if ((state == WALK_HEADERS) && (records_left == 5'd1)) begin
        record_block <= part_block + 1'b1;
        records_left <= part_count;
      end else begin
        record_block <= record_block + BlockAddrWidth'(part_stride_blocks);
        records_left <= records_left - 1'b1;
      end
    end
  end

  // ENTRY BUFFER
  // Table beats are always accepted because room for a block is reserved
  // when its RD_TABLE is issued.
  data_t table_rdata;

  assign table_in.ready = 1'b1;
  assign table_write = table_in.valid && (table_in.mark == MARK_DATA) && (table_in.tag == job_tag)
      && (state != WALK_IDLE) && (state != WALK_RANGE) && (state != WALK_SETUP);

  // The array enables are gated with rst_n because state is random during the
  // first reset cycle.
  rpa_ram_1r1w #(
      .Depth(BufferBeats),
      .Width(DataWidth)
  ) u_entries (
      .clk  (clk),
      .we   (table_write && rst_n),
      .waddr(write_slot),
      .wdata(table_in.data),
      .re   (page_issue && rst_n),
      .raddr(page[EntryWidth+:SlotWidth]),
      .rdata(table_rdata)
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
      .busy         (pipe_busy)
  );

  // COMMAND QUEUE
  logic [CreditWidth-1:0] queue_count;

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
    job.desc.part_addr[7:0],
    job.desc.part_stride[7:0],
    queue_count
  };

endmodule
