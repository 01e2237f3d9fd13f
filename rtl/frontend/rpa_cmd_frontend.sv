// Command front end: registers, the descriptor ring and job dispatch to both sides.
module rpa_cmd_frontend
  import rpa_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4 SLAVE
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [ApbAddrWidth-1:0] paddr,
    input  logic [            31:0] pwdata,
    input  logic [             3:0] pstrb,
    input  logic [             2:0] pprot,
    output logic [            31:0] prdata,
    output logic                    pready,
    output logic                    pslverr,

    // JOB LINKS
    rpa_job_if.src  read_job,
    rpa_cjob_if.src compute_job,

    // PERFORMANCE EVENTS
    input logic perf_r_beat,
    input logic perf_score,

    output logic irq
);

  localparam int unsigned CountWidth = TagWidth + 1;

  // Each side keeps only the fields that its consumers use.
  typedef struct packed {
    op_e         op;
    fmt_e        fmt;
    logic        dim128;
    logic [3:0]  heads;
    logic [31:0] tok_begin;
    logic [31:0] tok_end;
    logic [31:0] win_begin;
    addr_t       bt_addr;
    addr_t       k_base;
    addr_t       v_base;
    logic [31:0] page_stride;
    addr_t       q_addr;
    addr_t       part_addr;
    logic [4:0]  part_count;
    logic [31:0] part_stride;
  } read_fields_t;

  typedef struct packed {
    op_e        op;
    fmt_e       fmt;
    logic       dim128;
    logic [3:0] heads;
    fp32_t      k_scale;
    fp32_t      v_scale;
    addr_t      out_addr;
    logic [4:0] part_count;
  } compute_fields_t;

  localparam int unsigned ReadFieldsWidth = $bits(read_fields_t);
  localparam int unsigned ComputeFieldsWidth = $bits(compute_fields_t);

  // RING STATE
  tag_t head;
  tag_t tail;
  logic [CountWidth-1:0] count;

  // ENTRY STATUS
  job_state_e entry_state[QueueDepth];
  err_e entry_error[QueueDepth];
  logic [QueueDepth-1:0] entry_nan;
  logic [QueueDepth-1:0] entry_bad;  // failed the descriptor checks
  logic [QueueDepth-1:0] entry_merge;
  logic [QueueDepth-1:0] entry_irq_en;
  logic [QueueDepth-1:0] entry_dispatched;  // taken by the walker, not yet done

  // REGISTER FILE
  logic doorbell;
  logic retire;
  desc_t staged;
  logic staged_error;
  logic complete_ok;
  logic complete_error;
  logic [QueueDepth-1:0][1:0] job_state;
  logic [QueueDepth-1:0][1:0] job_error;

  always_comb begin
    for (int entry = 0; entry < QueueDepth; entry++) begin
      job_state[entry] = entry_state[entry];
      job_error[entry] = entry_error[entry];
    end
  end

  rpa_cmd_frontend_regs u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .queue_count   (count),
      .queue_head    (head),
      .queue_tail    (tail),
      .head_done     (entry_state[head] == JOB_DONE),
      .job_state     (job_state),
      .job_error     (job_error),
      .job_nan       (entry_nan),
      .doorbell      (doorbell),
      .retire        (retire),
      .staged        (staged),
      .staged_error  (staged_error),
      .complete_ok   (complete_ok),
      .complete_error(complete_error),
      .busy          (|entry_dispatched),
      .perf_r_beat   (perf_r_beat),
      .perf_score    (perf_score),
      .irq           (irq)
  );

  // DESCRIPTOR STORES
  read_fields_t    staged_read;
  compute_fields_t staged_compute;
  read_fields_t    read_fields;
  compute_fields_t compute_fields;
  logic            read_fetch;
  logic            read_offer;
  logic            compute_fetch;
  tag_t            read_ptr;
  tag_t            compute_ptr;

  assign staged_read = '{
          op: staged.op,
          fmt: staged.fmt,
          dim128: staged.dim128,
          heads: staged.heads,
          tok_begin: staged.tok_begin,
          tok_end: staged.tok_end,
          win_begin: staged.win_begin,
          bt_addr: staged.bt_addr,
          k_base: staged.k_base,
          v_base: staged.v_base,
          page_stride: staged.page_stride,
          q_addr: staged.q_addr,
          part_addr: staged.part_addr,
          part_count: staged.part_count,
          part_stride: staged.part_stride
      };

  assign staged_compute = '{
          op: staged.op,
          fmt: staged.fmt,
          dim128: staged.dim128,
          heads: staged.heads,
          k_scale: staged.k_scale,
          v_scale: staged.v_scale,
          out_addr: staged.out_addr,
          part_count: staged.part_count
      };

  // Enables are gated with rst_n because state is random in the first reset cycle. The read
  // store is read again in every offer cycle, because its output is valid only after a read.
  rpa_ram_1r1w #(
      .Depth     (QueueDepth),
      .Width     (ReadFieldsWidth),
      .MacroDepth(64)
  ) u_read_store (
      .clk  (clk),
      .we   (doorbell && rst_n),
      .waddr(tail),
      .wdata(staged_read),
      .wmask('1),
      .re   ((read_fetch || read_offer) && rst_n),
      .raddr(read_ptr),
      .rdata(read_fields)
  );

  rpa_ram_1r1w #(
      .Depth     (QueueDepth),
      .Width     (ComputeFieldsWidth),
      .MacroDepth(64)
  ) u_compute_store (
      .clk  (clk),
      .we   (doorbell && rst_n),
      .waddr(tail),
      .wdata(staged_compute),
      .wmask('1),
      .re   (compute_fetch && rst_n),
      .raddr(compute_ptr),
      .rdata(compute_fields)
  );

  // READ-SIDE DISPATCH
  logic [CountWidth-1:0] read_backlog;  // doorbelled, not yet passed by read_ptr
  logic                  read_ready;
  logic                  read_skip;
  logic                  read_taken;
  logic                  merge_clear;

  // A merge waits until the compute pointer has reached it because it reads
  // records that earlier jobs write.
  assign merge_clear = !entry_merge[read_ptr] || (compute_ptr == read_ptr);
  assign read_ready  = (read_backlog != '0) && !read_offer;
  assign read_skip   = read_ready && entry_bad[read_ptr];
  assign read_fetch  = read_ready && !entry_bad[read_ptr] && merge_clear;
  assign read_taken  = read_offer && read_job.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_ptr     <= '0;
      read_backlog <= '0;
      read_offer   <= 1'b0;
    end else begin
      if (read_fetch) read_offer <= 1'b1;
      else if (read_taken) read_offer <= 1'b0;
      if (read_skip || read_taken) read_ptr <= read_ptr + 1'b1;
      read_backlog <= read_backlog + CountWidth'(doorbell) - CountWidth'(read_skip || read_taken);
    end
  end

  assign read_job.valid = read_offer;
  assign read_job.tag   = read_ptr;

  always_comb begin
    read_job.desc             = '0;
    read_job.desc.op          = read_fields.op;
    read_job.desc.fmt         = read_fields.fmt;
    read_job.desc.dim128      = read_fields.dim128;
    read_job.desc.heads       = read_fields.heads;
    read_job.desc.tok_begin   = read_fields.tok_begin;
    read_job.desc.tok_end     = read_fields.tok_end;
    read_job.desc.win_begin   = read_fields.win_begin;
    read_job.desc.bt_addr     = read_fields.bt_addr;
    read_job.desc.k_base      = read_fields.k_base;
    read_job.desc.v_base      = read_fields.v_base;
    read_job.desc.page_stride = read_fields.page_stride;
    read_job.desc.q_addr      = read_fields.q_addr;
    read_job.desc.part_addr   = read_fields.part_addr;
    read_job.desc.part_count  = read_fields.part_count;
    read_job.desc.part_stride = read_fields.part_stride;
  end

  // COMPUTE-SIDE DISPATCH
  logic            [CountWidth-1:0] compute_backlog;  // doorbelled, not yet done
  logic                             compute_loading;  // store read of compute_ptr in flight
  logic                             compute_active;
  compute_fields_t                  compute_held;
  logic                             compute_waiting;
  logic                             compute_skip;
  logic                             compute_done;
  logic                             compute_finish;
  err_e                             finish_error;
  logic                             finish_nan;

  assign compute_waiting = (compute_backlog != '0) && !compute_active && !compute_loading;
  assign compute_skip    = compute_waiting && entry_bad[compute_ptr];
  assign compute_fetch   = compute_waiting && !entry_bad[compute_ptr];
  assign compute_done    = compute_active && compute_job.done;
  assign compute_finish  = compute_skip || compute_done;
  assign finish_error    = compute_skip ? ERR_DESC : compute_job.done_err;
  assign finish_nan      = compute_done && compute_job.done_nan;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      compute_ptr     <= '0;
      compute_backlog <= '0;
      compute_loading <= 1'b0;
      compute_active  <= 1'b0;
    end else begin
      compute_loading <= compute_fetch;
      if (compute_loading) compute_active <= 1'b1;
      else if (compute_done) compute_active <= 1'b0;
      if (compute_finish) compute_ptr <= compute_ptr + 1'b1;
      compute_backlog <= compute_backlog + CountWidth'(doorbell) - CountWidth'(compute_finish);
    end
  end

  // The fields fan out to every compute unit, both staging read ports
  // included, so they leave the macro through a register and stay in it
  // while the job is active.
  always_ff @(posedge clk) begin
    if (compute_loading) compute_held <= compute_fields;
  end

  assign complete_ok = compute_finish && entry_irq_en[compute_ptr] && (finish_error == ERR_NONE);
  assign complete_error = compute_finish && entry_irq_en[compute_ptr] && (finish_error != ERR_NONE);

  assign compute_job.active = compute_active;
  assign compute_job.tag = compute_ptr;

  always_comb begin
    compute_job.desc            = '0;
    compute_job.desc.op         = compute_held.op;
    compute_job.desc.fmt        = compute_held.fmt;
    compute_job.desc.dim128     = compute_held.dim128;
    compute_job.desc.heads      = compute_held.heads;
    compute_job.desc.k_scale    = compute_held.k_scale;
    compute_job.desc.v_scale    = compute_held.v_scale;
    compute_job.desc.out_addr   = compute_held.out_addr;
    compute_job.desc.part_count = compute_held.part_count;
  end

  // RING POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head  <= '0;
      tail  <= '0;
      count <= '0;
    end else begin
      if (doorbell) tail <= tail + 1'b1;
      if (retire) head <= head + 1'b1;
      count <= count + CountWidth'(doorbell) - CountWidth'(retire);
    end
  end

  // ENTRY UPDATES
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int entry = 0; entry < QueueDepth; entry++) begin
        entry_state[entry] <= JOB_FREE;
        entry_error[entry] <= ERR_NONE;
      end
      entry_nan        <= '0;
      entry_bad        <= '0;
      entry_merge      <= '0;
      entry_irq_en     <= '0;
      entry_dispatched <= '0;
    end else begin
      for (int entry = 0; entry < QueueDepth; entry++) begin
        if (doorbell && (tail == TagWidth'(entry))) begin
          entry_state[entry]  <= JOB_QUEUED;
          entry_error[entry]  <= ERR_NONE;
          entry_nan[entry]    <= 1'b0;
          entry_bad[entry]    <= staged_error;
          entry_merge[entry]  <= (staged.op == OP_MERGE);
          entry_irq_en[entry] <= staged.irq_en;
        end
        if (retire && (head == TagWidth'(entry))) begin
          entry_state[entry] <= JOB_FREE;
          entry_error[entry] <= ERR_NONE;
          entry_nan[entry]   <= 1'b0;
        end
        if (compute_loading && (compute_ptr == TagWidth'(entry))) begin
          entry_state[entry] <= JOB_RUNNING;
        end
        if (compute_finish && (compute_ptr == TagWidth'(entry))) begin
          entry_state[entry]      <= JOB_DONE;
          entry_error[entry]      <= finish_error;
          entry_nan[entry]        <= finish_nan;
          entry_dispatched[entry] <= 1'b0;
        end
        if (read_taken && (read_ptr == TagWidth'(entry))) begin
          entry_dispatched[entry] <= 1'b1;
        end
      end
    end
  end

endmodule
