// Output queue of score transfers in register-file macros, records written at issue and scores at the array end.
module rpa_score_outq #(
    parameter  int unsigned Depth       = 32,
    parameter  int unsigned RecordWidth = 21,
    parameter  int unsigned ScoreWidth  = 64,
    localparam int unsigned PtrWidth    = $clog2(Depth),
    localparam int unsigned CountWidth  = $clog2(Depth + 1)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   record_push,
    input  logic [RecordWidth-1:0] record_in,
    input  logic                   score_push,
    input  logic [ ScoreWidth-1:0] score_in,
    output logic                   out_valid,
    input  logic                   out_ready,
    output logic [RecordWidth-1:0] out_record,
    output logic [ ScoreWidth-1:0] out_score,
    output logic [ CountWidth-1:0] records_held,
    output logic [ CountWidth-1:0] scores_held
);

  logic [PtrWidth-1:0] record_ptr;
  logic [PtrWidth-1:0] score_ptr;
  logic [PtrWidth-1:0] head_ptr;
  logic [PtrWidth-1:0] next_head;
  logic pop;
  logic read_en;

  // HEAD READ
  // The head entry is read again in every cycle, because the macro output does
  // not hold while its read enable is low. An entry is read only from the
  // cycle after its score was written, so a read never meets the write of its
  // own word.
  assign pop = out_valid && out_ready;
  assign next_head = head_ptr + PtrWidth'(pop);
  assign read_en = (scores_held != CountWidth'(pop));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_ptr   <= '0;
      score_ptr    <= '0;
      head_ptr     <= '0;
      records_held <= '0;
      scores_held  <= '0;
      out_valid    <= 1'b0;
    end else begin
      record_ptr   <= record_ptr + PtrWidth'(record_push);
      score_ptr    <= score_ptr + PtrWidth'(score_push);
      head_ptr     <= next_head;
      records_held <= records_held + CountWidth'(record_push) - CountWidth'(pop);
      scores_held  <= scores_held + CountWidth'(score_push) - CountWidth'(pop);
      out_valid    <= read_en;
    end
  end

  // STORAGE
  rpa_ram_1r1w #(
      .Depth     (Depth),
      .Width     (RecordWidth),
      .MacroDepth(64)
  ) u_records (
      .clk  (clk),
      .we   (record_push),
      .waddr(record_ptr),
      .wdata(record_in),
      .wmask('1),
      .re   (read_en),
      .raddr(next_head),
      .rdata(out_record)
  );

  rpa_ram_1r1w #(
      .Depth     (Depth),
      .Width     (ScoreWidth),
      .MacroDepth(64)
  ) u_scores (
      .clk  (clk),
      .we   (score_push),
      .waddr(score_ptr),
      .wdata(score_in),
      .wmask('1),
      .re   (read_en),
      .raddr(next_head),
      .rdata(out_score)
  );

endmodule
