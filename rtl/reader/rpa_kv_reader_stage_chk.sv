// Staging ring ownership: pages are placed in free slots by the layout and freed once, in order.
module rpa_kv_reader_stage_chk
  import rpa_pkg::*;
  import rpa_kv_reader_pkg::*;
#(
    parameter stage_layout_e Layout = STAGE_LINEAR,
    parameter int unsigned ItemDepth = PageQueueDepth,
    localparam int unsigned OccupancyWidth = $clog2(StageSlotsMax + 1),
    localparam int unsigned ReservedWidth = $clog2(ItemDepth + 1)
) (
    input logic clk,
    input logic rst_n,

    // HEAD CYCLE
    input fmt_e                      head_fmt,
    input logic                      head_dim128,
    input logic [StageSlotWidth-1:0] fill_slot,
    input logic                      open_ready,
    input logic                      marker_ready,
    input logic                      write,
    input logic                      open,
    input logic                      close,
    input logic [ PageBeatWidth-1:0] offset,
    input logic                      cancel,
    input logic                      marker,

    // MACRO WRITE PORTS
    input logic  [StageMacros-1:0]                     macro_write,
    input logic  [StageMacros-1:0][ StageRowWidth-1:0] macro_row,
    input logic  [StageMacros-1:0][StageWordWidth-1:0] macro_data,
    input data_t                                       release_data,

    // RING COUNTS AND ITEMS
    input logic  [OccupancyWidth-1:0] occupancy,
    input logic  [ ReservedWidth-1:0] queue_count,
    input logic                       queue_ready,
    input logic                       push,
    input mark_e                      push_mark,
    input logic  [StageSlotWidth-1:0] push_slot,
    input logic                       item_valid,
    input mark_e                      item_mark,
    input logic  [StageSlotWidth-1:0] item_slot,
    input logic                       pop
);

  typedef enum logic [1:0] {
    SLOT_FREE,
    SLOT_FILLING,
    SLOT_LIVE
  } slot_state_e;

  // RING MODEL
  slot_state_e slot_state[StageSlotsMax];
  logic [StageSlotWidth-1:0] live_order[StageSlotsMax];  // oldest first
  logic [OccupancyWidth-1:0] live_count;
  logic filling;
  logic [StageSlotWidth-1:0] filling_slot;
  fmt_e model_fmt;
  logic model_dim128;
  logic pop_data;
  logic all_free;
  logic other_geometry;
  int head_slot_count;
  logic room;
  logic queue_room;
  logic [StageSlotWidth-1:0] beat_slot;

  // WRITE CYCLE MIRROR
  logic beat_q;
  logic close_q;
  logic marker_q;
  logic [StageSlotWidth-1:0] beat_slot_q;
  logic [PageBeatWidth-1:0] beat_offset_q;

  // EXPECTED PLACEMENT
  logic [StageMacros-1:0] expected_write;
  logic [StageMacros-1:0][StageRowWidth-1:0] expected_row;
  logic [StageMacros-1:0][StageWordWidth-1:0] expected_data;
  logic [StageMacros-1:0] row_in_slot;
  logic [StageMacros-1:0] row_under_item;

  assign pop_data = pop && (item_mark == MARK_DATA);
  assign other_geometry = (head_fmt != model_fmt) || (head_dim128 != model_dim128);
  assign beat_slot = open ? fill_slot : filling_slot;

  always_comb begin
    all_free = 1'b1;
    for (int slot = 0; slot < StageSlotsMax; slot++) all_free &= (slot_state[slot] == SLOT_FREE);
  end

  assign head_slot_count = int'(stage_slots(head_fmt, head_dim128));
  assign room = all_free || (!other_geometry && int'(live_count) + int'(filling) < head_slot_count);
  assign queue_room = (32'(queue_count) + 32'(push) + 32'(filling) < ItemDepth);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < StageSlotsMax; slot++) slot_state[slot] <= SLOT_FREE;
      live_count   <= '0;
      filling      <= 1'b0;
      model_fmt    <= FMT_FP8;
      model_dim128 <= 1'b0;
      beat_q       <= 1'b0;
      close_q      <= 1'b0;
      marker_q     <= 1'b0;
    end else begin
      if (open) begin
        model_fmt             <= head_fmt;
        model_dim128          <= head_dim128;
        filling               <= 1'b1;
        filling_slot          <= fill_slot;
        slot_state[fill_slot] <= SLOT_FILLING;
      end
      if (cancel && filling) begin
        filling                  <= 1'b0;
        slot_state[filling_slot] <= SLOT_FREE;
      end
      if (pop_data) begin
        slot_state[item_slot] <= SLOT_FREE;
        for (int slot = 0; slot + 1 < StageSlotsMax; slot++) live_order[slot] <= live_order[slot+1];
      end
      if (close) begin
        filling <= 1'b0;
        slot_state[beat_slot] <= SLOT_LIVE;
        live_order[int'(live_count)-int'(pop_data)] <= beat_slot;
      end
      live_count <= live_count + OccupancyWidth'(close) - OccupancyWidth'(pop_data);
      beat_q     <= write;
      close_q    <= close;
      marker_q   <= marker;
    end
  end

  always_ff @(posedge clk) begin
    beat_slot_q   <= beat_slot;
    beat_offset_q <= offset;
  end

  // Byte o of the page: K at row o / 128 and macro (o / 8) mod 16, V chunk c of token t at row c
  // and macro (t + c) mod 16, both from the first row of the slot.
  always_comb begin
    int unsigned row_bytes;
    int unsigned slot_rows;
    int unsigned byte_offset;
    int unsigned token;
    int unsigned chunk;
    int unsigned macro;
    int unsigned row;
    row_bytes = (model_fmt == FMT_BF16 ? 128 : 64) * (model_dim128 ? 2 : 1);
    slot_rows = StageRows / int'(stage_slots(model_fmt, model_dim128));
    expected_write = '0;
    expected_row = '0;
    expected_data = '0;
    for (int j = 0; j < BeatChunks; j++) begin
      byte_offset = int'(beat_offset_q) * BeatBytes + j * StageWordWidth / 8;
      if (Layout == STAGE_SKEWED) begin
        token = byte_offset / row_bytes;
        chunk = (byte_offset % row_bytes) / 8;
        macro = (token + chunk) % StageMacros;
        row   = chunk;
      end else begin
        macro = (byte_offset / 8) % StageMacros;
        row   = byte_offset / 128;
      end
      expected_write[macro] = beat_q;
      expected_row[macro]   = StageRowWidth'(int'(beat_slot_q) * slot_rows + row);
      expected_data[macro]  = release_data[j*StageWordWidth+:StageWordWidth];
    end
    for (int written = 0; written < StageMacros; written++) begin
      row_in_slot[written] = (int'(macro_row[written]) / slot_rows == int'(beat_slot_q));
      row_under_item[written] = item_valid && item_mark == MARK_DATA
          && (int'(macro_row[written]) / slot_rows == int'(item_slot));
    end
  end

  // ADMISSION
  open_when_room :
  assert property (@(posedge clk) disable iff (!rst_n) open_ready == (room && queue_room));

  marker_when_room :
  assert property (@(posedge clk) disable iff (!rst_n) marker_ready == queue_room);

  open_on_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) open |-> slot_state[fill_slot] == SLOT_FREE);

  other_size_on_empty_ring :
  assert property (@(posedge clk) disable iff (!rst_n) open && other_geometry |-> all_free);

  open_once :
  assert property (@(posedge clk) disable iff (!rst_n) open |-> !filling);

  write_inside_open_page :
  assert property (@(posedge clk) disable iff (!rst_n) write && !open |-> filling);

  // MACRO WRITES
  // The beat released in one cycle is written in the next, into the slot its page owns.
  write_slot_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_q |-> slot_state[beat_slot_q] == SLOT_FILLING
      || (close_q && slot_state[beat_slot_q] == SLOT_LIVE));

  write_enables_follow_layout :
  assert property (@(posedge clk) disable iff (!rst_n) macro_write == expected_write);

  for (genvar macro = 0; macro < StageMacros; macro++) begin : g_macro
    write_follows_layout :
    assert property (@(posedge clk) disable iff (!rst_n)
        expected_write[macro]
        |-> macro_row[macro] == expected_row[macro] && macro_data[macro] == expected_data[macro]);

    write_in_page_slot :
    assert property (@(posedge clk) disable iff (!rst_n) macro_write[macro] |-> row_in_slot[macro]);

    write_not_under_item :
    assert property (@(posedge clk) disable iff (!rst_n)
        macro_write[macro] |-> !row_under_item[macro]);
  end

  // PAGE ITEMS
  item_pushed_per_page :
  assert property (@(posedge clk) disable iff (!rst_n) push == (close_q || marker_q));

  item_names_page_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_q |-> push_mark == MARK_DATA && push_slot == beat_slot_q);

  marker_item_holds_no_page :
  assert property (@(posedge clk) disable iff (!rst_n) marker_q |-> push_mark != MARK_DATA);

  item_taken :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> queue_ready);

  item_slot_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      item_valid && item_mark == MARK_DATA |-> slot_state[item_slot] == SLOT_LIVE);

  retire_oldest_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_data |-> live_count != '0 && item_slot == live_order[0]);

  occupancy_counts_pages :
  assert property (@(posedge clk) disable iff (!rst_n)
      occupancy == live_count + OccupancyWidth'(filling));

endmodule

bind rpa_kv_reader_stage rpa_kv_reader_stage_chk #(
    .Layout   (Layout),
    .ItemDepth(ItemDepth)
) u_stage_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .head_fmt    (head_fmt),
    .head_dim128 (head_dim128),
    .fill_slot   (fill_slot),
    .open_ready  (open_ready),
    .marker_ready(marker_ready),
    .write       (write),
    .open        (open),
    .close       (close),
    .offset      (offset),
    .cancel      (cancel),
    .marker      (marker),
    .macro_write (macro_write),
    .macro_row   (macro_row),
    .macro_data  (macro_data),
    .release_data(release_data),
    .occupancy   (occupancy),
    .queue_count (queue_count),
    .queue_ready (queue_ready),
    .push        (push_q),
    .push_mark   (push_item_q.mark),
    .push_slot   (push_item_q.slot),
    .item_valid  (pages.valid),
    .item_mark   (pages.mark),
    .item_slot   (pages.slot),
    .pop         (pop)
);
