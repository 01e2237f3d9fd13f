// Cycle model of the KV read engine's burst issue, shared by its checker and its proof.
module rpa_kv_reader_issue_model
  import rpa_pkg::*;
  import rpa_kv_reader_pkg::*;
#(
    parameter int unsigned SlotWidth = 1,  // width of the slot kept with each queued burst
    localparam int unsigned BlockWidth = AddrWidth - $clog2(BurstBytes)
) (
    input logic clk,
    input logic rst_n,

    // OBSERVED
    input logic                  cmd_valid,
    input logic                  cmd_ready,
    input rd_cmd_t               cmd,
    input logic [QueueDepth-1:0] failed_jobs,
    input logic                  slot_free,
    input logic                  alloc,
    input logic                  alloc_end,
    input logic [ SlotWidth-1:0] alloc_slot,
    input logic                  arvalid,
    input logic                  arready,

    // COMMAND REGISTER
    output logic    next_valid,  // accepted, waiting for the generator
    output rd_cmd_t next_cmd,

    // CURRENT COMMAND
    output logic                      current_valid,
    output rd_kind_e                  current_kind,
    output tag_t                      current_tag,
    output fmt_e                      current_fmt,
    output logic                      current_dim128,
    output row_t                      current_first,
    output row_t                      current_last,
    output logic [    BlockWidth-1:0] current_block,
    output logic [               2:0] current_offset,
    output logic [$bits(cmd.beats)-1:0] current_remaining,
    output logic [PageBurstWidth-1:0] current_burst,
    output logic [PageBurstWidth-1:0] current_burst_first,
    output logic [PageBurstWidth-1:0] current_burst_last,
    output logic                      current_value_phase,
    output logic [    BlockWidth-1:0] current_value_block,

    // PREDICTIONS
    output logic       is_page,
    output logic       is_end,
    output logic       is_linear,
    output logic [3:0] length,
    output logic       last_burst,
    output logic       drop,
    output logic       emit,
    output logic       load,

    // AR QUEUE
    output logic [1:0][SlotWidth-1:0] pending_slot,
    output addr_t [1:0]               pending_addr,
    output logic [1:0][          7:0] pending_len,
    output logic                      pending_write,
    output logic                      pending_read,
    output logic      [          1:0] pending_count,
    output logic      [ SlotWidth-1:0] expected_slot,
    output addr_t                     expected_addr,
    output logic      [          7:0] expected_len
);

  localparam int unsigned RemainWidth = $bits(cmd.beats);

  typedef struct packed {
    rd_kind_e                  kind;
    tag_t                      tag;
    fmt_e                      fmt;
    logic                      dim128;
    row_t                      first;
    row_t                      last;
    logic [BlockWidth-1:0]     block;
    logic [2:0]                offset;
    logic [RemainWidth-1:0]    remaining;
    logic [PageBurstWidth-1:0] burst;
    logic [PageBurstWidth-1:0] burst_first;
    logic [PageBurstWidth-1:0] burst_last;
    logic                      value_phase;
    logic [BlockWidth-1:0]     value_block;
  } cursor_t;

  cursor_t    current;
  cursor_t    loaded;
  logic [7:0] first_beat;
  logic [7:0] last_beat;
  logic [3:0] room;
  logic       done;

  // LOADED COMMAND
  assign first_beat = 8'(next_cmd.first) * 8'(row_beats(next_cmd.fmt, next_cmd.dim128));
  assign last_beat  = 8'(next_cmd.last) * 8'(row_beats(next_cmd.fmt, next_cmd.dim128));

  always_comb begin
    loaded.kind        = next_cmd.kind;
    loaded.tag         = next_cmd.tag;
    loaded.fmt         = next_cmd.fmt;
    loaded.dim128      = next_cmd.dim128;
    loaded.first       = next_cmd.first;
    loaded.last        = next_cmd.last;
    loaded.remaining   = next_cmd.beats;
    loaded.burst_first = PageBurstWidth'(first_beat / 8);
    loaded.burst_last  = PageBurstWidth'(last_beat / 8);
    loaded.burst       = loaded.burst_first;
    loaded.value_phase = 1'b0;
    loaded.value_block = next_cmd.v_addr[AddrWidth-1-:BlockWidth] + BlockWidth'(loaded.burst_first);
    if (next_cmd.kind == RD_PAGE) begin
      loaded.block  = next_cmd.addr[AddrWidth-1-:BlockWidth] + BlockWidth'(loaded.burst_first);
      loaded.offset = '0;
    end else begin
      loaded.block  = next_cmd.addr[AddrWidth-1-:BlockWidth];
      loaded.offset = next_cmd.addr[7:5];
    end
  end

  // NEXT BURST
  // A burst runs to the next 256-byte boundary or to the end of the command.
  assign is_page    = (current.kind == RD_PAGE);
  assign is_end     = (current.kind == RD_END);
  assign is_linear  = current.kind inside {RD_TABLE, RD_QUERY, RD_PARTIAL};
  assign room       = 4'd8 - 4'(current.offset);
  assign length     = (is_linear && current.remaining < RemainWidth'(room)) ? 4'(current.remaining) : room;
  assign last_burst = is_end || (is_page && current.value_phase && current.burst == current.burst_last)
      || (is_linear && current.remaining <= RemainWidth'(room));

  // Failed jobs and unknown or empty commands leave without bursts.
  assign drop = current_valid && !is_end
      && (failed_jobs[current.tag] || !(is_page || is_linear) || (is_linear && current.remaining == '0));
  assign emit = current_valid && !drop && slot_free && (is_end || pending_count != 2'd2);
  assign done = drop || (emit && last_burst);
  assign load = next_valid && (!current_valid || done);

  // STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_valid    <= 1'b0;
      current_valid <= 1'b0;
      pending_write <= 1'b0;
      pending_read  <= 1'b0;
      pending_count <= '0;
    end else begin
      // Commands
      if (cmd_valid && cmd_ready) next_valid <= 1'b1;
      else if (load) next_valid <= 1'b0;
      if (cmd_valid && cmd_ready) next_cmd <= cmd;
      if (load) current_valid <= 1'b1;
      else if (done) current_valid <= 1'b0;

      // Cursor
      if (load) begin
        current <= loaded;
      end else if (emit && !last_burst) begin
        if (is_page && current.burst == current.burst_last) begin
          current.value_phase <= 1'b1;
          current.block       <= current.value_block;
          current.burst       <= current.burst_first;
        end else begin
          current.block     <= current.block + 1'b1;
          current.offset    <= '0;
          current.remaining <= current.remaining - RemainWidth'(length);
          current.burst     <= current.burst + 1'b1;
        end
      end

      // Bursts waiting for their AR handshake
      if (alloc && !alloc_end) begin
        pending_slot[pending_write] <= alloc_slot;
        pending_addr[pending_write] <= {current.block, current.offset, 5'b0};
        pending_len[pending_write]  <= 8'(length - 1'b1);
        pending_write               <= !pending_write;
      end
      if (arvalid && arready) pending_read <= !pending_read;
      pending_count <= pending_count + 2'(alloc && !alloc_end) - 2'(arvalid && arready);
    end
  end

  // OUTPUTS
  assign current_kind        = current.kind;
  assign current_tag         = current.tag;
  assign current_fmt         = current.fmt;
  assign current_dim128      = current.dim128;
  assign current_first       = current.first;
  assign current_last        = current.last;
  assign current_block       = current.block;
  assign current_offset      = current.offset;
  assign current_remaining   = current.remaining;
  assign current_burst       = current.burst;
  assign current_burst_first = current.burst_first;
  assign current_burst_last  = current.burst_last;
  assign current_value_phase = current.value_phase;
  assign current_value_block = current.value_block;

  assign expected_slot = pending_slot[pending_read];
  assign expected_addr = pending_addr[pending_read];
  assign expected_len  = pending_len[pending_read];

endmodule
