// Formal harness of the front end's descriptor queue with one tracked doorbell.
module rpa_cmd_frontend_queue_formal
  import rpa_pkg::*;
#(
    parameter bit Invariants = 1'b1,  // assert the inductive invariants too
    parameter bit ReadOrder = 1'b1,
    parameter bit ComputeOrder = 1'b1,
    parameter bit MergeOrder = 1'b1,
    localparam int unsigned CountWidth = TagWidth + 1
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    psel,
    input logic                    penable,
    input logic                    pwrite,
    input logic [ApbAddrWidth-1:0] paddr,
    input logic [            31:0] pwdata,
    input logic [             3:0] pstrb,
    input logic [             2:0] pprot,
    input logic                    read_ready,
    input logic                    done,
    input logic [             1:0] done_err,
    input logic                    done_nan,
    input logic                    mark  // colour of the tracked doorbell
);

  // DESIGN UNDER PROOF
  rpa_job_if read_job ();
  rpa_cjob_if compute_job ();

  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;

  assign read_job.ready       = read_ready;
  assign compute_job.done     = done;
  assign compute_job.done_err = err_e'(done_err);
  assign compute_job.done_nan = done_nan;

  rpa_cmd_frontend u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .psel       (psel),
      .penable    (penable),
      .pwrite     (pwrite),
      .paddr      (paddr),
      .pwdata     (pwdata),
      .pstrb      (pstrb),
      .pprot      (pprot),
      .prdata     (prdata),
      .pready     (pready),
      .pslverr    (pslverr),
      .read_job   (read_job),
      .compute_job(compute_job),
      .perf_r_beat(1'b0),
      .perf_score (1'b0),
      .irq        (irq)
  );

  localparam logic [11:0] AddrDoorbell = 12'h008;
  localparam logic [11:0] AddrRetire = 12'h00C;

  // ACCESS PHASES
  logic        started = 1'b0;
  logic        first;
  logic        waiting;
  logic [11:0] address;
  logic        write;

  assign address = {paddr[11:2], 2'b00};
  assign first   = rst_n && psel && penable && !waiting;
  assign write   = first && pwrite && (pstrb == 4'b1111);

  // DESCRIPTOR CHECKS
  // The staged descriptor is taken from the staging registers, which the APB proof covers. Its
  // checks are written again here from the descriptor rules.
  desc_t       staged;
  logic  [7:0] head_dim;
  logic        staged_bad;
  logic        attention;

  assign staged    = u_dut.staged;
  assign head_dim  = u_dut.u_regs.cfg_head_dim;
  assign attention = (staged.op == OP_ATTN_NORM) || (staged.op == OP_ATTN_PARTIAL);

  always_comb begin
    staged_bad = (staged.op == OP_RESERVED) || (staged.fmt[1])
        || (head_dim != 8'd64 && head_dim != 8'd128) || (staged.heads == 4'd0)
        || (staged.heads > 4'd8);
    if (attention) begin
      if (staged.tok_end < staged.tok_begin) staged_bad = 1'b1;
      if (staged.bt_addr[7:0] != '0 || staged.k_base[7:0] != '0 || staged.v_base[7:0] != '0
          || staged.page_stride[7:0] != '0 || staged.q_addr[6:0] != '0)
        staged_bad = 1'b1;
    end
    if (staged.op == OP_ATTN_PARTIAL) begin
      if (staged.out_addr[7:0] != '0) staged_bad = 1'b1;
    end else if (staged.out_addr[6:0] != '0) staged_bad = 1'b1;
    if (staged.op == OP_MERGE) begin
      if (staged.part_count == '0 || staged.part_count > 5'd16 || staged.part_addr[7:0] != '0
          || staged.part_stride[7:0] != '0)
        staged_bad = 1'b1;
    end
  end

  // RING MODEL
  // Occupancy runs from doorbell to retire. Whether the oldest entry is done is read from its
  // JOB_STATUS state.
  logic [CountWidth-1:0] model_count;
  tag_t                  model_head;
  tag_t                  model_tail;
  logic [QueueDepth-1:0] model_bad;
  logic [QueueDepth-1:0] model_merge;
  logic                  full;
  logic                  push;
  logic                  pop;

  assign full = (model_count == CountWidth'(QueueDepth));
  assign push = write && address == AddrDoorbell && !full;
  assign pop  = write && address == AddrRetire && model_count != '0
      && u_dut.entry_state[model_head] == JOB_DONE;

  // DISPATCH MODEL
  // Jobs that pass their checks are counted from doorbell to their read-side handshake and to the
  // rise of active on the compute link. Descriptor-error jobs take neither.
  logic [CountWidth-1:0] read_pending;
  logic [CountWidth-1:0] compute_pending;
  logic                  taken;
  logic                  active_q;
  logic                  started_job;

  assign taken       = read_job.valid && read_job.ready;
  assign started_job = compute_job.active && !active_q;

  // TRACKED DOORBELL
  // The tracked doorbell is the one whose WIN_BEGIN and K_SCALE bit 0 equal mark, and every other
  // doorbell until the next reset carries the other value in both. The queue moves these bits like
  // any other descriptor bit, so one colour bit is enough to show loss, duplication and reordering.
  logic                  staged_mark;
  logic                  other_mark;
  logic                  tracked_push;
  logic                  tracking;
  tag_t                  tracked_entry;
  logic                  tracked_bad;
  logic [CountWidth-1:0] read_ahead;
  logic [CountWidth-1:0] compute_ahead;
  logic                  read_sent;
  logic                  compute_sent;
  logic                  tracked_live;  // not yet retired

  assign staged_mark  = (staged.win_begin[0] == mark) && (staged.k_scale[0] == mark);
  assign other_mark   = (staged.win_begin[0] != mark) && (staged.k_scale[0] != mark);
  assign tracked_push = push && staged_mark && !tracking;

  always_ff @(posedge clk) begin
    started  <= 1'b1;
    waiting  <= first;
    active_q <= compute_job.active && rst_n;
    if (!rst_n) begin
      model_count     <= '0;
      model_head      <= '0;
      model_tail      <= '0;
      model_bad       <= '0;
      model_merge     <= '0;
      read_pending    <= '0;
      compute_pending <= '0;
      tracking        <= 1'b0;
      tracked_live    <= 1'b0;
      read_sent       <= 1'b0;
      compute_sent    <= 1'b0;
    end else begin
      model_count <= model_count + CountWidth'(push) - CountWidth'(pop);
      if (push) begin
        model_tail              <= model_tail + 1'b1;
        model_bad[model_tail]   <= staged_bad;
        model_merge[model_tail] <= (staged.op == OP_MERGE);
      end
      if (pop) model_head <= model_head + 1'b1;
      read_pending <= read_pending + CountWidth'(push && !staged_bad) - CountWidth'(taken);
      compute_pending <= compute_pending + CountWidth'(push && !staged_bad)
          - CountWidth'(started_job);

      if (tracked_push) begin
        tracking      <= 1'b1;
        tracked_live  <= 1'b1;
        tracked_entry <= model_tail;
        tracked_bad   <= staged_bad;
        read_ahead    <= read_pending - CountWidth'(taken);
        compute_ahead <= compute_pending - CountWidth'(started_job);
        read_sent     <= staged_bad;
        compute_sent  <= staged_bad;
      end
      if (pop && model_head == tracked_entry) tracked_live <= 1'b0;
      if (tracking) begin
        if (taken && !read_sent) begin
          if (read_ahead == '0) read_sent <= 1'b1;
          else read_ahead <= read_ahead - 1'b1;
        end
        if (started_job && !compute_sent) begin
          if (compute_ahead == '0) compute_sent <= 1'b1;
          else compute_ahead <= compute_ahead - 1'b1;
        end
      end
    end
  end

  // ENVIRONMENT
  logic                    rst_q;
  logic                    psel_q;
  logic                    penable_q;
  logic                    pready_q;
  logic                    pwrite_q;
  logic [ApbAddrWidth-1:0] paddr_q;
  logic [            31:0] pwdata_q;
  logic [             3:0] pstrb_q;
  logic [             2:0] pprot_q;
  logic                    mark_q;
  logic [  QueueDepth-1:0] dispatched;

  always_ff @(posedge clk) begin
    rst_q     <= rst_n;
    psel_q    <= psel;
    penable_q <= penable;
    pready_q  <= pready;
    pwrite_q  <= pwrite;
    paddr_q   <= paddr;
    pwdata_q  <= pwdata;
    pstrb_q   <= pstrb;
    pprot_q   <= pprot;
    mark_q    <= mark;
    if (!rst_n) begin
      dispatched <= '0;
    end else begin
      if (done && compute_job.active) dispatched[compute_job.tag] <= 1'b0;
      if (taken) dispatched[read_job.tag] <= 1'b1;
    end
  end

  always_comb begin
    if (!started) assume (!rst_n);
    if (penable) assume (psel);
    if (started && rst_q && rst_n) begin
      if (psel_q && !(penable_q && pready_q)) begin
        assume (psel && penable);
        assume (pwrite == pwrite_q && paddr == paddr_q && pwdata == pwdata_q);
        assume (pstrb == pstrb_q && pprot == pprot_q);
      end
      if (penable) assume (psel_q && !(penable_q && pready_q));
    end
    if (started) assume (mark == mark_q);
    if (push) assume (staged_mark || other_mark);
    if (push && tracking) assume (other_mark);
    if (done) assume (compute_job.active && dispatched[compute_job.tag]);
  end

  // PROPERTIES
  localparam int unsigned ReadMarkBit = 269;  // WIN_BEGIN bit 0 in a read store word
  localparam int unsigned ComputeMarkBit = 77;  // K_SCALE bit 0 in a compute store word
  localparam int unsigned ReadOpBit = 372;  // op field in a read store word

  logic                  read_offer;
  logic                  loading;
  logic                  active;
  tag_t                  read_ptr;
  tag_t                  compute_ptr;
  logic [CountWidth-1:0] read_backlog;
  logic [CountWidth-1:0] compute_backlog;
  logic [QueueDepth-1:0] read_mark;
  logic [QueueDepth-1:0] compute_mark;
  logic [QueueDepth-1:0] read_merge;

  assign read_offer      = u_dut.read_offer;
  assign loading         = u_dut.compute_loading;
  assign active          = u_dut.compute_active;
  assign read_ptr        = u_dut.read_ptr;
  assign compute_ptr     = u_dut.compute_ptr;
  assign read_backlog    = u_dut.read_backlog;
  assign compute_backlog = u_dut.compute_backlog;

  always_comb begin
    for (int entry = 0; entry < QueueDepth; entry++) begin
      read_mark[entry]    = u_dut.u_read_store.memory[entry][ReadMarkBit];
      compute_mark[entry] = u_dut.u_compute_store.memory[entry][ComputeMarkBit];
      read_merge[entry]   = u_dut.u_read_store.memory[entry][ReadOpBit+:2] == OP_MERGE;
    end
  end

  function automatic logic in_range(tag_t entry, tag_t base, logic [CountWidth-1:0] length);
    return CountWidth'(tag_t'(entry - base)) < length;
  endfunction

  function automatic logic [CountWidth-1:0] good_count(logic [QueueDepth-1:0] bad, tag_t base,
                                                       logic [CountWidth-1:0] length);
    logic [CountWidth-1:0] total;
    total = '0;
    for (int k = 0; k < QueueDepth; k++) begin
      if (CountWidth'(k) < length && !bad[tag_t'(base + tag_t'(k))]) total = total + 1'b1;
    end
    return total;
  endfunction

  always_comb begin
    if (started && rst_n) begin
      // occupancy, and a doorbell refused exactly when 16 entries are occupied
      assert (u_dut.count == model_count);
      assert (u_dut.head == model_head && u_dut.tail == model_tail);
      assert (u_dut.doorbell == push);
      assert (u_dut.retire == pop);
      assert (u_dut.staged_error == staged_bad);

      // status fields of free and queued entries
      for (int entry = 0; entry < QueueDepth; entry++) begin
        if (u_dut.entry_state[entry] == JOB_FREE)
          assert (u_dut.entry_error[entry] == ERR_NONE && !u_dut.entry_nan[entry]);
        if (u_dut.entry_state[entry] == JOB_QUEUED) assert (!u_dut.entry_nan[entry]);
      end

      // no dispatch without a job waiting for it
      if (ReadOrder && taken) assert (read_pending != '0);
      if (ComputeOrder && started_job) assert (compute_pending != '0);

      // the tracked job at its turn, and no other job with its colour
      if (ReadOrder && tracking && taken) begin
        if (!read_sent && read_ahead == '0) begin
          assert (read_job.desc.win_begin[0] == mark);
          assert (read_job.tag == tracked_entry);
        end else begin
          assert (read_job.desc.win_begin[0] != mark);
        end
      end
      if (ComputeOrder && tracking && started_job) begin
        if (!compute_sent && compute_ahead == '0) begin
          assert (compute_job.desc.k_scale[0] == mark);
          assert (compute_job.tag == tracked_entry);
        end else begin
          assert (compute_job.desc.k_scale[0] != mark);
        end
      end

      // a merge leaves on the read side only once every job ahead of it is done
      if (MergeOrder && taken && read_job.desc.op == OP_MERGE) begin
        for (int entry = 0; entry < QueueDepth; entry++) begin
          if (in_range(tag_t'(entry), model_head, CountWidth'(tag_t'(read_job.tag - model_head))))
            assert (u_dut.entry_state[entry] == JOB_DONE);
        end
      end
    end
  end

  // INDUCTIVE INVARIANTS
  // The read range holds the entries that the read pointer has not yet passed, and the compute
  // range those that are not yet done. Both end at the tail, the read range inside the compute
  // range. Each prove task asserts only the groups that its properties need, and the bounded
  // task asserts all of them.
  localparam bit Ranges = ReadOrder || ComputeOrder || MergeOrder;

  always_comb begin
    if (Invariants && started && rst_n) begin
      assert (u_dut.u_regs.pready_q == waiting);
      assert (model_count <= CountWidth'(QueueDepth));
      assert (tag_t'(model_head + tag_t'(model_count)) == model_tail);
    end

    // ranges and entry states
    if (Invariants && Ranges && started && rst_n) begin
      assert (u_dut.entry_bad == model_bad);
      assert (read_backlog <= compute_backlog && compute_backlog <= model_count);
      assert (tag_t'(read_ptr + tag_t'(read_backlog)) == model_tail);
      assert (tag_t'(compute_ptr + tag_t'(compute_backlog)) == model_tail);
      if (read_offer) assert (read_backlog != '0 && !model_bad[read_ptr]);
      assert (!(loading && active));
      if (loading || active) assert (compute_backlog != '0 && !model_bad[compute_ptr]);
      for (int entry = 0; entry < QueueDepth; entry++) begin
        if (!in_range(tag_t'(entry), model_head, model_count))
          assert (u_dut.entry_state[entry] == JOB_FREE);
        else if (!in_range(tag_t'(entry), compute_ptr, compute_backlog))
          assert (u_dut.entry_state[entry] == JOB_DONE);
        else if (active && compute_ptr == tag_t'(entry))
          assert (u_dut.entry_state[entry] == JOB_RUNNING);
        else assert (u_dut.entry_state[entry] == JOB_QUEUED);
        assert (dispatched[entry] == (!model_bad[entry] && in_range(
            tag_t'(entry), compute_ptr, compute_backlog - read_backlog)));
      end
      if (tracking && tracked_live) begin
        assert (in_range(tracked_entry, model_head, model_count));
        assert (model_bad[tracked_entry] == tracked_bad);
      end
    end

    // read side
    if (Invariants && ReadOrder && started && rst_n) begin
      assert (read_pending == good_count(model_bad, read_ptr, read_backlog));
      if (read_offer) begin
        assert (u_dut.u_read_store.rdata[ReadMarkBit] == read_mark[read_ptr]);
        assert (read_job.desc.win_begin[0] == u_dut.u_read_store.rdata[ReadMarkBit]);
      end
      if (tracking && !read_sent) begin
        assert (tracked_live && !tracked_bad && !model_bad[tracked_entry]);
        assert (in_range(tracked_entry, read_ptr, read_backlog));
        assert (read_ahead == good_count(model_bad, read_ptr,
                                         CountWidth'(tag_t'(tracked_entry - read_ptr))));
      end
      if (tracking && tracked_live && !tracked_bad) begin
        assert (read_mark[tracked_entry] == mark);
        if (read_sent) assert (!in_range(tracked_entry, read_ptr, read_backlog));
      end
      for (int entry = 0; entry < QueueDepth; entry++) begin
        if (!(tracking && tracked_live && tracked_entry == tag_t'(entry)) && !model_bad[entry]
            && in_range(tag_t'(entry), read_ptr, read_backlog))
          assert (read_mark[entry] != mark);
      end
    end

    // compute side
    if (Invariants && ComputeOrder && started && rst_n) begin
      assert (compute_pending + CountWidth'(active && active_q)
              == good_count(model_bad, compute_ptr, compute_backlog));
      if (loading)
        assert (u_dut.u_compute_store.rdata[ComputeMarkBit] == compute_mark[compute_ptr]);
      if (active) assert (compute_job.desc.k_scale[0] == compute_mark[compute_ptr]);
      if (tracking && !compute_sent) begin
        assert (tracked_live && !tracked_bad && !model_bad[tracked_entry]);
        assert (in_range(tracked_entry, compute_ptr, compute_backlog));
        assert (!(active && active_q && compute_ptr == tracked_entry));
        assert (compute_ahead + CountWidth'(active && active_q)
                == good_count(model_bad, compute_ptr,
                              CountWidth'(tag_t'(tracked_entry - compute_ptr))));
      end
      if (tracking && tracked_live && !tracked_bad) begin
        assert (compute_mark[tracked_entry] == mark);
        if (compute_sent && in_range(tracked_entry, compute_ptr, compute_backlog))
          assert (active && compute_ptr == tracked_entry);
      end
      for (int entry = 0; entry < QueueDepth; entry++) begin
        if (!(tracking && tracked_live && tracked_entry == tag_t'(entry)) && !model_bad[entry]
            && in_range(tag_t'(entry), compute_ptr, compute_backlog))
          assert (compute_mark[entry] != mark);
      end
    end

    // merges
    if (Invariants && MergeOrder && started && rst_n) begin
      assert (u_dut.entry_merge == model_merge);
      for (int entry = 0; entry < QueueDepth; entry++) begin
        if (in_range(tag_t'(entry), read_ptr, read_backlog))
          assert (read_merge[entry] == model_merge[entry]);
      end
      if (read_offer) begin
        assert ((u_dut.u_read_store.rdata[ReadOpBit+:2] == OP_MERGE) == model_merge[read_ptr]);
        if (model_merge[read_ptr]) assert (compute_ptr == read_ptr);
      end
    end
  end

  // REACHABILITY
  logic [2:0] pready_back;  // pready one to three cycles ago

  always_ff @(posedge clk) pready_back <= {pready_back[1:0], pready};

  always_comb begin
    if (started && rst_q && rst_n) begin
      cover (pready && pready_back[2]);
      cover (first && pwrite && address == AddrDoorbell && full);
      cover (pop);
      cover (taken && model_count == CountWidth'(QueueDepth) && read_ahead == '0 && !read_sent);
      cover (started_job && tracking && !compute_sent && compute_ahead == '0 && !tracked_bad);
      cover (taken && read_job.desc.op == OP_MERGE && read_job.tag != model_head);
    end
    if (started && rst_q && !rst_n) cover (psel && penable && waiting && model_count != '0);
  end

endmodule
