// Read command split into AXI bursts, one reorder buffer slot per burst or job end.
module rpa_kv_reader_issue
  import rpa_pkg::*;
  import rpa_kv_reader_pkg::*;
#(
    parameter int unsigned Ids = NumIds,
    localparam int unsigned IdBits = $clog2(Ids),
    localparam int unsigned BeatWidth = $clog2(BurstBeats)
) (
    input logic clk,
    input logic rst_n,

    // COMMANDS
    input  logic                     cmd_valid,
    output logic                     cmd_ready,
    input  rd_cmd_t                  cmd,
    input  logic    [QueueDepth-1:0] failed_jobs,

    // SLOT ALLOCATION
    output logic                       alloc,
    output logic                       alloc_end,
    output tag_t                       alloc_tag,
    output logic       [BeatWidth-1:0] alloc_len,
    output slot_info_t                 alloc_info,
    input  logic                       slot_free,
    input  logic       [   IdBits-1:0] alloc_id,

    // AR CHANNEL
    output logic                arvalid,
    input  logic                arready,
    output logic  [IdWidth-1:0] arid,
    output addr_t               araddr,
    output logic  [        7:0] arlen,
    output logic  [        2:0] arsize,
    output logic  [        1:0] arburst,
    output logic  [        3:0] arcache,
    output logic  [        2:0] arprot
);

  localparam int unsigned BeatAddrWidth = $clog2(BeatBytes);
  localparam int unsigned BlockAddrWidth = $clog2(BurstBytes);
  localparam int unsigned BlockWidth = AddrWidth - BlockAddrWidth;
  localparam int unsigned OffsetWidth = BlockAddrWidth - BeatAddrWidth;
  localparam int unsigned LenWidth = OffsetWidth + 1;
  localparam int unsigned RemainWidth = $bits(cmd.beats);
  localparam int unsigned ArWidth = $bits(ar_request_t);

  localparam logic [2:0] ArSizeBeat = 3'(BeatAddrWidth);
  localparam logic [1:0] ArBurstIncr = 2'b01;
  localparam logic [3:0] ArCacheModifiable = 4'b0011;
  localparam logic [2:0] ArProtData = 3'b000;

  // COMMAND REGISTER
  logic                             cmd_held;
  rd_cmd_t                          cmd_q;
  logic                             load;
  logic        [               1:0] load_beats_log2;
  logic        [PageBurstWidth-1:0] load_burst_first;
  logic        [PageBurstWidth-1:0] load_burst_last;

  // BURST GENERATOR
  logic                             gen_valid;
  rd_kind_e                         gen_kind;
  tag_t                             gen_tag;
  fmt_e                             gen_fmt;
  logic                             gen_dim128;
  row_t                             gen_first;
  row_t                             gen_last;
  logic        [    BlockWidth-1:0] gen_block;
  logic        [   OffsetWidth-1:0] gen_offset;
  logic        [   RemainWidth-1:0] gen_remaining;
  logic        [PageBurstWidth-1:0] gen_burst;
  logic        [PageBurstWidth-1:0] gen_burst_first;
  logic        [PageBurstWidth-1:0] gen_burst_last;
  logic                             gen_value_phase;
  logic        [    BlockWidth-1:0] gen_value_block;

  logic                             is_page;
  logic                             is_end;
  logic                             is_linear;
  logic        [      LenWidth-1:0] room;
  logic                             linear_fits;
  logic        [      LenWidth-1:0] burst_beats;
  logic                             page_phase_done;
  logic                             last_burst;
  logic                             drop;
  logic                             emit;
  logic                             done;
  dest_e                            dest;

  // AR QUEUE
  ar_request_t                      ar_in;
  ar_request_t                      ar_out;
  logic                             ar_room;
  logic                             ar_pending;

  /* verilator lint_off UNUSEDSIGNAL */
  logic        [               1:0] ar_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // COMMAND REGISTER
  assign cmd_ready = !cmd_held || load;

  always_ff @(posedge clk) begin
    if (!rst_n) cmd_held <= 1'b0;
    else if (cmd_valid && cmd_ready) cmd_held <= 1'b1;
    else if (load) cmd_held <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (cmd_valid && cmd_ready) cmd_q <= cmd;
  end

  // PAGE BURSTS
  // Burst b of a page holds bytes 256 b to 256 b + 255, so row r sits in burst r * rb / 8.
  assign load_beats_log2 = row_beats_log2(cmd_q.fmt, cmd_q.dim128);
  assign load_burst_first = PageBurstWidth'(cmd_q.first >> (2'(OffsetWidth) - load_beats_log2));
  assign load_burst_last = PageBurstWidth'(cmd_q.last >> (2'(OffsetWidth) - load_beats_log2));

  // GENERATOR LOAD
  assign load = cmd_held && (!gen_valid || done);

  always_ff @(posedge clk) begin
    if (!rst_n) gen_valid <= 1'b0;
    else if (load) gen_valid <= 1'b1;
    else if (done) gen_valid <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (load) begin
      gen_kind        <= cmd_q.kind;
      gen_tag         <= cmd_q.tag;
      gen_fmt         <= cmd_q.fmt;
      gen_dim128      <= cmd_q.dim128;
      gen_first       <= cmd_q.first;
      gen_last        <= cmd_q.last;
      gen_remaining   <= cmd_q.beats;
      gen_burst       <= load_burst_first;
      gen_burst_first <= load_burst_first;
      gen_burst_last  <= load_burst_last;
      gen_value_phase <= 1'b0;
      gen_value_block <= cmd_q.v_addr[AddrWidth-1:BlockAddrWidth] + BlockWidth'(load_burst_first);
      if (cmd_q.kind == RD_PAGE) begin
        gen_block  <= cmd_q.addr[AddrWidth-1:BlockAddrWidth] + BlockWidth'(load_burst_first);
        gen_offset <= '0;
      end else begin
        gen_block  <= cmd_q.addr[AddrWidth-1:BlockAddrWidth];
        gen_offset <= cmd_q.addr[BlockAddrWidth-1:BeatAddrWidth];
      end
    end else if (emit && !last_burst) begin
      if (is_page && page_phase_done) begin
        gen_value_phase <= 1'b1;
        gen_block       <= gen_value_block;
        gen_burst       <= gen_burst_first;
      end else begin
        gen_block     <= gen_block + 1'b1;
        gen_offset    <= '0;
        gen_remaining <= gen_remaining - RemainWidth'(burst_beats);
        gen_burst     <= gen_burst + 1'b1;
      end
    end
  end

  // BURST SIZE
  // A linear burst runs to the next 256-byte boundary or to the end of the command.
  assign is_page = (gen_kind == RD_PAGE);
  assign is_end = (gen_kind == RD_END);
  assign is_linear = (gen_kind == RD_TABLE) || (gen_kind == RD_QUERY) || (gen_kind == RD_PARTIAL);
  assign room = LenWidth'(BurstBeats) - LenWidth'(gen_offset);
  assign linear_fits = (gen_remaining <= RemainWidth'(room));
  assign burst_beats = (is_page || !linear_fits) ? room : LenWidth'(gen_remaining);
  assign page_phase_done = (gen_burst == gen_burst_last);
  assign last_burst = is_end || (is_page ? (gen_value_phase && page_phase_done) : linear_fits);

  // ISSUE
  // Commands of a failed job are consumed without bursts, and its RD_END still takes a slot.
  assign drop = gen_valid && !is_end
      && (failed_jobs[gen_tag] || !(is_page || is_linear) || (is_linear && gen_remaining == '0));
  assign emit = gen_valid && !drop && slot_free && (is_end || ar_room);
  assign done = drop || (emit && last_burst);

  always_comb begin
    case (gen_kind)
      RD_TABLE: dest = DEST_TABLE;
      RD_QUERY: dest = DEST_QUERY;
      RD_PARTIAL: dest = DEST_PARTIAL;
      default: dest = gen_value_phase ? DEST_VALUE : DEST_KEY;
    endcase
  end

  assign alloc                 = emit;
  assign alloc_end             = is_end;
  assign alloc_tag             = gen_tag;
  assign alloc_len             = BeatWidth'(burst_beats - 1'b1);
  assign alloc_info.dest       = dest;
  assign alloc_info.fmt        = gen_fmt;
  assign alloc_info.dim128     = gen_dim128;
  assign alloc_info.burst      = gen_burst;
  assign alloc_info.page_start = is_page && (gen_burst == gen_burst_first);
  assign alloc_info.page_end   = is_page && page_phase_done;
  assign alloc_info.first      = gen_first;
  assign alloc_info.last       = gen_last;

  // AR QUEUE
  assign ar_in.id              = IdWidth'(alloc_id);
  assign ar_in.addr            = {gen_block, gen_offset, BeatAddrWidth'(0)};
  assign ar_in.len             = 8'(burst_beats - 1'b1);

  rpa_fifo #(
      .Depth(2),
      .Width(ArWidth)
  ) u_ar_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (emit && !is_end),
      .in_ready (ar_room),
      .in_data  (ar_in),
      .out_valid(ar_pending),
      .out_ready(arready),
      .out_data (ar_out),
      .count    (ar_count)
  );

  // AR CHANNEL
  assign arvalid = ar_pending && rst_n;
  assign arid    = ar_out.id;
  assign araddr  = ar_out.addr;
  assign arlen   = ar_out.len;
  assign arsize  = ArSizeBeat;
  assign arburst = ArBurstIncr;
  assign arcache = ArCacheModifiable;
  assign arprot  = ArProtData;

endmodule
