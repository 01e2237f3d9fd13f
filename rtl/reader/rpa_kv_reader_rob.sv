// Reorder buffer of the KV read engine: R beats placed by ID, released in issue order.
module rpa_kv_reader_rob
  import rpa_pkg::*;
#(
    parameter int unsigned Slots = RobSlots,
    parameter int unsigned Ids = NumIds,
    parameter int unsigned Beats = BurstBeats,
    parameter int unsigned Width = DataWidth,
    parameter int unsigned InfoWidth = 1,
    localparam int unsigned SlotWidth = $clog2(Slots),
    localparam int unsigned IdBits = $clog2(Ids),
    localparam int unsigned BeatWidth = $clog2(Beats)
) (
    input logic clk,
    input logic rst_n,

    // SLOT ALLOCATION
    input  logic                 alloc,
    input  logic                 alloc_end,   // job end slot, no burst
    input  tag_t                 alloc_tag,
    input  logic [BeatWidth-1:0] alloc_len,   // beats minus one
    input  logic [InfoWidth-1:0] alloc_info,
    output logic                 slot_free,
    output logic [   IdBits-1:0] alloc_id,

    // R CHANNEL
    input logic              rvalid,
    input logic [IdBits-1:0] rid,
    input logic [ Width-1:0] rdata,
    input logic [       1:0] rresp,
    input logic              rlast,

    // JOB FAILURES
    output logic                  fail,
    output tag_t                  fail_tag,
    output logic [QueueDepth-1:0] failed_jobs,

    // HEAD RELEASE
    output logic                 head_valid,
    input  logic                 head_ready,
    output logic                 head_end,
    output logic                 head_abort,
    output tag_t                 head_tag,
    output logic [BeatWidth-1:0] head_beat,
    output logic                 head_last,
    output logic [InfoWidth-1:0] head_info,
    output logic                 head_drop,
    output logic [    Width-1:0] release_data  // one cycle after a beat release
);

  localparam int unsigned Rounds = Slots / Ids;
  localparam int unsigned RoundWidth = SlotWidth - IdBits;
  localparam int unsigned ArrivedWidth = $clog2(Beats + 1);
  localparam int unsigned OccupancyWidth = $clog2(Slots + 1);
  localparam int unsigned IdQueueCountWidth = $clog2(Rounds + 1);
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;

  // SLOT RING
  logic [        SlotWidth-1:0] tail;
  logic [        SlotWidth-1:0] head;
  logic [   OccupancyWidth-1:0] occupied;
  logic                         slot_end                                               [Slots];
  tag_t                         slot_tag                                               [Slots];
  logic [        BeatWidth-1:0] slot_len                                               [Slots];
  logic [        InfoWidth-1:0] slot_info                                              [Slots];
  logic [     ArrivedWidth-1:0] arrived                                                [Slots];
  logic [            Slots-1:0] slot_failed;
  logic                         free;

  // R BEAT REGISTER
  logic                         r_valid_q;
  logic [           IdBits-1:0] r_id_q;
  logic [            Width-1:0] r_data_q;
  logic                         r_error_q;
  logic                         r_last_q;

  // PLACEMENT
  logic [       RoundWidth-1:0] id_round                                               [  Ids];
  logic [              Ids-1:0] id_pending;
  logic [              Ids-1:0] id_push;
  logic [              Ids-1:0] id_pop;
  logic [        BeatWidth-1:0] id_beat                                                [  Ids];
  logic                         write_valid;
  logic [        SlotWidth-1:0] write_slot;
  logic [        BeatWidth-1:0] write_beat;
  tag_t                         write_tag;
  logic                         new_failure;

  // HEAD STATE
  logic                         head_release;
  logic                         head_complete;
  logic                         head_in_drop_job;
  logic                         head_dropping;
  logic [       QueueDepth-1:0] dropping_jobs;  // jobs whose later slots are dropped

  /* verilator lint_off UNUSEDSIGNAL */
  logic [              Ids-1:0] id_queue_ready;  // room is guaranteed by the slot ring
  logic [IdQueueCountWidth-1:0] id_queue_count                                         [  Ids];
  /* verilator lint_on UNUSEDSIGNAL */

  // ALLOCATION AND FREE
  assign slot_free = (occupied != OccupancyWidth'(Slots));
  assign alloc_id  = tail[IdBits-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail     <= '0;
      head     <= '0;
      occupied <= '0;
    end else begin
      if (alloc) tail <= tail + 1'b1;
      if (free) head <= head + 1'b1;
      occupied <= occupied + OccupancyWidth'(alloc) - OccupancyWidth'(free);
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) begin
      slot_end[tail]  <= alloc_end;
      slot_tag[tail]  <= alloc_tag;
      slot_len[tail]  <= alloc_end ? '0 : alloc_len;
      slot_info[tail] <= alloc_info;
    end
  end

  // R BEAT REGISTER
  always_ff @(posedge clk) begin
    if (!rst_n) r_valid_q <= 1'b0;
    else r_valid_q <= rvalid;
  end

  always_ff @(posedge clk) begin
    r_id_q    <= rid;
    r_data_q  <= rdata;
    r_error_q <= (rresp == RespSlvErr) || (rresp == RespDecErr);
    r_last_q  <= rlast;
  end

  // PER-ID BURST QUEUES
  // Slot i always uses ID i mod Ids, so a queue only holds the round of each outstanding burst.
  for (genvar id = 0; id < Ids; id++) begin : g_id
    assign id_push[id] = alloc && !alloc_end && (tail[IdBits-1:0] == IdBits'(id));
    assign id_pop[id]  = write_valid && r_last_q && (r_id_q == IdBits'(id));

    rpa_fifo #(
        .Depth(Rounds),
        .Width(RoundWidth)
    ) u_id_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (id_push[id]),
        .in_ready (id_queue_ready[id]),
        .in_data  (tail[SlotWidth-1:IdBits]),
        .out_valid(id_pending[id]),
        .out_ready(id_pop[id]),
        .out_data (id_round[id]),
        .count    (id_queue_count[id])
    );

    always_ff @(posedge clk) begin
      if (!rst_n) id_beat[id] <= '0;
      else if (write_valid && r_id_q == IdBits'(id))
        id_beat[id] <= r_last_q ? '0 : id_beat[id] + 1'b1;
    end
  end

  // BEAT PLACEMENT
  // A beat for an ID with no outstanding burst is an AXI violation and is discarded.
  assign write_valid = r_valid_q && id_pending[r_id_q];
  assign write_slot  = {id_round[r_id_q], r_id_q};
  assign write_beat  = id_beat[r_id_q];
  assign write_tag   = slot_tag[write_slot];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < Slots; slot++) arrived[slot] <= '0;
      slot_failed <= '0;
    end else begin
      for (int slot = 0; slot < Slots; slot++) begin
        if (alloc && tail == SlotWidth'(slot)) begin
          arrived[slot]     <= '0;
          slot_failed[slot] <= 1'b0;
        end else if (write_valid && write_slot == SlotWidth'(slot)) begin
          arrived[slot]     <= arrived[slot] + 1'b1;
          slot_failed[slot] <= slot_failed[slot] || r_error_q;
        end
      end
    end
  end

  // JOB FAILURES
  assign new_failure = write_valid && r_error_q && !failed_jobs[write_tag];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      failed_jobs <= '0;
      fail        <= 1'b0;
    end else begin
      if (head_release && head_end) failed_jobs[head_tag] <= 1'b0;
      if (new_failure) failed_jobs[write_tag] <= 1'b1;
      fail <= new_failure;
    end
  end

  always_ff @(posedge clk) begin
    if (new_failure) fail_tag <= write_tag;
  end

  // HEAD
  assign head_end         = slot_end[head];
  assign head_tag         = slot_tag[head];
  assign head_info        = slot_info[head];
  assign head_last        = (head_beat == slot_len[head]);
  assign head_complete    = (arrived[head] == ArrivedWidth'(slot_len[head]) + 1'b1);
  assign head_in_drop_job = dropping_jobs[head_tag];
  assign head_dropping    = slot_failed[head] || head_in_drop_job;
  assign head_abort       = head_in_drop_job;

  assign head_valid       = (occupied != '0) && (head_end || (head_complete && !head_dropping));
  assign head_drop        = (occupied != '0) && !head_end && head_complete && head_dropping;
  assign head_release     = head_valid && head_ready;
  assign free             = (head_release && (head_end || head_last)) || head_drop;

  // One drop bit a job, because slots of two jobs interleave once the next
  // job's block-table reads run ahead, and both jobs may fail.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_beat     <= '0;
      dropping_jobs <= '0;
    end else begin
      if (head_release && !head_end) head_beat <= head_last ? '0 : head_beat + 1'b1;
      if (head_drop) dropping_jobs[head_tag] <= 1'b1;
      else if (head_release && head_end) dropping_jobs[head_tag] <= 1'b0;
    end
  end

  // BEAT STORE
  rpa_ram_1r1w #(
      .Depth(Slots * Beats),
      .Width(Width)
  ) u_beats (
      .clk  (clk),
      .we   (write_valid),
      .waddr({write_slot, write_beat}),
      .wdata(r_data_q),
      .wmask('1),
      .re   (head_release && !head_end),
      .raddr({head, head_beat}),
      .rdata(release_data)
  );

endmodule
