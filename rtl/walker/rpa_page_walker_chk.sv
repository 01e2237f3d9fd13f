// Bound checker of the page walker: command link, job tags and the entry buffer.
module rpa_page_walker_chk
  import rpa_pkg::*;
#(
    parameter int unsigned QueueSlots = 8,
    parameter int unsigned BufferBeats = 16,
    parameter int unsigned DistanceWidth = 6,
    localparam int unsigned CreditWidth = $clog2(QueueSlots + 1)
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

    // TABLE BEATS
    input logic                     table_ready,
    input logic                     job_start,
    input logic                     table_issue,
    input logic                     table_write,
    input logic [              1:0] reserved,
    input logic [DistanceWidth-1:0] arrived,
    input logic [DistanceWidth-1:0] needed,

    // CREDITS
    input logic [CreditWidth-1:0] credits,
    input logic [CreditWidth-1:0] queue_count,
    input logic [            3:0] pipe_valids
);

  localparam int unsigned JobSlots = 16;
  localparam int unsigned JobPtrWidth = $clog2(JobSlots);
  localparam int unsigned OwedWidth = 8;

  typedef struct packed {
    tag_t tag;
    fmt_e fmt;
    logic dim128;
  } job_key_t;

  // JOBS AWAITING THEIR RD_END
  job_key_t                   jobs      [JobSlots];
  logic     [JobPtrWidth-1:0] job_head;
  logic     [JobPtrWidth-1:0] job_tail;
  logic     [  JobPtrWidth:0] jobs_open;
  logic                       job_take;
  logic                       end_sent;

  assign job_take = job_valid && job_ready;
  assign end_sent = cmd_valid && cmd_ready && (cmd.kind == RD_END);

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

  command_has_job :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |-> jobs_open != '0);

  command_tag_of_job :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && jobs_open != '0
      |-> cmd.tag == jobs[job_head].tag && cmd.fmt == jobs[job_head].fmt
          && cmd.dim128 == jobs[job_head].dim128);

  command_kind_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid |-> cmd.kind inside {RD_TABLE, RD_QUERY, RD_PAGE, RD_PARTIAL, RD_END});

  open_jobs_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      jobs_open <= (JobPtrWidth + 1)'(JobSlots - 1));

  // ENTRY BUFFER
  logic [OwedWidth-1:0] table_owed;  // beats requested and not yet arrived
  logic [DistanceWidth-1:0] distance;

  assign distance = arrived - needed;

  always_ff @(posedge clk) begin
    if (!rst_n || job_start) table_owed <= '0;
    else
      table_owed <= table_owed + (table_issue ? OwedWidth'(BurstBeats) : '0)
          - OwedWidth'(table_write);
  end

  table_always_ready :
  assert property (@(posedge clk) disable iff (!rst_n) table_ready);

  table_beat_requested :
  assert property (@(posedge clk) disable iff (!rst_n) table_write |-> table_owed != '0);

  table_write_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) table_write |-> $signed(
      distance
  ) < $signed(
      DistanceWidth'(BufferBeats)
  ));

  reserved_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) reserved <= 2'd2);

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
    .QueueSlots   (QueueSlots),
    .BufferBeats  (BufferBeats),
    .DistanceWidth(DistanceWidth)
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
    .table_ready(table_in.ready),
    .job_start(state == WALK_SETUP),
    .table_issue(table_issue),
    .table_write(table_write),
    .reserved(reserved),
    .arrived(arrived),
    .needed(needed),
    .credits(credits),
    .queue_count(queue_count),
    .pipe_valids({
      u_pipe.select_flags.valid,
      u_pipe.multiply_flags.valid,
      u_pipe.sum_flags.valid,
      u_pipe.add_flags.valid
    })
);
