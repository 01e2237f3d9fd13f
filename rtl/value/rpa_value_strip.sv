// Loads V strips from the staging ring into a ping-pong register and serves groups of 8 elements.
module rpa_value_strip
  import rpa_pkg::*;
#(
    localparam int unsigned Halves = 2,
    localparam int unsigned GroupElems = 8,
    localparam int unsigned ElemWidth = 16,
    localparam int unsigned GroupWidth = 2,
    localparam int unsigned BeatWidth = 3
) (
    input logic clk,
    input logic rst_n,

    // JOB
    input fmt_e fmt,
    input logic dim128,
    input logic flush,

    // V PAGE ITEM
    input  logic                      page_valid,
    input  logic [StageSlotWidth-1:0] page_slot,
    input  row_t                      page_first,
    input  row_t                      page_last,
    output logic                      page_done,

    // STAGING READ PORT
    output logic                       stage_ren,
    output logic  [StageAddrWidth-1:0] stage_addr,
    input  data_t                      stage_rdata,

    // STRIP HAND-OFF
    output logic strip_ready,
    output logic strip_half,
    input  logic strip_release,

    // GROUP READ
    input  logic                                                 read_half,
    input  logic [GroupWidth-1:0]                                read_group,
    output logic [PageTokens-1:0][GroupElems-1:0][ElemWidth-1:0] read_values
);

  localparam int unsigned Fp8Width = 8;
  localparam int unsigned Fp8GroupBits = GroupElems * Fp8Width;
  localparam int unsigned Bf16GroupBits = GroupElems * ElemWidth;
  localparam int unsigned RowShiftWidth = 2;
  localparam int unsigned SlotShiftWidth = 3;

  // Declared packed to keep synthesis from inferring a memory for the strips.
  data_t [Halves-1:0][PageTokens-1:0] strip;

  logic [Halves-1:0] full;
  logic write_half;
  logic read_ptr;

  logic in_strip;  // rows of the current strip remain
  row_t row_q;
  logic [BeatWidth-1:0] beat_q;
  row_t row;
  logic [BeatWidth-1:0] last_beat;
  logic [RowShiftWidth-1:0] row_shift;
  logic [SlotShiftWidth-1:0] slot_shift;
  logic strip_end;

  logic fill_valid;
  logic fill_half;
  row_t fill_row;
  logic fill_last;

  // GEOMETRY
  always_comb begin
    row_shift = RowShiftWidth'(1);
    if (fmt == FMT_BF16) row_shift = row_shift + RowShiftWidth'(1);
    if (dim128) row_shift = row_shift + RowShiftWidth'(1);
  end

  assign slot_shift = SlotShiftWidth'(row_shift) + SlotShiftWidth'(RowWidth);
  assign last_beat = BeatWidth'(row_beats(fmt, dim128) - 4'd1);
  assign row = in_strip ? row_q : page_first;
  assign strip_end = (row == page_last);

  // STAGING READS
  assign stage_ren = page_valid && !flush && !full[write_half];
  assign stage_addr = (StageAddrWidth'(page_slot) << slot_shift)
      | (StageAddrWidth'(row) << row_shift) | StageAddrWidth'(beat_q);
  assign page_done = stage_ren && strip_end && (beat_q == last_beat);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      in_strip   <= 1'b0;
      row_q      <= '0;
      beat_q     <= '0;
      write_half <= 1'b0;
    end else if (stage_ren) begin
      in_strip <= !strip_end;
      row_q    <= row + row_t'(1);
      if (strip_end) begin
        write_half <= !write_half;
        beat_q     <= (beat_q == last_beat) ? '0 : beat_q + BeatWidth'(1);
      end
    end
  end

  // STRIP FILL
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      fill_valid <= 1'b0;
      fill_last  <= 1'b0;
    end else begin
      fill_valid <= stage_ren;
      fill_last  <= stage_ren && strip_end;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_ren) begin
      fill_half <= write_half;
      fill_row  <= row;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_valid) strip[fill_half][fill_row] <= stage_rdata;
  end

  // HALF OWNERSHIP
  // A half is marked full with the write of its last row, one cycle after the
  // staging read, to keep the consumer off a half whose last row is in flight.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      full     <= '0;
      read_ptr <= 1'b0;
    end else begin
      if (fill_valid && fill_last) full[fill_half] <= 1'b1;
      if (strip_release) begin
        full[read_ptr] <= 1'b0;
        read_ptr       <= !read_ptr;
      end
    end
  end

  assign strip_ready = full[read_ptr];
  assign strip_half  = read_ptr;

  // GROUP SELECT
  always_comb begin
    for (int token = 0; token < PageTokens; token++) begin
      for (int elem = 0; elem < GroupElems; elem++) begin
        if (fmt == FMT_BF16) begin
          read_values[token][elem] =
              strip[read_half][token][int'(read_group[0])*Bf16GroupBits+elem*ElemWidth+:ElemWidth];
        end else begin
          read_values[token][elem] = ElemWidth'(
              strip[read_half][token][int'(read_group)*Fp8GroupBits+elem*Fp8Width+:Fp8Width]);
        end
      end
    end
  end

endmodule
