// Unit testbench of the KV read engine against a reordering AXI slave and random consumers.
module tb_kv_reader;
  import rpa_pkg::*;

  localparam int Streams = 5;
  localparam int TableStream = 0;
  localparam int QueryStream = 1;
  localparam int PartialStream = 2;
  localparam int KeyStream = 3;
  localparam int ValueStream = 4;
  localparam int TagCount = 1 << TagWidth;
  localparam int NoCut = 32'h7fff_ffff;
  localparam longint unsigned PageStride = 64'h1000;
  localparam longint unsigned AddrMask = (64'd1 << AddrWidth) - 1;

  // EXPECTED SLOT, ONE PER BURST OR JOB END
  class Slot;
    bit is_end;
    longint unsigned addr;
    int beats;
    int stream;
  endclass

  // EXPECTED STREAM ITEM
  class Item;
    int slot_index;  // slot of the item's last beat
    longint unsigned addr;  // beat address, or page base for a page
    int first;
    int last;
    int beats_per_row;
    int geometry;  // format and head dimension of a page
  endclass

  class Job;
    int index;
    int tag;
    fmt_e fmt;
    bit dim128;
    Slot slots[$];
    Item items[Streams][$];
    int consumed[Streams];
    int markers;
    int cut;
    bit error_planned;
    bit error_delivered;
    bit fail_seen;
    int ar_after_fail;
    bit end_sent;
    function new(int job_index);
      this.index = job_index;
      this.tag = job_index % TagCount;
      this.cut = NoCut;
      this.markers = 0;
      this.ar_after_fail = 0;
      for (int s = 0; s < Streams; s++) begin
        consumed[s] = 0;
      end
    endfunction
    function int expected_items(int stream);
      int count = 0;
      foreach (items[stream][i]) if (items[stream][i].slot_index < cut) count++;
      return count;
    endfunction
  endclass

  // BURST SERVED BY THE SLAVE
  class Burst;
    int id;
    longint unsigned addr;
    int beats;
    int sent;
    longint ready_cycle;
    int error_beat;
    logic [1:0] error_resp;
    Job job;
  endclass

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n;
  longint cycle = 0;
  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  rpa_rdcmd_if read_cmd ();
  rpa_beat_if table_out ();
  rpa_beat_if query_out ();
  rpa_beat_if partial_out ();
  rpa_page_if key_pages ();
  rpa_page_if value_pages ();
  rpa_stage_if key_stage ();
  rpa_stage_if value_stage ();

  logic                arvalid;
  logic                arready;
  logic  [IdWidth-1:0] arid;
  addr_t               araddr;
  logic  [        7:0] arlen;
  logic  [        2:0] arsize;
  logic  [        1:0] arburst;
  logic  [        3:0] arcache;
  logic  [        2:0] arprot;
  logic                rvalid;
  logic                rready;
  logic  [IdWidth-1:0] rid;
  data_t               rdata;
  logic  [        1:0] rresp;
  logic                rlast;

  rpa_kv_reader u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .read_cmd   (read_cmd),
      .arvalid    (arvalid),
      .arready    (arready),
      .arid       (arid),
      .araddr     (araddr),
      .arlen      (arlen),
      .arsize     (arsize),
      .arburst    (arburst),
      .arcache    (arcache),
      .arprot     (arprot),
      .rvalid     (rvalid),
      .rready     (rready),
      .rid        (rid),
      .rdata      (rdata),
      .rresp      (rresp),
      .rlast      (rlast),
      .table_out  (table_out),
      .query_out  (query_out),
      .partial_out(partial_out),
      .key_pages  (key_pages),
      .key_stage  (key_stage),
      .value_pages(value_pages),
      .value_stage(value_stage)
  );

  // TEST STATE
  Job jobs[$];
  int errors = 0;
  int seed;
  int job_count;
  longint watchdog;

  // Knobs of the current phase
  int latency_spread = 64;
  int gap_percent = 10;
  int arready_percent = 80;
  int ready_percent[Streams];
  int page_delay_max = 6;
  int read_gap_percent = 10;
  int cmd_gap_percent = 20;
  int error_job_percent = 20;
  int error_burst_percent = 20;

  // AR matching
  int match_job = 0;
  int match_slot = 0;
  longint slot_seq = 0;

  // Statistics
  int size_changes[Streams];
  int geometry_seen[Streams];
  longint beats_total = 0;
  longint bursts_total = 0;
  longint bursts_done = 0;
  int outstanding_max = 0;
  int pages_checked = 0;
  int aborts_seen = 0;
  int fails_seen = 0;
  int jobs_failed = 0;
  bit measuring = 1'b0;
  longint measure_beats = 0;
  longint measure_first = -1;
  longint measure_last = 0;

  function automatic void report_error(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (errors >= 10) $fatal(1, "too many errors");
  endfunction

  // Every 32-byte beat of memory holds a hash of its address.
  function automatic data_t beat_data(longint unsigned addr);
    data_t data;
    longint unsigned x;
    for (int word = 0; word < 8; word++) begin
      x = ((addr & AddrMask) >> 5) * 64'h9E37_79B9_7F4A_7C15;
      x = x + (longint'(word) + 64'd1) * 64'hBF58_476D_1CE4_E5B9;
      x = x ^ (x >> 31);
      x = x * 64'h94D0_49BB_1331_11EB;
      x = x ^ (x >> 29);
      data[32*word+:32] = x[31:0];
    end
    return data;
  endfunction

  function automatic int row_beats_of(fmt_e fmt, bit dim128);
    return (fmt == FMT_BF16 ? 4 : 2) * (dim128 ? 2 : 1);
  endfunction

  function automatic longint unsigned job_base(int index);
    return ((longint'(index) & 64'd1) << 39) | ((longint'(index) & 64'h7fff) << 24);
  endfunction

  // EXPECTED SLOTS AND ITEMS OF ONE COMMAND
  function automatic void add_slot(Job job, longint unsigned addr, int beats, int stream,
                                   bit is_end);
    Slot slot = new();
    slot.addr   = addr & AddrMask;
    slot.beats  = beats;
    slot.stream = stream;
    slot.is_end = is_end;
    job.slots.push_back(slot);
  endfunction

  function automatic void expect_command(Job job, rd_cmd_t command);
    longint unsigned addr;
    int remaining;
    int beats;
    int stream;
    int beats_per_row;
    int rows_per_burst;
    int first_burst;
    int last_burst;
    Item item;
    case (command.kind)
      RD_TABLE, RD_QUERY, RD_PARTIAL: begin
        stream = (command.kind == RD_TABLE) ? TableStream
            : (command.kind == RD_QUERY) ? QueryStream : PartialStream;
        addr = longint'(command.addr);
        remaining = int'(command.beats);
        while (remaining > 0) begin
          beats = 8 - int'((addr >> 5) & 7);
          if (beats > remaining) beats = remaining;
          add_slot(job, addr, beats, stream, 1'b0);
          for (int b = 0; b < beats; b++) begin
            item = new();
            item.slot_index = job.slots.size() - 1;
            item.addr = (addr + 32 * b) & AddrMask;
            job.items[stream].push_back(item);
          end
          addr += 32 * beats;
          remaining -= beats;
        end
      end
      RD_PAGE: begin
        beats_per_row = row_beats_of(command.fmt, command.dim128);
        rows_per_burst = 8 / beats_per_row;
        first_burst = int'(command.first) / rows_per_burst;
        last_burst = int'(command.last) / rows_per_burst;
        for (int phase = 0; phase < 2; phase++) begin
          addr   = (phase == 0) ? longint'(command.addr) : longint'(command.v_addr);
          stream = (phase == 0) ? KeyStream : ValueStream;
          for (int b = first_burst; b <= last_burst; b++)
          add_slot(job, addr + 256 * b, 8, stream, 1'b0);
          item = new();
          item.slot_index = job.slots.size() - 1;
          item.addr = addr;
          item.first = int'(command.first);
          item.last = int'(command.last);
          item.beats_per_row = beats_per_row;
          item.geometry = 2 * int'(command.fmt) + int'(command.dim128);
          job.items[stream].push_back(item);
        end
      end
      default: begin
        add_slot(job, 0, 0, 0, 1'b1);
        job.end_sent = 1'b1;
      end
    endcase
  endfunction

  // COMMAND LIST OF A RANDOM JOB
  function automatic void plan_commands(Job job, int shape, ref rd_cmd_t commands[$]);
    rd_cmd_t command;
    longint unsigned base = job_base(job.index);
    int heads = $urandom_range(1, 8);
    int dim = job.dim128 ? 128 : 64;
    int pages;
    int records;
    int first;
    int last;
    command = '0;
    command.tag = tag_t'(job.tag);
    command.fmt = job.fmt;
    command.dim128 = job.dim128;
    case (shape)
      0: ;
      1: begin
        command.kind  = RD_QUERY;
        command.addr  = addr_t'(base + 64'h1000 + 128 * $urandom_range(0, 7));
        command.beats = 9'(heads * dim / 16);
        commands.push_back(command);
      end
      2: begin
        records = $urandom_range(1, 3);
        heads   = $urandom_range(1, 4);
        for (int r = 0; r < records; r++) begin
          command.kind  = RD_PARTIAL;
          command.addr  = addr_t'(base + 64'h10000 + 64'h2000 * r);
          command.beats = 9'd2;
          commands.push_back(command);
        end
        for (int r = 0; r < records; r++) begin
          command.kind  = RD_PARTIAL;
          command.addr  = addr_t'(base + 64'h10000 + 64'h2000 * r + 256);
          command.beats = 9'(heads * dim / 8);
          commands.push_back(command);
        end
      end
      default: begin
        pages = (shape == 3) ? 1 : $urandom_range(2, 12);
        command.kind = RD_TABLE;
        command.addr = addr_t'(base + 64'h4000);
        command.beats = 9'd8;
        commands.push_back(command);
        command.kind  = RD_QUERY;
        command.addr  = addr_t'(base + 64'h1000 + 128 * $urandom_range(0, 7));
        command.beats = 9'(heads * dim / 16);
        commands.push_back(command);
        for (int p = 0; p < pages; p++) begin
          if ($urandom_range(0, 99) < 15) begin
            command.kind  = RD_TABLE;
            command.addr  = addr_t'(base + 64'h4000 + 64'd256 * (longint'(p) + 64'd1));
            command.beats = 9'd8;
            commands.push_back(command);
          end
          if ($urandom_range(0, 1) == 0) begin
            first = 0;
            last  = 15;
          end else begin
            first = $urandom_range(0, 15);
            last  = $urandom_range(first, 15);
          end
          command.kind   = RD_PAGE;
          command.addr   = addr_t'(base + 64'h10_0000 + PageStride * $urandom_range(0, 63));
          command.v_addr = addr_t'(base + 64'h20_0000 + PageStride * $urandom_range(0, 63));
          command.beats  = '0;
          command.first  = row_t'(first);
          command.last   = row_t'(last);
          commands.push_back(command);
        end
      end
    endcase
  endfunction

  // COMMAND DRIVER, behaving like the page walker
  // Testbench outputs change at the falling edge and are sampled at the rising edge.
  task automatic send_command(rd_cmd_t command, Job job);
    @(negedge clk);
    while ($urandom_range(
        0, 99
    ) < cmd_gap_percent) begin
      read_cmd.valid = 1'b0;
      @(negedge clk);
    end
    read_cmd.valid = 1'b1;
    read_cmd.cmd   = command;
    do @(posedge clk); while (!read_cmd.ready);
    expect_command(job, command);
  endtask

  function automatic bit tag_free(int index);
    if (index < TagCount) return 1'b1;
    return jobs[index-TagCount].markers == Streams;
  endfunction

  task automatic run_job(Job job, ref rd_cmd_t commands[$]);
    rd_cmd_t command;
    int extra = -1;
    while (!tag_free(job.index)) @(posedge clk);
    foreach (commands[i]) begin
      // After a failure notice the walker ends the job, sometimes a few commands late.
      if (job.fail_seen) begin
        if (extra < 0) extra = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 3) : 0;
        if (extra == 0) break;
        extra--;
      end
      send_command(commands[i], job);
    end
    command = '0;
    command.kind = RD_END;
    command.tag = tag_t'(job.tag);
    command.fmt = job.fmt;
    command.dim128 = job.dim128;
    send_command(command, job);
    @(negedge clk);
    read_cmd.valid = 1'b0;
  endtask

  task automatic wait_jobs_done();
    foreach (jobs[i]) while (jobs[i].markers != Streams) @(posedge clk);
  endtask

  // AXI SLAVE: AR
  Burst id_queue[NumIds][$];

  function automatic void match_ar(Burst burst);
    Job  job;
    Slot slot;
    forever begin
      if (match_job >= jobs.size()) begin
        report_error($sformatf("AR addr %h with no command left", burst.addr));
        return;
      end
      job = jobs[match_job];
      if (match_slot >= job.slots.size()) begin
        report_error($sformatf("AR addr %h beyond the commands of job %0d", burst.addr, job.index));
        return;
      end
      slot = job.slots[match_slot];
      if (slot.is_end) begin
        slot_seq++;
        match_job++;
        match_slot = 0;
        continue;
      end
      if (slot.addr == burst.addr && slot.beats == burst.beats) begin
        if (burst.id != int'(slot_seq % longint'(NumIds))) begin
          report_error($sformatf(
                       "AR addr %h id %0d, slot order gives %0d",
                       burst.addr,
                       burst.id,
                       slot_seq % longint'(NumIds)
                       ));
        end
        burst.job = job;
        if (job.fail_seen) begin
          job.ar_after_fail++;
          if (job.ar_after_fail > 2)
            report_error($sformatf("job %0d issues after its failure", job.index));
        end
        if (job.error_planned && $urandom_range(0, 99) < error_burst_percent) begin
          burst.error_beat = $urandom_range(0, burst.beats - 1);
          burst.error_resp = ($urandom_range(0, 1) == 0) ? 2'b10 : 2'b11;
          if (match_slot < job.cut) job.cut = match_slot;
        end
        slot_seq++;
        match_slot++;
        return;
      end
      // Bursts of a failed job may be skipped once the failure has been reported.
      if (job.fail_seen && job.cut != NoCut) begin
        match_slot++;
        continue;
      end
      report_error($sformatf(
                   "AR addr %h len %0d, expected addr %h len %0d (job %0d)",
                   burst.addr,
                   burst.beats,
                   slot.addr,
                   slot.beats,
                   job.index
                   ));
      return;
    end
  endfunction

  always @(posedge clk) begin
    Burst burst;
    if (!rst_n) begin
      arready <= 1'b0;
    end else begin
      if (arvalid && arready) begin
        burst = new();
        burst.id = int'(arid);
        burst.addr = longint'(araddr);
        burst.beats = int'(arlen) + 1;
        burst.sent = 0;
        burst.ready_cycle = cycle + 200 + longint'($urandom_range(0, latency_spread));
        burst.error_beat = -1;
        burst.error_resp = 2'b00;
        if (arsize != 3'd5 || arburst != 2'b01 || arcache != 4'b0011 || arprot != 3'b000) begin
          report_error("AR fixed fields");
        end
        match_ar(burst);
        id_queue[burst.id].push_back(burst);
        bursts_total++;
        if (bursts_total - bursts_done > longint'(outstanding_max)) begin
          outstanding_max = int'(bursts_total - bursts_done);
        end
        if (measuring && measure_first < 0) measure_first = cycle;
      end
      arready <= ($urandom_range(0, 99) < arready_percent);
    end
  end

  // AXI SLAVE: R
  always @(posedge clk) begin
    int   eligible[$];
    int   id;
    Burst burst;
    if (!rst_n) begin
      rvalid <= 1'b0;
    end else begin
      if (rvalid && rready) begin
        beats_total++;
        if (measuring) begin
          measure_beats++;
          measure_last = cycle;
        end
      end
      if (!(rvalid && !rready)) begin
        eligible.delete();
        for (int i = 0; i < NumIds; i++) begin
          if (id_queue[i].size() != 0 && id_queue[i][0].ready_cycle <= cycle) eligible.push_back(i);
        end
        if (eligible.size() == 0 || $urandom_range(0, 99) < gap_percent) begin
          rvalid <= 1'b0;
        end else begin
          id = eligible[$urandom_range(0, eligible.size()-1)];
          burst = id_queue[id][0];
          rvalid <= 1'b1;
          rid <= IdWidth'(id);
          rdata <= beat_data(burst.addr + 32 * burst.sent);
          rresp <= (burst.sent == burst.error_beat) ? burst.error_resp : 2'b00;
          rlast <= (burst.sent == burst.beats - 1);
          if (burst.sent == burst.error_beat && burst.job != null) burst.job.error_delivered = 1'b1;
          burst.sent++;
          if (burst.sent == burst.beats) begin
            void'(id_queue[id].pop_front());
            bursts_done++;
          end
        end
      end
    end
  end

  // FAILURE NOTICE
  function automatic Job job_of_tag(int tag);
    foreach (jobs[i]) if (jobs[i].tag == tag && jobs[i].markers != Streams) return jobs[i];
    return null;
  endfunction

  always @(posedge clk) begin
    Job job;
    if (rst_n && read_cmd.fail) begin
      job = job_of_tag(int'(read_cmd.fail_tag));
      fails_seen++;
      if (job == null)
        report_error($sformatf("fail for tag %0d with no open job", read_cmd.fail_tag));
      else if (!job.error_delivered)
        report_error($sformatf("fail for job %0d before any error", job.index));
      else if (job.fail_seen) report_error($sformatf("second fail for job %0d", job.index));
      else job.fail_seen = 1'b1;
    end
  end

  // STREAM CHECKS
  int stream_job[Streams];

  function automatic Job stream_current(int stream);
    if (stream_job[stream] >= jobs.size()) return null;
    return jobs[stream_job[stream]];
  endfunction

  function automatic void take_marker(int stream, mark_e mark, tag_t tag);
    Job job = stream_current(stream);
    mark_e expected;
    if (job == null || !job.end_sent) begin
      report_error($sformatf("stream %0d marker with no ended job", stream));
      return;
    end
    expected = (job.cut != NoCut) ? MARK_ABORT : MARK_END;
    if (int'(tag) != job.tag)
      report_error($sformatf("stream %0d marker tag %0d, job %0d", stream, tag, job.index));
    if (mark != expected)
      report_error(
          $sformatf(
          "stream %0d job %0d mark %s, expected %s", stream, job.index, mark.name(), expected.name()
          ));
    if (job.consumed[stream] != job.expected_items(stream)) begin
      report_error($sformatf(
                   "stream %0d job %0d marker after %0d of %0d items",
                   stream,
                   job.index,
                   job.consumed[stream],
                   job.expected_items(
                       stream
                   )
                   ));
    end
    if (mark == MARK_ABORT) aborts_seen++;
    job.markers++;
    stream_job[stream]++;
  endfunction

  function automatic Item next_item(int stream, tag_t tag);
    Job  job = stream_current(stream);
    Item item;
    if (job == null) begin
      report_error($sformatf("stream %0d item with no job", stream));
      return null;
    end
    if (int'(tag) != job.tag)
      report_error($sformatf("stream %0d item tag %0d, job %0d", stream, tag, job.index));
    if (job.consumed[stream] >= job.items[stream].size()) begin
      report_error($sformatf("stream %0d job %0d extra item", stream, job.index));
      return null;
    end
    item = job.items[stream][job.consumed[stream]];
    if (item.slot_index >= job.cut) begin
      report_error($sformatf(
                   "stream %0d job %0d item released after the failed burst", stream, job.index));
    end
    return item;
  endfunction

  task automatic consume_beats(int stream, virtual rpa_beat_if beats);
    Item item;
    Job  job;
    forever begin
      @(posedge clk);
      if (rst_n && beats.valid && beats.ready) begin
        if (beats.mark == MARK_DATA) begin
          item = next_item(stream, beats.tag);
          if (item != null && beats.data !== beat_data(item.addr)) begin
            report_error($sformatf("stream %0d beat of %h wrong data", stream, item.addr));
          end
          job = stream_current(stream);
          if (job != null) job.consumed[stream]++;
        end else begin
          take_marker(stream, beats.mark, beats.tag);
        end
      end
      @(negedge clk);
      beats.ready = ($urandom_range(0, 99) < ready_percent[stream]);
    end
  endtask

  // 64-bit word of a page at a byte offset that is a multiple of 8.
  function automatic logic [63:0] page_word(longint unsigned page_addr, int byte_offset);
    int beat_start = byte_offset - byte_offset % 32;
    data_t beat = beat_data(page_addr + longint'(beat_start));
    return beat[8*(byte_offset%32)+:64];
  endfunction

  // Staging reads of one page: every staged byte, placed by the layout of its ring. K byte o is
  // in row o / 128, macro (o / 8) mod 16; V chunk c of token t in row c, macro (t + c) mod 16.
  typedef struct {
    int row;
    logic [StageMacros-1:0] mask;
    logic [StageReadWidth-1:0] data;
  } stage_read_t;

  function automatic void plan_stage_reads(Item item, int slot, bit skewed,
                                           ref stage_read_t reads[$]);
    int row_bytes = 32 * item.beats_per_row;
    int slot_rows = StageRows / (256 / (16 * item.beats_per_row));
    int burst_rows = 8 / item.beats_per_row;
    int first_byte = 256 * (item.first / burst_rows);
    int end_byte = 256 * (item.last / burst_rows + 1);
    int row;
    int macro;
    int token;
    int chunk;
    logic [StageMacros-1:0] masks[StageRows];
    logic [StageReadWidth-1:0] words[StageRows];
    for (int r = 0; r < StageRows; r++) begin
      masks[r] = '0;
      words[r] = '0;
    end
    for (int o = first_byte; o < end_byte; o += 8) begin
      if (skewed) begin
        token = o / row_bytes;
        chunk = (o % row_bytes) / 8;
        row   = slot * slot_rows + chunk;
        macro = (token + chunk) % StageMacros;
      end else begin
        row   = slot * slot_rows + o / 128;
        macro = (o / 8) % StageMacros;
      end
      if (row / slot_rows != slot || masks[row][macro])
        report_error($sformatf("testbench places byte %0d at row %0d of slot %0d", o, row, slot));
      masks[row][macro] = 1'b1;
      words[row][64*macro+:64] = page_word(item.addr, o);
    end
    // Rows of the slot that hold no staged byte are read too, as a consumer may.
    reads.delete();
    for (int r = slot * slot_rows; r < (slot + 1) * slot_rows; r++) begin
      stage_read_t read;
      read.row  = r;
      read.mask = masks[r];
      read.data = words[r];
      reads.push_back(read);
    end
    reads.shuffle();
  endfunction

  function automatic void check_stage_read(int stream, Item item, stage_read_t read,
                                           logic [StageReadWidth-1:0] read_data);
    for (int macro = 0; macro < StageMacros; macro++) begin
      if (read.mask[macro] && read_data[64*macro+:64] !== read.data[64*macro+:64]) begin
        report_error($sformatf(
                     "stream %0d page %h row %0d macro %0d: %h, expected %h",
                     stream,
                     item.addr,
                     read.row,
                     macro,
                     read_data[64*macro+:64],
                     read.data[64*macro+:64]
                     ));
      end
    end
  endfunction

  // A consumer retires the item after its last read, in the same cycle, or in the cycle before.
  task automatic consume_pages(int stream, virtual rpa_page_if pages, virtual rpa_stage_if stage,
                               bit skewed);
    Item item;
    Job job;
    int ring_slots;
    int retire;
    bit retired;
    bit pending;
    stage_read_t reads[$];
    stage_read_t read;
    stage_read_t last_read;
    forever begin
      @(posedge clk);
      if (!(rst_n && pages.valid)) continue;
      repeat ($urandom_range(0, page_delay_max)) @(posedge clk);
      retired = 1'b0;
      if (pages.mark == MARK_DATA) begin
        item = next_item(stream, pages.tag);
        if (item != null) begin
          ring_slots = 256 / (16 * item.beats_per_row);
          if (int'(pages.first) != item.first || int'(pages.last) != item.last) begin
            report_error($sformatf(
                         "stream %0d page rows %0d..%0d, expected %0d..%0d",
                         stream,
                         pages.first,
                         pages.last,
                         item.first,
                         item.last
                         ));
          end
          if (int'(pages.slot) >= ring_slots) begin
            report_error($sformatf("stream %0d slot %0d of %0d", stream, pages.slot, ring_slots));
          end
          if (geometry_seen[stream] >= 0 && geometry_seen[stream] != item.geometry)
            size_changes[stream]++;
          geometry_seen[stream] = item.geometry;
          plan_stage_reads(item, int'(pages.slot), skewed, reads);
          retire  = $urandom_range(0, 2);
          pending = 1'b0;
          while (reads.size() != 0) begin
            @(negedge clk);
            pages.ready = 1'b0;
            if (pending) check_stage_read(stream, item, last_read, stage.rdata);
            pending = 1'b0;
            if (!retired && $urandom_range(0, 99) < read_gap_percent) begin
              stage.ren  = 1'b0;
              stage.addr = StageRowWidth'($urandom());
              continue;
            end
            read = reads.pop_front();
            stage.ren = 1'b1;
            stage.addr = StageRowWidth'(read.row);
            last_read = read;
            pending = 1'b1;
            if ((retire == 1 && reads.size() == 0) || (retire == 2 && reads.size() == 1)) begin
              pages.ready = 1'b1;
              retired = 1'b1;
            end
          end
          @(negedge clk);
          pages.ready = 1'b0;
          if (pending) check_stage_read(stream, item, last_read, stage.rdata);
          stage.ren  = 1'b0;
          stage.addr = StageRowWidth'($urandom());
          pages_checked++;
        end
        if (!retired) repeat ($urandom_range(0, page_delay_max)) @(posedge clk);
        job = stream_current(stream);
        if (job != null) job.consumed[stream]++;
      end else begin
        take_marker(stream, pages.mark, pages.tag);
      end
      if (!retired) begin
        @(negedge clk);
        pages.ready = 1'b1;
        @(posedge clk);
      end
      @(negedge clk);
      pages.ready = 1'b0;
    end
  endtask

  // PHASES
  task automatic random_jobs(int count);
    Job job;
    rd_cmd_t commands[$];
    int shape;
    for (int n = 0; n < count; n++) begin
      job = new(jobs.size());
      job.fmt = ($urandom_range(0, 1) == 0) ? FMT_FP8 : FMT_BF16;
      job.dim128 = ($urandom_range(0, 1) == 1);
      job.error_planned = ($urandom_range(0, 99) < error_job_percent);
      shape = $urandom_range(0, 9);
      commands.delete();
      plan_commands(job, shape < 1 ? 0 : shape < 2 ? 1 : shape < 4 ? 2 : shape < 5 ? 3 : 4,
                    commands);
      jobs.push_back(job);
      run_job(job, commands);
    end
  endtask

  // Jobs that walk through the four page geometries while the page consumers lag behind.
  task automatic size_change_jobs(int count);
    Job job;
    rd_cmd_t commands[$];
    for (int n = 0; n < count; n++) begin
      job = new(jobs.size());
      job.fmt = (n % 2 == 0) ? FMT_FP8 : FMT_BF16;
      job.dim128 = ((n / 2) % 2 == 1);
      job.error_planned = 1'b0;
      commands.delete();
      plan_commands(job, 4, commands);
      jobs.push_back(job);
      run_job(job, commands);
    end
  endtask

  task automatic streaming_job(int pages);
    Job job;
    rd_cmd_t commands[$];
    rd_cmd_t command;
    longint unsigned base;
    job = new(jobs.size());
    base = job_base(job.index);
    job.fmt = FMT_FP8;
    job.dim128 = 1'b1;
    job.error_planned = 1'b0;
    command = '0;
    command.tag = tag_t'(job.tag);
    command.fmt = FMT_FP8;
    command.dim128 = 1'b1;
    command.kind = RD_QUERY;
    command.addr = addr_t'(base + 64'h1000);
    command.beats = 9'd8;
    commands.push_back(command);
    for (int p = 0; p < pages; p++) begin
      command.kind   = RD_PAGE;
      command.addr   = addr_t'(base + 64'h10_0000 + PageStride * (longint'(p) % 64'd64));
      command.v_addr = addr_t'(base + 64'h20_0000 + PageStride * ((p * 7) % 64));
      command.beats  = '0;
      command.first  = '0;
      command.last   = 4'd15;
      commands.push_back(command);
    end
    jobs.push_back(job);
    run_job(job, commands);
  endtask

  initial begin
    real utilization;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("jobs=%d", job_count)) job_count = 120;
    void'($urandom(seed));
    for (int s = 0; s < Streams; s++) begin
      ready_percent[s] = $urandom_range(30, 95);
      geometry_seen[s] = -1;
      size_changes[s] = 0;
      stream_job[s] = 0;
    end
    page_delay_max = $urandom_range(2, 40);
    read_gap_percent = $urandom_range(0, 30);
    read_cmd.valid = 1'b0;
    read_cmd.cmd = '0;
    key_stage.ren = 1'b0;
    key_stage.addr = '0;
    value_stage.ren = 1'b0;
    value_stage.addr = '0;
    key_pages.ready = 1'b0;
    value_pages.ready = 1'b0;
    rst_n = 1'b0;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;

    fork
      consume_beats(TableStream, table_out);
      consume_beats(QueryStream, query_out);
      consume_beats(PartialStream, partial_out);
      consume_pages(KeyStream, key_pages, key_stage, 1'b0);
      consume_pages(ValueStream, value_pages, value_stage, 1'b1);
    join_none

    // Random jobs with errors, reordering and backpressure
    random_jobs(job_count);
    wait_jobs_done();
    $display(
        "random phase: %0d jobs, %0d bursts, %0d beats, %0d pages, %0d aborts, max outstanding %0d",
        jobs.size(), bursts_total, beats_total, pages_checked, aborts_seen, outstanding_max);

    // Geometry changes behind slow page consumers
    page_delay_max = 60;
    error_job_percent = 0;
    size_changes[KeyStream] = 0;
    size_changes[ValueStream] = 0;
    size_change_jobs(12);
    wait_jobs_done();
    $display("geometry phase: %0d K and %0d V geometry changes", size_changes[KeyStream],
             size_changes[ValueStream]);
    if (size_changes[KeyStream] < 11 || size_changes[ValueStream] < 11)
      report_error("too few page geometry changes");

    // Long FP8 d=128 page stream, free consumers, 200-cycle memory
    latency_spread = 0;
    gap_percent = 0;
    arready_percent = 100;
    page_delay_max = 0;
    read_gap_percent = 0;
    cmd_gap_percent = 0;
    error_job_percent = 0;
    for (int s = 0; s < Streams; s++) ready_percent[s] = 100;
    repeat (4) @(posedge clk);
    outstanding_max = 0;
    measuring = 1'b1;
    streaming_job(160);
    wait_jobs_done();
    measuring   = 1'b0;
    utilization = real'(measure_beats) / real'(measure_last - measure_first + 1);
    $display("streaming phase: %0d R beats in %0d cycles, R utilization %0.3f, max outstanding %0d",
             measure_beats, measure_last - measure_first + 1, utilization, outstanding_max);
    if (outstanding_max != RobSlots)
      report_error($sformatf("only %0d bursts outstanding", outstanding_max));
    if (utilization < 0.95) report_error("R channel utilization below 0.95");

    // Final accounting
    foreach (jobs[i]) begin
      if (jobs[i].cut != NoCut) jobs_failed++;
      if ((jobs[i].cut != NoCut) != jobs[i].fail_seen) begin
        report_error(
            $sformatf(
            "job %0d failure notice %0d, failed %0d", i, jobs[i].fail_seen, jobs[i].cut != NoCut));
      end
    end
    if (fails_seen != jobs_failed) report_error("failure notices do not match failed jobs");
    if (jobs_failed == 0 && job_count > 20) report_error("no job failed, abort path not covered");
    $display("jobs %0d, failed %0d, aborts %0d, errors %0d", jobs.size(), jobs_failed, aborts_seen,
             errors);
    if (errors != 0) $fatal(1, "FAIL");
    $display("PASS seed %0d", seed);
    $finish;
  end

  // WATCHDOG
  initial begin
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 400000;
    forever begin
      @(posedge clk);
      if (cycle > watchdog) $fatal(1, "watchdog expired at cycle %0d", cycle);
    end
  end

endmodule
