module tb_value;
  import rpa_pkg::*;
  import tb_value_pkg::*;

  localparam int unsigned RandomJobs = 120;
  localparam int unsigned RatePages = 8;
  localparam int unsigned RateRows = 128;  // update rows of one page at G = 8, d = 128
  localparam longint unsigned CycleLimit = 300_000;

  logic clk;
  logic rst_n;
  longint unsigned cycle = 0;

  rpa_cjob_if compute_job ();
  rpa_ptile_if prob_tiles ();
  rpa_page_if value_pages ();
  rpa_stage_if value_stage ();
  rpa_acc_if acc ();

  rpa_value_acc u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .compute_job(compute_job),
      .prob_tiles (prob_tiles),
      .value_pages(value_pages),
      .value_stage(value_stage),
      .acc        (acc)
  );

  job_c jobs[$];
  acc_model_c model;
  int errors;
  int rows_checked;
  int class_count[5];  // NaN, infinity, zero, subnormal, normal
  int pages_checked;
  int adds_done;
  int hazard_cycles;
  int abort_jobs;
  int jobs_done;
  longint unsigned tile_taken_cycle[$];
  bit verbose;

  // CLOCK AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CycleLimit)
      $fatal(1, "watchdog: %0d cycles without finishing, %0d jobs done", cycle, jobs_done);
    if (acc.avalid && !acc.aready && !acc.busy) $fatal(1, "merge add refused while idle");
    if (u_dut.merge_conflict && acc.avalid) hazard_cycles <= hazard_cycles + 1;
    if (verbose && prob_tiles.valid && prob_tiles.ready) begin
      $display("%0d: tile taken tag %0d mark %0d buffer %0d", cycle, prob_tiles.tag,
               prob_tiles.mark, prob_tiles.buffer);
    end
    if (verbose && value_pages.valid && value_pages.ready) begin
      $display("%0d: page taken tag %0d mark %0d slot %0d rows %0d..%0d", cycle, value_pages.tag,
               value_pages.mark, value_pages.slot, value_pages.first, value_pages.last);
    end
    if (verbose && acc.evalid && acc.eready)
      $display("%0d: end event tag %0d mark %0d", cycle, acc.etag, acc.emark);
  end

  // JOB LIST
  function automatic job_c new_job(input int index, input fmt_e fmt, input bit dim128,
                                   input int heads);
    job_c job;
    job = new();
    job.index = index;
    job.tag = tag_t'(index);
    job.fmt = fmt;
    job.dim128 = dim128;
    job.heads = heads;
    job.nogap = 1'b0;
    job.tile_mark = MARK_END;
    job.page_mark = MARK_END;
    return job;
  endfunction

  task automatic plan_jobs();
    job_c job;
    int   index;
    index = 0;

    // rate job first: G = 8, FP8, d = 128, no backpressure
    job = new_job(index++, FMT_FP8, 1'b1, 8);
    job.nogap = 1'b1;
    job.make_pages(RatePages, 1'b1);
    job.tile_count = RatePages;
    job.page_count = RatePages;
    jobs.push_back(job);

    for (int number = 0; number < RandomJobs; number++) begin
      int roll;
      job  = new_job(index++, chance(50) ? FMT_BF16 : FMT_FP8, chance(50), 1 + pick(8));
      roll = pick(100);
      if (roll < 18) begin
        job.make_adds(1 + pick(3));
      end else begin
        job.make_pages((roll < 24) ? 0 : 1 + pick(6), 1'b0);
      end
      job.tile_count = job.pages.size();
      job.page_count = job.pages.size();
      if (job.pages.size() > 0 && chance(15)) begin
        roll = pick(3);
        if (roll != 1) begin
          job.tile_count = pick(job.pages.size());
          job.tile_mark  = MARK_ABORT;
        end
        if (roll != 0) begin
          job.page_count = pick(job.pages.size());
          job.page_mark  = MARK_ABORT;
        end
      end
      jobs.push_back(job);
    end

    // a second rate job at the end, after the accumulators hold mixed state
    job = new_job(index++, FMT_FP8, 1'b1, 8);
    job.nogap = 1'b1;
    job.make_pages(RatePages, 1'b1);
    job.tile_count = RatePages;
    job.page_count = RatePages;
    jobs.push_back(job);
  endtask

  // COMPUTE JOB SEQUENCE
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("verbose=%d", verbose)) verbose = 1'b0;
    void'($urandom(seed));
    model = new();
    errors = 0;
    rows_checked = 0;
    foreach (class_count[index]) class_count[index] = 0;
    pages_checked = 0;
    adds_done = 0;
    hazard_cycles = 0;
    abort_jobs = 0;
    jobs_done = 0;
    plan_jobs();
    if (verbose) begin
      foreach (jobs[number]) begin
        $display("job %0d: fmt %0d d128 %0d G %0d pages %0d tiles %0d/%0d V %0d/%0d adds %0d",
                 number, jobs[number].fmt, jobs[number].dim128, jobs[number].heads,
                 jobs[number].pages.size(), jobs[number].tile_count, jobs[number].tile_mark,
                 jobs[number].page_count, jobs[number].page_mark, jobs[number].adds.size());
      end
    end

    compute_job.active = 1'b0;
    compute_job.tag = '0;
    compute_job.desc = '0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    foreach (jobs[number]) begin
      compute_job.active <= 1'b1;
      compute_job.tag <= jobs[number].tag;
      compute_job.desc <= jobs[number].desc();
      @(posedge clk);
      while (jobs_done <= number) @(posedge clk);
      compute_job.active <= 1'b0;
      repeat (1 + pick(3)) @(posedge clk);
    end

    report();
  end

  // SOFTMAX SIDE: TILE WRITES AND HAND-OVER
  typedef struct {
    head_t head;
    row_t token;
    bit pair;
  } tile_write_t;

  int tile_job;
  int tile_written;
  int tile_presented;
  bit tile_busy[2];
  bit tile_marker_sent;
  tile_write_t tile_ops[$];
  int tile_op_buffer;
  int tile_op_page;
  int ready_buffers[$];
  int ready_pages[$];

  function automatic void plan_tile_writes(job_c job);
    tile_write_t op;
    tile_ops.delete();
    for (int head = 0; head < job.heads; head++) begin
      for (int token = 0; token < PageTokens; token++) begin
        op.head  = head_t'(head);
        op.token = row_t'(token);
        op.pair  = 1'b0;
        tile_ops.push_back(op);
      end
    end
    // pair adjacent heads of one token where the draw allows it
    for (int index = 0; index < tile_ops.size(); index++) begin
      bit pair_draw;
      pair_draw = job.nogap || chance(60);
      if (tile_ops[index].head[0] == 1'b0 && int'(tile_ops[index].head) + 1 < job.heads
          && pair_draw) begin
        for (int other = index + 1; other < tile_ops.size(); other++) begin
          if (tile_ops[other].token == tile_ops[index].token
              && tile_ops[other].head == tile_ops[index].head + head_t'(1)) begin
            tile_ops[index].pair = 1'b1;
            tile_ops.delete(other);
            break;
          end
        end
      end
    end
    tile_ops.shuffle();
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      tile_job = 0;
      tile_written = 0;
      tile_presented = 0;
      tile_busy[0] = 1'b0;
      tile_busy[1] = 1'b0;
      tile_marker_sent = 1'b0;
      tile_ops.delete();
      ready_buffers.delete();
      ready_pages.delete();
      prob_tiles.we <= 1'b0;
      prob_tiles.valid <= 1'b0;
    end else if (tile_job < jobs.size()) begin
      job_c job;
      bit   presenting;
      bit   marker_due;
      job = jobs[tile_job];
      presenting = prob_tiles.valid;

      // hand-over taken
      if (prob_tiles.valid && prob_tiles.ready) begin
        presenting = 1'b0;
        if (prob_tiles.mark == MARK_DATA) begin
          tile_busy[prob_tiles.buffer] = 1'b0;
          if (job.nogap) tile_taken_cycle.push_back(cycle);
        end else begin
          tile_job = tile_job + 1;
          tile_written = 0;
          tile_presented = 0;
          tile_marker_sent = 1'b0;
        end
      end
      if (tile_job < jobs.size()) job = jobs[tile_job];

      // hand-over of a tile whose writes have landed
      marker_due = compute_job.active && compute_job.tag == job.tag
          && tile_presented == job.tile_count && tile_written == job.tile_count
          && tile_ops.size() == 0 && !tile_busy[0] && !tile_busy[1];
      if (tile_job == jobs.size()) begin
        prob_tiles.valid <= 1'b0;
      end else if (!presenting) begin
        prob_tiles.valid <= 1'b0;
        if (ready_buffers.size() > 0 && (job.nogap || chance(70))) begin
          page_c page;
          int buffer;
          buffer = ready_buffers.pop_front();
          page   = job.pages[ready_pages.pop_front()];
          prob_tiles.valid <= 1'b1;
          prob_tiles.mark <= MARK_DATA;
          prob_tiles.tag <= job.tag;
          prob_tiles.buffer <= buffer[0];
          for (int head = 0; head < NumHeads; head++) begin
            prob_tiles.shift[head] <= page.shift[head];
            prob_tiles.fresh[head] <= page.fresh[head];
          end
          tile_presented++;
        end else if (marker_due && (job.nogap || chance(50))) begin
          prob_tiles.valid <= 1'b1;
          prob_tiles.mark  <= job.tile_mark;
          prob_tiles.tag   <= job.tag;
          tile_marker_sent = 1'b1;
        end
      end

      // tile writes into a free buffer, only for the running job
      prob_tiles.we <= 1'b0;
      if (tile_job < jobs.size() && !tile_marker_sent && compute_job.active
          && compute_job.tag == job.tag) begin
        if (tile_ops.size() == 0 && tile_written < job.tile_count) begin
          for (int buffer = 0; buffer < 2; buffer++) begin
            if (!tile_busy[buffer] && tile_ops.size() == 0) begin
              tile_busy[buffer] = 1'b1;
              tile_op_buffer = buffer;
              tile_op_page = tile_written;
              plan_tile_writes(job);
              tile_written++;
            end
          end
        end
        if (tile_ops.size() > 0 && (job.nogap || chance(75))) begin
          tile_write_t op;
          page_c page;
          op   = tile_ops.pop_front();
          page = job.pages[tile_op_page];
          prob_tiles.we <= 1'b1;
          prob_tiles.wbuf <= tile_op_buffer[0];
          prob_tiles.whead <= op.head;
          prob_tiles.wtoken <= op.token;
          prob_tiles.wpair <= op.pair;
          prob_tiles.wprob0 <= page.probs[op.head][op.token];
          prob_tiles.wprob1 <= op.pair ? page.probs[op.head+1][op.token] : zero_prob();
          if (tile_ops.size() == 0) begin
            ready_buffers.push_back(tile_op_buffer);
            ready_pages.push_back(tile_op_page);
          end
        end
      end
    end else begin
      prob_tiles.we <= 1'b0;
      prob_tiles.valid <= 1'b0;
    end
  end

  // READ SIDE: STAGED V PAGES, ALLOWED TO RUN A JOB AHEAD
  data_t stage_mem[StageBeats];
  int page_job;
  int page_sent;
  int page_slot;

  always @(posedge clk) begin
    if (value_stage.ren) value_stage.rdata <= stage_mem[value_stage.addr];
  end

  task automatic stage_page(job_c job, page_c page, int slot);
    int beats;
    beats = job.row_beats_of();
    /* verilator unroll_disable */
    for (int token = 0; token < PageTokens; token++) begin
      bit masked;
      masked = (token < int'(page.first)) || (token > int'(page.last));
      for (int beat = 0; beat < beats; beat++) begin
        int address;
        address = slot * PageTokens * beats + token * beats + beat;
        if (!masked) stage_mem[address] <= page.rows[token][beat];
        else if (page.poison_masked) stage_mem[address] <= page.nan_beat(job.fmt);
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      page_job  = 0;
      page_sent = 0;
      page_slot = 0;
      value_pages.valid <= 1'b0;
    end else if (page_job < jobs.size()) begin
      job_c job;
      bit   presenting;
      job = jobs[page_job];
      presenting = value_pages.valid;
      if (value_pages.valid && value_pages.ready) begin
        presenting = 1'b0;
        if (value_pages.mark != MARK_DATA) begin
          page_job  = page_job + 1;
          page_sent = 0;
          page_slot = 0;
        end
      end
      if (!presenting) value_pages.valid <= 1'b0;
      if (!presenting && page_job < jobs.size()) begin
        job = jobs[page_job];
        if (page_job <= tile_job + 1) begin
          if (page_sent < job.page_count && (job.nogap || chance(70))) begin
            page_c page;
            page = job.pages[page_sent];
            stage_page(job, page, page_slot);
            value_pages.valid <= 1'b1;
            value_pages.mark  <= MARK_DATA;
            value_pages.tag   <= job.tag;
            value_pages.slot  <= StageSlotWidth'(page_slot);
            value_pages.first <= page.first;
            value_pages.last  <= page.last;
            page_slot = (page_slot + 1) % int'(stage_slots(job.fmt, job.dim128));
            page_sent++;
          end else if (page_sent == job.page_count && (job.nogap || chance(50))) begin
            value_pages.valid <= 1'b1;
            value_pages.mark  <= job.page_mark;
            value_pages.tag   <= job.tag;
            page_sent++;
          end
        end
      end
    end else begin
      value_pages.valid <= 1'b0;
    end
  end

  // WRITE-BACK SIDE: END EVENT, MERGE ADDS, ROW READS
  typedef enum int {
    WB_WAIT_END,
    WB_ACK,
    WB_ADDS,
    WB_WAIT_IDLE,
    WB_READ,
    WB_DRAIN
  } wb_state_e;

  wb_state_e wb_state;
  int wb_index;
  add_c wb_add;
  bit [2:0] read_pipe_valid;
  int read_pipe_row[3];

  function automatic void end_event_seen(job_c job);
    if (acc.emark != job.end_mark()) begin
      $error("job %0d: end mark %0d, expected %0d", job.index, acc.emark, job.end_mark());
      errors++;
    end
    if (acc.etag != job.tag) begin
      $error("job %0d: end tag %0d, expected %0d", job.index, acc.etag, job.tag);
      errors++;
    end
    if (job.end_mark() == MARK_ABORT) begin
      model.forget(job);
      abort_jobs++;
    end else begin
      foreach (job.pages[number]) begin
        model.apply_page(job, job.pages[number]);
        pages_checked++;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      wb_state <= WB_WAIT_END;
      wb_index = 0;
      read_pipe_valid <= '0;
      acc.eready <= 1'b0;
      acc.avalid <= 1'b0;
      acc.ren <= 1'b0;
    end else if (jobs_done < jobs.size()) begin
      job_c job;
      job = jobs[jobs_done];

      // row compare, two cycles after the read
      if (read_pipe_valid[2]) begin
        int row;
        row = read_pipe_row[2];
        if (model.known[row]) begin
          rows_checked++;
          for (int elem = 0; elem < AccPerRow; elem++)
          class_count[fp32_class(model.acc[row][elem])]++;
          if (acc.rdata !== model.row_data(row)) begin
            errors++;
            $error("job %0d row %0d: got %h expected %h", job.index, row, acc.rdata,
                   model.row_data(row));
          end
        end
      end
      read_pipe_valid <= {read_pipe_valid[1:0], 1'b0};
      read_pipe_row[2] <= read_pipe_row[1];
      read_pipe_row[1] <= read_pipe_row[0];
      acc.ren <= 1'b0;

      case (wb_state)
        WB_WAIT_END: begin
          if (acc.evalid) begin
            end_event_seen(job);
            wb_state <= WB_ACK;
          end
        end
        WB_ACK: begin
          if (acc.evalid && acc.eready) begin
            acc.eready <= 1'b0;
            wb_index = 0;
            wb_state <= WB_ADDS;
          end else if (job.nogap || chance(40)) begin
            acc.eready <= 1'b1;
          end
        end
        WB_ADDS: begin
          if (acc.avalid && acc.aready) begin
            model.apply_add(wb_add);
            adds_done++;
            wb_index++;
          end
          if (!acc.avalid || acc.aready) begin
            acc.avalid <= 1'b0;
            if (wb_index == job.adds.size()) begin
              wb_state <= WB_WAIT_IDLE;
            end else if (chance(80)) begin
              wb_add = job.adds[wb_index];
              acc.avalid <= 1'b1;
              acc.arow   <= wb_add.row;
              acc.adata  <= wb_add.data;
              acc.ashift <= wb_add.shift;
              acc.afresh <= wb_add.fresh;
            end
          end
        end
        WB_WAIT_IDLE: begin
          if (!acc.busy && !acc.avalid) begin
            wb_index = 0;
            wb_state <= WB_READ;
          end
        end
        WB_READ: begin
          acc.ren <= 1'b1;
          acc.raddr <= AccRowWidth'(wb_index);
          read_pipe_valid[0] <= 1'b1;
          read_pipe_row[0] <= wb_index;
          wb_index++;
          if (wb_index == AccRows) wb_state <= WB_DRAIN;
        end
        WB_DRAIN: begin
          if (read_pipe_valid == '0) begin
            jobs_done++;
            wb_state <= WB_WAIT_END;
          end
        end
        default: wb_state <= WB_WAIT_END;
      endcase
    end
  end

  // RESULTS
  function automatic int fp32_class(input fp32_t value);
    if (value[30:23] == 8'hFF) return (value[22:0] != '0) ? 0 : 1;
    if (value[30:0] == '0) return 2;
    return (value[30:23] == 8'h00) ? 3 : 4;
  endfunction

  task automatic report();
    int gaps;
    longint unsigned span;
    gaps = 0;
    span = 0;
    for (int index = 1; index < tile_taken_cycle.size(); index++) begin
      longint unsigned interval;
      interval = tile_taken_cycle[index] - tile_taken_cycle[index-1];
      if (index % RatePages == 0) continue;
      span += interval;
      if (interval != longint'(RateRows)) gaps++;
    end
    $display("value unit: %0d jobs, %0d pages, %0d merge adds, %0d aborted jobs", jobs.size(),
             pages_checked, adds_done, abort_jobs);
    $display("value unit: %0d accumulator rows compared, %0d hazard stall cycles", rows_checked,
             hazard_cycles);
    $display(
        "value unit: compared elements: %0d NaN, %0d infinite, %0d zero, %0d subnormal, %0d normal",
        class_count[0], class_count[1], class_count[2], class_count[3], class_count[4]);
    if (tile_taken_cycle.size() != 2 * RatePages) begin
      $error("rate jobs: %0d tiles taken, expected %0d", tile_taken_cycle.size(), 2 * RatePages);
      errors++;
    end else begin
      $display(
          "value unit: %0.3f update rows per cycle at G = 8, FP8, d = 128 (%0d rows in %0d cycles)",
          real'(2 * (RatePages - 1) * RateRows) / real'(span), 2 * (RatePages - 1) * RateRows,
          span);
    end
    if (gaps != 0) begin
      $error("rate jobs: %0d page intervals other than %0d cycles", gaps, RateRows);
      errors++;
    end
    if (rows_checked == 0 || adds_done == 0 || hazard_cycles == 0 || abort_jobs == 0) begin
      $error("coverage hole: rows %0d, adds %0d, hazard cycles %0d, aborts %0d", rows_checked,
             adds_done, hazard_cycles, abort_jobs);
      errors++;
    end
    if (errors != 0) $fatal(1, "value unit: FAIL with %0d errors", errors);
    $display("value unit: PASS");
    $finish;
  endtask

endmodule
