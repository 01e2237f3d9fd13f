// Unit testbench of the command front end with stub read and compute sides.
module tb_frontend;
  import rpa_pkg::*;

  import "DPI-C" function int tb_descriptor_ok(
    input int unsigned cfg,
    input int unsigned tok_begin,
    input int unsigned tok_end,
    input int unsigned win_begin,
    input longint unsigned bt_addr,
    input longint unsigned k_base,
    input longint unsigned v_base,
    input int unsigned page_stride,
    input longint unsigned q_addr,
    input longint unsigned out_addr,
    input longint unsigned part_addr,
    input int unsigned part_count,
    input int unsigned part_stride
  );
  import "DPI-C" function int tb_header_count();
  import "DPI-C" function string tb_header_name(input int index);
  import "DPI-C" function int unsigned tb_header_value(input int index);

  localparam int Watchdog = 400_000;

  // REGISTER MAP
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrQueue = 12'h004;
  localparam logic [11:0] AddrDoorbell = 12'h008;
  localparam logic [11:0] AddrRetire = 12'h00C;
  localparam logic [11:0] AddrIrqStatus = 12'h010;
  localparam logic [11:0] AddrIrqEnable = 12'h014;
  localparam logic [11:0] AddrRefused = 12'h018;
  localparam logic [11:0] AddrCntCycles = 12'h020;
  localparam logic [11:0] AddrCntRbeats = 12'h024;
  localparam logic [11:0] AddrCntScore = 12'h028;
  localparam logic [11:0] AddrCntClear = 12'h02C;
  localparam logic [11:0] AddrStaging = 12'h040;
  localparam logic [11:0] AddrJobStatus = 12'h100;
  localparam int StagingWords = 21;
  localparam logic [11:0] Unmapped[10] = '{
      12'h01C,
      12'h030,
      12'h034,
      12'h038,
      12'h03C,
      12'h094,
      12'h0FC,
      12'h140,
      12'h800,
      12'hFFC
  };

  localparam int WordCfg = 0;
  localparam int WordTokBegin = 1;
  localparam int WordTokEnd = 2;
  localparam int WordWinBegin = 3;
  localparam int WordBtLo = 4;
  localparam int WordBtHi = 5;
  localparam int WordKLo = 6;
  localparam int WordKHi = 7;
  localparam int WordVLo = 8;
  localparam int WordVHi = 9;
  localparam int WordStride = 10;
  localparam int WordKScale = 11;
  localparam int WordVScale = 12;
  localparam int WordQLo = 13;
  localparam int WordQHi = 14;
  localparam int WordOutLo = 15;
  localparam int WordOutHi = 16;
  localparam int WordPartLo = 17;
  localparam int WordPartHi = 18;
  localparam int WordPartCount = 19;
  localparam int WordPartStride = 20;

  function automatic logic [31:0] staging_mask(input int word);
    unique case (word)
      WordCfg: return 32'h010F_FF33;
      WordBtHi, WordKHi, WordVHi, WordQHi, WordOutHi, WordPartHi: return 32'h0000_00FF;
      WordPartCount: return 32'h0000_001F;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  // CLOCK, RESET AND DUT
  logic        clk;
  logic        rst_n;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        perf_r_beat;
  logic        perf_score;
  logic        irq;

  rpa_job_if read_job ();
  rpa_cjob_if compute_job ();

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  rpa_cmd_frontend dut (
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
      .perf_r_beat(perf_r_beat),
      .perf_score (perf_score),
      .irq        (irq)
  );

  // RESULTS
  int     errors;
  int     accesses;
  int     jobs_read;
  int     jobs_computed;
  longint cycle;

  function automatic void fail_check(input string what);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  // MODEL
  typedef struct {
    bit    occupied;
    bit    bad;
    bit    merge;
    bit    irq_en;
    bit    done;
    bit    taken;
    err_e  err;
    bit    nan;
    desc_t desc;
    err_e  plan_err;
    bit    plan_nan;
  } entry_t;

  entry_t entries[QueueDepth];
  int head;
  int tail;
  int count;
  tag_t read_expect[$];
  logic [31:0] staging[StagingWords];
  logic [1:0] irq_status;
  logic [1:0] irq_enable;
  logic [31:0] refused;
  logic [31:0] cnt_cycles;
  logic [31:0] cnt_rbeats;
  logic [31:0] cnt_score;
  int outstanding;  // taken by the read side, not done

  // STUB KNOBS
  int unsigned read_ready_percent;
  bit hold_done;
  int unsigned done_delay_max;
  int unsigned error_percent;
  int unsigned perf_percent;
  bit done_at_access;  // pulse done in the first access cycle of the next write

  function automatic entry_t empty_entry();
    entry_t entry;
    entry.occupied = 1'b0;
    entry.bad      = 1'b0;
    entry.merge    = 1'b0;
    entry.irq_en   = 1'b0;
    entry.done     = 1'b0;
    entry.taken    = 1'b0;
    entry.err      = ERR_NONE;
    entry.nan      = 1'b0;
    entry.desc     = '0;
    entry.plan_err = ERR_NONE;
    entry.plan_nan = 1'b0;
    return entry;
  endfunction

  task automatic clear_model();
    foreach (entries[index]) entries[index] = empty_entry();
    head        = 0;
    tail        = 0;
    count       = 0;
    outstanding = 0;
    read_expect.delete();
    foreach (staging[index]) staging[index] = '0;
    irq_status = '0;
    irq_enable = '0;
    refused    = '0;
    cnt_cycles = '0;
    cnt_rbeats = '0;
    cnt_score  = '0;
  endtask

  function automatic longint unsigned addr_of(input int low_word);
    return {staging[low_word+1][7:0], staging[low_word]};
  endfunction

  function automatic desc_t staged_desc();
    desc_t desc;
    desc             = '0;
    desc.op          = op_e'(staging[WordCfg][1:0]);
    desc.fmt         = fmt_e'(staging[WordCfg][5:4]);
    desc.dim128      = (staging[WordCfg][15:8] == 8'd128);
    desc.heads       = staging[WordCfg][19:16];
    desc.irq_en      = staging[WordCfg][24];
    desc.tok_begin   = staging[WordTokBegin];
    desc.tok_end     = staging[WordTokEnd];
    desc.win_begin   = staging[WordWinBegin];
    desc.bt_addr     = addr_t'(addr_of(WordBtLo));
    desc.k_base      = addr_t'(addr_of(WordKLo));
    desc.v_base      = addr_t'(addr_of(WordVLo));
    desc.page_stride = staging[WordStride];
    desc.k_scale     = staging[WordKScale];
    desc.v_scale     = staging[WordVScale];
    desc.q_addr      = addr_t'(addr_of(WordQLo));
    desc.out_addr    = addr_t'(addr_of(WordOutLo));
    desc.part_addr   = addr_t'(addr_of(WordPartLo));
    desc.part_count  = staging[WordPartCount][4:0];
    desc.part_stride = staging[WordPartStride];
    return desc;
  endfunction

  function automatic bit staged_ok();
    return tb_descriptor_ok(
        staging[WordCfg],
        staging[WordTokBegin],
        staging[WordTokEnd],
        staging[WordWinBegin],
        addr_of(
            WordBtLo
        ),
        addr_of(
            WordKLo
        ),
        addr_of(
            WordVLo
        ),
        staging[WordStride],
        addr_of(
            WordQLo
        ),
        addr_of(
            WordOutLo
        ),
        addr_of(
            WordPartLo
        ),
        staging[WordPartCount],
        staging[WordPartStride]
    ) != 0;
  endfunction

  function automatic int oldest_not_done();
    for (int step = 0; step < count; step++) begin
      int index;
      index = (head + step) % QueueDepth;
      if (!entries[index].done) return index;
    end
    return -1;
  endfunction

  function automatic bit earlier_done(input int tag);
    for (int index = head; index != tag; index = (index + 1) % QueueDepth) begin
      if (!entries[index].done) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Register value seen by a read in the current cycle.
  function automatic logic [31:0] read_value(input logic [11:0] addr, output bit mapped);
    logic [9:0] word;
    word   = addr[11:2];
    mapped = 1'b1;
    if (word >= AddrJobStatus[11:2] && word < AddrJobStatus[11:2] + QueueDepth) begin
      int index;
      logic [31:0] value;
      index = word - AddrJobStatus[11:2];
      value = '0;
      if (entries[index].occupied) begin
        if (entries[index].done) begin
          value[1:0] = JOB_DONE;
          value[5:4] = entries[index].err;
          value[8]   = entries[index].nan;
        end else if (compute_job.active && compute_job.tag == tag_t'(index)) begin
          value[1:0] = JOB_RUNNING;
        end else begin
          value[1:0] = JOB_QUEUED;
        end
      end
      return value;
    end
    if (word >= AddrStaging[11:2] && word < AddrStaging[11:2] + StagingWords)
      return staging[word-AddrStaging[11:2]];
    unique case ({
      word, 2'b00
    })
      AddrId: return 32'h5250_4131;
      AddrQueue:
      return {7'd0, count == QueueDepth, 4'd0, 4'(tail), 4'd0, 4'(head), 3'd0, 5'(count)};
      AddrDoorbell, AddrRetire, AddrCntClear: return '0;
      AddrIrqStatus: return {30'd0, irq_status};
      AddrIrqEnable: return {30'd0, irq_enable};
      AddrRefused: return refused;
      AddrCntCycles: return cnt_cycles;
      AddrCntRbeats: return cnt_rbeats;
      AddrCntScore: return cnt_score;
      default: begin
        mapped = 1'b0;
        return '0;
      end
    endcase
  endfunction

  function automatic bit is_writable(input logic [11:0] addr);
    logic [9:0] word;
    word = addr[11:2];
    if (word >= AddrStaging[11:2] && word < AddrStaging[11:2] + StagingWords) return 1'b1;
    return {word, 2'b00} inside {AddrDoorbell, AddrRetire, AddrIrqStatus, AddrIrqEnable, AddrCntClear};
  endfunction

  // APB MASTER
  bit          first_access;  // the current cycle is the first of an access phase
  logic [31:0] expect_rdata;
  bit          expect_err;
  bit          expect_valid;

  // One process drives the bus; tasks hand it requests and wait for the response.
  bit          request;
  bit          request_write;
  logic [11:0] request_addr;
  logic [31:0] request_data;
  logic [ 3:0] request_strb;
  bit          response;
  bit          response_aborted;
  logic [31:0] response_rdata;
  int          access_cycles;
  int          gap;  // idle cycles before the next setup phase
  bit          release_access;

  function automatic void check_response(input int cycles);
    accesses++;
    if (cycles < 2) fail_check("APB access completed in the first access cycle");
    if (!expect_valid) fail_check("no expected response was recorded");
    if (pslverr !== expect_err)
      fail_check($sformatf(
                 "addr %h write %0d: pslverr %0d, expected %0d", paddr, pwrite, pslverr, expect_err
                 ));
    if (!pwrite && prdata !== expect_rdata)
      fail_check($sformatf("addr %h: read %h, expected %h", paddr, prdata, expect_rdata));
    if (!pwrite && pslverr && prdata !== '0) fail_check("refused read returned nonzero data");
  endfunction

  always @(posedge clk) begin
    first_access <= 1'b0;
    if (!rst_n) begin
      psel    <= 1'b0;
      penable <= 1'b0;
      gap = 0;
      if (psel || (request && !release_access)) begin
        request          = 1'b0;
        response_aborted = 1'b1;
        response         = 1'b1;
      end
      if (release_access && request) begin
        // Reset is released here so that the setup phase is the first cycle after it.
        rst_n <= 1'b1;
        release_access = 1'b0;
        request = 1'b0;
        psel   <= 1'b1;
        pwrite <= request_write;
        paddr  <= request_addr;
        pwdata <= request_data;
        pstrb  <= request_strb;
        pprot  <= 3'($urandom());
      end
    end else if (psel && penable) begin
      access_cycles++;
      if (pready) begin
        response_rdata = prdata;
        response       = 1'b1;
        psel    <= 1'b0;
        penable <= 1'b0;
        check_response(access_cycles);
        gap = ($urandom_range(0, 2) == 0) ? $urandom_range(1, 3) : 0;
      end
    end else if (psel) begin
      penable      <= 1'b1;
      first_access <= 1'b1;
      access_cycles = 0;
    end else if (gap > 0) begin
      gap--;
    end else if (request) begin
      request = 1'b0;
      psel    <= 1'b1;
      penable <= 1'b0;
      pwrite  <= request_write;
      paddr   <= request_addr;
      pwdata  <= request_write ? request_data : $urandom();
      pstrb   <= request_write ? request_strb : 4'($urandom());
      pprot   <= 3'($urandom());
    end
  end

  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit aborted);
    int waited;
    request_write    = write;
    request_addr     = addr;
    request_data     = data;
    request_strb     = strb;
    response         = 1'b0;
    response_aborted = 1'b0;
    request          = 1'b1;
    waited           = 0;
    while (!response) begin
      @(posedge clk);
      if (++waited > 60) $fatal(1, "APB access never completed: addr %h write %0d", addr, write);
    end
    rdata   = response_rdata;
    aborted = response_aborted;
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit aborted;
    apb(1'b1, addr, data, 4'hF, rdata, aborted);
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] data);
    bit aborted;
    apb(1'b0, addr, '0, 4'h0, data, aborted);
  endtask

  task automatic write_strobe(input logic [11:0] addr, input logic [31:0] data,
                              input logic [3:0] strb);
    logic [31:0] rdata;
    bit aborted;
    apb(1'b1, addr, data, strb, rdata, aborted);
  endtask

  task automatic expect_read(input logic [11:0] addr, input logic [31:0] value, input string what);
    logic [31:0] data;
    read_reg(addr, data);
    if (data !== value) fail_check($sformatf("%s: read %h, expected %h", what, data, value));
  endtask

  // SCOREBOARD
  // Every check and model update runs here, once a clock edge, in the order
  // that the registers see them: the response of an access is taken from the
  // model before the events of the same edge are applied.
  int     done_wait;
  bit     active_seen;
  longint hold_since;
  tag_t   active_tag;
  desc_t  active_desc;
  int     active_cycles;  // cycles of the longest compute job checked for stable fields
  int     reset_cycles;

  task automatic complete(input int index, input err_e err, input bit nan,
                          inout logic [1:0] irq_set);
    entries[index].done = 1'b1;
    entries[index].err  = err;
    entries[index].nan  = nan;
    if (entries[index].irq_en) irq_set |= (err == ERR_NONE) ? 2'b01 : 2'b10;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_model();
      read_job.ready       <= 1'b0;
      compute_job.done     <= 1'b0;
      compute_job.done_err <= ERR_NONE;
      compute_job.done_nan <= 1'b0;
      perf_r_beat          <= 1'b0;
      perf_score           <= 1'b0;
      active_seen = 1'b0;
      done_wait   = 0;
      if (pready !== 1'b0) fail_check("pready high during reset");
      if (irq !== 1'b0) fail_check("irq high during reset");
      // Both links are reset state from the second reset cycle on.
      if (reset_cycles > 0 && (read_job.valid !== 1'b0 || compute_job.active !== 1'b0))
        fail_check("job link offered during reset");
      reset_cycles++;
    end else begin
      logic [1:0] irq_set;
      logic [1:0] irq_clear;
      bit         clear_counters;
      bit         retire_ok;
      int         oldest;
      reset_cycles   = 0;
      irq_set        = '0;
      irq_clear      = '0;
      clear_counters = 1'b0;
      retire_ok      = (count != 0) && entries[head].done;

      // Interrupt line of this cycle.
      if (irq !== |(irq_status & irq_enable))
        fail_check("irq differs from IRQ_STATUS & IRQ_ENABLE");

      // Response of an access in its first access cycle.
      if (first_access) begin
        bit mapped;
        bit writable;
        logic [31:0] value;
        logic [11:0] offset;
        offset   = {paddr[11:2], 2'b00};
        value    = read_value(paddr, mapped);
        writable = is_writable(paddr);
        expect_valid <= 1'b1;
        expect_rdata <= value;
        expect_err   <= !mapped || (pwrite && writable && pstrb != 4'hF)
            || (pwrite && writable && pstrb == 4'hF && offset == AddrDoorbell && count == QueueDepth)
            || (pwrite && writable && pstrb == 4'hF && offset == AddrRetire && (count == 0 || !entries[head].done));
      end

      // Counters count the cycle before this edge.
      cnt_cycles += (outstanding > 0);
      cnt_rbeats += perf_r_beat;
      cnt_score += perf_score;

      // Compute side: a new job must be the oldest that is not done.
      oldest = oldest_not_done();
      if (compute_job.active && active_seen) begin
        // The registered fields hold while the store is written and read.
        if (compute_job.tag !== active_tag || compute_job.desc !== active_desc)
          fail_check($sformatf("compute job %0d changed its fields while active", active_tag));
        if (compute_job.done) begin
          longint held;
          held = cycle - hold_since;
          if (held > active_cycles) active_cycles = int'(held);
        end
      end
      if (compute_job.active && !active_seen) begin
        active_seen = 1'b1;
        active_tag  = compute_job.tag;
        active_desc = compute_job.desc;
        hold_since  = cycle;
        done_wait   = $urandom_range(0, done_delay_max);
        if (oldest < 0 || entries[oldest].bad || compute_job.tag != tag_t'(oldest)) begin
          fail_check($sformatf(
                     "compute job %0d is not the oldest job that is not done (%0d)",
                     compute_job.tag,
                     oldest
                     ));
        end else begin
          desc_t want;
          want = entries[oldest].desc;
          if (compute_job.desc.op != want.op || compute_job.desc.fmt != want.fmt
              || compute_job.desc.dim128 != want.dim128 || compute_job.desc.heads != want.heads
              || compute_job.desc.k_scale != want.k_scale || compute_job.desc.v_scale != want.v_scale
              || compute_job.desc.out_addr != want.out_addr || compute_job.desc.part_count != want.part_count)
            fail_check($sformatf(
                       "compute job %0d carries the wrong descriptor fields", compute_job.tag));
        end
      end

      if (compute_job.done) begin
        if (!compute_job.active) fail_check("stub done without active");
        complete(compute_job.tag, compute_job.done_err, compute_job.done_nan, irq_set);
        if (entries[compute_job.tag].taken) outstanding--;
        jobs_computed++;
        active_seen = 1'b0;
      end else if (!compute_job.active && oldest >= 0 && entries[oldest].bad) begin
        // A descriptor-error job completes as soon as the compute side reaches it.
        complete(oldest, ERR_DESC, 1'b0, irq_set);
      end

      // Read side: queue order, no descriptor errors, merge only after every earlier job.
      if (read_job.valid) begin
        if (read_expect.size() == 0 || read_job.tag != read_expect[0]) begin
          fail_check($sformatf("read job %0d offered out of order", read_job.tag));
        end else if (entries[read_job.tag].merge && !earlier_done(read_job.tag)) begin
          fail_check($sformatf("merge %0d offered before every earlier job is done", read_job.tag));
        end
      end
      if (read_job.valid && read_job.ready && read_expect.size() != 0 && read_job.tag == read_expect[0]) begin
        desc_t want;
        desc_t got;
        want = entries[read_job.tag].desc;
        got  = read_job.desc;
        if (got.op != want.op || got.fmt != want.fmt || got.dim128 != want.dim128 || got.heads != want.heads
            || got.tok_begin != want.tok_begin || got.tok_end != want.tok_end || got.win_begin != want.win_begin
            || got.bt_addr != want.bt_addr || got.k_base != want.k_base || got.v_base != want.v_base
            || got.page_stride != want.page_stride || got.q_addr != want.q_addr || got.part_addr != want.part_addr
            || got.part_count != want.part_count || got.part_stride != want.part_stride)
          fail_check($sformatf("read job %0d carries the wrong descriptor fields", read_job.tag));
        void'(read_expect.pop_front());
        entries[read_job.tag].taken = 1'b1;
        outstanding++;
        jobs_read++;
      end

      // Effects of an access in its first access cycle.
      if (first_access && pwrite && is_writable(paddr) && pstrb == 4'hF) begin
        logic [9:0] word;
        word = paddr[11:2];
        if (word >= AddrStaging[11:2] && word < AddrStaging[11:2] + StagingWords) begin
          staging[word-AddrStaging[11:2]] = pwdata & staging_mask(word - AddrStaging[11:2]);
        end else begin
          unique case ({
            word, 2'b00
          })
            AddrDoorbell: begin
              if (count == QueueDepth) begin
                if (refused != '1) refused++;
              end else begin
                entries[tail].occupied = 1'b1;
                entries[tail].bad = !staged_ok();
                entries[tail].desc = staged_desc();
                entries[tail].merge = (staging[WordCfg][1:0] == 2'd2);
                entries[tail].irq_en = staging[WordCfg][24];
                entries[tail].done = 1'b0;
                entries[tail].taken = 1'b0;
                entries[tail].err = ERR_NONE;
                entries[tail].nan = 1'b0;
                entries[tail].plan_err = ($urandom_range(1, 100) <= error_percent) ?
                    err_e'($urandom_range(2, 3)) : ERR_NONE;
                entries[tail].plan_nan = $urandom_range(0, 3) == 0;
                if (!entries[tail].bad) read_expect.push_back(tag_t'(tail));
                tail = (tail + 1) % QueueDepth;
                count++;
              end
            end
            AddrRetire: begin
              if (retire_ok) begin
                entries[head] = empty_entry();
                head = (head + 1) % QueueDepth;
                count--;
              end
            end
            AddrIrqStatus: irq_clear = pwdata[1:0];
            AddrIrqEnable: irq_enable = pwdata[1:0];
            AddrCntClear: clear_counters = pwdata[0];
            default: ;
          endcase
        end
      end

      irq_status = (irq_status & ~irq_clear) | irq_set;
      if (clear_counters) begin
        cnt_cycles = '0;
        cnt_rbeats = '0;
        cnt_score  = '0;
      end

      // Stimulus for the next cycle.
      read_job.ready   <= ($urandom_range(1, 100) <= read_ready_percent);
      perf_r_beat      <= ($urandom_range(1, 100) <= perf_percent);
      perf_score       <= ($urandom_range(1, 100) <= perf_percent);
      compute_job.done <= 1'b0;
      if (compute_job.active && !compute_job.done && entries[compute_job.tag].taken && !hold_done) begin
        if (done_at_access) begin
          // Lands in the first access cycle of the write that the test starts now.
          if (psel && !penable) begin
            compute_job.done     <= 1'b1;
            compute_job.done_err <= ERR_NONE;
            compute_job.done_nan <= 1'b0;
            done_at_access = 1'b0;
          end
        end else if (done_wait > 0) begin
          done_wait--;
        end else begin
          compute_job.done     <= 1'b1;
          compute_job.done_err <= entries[compute_job.tag].plan_err;
          compute_job.done_nan <= entries[compute_job.tag].plan_nan;
        end
      end
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  // TEST STEPS
  task automatic apply_reset(input int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
  endtask

  task automatic wait_until_idle();
    int waited;
    waited = 0;
    while (read_expect.size() != 0 || (oldest_not_done() >= 0)) begin
      @(posedge clk);
      if (++waited > 5000) $fatal(1, "jobs never finished");
    end
    idle(2);
  endtask

  // Staging writes are queued and issued from one place to keep the build small.
  typedef struct {
    int          word;
    logic [31:0] value;
  } stage_write_t;

  stage_write_t stage_writes[$];

  function automatic void stage(input int word, input logic [31:0] value);
    stage_writes.push_back('{word: word, value: value});
  endfunction

  task automatic flush_stage();
    while (stage_writes.size() != 0) begin
      stage_write_t next;
      next = stage_writes.pop_front();
      write_reg(AddrStaging + 12'(4 * next.word), next.value);
    end
  endtask

  // A descriptor that passes every check, for the given op.
  function automatic void stage_valid_words(input logic [1:0] op);
    logic [31:0] cfg;
    longint unsigned tok_begin;
    cfg = {
      7'd0,
      1'($urandom_range(0, 1)),
      4'd0,
      4'($urandom_range(1, 8)),
      ($urandom_range(0, 1) ? 8'd128 : 8'd64),
      2'd0,
      2'($urandom_range(0, 1)),
      2'd0,
      op
    };
    tok_begin = $urandom_range(0, 100000);
    stage(WordCfg, cfg);
    stage(WordTokBegin, 32'(tok_begin));
    stage(WordTokEnd, 32'(tok_begin + $urandom_range(0, 5000)));
    stage(WordWinBegin, $urandom_range(0, 1) ? 32'd0 : 32'(tok_begin + $urandom_range(0, 100)));
    stage(WordBtLo, {$urandom(), 8'h00});
    stage(WordBtHi, $urandom());
    stage(WordKLo, {$urandom(), 8'h00});
    stage(WordKHi, $urandom());
    stage(WordVLo, {$urandom(), 8'h00});
    stage(WordVHi, $urandom());
    stage(WordStride, {$urandom(), 8'h00});
    stage(WordKScale, $urandom());
    stage(WordVScale, $urandom());
    stage(WordQLo, {$urandom(), 7'h00});
    stage(WordQHi, $urandom());
    stage(WordOutLo, {$urandom(), 8'h00});
    stage(WordOutHi, $urandom());
    stage(WordPartLo, {$urandom(), 8'h00});
    stage(WordPartHi, $urandom());
    stage(WordPartCount, $urandom_range(1, 16));
    stage(WordPartStride, {$urandom(), 8'h00});
  endfunction

  task automatic stage_valid(input logic [1:0] op);
    stage_valid_words(op);
    flush_stage();
    if (!staged_ok()) fail_check("testbench staged a descriptor that the model refuses");
  endtask

  task automatic doorbell();
    write_reg(AddrDoorbell, $urandom());
  endtask

  task automatic expect_status(input int index, input logic [31:0] value, input string what);
    expect_read(AddrJobStatus + 4 * index, value, what);
  endtask

  // One rule of the descriptor checks per step, on an otherwise valid descriptor.
  task automatic descriptor_rule(input int rule, input bit expect_bad);
    logic [31:0] cfg;
    int tag;
    stage_valid((rule >= 20) ? 2'd2 : 2'd0);
    cfg = staging[WordCfg];
    unique case (rule)
      0: stage(WordCfg, {cfg[31:2], 2'd3});
      1: stage(WordCfg, {cfg[31:6], 2'd2, cfg[3:0]});
      2: stage(WordCfg, {cfg[31:6], 2'd3, cfg[3:0]});
      3: stage(WordCfg, {cfg[31:16], 8'd96, cfg[7:0]});
      4: stage(WordCfg, {cfg[31:16], 8'd0, cfg[7:0]});
      5: stage(WordCfg, {cfg[31:20], 4'd0, cfg[15:0]});
      6: stage(WordCfg, {cfg[31:20], 4'd9, cfg[15:0]});
      7: begin
        stage(WordTokBegin, 32'd100);
        stage(WordTokEnd, 32'd99);
      end
      8: stage(WordBtLo, staging[WordBtLo] | 32'h80);
      9: stage(WordKLo, staging[WordKLo] | 32'h01);
      10: stage(WordVLo, staging[WordVLo] | 32'h40);
      11: stage(WordStride, staging[WordStride] | 32'h10);
      12: stage(WordQLo, staging[WordQLo] | 32'h40);
      13: stage(WordOutLo, staging[WordOutLo] | 32'h40);
      14: begin
        stage(WordCfg, {cfg[31:2], 2'd1});
        stage(WordOutLo, staging[WordOutLo] | 32'h80);
      end
      15: begin
        // Partial output at a 128-byte boundary is refused only for partial attention.
        stage(WordOutLo, staging[WordOutLo] | 32'h80);
      end
      16: begin
        // Merge fields are not checked for attention.
        stage(WordPartCount, 32'd0);
        stage(WordPartLo, 32'h11);
        stage(WordPartStride, 32'h22);
      end
      17: begin
        // Tokens may be equal, and TOK_END is not compared with WIN_BEGIN.
        stage(WordTokBegin, 32'd500);
        stage(WordTokEnd, 32'd500);
        stage(WordWinBegin, 32'd900);
      end
      20: stage(WordPartCount, 32'd0);
      21: stage(WordPartCount, 32'd17);
      22: stage(WordPartLo, staging[WordPartLo] | 32'h08);
      23: stage(WordPartStride, staging[WordPartStride] | 32'h80);
      24: stage(WordOutLo, staging[WordOutLo] | 32'h20);
      25: begin
        // Attention fields are not checked for a merge.
        stage(WordTokBegin, 32'd10);
        stage(WordTokEnd, 32'd5);
        stage(WordBtLo, 32'h3);
        stage(WordKLo, 32'h5);
        stage(WordQLo, 32'h7);
        stage(WordStride, 32'h9);
      end
      26: stage(WordPartCount, 32'd16);
      default: ;
    endcase
    flush_stage();
    if (staged_ok() == expect_bad)
      fail_check($sformatf("rule %0d: the reference model disagrees with the test", rule));
    tag = tail;
    doorbell();
    wait_until_idle();
    if (expect_bad)
      expect_status(tag, {23'd0, 1'b0, 2'd0, 2'(ERR_DESC), 2'd0, 2'(JOB_DONE)}, $sformatf(
                    "rule %0d", rule));
    else
      expect_status(tag, {23'd0, entries[tag].nan, 2'd0, 2'(entries[tag].err), 2'd0, 2'(JOB_DONE)},
                    $sformatf("rule %0d", rule));
    write_reg(AddrRetire, 32'd0);
  endtask

  // A random mix of accesses against the model.
  task automatic random_traffic(input int operations);
    logic [31:0] data;
    for (int step = 0; step < operations; step++) begin
      int choice;
      choice = $urandom_range(0, 99);
      if (choice < 12) begin
        stage_valid(2'($urandom_range(0, 2)));
        if ($urandom_range(0, 4) == 0) begin
          int word;
          word = $urandom_range(0, StagingWords - 1);
          write_reg(AddrStaging + 4 * word, $urandom());
        end
      end else if (choice < 35) begin
        doorbell();
      end else if (choice < 55) begin
        write_reg(AddrRetire, $urandom());
      end else if (choice < 75) begin
        read_reg(12'($urandom_range(0, 'h150) & 12'hFFC) | 12'($urandom_range(0, 3)), data);
      end else if (choice < 80) begin
        read_reg(AddrJobStatus + 4 * $urandom_range(0, 15), data);
      end else if (choice < 84) begin
        write_reg(AddrIrqEnable, $urandom());
      end else if (choice < 88) begin
        write_reg(AddrIrqStatus, $urandom());
      end else if (choice < 90) begin
        write_reg(AddrCntClear, $urandom());
      end else if (choice < 94) begin
        write_strobe(12'($urandom_range(0, 'h150) & 12'hFFC), $urandom(), 4'($urandom_range(0, 14
                     )));
      end else if (choice < 97) begin
        write_reg(12'($urandom_range(0, 'h150) & 12'hFFC), $urandom());
      end else begin
        idle($urandom_range(1, 40));
      end
    end
  endtask

  // MAIN SEQUENCE
  initial begin
    logic [31:0] data;
    bit err;
    bit aborted;
    int operations;

    cycle              = 0;
    errors             = 0;
    accesses           = 0;
    jobs_read          = 0;
    jobs_computed      = 0;
    psel               = 1'b0;
    penable            = 1'b0;
    pwrite             = 1'b0;
    paddr              = '0;
    pwdata             = '0;
    pstrb              = '0;
    pprot              = '0;
    first_access       = 1'b0;
    release_access     = 1'b0;
    request            = 1'b0;
    expect_valid       = 1'b0;
    read_ready_percent = 60;
    hold_done          = 1'b0;
    done_delay_max     = 20;
    error_percent      = 0;
    perf_percent       = 30;
    done_at_access     = 1'b0;
    if (!$value$plusargs("operations=%d", operations)) operations = 10000;

    // Header values against the register map of the interface specification.
    for (int index = 0; index < tb_header_count(); index++) begin
      string name;
      int unsigned value;
      int unsigned want;
      name  = tb_header_name(index);
      value = tb_header_value(index);
      unique case (name)
        "ID": want = AddrId;
        "QUEUE": want = AddrQueue;
        "DOORBELL": want = AddrDoorbell;
        "RETIRE": want = AddrRetire;
        "IRQ_STATUS": want = AddrIrqStatus;
        "IRQ_ENABLE": want = AddrIrqEnable;
        "REFUSED": want = AddrRefused;
        "CNT_CYCLES": want = AddrCntCycles;
        "CNT_RBEATS": want = AddrCntRbeats;
        "CNT_SCORE": want = AddrCntScore;
        "CNT_CLEAR": want = AddrCntClear;
        "JOB_STATUS0": want = AddrJobStatus;
        "JOB_STATUS15": want = AddrJobStatus + 60;
        "CFG": want = AddrStaging + 4 * WordCfg;
        "TOK_BEGIN": want = AddrStaging + 4 * WordTokBegin;
        "TOK_END": want = AddrStaging + 4 * WordTokEnd;
        "WIN_BEGIN": want = AddrStaging + 4 * WordWinBegin;
        "BT_ADDR_LO": want = AddrStaging + 4 * WordBtLo;
        "BT_ADDR_HI": want = AddrStaging + 4 * WordBtHi;
        "K_BASE_LO": want = AddrStaging + 4 * WordKLo;
        "K_BASE_HI": want = AddrStaging + 4 * WordKHi;
        "V_BASE_LO": want = AddrStaging + 4 * WordVLo;
        "V_BASE_HI": want = AddrStaging + 4 * WordVHi;
        "PAGE_STRIDE": want = AddrStaging + 4 * WordStride;
        "K_SCALE": want = AddrStaging + 4 * WordKScale;
        "V_SCALE": want = AddrStaging + 4 * WordVScale;
        "Q_ADDR_LO": want = AddrStaging + 4 * WordQLo;
        "Q_ADDR_HI": want = AddrStaging + 4 * WordQHi;
        "OUT_ADDR_LO": want = AddrStaging + 4 * WordOutLo;
        "OUT_ADDR_HI": want = AddrStaging + 4 * WordOutHi;
        "PART_ADDR_LO": want = AddrStaging + 4 * WordPartLo;
        "PART_ADDR_HI": want = AddrStaging + 4 * WordPartHi;
        "PART_COUNT": want = AddrStaging + 4 * WordPartCount;
        "PART_STRIDE": want = AddrStaging + 4 * WordPartStride;
        "ID_VALUE": want = 32'h5250_4131;
        "QUEUE_FULL": want = 32'h0100_0000;
        "QUEUE_HEAD_SHIFT": want = 8;
        "QUEUE_TAIL_SHIFT": want = 16;
        "IRQ_DONE_OK": want = 1;
        "IRQ_DONE_ERROR": want = 2;
        "CFG_EXAMPLE": want = 32'h0108_8012;
        "JOB_ERROR_SHIFT": want = 4;
        "JOB_NAN": want = 32'h100;
        "STATE_DONE": want = 3;
        "ERROR_WRITE": want = 3;
        default: begin
          fail_check($sformatf("header value %s has no expectation", name));
          want = value;
        end
      endcase
      if (value != want)
        fail_check($sformatf("rpa_regs.h: %s is %h, expected %h", name, value, want));
    end

    // Access in the first cycle after reset.
    apply_reset(5);
    release_access = 1'b1;
    expect_read(AddrId, 32'h5250_4131, "ID in the first cycle after reset");
    if (release_access) fail_check("the access did not start at the release of reset");
    $display("first access after reset: done");

    // Reset values and every register.
    expect_read(AddrQueue, 32'h0, "QUEUE after reset");
    expect_read(AddrIrqStatus, 32'h0, "IRQ_STATUS after reset");
    expect_read(AddrIrqEnable, 32'h0, "IRQ_ENABLE after reset");
    expect_read(AddrRefused, 32'h0, "REFUSED after reset");
    for (int word = 0; word < StagingWords; word++)
    expect_read(AddrStaging + 4 * word, 32'h0, "staging after reset");
    for (int index = 0; index < QueueDepth; index++)
    expect_status(index, 32'h0, "JOB_STATUS after reset");
    for (int word = 0; word < StagingWords; word++) begin
      logic [31:0] value;
      value = $urandom();
      write_reg(AddrStaging + 4 * word, value);
      expect_read(AddrStaging + 4 * word, value & staging_mask(word), "staging read-back");
      write_strobe(AddrStaging + 4 * word, ~value, 4'b0111);
      write_strobe(AddrStaging + 4 * word, ~value, 4'b0000);
      write_strobe(AddrStaging + 4 * word, ~value, 4'b1000);
      expect_read(AddrStaging + 4 * word, value & staging_mask(word),
                  "staging after partial strobes");
    end
    foreach (staging[word]) expect_read(AddrStaging + 4 * word, staging[word], "staging read-back");
    expect_read(AddrDoorbell, 32'h0, "DOORBELL reads zero");
    expect_read(AddrRetire, 32'h0, "RETIRE reads zero");
    expect_read(AddrCntClear, 32'h0, "CNT_CLEAR reads zero");
    write_reg(AddrId, 32'h0);
    write_reg(AddrQueue, 32'hFFFF_FFFF);
    write_reg(AddrRefused, 32'h1234);
    write_reg(AddrCntCycles, 32'h1234);
    write_reg(AddrJobStatus + 8, 32'h3);
    expect_read(AddrId, 32'h5250_4131, "ID after a write");
    expect_read(AddrQueue, 32'h0, "QUEUE after a write");
    for (int index = 0; index < 10; index++) begin
      read_reg(Unmapped[index], data);
      write_reg(Unmapped[index], $urandom());
    end
    write_reg(AddrIrqEnable, 32'hFFFF_FFFF);
    expect_read(AddrIrqEnable, 32'h3, "IRQ_ENABLE read-back");
    write_strobe(AddrIrqEnable, 32'h0, 4'b0001);
    expect_read(AddrIrqEnable, 32'h3, "IRQ_ENABLE after a partial strobe");
    write_reg(AddrIrqEnable, 32'h0);
    $display("registers: done");

    // Retire rules and the full queue.
    hold_done = 1'b1;
    write_reg(AddrRetire, 32'h0);  // empty queue
    for (int index = 0; index < QueueDepth; index++) begin
      stage_valid(2'd0);
      doorbell();
    end
    expect_read(AddrQueue, 32'h0100_0010, "QUEUE when full");
    doorbell();
    doorbell();
    expect_read(AddrRefused, 32'h2, "REFUSED after two refused doorbells");
    write_strobe(AddrDoorbell, 32'h0, 4'b0011);
    expect_read(AddrRefused, 32'h2, "REFUSED after a partial-strobe doorbell");
    write_reg(AddrRetire, 32'h0);  // oldest entry not done
    write_strobe(AddrRetire, 32'h0, 4'b1110);
    idle(50);
    expect_status(0, {30'd0, 2'(JOB_RUNNING)}, "first job running while held");
    expect_status(1, {30'd0, 2'(JOB_QUEUED)}, "second job queued");
    hold_done = 1'b0;
    wait_until_idle();
    for (int index = 0; index < QueueDepth; index++) begin
      write_strobe(AddrRetire, 32'h0, 4'b0111);  // refused: partial strobe
      write_reg(AddrRetire, 32'h0);
    end
    write_reg(AddrRetire, 32'h0);
    expect_read(AddrQueue, 32'h0, "QUEUE after retiring every entry");

    // REFUSED saturates. The count is preset through the hierarchy because
    // 2^32 refusals take too long to simulate.
    hold_done = 1'b1;
    for (int index = 0; index < QueueDepth; index++) doorbell();
    @(posedge clk);
    dut.u_regs.refused = 32'hFFFF_FFFE;
    refused = 32'hFFFF_FFFE;
    doorbell();
    doorbell();
    doorbell();
    expect_read(AddrRefused, 32'hFFFF_FFFF, "REFUSED saturates");
    hold_done = 1'b0;
    wait_until_idle();
    while (count != 0) write_reg(AddrRetire, 32'h0);
    $display("queue rules: done");

    // Descriptor checks one by one.
    for (int rule = 0; rule <= 15; rule++) descriptor_rule(rule, rule != 15);
    descriptor_rule(16, 1'b0);
    descriptor_rule(17, 1'b0);
    for (int rule = 20; rule <= 24; rule++) descriptor_rule(rule, 1'b1);
    descriptor_rule(25, 1'b0);
    descriptor_rule(26, 1'b0);
    $display("descriptor checks: done");

    // Merge waits for every earlier job.
    hold_done = 1'b1;
    stage_valid(2'd0);
    doorbell();
    stage_valid(2'd2);
    doorbell();
    write_reg(AddrStaging + 4 * WordCfg, 32'h3);  // descriptor error after the merge
    doorbell();
    idle(300);
    if (read_expect.size() != 1) fail_check("merge was taken while an earlier job runs");
    hold_done = 1'b0;
    wait_until_idle();
    while (count != 0) write_reg(AddrRetire, 32'h0);
    $display("merge hold: done");

    // Descriptor-error and merge jobs between attention jobs, with the read
    // side taking every offer at once and the compute side held on its first
    // job while the store is written behind it.
    read_ready_percent = 100;
    hold_done          = 1'b1;
    active_cycles      = 0;
    begin
      int first;
      first = tail;
      for (int index = 0; index < 12; index++) begin
        unique case (index % 6)
          1, 4: write_reg(AddrStaging + 4 * WordCfg, 32'h3);  // reserved op
          2: stage_valid(2'd2);
          default: stage_valid(2'($urandom_range(0, 1)));
        endcase
        doorbell();
        if (index == 2) idle(20);
      end
      idle(100);
      if (!compute_job.active || compute_job.tag != tag_t'(first))
        fail_check("first job of the mix is not held on the compute side");
      hold_done = 1'b0;
      wait_until_idle();
      if (active_cycles < 100) fail_check("compute fields were not checked over a long hold");
      for (int index = 0; index < 12; index++) begin
        int tag;
        tag = (first + index) % QueueDepth;
        expect_status(tag, {23'd0, entries[tag].nan, 2'd0, 2'(entries[tag].err), 2'd0, 2'(JOB_DONE)
                      }, $sformatf("mixed job %0d", index));
        if ((index % 6 == 1 || index % 6 == 4) != (entries[tag].err == ERR_DESC))
          fail_check($sformatf("mixed job %0d: descriptor error status", index));
      end
    end
    while (count != 0) write_reg(AddrRetire, 32'h0);
    read_ready_percent = 60;
    $display("descriptor errors and merges between jobs: done");

    // Interrupts: set, enable, clear, and a set meeting a clear.
    write_reg(AddrIrqStatus, 32'h3);
    write_reg(AddrIrqEnable, 32'h0);
    stage_valid(2'd0);
    write_reg(AddrStaging + 4 * WordCfg, staging[WordCfg] | 32'h0100_0000);
    doorbell();
    wait_until_idle();
    expect_read(AddrIrqStatus, 32'h1, "IRQ_STATUS after a job without error");
    if (irq) fail_check("irq high while disabled");
    write_reg(AddrIrqEnable, 32'h1);
    if (!irq) fail_check("irq low while enabled and set");
    write_reg(AddrStaging + 4 * WordCfg, 32'h0100_0003);
    doorbell();
    wait_until_idle();
    expect_read(AddrIrqStatus, 32'h3, "IRQ_STATUS after a descriptor error");
    write_reg(AddrIrqStatus, 32'h1);
    expect_read(AddrIrqStatus, 32'h2, "IRQ_STATUS after clearing bit 0");
    if (irq) fail_check("irq high with only a disabled bit set");
    write_reg(AddrIrqEnable, 32'h2);
    if (!irq) fail_check("irq low with bit 1 set and enabled");
    write_reg(AddrIrqStatus, 32'h2);
    if (irq) fail_check("irq high after clearing");
    stage_valid(2'd0);
    write_reg(AddrStaging + 4 * WordCfg, staging[WordCfg] & ~32'h0100_0000);
    doorbell();
    wait_until_idle();
    expect_read(AddrIrqStatus, 32'h0, "no interrupt from a job without its enable");
    write_reg(AddrIrqStatus, 32'h0);
    stage_valid(2'd0);
    write_reg(AddrStaging + 4 * WordCfg, staging[WordCfg] | 32'h0100_0000);
    hold_done = 1'b1;
    doorbell();
    while (read_expect.size() != 0) @(posedge clk);
    idle(5);
    write_reg(AddrIrqStatus, 32'h3);
    hold_done      = 1'b0;
    done_at_access = 1'b1;
    write_reg(AddrIrqStatus, 32'h1);
    if (done_at_access) fail_check("done was not placed in the access cycle");
    expect_read(AddrIrqStatus, 32'h1, "a set meeting a clear stays set");
    wait_until_idle();
    while (count != 0) write_reg(AddrRetire, 32'h0);
    write_reg(AddrIrqStatus, 32'h3);
    $display("interrupts: done");

    // Counters.
    write_reg(AddrCntClear, 32'h0);
    write_reg(AddrCntClear, 32'h1);
    read_reg(AddrCntCycles, data);
    read_reg(AddrCntRbeats, data);
    read_reg(AddrCntScore, data);
    perf_percent = 100;
    idle(40);
    read_reg(AddrCntRbeats, data);
    perf_percent = 0;
    idle(5);
    read_reg(AddrCntScore, data);
    perf_percent = 30;
    $display("counters: done");

    // Random traffic with errors and NaN reports.
    error_percent      = 20;
    read_ready_percent = 50;
    random_traffic(operations);
    $display("random traffic: done");

    // Reset in the middle of traffic and of an access.
    hold_done = 1'b0;
    for (int round = 0; round < 3; round++) begin
      random_traffic(200);
      fork
        apb(1'b1, AddrDoorbell, 32'h0, 4'hF, data, aborted);
        begin
          repeat ($urandom_range(1, 2)) @(posedge clk);
          apply_reset($urandom_range(1, 4));
        end
      join
      rst_n <= 1'b1;
      @(posedge clk);
      expect_read(AddrQueue, 32'h0, "QUEUE after a reset in traffic");
      expect_read(AddrCntCycles, cnt_cycles, "CNT_CYCLES after a reset in traffic");
      expect_read(AddrIrqStatus, 32'h0, "IRQ_STATUS after a reset in traffic");
      for (int word = 0; word < StagingWords; word++)
      expect_read(AddrStaging + 4 * word, 32'h0, "staging after reset");
    end
    random_traffic(300);
    wait_until_idle();
    $display("reset in traffic: done");

    $display("tb_frontend: %0d accesses, %0d read jobs, %0d compute jobs, %0d errors", accesses,
             jobs_read, jobs_computed, errors);
    if (jobs_read < 50) fail_check("too few jobs reached the read side");
    if (errors != 0) $fatal(1, "tb_frontend FAILED");
    $display("tb_frontend PASSED");
    $finish;
  end

  initial begin
    #(Watchdog * 10);
    $fatal(1, "watchdog");
  end

endmodule
