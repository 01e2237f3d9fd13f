// AXI4 write master that sends the beats of one job output from the beat store in bursts ending at 256-byte boundaries.
module rpa_wb_axi
  import rpa_pkg::*;
#(
    parameter  int unsigned Slots          = 16,
    localparam int unsigned SlotWidth      = $clog2(Slots),
    localparam int unsigned BeatCountWidth = 8
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // JOB
    input  logic                       start,
    input  addr_t                      base,
    input  logic  [BeatCountWidth-1:0] beats,
    output logic                       complete,
    output logic                       write_error,

    // BEAT STORE
    input  logic                  beat_done,
    output logic                  beat_free,
    output logic                  store_re,
    output logic  [SlotWidth-1:0] store_raddr,
    input  data_t                 store_rdata,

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

  localparam int unsigned LenWidth = $clog2(BurstBeats);
  localparam int unsigned OpenWidth = $clog2(MaxWriteBursts + 1);
  localparam int unsigned AllowedWidth = $clog2(MaxWriteBursts * BurstBeats + 1);
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned BlockShift = $clog2(BurstBytes);
  localparam logic [2:0] SizeBeat = 3'($clog2(BeatBytes));
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheBufferable = 4'b0011;

  logic busy;
  logic first_burst;
  logic [BeatCountWidth-1:0] beats_left;
  logic [OpenWidth-1:0] open_bursts;
  logic aw_pending;
  logic [LenWidth-1:0] aw_len;
  addr_t burst_addr;
  logic [LenWidth:0] room;
  logic [LenWidth:0] burst_beats;
  logic aw_load;
  logic aw_fire;
  logic b_fire;

  // BURST SPLIT
  // Every burst but the last ends on a block boundary, so a burst after the
  // first starts at the next block.
  assign burst_addr = first_burst ? base : {awaddr[AddrWidth-1:BlockShift] + 1'b1, BlockShift'(0)};
  assign room = (LenWidth + 1)'(BurstBeats) - (LenWidth + 1)'(burst_addr[BeatShift+:LenWidth]);
  assign burst_beats = (beats_left < BeatCountWidth'(room)) ? (LenWidth + 1)'(beats_left) : room;
  assign aw_fire = aw_pending && awready;
  assign b_fire = bvalid && bready;

  // Outstanding bursts are counted from the raised request, so the limit also
  // covers a request that still waits for awready.
  assign aw_load = busy && (beats_left != '0) && (!aw_pending || awready)
      && ((open_bursts < OpenWidth'(MaxWriteBursts)) || b_fire);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      busy        <= 1'b0;
      first_burst <= 1'b1;
      beats_left  <= '0;
      open_bursts <= '0;
      aw_pending  <= 1'b0;
      write_error <= 1'b0;
      complete    <= 1'b0;
    end else begin
      complete <= 1'b0;
      if (start) begin
        busy       <= 1'b1;
        beats_left <= beats;
      end else if (busy && beats_left == '0 && !aw_pending && open_bursts == '0) begin
        busy     <= 1'b0;
        complete <= 1'b1;
      end

      if (aw_load) begin
        beats_left  <= beats_left - BeatCountWidth'(burst_beats);
        aw_pending  <= 1'b1;
        first_burst <= 1'b0;
      end else if (aw_fire) begin
        aw_pending <= 1'b0;
      end

      open_bursts <= open_bursts + OpenWidth'(aw_load) - OpenWidth'(b_fire);
      if (b_fire && bresp[1]) write_error <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_load) begin
      awaddr <= burst_addr;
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

  // W CHANNEL
  // The beat on the bus is the store read data. While it waits for wready the
  // same slot is read again every cycle, because the store output does not hold.
  // A burst's beats are allowed from the edge that raises its AW request, not
  // from its handshake, because a slave may hold awready until it sees wvalid.
  logic [AllowedWidth-1:0] allowed;  // beats of requested bursts not yet loaded
  logic [SlotWidth:0] available;  // complete beats in the store not yet loaded
  logic [BeatCountWidth-1:0] unsent;
  logic [LenWidth-1:0] block_beat;
  logic [SlotWidth-1:0] slot;
  logic [SlotWidth-1:0] next_slot;
  logic w_valid;
  logic w_last;
  logic hold;
  logic load;

  assign hold = w_valid && !wready;
  assign load = !hold && (available != '0) && (allowed != '0);
  assign store_re = hold || load;
  assign store_raddr = hold ? slot : next_slot;
  assign beat_free = w_valid && wready;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      allowed   <= '0;
      available <= '0;
      next_slot <= '0;
      w_valid   <= 1'b0;
    end else begin
      allowed   <= allowed + (aw_load ? AllowedWidth'(burst_beats) : '0) - AllowedWidth'(load);
      available <= available + (SlotWidth + 1)'(beat_done) - (SlotWidth + 1)'(load);
      if (load) next_slot <= next_slot + 1'b1;
      if (load) begin
        w_valid <= 1'b1;
      end else if (beat_free) begin
        w_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      unsent     <= beats;
      block_beat <= base[BeatShift+:LenWidth];
    end else if (load) begin
      unsent     <= unsent - 1'b1;
      block_beat <= block_beat + 1'b1;
    end
    if (load) begin
      slot   <= next_slot;
      w_last <= (block_beat == '1) || (unsent == BeatCountWidth'(1));
    end
  end

  assign wvalid = w_valid && rst_n;
  assign wdata  = store_rdata;
  assign wstrb  = '1;
  assign wlast  = w_last;

  // B CHANNEL
  // Every burst uses ID 0, and bresp[1] alone separates SLVERR and DECERR from OKAY.
  logic unused_response;

  assign bready = rst_n;
  assign unused_response = ^{bid, bresp[0]};

endmodule
