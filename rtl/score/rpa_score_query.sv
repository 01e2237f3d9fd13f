// Query store of two job slots and the two query row registers of the score array.
module rpa_score_query
  import rpa_pkg::*;
#(
    parameter  int unsigned Lanes      = NumLanes,
    localparam int unsigned ElemWidth  = 16,
    localparam int unsigned FieldWidth = 8,
    localparam int unsigned QueryBits  = Lanes * ElemWidth
) (
    input logic           clk,
    input logic           rst_n,
          rpa_beat_if.dst query_in,

    // CURRENT JOB
    input  logic        job_live,
    input  tag_t        job_tag,
    input  fmt_e        fmt,
    input  logic        dim128,
    input  logic        short_load,       // BF16 with d = 64: two reads a query row
    input  logic  [3:0] heads,
    input  head_t       last_pass,
    input  logic        job_clear,        // per-job state back to idle
    input  logic        job_release,      // score marker sent, slot freed
    output logic        query_complete,
    output logic        query_mark_seen,
    output logic        query_abort,

    // ROW REGISTERS
    input logic next_take,  // a fresh row issued with the next pass
    input logic load_block,
    input logic copy,
    input logic [Lanes/2-1:0] use_next,  // one copy per lane pair
    output logic next_ready,
    output head_t next_pass,
    output logic [Lanes-1:0][FieldWidth-1:0] query_field,  // exponent field for the Emax search
    output logic [Lanes-1:0] query_frac_zero,
    output logic [QueryBits-1:0] query_row
);

  // STORE GEOMETRY
  localparam int unsigned NumSlots = 2;
  localparam int unsigned WordWidth = 2 * DataWidth;
  localparam int unsigned WordElems = WordWidth / ElemWidth;
  localparam int unsigned SlotWords = NumHeads * HeadDimMax * ElemWidth / WordWidth;
  localparam int unsigned WordSelWidth = $clog2(SlotWords);
  localparam int unsigned StoreDepth = NumSlots * SlotWords;
  localparam int unsigned StoreAddrWidth = $clog2(StoreDepth);
  localparam int unsigned BeatSelWidth = WordSelWidth + 1;
  localparam int unsigned BeatCountWidth = WordSelWidth + 2;
  localparam int unsigned RowBeats = QueryBits / DataWidth;
  localparam int unsigned RowBeatsLog2 = $clog2(RowBeats);
  localparam int unsigned RowReads = QueryBits / WordWidth;
  localparam int unsigned ShortReads = (RowReads > 1) ? RowReads / 2 : 1;
  localparam int unsigned ReadWidth = (RowReads > 1) ? $clog2(RowReads) : 1;
  localparam int unsigned HalfRowElems = Lanes / 2;
  localparam int unsigned FracWidth = ElemWidth - 1 - FieldWidth;

  typedef logic [BeatCountWidth-1:0] beat_count_t;

  // SLOTS
  logic [NumSlots-1:0] slot_used;
  tag_t slot_tag[NumSlots];
  beat_count_t slot_beats[NumSlots];
  logic [NumSlots-1:0] slot_mark;
  logic [NumSlots-1:0] slot_abort;

  logic [NumSlots-1:0] in_hit;
  logic [NumSlots-1:0] job_hit;
  logic in_slot;
  logic in_slot_ok;
  logic beat_take;
  logic mark_take;
  logic job_slot;
  logic job_found;
  beat_count_t job_beats;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_hit
    assign in_hit[slot]  = slot_used[slot] && (slot_tag[slot] == query_in.tag);
    assign job_hit[slot] = slot_used[slot] && (slot_tag[slot] == job_tag);
  end

  // A stream item goes to the slot that holds its tag, or else to a free slot.
  assign in_slot = (in_hit != '0) ? in_hit[1] : slot_used[0];
  assign in_slot_ok = (in_hit != '0) || (slot_used != '1);
  assign beat_take = query_in.valid && in_slot_ok && (query_in.mark == MARK_DATA)
      && !(slot_used[in_slot] && slot_mark[in_slot]);
  assign mark_take = query_in.valid && in_slot_ok && (query_in.mark != MARK_DATA)
      && !(slot_used[in_slot] && slot_mark[in_slot]);
  assign query_in.ready = beat_take || mark_take;

  assign job_slot = job_hit[1];
  assign job_found = (job_hit != '0);
  assign job_beats = slot_beats[job_slot];
  assign query_complete = job_found
      && (job_beats == (BeatCountWidth'(heads) << (dim128 ? RowBeatsLog2 : RowBeatsLog2 - 1)));
  assign query_mark_seen = job_found && slot_mark[job_slot];
  assign query_abort = job_found && slot_abort[job_slot];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_used  <= '0;
      slot_mark  <= '0;
      slot_abort <= '0;
      for (int slot = 0; slot < int'(NumSlots); slot++) begin
        slot_tag[slot]   <= '0;
        slot_beats[slot] <= '0;
      end
    end else begin
      if (beat_take || mark_take) begin
        if (!slot_used[in_slot]) begin
          slot_used[in_slot]  <= 1'b1;
          slot_tag[in_slot]   <= query_in.tag;
          slot_beats[in_slot] <= beat_take ? beat_count_t'(1) : '0;
          slot_mark[in_slot]  <= mark_take;
          slot_abort[in_slot] <= mark_take && (query_in.mark == MARK_ABORT);
        end else if (beat_take) begin
          slot_beats[in_slot] <= slot_beats[in_slot] + 1'b1;
        end else begin
          slot_mark[in_slot]  <= 1'b1;
          slot_abort[in_slot] <= (query_in.mark == MARK_ABORT);
        end
      end
      if (job_release && job_found) slot_used[job_slot] <= 1'b0;
    end
  end

  // STORE
  // Beats are stored as they come, two to a word, the even beat in the low
  // half. Each half has its own write enable, so no write mask fans out to
  // the macros.
  logic [1:0] store_we;
  logic [StoreAddrWidth-1:0] store_waddr;
  logic store_re;
  logic [StoreAddrWidth-1:0] store_raddr;
  logic [WordWidth-1:0] store_rdata;
  logic [BeatCountWidth-2:0] in_beat;

  assign in_beat = slot_used[in_slot] ? slot_beats[in_slot][BeatCountWidth-2:0] : '0;
  assign store_we = {beat_take && in_beat[0], beat_take && !in_beat[0]};
  assign store_waddr = {in_slot, in_beat[BeatCountWidth-2:1]};

  for (genvar half = 0; half < 2; half++) begin : g_store
    rpa_ram_1r1w #(
        .Depth     (StoreDepth),
        .Width     (DataWidth),
        .MacroDepth(64)
    ) u_store (
        .clk  (clk),
        .we   (store_we[half]),
        .waddr(store_waddr),
        .wdata(query_in.data),
        .wmask('1),
        .re   (store_re),
        .raddr(store_raddr),
        .rdata(store_rdata[DataWidth*half+:DataWidth])
    );
  end

  // NEXT ROW LOAD
  // The next query row takes four reads (two for BF16 with d = 64). The register
  // counts as ready once its last read is issued, because a fresh row issued in
  // the next cycle reads it only after the last word has been written.
  logic bf16;
  logic load_busy;
  logic load_start;
  logic [ReadWidth-1:0] load_word;
  logic [ReadWidth-1:0] read_word;
  logic read_last;
  head_t load_pass;
  logic [BeatSelWidth-1:0] load_beat;
  logic [WordSelWidth-1:0] slot_word;
  logic read_high;
  logic write_next;
  logic [ReadWidth-1:0] write_word;
  logic write_high;
  logic [WordWidth-1:0] write_data;

  assign bf16 = (fmt == FMT_BF16);
  assign load_start = job_live && query_complete && !next_ready && !load_busy && !load_block;
  assign store_re = job_live && (load_busy || load_start);
  assign read_word = load_busy ? load_word : '0;
  assign read_last = short_load ? (read_word == ReadWidth'(ShortReads - 1))
                                : (read_word == ReadWidth'(RowReads - 1));
  assign load_beat = short_load ? BeatSelWidth'(load_pass) << (RowBeatsLog2 - 1)
                                : BeatSelWidth'(load_pass) << RowBeatsLog2;
  assign slot_word = load_beat[BeatSelWidth-1:1] | WordSelWidth'(read_word);
  assign read_high = load_beat[0];
  assign store_raddr = {job_slot, slot_word};
  assign load_pass = next_pass;

  always_ff @(posedge clk) begin
    if (!rst_n || job_clear) begin
      next_ready <= 1'b0;
      next_pass  <= '0;
      load_busy  <= 1'b0;
      load_word  <= '0;
      write_next <= 1'b0;
      write_word <= '0;
      write_high <= 1'b0;
    end else begin
      write_next <= store_re;
      write_word <= read_word;
      write_high <= read_high;
      if (next_take) next_ready <= 1'b0;
      if (store_re) begin
        if (read_last) begin
          load_busy  <= 1'b0;
          next_ready <= 1'b1;
        end else begin
          load_busy <= 1'b1;
          load_word <= read_word + 1'b1;
        end
      end
      if (next_take) next_pass <= (next_pass == last_pass) ? '0 : next_pass + 1'b1;
    end
  end

  // ROW REGISTERS
  // FP8 lanes take element l at lane l. A BF16 lane pair p takes element p from
  // position 2p and element Lanes / 2 + p from position 2p + 1.
  logic [ElemWidth-1:0] next_row[Lanes];
  logic [ElemWidth-1:0] current_row[Lanes];

  assign write_data = write_high ? (store_rdata >> DataWidth) : store_rdata;

  for (genvar position = 0; position < Lanes; position++) begin : g_position
    localparam int unsigned LinearWord = position / WordElems;
    localparam int unsigned LinearElem = position % WordElems;
    localparam int unsigned PairRowElem = (position % 2) * HalfRowElems + position / 2;
    localparam int unsigned PairWord = PairRowElem / WordElems;
    localparam int unsigned PairElem = PairRowElem % WordElems;

    logic linear_write;
    logic pair_write;

    assign linear_write = write_next && !bf16 && (write_word == ReadWidth'(LinearWord));
    assign pair_write   = write_next && bf16 && (write_word == ReadWidth'(PairWord));

    always_ff @(posedge clk) begin
      if (linear_write) begin
        next_row[position] <= write_data[ElemWidth*LinearElem+:ElemWidth];
      end else if (pair_write) begin
        next_row[position] <= write_data[ElemWidth*PairElem+:ElemWidth];
      end
      if (copy) current_row[position] <= next_row[position];
    end

    // The fraction is reduced to its zero flag before the select, which is all
    // the Emax search needs of it.
    assign query_field[position] = use_next[position/2] ? next_row[position][FracWidth+:FieldWidth]
                                                        : current_row[position][FracWidth+:FieldWidth];
    assign query_frac_zero[position] = use_next[position/2] ? (next_row[position][FracWidth-1:0] == '0)
                                                            : (current_row[position][FracWidth-1:0] == '0);
    assign query_row[ElemWidth*position+:ElemWidth] = current_row[position];
  end

endmodule
