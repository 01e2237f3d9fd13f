module tb_value;
  import rpa_pkg::*;
  import tb_value_pkg::*;

  localparam int unsigned RandomJobs = 110;
  localparam int unsigned RatePages = 8;
  localparam int unsigned RateCycles = 128;  // strips times heads of one page at G = 8, FP8, d = 128
  localparam int unsigned Rotations = 16;
  localparam longint unsigned CycleLimit = 400_000;

  logic clk;
  logic rst_n;
  longint unsigned cycle = 0;

  rpa_cjob_if compute_job ();
  rpa_ptile_if prob_tiles ();
  rpa_page_if value_pages ();
  rpa_stage_if #(.ReadWidth(ReadWidth)) value_stage ();
  rpa_acc_if #(.RowDataWidth(RowDataWidth)) acc ();

  rpa_value_acc #(
      .Lanes(Lanes)
  ) u_dut (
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
  int rotation_seen[Rotations];
  int half_row_pairs;  // BF16 updates of both halves of a row on consecutive cycles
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

  // COVERAGE OF THE STRIP ROTATION AND THE HALF-ROW UPDATES
  // The rotation that lines the tile up with a strip is (chunk - 2 head) mod 16, read
  // from the tb's own issue count, not from the design.
  int issue_index;
  logic [AccRowWidth-1:0] last_update_row;
  logic [1:0] last_update_halves;
  bit last_update_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_index = 0;
      last_update_valid = 1'b0;
    end else begin
      if (acc.evalid && acc.eready) issue_index = 0;
      if (u_dut.issue) begin
        int heads;
        int chunk;
        int head;
        heads = int'(compute_job.desc.heads);
        head = issue_index % heads;
        chunk = (issue_index / heads) % (8 << (int'(compute_job.desc.fmt == FMT_BF16)
            + int'(compute_job.desc.dim128)));
        rotation_seen[(chunk-2*head+32)%16]++;
        issue_index++;
      end
      if (u_dut.update_valid && !u_dut.merge_take) begin
        if (last_update_valid && last_update_row == u_dut.update_row
            && (last_update_halves & u_dut.update_halves) == '0)
          half_row_pairs++;
      end
      last_update_valid = u_dut.update_valid;
      last_update_row = u_dut.update_row;
      last_update_halves = u_dut.update_halves;
    end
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

  // Attended tokens whose probability underflowed, with NaN or infinity in their value,
  // beside masked tokens that hold the same specials.
  function automatic void plant_specials(job_c job);
    foreach (job.pages[number]) begin
      page_c page;
      int chosen;
      page   = job.pages[number];
      chosen = int'(page.first) + pick(int'(page.last) - int'(page.first) + 1);
      for (int head = 0; head < job.heads; head++) begin
        if (page.probs[head][chosen].attended) page.probs[head][chosen] = underflow_prob();
      end
      if (job.fmt == FMT_BF16) begin
        for (int index = 0; index < job.dim(); index += 3) begin
          logic [15:0] special;
          special = (index % 9 == 0) ? 16'h7FC1 : ((index % 9 == 3) ? 16'h7F80 : 16'hFF80);
          page.bytes[chosen][2*index] = special[7:0];
          page.bytes[chosen][2*index+1] = special[15:8];
        end
      end else begin
        for (int index = 0; index < job.dim(); index += 3) begin
          page.bytes[chosen][index] = (index % 2 == 0) ? 8'h7F : 8'hFF;
        end
      end
    end
  endfunction

  task automatic plan_jobs();
    job_c job;
    int   index;
    index = 0;

    // rate job first: G = 8, FP8, d = 128, no backpressure
    job = new_job(index++, FMT_FP8, 1'b1, 8);
    job.nogap = 1'b1;
    job.make_pages(RatePages, 1'b1, 20);
    job.tile_count = RatePages;
    job.page_count = RatePages;
    jobs.push_back(job);

    // every format and size at G = 1, back to back, which puts the two half-row
    // updates of a BF16 row on consecutive cycles
    for (int size = 0; size < 4; size++) begin
      job = new_job(index++, (size % 2 == 1) ? FMT_BF16 : FMT_FP8, size >= 2, 1);
      job.nogap = 1'b1;
      job.make_pages(3, 1'b0, 30);
      job.tile_count = job.pages.size();
      job.page_count = job.pages.size();
      jobs.push_back(job);
    end

    // planted specials in both formats and sizes
    for (int size = 0; size < 4; size++) begin
      job = new_job(index++, (size % 2 == 1) ? FMT_BF16 : FMT_FP8, size >= 2, 1 + pick(8));
      job.make_pages(2 + pick(3), 1'b0, 0);
      plant_specials(job);
      job.tile_count = job.pages.size();
      job.page_count = job.pages.size();
      jobs.push_back(job);
    end

    for (int number = 0; number < RandomJobs; number++) begin
      int roll;
      job = new_job(index++, chance(50) ? FMT_BF16 : FMT_FP8, chance(50), 1 + pick(8));
      job.nogap = chance(15);
      roll = pick(100);
      if (roll < 18) begin
        job.make_adds(1 + pick(3));
      end else begin
        job.make_pages((roll < 24) ? 0 : 1 + pick(6), 1'b0, 20);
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
    job.make_pages(RatePages, 1'b1, 20);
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
    if (!model_layout_ok()) begin
      $fatal(1, "reference model probability layout differs from the %0d bits the tb packs",
             ModelProbBits);
    end
    rule_checks = 0;
    masked_special_lanes = 0;
    dropped_carry_lanes = 0;
    dropped_carry_partials = 0;
    model = new();
    errors = 0;
    rows_checked = 0;
    foreach (class_count[index]) class_count[index] = 0;
    foreach (rotation_seen[index]) rotation_seen[index] = 0;
    half_row_pairs = 0;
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
      if (!jobs[number].nogap) begin
        compute_job.active <= 1'b0;
        repeat (1 + pick(3)) @(posedge clk);
      end
    end
    compute_job.active <= 1'b0;

    report();
  end

  // SOFTMAX SIDE: TILE WRITES AND HAND-OVER
  // A cycle writes one probability, or heads h and h + 1 of one token, or tokens 2i
  // and 2i + 1 of one head, on either lane order.
  typedef struct {
    int count;
    head_t head[2];
    row_t token[2];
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
    bit done[NumHeads][PageTokens];
    int order[$];
    tile_ops.delete();
    for (int head = 0; head < NumHeads; head++) begin
      for (int token = 0; token < PageTokens; token++) begin
        done[head][token] = (head >= job.heads);
        if (head < job.heads) order.push_back(head * PageTokens + token);
      end
    end
    order.shuffle();
    foreach (order[number]) begin
      tile_write_t op;
      int head;
      int token;
      int roll;
      head  = order[number] / PageTokens;
      token = order[number] % PageTokens;
      if (done[head][token]) continue;
      done[head][token] = 1'b1;
      op.count = 1;
      op.head[0] = head_t'(head);
      op.token[0] = row_t'(token);
      op.head[1] = op.head[0];
      op.token[1] = op.token[0];
      roll = pick(100);
      if (roll < 40 && head + 1 < job.heads && !done[head+1][token]) begin
        done[head+1][token] = 1'b1;
        op.count = 2;
        op.head[1] = head_t'(head + 1);
      end else if (roll < 80 && !done[head][token^1]) begin
        done[head][token^1] = 1'b1;
        op.count = 2;
        op.token[1] = row_t'(token ^ 1);
      end
      if (op.count == 2 && chance(50)) begin
        head_t head_swap;
        row_t  token_swap;
        head_swap   = op.head[0];
        token_swap  = op.token[0];
        op.head[0]  = op.head[1];
        op.token[0] = op.token[1];
        op.head[1]  = head_swap;
        op.token[1] = token_swap;
      end
      tile_ops.push_back(op);
    end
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
      prob_tiles.we <= '0;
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
          if (job.index == 0 || job.index == jobs.size() - 1) tile_taken_cycle.push_back(cycle);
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
      prob_tiles.we <= '0;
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
          logic [1:0] lanes;
          op = tile_ops.pop_front();
          page = job.pages[tile_op_page];
          lanes = (op.count == 2) ? 2'b11 : (chance(50) ? 2'b01 : 2'b10);
          prob_tiles.we   <= lanes;
          prob_tiles.wbuf <= tile_op_buffer[0];
          for (int lane = 0; lane < 2; lane++) begin
            int source;
            source = (op.count == 2) ? lane : 0;
            prob_tiles.whead[lane] <= op.head[source];
            prob_tiles.wtoken[lane] <= op.token[source];
            prob_tiles.wprob[lane] <= lanes[lane] ? page.probs[op.head[source]][op.token[source]]
                : masked_prob();
          end
          if (tile_ops.size() == 0) begin
            ready_buffers.push_back(tile_op_buffer);
            ready_pages.push_back(tile_op_page);
          end
        end
      end
    end else begin
      prob_tiles.we <= '0;
      prob_tiles.valid <= 1'b0;
    end
  end

  // READ SIDE: V RING AND STAGED PAGES, ALLOWED TO RUN A JOB AHEAD
  // Sixteen macros of 64 rows. Chunk c of token t of slot s is in macro (t + c) mod 16
  // at row s * chunks + c. Only the bursts that cover the page's rows are written, so
  // the rest of the slot keeps what was there: power-up contents, an earlier page, or
  // NaN and infinity left by an earlier job.
  logic [ChunkWidth-1:0] ring[StageMacros][StageRows];
  int page_job;
  int page_sent;
  int page_slot;

  initial begin
    for (int macro = 0; macro < StageMacros; macro++) begin
      for (int row = 0; row < StageRows; row++) begin
        ring[macro][row] = ChunkWidth'({$urandom, $urandom});
      end
    end
  end

  always @(posedge clk) begin
    if (value_stage.ren) begin
      for (int macro = 0; macro < StageMacros; macro++) begin
        value_stage.rdata[ChunkWidth*macro+:ChunkWidth] <= ring[macro][value_stage.addr];
      end
    end
  end

  task automatic stage_page(job_c job, page_c page, int slot);
    int chunks;
    int burst_tokens;
    int first_token;
    int last_token;
    chunks = job.chunks();
    burst_tokens = BurstBytesTotal / job.row_bytes();
    first_token = int'(page.first) - int'(page.first) % burst_tokens;
    last_token = int'(page.last) - int'(page.last) % burst_tokens + burst_tokens - 1;
    if (page.poison_slot) begin
      for (int macro = 0; macro < StageMacros; macro++) begin
        for (int chunk = 0; chunk < chunks; chunk++) begin
          ring[macro][slot*chunks+chunk] = poison_chunk(job.fmt);
        end
      end
    end
    for (int token = first_token; token <= last_token; token++) begin
      for (int chunk = 0; chunk < chunks; chunk++) begin
        logic [ChunkWidth-1:0] word;
        for (int index = 0; index < ChunkBytes; index++) begin
          word[8*index+:8] = page.bytes[token][ChunkBytes*chunk+index];
        end
        ring[(token+chunk)%StageMacros][slot*chunks+chunk] = word;
      end
    end
  endtask

  // The page's V model is the data that the design can see: tokens outside the
  // staged bursts take the stale ring contents.
  task automatic capture_stale(job_c job, page_c page, int slot);
    int chunks;
    int burst_tokens;
    int first_token;
    int last_token;
    chunks = job.chunks();
    burst_tokens = BurstBytesTotal / job.row_bytes();
    first_token = int'(page.first) - int'(page.first) % burst_tokens;
    last_token = int'(page.last) - int'(page.last) % burst_tokens + burst_tokens - 1;
    for (int token = 0; token < PageTokens; token++) begin
      if (token >= first_token && token <= last_token) continue;
      for (int chunk = 0; chunk < chunks; chunk++) begin
        logic [ChunkWidth-1:0] word;
        word = ring[(token+chunk)%StageMacros][slot*chunks+chunk];
        for (int index = 0; index < ChunkBytes; index++) begin
          page.bytes[token][ChunkBytes*chunk+index] = word[8*index+:8];
        end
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
            capture_stale(job, page, page_slot);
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
          for (int elem = 0; elem < RowElems; elem++)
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
    int rotations_missed;
    longint unsigned span;
    gaps = 0;
    span = 0;
    rotations_missed = 0;
    for (int index = 1; index < tile_taken_cycle.size(); index++) begin
      longint unsigned interval;
      interval = tile_taken_cycle[index] - tile_taken_cycle[index-1];
      if (index % RatePages == 0) continue;
      span += interval;
      if (interval != longint'(RateCycles)) gaps++;
    end
    foreach (rotation_seen[index]) if (rotation_seen[index] == 0) rotations_missed++;
    $display("value unit: %0d jobs, %0d pages, %0d merge adds, %0d aborted jobs", jobs.size(),
             pages_checked, adds_done, abort_jobs);
    $display("value unit: %0d accumulator rows compared, %0d merge hazard stall cycles",
             rows_checked, hazard_cycles);
    $display(
        "value unit: compared elements: %0d NaN, %0d infinite, %0d zero, %0d subnormal, %0d normal",
        class_count[0], class_count[1], class_count[2], class_count[3], class_count[4]);
    $display("value unit: %0d partials with an underflowed attended token holding NaN or infinity",
             rule_checks);
    $display("value unit: %0d masked lanes holding NaN or infinity, %0d half-row update pairs",
             masked_special_lanes, half_row_pairs);
    $display("value unit: %0d BF16 partials with a dropped carry between halves (%0d lanes)",
             dropped_carry_partials, dropped_carry_lanes);
    if (tile_taken_cycle.size() != 2 * RatePages) begin
      $error("rate jobs: %0d tiles taken, expected %0d", tile_taken_cycle.size(), 2 * RatePages);
      errors++;
    end else begin
      $display("value unit: %0.3f cycles per page at G = 8, FP8, d = 128 (%0d pages in %0d cycles)",
               real'(span) / real'(2 * (RatePages - 1)), 2 * (RatePages - 1), span);
    end
    if (gaps != 0) begin
      $error("rate jobs: %0d page intervals other than %0d cycles", gaps, RateCycles);
      errors++;
    end
    if (rows_checked == 0 || adds_done == 0 || hazard_cycles == 0 || abort_jobs == 0
        || rule_checks == 0 || masked_special_lanes == 0 || half_row_pairs == 0
        || dropped_carry_partials == 0 || rotations_missed != 0) begin
      $error(
          "coverage hole: rows %0d, adds %0d, hazard cycles %0d, aborts %0d, rule checks %0d, masked specials %0d, half-row pairs %0d, dropped carries %0d, rotations missed %0d",
          rows_checked, adds_done, hazard_cycles, abort_jobs, rule_checks, masked_special_lanes,
          half_row_pairs, dropped_carry_partials, rotations_missed);
      errors++;
    end
    if (errors != 0) $fatal(1, "value unit: FAIL with %0d errors", errors);
    $display("value unit: PASS");
    $finish;
  endtask

endmodule
