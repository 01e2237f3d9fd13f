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
    bit          drop_after_fail;  // reader drops a tail of the job's table blocks
  } job_t;

  job_t jobs[MaxJobs];
  int job_count;

  // TEST KNOBS
  int unsigned ready_percent;
  int unsigned pace;  // nonzero: ready once every pace cycles
  bit port_pace;  // ready again once the last command's beats would have crossed the port
  int unsigned table_latency_min;
  int unsigned table_latency_max;
  int unsigned junk_percent;
  int unsigned offer_gap_max;

  // RESULTS
  int errors;
  int checked_commands;
  int checked_jobs;
  int starved_cycles;  // reader ready with no command, between first page and last end
  int ahead_tables;  // table blocks of the next job taken before the current job's end
  int fail_next_started;  // current job failed after the next job's first table block
  int fail_of_next;  // next job failed while the current job walks
  longint port_busy;  // port cycles of the commands taken by a paced reader
  longint first_take;  // cycle of the first command taken
  longint max_gap;  // cycles from a job's end to the next job's first page
  longint cycle;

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
  bit offer_at_release;  // job 0 is offered in the first cycle after reset
  bit junk_at_release;  // a foreign beat and fail notice in the first cycle after reset

  always @(posedge clk) begin
    if (!rst_n) begin
      if (!offer_at_release) job.valid <= 1'b0;
      offered    <= offer_at_release ? 1 : 0;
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
    int     block;
  } beat_t;

  beat_t beats[$];
  longint last_due;
  int command_job;  // oldest job whose RD_END has not been taken
  int seen[MaxJobs];  // commands of the job taken, RD_TABLE excluded
  int tables_seen[MaxJobs];
  int taken_total[MaxJobs];
  bit failed[MaxJobs];
  bit ended[MaxJobs];
  bit fail_presented[MaxJobs];
  rd_cmd_t fail_cmd[MaxJobs];
  int after_fail[MaxJobs];
  int live_of[MaxJobs];  // table blocks of the job that hold buffer room
  int live_blocks;
  int two_job_buffer;  // table blocks requested while the current job still holds one
  int deep_buffer;  // table blocks requested with three blocks of two jobs held
  bit measuring;
  bit gap_open;
  longint end_cycle;
  int pace_count;
  int pace_wait;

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

  // R beats that a command takes on a port that delivers one beat a cycle.
  function automatic int port_beats(input rd_cmd_t cmd);
    int unsigned row_beats;
    int unsigned first_burst;
    int unsigned last_burst;
    unique case (cmd.kind)
      RD_PAGE: begin
        row_beats   = ((cmd.dim128 ? 128 : 64) * (cmd.fmt == FMT_BF16 ? 2 : 1)) / 32;
        first_burst = cmd.first * row_beats / 8;
        last_burst  = cmd.last * row_beats / 8;
        return 2 * 8 * (last_burst - first_burst + 1);
      end
      RD_TABLE: return 8;
      RD_QUERY, RD_PARTIAL: return (cmd.beats == 0) ? 1 : int'(cmd.beats);
      default: return 1;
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
      item.block = tables_seen[index];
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
    item.block = -1;
    beats.push_back(item);
    last_due = item.due;
  endtask

  // A failed job: the reader delivers the table blocks issued before the
  // failing burst and drops the rest.
  task automatic drop_table_tail(input int index);
    int first_block;
    int last_block;
    int cut;
    beat_t kept[$];
    first_block = -1;
    last_block  = -1;
    foreach (beats[position]) begin
      if (beats[position].index == index && beats[position].mark == MARK_DATA) begin
        if (first_block < 0) first_block = beats[position].block;
        last_block = beats[position].block;
      end
    end
    if (first_block < 0) return;
    cut = $urandom_range(first_block, last_block + 1);
    foreach (beats[position]) begin
      if (!(beats[position].index == index && beats[position].mark == MARK_DATA
            && beats[position].block >= cut))
        kept.push_back(beats[position]);
    end
    beats = kept;
  endtask

  // Fail notice of a job that the walker holds: the current job or the next.
  task automatic take_notice(input tag_t tag);
    for (int index = command_job; index <= command_job + 1; index++) begin
      if (index < job_count && index < offered && jobs[index].tag == tag && !ended[index]
          && !failed[index]) begin
        failed[index] = 1'b1;
        fail_presented[index] = read_cmd.valid && !read_cmd.ready && read_cmd.cmd.tag == tag;
        fail_cmd[index] = read_cmd.cmd;
        live_blocks -= live_of[index];
        live_of[index] = 0;
        if (index == command_job && index + 1 < job_count && tables_seen[index+1] != 0)
          fail_next_started++;
        if (index == command_job + 1) fail_of_next++;
        if (jobs[index].drop_after_fail) drop_table_tail(index);
        return;
      end
    end
  endtask

  // After a failure only the presented command and then RD_END may follow.
  task automatic after_failure(input int index, input rd_cmd_t cmd, output bit not_end);
    after_fail[index]++;
    not_end = (cmd.kind != RD_END);
    if (!not_end) return;
    if (!(fail_presented[index] && after_fail[index] == 1 && cmd === fail_cmd[index])) begin
      fail_check($sformatf("job %0d: command after the failure other than RD_END", index));
      show_cmd("got", cmd);
    end
    if (cmd.kind != RD_TABLE) seen[index]++;
    else tables_seen[index]++;
  endtask

  task automatic check_table(input rd_cmd_t cmd);
    int index;
    bit not_end;
    index = -1;
    if (command_job < job_count && cmd.tag == jobs[command_job].tag) index = command_job;
    else if (command_job + 1 < job_count && cmd.tag == jobs[command_job+1].tag)
      index = command_job + 1;
    if (index < 0) begin
      fail_check("RD_TABLE of neither the current nor the next job");
      show_cmd("got", cmd);
      return;
    end
    if (cmd.fmt != jobs[index].desc.fmt || cmd.dim128 != jobs[index].desc.dim128) begin
      fail_check($sformatf("job %0d: RD_TABLE carries the wrong fmt or dim128", index));
      show_cmd("got", cmd);
    end
    taken_total[index]++;
    if (failed[index]) begin
      after_failure(index, cmd, not_end);
      return;
    end

    if (index != command_job) begin
      ahead_tables++;
      if (!failed[command_job] && tables_seen[command_job] < jobs[command_job].tables.size())
        fail_check($sformatf(
                   "job %0d: RD_TABLE before the last table block of job %0d", index, command_job));
      if (live_of[command_job] != 0) two_job_buffer++;
    end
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

    // Room rule: four blocks of buffer, two of them at most for one job.
    if (live_blocks >= 4 || live_of[index] >= 2)
      fail_check($sformatf("job %0d: RD_TABLE without buffer room", index));
    if (index != command_job && live_blocks == 3) deep_buffer++;
    live_blocks++;
    live_of[index]++;
    queue_table(index, cmd);
    tables_seen[index]++;
  endtask

  task automatic check_command(input rd_cmd_t cmd);
    int index;
    bit not_end;
    checked_commands++;
    if (cmd.kind == RD_TABLE) begin
      check_table(cmd);
      return;
    end
    index = command_job;
    if (index >= job_count) begin
      fail_check("command after the last job");
      return;
    end
    if (cmd.tag != jobs[index].tag || cmd.fmt != jobs[index].desc.fmt || cmd.dim128 != jobs[index].desc.dim128) begin
      fail_check($sformatf("job %0d: command carries the wrong tag, fmt or dim128", index));
      show_cmd("got", cmd);
    end
    taken_total[index]++;

    if (failed[index]) begin
      after_failure(index, cmd, not_end);
      if (!not_end) finish_job(index, MARK_ABORT);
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
      if (page % 64 == 63 && live_of[index] != 0) begin
        live_blocks--;
        live_of[index]--;
      end
      measuring = 1'b1;
      if (gap_open && $test$plusargs("gaps"))
        $display("job %0d first page %0d gap %0d", index, page, cycle - end_cycle);
      if (gap_open && cycle - end_cycle > max_gap) max_gap = cycle - end_cycle;
      gap_open = 1'b0;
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
      finish_job(index, MARK_END);
      gap_open  = 1'b1;
      end_cycle = cycle;
    end
  endtask

  task automatic finish_job(input int index, input mark_e mark);
    live_blocks -= live_of[index];
    live_of[index] = 0;
    ended[index]   = 1'b1;
    queue_marker(index, mark);
    command_job++;
    checked_jobs++;
    if (command_job == job_count) measuring = 1'b0;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      read_cmd.ready <= 1'b0;
      if (!junk_at_release) begin
        read_cmd.fail     <= 1'b0;
        read_cmd.fail_tag <= '0;
        table_in.valid    <= 1'b0;
        table_in.mark     <= MARK_DATA;
        table_in.tag      <= '0;
        table_in.data     <= '0;
      end
      pace_count <= 0;
      pace_wait  <= 0;
    end else begin
      int index;
      int inject;

      // Commands.
      if (measuring && (pace != 0 || port_pace) && read_cmd.ready && !read_cmd.valid)
        starved_cycles++;
      if (read_cmd.valid && read_cmd.ready) begin
        if (first_take < 0) first_take = cycle;
        port_busy += port_beats(read_cmd.cmd);
        check_command(read_cmd.cmd);
      end

      // Fail notice of this cycle, after its handshake.
      if (read_cmd.fail) take_notice(read_cmd.fail_tag);

      // Next fail notice, once a held job has had its count of commands.
      read_cmd.fail <= 1'b0;
      inject = -1;
      for (index = command_job + 1; index >= command_job; index--) begin
        if (index < job_count && index < offered && !failed[index] && !ended[index]
            && jobs[index].fail_after >= 0 && taken_total[index] >= jobs[index].fail_after)
          inject = index;
      end
      index = command_job;
      if (inject >= 0 && !read_cmd.fail) begin
        read_cmd.fail     <= 1'b1;
        read_cmd.fail_tag <= jobs[inject].tag;
      end else if ($urandom_range(0, 199) == 0) begin
        // A failure of a job that the walker no longer holds must change nothing.
        read_cmd.fail <= 1'b1;
        if (index == 0 || $urandom_range(0, 1) == 0)
          read_cmd.fail_tag <= jobs[(index==0)?0 : index-1].tag + 4'd8;
        else read_cmd.fail_tag <= jobs[index-1].tag;
      end

      // Ready.
      if (port_pace) begin
        if (read_cmd.valid && read_cmd.ready) begin
          read_cmd.ready <= (port_beats(read_cmd.cmd) <= 1);
          pace_wait      <= port_beats(read_cmd.cmd) - 1;
        end else if (!read_cmd.ready) begin
          if (pace_wait <= 1) read_cmd.ready <= 1'b1;
          else pace_wait <= pace_wait - 1;
        end
      end else if (pace != 0) begin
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
    job.valid <= 1'b0;
    offer_at_release = 1'b0;
    junk_at_release  = 1'b0;
    repeat (2) @(posedge clk);
    job_count   = 0;
    command_job = 0;
    last_due    = 0;
    live_blocks = 0;
    measuring   = 1'b0;
    gap_open    = 1'b0;
    port_pace   = 1'b0;
    beats.delete();
    for (int index = 0; index < MaxJobs; index++) begin
      seen[index]           = 0;
      tables_seen[index]    = 0;
      taken_total[index]    = 0;
      failed[index]         = 1'b0;
      ended[index]          = 1'b0;
      fail_presented[index] = 1'b0;
      after_fail[index]     = 0;
      live_of[index]        = 0;
    end
    repeat (4) @(posedge clk);
  endtask

  // Reset ends with job 0 already offered, and with a foreign table beat and
  // a fail notice of a job that does not exist, all in the first cycle.
  task automatic release_with_traffic();
    offer_at_release = 1'b1;
    junk_at_release  = 1'b1;
    job.valid         <= 1'b1;
    job.tag           <= jobs[0].tag;
    job.desc          <= jobs[0].desc;
    table_in.valid    <= 1'b1;
    table_in.mark     <= MARK_DATA;
    table_in.tag      <= jobs[0].tag + 4'd8;
    table_in.data     <= {8{$urandom()}};
    read_cmd.fail     <= 1'b1;
    read_cmd.fail_tag <= jobs[0].tag + 4'd8;
    rst_n             <= 1'b1;
    @(posedge clk);
    offer_at_release = 1'b0;
    junk_at_release  = 1'b0;
  endtask

  task automatic run_scenario(input string name);
    longint start;
    start = cycle;
    if (!rst_n) rst_n <= 1'b1;
    while (command_job < job_count) begin
      @(posedge clk);
      if (cycle - start > Watchdog)
        $fatal(1, "%s: watchdog, %0d of %0d jobs ended", name, command_job, job_count);
    end
    repeat (20) @(posedge clk);
    if (read_cmd.valid) fail_check($sformatf("%s: command after the last RD_END", name));
    $display("%s: %0d jobs, %0d cycles, %0d errors so far", name, job_count, cycle - start, errors);
  endtask

  task automatic clear_measures();
    starved_cycles    = 0;
    ahead_tables      = 0;
    two_job_buffer    = 0;
    deep_buffer       = 0;
    fail_next_started = 0;
    fail_of_next      = 0;
    max_gap           = 0;
    port_busy         = 0;
    first_take        = -1;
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

  // FP8, d = 128, G = 4: the port target case.
  function automatic desc_t target_job(input longint unsigned tok_begin,
                                       input longint unsigned tokens);
    desc_t desc;
    desc        = attention(tok_begin, tok_begin + tokens, 0);
    desc.fmt    = FMT_FP8;
    desc.dim128 = 1'b1;
    desc.heads  = 4'd4;
    return desc;
  endfunction

  task automatic port_paced_bench(input int unsigned latency);
    port_pace         = 1'b1;
    pace              = 0;
    table_latency_min = latency;
    table_latency_max = latency;
    junk_percent      = 0;
    offer_gap_max     = 3;
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    int unsigned random_jobs;
    desc_t desc;
    cycle = 0;
    errors = 0;
    offer_at_release = 1'b0;
    junk_at_release = 1'b0;
    clear_measures();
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
    clear_measures();
    pace              = 16;
    table_latency_min = 200;
    table_latency_max = 200;
    junk_percent      = 0;
    add_job(attention(16 * 60, 16 * 60 + 4096, 0), -1);
    run_scenario("paced");
    if (starved_cycles != 0)
      fail_check($sformatf("paced: reader waited %0d cycles for a page command", starved_cycles));

    // Back-to-back 64-token jobs behind a port-bound reader: the next job's
    // table blocks come back while the current job's pages are read, so its
    // commands follow the RD_END without a table round trip.
    reset_bench();
    clear_measures();
    port_paced_bench(200);
    for (int index = 0; index < 24; index++) begin
      add_job(target_job(
              16 * $urandom_range(0, 200) + (index % 3 == 0 ? 0 : $urandom_range(0, 15)), 64), -1);
    end
    run_scenario("overlap");
    $display("overlap: %0d table blocks one job ahead, largest end-to-page gap %0d cycles",
             ahead_tables, max_gap);
    $display("overlap: port busy %0.1f%% from the first command to the last end",
             100.0 * port_busy / (end_cycle - first_take + 1));
    if (starved_cycles != 0)
      fail_check($sformatf("overlap: reader waited %0d cycles for a command", starved_cycles));
    if (max_gap >= 200)
      fail_check($sformatf("overlap: a job waited %0d cycles after the previous RD_END", max_gap));
    if (ahead_tables == 0) fail_check("overlap: no table block was read ahead of a job's start");

    // Jobs of two table blocks each, one or four pages in either block: the
    // buffer holds the blocks of two jobs.
    reset_bench();
    clear_measures();
    port_paced_bench(200);
    for (int index = 0; index < 16; index++) begin
      add_job(target_job(16 * (64 * $urandom_range(1, 40) - $urandom_range(1, 4)), 16 * 5), -1);
    end
    run_scenario("room");
    $display("room: %0d table blocks requested while the current job held one, %0d as the fourth",
             two_job_buffer, deep_buffer);
    if (two_job_buffer == 0) fail_check("room: the buffer never held two jobs' table blocks");
    if (deep_buffer == 0) fail_check("room: the buffer never held four table blocks");
    if (starved_cycles != 0)
      fail_check($sformatf("room: reader waited %0d cycles for a command", starved_cycles));

    // Failures of the current job after the next one has started, and of the
    // next job while the current one walks.
    reset_bench();
    clear_measures();
    port_paced_bench(120);
    for (int index = 0; index < 60; index++) begin
      int fail_after;
      unique case (index % 4)
        0: fail_after = $urandom_range(3, 5);  // current job, after its first page
        1: fail_after = 1;  // after its first table block, while the previous job walks
        default: fail_after = -1;
      endcase
      add_job(target_job(16 * $urandom_range(0, 300) + $urandom_range(0, 15), $urandom_range(1, 90)
              ), fail_after);
    end
    run_scenario("overlap failures");
    $display(
        "overlap failures: %0d current-job failures with the next job started, %0d next-job failures",
        fail_next_started, fail_of_next);
    if (fail_next_started == 0)
      fail_check("overlap failures: no failure with the next job started");
    if (fail_of_next == 0) fail_check("overlap failures: no failure of the next job");

    // Merges between attention jobs.
    reset_bench();
    clear_measures();
    port_paced_bench(200);
    for (int index = 0; index < 30; index++) begin
      if (index % 3 == 1) add_job(random_desc(OP_MERGE, 0), -1);
      else if (index % 7 == 5) add_job(attention(500, 500, 0), -1);
      else add_job(target_job(16 * $urandom_range(0, 300), 16 * $urandom_range(1, 6)), -1);
    end
    run_scenario("merges between jobs");

    // Reset in the middle of traffic, then a job, a foreign beat and a fail
    // notice in the first cycle after reset.
    for (int round = 0; round < 3; round++) begin
      reset_bench();
      ready_percent     = 80;
      table_latency_min = 5;
      table_latency_max = 150;
      junk_percent      = 10;
      for (int index = 0; index < 40; index++) begin
        add_job(random_desc(op_e'($urandom_range(0, 2)), random_length()), ($urandom_range(0, 4
                ) == 0) ? $urandom_range(1, 8) : -1);
      end
      rst_n <= 1'b1;
      repeat ($urandom_range(100, 3000)) @(posedge clk);
      reset_bench();
      for (int index = 0; index < 20; index++) begin
        add_job(random_desc(op_e'($urandom_range(0, 2)), random_length()), -1);
      end
      release_with_traffic();
      run_scenario($sformatf("reset in traffic %0d", round));
    end

    $display("tb_walker: %0d jobs and %0d commands checked, %0d errors", checked_jobs,
             checked_commands, errors);
    if (errors != 0) $fatal(1, "tb_walker FAILED");
    $display("tb_walker PASSED");
    $finish;
  end

endmodule
