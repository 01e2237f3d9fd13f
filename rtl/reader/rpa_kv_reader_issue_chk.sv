// Burst issue rules of the KV read engine: slot allocation and AR requests against a command model.
module rpa_kv_reader_issue_chk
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
    input logic                  cmd_valid,
    input logic                  cmd_ready,
    input rd_cmd_t               cmd,
    input logic [QueueDepth-1:0] failed_jobs,

    // SLOT ALLOCATION
    input logic                       alloc,
    input logic                       alloc_end,
    input tag_t                       alloc_tag,
    input logic       [BeatWidth-1:0] alloc_len,
    input slot_info_t                 alloc_info,
    input logic                       slot_free,
    input logic       [   IdBits-1:0] alloc_id,

    // AR CHANNEL
    input logic                arvalid,
    input logic                arready,
    input logic  [IdWidth-1:0] arid,
    input addr_t               araddr,
    input logic  [        7:0] arlen
);

  localparam int unsigned BlockWidth = AddrWidth - $clog2(BurstBytes);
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

  typedef struct packed {
    logic [IdWidth-1:0] id;
    addr_t              addr;
    logic [7:0]         len;
  } burst_t;

  // COMMAND MODEL
  logic                      next_valid;
  rd_cmd_t                   next_cmd;
  logic                      current_valid;
  cursor_t                   current;
  cursor_t                   loaded;
  logic    [            7:0] first_beat;
  logic    [            7:0] last_beat;
  logic                      is_page;
  logic                      is_linear;
  logic                      is_end;
  logic    [            3:0] room;
  logic    [            3:0] length;
  logic                      last_burst;
  logic                      drop;
  logic                      emit;
  logic                      done;
  logic                      load;

  // AR QUEUE MODEL
  burst_t                    pending       [2];
  logic                      pending_write;
  logic                      pending_read;
  logic    [            1:0] pending_count;
  burst_t                    expected;

  // Page bursts from the row size in beats.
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

  // Bursts run to the next 256-byte boundary or the end of the command.
  assign is_page    = (current.kind == RD_PAGE);
  assign is_end     = (current.kind == RD_END);
  assign is_linear  = current.kind inside {RD_TABLE, RD_QUERY, RD_PARTIAL};
  assign room       = 4'd8 - 4'(current.offset);
  assign length     = (is_linear && current.remaining < RemainWidth'(room)) ? 4'(current.remaining) : room;
  assign last_burst = is_end || (is_page && current.value_phase && current.burst == current.burst_last)
      || (is_linear && current.remaining <= RemainWidth'(room));

  assign drop = current_valid && !is_end
      && (failed_jobs[current.tag] || !(is_page || is_linear) || (is_linear && current.remaining == '0));
  assign emit = current_valid && !drop && slot_free && (is_end || pending_count != 2'd2);
  assign done = drop || (emit && last_burst);
  assign load = next_valid && (!current_valid || done);
  assign expected = pending[pending_read];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_valid    <= 1'b0;
      current_valid <= 1'b0;
      pending_write <= 1'b0;
      pending_read  <= 1'b0;
      pending_count <= '0;
    end else begin
      if (cmd_valid && cmd_ready) next_valid <= 1'b1;
      else if (load) next_valid <= 1'b0;
      if (cmd_valid && cmd_ready) next_cmd <= cmd;
      if (load) current_valid <= 1'b1;
      else if (done) current_valid <= 1'b0;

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

      if (alloc && !alloc_end) begin
        pending[pending_write] <= '{
            id: IdWidth'(alloc_id),
            addr: {current.block, current.offset, 5'b0},
            len: 8'(length - 1'b1)
        };
        pending_write <= !pending_write;
      end
      if (arvalid && arready) pending_read <= !pending_read;
      pending_count <= pending_count + 2'(alloc && !alloc_end) - 2'(arvalid && arready);
    end
  end

  // SLOT ALLOCATION
  alloc_into_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> slot_free);

  cmd_ready_when_room :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_ready == (!next_valid || load));

  alloc_when_due :
  assert property (@(posedge clk) disable iff (!rst_n) alloc == emit);

  alloc_of_command :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc |-> alloc_end == is_end && alloc_tag == current.tag);

  alloc_burst_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc && !is_end |-> alloc_len == BeatWidth'(length - 1'b1)
                           && alloc_info.fmt == current.fmt && alloc_info.dim128 == current.dim128
                           && alloc_info.first == current.first && alloc_info.last == current.last
                           && alloc_info.page_start == (is_page && current.burst == current.burst_first)
                           && alloc_info.page_end == (is_page && current.burst == current.burst_last));

  alloc_page_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc && is_page |-> alloc_info.burst == current.burst
                           && alloc_info.dest == (current.value_phase ? DEST_VALUE : DEST_KEY));

  alloc_linear_dest :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc && is_linear |-> alloc_info.dest == (current.kind == RD_TABLE ? DEST_TABLE
                                                 : current.kind == RD_QUERY ? DEST_QUERY
                                                 : DEST_PARTIAL));

  // AR REQUESTS
  ar_when_queued :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid == (pending_count != '0));

  ar_of_allocated_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> arid == expected.id && araddr == expected.addr && arlen == expected.len);

endmodule

bind rpa_kv_reader_issue rpa_kv_reader_issue_chk #(
    .Ids(Ids)
) u_issue_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .cmd_valid  (cmd_valid),
    .cmd_ready  (cmd_ready),
    .cmd        (cmd),
    .failed_jobs(failed_jobs),
    .alloc      (alloc),
    .alloc_end  (alloc_end),
    .alloc_tag  (alloc_tag),
    .alloc_len  (alloc_len),
    .alloc_info (alloc_info),
    .slot_free  (slot_free),
    .alloc_id   (alloc_id),
    .arvalid    (arvalid),
    .arready    (arready),
    .arid       (arid),
    .araddr     (araddr),
    .arlen      (arlen)
);
