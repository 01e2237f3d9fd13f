// Formal harness of one staging ring with a release-side environment and a slot ownership model.
module rpa_kv_reader_stage_formal
  import rpa_pkg::*;
  import rpa_kv_reader_pkg::*;
#(
    parameter bit Skewed = 1'b0,
    parameter bit Placement = 1'b0,  // prove the macro placement instead of the slot ownership
    parameter int unsigned ItemDepth = PageQueueDepth
) (
    input logic                      clk,
    input logic                      rst_n,
    input fmt_e                      head_fmt,
    input logic                      head_dim128,
    input tag_t                      head_tag,
    input row_t                      head_first,
    input row_t                      head_last,
    input logic                      write,
    input logic                      open,
    input logic                      close,
    input logic  [PageBeatWidth-1:0] offset,
    input logic                      cancel,
    input logic                      marker,
    input logic                      marker_abort,
    input data_t                     release_data,
    input logic                      pages_ready,
    input logic                      stage_ren,
    input logic  [StageRowWidth-1:0] stage_addr
);

  typedef enum logic [1:0] {
    SLOT_FREE,
    SLOT_FILLING,
    SLOT_LIVE
  } slot_state_e;

  localparam stage_layout_e Layout = Skewed ? STAGE_SKEWED : STAGE_LINEAR;
  localparam int unsigned CountWidth = $clog2(StageSlotsMax + 1);
  localparam int unsigned ItemCountWidth = $clog2(ItemDepth + 2);
  localparam int unsigned ByteWidth = PageBeatWidth + $clog2(BeatBytes);
  localparam int unsigned Log2Width = 4;
  localparam int unsigned PointerWidth = $clog2(ItemDepth);

  // DESIGN UNDER PROOF
  rpa_page_if pages ();
  rpa_stage_if stage ();

  logic open_ready;
  logic marker_ready;

  assign pages.ready = pages_ready;
  assign stage.ren   = stage_ren;
  assign stage.addr  = stage_addr;

  rpa_kv_reader_stage #(
      .Layout   (Layout),
      .ItemDepth(ItemDepth)
  ) u_stage (
      .clk         (clk),
      .rst_n       (rst_n),
      .head_fmt    (head_fmt),
      .head_dim128 (head_dim128),
      .head_tag    (head_tag),
      .head_first  (head_first),
      .head_last   (head_last),
      .open_ready  (open_ready),
      .marker_ready(marker_ready),
      .write       (write),
      .open        (open),
      .close       (close),
      .offset      (offset),
      .cancel      (cancel),
      .marker      (marker),
      .marker_abort(marker_abort),
      .release_data(release_data),
      .pages       (pages),
      .stage       (stage)
  );

  // RING MODEL
  // Pages are numbered as they close, and the harness releases each page with its number as the
  // tag, so an item can be matched to the page that owns its slot.
  logic                                                 started = 1'b0;
  slot_state_e                                          slot_state      [StageSlotsMax];
  tag_t                                                 slot_page       [StageSlotsMax];
  logic        [    CountWidth-1:0]                     live_count;
  logic                                                 filling;
  logic        [StageSlotWidth-1:0]                     filling_slot;
  fmt_e                                                 model_fmt;
  logic                                                 model_dim128;
  tag_t                                                 closed_pages;
  tag_t                                                 retired_pages;
  logic        [    CountWidth-1:0]                     head_slot_count;
  logic                                                 other_geometry;
  logic                                                 all_free;
  logic                                                 pop;
  logic                                                 pop_data;
  logic        [StageSlotWidth-1:0]                     fill_slot;
  logic        [StageSlotWidth-1:0]                     beat_slot;
  logic        [   PageBeatWidth:0]                     head_page_beats;
  logic        [ItemCountWidth-1:0]                     reserved;
  logic                                                 room;

  // PUSH AND WRITE CYCLE MIRROR
  logic                                                 close_q;
  logic                                                 marker_q;
  tag_t                                                 close_page_q;
  logic                                                 beat_q;
  logic        [StageSlotWidth-1:0]                     beat_slot_q;
  logic        [ PageBeatWidth-1:0]                     beat_offset_q;

  // EXPECTED PLACEMENT
  logic        [     Log2Width-1:0]                     row_bytes_log2;
  logic        [     Log2Width-1:0]                     slot_rows_log2;
  logic        [   StageMacros-1:0]                     expected_write;
  logic        [   StageMacros-1:0][ StageRowWidth-1:0] expected_row;
  logic        [   StageMacros-1:0][StageWordWidth-1:0] expected_data;

  assign fill_slot = u_stage.fill_slot;
  assign pop = pages.valid && pages.ready;
  assign pop_data = pop && (pages.mark == MARK_DATA);
  assign other_geometry = (head_fmt != model_fmt) || (head_dim128 != model_dim128);
  assign beat_slot = open ? fill_slot : filling_slot;
  assign head_slot_count = CountWidth'(stage_slots(head_fmt, head_dim128));
  assign head_page_beats = (PageBeatWidth + 1)'(PageTokens) * (PageBeatWidth + 1)'(row_beats(
      head_fmt, head_dim128
  ));
  assign reserved = ItemCountWidth'(u_stage.queue_count) + ItemCountWidth'(u_stage.push_q)
      + ItemCountWidth'(filling);
  assign room = all_free
      || (!other_geometry && CountWidth'(live_count + CountWidth'(filling)) < head_slot_count);

  always_comb begin
    all_free = 1'b1;
    for (int slot = 0; slot < StageSlotsMax; slot++) begin
      if (slot_state[slot] != SLOT_FREE) all_free = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n) begin
      for (int slot = 0; slot < StageSlotsMax; slot++) slot_state[slot] <= SLOT_FREE;
      live_count    <= '0;
      filling       <= 1'b0;
      filling_slot  <= '0;
      model_fmt     <= FMT_FP8;
      model_dim128  <= 1'b0;
      closed_pages  <= '0;
      retired_pages <= '0;
      close_q       <= 1'b0;
      marker_q      <= 1'b0;
      beat_q        <= 1'b0;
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
        slot_state[pages.slot] <= SLOT_FREE;
        retired_pages          <= retired_pages + 1'b1;
      end
      if (close) begin
        filling               <= 1'b0;
        slot_state[beat_slot] <= SLOT_LIVE;
        slot_page[beat_slot]  <= closed_pages;
        closed_pages          <= closed_pages + 1'b1;
      end
      live_count <= live_count + CountWidth'(close) - CountWidth'(pop_data);
      close_q    <= close;
      marker_q   <= marker;
      beat_q     <= write;
    end
  end

  always_ff @(posedge clk) begin
    close_page_q  <= closed_pages;
    beat_slot_q   <= beat_slot;
    beat_offset_q <= offset;
  end

  // Byte o of the page: K at row o / 128 and macro (o / 8) mod 16, V chunk c of token t at row c
  // and macro (t + c) mod 16, both from the first row of the slot.
  assign row_bytes_log2 = Log2Width'(6) + Log2Width'(model_fmt == FMT_BF16)
      + Log2Width'(model_dim128);
  assign slot_rows_log2 = Log2Width'(3) + Log2Width'(model_fmt == FMT_BF16)
      + Log2Width'(model_dim128);

  always_comb begin
    logic [ByteWidth-1:0] byte_offset;
    logic [ByteWidth-1:0] token;
    logic [ByteWidth-1:0] chunk;
    logic [ByteWidth-1:0] row;
    logic [StageMacroWidth-1:0] macro;
    expected_write = '0;
    expected_row   = '0;
    expected_data  = '0;
    for (int j = 0; j < BeatChunks; j++) begin
      byte_offset = (ByteWidth'(beat_offset_q) << $clog2(BeatBytes)) + ByteWidth'(j * 8);
      if (Layout == STAGE_SKEWED) begin
        token = byte_offset >> row_bytes_log2;
        chunk = (byte_offset - (token << row_bytes_log2)) >> 3;
        macro = StageMacroWidth'(token + chunk);
        row   = chunk;
      end else begin
        macro = StageMacroWidth'(byte_offset >> 3);
        row   = byte_offset >> 7;
      end
      expected_write[macro] = beat_q;
      expected_row[macro]   = StageRowWidth'((ByteWidth'(beat_slot_q) << slot_rows_log2) + row);
      expected_data[macro]  = release_data[j*StageWordWidth+:StageWordWidth];
    end
  end

  // ENVIRONMENT
  // The release side opens a page only on an empty fill and when admitted, keeps its geometry to
  // the last beat, and never releases a beat, a drop and a marker in the same cycle.
  always_comb begin
    if (!started)
      assume (!rst_n);
      else assume (rst_n);
    assume (head_fmt == FMT_FP8 || head_fmt == FMT_BF16);
    assume (32'(write) + 32'(cancel) + 32'(marker) <= 1);
    if (open || close) assume (write);
    if (close) assume (head_tag == closed_pages);
    if (started) begin
      if (open) assume (open_ready && !filling);
      if (marker) assume (marker_ready);
      if (write && !open) assume (filling && !other_geometry);
      if (write) assume ((PageBeatWidth + 1)'(offset) < head_page_beats);
    end
  end

  // INDUCTIVE INVARIANTS
  // The live pages hold the slots just below the fill position in ring order, newest last, and
  // the data items in the queue name them oldest first. With these asserted too, every property
  // is inductive, so the k-induction run of depth 1 proves them at every depth.
  logic        [StageSlotWidth-1:0] ring_mask;
  logic        [    CountWidth-1:0] ring_slot_count;
  logic        [StageSlotWidth-1:0] fill_at;
  logic        [StageSlotWidth-1:0] oldest;
  slot_state_e                      expected_state   [StageSlotsMax];
  tag_t                             expected_page    [StageSlotsMax];
  logic                             queue_consistent;
  logic        [    CountWidth-1:0] queued_pages;

  assign ring_slot_count = CountWidth'(stage_slots(model_fmt, model_dim128));
  assign ring_mask = StageSlotWidth'(ring_slot_count - 1'b1);
  assign fill_at = u_stage.alloc_ptr & ring_mask;
  assign oldest = (fill_at - StageSlotWidth'(live_count)) & ring_mask;

  always_comb begin
    logic [StageSlotWidth-1:0] age;
    for (int slot = 0; slot < StageSlotsMax; slot++) begin
      age = (fill_at - 1'b1 - StageSlotWidth'(slot)) & ring_mask;
      expected_page[slot] = closed_pages - 1'b1 - tag_t'(age);
      if (CountWidth'(slot) >= ring_slot_count) expected_state[slot] = SLOT_FREE;
      else if (filling && StageSlotWidth'(slot) == fill_at) expected_state[slot] = SLOT_FILLING;
      else if (CountWidth'(age) < live_count) expected_state[slot] = SLOT_LIVE;
      else expected_state[slot] = SLOT_FREE;
    end
  end

  always_comb begin
    page_item_t                    entry;
    logic       [PointerWidth-1:0] position;
    queue_consistent = 1'b1;
    queued_pages     = '0;
    for (int k = 0; k < ItemDepth; k++) begin
      position = (32'(u_stage.u_items.read_ptr) + k >= ItemDepth)
          ? PointerWidth'(32'(u_stage.u_items.read_ptr) + k - ItemDepth)
          : PointerWidth'(32'(u_stage.u_items.read_ptr) + k);
      entry = u_stage.u_items.entries[position];
      if (k < 32'(u_stage.u_items.count) && entry.mark == MARK_DATA) begin
        if (entry.slot != ((oldest + StageSlotWidth'(queued_pages)) & ring_mask)
            || entry.tag != retired_pages + tag_t'(queued_pages))
          queue_consistent = 1'b0;
        queued_pages = queued_pages + 1'b1;
      end
    end
    if (u_stage.push_q && u_stage.push_item_q.mark == MARK_DATA) begin
      if (u_stage.push_item_q.slot != ((oldest + StageSlotWidth'(queued_pages)) & ring_mask)
          || u_stage.push_item_q.tag != retired_pages + tag_t'(queued_pages))
        queue_consistent = 1'b0;
      queued_pages = queued_pages + 1'b1;
    end
  end

  // PROPERTIES
  if (Placement) begin : g_placement
    // every macro write lands at the macro and row of its chunk in the page's slot
    always_comb begin
      if (started && rst_n) begin
        assert (u_stage.macro_write == expected_write);
        for (int macro = 0; macro < StageMacros; macro++) begin
          if (expected_write[macro]) begin
            assert (u_stage.macro_row[macro] == expected_row[macro]);
            assert (u_stage.macro_data[macro] == expected_data[macro]);
          end
        end
      end
    end
  end else begin : g_ownership
    always_comb begin
      if (started && rst_n) begin
        // admission, and the ring-empty rule for a page of another size
        assert (open_ready == (room && reserved < ItemCountWidth'(ItemDepth)));
        assert (marker_ready == (reserved < ItemCountWidth'(ItemDepth)));
        if (open) assert (slot_state[fill_slot] == SLOT_FREE);
        if (open && other_geometry) assert (all_free);

        // a beat is written into its own page's slot, never under a page item
        if (beat_q) begin
          assert (slot_state[beat_slot_q] == SLOT_FILLING
                  || (close_q && slot_state[beat_slot_q] == SLOT_LIVE));
          if (pages.valid && pages.mark == MARK_DATA) assert (pages.slot != beat_slot_q);
        end

        // one item a closed page, taken into the queue, and retired once in page order
        assert (u_stage.push_q == (close_q || marker_q));
        if (close_q) begin
          assert (u_stage.push_item_q.mark == MARK_DATA);
          assert (u_stage.push_item_q.slot == beat_slot_q);
          assert (u_stage.push_item_q.tag == close_page_q);
        end
        if (marker_q) assert (u_stage.push_item_q.mark != MARK_DATA);
        if (u_stage.push_q) assert (u_stage.queue_ready);
        if (pages.valid && pages.mark == MARK_DATA) begin
          assert (slot_state[pages.slot] == SLOT_LIVE);
          assert (slot_page[pages.slot] == pages.tag);
          assert (pages.tag == retired_pages);
        end
        assert (u_stage.occupancy == live_count + CountWidth'(filling));

        // invariants
        assert (model_fmt == FMT_FP8 || model_fmt == FMT_BF16);
        assert (u_stage.ring_fmt == model_fmt && u_stage.ring_dim128 == model_dim128);
        assert (u_stage.fill_open == filling);
        if (filling) assert (filling_slot == fill_at);
        assert (live_count + CountWidth'(filling) <= ring_slot_count);
        assert (retired_pages + tag_t'(live_count) == closed_pages);
        for (int slot = 0; slot < StageSlotsMax; slot++) begin
          assert (slot_state[slot] == expected_state[slot]);
          if (slot_state[slot] == SLOT_LIVE) assert (slot_page[slot] == expected_page[slot]);
        end
        assert (u_stage.write_q == beat_q);
        if (beat_q) begin
          assert (u_stage.write_slot_q == beat_slot_q);
          assert (u_stage.write_offset_q == beat_offset_q);
          if (close_q)
            assert (beat_slot_q == ((fill_at - 1'b1) & ring_mask) && live_count != '0);
            else assert (filling && beat_slot_q == fill_at);
        end
        if (close_q) assert (beat_q && close_page_q == closed_pages - 1'b1);
        assert (32'(u_stage.reserved) <= ItemDepth);
        assert (32'(u_stage.u_items.read_ptr) < ItemDepth);
        assert (32'(u_stage.u_items.write_ptr) < ItemDepth);
        assert (32'(u_stage.u_items.write_ptr) == (32'(u_stage.u_items.read_ptr)
            + 32'(u_stage.u_items.count)) % ItemDepth);
        assert (32'(u_stage.reserved) == 32'(u_stage.u_items.count) + 32'(u_stage.push_q)
            + 32'(filling));
        assert (queue_consistent && queued_pages == live_count);
      end
    end
  end

  // REACHABILITY
  always_comb begin
    if (started && rst_n) begin
      cover (live_count == CountWidth'(StageSlotsMax) && model_fmt == FMT_FP8 && !model_dim128);
      cover (open && other_geometry && model_fmt == FMT_BF16 && model_dim128);
      cover (beat_q && close_q && beat_slot_q == StageSlotWidth'(7) && fill_at == '0);
      cover (pop_data && live_count == CountWidth'(2) && model_fmt == FMT_BF16 && model_dim128);
      cover (beat_q && pages.valid && pages.mark == MARK_DATA && live_count == CountWidth'(3));
      cover (cancel && filling && live_count != '0);
    end
  end

endmodule
