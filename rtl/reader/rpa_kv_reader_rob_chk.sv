// Reorder buffer invariants checked against a shadow of every slot.
module rpa_kv_reader_rob_chk
  import rpa_pkg::*;
#(
    parameter int unsigned Slots = RobSlots,
    parameter int unsigned Ids = NumIds,
    parameter int unsigned Beats = BurstBeats,
    parameter int unsigned Width = DataWidth,
    localparam int unsigned SlotWidth = $clog2(Slots),
    localparam int unsigned IdBits = $clog2(Ids),
    localparam int unsigned BeatWidth = $clog2(Beats),
    localparam int unsigned OccupancyWidth = $clog2(Slots + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                 alloc,
    input logic                 alloc_end,
    input tag_t                 alloc_tag,
    input logic [BeatWidth-1:0] alloc_len,
    input logic                 slot_free,

    input logic [     SlotWidth-1:0] tail,
    input logic [     SlotWidth-1:0] head,
    input logic [OccupancyWidth-1:0] occupied,

    input logic                 write_valid,
    input logic [SlotWidth-1:0] write_slot,
    input logic [BeatWidth-1:0] write_beat,
    input logic [   IdBits-1:0] write_id,
    input logic [    Width-1:0] write_data,
    input logic                 write_error,
    input logic                 write_last,

    input logic fail,
    input tag_t fail_tag,

    input logic                 head_valid,
    input logic                 head_ready,
    input logic                 head_end,
    input logic                 head_abort,
    input tag_t                 head_tag,
    input logic [BeatWidth-1:0] head_beat,
    input logic                 head_drop,
    input logic [    Width-1:0] release_data
);

  localparam int unsigned Rounds = Slots / Ids;
  localparam int unsigned SeqWidth = 32;

  // SHADOW SLOTS
  logic [SeqWidth-1:0] shadow_seq[Slots];
  logic shadow_end[Slots];
  tag_t shadow_tag[Slots];
  int unsigned shadow_beats[Slots];
  int unsigned shadow_written[Slots];
  logic shadow_failed[Slots];
  logic [Width-1:0] shadow_data[Slots][Beats];

  // SHADOW ORDER
  logic [SeqWidth-1:0] alloc_seq;
  logic [SeqWidth-1:0] free_seq;
  int unsigned released;  // beats of the head slot released so far
  logic [QueueDepth-1:0] model_dropping_jobs;
  logic [QueueDepth-1:0] model_failed_jobs;
  int unsigned id_queue[Ids][Rounds];
  int unsigned id_queue_head[Ids];
  int unsigned id_queue_count[Ids];

  logic [IdBits-1:0] alloc_id;
  logic head_release;
  logic free;
  logic model_drop_match;
  logic head_should_drop;
  logic write_expected_slot;
  logic release_pending;
  logic [Width-1:0] release_expected;

  function automatic int unsigned id_queue_tail(logic [IdBits-1:0] id);
    return (id_queue_head[id] + id_queue_count[id]) % Rounds;
  endfunction

  assign alloc_id = tail[IdBits-1:0];
  assign head_release = head_valid && head_ready;
  assign free = (head_release && (head_end || (released + 1 == shadow_beats[head]))) || head_drop;
  assign model_drop_match = model_dropping_jobs[shadow_tag[head]];
  assign head_should_drop = shadow_failed[head] || model_drop_match;
  assign write_expected_slot = (id_queue_count[write_id] != 0)
      && (write_slot == SlotWidth'(id_queue[write_id][id_queue_head[write_id]]));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_seq         <= '0;
      free_seq          <= '0;
      released          <= 0;
      model_dropping_jobs <= '0;
      model_failed_jobs <= '0;
      release_pending   <= 1'b0;
      for (int id = 0; id < Ids; id++) begin
        id_queue_head[id]  <= 0;
        id_queue_count[id] <= 0;
      end
    end else begin
      if (alloc) begin
        shadow_seq[tail]     <= alloc_seq;
        shadow_end[tail]     <= alloc_end;
        shadow_tag[tail]     <= alloc_tag;
        shadow_beats[tail]   <= alloc_end ? 0 : int'(alloc_len) + 1;
        shadow_written[tail] <= 0;
        shadow_failed[tail]  <= 1'b0;
        alloc_seq            <= alloc_seq + 1'b1;
        if (!alloc_end) begin
          id_queue[alloc_id][id_queue_tail(alloc_id)] <= int'(tail);
        end
      end
      if (write_valid) begin
        shadow_written[write_slot]          <= shadow_written[write_slot] + 1;
        shadow_failed[write_slot]           <= shadow_failed[write_slot] || write_error;
        shadow_data[write_slot][write_beat] <= write_data;
      end
      for (int id = 0; id < Ids; id++) begin
        id_queue_count[id] <= id_queue_count[id]
            + ((alloc && !alloc_end && alloc_id == IdBits'(id)) ? 1 : 0)
            - ((write_valid && write_last && write_id == IdBits'(id)) ? 1 : 0);
        if (write_valid && write_last && write_id == IdBits'(id)) begin
          id_queue_head[id] <= (id_queue_head[id] + 1) % Rounds;
        end
      end
      if (free) begin
        free_seq <= free_seq + 1'b1;
        released <= 0;
      end else if (head_release && !head_end) begin
        released <= released + 1;
      end
      if (head_drop) begin
        model_dropping_jobs[shadow_tag[head]] <= 1'b1;
      end else if (head_release && head_end) begin
        model_dropping_jobs[shadow_tag[head]] <= 1'b0;
      end
      if (fail) model_failed_jobs[fail_tag] <= 1'b1;
      if (head_release && head_end) model_failed_jobs[shadow_tag[head]] <= 1'b0;
      release_pending  <= head_release && !head_end;
      release_expected <= shadow_data[head][head_beat];
    end
  end

  // ALLOCATION
  occupancy_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) occupied <= OccupancyWidth'(Slots));

  alloc_needs_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> slot_free);

  // PLACEMENT
  write_to_oldest_burst_of_id :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> write_expected_slot);

  write_within_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid |-> !shadow_end[write_slot]
                      && shadow_written[write_slot] < shadow_beats[write_slot]
                      && int'(write_beat) == shadow_written[write_slot]);

  last_beat_matches_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid |-> write_last == (shadow_written[write_slot] + 1 == shadow_beats[write_slot]));

  // RELEASE ORDER
  free_in_issue_order :
  assert property (@(posedge clk) disable iff (!rst_n) free |-> shadow_seq[head] == free_seq);

  free_after_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      free |-> shadow_written[head] == shadow_beats[head]);

  beat_released_once_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_release && !head_end |-> int'(head_beat) == released && released < shadow_beats[head]);

  release_after_arrival :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_release && !head_end |-> shadow_written[head] == shadow_beats[head]);

  release_data_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_pending |-> release_data == release_expected);

  // DROPS AND MARKERS
  drop_only_failed_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_drop |-> !shadow_end[head] && head_should_drop);

  release_only_clean_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_release && !head_end |-> !head_should_drop);

  abort_marks_dropped_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_release && head_end |-> head_abort == model_drop_match);

  head_tag_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid |-> head_tag == shadow_tag[head] && head_end == shadow_end[head]);

  // FAILURE NOTICE
  fail_once_per_job :
  assert property (@(posedge clk) disable iff (!rst_n) fail |-> !model_failed_jobs[fail_tag]);

  fail_follows_error :
  assert property (@(posedge clk) disable iff (!rst_n) fail |-> $past(write_valid && write_error));

endmodule

bind rpa_kv_reader_rob rpa_kv_reader_rob_chk #(
    .Slots(Slots),
    .Ids  (Ids),
    .Beats(Beats),
    .Width(Width)
) u_rob_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .alloc       (alloc),
    .alloc_end   (alloc_end),
    .alloc_tag   (alloc_tag),
    .alloc_len   (alloc_len),
    .slot_free   (slot_free),
    .tail        (tail),
    .head        (head),
    .occupied    (occupied),
    .write_valid (write_valid),
    .write_slot  (write_slot),
    .write_beat  (write_beat),
    .write_id    (r_id_q),
    .write_data  (r_data_q),
    .write_error (r_error_q),
    .write_last  (r_last_q),
    .fail        (fail),
    .fail_tag    (fail_tag),
    .head_valid  (head_valid),
    .head_ready  (head_ready),
    .head_end    (head_end),
    .head_abort  (head_abort),
    .head_tag    (head_tag),
    .head_beat   (head_beat),
    .head_drop   (head_drop),
    .release_data(release_data)
);
