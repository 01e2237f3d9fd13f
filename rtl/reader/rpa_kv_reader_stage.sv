// Staging ring of K or V pages with its page item queue.
module rpa_kv_reader_stage
  import rpa_pkg::*;
  import rpa_kv_reader_pkg::*;
(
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
  localparam int unsigned ReservedWidth = $clog2(PageQueueDepth + 1);
  localparam int unsigned ItemWidth = $bits(page_item_t);

  // RING STATE
  fmt_e                            ring_fmt;
  logic                            ring_dim128;
  logic       [OccupancyWidth-1:0] occupancy;  // open fill and page items not yet retired
  logic       [ ReservedWidth-1:0] reserved;  // item queue entries promised
  logic                            fill_open;
  logic       [StageSlotWidth-1:0] alloc_ptr;

  // HEAD GEOMETRY
  logic       [               3:0] head_slots;
  logic       [StageSlotWidth-1:0] slot_mask;
  logic       [StageSlotWidth-1:0] fill_slot;
  logic       [               2:0] slot_shift;
  logic       [StageAddrWidth-1:0] head_addr;
  logic                            same_geometry;
  logic                            cancel_fill;

  // WRITE AND PUSH STAGE
  logic                            write_q;
  logic       [StageAddrWidth-1:0] write_addr_q;
  logic                            push_q;
  page_item_t                      push_item_q;
  page_item_t                      out_item;
  logic                            pop;
  logic                            pop_data;

  /* verilator lint_off UNUSEDSIGNAL */
  logic                            queue_ready;  // room is reserved at the head
  logic       [ ReservedWidth-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // SLOT ADDRESS
  assign head_slots = stage_slots(head_fmt, head_dim128);
  assign slot_mask = StageSlotWidth'(head_slots - 1'b1);
  assign fill_slot = alloc_ptr & slot_mask;
  assign slot_shift = 3'(row_beats_log2(head_fmt, head_dim128)) + 3'(RowWidth);
  assign head_addr = (StageAddrWidth'(fill_slot) << slot_shift) | StageAddrWidth'(offset);

  // ADMISSION
  // A page of another geometry waits until every slot of the ring is retired.
  assign same_geometry = (ring_fmt == head_fmt) && (ring_dim128 == head_dim128);
  assign open_ready = ((occupancy == '0) || same_geometry)
      && (occupancy < OccupancyWidth'(head_slots))
      && (reserved < ReservedWidth'(PageQueueDepth));
  assign marker_ready = (reserved < ReservedWidth'(PageQueueDepth));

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

  // WRITE AND PUSH STAGE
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
    write_addr_q <= head_addr;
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

  // STAGING RAM
  rpa_ram_1r1w #(
      .Depth(StageBeats),
      .Width(DataWidth)
  ) u_ring (
      .clk  (clk),
      .we   (write_q),
      .waddr(write_addr_q),
      .wdata(release_data),
      .re   (stage.ren),
      .raddr(stage.addr),
      .rdata(stage.rdata)
  );

  // PAGE ITEM QUEUE
  rpa_fifo #(
      .Depth(PageQueueDepth),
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
