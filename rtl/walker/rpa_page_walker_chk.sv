// Bound checker of the page walker: command link, job order, entry buffer and table reads.
module rpa_page_walker_chk
  import rpa_pkg::*;
#(
    parameter int unsigned QueueSlots = 8,
    localparam int unsigned CreditWidth = $clog2(QueueSlots + 1),
    localparam int unsigned Blocks = 4,
    localparam int unsigned ArrivedWidth = $clog2(BurstBeats) + 1
) (
    input logic clk,
    input logic rst_n,

    // JOB
    input logic job_valid,
    input logic job_ready,
    input tag_t job_tag,
    input fmt_e job_fmt,
    input logic job_dim128,

    // COMMANDS
    input logic    cmd_valid,
    input logic    cmd_ready,
    input rd_cmd_t cmd,

    // WALK AND TABLE READS
    input logic walking,
    input tag_t walk_tag,
    input logic intake_valid,
    input logic table_active,
    input logic table_for_intake,
    input tag_t table_tag,
    input logic table_issue,
    input logic pipe_pages,

    // ENTRY BUFFER
    input logic                                table_ready,
    input logic                                room,
    input logic [Blocks-1:0]                   slot_valid,
    input tag_t [Blocks-1:0]                   slot_tag,
    input logic [Blocks-1:0][ArrivedWidth-1:0] slot_arrived,

    // CREDITS
    input logic [CreditWidth-1:0] credits,
    input logic [CreditWidth-1:0] queue_count,
    input logic [            3:0] pipe_valids
);

  localparam int unsigned JobSlots = 16;
  localparam int unsigned JobPtrWidth = $clog2(JobSlots);

  typedef struct packed {
    tag_t tag;
    fmt_e fmt;
    logic dim128;
  } job_key_t;

  // JOBS AWAITING THEIR RD_END
  job_key_t                   jobs            [JobSlots];
  logic     [JobPtrWidth-1:0] job_head;
  logic     [JobPtrWidth-1:0] job_tail;
  logic     [  JobPtrWidth:0] jobs_open;
  logic                       job_take;
  logic                       end_sent;
  job_key_t                   oldest;
  job_key_t                   second;
  logic                       table_of_oldest;
  logic                       table_of_second;
  logic                       table_of_offer;

  assign job_take = job_valid && job_ready;
  assign end_sent = cmd_valid && cmd_ready && (cmd.kind == RD_END);
  assign oldest   = jobs[job_head];
  assign second   = jobs[job_head+1'b1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_head  <= '0;
      job_tail  <= '0;
      jobs_open <= '0;
    end else begin
      if (job_take) begin
        jobs[job_tail] <= '{tag: job_tag, fmt: job_fmt, dim128: job_dim128};
        job_tail       <= job_tail + 1'b1;
      end
      if (end_sent) job_head <= job_head + 1'b1;
      jobs_open <= jobs_open + (JobPtrWidth + 1)'(job_take) - (JobPtrWidth + 1)'(end_sent);
    end
  end

  // COMMAND LINK
  rpa_handshake_chk #(
      .Width($bits(rd_cmd_t))
  ) u_read_cmd_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (cmd_valid),
      .ready  (cmd_ready),
      .payload(cmd)
  );

  command_kind_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid |-> cmd.kind inside {RD_TABLE, RD_QUERY, RD_PAGE, RD_PARTIAL, RD_END});

  open_jobs_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      jobs_open <= (JobPtrWidth + 1)'(JobSlots - 1));

  // JOB ORDER
  // Every command but RD_TABLE belongs to the oldest open job. A table block
  // may run one job ahead: it belongs to the oldest open job, to the next
  // taken one, or to the job still on offer.
  walk_command_of_oldest_job :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && cmd.kind != RD_TABLE
      |-> jobs_open != '0 && cmd.tag == oldest.tag && cmd.fmt == oldest.fmt
          && cmd.dim128 == oldest.dim128);

  assign table_of_oldest = (jobs_open != '0) && (cmd.tag == oldest.tag)
      && (cmd.fmt == oldest.fmt) && (cmd.dim128 == oldest.dim128);
  assign table_of_second = (jobs_open > (JobPtrWidth + 1)'(1)) && (cmd.tag == second.tag)
      && (cmd.fmt == second.fmt) && (cmd.dim128 == second.dim128);
  assign table_of_offer = job_valid && (jobs_open < (JobPtrWidth + 1)'(2))
      && (cmd.tag == job_tag) && (cmd.fmt == job_fmt) && (cmd.dim128 == job_dim128);

  table_command_at_most_one_job_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && cmd.kind == RD_TABLE
      |-> table_of_oldest || table_of_second || table_of_offer);

  take_after_last_page :
  assert property (@(posedge clk) disable iff (!rst_n) job_take |-> !pipe_pages && !walking);

  // TABLE READS
  table_fetch_of_held_job :
  assert property (@(posedge clk) disable iff (!rst_n) table_active
      |-> (table_for_intake ? (intake_valid && table_tag == job_tag)
                            : (walking && table_tag == walk_tag)));

  table_issue_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) table_issue |-> room && table_active);

  // ENTRY BUFFER
  // Room is reserved when a block is requested, so table beats are always
  // taken and table data never holds the reorder buffer head.
  table_always_ready :
  assert property (@(posedge clk) disable iff (!rst_n) table_ready);

  // A job holds two consecutive blocks at most, one of each parity.
  logic [Blocks-1:0][Blocks-1:0] same_job;

  always_comb begin
    for (int slot = 0; slot < Blocks; slot++) begin
      for (int other = 0; other < Blocks; other++) begin
        same_job[slot][other] = slot_valid[other] && (slot_tag[other] == slot_tag[slot]);
      end
    end
  end

  for (genvar slot = 0; slot < Blocks; slot++) begin : g_slots
    two_blocks_per_job :
    assert property (@(posedge clk) disable iff (!rst_n) slot_valid[slot] |-> $countones(
        same_job[slot]
    ) <= 2);

    slot_of_held_job :
    assert property (@(posedge clk) disable iff (!rst_n) slot_valid[slot]
        |-> (walking && slot_tag[slot] == walk_tag)
            || (intake_valid && slot_tag[slot] == job_tag));

    slot_arrivals_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_arrived[slot] <= ArrivedWidth'(BurstBeats));
  end

  // CREDITS
  credits_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      credits == queue_count + CreditWidth'($countones(
      pipe_valids
  )));

  queue_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= CreditWidth'(QueueSlots));

  credits_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) credits <= CreditWidth'(QueueSlots));

