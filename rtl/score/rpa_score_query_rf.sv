// Query register file of G x d BF16 elements in flip-flops, one 128-lane row read a cycle.
module rpa_score_query_rf
  import rpa_pkg::*;
#(
    localparam int unsigned ElemWidth = 16,
    localparam int unsigned RowBits = NumLanes * ElemWidth,
    localparam int unsigned BeatsPerRow = RowBits / DataWidth,
    localparam int unsigned NumRows = NumHeads,
    localparam int unsigned NumBeats = NumRows * BeatsPerRow,
    localparam int unsigned BeatSelWidth = $clog2(NumBeats),
    localparam int unsigned RowSelWidth = $clog2(NumRows)
) (
    input  logic                     clk,
    input  logic                     write_en,
    input  logic  [BeatSelWidth-1:0] write_beat,
    input  data_t                    write_data,
    input  logic  [ RowSelWidth-1:0] read_row,
    output logic  [     RowBits-1:0] read_data
);

  localparam int unsigned PartSelWidth = $clog2(BeatsPerRow);

  data_t beats[NumBeats];

  // BEAT WRITE
  always_ff @(posedge clk) begin
    if (write_en) beats[write_beat] <= write_data;
  end

  // ROW READ
  always_comb begin
    for (int part = 0; part < BeatsPerRow; part++) begin
      read_data[part*DataWidth+:DataWidth] = beats[{read_row, PartSelWidth'(part)}];
    end
  end

endmodule
