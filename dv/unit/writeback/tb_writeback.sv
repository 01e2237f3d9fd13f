module tb_writeback;
  import rpa_pkg::*;

  import "DPI-C" function int unsigned rpa_dpi_fp32_mul(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int unsigned rpa_dpi_scale_add(
    input int unsigned a,
    input int unsigned ka,
    input int unsigned b,
    input int unsigned kb
  );
  import "DPI-C" function int unsigned rpa_dpi_recip(input int unsigned a);
  import "DPI-C" function shortint unsigned rpa_dpi_bf16_product(
    input int unsigned acc,
    input int unsigned w
  );
  import "DPI-C" function shortint unsigned rpa_dpi_bf16_weighted(
    input int unsigned acc,
    input int unsigned scale,
    input int unsigned recip
  );
  import "DPI-C" function void rpa_dpi_weight(
    input int unsigned scale,
    input int unsigned recip,
    output int unsigned flags,
    output int unsigned sig,
    output int exp
  );

  localparam int unsigned CycleLimit = 4_000_000;
  localparam int unsigned AddLatency = 4;
  localparam int unsigned RandomJobs = 40;
  localparam int unsigned AbortWaitLimit = 20_000;
  localparam int unsigned AddBlockCycles = 8;
  localparam longint unsigned AddrMask = (64'd1 << AddrWidth) - 1;

  // Output of 1,024 BF16 elements at four a cycle, plus the read, lane, store and bus pipelines
  localparam int unsigned TailLimit = 256 + 40;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic sweep_rst_n = 1'b0;  // the sub-module sweeps see the first reset only
  int   epoch = 0;  // incremented by every reset in mid-traffic

  always #5 clk = ~clk;

  // LINKS
  rpa_cjob_if compute_job ();
  rpa_beat_if partial_in ();
  rpa_head_if head_state ();
  rpa_acc_if acc ();

  logic awvalid;
  logic awready;
  logic [IdWidth-1:0] awid;
  logic [AddrWidth-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic wvalid;
  logic wready;
  logic [DataWidth-1:0] wdata;
  logic [StrbWidth-1:0] wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [IdWidth-1:0] bid;
  logic [1:0] bresp;

  rpa_merge_wb u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .compute_job(compute_job),
      .partial_in (partial_in),
      .head_state (head_state),
      .acc        (acc),
      .awvalid    (awvalid),
      .awready    (awready),
      .awid       (awid),
      .awaddr     (awaddr),
      .awlen      (awlen),
      .awsize     (awsize),
      .awburst    (awburst),
      .awcache    (awcache),
      .awprot     (awprot),
      .wvalid     (wvalid),
      .wready     (wready),
      .wdata      (wdata),
      .wstrb      (wstrb),
      .wlast      (wlast),
      .bvalid     (bvalid),
      .bready     (bready),
      .bid        (bid),
      .bresp      (bresp)
  );

  // JOB DESCRIPTION
  typedef enum int {
    RUN_CHECKED,
    RUN_RESET_IN_MERGE,   // reset after some body rows of a merge were added
    RUN_RESET_IN_OUTPUT,  // reset after some output beats were written
    RUN_RESET_IN_HEADER   // reset while a partial header waits for the end event
  } run_e;

  class Job;
    int index;
    int epoch;
    run_e run = RUN_CHECKED;
    bit measure = 0;  // head state well ahead of the end event and no bus backpressure
    bit stall = 0;  // long stalls of the W channel and slow write responses
    bit abort_on_add = 0;  // head state abort sent while a body row waits on the add port
    op_e op;
    int heads;
    bit dim128;
    int unsigned v_scale;
    longint unsigned out_addr;
    int part_count;
    tag_t tag;

    shortint runmax[NumHeads];
    int unsigned head_sum[NumHeads];
    bit empty[NumHeads];
    bit poison[NumHeads];

    mark_e head_mark = MARK_END;
    mark_e event_mark = MARK_END;
    mark_e partial_mark = MARK_END;
    int abort_after_beats = 0;
    int extra_beats = 0;  // data beats after the last record, which the merge drops

    int unsigned acc_rows[AccRows][AccPerRow];
    int unsigned record_m[MaxPartials][NumHeads];
    int unsigned record_l[MaxPartials][NumHeads];
    int unsigned record_body[MaxPartials][AccRows][AccPerRow];

    int error_burst = -1;
    bit [1:0] error_resp = 2'b10;

    byte unsigned expected[];
    bit expect_nan;
    err_e expect_err;

    function int dim();
      return dim128 ? 128 : 64;
    endfunction

    function int rows();
      return heads * dim() / AccPerRow;
    endfunction

    function int out_bytes();
      return (op == OP_ATTN_PARTIAL) ? 256 + 4 * heads * dim() : 2 * heads * dim();
    endfunction

    function bit aborted();
      return head_mark == MARK_ABORT || event_mark == MARK_ABORT || partial_mark == MARK_ABORT;
    endfunction
  endclass

  Job jobs[$];
  int errors = 0;
  int checked_bytes = 0;
  int checked_jobs = 0;
  int write_error_jobs = 0;
  int abort_jobs = 0;
  int reset_runs = 0;
  int store_full_cycles = 0;  // cycles with every beat slot of the store taken
  int checked_shape[3][NumHeads+1][2];  // op, G, d = 128
  int checked_merge_count[MaxPartials+1];

  // VALUE GENERATORS
  function automatic int unsigned fp32_bits(int sign, int field, int unsigned frac);
    return {sign[0], 8'(field), 23'(frac)};
  endfunction

  function automatic int unsigned random_normal(int field_low, int field_high);
    return fp32_bits($urandom_range(0, 1), $urandom_range(field_low, field_high), $urandom);
  endfunction

  function automatic int unsigned random_element();
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 2) return fp32_bits($urandom_range(0, 1), 255, $urandom_range(1, 32'h7F_FFFF));
    if (pick < 4) return fp32_bits($urandom_range(0, 1), 255, 0);
    if (pick < 8) return fp32_bits($urandom_range(0, 1), 0, 0);
    if (pick < 14) return fp32_bits($urandom_range(0, 1), 0, $urandom_range(1, 32'h7F_FFFF));
    if (pick < 18) return random_normal(1, 12);
    if (pick < 21) return random_normal(240, 254);
    if (pick < 40)
      return fp32_bits($urandom_range(0, 1), $urandom_range(100, 160), $urandom & 32'h7F_C000);
    return random_normal(100, 160);
  endfunction

  function automatic int unsigned random_sum();
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 5) return fp32_bits(0, 0, $urandom_range(1, 32'h7F_FFFF));
    if (pick < 7) return fp32_bits(0, 255, 0);
    if (pick < 10) return fp32_bits(0, $urandom_range(245, 254), $urandom);
    if (pick < 25) return fp32_bits(0, $urandom_range(120, 140), 0);
    return fp32_bits(0, $urandom_range(120, 140), $urandom);
  endfunction

  function automatic int unsigned random_scale();
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 5) return fp32_bits($urandom_range(0, 1), 0, $urandom_range(1, 32'h7F_FFFF));
    if (pick < 30) return fp32_bits($urandom_range(0, 1), $urandom_range(124, 130), 0);
    if (pick < 40) return fp32_bits(0, $urandom_range(124, 130), $urandom & 32'h70_0000);
    return random_normal(118, 136);
  endfunction

  function automatic shortint random_runmax();
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 5) return -16'sd32768;
    if (pick < 10) return 16'sd32767;
    if (pick < 15) return 16'sd0;
    return shortint'($urandom_range(0, 2000)) - 16'sd1000;
  endfunction

  // Exact FP32 value of a 16-bit integer, written without the design's helper
  function automatic int unsigned int_to_fp32(shortint value);
    int magnitude;
    int msb;
    if (value == 0) return 0;
    magnitude = (value < 0) ? -int'(value) : int'(value);
    msb = 0;
    for (int bit_index = 0; bit_index < 17; bit_index++) begin
      if (magnitude[bit_index]) msb = bit_index;
    end
    return {value < 0, 8'(127 + msb), 23'(magnitude << (23 - msb))};
  endfunction

  function automatic bit is_nan32(int unsigned value);
    return value[30:23] == 8'hFF && value[22:0] != 0;
  endfunction

  function automatic bit is_nan16(shortint unsigned value);
    return value[14:7] == 8'hFF && value[6:0] != 0;
  endfunction

  // ceil(m) saturated to 16 bits, from the integer and fraction parts of m
  function automatic int ceil_saturated(int unsigned bits);
    int field;
    longint sig;
    int shift;
    longint whole;
    bit fraction;
    longint result;
    field = int'(bits[30:23]);
    if (field >= 142) return bits[31] ? -32768 : 32767;
    if (bits[30:0] == 0) return 0;
    sig = (field == 0) ? longint'(bits[22:0]) : longint'(bits[22:0]) + (64'sd1 << 23);
    shift = 150 - ((field == 0) ? 1 : field);
    whole = (shift >= 40) ? 0 : sig >>> shift;
    fraction = (shift >= 40) || ((sig & ((64'sd1 <<< shift) - 1)) != 0);
    result = bits[31] ? -whole : whole + longint'(fraction);
    if (result > 32767) return 32767;
    if (result < -32768) return -32768;
    return int'(result);
  endfunction

  // JOB CONSTRUCTION
  task automatic fill_heads(Job job, int empty_head, int poison_head, int zero_head);
    for (int head = 0; head < NumHeads; head++) begin
      job.runmax[head] = random_runmax();
      job.head_sum[head] = random_sum();
      job.empty[head] = 0;
      job.poison[head] = 0;
      if (head >= job.heads) begin
        job.empty[head] = 1;
        job.head_sum[head] = 0;
      end
    end
    if (empty_head >= 0) begin
      job.empty[empty_head] = 1;
      job.head_sum[empty_head] = 0;
    end
    if (poison_head >= 0) job.poison[poison_head] = 1;
    if (zero_head >= 0) job.head_sum[zero_head] = 0;
    for (int row = 0; row < AccRows; row++) begin
      for (int lane = 0; lane < AccPerRow; lane++) job.acc_rows[row][lane] = random_element();
    end
  endtask

  // Heads at or above G carry arbitrary values, which the merge must ignore.
  task automatic fill_records(Job job, int dead_head = -1);
    for (int record = 0; record < job.part_count; record++) begin
      for (int head = 0; head < NumHeads; head++) begin
        int pick;
        pick = $urandom_range(0, 99);
        job.record_m[record][head] = int_to_fp32(shortint'($urandom_range(0, 80)) - 16'sd40);
        job.record_l[record][head] = fp32_bits(0, $urandom_range(124, 138), $urandom);
        if (pick < 12 || (head == dead_head && pick < 80)) begin
          job.record_m[record][head] = 32'hFF80_0000;
          job.record_l[record][head] = 0;
        end else if (pick < 16 || head == dead_head) begin
          job.record_m[record][head] = 32'h7FC0_0000;
          job.record_l[record][head] = 32'h7FC0_0000;
        end else if (pick < 18) begin
          job.record_l[record][head] = 32'h7F81_2345;
        end else if (pick < 21) begin
          job.record_l[record][head] = 32'h8000_0000;
        end else if (pick < 28) begin
          job.record_m[record][head] = random_normal(110, 137);
        end else if (pick < 31) begin
          job.record_m[record][head] = random_normal(138, 150);
        end else if (pick < 33) begin
          job.record_m[record][head] = fp32_bits($urandom_range(0, 1), 255, 0);
        end else if (pick < 36) begin
          job.record_l[record][head] = fp32_bits(0, 0, $urandom_range(1, 32'h7F_FFFF));
        end else if (pick < 38) begin
          job.record_l[record][head] = job.record_l[record][head] | 32'h8000_0000;
        end else if (pick < 40) begin
          job.record_l[record][head] = fp32_bits(0, 255, 0);
        end else if (pick < 42) begin
          job.record_l[record][head] = fp32_bits(0, 254, $urandom);
        end
      end
      for (int row = 0; row < AccRows; row++) begin
        for (int lane = 0; lane < AccPerRow; lane++) begin
          job.record_body[record][row][lane] = random_element();
        end
      end
    end
  endtask

  function automatic Job new_job(op_e op, int heads, bit dim128, longint unsigned out_addr);
    Job job;
    job = new();
    job.index = jobs.size();
    job.epoch = build_epoch;
    job.tag = tag_t'(job.index + 3);
    job.op = op;
    job.heads = heads;
    job.dim128 = dim128;
    job.out_addr = out_addr & AddrMask;
    job.v_scale = random_scale();
    job.part_count = 0;
    return job;
  endfunction

  // EXPECTED OUTPUT
  task automatic store16(Job job, int offset, shortint unsigned value);
    job.expected[offset]   = value[7:0];
    job.expected[offset+1] = value[15:8];
    job.expect_nan |= is_nan16(value);
  endtask

  task automatic store32(Job job, int offset, int unsigned value);
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      job.expected[offset+byte_index] = value[8*byte_index+:8];
    end
    job.expect_nan |= is_nan32(value);
  endtask

  function automatic int unsigned acc_element(Job job, int head, int elem);
    return job.acc_rows[head*job.dim()/AccPerRow+elem/AccPerRow][elem%AccPerRow];
  endfunction

  task automatic expect_normalized(Job job);
    for (int head = 0; head < job.heads; head++) begin
      bit zero;
      int unsigned recip;
      zero  = job.empty[head] || job.head_sum[head] == 0;
      recip = rpa_dpi_recip(job.head_sum[head]);
      for (int elem = 0; elem < job.dim(); elem++) begin
        shortint unsigned value;
        if (job.poison[head]) value = 16'h7FC0;
        else if (zero) value = 0;
        else value = rpa_dpi_bf16_weighted(acc_element(job, head, elem), job.v_scale, recip);
        store16(job, 2 * (head * job.dim() + elem), value);
      end
    end
  endtask

  task automatic expect_partial(Job job);
    for (int head = 0; head < NumHeads; head++) begin
      int unsigned m_bits;
      int unsigned l_bits;
      m_bits = 32'hFF80_0000;
      l_bits = 0;
      if (head < job.heads && job.poison[head]) begin
        m_bits = 32'h7FC0_0000;
        l_bits = 32'h7FC0_0000;
      end else if (head < job.heads && !job.empty[head]) begin
        m_bits = int_to_fp32(job.runmax[head]);
        l_bits = job.head_sum[head];
      end
      store32(job, 4 * head, m_bits);
      store32(job, 32 + 4 * head, l_bits);
    end
    for (int head = 0; head < job.heads; head++) begin
      for (int elem = 0; elem < job.dim(); elem++) begin
        int unsigned value;
        if (job.poison[head]) value = 32'h7FC0_0000;
        else if (job.empty[head]) value = 0;
        else value = rpa_dpi_fp32_mul(acc_element(job, head, elem), job.v_scale);
        store32(job, 256 + 4 * (head * job.dim() + elem), value);
      end
    end
  endtask

  task automatic expect_merge(Job job);
    for (int head = 0; head < job.heads; head++) begin
      bit poisoned;
      bit any;
      int merged_max;
      int ceiling[MaxPartials];
      bit contributes[MaxPartials];
      int unsigned total;
      int unsigned sums[HeadDimMax];
      int unsigned recip;
      poisoned = 0;
      any = 0;
      merged_max = -32768;
      for (int record = 0; record < job.part_count; record++) begin
        int unsigned m_bits;
        int unsigned l_bits;
        m_bits = job.record_m[record][head];
        l_bits = job.record_l[record][head];
        contributes[record] = 0;
        if (is_nan32(m_bits) || is_nan32(l_bits)) begin
          poisoned = 1;
        end else if (l_bits[30:0] != 0) begin
          contributes[record] = 1;
          ceiling[record] = ceil_saturated(m_bits);
          merged_max = any ? ((ceiling[record] > merged_max) ? ceiling[record] : merged_max)
              : ceiling[record];
          any = 1;
        end
      end
      total = 0;
      for (int elem = 0; elem < job.dim(); elem++) sums[elem] = 0;
      for (int record = 0; record < job.part_count; record++) begin
        int unsigned shift;
        if (!contributes[record]) continue;
        shift = (merged_max - ceiling[record] > 511) ? 511 : merged_max - ceiling[record];
        total = rpa_dpi_scale_add(total, 0, job.record_l[record][head], shift);
        for (int elem = 0; elem < job.dim(); elem++) begin
          sums[elem] = rpa_dpi_scale_add(
              sums[elem],
              0,
              job.record_body[record][head*job.dim()/AccPerRow+elem/AccPerRow][elem%AccPerRow],
              shift
          );
        end
      end
      recip = rpa_dpi_recip(total);
      for (int elem = 0; elem < job.dim(); elem++) begin
        shortint unsigned value;
        if (poisoned) value = 16'h7FC0;
        else if (!any) value = 0;
        else value = rpa_dpi_bf16_weighted(sums[elem], 32'h3F80_0000, recip);
        store16(job, 2 * (head * job.dim() + elem), value);
      end
    end
  endtask

  function automatic int burst_count(Job job);
    longint unsigned at;
    int beats;
    int count;
    at = job.out_addr;
    beats = job.out_bytes() / BeatBytes;
    count = 0;
    while (beats > 0) begin
      int room;
      room = 8 - int'(at[7:5]);
      if (room > beats) room = beats;
      beats -= room;
      at += 32 * room;
      count++;
    end
    return count;
  endfunction

  task automatic finish_job(Job job);
    if (job.error_burst >= burst_count(job)) job.error_burst = burst_count(job) - 1;
    job.expected   = new[job.out_bytes()];
    job.expect_nan = 0;
    case (job.op)
      OP_ATTN_NORM: expect_normalized(job);
      OP_ATTN_PARTIAL: expect_partial(job);
      default: expect_merge(job);
    endcase
    if (job.aborted()) begin
      job.expect_err = ERR_READ;
      job.expect_nan = 0;
    end else if (job.error_burst >= 0) begin
      job.expect_err = ERR_WRITE;
    end else begin
      job.expect_err = ERR_NONE;
    end
    jobs.push_back(job);
  endtask

  // JOB LIST
  int build_epoch = 0;

  function automatic longint unsigned random_base(op_e op);
    longint unsigned base;
    base = {$urandom_range(0, 255), $urandom} & ~64'hFF;
    if (op != OP_ATTN_PARTIAL && $urandom_range(0, 1) == 1) base += 128;
    return base;
  endfunction

  // A job during which the block is reset. Later jobs belong to the next epoch.
  task automatic add_reset_run(op_e op, run_e run, int heads, bit dim128);
    Job job;
    job = new_job(op, heads, dim128, random_base(op));
    job.run = run;
    fill_heads(job, -1, -1, -1);
    if (op == OP_MERGE) begin
      job.part_count = 4;
      fill_records(job);
    end
    finish_job(job);
    build_epoch++;
  endtask

  task automatic build_jobs();
    Job job;

    // Odd G at d = 64 from a 128-byte offset: bursts of 4, 8 and 0 beats left over
    job = new_job(OP_ATTN_NORM, 3, 0, 64'h12_3456_7880);
    fill_heads(job, 1, 2, -1);
    finish_job(job);

    job = new_job(OP_ATTN_NORM, 5, 0, 64'h00_0000_1000);
    fill_heads(job, 4, 0, 2);
    finish_job(job);

    job = new_job(OP_ATTN_PARTIAL, 5, 1, 64'h40_0000_0000 - 64'h1_0000);
    fill_heads(job, 0, 3, 1);
    job.poison[0] = 1;
    finish_job(job);

    job = new_job(OP_ATTN_PARTIAL, 8, 0, 64'h00_8000_0100);
    fill_heads(job, 6, -1, -1);
    finish_job(job);

    job = new_job(OP_MERGE, 3, 0, 64'h00_0002_0080);
    job.part_count = 16;
    fill_heads(job, -1, -1, -1);
    fill_records(job);
    finish_job(job);

    job = new_job(OP_MERGE, 8, 1, 64'h00_0003_0000);
    job.part_count = 16;
    fill_heads(job, -1, -1, -1);
    fill_records(job);
    finish_job(job);

    job = new_job(OP_MERGE, 1, 0, 64'h00_0004_0080);
    job.part_count = 1;
    fill_heads(job, -1, -1, -1);
    fill_records(job);
    finish_job(job);

    // Data beats beyond the record count are taken and dropped before the marker
    job = new_job(OP_MERGE, 2, 1, 64'h00_0004_1000);
    job.part_count = 3;
    job.extra_beats = 3;
    fill_heads(job, -1, -1, -1);
    fill_records(job);
    finish_job(job);

    // Heads that are both empty and poisoned read NaN
    job = new_job(OP_ATTN_NORM, 4, 1, 64'h00_000B_0080);
    fill_heads(job, 1, 1, -1);
    job.head_sum[3] = 32'h7F80_0000;
    finish_job(job);

    job = new_job(OP_ATTN_PARTIAL, 3, 0, 64'h00_000C_0000);
    fill_heads(job, 2, 2, -1);
    finish_job(job);

    job = new_job(OP_MERGE, 3, 1, 64'h00_000D_0000);
    job.part_count = 6;
    fill_heads(job, -1, -1, -1);
    fill_records(job, 1);
    finish_job(job);

    // Merged sums that cancel to +0 and that overflow to infinity
    job = new_job(OP_MERGE, 2, 0, 64'h00_000E_0080);
    job.part_count = 3;
    fill_heads(job, -1, -1, -1);
    fill_records(job);
    for (int record = 0; record < 3; record++) begin
      job.record_m[record][0] = 32'h4120_0000;
      job.record_m[record][1] = 32'h4120_0000;
    end
    job.record_l[0][0] = 32'h3FC0_0000;
    job.record_l[1][0] = 32'hBFC0_0000;
    job.record_l[2][0] = 32'h0000_0000;
    job.record_l[0][1] = 32'h7F00_0000;
    job.record_l[1][1] = 32'h7F00_0000;
    job.record_l[2][1] = 32'h7F00_0000;
    finish_job(job);

    // Every record of a head empty, and every record poisoned
    job = new_job(OP_MERGE, 2, 1, 64'h00_000F_0000);
    job.part_count = 5;
    fill_heads(job, -1, -1, -1);
    fill_records(job);
    for (int record = 0; record < 5; record++) begin
      job.record_m[record][0] = 32'hFF80_0000;
      job.record_l[record][0] = 32'h0000_0000;
      job.record_m[record][1] = 32'h7FC0_0000;
      job.record_l[record][1] = 32'h7FC0_0000;
    end
    finish_job(job);

    // Value scale of exactly one
    job = new_job(OP_ATTN_NORM, 2, 1, 64'h00_0010_0000);
    fill_heads(job, -1, -1, -1);
    job.v_scale = 32'h3F80_0000;
    finish_job(job);

    job = new_job(OP_ATTN_PARTIAL, 2, 0, 64'h00_0010_1000);
    fill_heads(job, -1, -1, -1);
    job.v_scale = 32'h3F80_0000;
    finish_job(job);

    // A full store of output beats behind a stalled W channel
    job = new_job(OP_ATTN_PARTIAL, 8, 1, 64'h00_0012_0000);
    job.stall = 1;
    fill_heads(job, -1, -1, -1);
    finish_job(job);

    job = new_job(OP_MERGE, 8, 1, 64'h00_0013_0080);
    job.stall = 1;
    job.part_count = 3;
    fill_heads(job, -1, -1, -1);
    fill_records(job);
    finish_job(job);

    // Write errors: every burst is still written
    job = new_job(OP_ATTN_NORM, 8, 1, 64'h00_0005_0080);
    fill_heads(job, -1, -1, -1);
    job.error_burst = 2;
    job.error_resp  = 2'b10;
    finish_job(job);

    job = new_job(OP_ATTN_PARTIAL, 7, 1, 64'h00_0006_0000);
    fill_heads(job, -1, 5, -1);
    job.error_burst = 0;
    job.error_resp  = 2'b11;
    finish_job(job);

    // Aborts on each input
    job = new_job(OP_ATTN_NORM, 4, 0, 64'h00_0007_0000);
    fill_heads(job, -1, -1, -1);
    job.head_mark = MARK_ABORT;
    finish_job(job);

    job = new_job(OP_ATTN_PARTIAL, 2, 1, 64'h00_0008_0000);
    fill_heads(job, -1, -1, -1);
    job.event_mark = MARK_ABORT;
    finish_job(job);

    job = new_job(OP_MERGE, 4, 1, 64'h00_0009_0000);
    job.part_count = 5;
    fill_heads(job, -1, -1, -1);
    fill_records(job);
    job.partial_mark = MARK_ABORT;
    job.abort_after_beats = 2 * 5 + 70;
    finish_job(job);

    job = new_job(OP_MERGE, 2, 0, 64'h00_000A_0000);
    job.part_count = 3;
    fill_heads(job, -1, -1, -1);
    fill_records(job);
    job.head_mark = MARK_ABORT;
    finish_job(job);

    job = new_job(OP_MERGE, 3, 1, 64'h00_0011_0000);
    job.part_count = 7;
    fill_heads(job, -1, -1, -1);
    fill_records(job);
    job.event_mark = MARK_ABORT;
    finish_job(job);

    // Every G at both d, for both attention outputs
    for (int heads = 1; heads <= NumHeads; heads++) begin
      for (int dim128 = 0; dim128 < 2; dim128++) begin
        job = new_job(OP_ATTN_NORM, heads, dim128[0], random_base(OP_ATTN_NORM));
        job.stall = heads[0];
        fill_heads(job, -1, (heads > 2) ? 1 : -1, -1);
        finish_job(job);
        job = new_job(OP_ATTN_PARTIAL, heads, dim128[0], random_base(OP_ATTN_PARTIAL));
        job.stall = !heads[0];
        fill_heads(job, (heads > 1) ? heads - 1 : -1, -1, -1);
        finish_job(job);
      end
    end

    // Merges of every record count
    for (int count = 1; count <= MaxPartials; count++) begin
      int heads;
      heads = $urandom_range(1, 8);
      job = new_job(OP_MERGE, heads, count[0], random_base(OP_MERGE));
      job.part_count = count;
      fill_heads(job, -1, -1, -1);
      fill_records(job, ($urandom_range(0, 3) == 0) ? $urandom_range(0, heads - 1) : -1);
      finish_job(job);
    end

    // Output tails, measured from the accumulator end event or the last merge add
    job = new_job(OP_ATTN_NORM, 8, 1, 64'h00_0020_0000);
    job.measure = 1;
    fill_heads(job, -1, -1, -1);
    finish_job(job);

    job = new_job(OP_ATTN_NORM, 8, 0, 64'h00_0021_0000);
    job.measure = 1;
    fill_heads(job, -1, -1, -1);
    finish_job(job);

    job = new_job(OP_ATTN_PARTIAL, 8, 1, 64'h00_0022_0000);
    job.measure = 1;
    fill_heads(job, -1, -1, -1);
    finish_job(job);

    job = new_job(OP_MERGE, 8, 1, 64'h00_0023_0000);
    job.measure = 1;
    job.part_count = 2;
    fill_heads(job, -1, -1, -1);
    fill_records(job);
    for (int record = 0; record < 2; record++) begin
      for (int head = 0; head < NumHeads; head++) begin
        job.record_m[record][head] = 32'h4120_0000;
        job.record_l[record][head] = 32'h4000_0000;
      end
    end
    finish_job(job);

    // Resets in mid-traffic, each followed at once by a checked job
    add_reset_run(OP_MERGE, RUN_RESET_IN_MERGE, 4, 1);
    job = new_job(OP_ATTN_NORM, 6, 1, random_base(OP_ATTN_NORM));
    fill_heads(job, -1, -1, -1);
    finish_job(job);

    add_reset_run(OP_ATTN_NORM, RUN_RESET_IN_OUTPUT, 8, 1);
    job = new_job(OP_MERGE, 5, 0, random_base(OP_MERGE));
    job.part_count = 9;
    fill_heads(job, -1, -1, -1);
    fill_records(job);
    finish_job(job);

    add_reset_run(OP_ATTN_PARTIAL, RUN_RESET_IN_HEADER, 3, 0);
    job = new_job(OP_ATTN_PARTIAL, 8, 1, random_base(OP_ATTN_PARTIAL));
    fill_heads(job, 2, 5, -1);
    finish_job(job);

    add_reset_run(OP_ATTN_PARTIAL, RUN_RESET_IN_OUTPUT, 8, 0);

    // Random jobs
    for (int count = 0; count < RandomJobs; count++) begin
      op_e op;
      int  heads;
      int  pick;
      pick = $urandom_range(0, 2);
      op = (pick == 0) ? OP_ATTN_NORM : (pick == 1) ? OP_ATTN_PARTIAL : OP_MERGE;
      heads = $urandom_range(1, 8);
      job = new_job(op, heads, $urandom_range(0, 1) == 1, random_base(op));
      job.stall = ($urandom_range(0, 3) == 0);
      fill_heads(job, ($urandom_range(0, 3) == 0) ? $urandom_range(0, heads - 1) : -1,
                 ($urandom_range(0, 3) == 0) ? $urandom_range(0, heads - 1) : -1, ($urandom_range(
                 0, 5) == 0) ? $urandom_range(0, heads - 1) : -1);
      if (op == OP_MERGE) begin
        job.part_count = $urandom_range(1, 16);
        fill_records(job);
      end
      if ($urandom_range(0, 9) == 0) begin
        job.error_burst = $urandom_range(0, 3);
        job.error_resp  = 2'($urandom_range(2, 3));
      end
      if ($urandom_range(0, 14) == 0) begin
        job.event_mark = MARK_ABORT;
      end
      finish_job(job);
    end

    // Head state abort while a merge body row waits on the add port
    job = new_job(OP_MERGE, 4, 1, 64'h00_0014_0000);
    job.part_count = 3;
    fill_heads(job, -1, -1, -1);
    fill_records(job);
    job.head_mark = MARK_ABORT;
    job.abort_on_add = 1;
    finish_job(job);
  endtask

  // ACCUMULATOR MODEL
  int unsigned acc_memory[AccRows][AccPerRow];
  data_t read_stage;
  int add_due[$];
  logic [AccRowWidth-1:0] add_rows[$];
  data_t add_inputs[$];
  shift_t add_shifts[$];
  bit add_fresh[$];
  int cycle = 0;
  int abort_cycle = -1;
  int late_adds = 0;
  int adds_seen = 0;
  int last_add_cycle = 0;
  int event_cycle = 0;
  int add_ready_percent = 70;
  int add_block_until = 0;  // add port not ready before this cycle
  int abort_arrival = -1;  // cycle in which a head state abort met a waiting body row
  int arrival_adds = 0;  // adds taken from that cycle on
  logic add_blocked;

  always @(posedge clk) cycle <= cycle + 1;

  assign add_blocked = (cycle < add_block_until);

  always @(posedge clk) begin
    if (rst_n && u_dut.u_stream.free_slots == 0) store_full_cycles++;
  end

  always @(posedge clk) begin
    if (acc.ren) begin
      for (int lane = 0; lane < AccPerRow; lane++)
      read_stage[32*lane+:32] <= acc_memory[acc.raddr][lane];
    end
    acc.rdata <= read_stage;
  end

  always @(posedge clk) begin
    acc.aready <= rst_n && !add_blocked && ($urandom_range(0, 99) < add_ready_percent);
    if (!rst_n) begin
      add_due.delete();
      add_rows.delete();
      add_inputs.delete();
      add_shifts.delete();
      add_fresh.delete();
    end else begin
      if (acc.avalid && acc.aready) begin
        add_due.push_back(cycle + AddLatency);
        add_rows.push_back(acc.arow);
        add_inputs.push_back(acc.adata);
        add_shifts.push_back(acc.ashift);
        add_fresh.push_back(acc.afresh);
        adds_seen++;
        last_add_cycle = cycle;
        if (abort_cycle >= 0 && cycle >= abort_cycle) late_adds++;
        if (abort_arrival >= 0 && cycle >= abort_arrival) arrival_adds++;
      end
      if (add_due.size() != 0 && add_due[0] <= cycle) begin
        for (int lane = 0; lane < AccPerRow; lane++) begin
          acc_memory[add_rows[0]][lane] = rpa_dpi_scale_add(
            add_fresh[0] ? 32'h0 : acc_memory[add_rows[0]][lane],
            0,
            add_inputs[0][32*lane+:32],
            32'(add_shifts[0])
          );
        end
        void'(add_due.pop_front());
        void'(add_rows.pop_front());
        void'(add_inputs.pop_front());
        void'(add_shifts.pop_front());
        void'(add_fresh.pop_front());
      end
    end
    acc.busy <= rst_n && (add_due.size() != 0);
  end

  // AXI WRITE SLAVE
  // A reset of the block resets its port of the interconnect too, which drops
  // every outstanding write.
  longint unsigned aw_addr[$];
  int aw_len[$];
  int aw_job_burst[$];
  int beat_in_burst = 0;
  int b_due[$];
  logic [1:0] b_resp[$];
  byte unsigned written[longint unsigned];
  int total_bursts = 0;
  int burst_base = 0;
  int w_beats_seen = 0;
  data_t w_data_early[$];  // beats taken ahead of their AW
  logic w_last_early[$];
  bit aw_waits_for_w = 1'b0;  // awready held low until wvalid is seen
  int early_beats = 0;
  int aw_ready_percent = 60;
  int w_ready_percent = 75;
  int b_delay_max = 12;
  int stall_percent = 0;
  int stall_left = 0;
  Job current_job;

  always @(posedge clk) begin
    awready <= rst_n && ($urandom_range(0, 99) < aw_ready_percent)
        && (!aw_waits_for_w || wvalid || w_data_early.size() != 0);
    wready  <= rst_n && (stall_left == 0) && ($urandom_range(0, 99) < w_ready_percent);
    if (stall_left != 0) begin
      stall_left <= stall_left - 1;
    end else if ($urandom_range(0, 999) < 10 * stall_percent) begin
      stall_left <= $urandom_range(20, 150);
    end
    if (!rst_n) begin
      aw_addr.delete();
      aw_len.delete();
      aw_job_burst.delete();
      b_due.delete();
      b_resp.delete();
      written.delete();
      w_data_early.delete();
      w_last_early.delete();
      beat_in_burst = 0;
      bvalid <= 1'b0;
    end else begin
      if (awvalid && awready) begin
        aw_addr.push_back(64'(awaddr));
        aw_len.push_back(32'(awlen));
        aw_job_burst.push_back(total_bursts);
        total_bursts <= total_bursts + 1;
      end
      if (wvalid && wready) begin
        w_beats_seen++;
        if (aw_addr.size() == 0) early_beats++;
        w_data_early.push_back(wdata);
        w_last_early.push_back(wlast);
      end
      while (w_data_early.size() != 0 && aw_addr.size() != 0) begin
        data_t beat_data;
        logic beat_last;
        beat_data = w_data_early.pop_front();
        beat_last = w_last_early.pop_front();
        begin
          longint unsigned address;
          address = aw_addr[0] + 32 * beat_in_burst;
          for (int byte_index = 0; byte_index < BeatBytes; byte_index++) begin
            longint unsigned at;
            at = (address + 64'(byte_index)) & AddrMask;
            if (written.exists(at)) begin
              $error("byte %h written twice", at);
              errors++;
            end
            written[at] = beat_data[8*byte_index+:8];
          end
          if (beat_last != (beat_in_burst == aw_len[0])) begin
            $error("wlast %0d on beat %0d of a %0d-beat burst", beat_last, beat_in_burst,
                   aw_len[0] + 1);
            errors++;
          end
          if (beat_in_burst == aw_len[0]) begin
            bit inject;
            inject = current_job != null && aw_job_burst[0] == burst_base + current_job.error_burst;
            b_due.push_back(cycle + $urandom_range(1, b_delay_max));
            b_resp.push_back(inject ? current_job.error_resp : 2'b00);
            beat_in_burst = 0;
            void'(aw_addr.pop_front());
            void'(aw_len.pop_front());
            void'(aw_job_burst.pop_front());
          end else begin
            beat_in_burst++;
          end
        end
      end
      if (bvalid && bready) begin
        void'(b_due.pop_front());
        void'(b_resp.pop_front());
        bvalid <= 1'b0;
      end else if (!bvalid && b_due.size() != 0 && b_due[0] <= cycle) begin
        bvalid <= 1'b1;
        bresp  <= b_resp[0];
      end
    end
  end

  assign bid = '0;

  // Drivers change their signals at the falling edge and sample them there
  // once they have settled, then step past the rising edge of the transfer.
  // A reset in mid-traffic ends the wait without a transfer.
  task automatic wait_ready(ref logic ready, input int job_epoch, output bit taken);
    taken = 1'b0;
    #1;
    while (!ready && epoch == job_epoch) begin
      @(negedge clk);
      #1;
    end
    if (epoch != job_epoch) return;
    taken = 1'b1;
    @(posedge clk);
    @(negedge clk);
  endtask

  // Jobs of an epoch that a reset has ended are skipped, and jobs after a reset
  // wait for it.
  task automatic wait_epoch(Job job, output bit skip);
    skip = (job.epoch < epoch);
    while (job.epoch > epoch || !rst_n) @(negedge clk);
  endtask

  // HEAD STATE DRIVER
  initial begin
    head_state.valid = 1'b0;
    wait (rst_n);
    @(negedge clk);
    foreach (jobs[index]) begin
      Job job;
      bit skip;
      bit taken;
      runmax_t [NumHeads-1:0] runmax;
      fp32_t [NumHeads-1:0] sums;
      logic [NumHeads-1:0] empty;
      logic [NumHeads-1:0] poison;
      job = jobs[index];
      wait_epoch(job, skip);
      if (skip) continue;
      if (!job.measure && !job.abort_on_add) repeat ($urandom_range(0, 40)) @(negedge clk);

      // Wait for a body row that is not taken, keep the add port busy for a
      // while, and send the abort in the second cycle of the wait.
      if (job.abort_on_add) begin
        int waited;
        waited = 0;
        while (!(acc.avalid && !acc.aready) && epoch == job.epoch && waited < AbortWaitLimit) begin
          @(negedge clk);
          waited++;
        end
        if (acc.avalid && !acc.aready) begin
          add_block_until = cycle + 1 + AddBlockCycles;
          @(negedge clk);
          if (acc.avalid && !acc.aready) abort_arrival = cycle;
        end
      end
      for (int head = 0; head < NumHeads; head++) begin
        runmax[head] = job.runmax[head];
        sums[head]   = job.head_sum[head];
        empty[head]  = job.empty[head];
        poison[head] = job.poison[head];
      end
      head_state.valid = 1'b1;
      head_state.mark = job.head_mark;
      head_state.tag = job.tag;
      head_state.runmax = runmax;
      head_state.sum = sums;
      head_state.empty = empty;
      head_state.poison = poison;
      wait_ready(head_state.ready, job.epoch, taken);
      head_state.valid = 1'b0;
      if (taken && job.head_mark == MARK_ABORT && abort_cycle < 0) abort_cycle = cycle;
    end
  end

  // ACCUMULATOR END EVENT DRIVER
  // The value unit works only on the current job, so rows are written once
  // that job is active and the previous job has read its own.
  initial begin
    acc.evalid = 1'b0;
    wait (rst_n);
    @(negedge clk);
    foreach (jobs[index]) begin
      Job job;
      bit skip;
      bit taken;
      int delay;
      job = jobs[index];
      wait_epoch(job, skip);
      if (skip) continue;
      while (!(compute_job.active && compute_job.tag == job.tag) && epoch == job.epoch) begin
        @(negedge clk);
      end
      if (epoch != job.epoch) continue;
      for (int row = 0; row < AccRows; row++) begin
        for (int lane = 0; lane < AccPerRow; lane++) begin
          acc_memory[row][lane] = (job.op == OP_MERGE) ? random_element() : job.acc_rows[row][lane];
        end
      end
      delay = job.measure ? 200 : (job.run == RUN_RESET_IN_HEADER) ? 2000 : $urandom_range(0, 60);
      for (int wait_cycle = 0; wait_cycle < delay && epoch == job.epoch; wait_cycle++) begin
        @(negedge clk);
      end
      if (epoch != job.epoch) continue;
      acc.evalid = 1'b1;
      acc.emark  = job.event_mark;
      acc.etag   = job.tag;
      wait_ready(acc.eready, job.epoch, taken);
      acc.evalid = 1'b0;
      if (taken) event_cycle = cycle;
      if (taken && job.event_mark == MARK_ABORT && abort_cycle < 0) abort_cycle = cycle;
    end
  end

  // PARTIAL STREAM DRIVER
  task automatic send_beat(Job job, mark_e mark, data_t data, output bit taken);
    if (!job.measure && $urandom_range(0, 3) == 0) begin
      partial_in.valid = 1'b0;
      repeat ($urandom_range(1, 4)) @(negedge clk);
    end
    partial_in.valid = 1'b1;
    partial_in.mark  = mark;
    partial_in.tag   = job.tag;
    partial_in.data  = data;
    wait_ready(partial_in.ready, job.epoch, taken);
    partial_in.valid = 1'b0;
  endtask

  initial begin
    partial_in.valid = 1'b0;
    wait (rst_n);
    @(negedge clk);
    foreach (jobs[index]) begin
      Job job;
      bit skip;
      bit taken;
      int sent;
      job = jobs[index];
      wait_epoch(job, skip);
      if (skip) continue;
      sent  = 0;
      taken = 1'b1;
      if (job.op == OP_MERGE) begin
        for (int record = 0; record < job.part_count && taken; record++) begin
          data_t m_beat;
          data_t l_beat;
          for (int head = 0; head < NumHeads; head++) begin
            m_beat[32*head+:32] = job.record_m[record][head];
            l_beat[32*head+:32] = job.record_l[record][head];
          end
          if (job.partial_mark != MARK_ABORT || sent < job.abort_after_beats) begin
            send_beat(job, MARK_DATA, m_beat, taken);
          end
          sent++;
          if (taken && (job.partial_mark != MARK_ABORT || sent < job.abort_after_beats)) begin
            send_beat(job, MARK_DATA, l_beat, taken);
          end
          sent++;
        end
        for (int record = 0; record < job.part_count && taken; record++) begin
          for (int row = 0; row < job.rows() && taken; row++) begin
            data_t beat;
            for (int lane = 0; lane < AccPerRow; lane++) begin
              beat[32*lane+:32] = job.record_body[record][row][lane];
            end
            if (job.partial_mark != MARK_ABORT || sent < job.abort_after_beats) begin
              send_beat(job, MARK_DATA, beat, taken);
            end
            sent++;
          end
        end
        // All-ones lanes are NaN, so a beat that is not dropped spoils the merged output.
        for (int extra = 0; extra < job.extra_beats && taken; extra++) begin
          send_beat(job, MARK_DATA, '1, taken);
        end
      end
      if (taken) send_beat(job, job.partial_mark, '0, taken);
    end
  end

  // JOB CHECKS
  task automatic check_job(Job job, err_e err, bit nan);
    int job_errors;
    job_errors = 0;
    if (err != job.expect_err) begin
      $error("job %0d: done_err %s, expected %s", job.index, err.name(), job.expect_err.name());
      job_errors++;
    end
    if (nan != job.expect_nan) begin
      $error("job %0d: done_nan %0d, expected %0d", job.index, nan, job.expect_nan);
      job_errors++;
    end
    if (job.abort_on_add) begin
      if (abort_arrival < 0) begin
        $error("job %0d: no body row waited on the add port when the head state abort came",
               job.index);
        job_errors++;
      end else if (arrival_adds != 1) begin
        $error("job %0d: %0d merge adds from the head state abort on, expected one", job.index,
               arrival_adds);
        job_errors++;
      end
    end
    // Only an add already offered may follow an abort on another input
    if (late_adds > 1) begin
      $error("job %0d: %0d merge adds after an abort", job.index, late_adds);
      job_errors++;
    end
    if (job.aborted()) begin
      if (written.num() != 0) begin
        $error("job %0d: aborted job wrote %0d bytes", job.index, written.num());
        job_errors++;
      end
    end else begin
      for (int offset = 0; offset < job.out_bytes(); offset++) begin
        longint unsigned at;
        at = (job.out_addr + 64'(offset)) & AddrMask;
        if (!written.exists(at)) begin
          if (job_errors < 10) $error("job %0d: byte %0d not written", job.index, offset);
          job_errors++;
        end else begin
          if (written[at] != job.expected[offset]) begin
            if (job_errors < 10) begin
              $error("job %0d (op %s G %0d d %0d): byte %0d is %h, expected %h", job.index,
                     job.op.name(), job.heads, job.dim(), offset, written[at],
                     job.expected[offset]);
            end
            job_errors++;
          end
          written.delete(at);
          checked_bytes++;
        end
      end
      if (written.num() != 0) begin
        $error("job %0d: %0d bytes written outside the output", job.index, written.num());
        job_errors++;
      end
      if (w_data_early.size() != 0) begin
        $error("job %0d: %0d W beats without an AW", job.index, w_data_early.size());
        job_errors++;
      end
    end
    written.delete();
    errors += job_errors;
    if (job_errors == 0) begin
      checked_jobs++;
      if (!job.aborted() && job.error_burst < 0) begin
        checked_shape[job.op][job.heads][job.dim128]++;
        if (job.op == OP_MERGE) checked_merge_count[job.part_count]++;
      end
    end
    if (job.expect_err == ERR_WRITE) write_error_jobs++;
    if (job.aborted()) abort_jobs++;
  endtask

  // The block is reset for a few cycles while the job runs. Every output that
  // starts a transfer must be low from the first reset edge on.
  task automatic reset_block();
    @(negedge clk);
    rst_n = 1'b0;
    epoch++;
    compute_job.active = 1'b0;
    #1;
    if (awvalid || wvalid || bready) begin
      $error("AXI valid or ready outputs high in the first reset cycle");
      errors++;
    end
    repeat (3) begin
      @(posedge clk);
      #1;
      if (awvalid || wvalid || bready || compute_job.done || head_state.ready || partial_in.ready
          || acc.avalid || acc.eready || acc.ren) begin
        $error("an output is active during reset");
        errors++;
      end
    end
    @(negedge clk);
    rst_n = 1'b1;
    reset_runs++;
  endtask

  task automatic set_bus(bit quiet, bit stall);
    aw_waits_for_w    = !quiet && $urandom_range(0, 2) == 0;
    aw_ready_percent  = quiet ? 100 : stall ? 30 : 60;
    w_ready_percent   = quiet ? 100 : 75;
    b_delay_max       = quiet ? 2 : stall ? 90 : 12;
    stall_percent     = stall ? 4 : 0;
    add_ready_percent = quiet ? 100 : 70;
  endtask

  // JOB SEQUENCER
  initial begin
    compute_job.active = 1'b0;
    compute_job.tag = '0;
    compute_job.desc = '0;
    build_jobs();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    sweep_rst_n = 1'b1;
    repeat (3) @(negedge clk);
    foreach (jobs[index]) begin
      Job job;
      desc_t desc;
      job = jobs[index];
      desc = '0;
      desc.op = job.op;
      desc.heads = 4'(job.heads);
      desc.dim128 = job.dim128;
      desc.v_scale = job.v_scale;
      desc.out_addr = addr_t'(job.out_addr);
      desc.part_count = 5'(job.part_count);
      set_bus(job.measure, job.stall);
      current_job = job;
      burst_base = total_bursts;
      abort_cycle = -1;
      late_adds = 0;
      abort_arrival = -1;
      arrival_adds = 0;
      adds_seen = 0;
      w_beats_seen = 0;
      compute_job.desc = desc;
      compute_job.tag = job.tag;
      compute_job.active = 1'b1;
      case (job.run)
        RUN_RESET_IN_MERGE: begin
          while (adds_seen < 10) @(negedge clk);
          reset_block();
        end
        RUN_RESET_IN_OUTPUT: begin
          while (w_beats_seen < 3) @(negedge clk);
          reset_block();
        end
        RUN_RESET_IN_HEADER: begin
          repeat (150) @(negedge clk);
          reset_block();
        end
        default: begin
          #1;
          while (!compute_job.done) begin
            @(negedge clk);
            #1;
          end
          check_job(job, compute_job.done_err, compute_job.done_nan);
          if (job.measure) begin
            int tail;
            string from;
            tail = cycle - ((job.op == OP_MERGE) ? last_add_cycle : event_cycle);
            from = (job.op == OP_MERGE) ? "last merge add" : "accumulator end event";
            $display("unit-writeback: tail of %s G %0d d %0d after the %s: %0d cycles",
                     job.op.name(), job.heads, job.dim(), from, tail);
            if (job.op == OP_ATTN_NORM && job.dim128 && tail > TailLimit) begin
              $error("tail of %0d cycles at G = 8, d = 128 is over %0d", tail, TailLimit);
              errors++;
            end
          end
          @(negedge clk);
          compute_job.active = 1'b0;
          repeat ($urandom_range(1, 3)) @(negedge clk);
        end
      endcase
    end
    set_bus(1'b0, 1'b0);
    while (recip_checked < RecipVectors || lane_checked < LaneVectors) @(negedge clk);

    // COVERAGE OF THE TEST PLAN
    for (int heads = 1; heads <= NumHeads; heads++) begin
      for (int dim128 = 0; dim128 < 2; dim128++) begin
        if (checked_shape[OP_ATTN_NORM][heads][dim128] == 0
            || checked_shape[OP_ATTN_PARTIAL][heads][dim128] == 0) begin
          $error("no checked attention job at G %0d, d %0d", heads, (dim128 != 0) ? 128 : 64);
          errors++;
        end
      end
    end
    for (int count = 1; count <= MaxPartials; count++) begin
      if (checked_merge_count[count] == 0) begin
        $error("no checked merge of %0d records", count);
        errors++;
      end
    end
    if (store_full_cycles == 0) begin
      $error("the beat store never filled up");
      errors++;
    end
    if (reset_runs != 4) begin
      $error("%0d resets in mid-traffic, expected 4", reset_runs);
      errors++;
    end
    if (early_beats == 0) begin
      $error("no W beat went out ahead of its AW handshake");
      errors++;
    end

    if (errors != 0) begin
      $fatal(1, "unit-writeback: FAIL, %0d errors over %0d jobs", errors, jobs.size());
    end
    $display(
        "unit-writeback: PASS, %0d jobs checked (%0d with write errors, %0d aborted), %0d resets, %0d bytes",
        checked_jobs, write_error_jobs, abort_jobs, reset_runs, checked_bytes);
    $display("unit-writeback: beat store full in %0d cycles", store_full_cycles);
    $display("unit-writeback: %0d reciprocals and %0d lane products checked", recip_checked,
             lane_checked);
    $finish;
  end

  // SUB-MODULE SWEEPS
  // The reciprocal and the lanes are also driven directly, because a one-ulp
  // error in a weight rarely shows in a BF16 output.
  localparam int unsigned RecipVectors = 4000;
  localparam int unsigned LaneVectors = 80000;
  localparam int unsigned Lanes = 4;

  function automatic int unsigned sweep_operand();
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 10)
      return fp32_bits($urandom_range(0, 1), 0, ($urandom_range(0, 1) == 1) ? $urandom : 0);
    if (pick < 15)
      return fp32_bits($urandom_range(0, 1), 255, ($urandom_range(0, 1) == 1) ? $urandom : 0);
    if (pick < 40)
      return fp32_bits($urandom_range(0, 1), $urandom_range(1, 254), $urandom & 32'h7F_C000);
    if (pick < 50) return fp32_bits($urandom_range(0, 1), $urandom_range(1, 254), 0);
    return fp32_bits($urandom_range(0, 1), $urandom_range(1, 254), $urandom);
  endfunction

  logic recip_in_valid = 1'b0;
  logic recip_in_ready;
  fp32_t recip_in_value;
  logic recip_out_valid;
  fp32_t recip_out_value;
  int recip_checked = 0;
  fp32_t recip_operand;

  rpa_wb_recip u_recip_sweep (
      .clk      (clk),
      .rst_n    (sweep_rst_n),
      .clear    (1'b0),
      .in_valid (recip_in_valid),
      .in_ready (recip_in_ready),
      .in_value (recip_in_value),
      .out_valid(recip_out_valid),
      .out_ready(1'b1),
      .out_value(recip_out_value)
  );

  initial begin
    wait (sweep_rst_n);
    @(negedge clk);
    for (int count = 0; count < RecipVectors; count++) begin
      recip_operand = sweep_operand();
      if (count < 8)
        recip_operand = {
          count[0],
          (count < 2) ? 31'h7F80_0000 : (count < 4) ? 31'd0 : (count < 6) ? 31'd1 : 31'h7F7F_FFFF
        };
      if (count >= 8 && count < 16) recip_operand = {1'b0, 8'(count + 245), 23'h00_0000};
      recip_in_value = recip_operand;
      recip_in_valid = 1'b1;
      #1;
      while (!recip_in_ready) begin
        @(negedge clk);
        #1;
      end
      @(negedge clk);
      recip_in_valid = 1'b0;
      while (!recip_out_valid) @(negedge clk);
      if (recip_out_value != rpa_dpi_recip(recip_operand)) begin
        if (errors < 20) begin
          $error("recip(%h) = %h, expected %h", recip_operand, recip_out_value, rpa_dpi_recip(
                 recip_operand));
        end
        errors++;
      end
      recip_checked++;
      @(negedge clk);
    end
  end

  logic lane_in_valid = 1'b0;
  fp32_t [Lanes-1:0] lane_in_a;
  fp32_t lane_in_b;
  logic lane_in_bf16;
  logic lane_out_valid;
  fp32_t [Lanes-1:0] lane_out_word;
  rpa_fp32_pkg::fp32_operand_t lane_out_weight;
  logic lane_out_bf16;
  logic [31:0] lane_in_side;
  logic [31:0] lane_out_side;
  fp32_t [Lanes-1:0] lane_sent_a[$];
  fp32_t lane_sent_b[$];
  bit lane_sent_bf16[$];
  int lane_checked = 0;

  rpa_wb_lanes #(
      .Lanes    (Lanes),
      .SideWidth(32)
  ) u_lane_sweep (
      .clk      (clk),
      .rst_n    (sweep_rst_n),
      .clear    (1'b0),
      .in_valid (lane_in_valid),
      .in_a     (lane_in_a),
      .in_b     (rpa_fp32_pkg::fp32_unpack(lane_in_b)),
      .in_bf16  (lane_in_bf16),
      .in_side  (lane_in_side),
      .out_valid(lane_out_valid),
      .out_word  (lane_out_word),
      .out_weight(lane_out_weight),
      .out_bf16 (lane_out_bf16),
      .out_side (lane_out_side)
  );

  // Some products are steered into the subnormal and overflow ranges of both formats.
  initial begin
    wait (sweep_rst_n);
    @(negedge clk);
    for (int count = 0; count < LaneVectors / Lanes; count++) begin
      fp32_t [Lanes-1:0] a;
      fp32_t b;
      bit bf16;
      b = sweep_operand();
      bf16 = $urandom_range(0, 2) != 0;
      for (int lane = 0; lane < Lanes; lane++) begin
        a[lane] = sweep_operand();
        if (lane >= 2 && b[30:23] != 0 && b[30:23] != 8'hFF && a[lane][30:23] != 0
            && a[lane][30:23] != 8'hFF) begin
          a[lane][30:23] = 8'(int'(lane == 2 ? 127 - 130 + 127 : 127 + 128 - 1 + 127)
              - int'(b[30:23]) + $urandom_range(0, 30) - 15);
        end
      end
      lane_in_valid = 1'b1;
      lane_in_a = a;
      lane_in_b = b;
      lane_in_bf16 = bf16;
      lane_in_side = count;
      lane_sent_a.push_back(a);
      lane_sent_b.push_back(b);
      lane_sent_bf16.push_back(bf16);
      @(negedge clk);
    end
    lane_in_valid = 1'b0;
  end

  always @(posedge clk) begin
    if (sweep_rst_n && lane_out_valid) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        fp32_t expected;
        if (lane_sent_bf16[0]) begin
          expected = {16'h0000, rpa_dpi_bf16_product(lane_sent_a[0][lane], lane_sent_b[0])};
        end else begin
          expected = rpa_dpi_fp32_mul(lane_sent_a[0][lane], lane_sent_b[0]);
        end
        if (lane_out_word[lane] != expected || lane_out_bf16 != lane_sent_bf16[0]) begin
          if (errors < 20) begin
            $error("lane %s(%h * %h) = %h, expected %h", lane_sent_bf16[0] ? "bf16" : "fp32",
                   lane_sent_a[0][lane], lane_sent_b[0], lane_out_word[lane], expected);
          end
          errors++;
        end
      end
      lane_checked += Lanes;

      // Lane 0 also gives the product to 24 bits with no exponent limit
      begin
        int unsigned flags;
        int unsigned sig;
        int exp;
        rpa_fp32_pkg::fp32_operand_t seen;
        seen = lane_out_weight;
        rpa_dpi_weight(lane_sent_b[0], lane_sent_a[0][0], flags, sig, exp);
        if ({seen.nan, seen.infinite, seen.zero, seen.sign} != 4'(flags)
            || (flags[3:1] == 3'b000 && (seen.sig != 24'(sig) || int'(seen.exponent) != exp))) begin
          if (errors < 20) begin
            $error("lane weight(%h * %h) = flags %b sig %h exp %0d, expected flags %b sig %h exp %0d",
                   lane_sent_b[0], lane_sent_a[0][0], {seen.nan, seen.infinite, seen.zero, seen.sign},
                   seen.sig, seen.exponent, 4'(flags), sig, exp);
          end
          errors++;
        end
      end
      void'(lane_sent_a.pop_front());
      void'(lane_sent_b.pop_front());
      void'(lane_sent_bf16.pop_front());
    end
  end

  // WATCHDOG
  initial begin
    repeat (CycleLimit) @(posedge clk);
    $fatal(1, "unit-writeback: watchdog expired at cycle %0d", cycle);
  end

endmodule