endmodule

bind rpa_page_walker rpa_page_walker_chk #(
    .QueueSlots(QueueSlots)
) u_page_walker_chk (
    .clk(clk),
    .rst_n(rst_n),
    .job_valid(job.valid),
    .job_ready(job.ready),
    .job_tag(job.tag),
    .job_fmt(job.desc.fmt),
    .job_dim128(job.desc.dim128),
    .cmd_valid(read_cmd.valid),
    .cmd_ready(read_cmd.ready),
    .cmd(read_cmd.cmd),
    .walking(state != WALK_IDLE),
    .walk_tag(walk_tag),
    .intake_valid(intake_valid),
    .table_active(table_active),
    .table_for_intake(table_for_intake),
    .table_tag(table_tag),
    .table_issue(table_issue),
    .pipe_pages(pipe_pages),
    .table_ready(table_in.ready),
    .room(room),
    .slot_valid(u_entries.slot_valid),
    .slot_tag({
      u_entries.slot_tag[3], u_entries.slot_tag[2], u_entries.slot_tag[1], u_entries.slot_tag[0]
    }),
    .slot_arrived({
      u_entries.slot_arrived[3],
      u_entries.slot_arrived[2],
      u_entries.slot_arrived[1],
      u_entries.slot_arrived[0]
    }),
    .credits(credits),
    .queue_count(queue_count),
    .pipe_valids({
      u_pipe.select_flags.valid,
      u_pipe.multiply_flags.valid,
      u_pipe.sum_flags.valid,
      u_pipe.add_flags.valid
    })
);
