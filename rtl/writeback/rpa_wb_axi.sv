// AXI4 write master that splits one job output into bursts ending at 256-byte boundaries.
module rpa_wb_axi
  import rpa_pkg::*;
#(
    localparam int unsigned BeatCountWidth = 8,
    localparam int unsigned LenWidth = $clog2(BurstBeats)
) (
    input logic clk,
    input logic rst_n,

    // JOB
    input  logic                       start,
    input  addr_t                      base,
    input  logic  [BeatCountWidth-1:0] beats,
    output logic                       complete,
    output logic                       write_error,

    // BEATS
    input  logic  in_valid,
    output logic  in_ready,
    input  data_t in_data,

    // AXI4 WRITE
    output logic                  awvalid,
    input  logic                  awready,
    output logic  [  IdWidth-1:0] awid,
    output addr_t                 awaddr,
    output logic  [          7:0] awlen,
    output logic  [          2:0] awsize,
    output logic  [          1:0] awburst,
    output logic  [          3:0] awcache,
    output logic  [          2:0] awprot,
    output logic                  wvalid,
    input  logic                  wready,
    output data_t                 wdata,
    output logic  [StrbWidth-1:0] wstrb,
    output logic                  wlast,
    input  logic                  bvalid,
    output logic                  bready,
    input  logic  [  IdWidth-1:0] bid,
    input  logic  [          1:0] bresp
);

  localparam int unsigned OpenWidth = $clog2(MaxWriteBursts + 1);
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned BlockShift = $clog2(BurstBytes);
  localparam logic [2:0] SizeBeat = 3'($clog2(BeatBytes));
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheBufferable = 4'b0011;

  logic busy;
  addr_t next_addr;
  logic [BeatCountWidth-1:0] beats_left;
  logic [OpenWidth-1:0] open_bursts;
  logic aw_pending;
  logic [LenWidth-1:0] aw_len;
  logic [LenWidth:0] room;
  logic [LenWidth:0] burst_beats;
  logic aw_load;
  logic aw_fire;
  logic b_fire;
  logic w_fire;

  logic len_valid;
  logic len_ready;
  logic [LenWidth-1:0] len_head;
  logic [LenWidth-1:0] beat_index;
  logic [OpenWidth-1:0] unused_len_count;
  logic unused_response;

  // BURST SPLIT
  assign room = (LenWidth + 1)'(BurstBeats) - (LenWidth + 1)'(next_addr[BeatShift+:LenWidth]);
  assign burst_beats = (beats_left < BeatCountWidth'(room)) ? (LenWidth + 1)'(beats_left) : room;
  assign aw_load = busy && (beats_left != '0) && (!aw_pending || awready)
      && (open_bursts < OpenWidth'(MaxWriteBursts) || b_fire) && len_ready;
  assign aw_fire = aw_pending && awready;
  assign b_fire = bvalid && bready;

  // Outstanding bursts are counted from the raised request. The limit then
  // also covers a request that still waits for awready.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy        <= 1'b0;
      beats_left  <= '0;
      open_bursts <= '0;
      aw_pending  <= 1'b0;
      write_error <= 1'b0;
      complete    <= 1'b0;
    end else begin
      complete <= 1'b0;
      if (start) begin
        busy        <= 1'b1;
        beats_left  <= beats;
        write_error <= 1'b0;
      end else if (busy && beats_left == '0 && !aw_pending && open_bursts == '0) begin
        busy     <= 1'b0;
        complete <= 1'b1;
      end

      if (aw_load) begin
        beats_left <= beats_left - BeatCountWidth'(burst_beats);
        aw_pending <= 1'b1;
      end else if (aw_fire) begin
        aw_pending <= 1'b0;
      end

      open_bursts <= open_bursts + OpenWidth'(aw_load) - OpenWidth'(b_fire);
      if (b_fire && bresp[1]) write_error <= 1'b1;
    end
  end

  // Every burst but the last ends on a block boundary. The next burst starts
  // at the following block, and only the block number is incremented.
  always_ff @(posedge clk) begin
    if (start) next_addr <= base;
    if (aw_load) begin
      next_addr <= {next_addr[AddrWidth-1:BlockShift] + 1'b1, BlockShift'(0)};
      awaddr <= next_addr;
      aw_len <= LenWidth'(burst_beats - 1'b1);
    end
  end

  // AW CHANNEL
  // The valid outputs are gated with reset so that they are low in the first reset cycle too.
  assign awvalid = aw_pending && rst_n;
  assign awid = '0;
  assign awlen = 8'(aw_len);
  assign awsize = SizeBeat;
  assign awburst = BurstIncr;
  assign awcache = CacheBufferable;
  assign awprot = '0;

  // BURST LENGTHS FOR THE W CHANNEL
  rpa_fifo #(
      .Depth(MaxWriteBursts),
      .Width(LenWidth)
  ) u_len_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_fire),
      .in_ready (len_ready),
      .in_data  (aw_len),
      .out_valid(len_valid),
      .out_ready(w_fire && wlast),
      .out_data (len_head),
      .count    (unused_len_count)
  );

  // W CHANNEL
  assign wvalid = in_valid && len_valid && rst_n;
  assign wdata = in_data;
  assign wstrb = '1;
  assign wlast = (beat_index == len_head);
  assign w_fire = wvalid && wready;
  assign in_ready = len_valid && wready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_index <= '0;
    end else if (w_fire) begin
      beat_index <= wlast ? '0 : beat_index + 1'b1;
    end
  end

  // B CHANNEL
  // Every burst uses ID 0, and bresp[1] alone separates SLVERR and DECERR from OKAY.
  assign bready = rst_n;
  assign unused_response = ^{bid, bresp[0]};

endmodule
