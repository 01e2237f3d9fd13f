// Accumulator RAM in two half-row banks with its read-modify-write pipeline for partial and merge updates.
module rpa_value_update
  import rpa_pkg::*;
#(
    parameter int unsigned Lanes = NumLanes,
    localparam int unsigned Elements = Lanes / PageTokens,
    localparam int unsigned RowDataWidth = 32 * Elements,
    localparam int unsigned Flight = ScaleAddLatency + 1,
    localparam int unsigned Halves = 2,
    localparam int unsigned HalfElems = Elements / Halves
) (
    input logic clk,
    input logic rst_n,
    input logic bf16,

    // UPDATE REQUEST
    input logic                      update_valid,
    input logic                      update_read,    // the update needs the old row
    input logic                      update_merge,   // shift applies to the merge input
    input logic   [ AccRowWidth-1:0] update_row,
    input logic   [      Halves-1:0] update_halves,
    input shift_t                    update_shift,
    input logic   [RowDataWidth-1:0] update_data,    // merge input

    // PARTIALS, ONE CYCLE AFTER THE REQUEST
    input fp32_t [Elements-1:0] partials,

    // WRITE-BACK READ PORT
    input  logic                    read_enable,
    input  logic [ AccRowWidth-1:0] read_row,
    output logic [RowDataWidth-1:0] read_data,

    // UPDATES IN FLIGHT
    output logic [  Flight-1:0]                  flight_valid,
    output logic [  Flight-1:0][AccRowWidth-1:0] flight_row,
    output logic [  Flight-1:0][     Halves-1:0] flight_halves,
    output logic [Elements-1:0]                  result_valid
);

  localparam int unsigned WriteStage = Flight - 1;
  localparam int unsigned HalfWidth = RowDataWidth / Halves;
  localparam fp32_t NegativeZero = 32'h8000_0000;

  fp32_t [Elements-1:0] ram_rdata;
  fp32_t [Elements-1:0] ram_wdata;

  logic operand_read;
  logic operand_merge;
  shift_t operand_shift;
  fp32_t [Elements-1:0] operand_data;
  logic read_pending;

  fp32_t [Elements-1:0] results;
  logic [Elements-1:0] keep_sign;
  logic [ScaleAddLatency-1:0][Elements-1:0] keep_sign_q;

  // HALF-ROW BANKS
  // A BF16 update reads and writes only its own half, so the two halves of one row
  // can be in flight together. Write-back reads take both ports outright and come
  // only while no update is in flight.
  for (genvar half = 0; half < Halves; half++) begin : g_bank
    logic bank_re;
    logic [AccRowWidth-1:0] bank_raddr;

    assign bank_re = read_enable || (update_valid && update_read && update_halves[half]);
    assign bank_raddr = read_enable ? read_row : update_row;

    rpa_ram_1r1w #(
        .Depth     (AccRows),
        .Width     (HalfWidth),
        .MacroDepth(AccRows)
    ) u_ram (
        .clk  (clk),
        .we   (flight_valid[WriteStage] && flight_halves[WriteStage][half]),
        .waddr(flight_row[WriteStage]),
        .wdata(ram_wdata[half*HalfElems+:HalfElems]),
        .wmask('1),
        .re   (bank_re),
        .raddr(bank_raddr),
        .rdata(ram_rdata[half*HalfElems+:HalfElems])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pending <= 1'b0;
    end else begin
      read_pending <= read_enable;
    end
  end

  always_ff @(posedge clk) begin
    if (read_pending) read_data <= ram_rdata;
  end

  // STAGE PIPELINE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight_valid <= '0;
    end else begin
      flight_valid <= {flight_valid[Flight-2:0], update_valid};
    end
  end

  always_ff @(posedge clk) begin
    flight_row    <= {flight_row[Flight-2:0], update_row};
    flight_halves <= {flight_halves[Flight-2:0], update_halves};
  end

  always_ff @(posedge clk) begin
    if (update_valid) begin
      operand_read  <= update_read;
      operand_merge <= update_merge;
      operand_shift <= update_shift;
    end
    if (update_valid && update_merge) operand_data <= update_data;
  end

  // SCALED ADDS
  // A BF16 strip yields a half row of partials on the even outputs, and both
  // halves of the row take them. Only the half in the request is written.
  for (genvar elem = 0; elem < Elements; elem++) begin : g_add
    fp32_t old_value;
    fp32_t partial;
    fp32_t new_value;

    assign old_value = operand_read ? ram_rdata[elem] : Fp32PosZero;
    assign partial = bf16 ? partials[2*(elem%HalfElems)] : partials[elem];
    assign new_value = operand_merge ? operand_data[elem] : partial;
    assign keep_sign[elem] = !operand_merge && !operand_read && (partial == NegativeZero);

    rpa_value_add u_scale_add (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (flight_valid[0]),
        .a        (old_value),
        .ka       (operand_merge ? '0 : operand_shift),
        .b        (new_value),
        .kb       (operand_merge ? operand_shift : '0),
        .out_valid(result_valid[elem]),
        .result   (results[elem])
    );
  end

  // FRESH NEGATIVE ZERO
  // A fresh row takes its partial through the adder with a zero addend. That is
  // exact for every partial except -0 (a negative partial that underflowed), which
  // the adder returns as +0, and the sign is put back at the write.
  always_ff @(posedge clk) begin
    keep_sign_q <= {keep_sign_q[ScaleAddLatency-2:0], keep_sign};
  end

  always_comb begin
    for (int elem = 0; elem < Elements; elem++) begin
      ram_wdata[elem] = results[elem]
          | (keep_sign_q[ScaleAddLatency-1][elem] ? NegativeZero : Fp32PosZero);
    end
  end

endmodule
