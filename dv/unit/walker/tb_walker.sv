// Unit testbench of the page walker against command lists computed from the interface specification.
module tb_walker;
  import rpa_pkg::*;

  localparam int unsigned MaxJobs = 1024;
  localparam int unsigned Watchdog = 2_000_000;
  localparam longint unsigned AddrMask = (64'd1 << AddrWidth) - 1;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DUT
  rpa_job_if job ();
  rpa_rdcmd_if read_cmd ();
  rpa_beat_if table_in ();

  rpa_page_walker dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .job     (job),
      .read_cmd(read_cmd),
      .table_in(table_in)
  );

  // JOB RECORDS
  typedef struct {
    desc_t       desc;
    tag_t        tag;
    logic [31:0] page_numbers[$];  // physical page of each attended page
    longint      first_page;
    longint      last_page;
    rd_cmd_t     expected[$];      // every command except RD_TABLE
    addr_t       tables[$];        // RD_TABLE addresses in order
    int          fail_after;       // fail once this many commands were taken, -1 for never
    bit          drop_after_fail;  // reader drops the job's later table beats
  } job_t;

  job_t        jobs                                           [MaxJobs];
  int          job_count;

  // TEST KNOBS
  int unsigned ready_percent;
  int unsigned pace;  // nonzero: ready once every pace cycles
  int unsigned table_latency_min;
  int unsigned table_latency_max;
  int unsigned junk_percent;
  int unsigned offer_gap_max;

  // RESULTS
  int          errors;
  int          checked_commands;
  int          checked_jobs;
  int          starved_cycles;
  longint      cycle;

  task automatic fail_check(input string what);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // EXPECTED COMMANDS
  function automatic int unsigned row_bytes(input desc_t desc);
    return (desc.dim128 ? 128 : 64) * (desc.fmt == FMT_BF16 ? 2 : 1);
  endfunction

  function automatic rd_cmd_t base_cmd(input job_t record, input rd_kind_e kind);
    rd_cmd_t cmd;
    cmd        = '0;
    cmd.kind   = kind;
    cmd.tag    = record.tag;
    cmd.fmt    = record.desc.fmt;
    cmd.dim128 = record.desc.dim128;
    return cmd;
  endfunction

  function automatic addr_t wrap(input longint unsigned value);
    return addr_t'(value & AddrMask);
  endfunction

  task automatic build_expected(inout job_t record);
    longint unsigned attend;
    longint unsigned finish;
    int unsigned     head_dim;
    rd_cmd_t         cmd;
    head_dim = record.desc.dim128 ? 128 : 64;
    record.expected.delete();
    record.tables.delete();
    if (record.desc.op == OP_MERGE) begin
      for (int index = 0; index < record.desc.part_count; index++) begin
        cmd       = base_cmd(record, RD_PARTIAL);
        cmd.addr  = wrap(record.desc.part_addr + longint'(index) * record.desc.part_stride);
        cmd.beats = 2;
        record.expected.push_back(cmd);
      end
      for (int index = 0; index < record.desc.part_count; index++) begin
        cmd       = base_cmd(record, RD_PARTIAL);
        cmd.addr  = wrap(record.desc.part_addr + longint'(index) * record.desc.part_stride + 256);
        cmd.beats = 9'(4 * record.desc.heads * head_dim / 32);
        record.expected.push_back(cmd);
      end
    end else begin
      attend = (record.desc.win_begin > record.desc.tok_begin) ? record.desc.win_begin : record.desc.tok_begin;
      finish = record.desc.tok_end;
      cmd = base_cmd(record, RD_QUERY);
      cmd.addr = record.desc.q_addr;
      cmd.beats = 9'(2 * record.desc.heads * head_dim / 32);
      record.expected.push_back(cmd);
      if (attend < finish) begin
        record.first_page = attend / 16;
        record.last_page  = (finish - 1) / 16;
        for (longint block = record.first_page / 64; block <= record.last_page / 64; block++) begin
          record.tables.push_back(wrap(record.desc.bt_addr + block * 256));
        end
        for (longint page = record.first_page; page <= record.last_page; page++) begin
          longint unsigned number;
          longint unsigned product;
          number     = record.page_numbers[page-record.first_page];
          product    = number * longint'(record.desc.page_stride);
          cmd        = base_cmd(record, RD_PAGE);
          cmd.addr   = wrap(record.desc.k_base + (product & AddrMask));
          cmd.v_addr = wrap(record.desc.v_base + (product & AddrMask));
          cmd.first  = (page == record.first_page) ? row_t'(attend % 16) : row_t'(0);
          cmd.last   = (page == record.last_page) ? row_t'((finish - 1) % 16) : row_t'(15);
          record.expected.push_back(cmd);
        end
      end
    end
    record.expected.push_back(base_cmd(record, RD_END));
  endtask

  // Table entries outside the attended pages still come back in whole blocks.
  function automatic logic [31:0] table_entry(input int index, input addr_t entry_addr);
    longint unsigned offset;
    longint unsigned page;
    offset = (longint'(entry_addr) - longint'(jobs[index].desc.bt_addr)) & AddrMask;
    page   = offset / 4;
    if (jobs[index].page_numbers.size() != 0 && page >= jobs[index].first_page && page <= jobs[index].last_page)
      return jobs[index].page_numbers[page-jobs[index].first_page];
    return 32'hDEAD_0000 ^ 32'(entry_addr);
  endfunction

  // JOB GENERATION
  function automatic addr_t random_addr(input int unsigned align_bits);
    longint unsigned value;
    value = {$urandom(), $urandom()};
    if ($urandom_range(0, 9) == 0) value = AddrMask - {$urandom_range(0, 15), 8'h00};
    return wrap(value & ~((64'd1 << align_bits) - 1));
  endfunction

  function automatic logic [31:0] random_stride();
    unique case ($urandom_range(
        0, 4
    ))
      0: return 32'h0;
      1: return {$urandom_range(0, 255), 8'h00};
      2: return 32'hFFFF_FF00;
      default: return {$urandom(), 8'h00};
    endcase
  endfunction

  task automatic add_job(input desc_t desc, input int fail_after);
    job_t record;
    longint unsigned attend;
    record.desc            = desc;
    record.tag             = tag_t'(job_count);
    record.fail_after      = fail_after;
    record.drop_after_fail = $urandom_range(0, 1);
    record.first_page      = 0;
    record.last_page       = -1;
    record.page_numbers.delete();
    if (desc.op != OP_MERGE) begin
      attend = (desc.win_begin > desc.tok_begin) ? desc.win_begin : desc.tok_begin;
      if (attend < desc.tok_end) begin
        for (longint page = attend / 16; page <= (longint'(desc.tok_end) - 1) / 16; page++) begin
          logic [31:0] number;
          unique case ($urandom_range(
              0, 5
          ))
            0: number = $urandom_range(0, 7);
            1: number = 32'hFFFF_FFFF - $urandom_range(0, 3);
            2:
            number = (record.page_numbers.size() != 0) ?
                record.page_numbers[$urandom_range(0, record.page_numbers.size()-1)] : 32'd5;
            default: number = $urandom();
          endcase
          record.page_numbers.push_back(number);
        end
      end
    end
    build_expected(record);
    jobs[job_count] = record;
    job_count++;
  endtask

  function automatic desc_t random_desc(input op_e op, input longint unsigned tokens);
    desc_t desc;
    longint unsigned begin_token;
    desc = '0;
    desc.op = op;
    desc.fmt = fmt_e'($urandom_range(0, 1));
    desc.dim128 = $urandom_range(0, 1);
    desc.heads = 4'($urandom_range(1, 8));
    desc.irq_en = $urandom_range(0, 1);
    begin_token = ($urandom_range(0, 3) == 0) ? 64'hFFFF_FFFF - tokens - $urandom_range(0, 40) :
        $urandom_range(0, 5000);
    desc.tok_begin = 32'(begin_token);
    desc.tok_end = 32'(begin_token + tokens);
    desc.win_begin = ($urandom_range(0, 2) == 0) ? 32'(begin_token + $urandom_range(0, 40)) : 32'd0;
    desc.bt_addr = random_addr(8);
    desc.k_base = random_addr(8);
    desc.v_base = random_addr(8);
    desc.page_stride = random_stride();
    desc.k_scale = $urandom();
    desc.v_scale = $urandom();
    desc.q_addr = random_addr(7);
    desc.out_addr = random_addr(8);
    desc.part_addr = random_addr(8);
    desc.part_count = 5'($urandom_range(1, 16));
    desc.part_stride = random_stride();
    return desc;
  endfunction

  function automatic longint unsigned random_length();
    unique case ($urandom_range(
        0, 9
    ))
      0: return 0;
      1: return 1;
      2: return 17;
      3: return $urandom_range(2, 16);
      4: return $urandom_range(1000, 3000);
      default: return $urandom_range(1, 300);
    endcase
  endfunction

  // JOB SOURCE
  int offered;
  int taken;
  int offer_wait;

  always @(posedge clk) begin
    if (!rst_n) begin
      job.valid  <= 1'b0;
      offered    <= 0;
      taken      <= 0;
      offer_wait <= 0;
    end else begin
      if (job.valid && job.ready) begin
        taken      <= taken + 1;
        job.valid  <= 1'b0;
        offer_wait <= $urandom_range(0, offer_gap_max);
      end else if (!job.valid && offered < job_count && !tag_in_flight(jobs[offered].tag)) begin
        if (offer_wait > 0) begin
          offer_wait <= offer_wait - 1;
        end else begin
          job.valid <= 1'b1;
          if ($test$plusargs("trace"))
            $display("%0t offer job %0d beats %0d", $time, offered, beats.size());
          job.tag  <= jobs[offered].tag;
          job.desc <= jobs[offered].desc;
          offered  <= offered + 1;
        end
      end
    end
  end

  // READER STUB
  typedef struct {
    longint due;
    mark_e  mark;
    tag_t   tag;
    data_t  data;
    int     index;
  } beat_t;

  beat_t beats[$];
  longint last_due;
  int command_job;  // job whose commands are on the link now
  int seen[MaxJobs];  // commands of the job taken, RD_TABLE excluded
  int tables_seen[MaxJobs];
  int taken_total[MaxJobs];
  bit failed[MaxJobs];
  bit fail_presented[MaxJobs];
  rd_cmd_t fail_cmd[MaxJobs];
  int after_fail[MaxJobs];
  bit in_pages;
  int pace_count;

  // A queue index is reused only after every beat of its previous job has
  // arrived, as the front end retires a job only after its marker.
  function automatic bit tag_in_flight(input tag_t tag);
    foreach (beats[position]) if (beats[position].tag == tag) return 1'b1;
    return 1'b0;
  endfunction

  // Only the fields that the reader uses for each kind are compared.
  function automatic bit same_cmd(input rd_cmd_t expected, input rd_cmd_t got);
    if (got.kind !== expected.kind || got.tag !== expected.tag || got.fmt !== expected.fmt
        || got.dim128 !== expected.dim128)
      return 1'b0;
    unique case (expected.kind)
      RD_PAGE:
      return got.addr === expected.addr && got.v_addr === expected.v_addr
          && got.first === expected.first && got.last === expected.last;
      RD_END: return 1'b1;
      default: return got.addr === expected.addr && got.beats === expected.beats;
    endcase
  endfunction

  task automatic show_cmd(input string prefix, input rd_cmd_t cmd);
    $display(
        "  %s kind %0d tag %0d addr %h v_addr %h beats %0d first %0d last %0d fmt %0d dim128 %0d",
        prefix, cmd.kind, cmd.tag, cmd.addr, cmd.v_addr, cmd.beats, cmd.first, cmd.last, cmd.fmt,
        cmd.dim128);
  endtask

  task automatic queue_table(input int index, input rd_cmd_t cmd);
    longint due;
    due = cycle + $urandom_range(table_latency_min, table_latency_max);
    if (due <= last_due) due = last_due + 1;
    for (int beat = 0; beat < 8; beat++) begin
      beat_t item;
      item.due   = due + beat;
      item.mark  = MARK_DATA;
      item.tag   = cmd.tag;
      item.index = index;
      for (int entry = 0; entry < 8; entry++) begin
        item.data[32*entry+:32] =
            table_entry(index, wrap(longint'(cmd.addr) + beat * 32 + entry * 4));
      end
      beats.push_back(item);
    end
    last_due = due + 7;
    if ($test$plusargs("trace")) $display("%0t queue table job %0d due %0d", $time, index, due);
  endtask

  task automatic queue_marker(input int index, input mark_e mark);
    beat_t item;
    item.due   = (last_due < cycle) ? cycle + 2 : last_due + 1;
    item.mark  = mark;
    item.tag   = jobs[index].tag;
    item.data  = {8{$urandom()}};
    item.index = index;
    beats.push_back(item);
    last_due = item.due;
  endtask

  task automatic check_command(input rd_cmd_t cmd);
    int index;
    index = command_job;
    checked_commands++;
    if (index >= job_count) begin
      fail_check("command after the last job");
      return;
    end
    if (cmd.tag != jobs[index].tag || cmd.fmt != jobs[index].desc.fmt || cmd.dim128 != jobs[index].desc.dim128) begin
      fail_check($sformatf("job %0d: command carries the wrong tag, fmt or dim128", index));
      show_cmd("got", cmd);
    end
    taken_total[index]++;

    // After a failure only the presented command and then RD_END may follow.
    if (failed[index]) begin
      after_fail[index]++;
      if (cmd.kind != RD_END) begin
        if (!(fail_presented[index] && after_fail[index] == 1 && cmd === fail_cmd[index])) begin
          fail_check($sformatf("job %0d: command after the failure other than RD_END", index));
          show_cmd("got", cmd);
        end
        if (cmd.kind != RD_TABLE) seen[index]++;
        else tables_seen[index]++;
        return;
      end
      command_job++;
      checked_jobs++;
      return;
    end

    if (cmd.kind == RD_TABLE) begin
      if (tables_seen[index] >= jobs[index].tables.size()) begin
        fail_check($sformatf("job %0d: extra RD_TABLE", index));
        show_cmd("got", cmd);
      end else if (cmd.addr != jobs[index].tables[tables_seen[index]] || cmd.beats != 9'd8) begin
        fail_check($sformatf(
                   "job %0d: RD_TABLE %0d expected addr %h",
                   index,
                   tables_seen[index],
                   jobs[index].tables[tables_seen[index]]
                   ));
        show_cmd("got", cmd);
      end
      queue_table(index, cmd);
      tables_seen[index]++;
      return;
    end

    if (seen[index] >= jobs[index].expected.size()) begin
      fail_check($sformatf("job %0d: more commands than expected", index));
      show_cmd("got", cmd);
      return;
    end
    if (!same_cmd(jobs[index].expected[seen[index]], cmd)) begin
      fail_check($sformatf("job %0d: command %0d differs", index, seen[index]));
      show_cmd("expected", jobs[index].expected[seen[index]]);
      show_cmd("got", cmd);
    end

    // Ordering rules of the table blocks.
    if (cmd.kind == RD_QUERY && jobs[index].tables.size() != 0 && tables_seen[index] == 0)
      fail_check($sformatf("job %0d: RD_QUERY before the first RD_TABLE", index));
    if (cmd.kind == RD_PAGE) begin
      longint page;
      longint block;
      page  = jobs[index].first_page + seen[index] - 1;
      block = page / 64 - jobs[index].first_page / 64;
      if (block >= tables_seen[index])
        fail_check($sformatf("job %0d: page %0d before its table block", index, page));
      in_pages = 1'b1;
    end
    seen[index]++;

    if (cmd.kind == RD_END) begin
      if (tables_seen[index] != jobs[index].tables.size())
        fail_check($sformatf(
                   "job %0d: %0d table blocks, expected %0d",
                   index,
                   tables_seen[index],
                   jobs[index].tables.size()
                   ));
      in_pages = 1'b0;
      command_job++;
      checked_jobs++;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      read_cmd.ready    <= 1'b0;
      read_cmd.fail     <= 1'b0;
      read_cmd.fail_tag <= '0;
      table_in.valid    <= 1'b0;
      table_in.mark     <= MARK_DATA;
      table_in.tag      <= '0;
      table_in.data     <= '0;
      pace_count        <= 0;
    end else begin
      int index;
      index = command_job;

      // Commands.
      if (in_pages && pace != 0 && read_cmd.ready && !read_cmd.valid) starved_cycles++;
      if (read_cmd.valid && read_cmd.ready) begin
        rd_cmd_t cmd;
        cmd = read_cmd.cmd;
        check_command(cmd);
        if (cmd.kind == RD_END) queue_marker(index, failed[index] ? MARK_ABORT : MARK_END);
      end

      // Fail notice of this cycle, after its handshake.
      index = command_job;
      if (read_cmd.fail && index < job_count && read_cmd.fail_tag == jobs[index].tag && !failed[index]) begin
        failed[index] = 1'b1;
        fail_presented[index] = read_cmd.valid && !read_cmd.ready && read_cmd.cmd.tag == jobs[index].tag;
        fail_cmd[index] = read_cmd.cmd;
        if (jobs[index].drop_after_fail) begin
          automatic beat_t kept[$];
          foreach (beats[position]) begin
            if (!(beats[position].index == index && beats[position].mark == MARK_DATA))
              kept.push_back(beats[position]);
          end
          beats = kept;
        end
      end

      // Next fail notice, taken once the job has had its count of commands.
      read_cmd.fail <= 1'b0;
      index = command_job;
      if (index < job_count && !failed[index] && jobs[index].fail_after >= 0
          && taken_total[index] >= jobs[index].fail_after && !read_cmd.fail) begin
        read_cmd.fail     <= 1'b1;
        read_cmd.fail_tag <= jobs[index].tag;
      end else if ($urandom_range(0, 199) == 0) begin
        // A failure of a job that the walker no longer holds must change nothing.
        read_cmd.fail <= 1'b1;
        if (index == 0 || $urandom_range(0, 1) == 0)
          read_cmd.fail_tag <= jobs[(index==0)?0 : index-1].tag + 4'd8;
        else read_cmd.fail_tag <= jobs[index-1].tag;
      end

      // Ready.
      if (pace != 0) begin
        if (read_cmd.valid && read_cmd.ready) begin
          read_cmd.ready <= 1'b0;
          pace_count     <= 1;
        end else if (!read_cmd.ready) begin
          if (pace_count + 1 >= pace) read_cmd.ready <= 1'b1;
          pace_count <= pace_count + 1;
        end
      end else begin
        read_cmd.ready <= ($urandom_range(1, 100) <= ready_percent);
      end

      // Table stream, with foreign beats and markers mixed in.
      if (beats.size() != 0 && beats[0].due <= cycle) begin
        beat_t item;
        item = beats.pop_front();
        if ($test$plusargs("trace"))
          $display("%0t beat job %0d tag %0d mark %0d", $time, item.index, item.tag, item.mark);
        table_in.valid <= 1'b1;
        table_in.mark  <= item.mark;
        table_in.tag   <= item.tag;
        table_in.data  <= item.data;
      end else if ($urandom_range(1, 100) <= junk_percent) begin
        table_in.valid <= 1'b1;
        table_in.data  <= {8{$urandom()}};
        if ($urandom_range(0, 1) == 0 && index < job_count) begin
          table_in.mark <= mark_e'($urandom_range(1, 2));
          table_in.tag  <= jobs[index].tag;
        end else begin
          table_in.mark <= mark_e'($urandom_range(0, 2));
          table_in.tag  <= jobs[index<job_count?index : 0].tag + 4'd8;
        end
      end else begin
        table_in.valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && table_in.valid && !table_in.ready) fail_check("table_in not ready");
  end

  // SCENARIOS
  task automatic reset_bench();
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    job_count   = 0;
    command_job = 0;
    last_due    = 0;
    in_pages    = 1'b0;
    beats.delete();
    for (int index = 0; index < MaxJobs; index++) begin
      seen[index]           = 0;
      tables_seen[index]    = 0;
      taken_total[index]    = 0;
      failed[index]         = 1'b0;
      fail_presented[index] = 1'b0;
      after_fail[index]     = 0;
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic run_scenario(input string name);
    longint start;
    start = cycle;
    rst_n <= 1'b1;
    while (command_job < job_count) begin
      @(posedge clk);
      if (cycle - start > Watchdog)
        $fatal(1, "%s: watchdog, %0d of %0d jobs ended", name, command_job, job_count);
    end
    repeat (20) @(posedge clk);
    if (read_cmd.valid) fail_check($sformatf("%s: command after the last RD_END", name));
    $display("%s: %0d jobs, %0d cycles, %0d errors so far", name, job_count, cycle - start, errors);
  endtask

  function automatic desc_t attention(input longint unsigned tok_begin,
                                      input longint unsigned tok_end,
                                      input longint unsigned win_begin);
    desc_t desc;
    desc           = random_desc(OP_ATTN_NORM, 0);
    desc.op        = op_e'($urandom_range(0, 1));
    desc.tok_begin = 32'(tok_begin);
    desc.tok_end   = 32'(tok_end);
    desc.win_begin = 32'(win_begin);
    return desc;
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    int unsigned random_jobs;
    desc_t desc;
    cycle  = 0;
    errors = 0;
    if (!$value$plusargs("jobs=%d", random_jobs)) random_jobs = 1000;

    // Directed ranges.
    reset_bench();
    ready_percent     = 70;
    pace              = 0;
    table_latency_min = 5;
    table_latency_max = 60;
    junk_percent      = 10;
    offer_gap_max     = 3;
    add_job(attention(100, 100, 0), -1);  // empty, begin equals end
    add_job(attention(10, 40, 50), -1);  // empty, window past the end
    add_job(attention(37, 38, 0), -1);  // one token
    add_job(attention(32, 49, 0), -1);  // 17 tokens over two pages
    add_job(attention(31, 48, 0), -1);  // 17 tokens, last row of a page first
    add_job(attention(0, 200, 163), -1);  // window inside a page
    add_job(attention(16 * 63, 16 * 66, 0), -1);  // pages 63 to 65 cross a table block
    add_job(attention(16 * 127 + 15, 16 * 128 + 1, 0), -1);
    add_job(attention(32'hFFFF_FF00, 32'hFFFF_FFFF, 0), -1);
    desc = attention(0, 16 * 4, 0);
    add_job(desc, -1);
    jobs[job_count-1].page_numbers[2] = jobs[job_count-1].page_numbers[0];  // same physical page twice
    build_expected(jobs[job_count-1]);
    for (int count = 1; count <= 16; count++) add_job(random_desc(OP_MERGE, 0), -1);
    run_scenario("directed");

    // Failure in the middle of jobs.
    reset_bench();
    for (int index = 0; index < 40; index++) begin
      add_job(random_desc(op_e'($urandom_range(0, 2)), $urandom_range(1, 400)), $urandom_range(0, 1
              ) ? $urandom_range(1, 12) : -1);
    end
    run_scenario("failures");

    // Random jobs with random backpressure.
    reset_bench();
    ready_percent = $urandom_range(20, 100);
    for (int index = 0; index < random_jobs; index++) begin
      add_job(random_desc(op_e'($urandom_range(0, 2)), random_length()), ($urandom_range(0, 9
              ) == 0) ? $urandom_range(1, 20) : -1);
    end
    run_scenario("random");

    // Paced reader: one command every 16 cycles, 200-cycle table latency.
    reset_bench();
    pace              = 16;
    table_latency_min = 200;
    table_latency_max = 200;
    junk_percent      = 0;
    add_job(attention(16 * 60, 16 * 60 + 4096, 0), -1);
    run_scenario("paced");
    if (starved_cycles != 0)
      fail_check($sformatf("paced: reader waited %0d cycles for a page command", starved_cycles));

    $display("tb_walker: %0d jobs and %0d commands checked, %0d errors", checked_jobs,
             checked_commands, errors);
    if (errors != 0) $fatal(1, "tb_walker FAILED");
    $display("tb_walker PASSED");
    $finish;
  end

endmodule
