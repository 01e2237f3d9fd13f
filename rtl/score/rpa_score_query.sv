// Query store of two job slots and the two query row registers of the score array.
module rpa_score_query
  import rpa_pkg::*;
#(
    localparam int unsigned ElemWidth  = 16,
    localparam int unsigned FieldWidth = 8,
    localparam int unsigned QueryBits  = NumLanes * ElemWidth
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
    input logic [NumLanes/2-1:0] use_next,  // one copy per lane pair
    output logic next_ready,
    output head_t next_pass,
    output logic [NumLanes-1:0][FieldWidth-1:0] query_field,  // exponent field for the Emax search
    output logic [NumLanes-1:0] query_frac_zero,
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
  localparam int unsigned BeatCountWidth = WordSelWidth + 2;
  localparam int unsigned QuarterWidth = 2;
  localparam int unsigned HalfRowElems = NumLanes / 2;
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
  assign query_complete = job_found && (job_beats == (BeatCountWidth'(heads) << (dim128 ? 3 : 2)));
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
  logic [QuarterWidth-1:0] load_word;
  logic [QuarterWidth-1:0] read_word;
  logic read_last;
  head_t load_pass;
  logic [WordSelWidth-1:0] slot_word;
  logic write_next;
  logic [QuarterWidth-1:0] write_word;

  assign bf16 = (fmt == FMT_BF16);
  assign load_start = job_live && query_complete && !next_ready && !load_busy && !load_block;
  assign store_re = job_live && (load_busy || load_start);
  assign read_word = load_busy ? load_word : '0;
  assign read_last = short_load ? read_word[0] : (read_word == '1);
  assign slot_word = short_load ? WordSelWidth'({load_pass, read_word[0]})
                                : WordSelWidth'({load_pass, read_word});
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
    end else begin
      write_next <= store_re;
      write_word <= read_word;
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
  // position 2p and element 64 + p from position 2p + 1, so word k of a BF16
  // row fills every second position of one half of the register.
  logic [ElemWidth-1:0] next_row[NumLanes];
  logic [ElemWidth-1:0] current_row[NumLanes];

  for (genvar position = 0; position < NumLanes; position++) begin : g_position
    localparam int unsigned LinearQuarter = position / WordElems;
    localparam int unsigned LinearElem = position % WordElems;
    localparam int unsigned PairHalf = position / HalfRowElems;
    localparam int unsigned PairParity = position % 2;
    localparam int unsigned PairElem = (position % HalfRowElems) / 2;

    logic linear_write;
    logic pair_write;

    assign linear_write = write_next && !bf16 && (write_word == QuarterWidth'(LinearQuarter));
    assign pair_write = write_next && bf16 && (write_word[0] == 1'(PairHalf))
        && (write_word[1] == 1'(PairParity));

    always_ff @(posedge clk) begin
      if (linear_write) begin
        next_row[position] <= store_rdata[ElemWidth*LinearElem+:ElemWidth];
      end else if (pair_write) begin
        next_row[position] <= store_rdata[ElemWidth*PairElem+:ElemWidth];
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
