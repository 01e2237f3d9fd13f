// Simulation model of the ASAP7 64x64 one-read one-write register-file macro.
module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [5:0]  raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [5:0]  waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  logic [63:0] memory[64];

  always_ff @(posedge wclk) begin
    if (wen_in) memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  // IDLE READ NOISE
  // Return noise in every cycle that does not follow a read, so that a unit
  // relying on held read data fails in simulation. The generator is private
  // and starts from the random initial value that Verilator gives its state,
  // because $urandom would shift the random sequence of the testbench.
  localparam logic [63:0] Golden = 64'h9E37_79B9_7F4A_7C15;

  logic [63:0] noise_state;

  function automatic logic [63:0] mix(logic [63:0] value);
    logic [63:0] bits = value;
    bits = (bits ^ (bits >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    bits = (bits ^ (bits >> 27)) * 64'h94D0_49BB_1331_11EB;
    return bits ^ (bits >> 31);
  endfunction

  always_ff @(posedge rclk) begin
    noise_state <= noise_state + Golden;
  end

  always_ff @(posedge rclk) begin
    if (ren_in) rdata_out <= memory[raddr_in];
    else rdata_out <= mix(noise_state);
  end

endmodule
