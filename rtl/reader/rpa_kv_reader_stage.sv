// Staging ring of K or V pages in sixteen register-file macros, with its page item queue.
module rpa_kv_reader_stage
  import rpa_pkg::*;
  import rpa_kv_reader_pkg::*;
#(
    parameter stage_layout_e Layout = STAGE_LINEAR,
    parameter int unsigned ItemDepth = PageQueueDepth
) (
    input logic clk,
    input logic rst_n,

    // HEAD CYCLE
    input  fmt_e                     head_fmt,
    input  logic                     head_dim128,
    input  tag_t                     head_tag,
    input  row_t                     head_first,
    input  row_t                     head_last,
    output logic                     open_ready,
    output logic                     marker_ready,
    input  logic                     write,         // a beat of this ring leaves the head
    input  logic                     open,          // first beat of a page
    input  logic                     close,         // last beat of a page
    input  logic [PageBeatWidth-1:0] offset,        // beat index inside the page
    input  logic                     cancel,
    input  logic                     marker,
    input  logic                     marker_abort,

    // RELEASE DATA
    input data_t release_data,

    rpa_page_if.src    pages,
    rpa_stage_if.owner stage
);

  localparam int unsigned OccupancyWidth = $clog2(StageSlotsMax + 1);
  localparam int unsigned ReservedWidth = $clog2(ItemDepth + 1);
  localparam int unsigned ItemWidth = $bits(page_item_t);
  localparam int unsigned TokenBeatWidth = 3;  // beat inside a token row, up to 8 beats

  typedef logic [StageWordWidth-1:0] word_t;

  // RING STATE
  fmt_e                      ring_fmt;
  logic                      ring_dim128;
  logic [OccupancyWidth-1:0] occupancy;  // open fill and page items not yet retired
  logic [ ReservedWidth-1:0] reserved;  // item queue entries promised
  logic                      fill_open;
  logic [StageSlotWidth-1:0] alloc_ptr;

  // HEAD CYCLE
  logic [               3:0] head_slots;
  logic [StageSlotWidth-1:0] slot_mask;
  logic [StageSlotWidth-1:0] fill_slot;
  logic                      same_geometry;
  logic                      ring_room;
  logic                      cancel_fill;

  // ADMISSION
  // A page of another geometry waits until every slot of the ring is retired.
  assign head_slots = stage_slots(head_fmt, head_dim128);
  assign slot_mask = StageSlotWidth'(head_slots - 1'b1);
  assign fill_slot = alloc_ptr & slot_mask;
  assign same_geometry = (ring_fmt == head_fmt) && (ring_dim128 == head_dim128);
  assign ring_room = (occupancy < OccupancyWidth'(stage_slots(ring_fmt, ring_dim128)));
  assign open_ready = ((occupancy == '0) || (same_geometry && ring_room))
      && (reserved < ReservedWidth'(ItemDepth));
  assign marker_ready = (reserved < ReservedWidth'(ItemDepth));

  // WRITE STAGE
  logic                                                write_q;
  logic       [ StageSlotWidth-1:0]                    write_slot_q;
  logic       [  PageBeatWidth-1:0]                    write_offset_q;
  logic       [                1:0]                    beats_log2;
  logic       [  StageRowWidth-1:0]                    slot_base;
  logic       [  StageRowWidth-1:0]                    beat_row;
  logic       [StageMacroWidth-1:0]                    first_macro;
  word_t      [     BeatChunks-1:0]                    beat_chunks;
  word_t      [     BeatChunks-1:0]                    beat_rotated;

  // MACRO PORTS
  logic       [    StageMacros-1:0]                    macro_write;
  logic       [    StageMacros-1:0][StageRowWidth-1:0] macro_row;
  word_t      [    StageMacros-1:0]                    macro_data;

  // ITEM QUEUE
  logic                                                push_q;
  page_item_t                                          push_item_q;
  page_item_t                                          out_item;
  logic                                                pop;
  logic                                                pop_data;

  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                queue_ready;  // room is reserved at the head
  logic       [  ReservedWidth-1:0]                    queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // RING BOOKKEEPING
  assign cancel_fill = cancel && fill_open;
  assign pop = pages.valid && pages.ready;
  assign pop_data = pop && (pages.mark == MARK_DATA);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_fmt    <= FMT_FP8;
      ring_dim128 <= 1'b0;
      occupancy   <= '0;
      reserved    <= '0;
      fill_open   <= 1'b0;
      alloc_ptr   <= '0;
    end else begin
      if (open) begin
        ring_fmt    <= head_fmt;
        ring_dim128 <= head_dim128;
      end
      occupancy <= occupancy + OccupancyWidth'(open) - OccupancyWidth'(cancel_fill)
          - OccupancyWidth'(pop_data);
      reserved <= reserved + ReservedWidth'(open) + ReservedWidth'(marker)
          - ReservedWidth'(cancel_fill) - ReservedWidth'(pop);
      if (close || cancel) fill_open <= 1'b0;
      else if (open) fill_open <= 1'b1;
      if (close) alloc_ptr <= (fill_slot + 1'b1) & slot_mask;
    end
  end

  // WRITE STAGE
  // The release data follows one cycle behind the head, so the beat is placed in that cycle. The
  // ring geometry is used there because it is set at the page's first beat and holds to its last.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_q <= 1'b0;
      push_q  <= 1'b0;
    end else begin
      write_q <= write;
      push_q  <= close || marker;
    end
  end

  always_ff @(posedge clk) begin
    write_slot_q   <= fill_slot;
    write_offset_q <= offset;
  end

  assign beats_log2 = row_beats_log2(ring_fmt, ring_dim128);
  assign slot_base  = StageRowWidth'(write_slot_q) << (3'(beats_log2) + 3'(ChunkWidth));

  // BEAT PLACEMENT
  // Chunk j of the beat goes to macro first_macro + j. K rows are linear in the page bytes, and
  // V chunk c of token t sits in macro t + c at the slot's row c.
  if (Layout == STAGE_SKEWED) begin : g_skewed
    logic [      RowWidth-1:0] token;
    logic [TokenBeatWidth-1:0] token_beat;

    assign token       = RowWidth'(write_offset_q >> beats_log2);
    assign token_beat  = TokenBeatWidth'(write_offset_q) & ~(TokenBeatWidth'('1) << beats_log2);
    assign beat_row    = slot_base | StageRowWidth'({token_beat, ChunkWidth'(0)});
    assign first_macro = StageMacroWidth'(token) + StageMacroWidth'({token_beat, ChunkWidth'(0)});
  end else begin : g_linear
    assign beat_row    = slot_base | StageRowWidth'(write_offset_q >> ChunkWidth);
    assign first_macro = StageMacroWidth'({write_offset_q[ChunkWidth-1:0], ChunkWidth'(0)});
  end

  assign beat_chunks = release_data;

  always_comb begin
    for (int chunk = 0; chunk < BeatChunks; chunk++) begin
      beat_rotated[chunk] = beat_chunks[ChunkWidth'(chunk)-first_macro[ChunkWidth-1:0]];
    end
  end

  // STAGING MACROS
  for (genvar macro = 0; macro < StageMacros; macro++) begin : g_macros
    logic [StageMacroWidth-1:0] chunk_index;

    assign chunk_index = StageMacroWidth'(macro) - first_macro;
    assign macro_write[macro] = write_q && (chunk_index < StageMacroWidth'(BeatChunks));
    assign macro_data[macro] = beat_rotated[macro%BeatChunks];

    if (Layout == STAGE_SKEWED) begin : g_skewed_row
      assign macro_row[macro] = beat_row | StageRowWidth'(chunk_index[ChunkWidth-1:0]);
    end else begin : g_linear_row
      assign macro_row[macro] = beat_row;
    end

    rpa_ram_1r1w #(
        .Depth     (StageRows),
        .Width     (StageWordWidth),
        .MacroDepth(StageRows)
    ) u_macro (
        .clk  (clk),
        .we   (macro_write[macro]),
        .waddr(macro_row[macro]),
        .wdata(macro_data[macro]),
        .wmask('1),
        .re   (stage.ren),
        .raddr(stage.addr),
        .rdata(stage.rdata[macro*StageWordWidth+:StageWordWidth])
    );
  end

  // PAGE ITEM QUEUE
  always_ff @(posedge clk) begin
    if (close) begin
      push_item_q.mark  <= MARK_DATA;
      push_item_q.slot  <= fill_slot;
      push_item_q.first <= head_first;
      push_item_q.last  <= head_last;
    end else begin
      push_item_q.mark  <= marker_abort ? MARK_ABORT : MARK_END;
      push_item_q.slot  <= '0;
      push_item_q.first <= '0;
      push_item_q.last  <= '0;
    end
    push_item_q.tag <= head_tag;
  end

  rpa_fifo #(
      .Depth(ItemDepth),
      .Width(ItemWidth)
  ) u_items (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_q),
      .in_ready (queue_ready),
      .in_data  (push_item_q),
      .out_valid(pages.valid),
      .out_ready(pages.ready),
      .out_data (out_item),
      .count    (queue_count)
  );

  assign pages.mark  = out_item.mark;
  assign pages.tag   = out_item.tag;
  assign pages.slot  = out_item.slot;
  assign pages.first = out_item.first;
  assign pages.last  = out_item.last;

endmodule
