// K page loader that reads attended token rows from staging into a double-buffered row register.
module rpa_score_fetch
  import rpa_pkg::*;
#(
    localparam int unsigned ElemWidth = 16,
    localparam int unsigned RowBits = NumLanes * ElemWidth,
    localparam int unsigned RowBeatsMax = RowBits / DataWidth,
    localparam int unsigned BeatSelWidth = $clog2(RowBeatsMax),
    localparam int unsigned NumBuffers = 2,
    localparam int unsigned RowQueueDepth = 4
) (
    input logic clk,
    input logic rst_n,
    input logic job_live,
    input tag_t job_tag,
    input fmt_e fmt,
    input logic dim128,
    input logic compute_ready,  // query loaded and job constant formed
    input logic discard,  // retire pages unread after a query ABORT
    input logic job_clear,
    rpa_page_if.dst key_pages,
    rpa_stage_if.reader key_stage,
    output logic marker_seen,
    output logic marker_abort,
    output logic idle,
    output logic row_valid,
    output row_t row_token,
    output logic row_masked,
    input logic row_pop,
    output logic [RowBits-1:0] row_data
);

  typedef struct packed {
    row_t token;
    logic masked;
    logic buffer;
  } row_entry_t;

  localparam int unsigned EntryWidth = $bits(row_entry_t);
  localparam int unsigned QueueCountWidth = $clog2(RowQueueDepth + 1);
  localparam int unsigned RowShiftWidth = 2;
  localparam row_t LastRow = '1;

  logic [RowShiftWidth-1:0] row_shift;  // log2 of the row beats
  logic [BeatSelWidth-1:0] last_beat;
  row_t load_row;
  logic [BeatSelWidth-1:0] load_beat;
  logic fill_buffer;
  logic [NumBuffers-1:0] buffer_busy;
  logic tail_active;  // masked rows left after a page retired at its last attended row

  logic page_here;
  logic page_data;
  logic page_fresh;
  logic page_drop;
  logic page_work;
  logic marker_take;
  logic in_range;
  logic queue_room;
  logic buffer_free;
  logic skip_row;
  logic read_go;
  logic row_masked_d;
  logic row_done;
  logic page_done;

  logic read_pending;
  logic read_buffer;
  logic [BeatSelWidth-1:0] read_beat;
  logic push_pending;
  row_entry_t push_entry;
  row_entry_t head_entry;
  logic [QueueCountWidth-1:0] queue_count;

  // The loader checks room for its pending push itself. The queue's ready output
  // is left to the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic queue_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  data_t row_buffers[NumBuffers][RowBeatsMax];

  // PAGE AT THE STREAM HEAD
  assign page_here = job_live && key_pages.valid && (key_pages.tag == job_tag);
  assign page_data = page_here && (key_pages.mark == MARK_DATA);
  assign marker_take = page_here && (key_pages.mark != MARK_DATA) && !marker_seen;
  assign page_fresh = (load_row == '0) && (load_beat == '0);
  assign page_drop = page_data && discard && page_fresh;
  assign page_work = page_data && !page_drop && compute_ready && !tail_active;

  // ROW WALK
  assign row_shift = RowShiftWidth'(1) + RowShiftWidth'(fmt == FMT_BF16) + RowShiftWidth'(dim128);
  assign last_beat = BeatSelWidth'((1 << row_shift) - 1);
  assign in_range = (load_row >= key_pages.first) && (load_row <= key_pages.last);
  assign queue_room = (queue_count + QueueCountWidth'(push_pending)) < QueueCountWidth'(RowQueueDepth);
  assign buffer_free = (load_beat != '0) || !buffer_busy[fill_buffer];
  assign skip_row = ((page_work && !in_range) || tail_active) && queue_room;
  assign read_go = page_work && in_range && queue_room && buffer_free;
  assign row_done = skip_row || (read_go && (load_beat == last_beat));
  assign row_masked_d = tail_active || !in_range;

  // The page retires with its last staging read. Rows after its last attended
  // row then go out as masked rows, which frees the slot early for the reader.
  assign page_done = row_done && !tail_active
      && ((load_row == LastRow) || (in_range && (load_row == key_pages.last)));

  assign key_pages.ready = page_drop || page_done || marker_take;

  // Row r, beat b of slot s sits at (s * 16 + r) * rb + b.
  assign key_stage.ren = read_go;
  assign key_stage.addr = StageAddrWidth'({key_pages.slot, load_row} << row_shift)
      | StageAddrWidth'(load_beat);

  always_ff @(posedge clk) begin
    if (!rst_n || job_clear) begin
      load_row     <= '0;
      load_beat    <= '0;
      fill_buffer  <= 1'b0;
      buffer_busy  <= '0;
      tail_active  <= 1'b0;
      read_pending <= 1'b0;
      push_pending <= 1'b0;
      marker_seen  <= 1'b0;
      marker_abort <= 1'b0;
    end else begin
      if (row_done) begin
        load_row  <= load_row + 1'b1;
        load_beat <= '0;
      end else if (read_go) begin
        load_beat <= load_beat + 1'b1;
      end

      if (page_done && (load_row != LastRow)) begin
        tail_active <= 1'b1;
      end else if (row_done && (load_row == LastRow)) begin
        tail_active <= 1'b0;
      end

      if (read_go && (load_beat == last_beat)) fill_buffer <= !fill_buffer;
      if (read_go && (load_beat == '0)) buffer_busy[fill_buffer] <= 1'b1;
      if (row_pop && !head_entry.masked) buffer_busy[head_entry.buffer] <= 1'b0;

      read_pending <= read_go;
      push_pending <= row_done;

      if (marker_take) begin
        marker_seen  <= 1'b1;
        marker_abort <= (key_pages.mark == MARK_ABORT);
      end
    end
  end

  // ROW DATA
  always_ff @(posedge clk) begin
    read_buffer <= fill_buffer;
    read_beat   <= load_beat;
    push_entry  <= '{token: load_row, masked: row_masked_d, buffer: fill_buffer};
    if (read_pending) row_buffers[read_buffer][read_beat] <= key_stage.rdata;
  end

  // ROW QUEUE
  // A row enters the queue in the cycle its last beat is written, which keeps
  // the sequencer off a row buffer that is still filling.
  rpa_fifo #(
      .Depth(RowQueueDepth),
      .Width(EntryWidth)
  ) u_row_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_pending),
      .in_ready (queue_in_ready),
      .in_data  (push_entry),
      .out_valid(row_valid),
      .out_ready(row_pop),
      .out_data (head_entry),
      .count    (queue_count)
  );

  assign row_token  = head_entry.token;
  assign row_masked = head_entry.masked;

  always_comb begin
    for (int beat = 0; beat < RowBeatsMax; beat++) begin
      row_data[beat*DataWidth+:DataWidth] = row_buffers[head_entry.buffer][beat];
    end
  end

  assign idle = page_fresh && !read_pending && !push_pending;

endmodule
