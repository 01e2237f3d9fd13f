// Formal harness of the reorder buffer with a legal AXI slave and an issue-order model.
module rpa_kv_reader_rob_formal
  import rpa_pkg::*;
#(
    parameter int unsigned Slots = 4,
    parameter int unsigned Ids = 2,
    parameter int unsigned Beats = 2,
    parameter int unsigned SeqWidth = 3,
    parameter int unsigned InfoWidth = 2,
    parameter int unsigned JobTags = 4,
    localparam int unsigned SlotWidth = $clog2(Slots),
    localparam int unsigned IdBits = $clog2(Ids),
    localparam int unsigned BeatWidth = $clog2(Beats),
    localparam int unsigned Width = SeqWidth + BeatWidth,
    localparam int unsigned SentWidth = $clog2(Beats + 1),
    localparam int unsigned CountWidth = $clog2(Slots + 1)
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 alloc,
    input logic                 alloc_end,
    input logic [BeatWidth-1:0] alloc_len,
    input logic [InfoWidth-1:0] alloc_info,
    input logic                 rvalid,
    input logic [   IdBits-1:0] rid,
    input logic [          1:0] rresp,
    input logic                 head_ready
);

  // DESIGN UNDER PROOF
  logic                  slot_free;
  logic [    IdBits-1:0] alloc_id;
  logic [     Width-1:0] rdata;
  logic                  rlast;
  logic                  fail;
  tag_t                  fail_tag;
  logic [QueueDepth-1:0] failed_jobs;
  logic                  head_valid;
  logic                  head_end;
  logic                  head_abort;
  tag_t                  head_tag;
  logic [ BeatWidth-1:0] head_beat;
  logic                  head_last;
  logic [ InfoWidth-1:0] head_info;
  logic                  head_drop;
  logic [     Width-1:0] release_data;
  tag_t                  job_tag;

  rpa_kv_reader_rob #(
      .Slots    (Slots),
      .Ids      (Ids),
      .Beats    (Beats),
      .Width    (Width),
      .InfoWidth(InfoWidth)
  ) u_rob (
      .clk         (clk),
      .rst_n       (rst_n),
      .alloc       (alloc),
      .alloc_end   (alloc_end),
      .alloc_tag   (job_tag),
      .alloc_len   (alloc_len),
      .alloc_info  (alloc_info),
      .slot_free   (slot_free),
      .alloc_id    (alloc_id),
      .rvalid      (rvalid),
      .rid         (rid),
      .rdata       (rdata),
      .rresp       (rresp),
      .rlast       (rlast),
      .fail        (fail),
      .fail_tag    (fail_tag),
      .failed_jobs (failed_jobs),
      .head_valid  (head_valid),
      .head_ready  (head_ready),
      .head_end    (head_end),
      .head_abort  (head_abort),
      .head_tag    (head_tag),
      .head_beat   (head_beat),
      .head_last   (head_last),
      .head_info   (head_info),
      .head_drop   (head_drop),
      .release_data(release_data)
  );

  // MODEL SLOTS, allocated in ring order
  logic                  started = 1'b0;
  logic [ SlotWidth-1:0] model_tail;
  logic [ SlotWidth-1:0] model_head;
  logic [CountWidth-1:0] model_count;
  logic [  SeqWidth-1:0] alloc_seq;
  logic [  SeqWidth-1:0] head_seq;
  logic [ SentWidth-1:0] released;
  logic [QueueDepth-1:0] dropping_jobs;
  logic [QueueDepth-1:0] notified;

  logic                  slot_valid     [Slots];
  logic                  slot_end       [Slots];
  logic [  SeqWidth-1:0] slot_seq       [Slots];
  logic [ BeatWidth-1:0] slot_len       [Slots];
  tag_t                  slot_tag       [Slots];
  logic [ InfoWidth-1:0] slot_info      [Slots];
  logic [ SentWidth-1:0] slot_sent      [Slots];  // beats driven on R
  logic [ SentWidth-1:0] slot_arrived   [Slots];  // beats past the R input register
  logic                  slot_failed    [Slots];

  // SLAVE CHOICE: the oldest burst of rid that still owes beats
  logic                  burst_found;
  logic [ SlotWidth-1:0] burst_slot;
  logic [  SeqWidth-1:0] burst_age;
  logic                  beat_error;

  always_comb begin
    burst_found = 1'b0;
    burst_slot  = '0;
    burst_age   = '1;
    for (int slot = 0; slot < Slots; slot++) begin
      if (slot_valid[slot] && !slot_end[slot] && (slot % Ids) == int'(rid)
          && slot_sent[slot] != SentWidth'(slot_len[slot]) + 1'b1
          && (!burst_found || SeqWidth'(slot_seq[slot] - head_seq) < burst_age)) begin
        burst_found = 1'b1;
        burst_slot  = SlotWidth'(slot);
        burst_age   = SeqWidth'(slot_seq[slot] - head_seq);
      end
    end
  end

  assign beat_error = (rresp == 2'b10) || (rresp == 2'b11);
  assign rdata = {slot_seq[burst_slot], BeatWidth'(slot_sent[burst_slot])};
  assign rlast = (slot_sent[burst_slot] == SentWidth'(slot_len[burst_slot]));

  // R INPUT REGISTER MIRROR
  logic                 beat_q;
  logic [SlotWidth-1:0] beat_slot_q;
  logic                 beat_error_q;
  logic                 fail_expected;
  tag_t                 fail_expected_tag;

  // HEAD VIEW
  logic                 head_complete;
  logic                 head_drop_match;
  logic                 head_should_drop;
  logic                 head_release;
  logic                 model_free;
  logic                 release_q;
  logic [    Width-1:0] release_expected;
  logic                 new_failure;
  logic                 aborted;

  assign head_complete = (slot_arrived[model_head] == SentWidth'(slot_len[model_head]) + 1'b1);
  assign head_drop_match = dropping_jobs[slot_tag[model_head]];
  assign head_should_drop = slot_failed[model_head] || head_drop_match;
  assign head_release = head_valid && head_ready;
  assign model_free = (head_release && (head_end || head_last)) || head_drop;
  assign new_failure = beat_q && beat_error_q && !notified[slot_tag[beat_slot_q]];

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n) begin
      job_tag       <= '0;
      model_tail    <= '0;
      model_head    <= '0;
      model_count   <= '0;
      alloc_seq     <= '0;
      head_seq      <= '0;
      released      <= '0;
      dropping_jobs <= '0;
      notified      <= '0;
      beat_q        <= 1'b0;
      release_q     <= 1'b0;
      fail_expected <= 1'b0;
      aborted       <= 1'b0;
      for (int slot = 0; slot < Slots; slot++) begin
        slot_valid[slot]   <= 1'b0;
        slot_sent[slot]    <= '0;
        slot_arrived[slot] <= '0;
        slot_failed[slot]  <= 1'b0;
      end
    end else begin
      // Allocation
      if (alloc) begin
        slot_valid[model_tail]   <= 1'b1;
        slot_end[model_tail]     <= alloc_end;
        slot_seq[model_tail]     <= alloc_seq;
        slot_len[model_tail]     <= alloc_end ? '0 : alloc_len;
        slot_tag[model_tail]     <= job_tag;
        slot_info[model_tail]    <= alloc_info;
        slot_sent[model_tail]    <= '0;
        slot_arrived[model_tail] <= '0;
        slot_failed[model_tail]  <= 1'b0;
        model_tail               <= model_tail + 1'b1;
        alloc_seq                <= alloc_seq + 1'b1;
        if (alloc_end) job_tag <= (job_tag == tag_t'(JobTags - 1)) ? '0 : job_tag + 1'b1;
      end

      // R beats
      if (rvalid) slot_sent[burst_slot] <= slot_sent[burst_slot] + 1'b1;
      beat_q       <= rvalid;
      beat_slot_q  <= burst_slot;
      beat_error_q <= beat_error;
      if (beat_q) begin
        slot_arrived[beat_slot_q] <= slot_arrived[beat_slot_q] + 1'b1;
        if (beat_error_q) slot_failed[beat_slot_q] <= 1'b1;
      end

      // Failure notice
      fail_expected     <= new_failure;
      fail_expected_tag <= slot_tag[beat_slot_q];
      if (new_failure) notified[slot_tag[beat_slot_q]] <= 1'b1;
      if (head_release && head_end) notified[slot_tag[model_head]] <= 1'b0;

      // Head
      release_q        <= head_release && !head_end;
      release_expected <= {slot_seq[model_head], BeatWidth'(released)};
      if (head_release && !head_end) released <= released + 1'b1;
      if (head_drop) begin
        dropping_jobs[slot_tag[model_head]] <= 1'b1;
      end else if (head_release && head_end) begin
        dropping_jobs[slot_tag[model_head]] <= 1'b0;
        if (head_drop_match) aborted <= 1'b1;
      end
      if (model_free) begin
        slot_valid[model_head] <= 1'b0;
        model_head             <= model_head + 1'b1;
        head_seq               <= head_seq + 1'b1;
        released               <= '0;
      end
      model_count <= model_count + CountWidth'(alloc) - CountWidth'(model_free);
    end
  end

  // ENVIRONMENT
  // Reset is applied in the first cycle only, and the slave answers accepted bursts of rid in order.
  always_comb begin
    if (!started)
      assume (!rst_n);
      else assume (rst_n);
    if (started) begin
      if (alloc) assume (slot_free);
      if (rvalid) assume (burst_found);
    end
  end

  // PROPERTIES
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      // allocation
      assert (slot_free == (model_count != CountWidth'(Slots)));
      assert (alloc_id == model_tail[IdBits-1:0]);

      // only the oldest slot leaves, and only when it may
      if (head_valid || head_drop) assert (model_count != '0);
      assert (!(head_valid && head_drop));
      if (head_valid) begin
        assert (head_end == slot_end[model_head]);
        assert (head_tag == slot_tag[model_head]);
        assert (head_info == slot_info[model_head]);
      end
      if (head_valid && !head_end) begin
        assert (head_complete && !head_should_drop);
        assert (SentWidth'(head_beat) == released);
        assert (head_last == (released == SentWidth'(slot_len[model_head])));
      end
      if (head_valid && head_end) assert (head_abort == head_drop_match);
      if (head_drop) assert (!slot_end[model_head] && head_complete && head_should_drop);

      // the oldest slot never stalls once it may leave
      if (model_count != '0 && slot_end[model_head]) assert (head_valid);
      if (model_count != '0 && !slot_end[model_head] && head_complete) begin
        if (head_should_drop)
          assert (head_drop);
          else assert (head_valid);
      end

      // released beats carry their own burst and beat
      if (release_q) assert (release_data == release_expected);

      // one failure notice per failed job
      assert (fail == fail_expected);
      if (fail) assert (fail_tag == fail_expected_tag);
    end
  end

  // REACHABILITY
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      cover (model_count == CountWidth'(Slots) && !slot_end[0] && !slot_end[1] && !slot_end[2]
             && !slot_end[3]);
      cover (head_drop);
      cover (head_release && head_end && head_abort);
      cover (release_q && aborted);
      cover (fail && notified != '0);
    end
  end

endmodule
