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

  localparam int unsigned CycleLimit = 3_000_000;
  localparam int unsigned AddLatency = 4;
  localparam int unsigned RandomJobs = 40;
  localparam longint unsigned AddrMask = (64'd1 << AddrWidth) - 1;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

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
  class Job;
    int index;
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
      int unsigned weight;
      zero   = job.empty[head] || job.head_sum[head] == 0;
      weight = rpa_dpi_fp32_mul(job.v_scale, rpa_dpi_recip(job.head_sum[head]));
      for (int elem = 0; elem < job.dim(); elem++) begin
        shortint unsigned value;
        if (job.poison[head]) value = 16'h7FC0;
        else if (zero) value = 0;
        else value = rpa_dpi_bf16_product(acc_element(job, head, elem), weight);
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
      int unsigned weight;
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
      weight = rpa_dpi_recip(total);
      for (int elem = 0; elem < job.dim(); elem++) begin
        shortint unsigned value;
        if (poisoned) value = 16'h7FC0;
        else if (!any) value = 0;
        else value = rpa_dpi_bf16_product(sums[elem], weight);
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

    // Random jobs
    for (int count = 0; count < RandomJobs; count++) begin
      op_e op;
      int heads;
      longint unsigned base;
      int pick;
      pick = $urandom_range(0, 2);
      op = (pick == 0) ? OP_ATTN_NORM : (pick == 1) ? OP_ATTN_PARTIAL : OP_MERGE;
      heads = $urandom_range(1, 8);
      base = {$urandom_range(0, 255), $urandom} & ~64'hFF;
      if (op != OP_ATTN_PARTIAL && $urandom_range(0, 1) == 1) base += 128;
      job = new_job(op, heads, $urandom_range(0, 1) == 1, base);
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

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (acc.ren) begin
      for (int lane = 0; lane < AccPerRow; lane++)
      read_stage[32*lane+:32] <= acc_memory[acc.raddr][lane];
    end
    acc.rdata <= read_stage;
  end

  always @(posedge clk) begin
    acc.aready <= rst_n && ($urandom_range(0, 99) < 70);
    if (rst_n && acc.avalid && acc.aready) begin
      add_due.push_back(cycle + AddLatency);
      add_rows.push_back(acc.arow);
      add_inputs.push_back(acc.adata);
      add_shifts.push_back(acc.ashift);
      add_fresh.push_back(acc.afresh);
      if (abort_cycle >= 0 && cycle >= abort_cycle) late_adds++;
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
    acc.busy <= rst_n && (add_due.size() != 0);
  end

  // AXI WRITE SLAVE
  longint unsigned aw_addr[$];
  int aw_len[$];
  int aw_job_burst[$];
  int beat_in_burst = 0;
  int b_due[$];
  logic [1:0] b_resp[$];
  byte unsigned written[longint unsigned];
  int total_bursts = 0;
  int burst_base = 0;
  Job current_job;

  always @(posedge clk) begin
    awready <= rst_n && ($urandom_range(0, 99) < 60);
    wready  <= rst_n && ($urandom_range(0, 99) < 75);
    if (rst_n && awvalid && awready) begin
      aw_addr.push_back(64'(awaddr));
      aw_len.push_back(32'(awlen));
      aw_job_burst.push_back(total_bursts);
      total_bursts <= total_bursts + 1;
    end
    if (rst_n && wvalid && wready) begin
      if (aw_addr.size() == 0) begin
        $error("W beat without an accepted AW");
        errors++;
      end else begin
        longint unsigned address;
        address = aw_addr[0] + 32 * beat_in_burst;
        for (int byte_index = 0; byte_index < BeatBytes; byte_index++) begin
          longint unsigned at;
          at = (address + 64'(byte_index)) & AddrMask;
          if (written.exists(at)) begin
            $error("byte %h written twice", at);
            errors++;
          end
          written[at] = wdata[8*byte_index+:8];
        end
        if (wlast != (beat_in_burst == aw_len[0])) begin
          $error("wlast %0d on beat %0d of a %0d-beat burst", wlast, beat_in_burst, aw_len[0] + 1);
          errors++;
        end
        if (beat_in_burst == aw_len[0]) begin
          bit inject;
          inject = current_job != null && aw_job_burst[0] == burst_base + current_job.error_burst;
          b_due.push_back(cycle + $urandom_range(1, 12));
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
    if (rst_n && bvalid && bready) begin
      void'(b_due.pop_front());
      void'(b_resp.pop_front());
      bvalid <= 1'b0;
    end else if (!bvalid && b_due.size() != 0 && b_due[0] <= cycle) begin
      bvalid <= 1'b1;
      bresp  <= b_resp[0];
    end
    if (!rst_n) bvalid <= 1'b0;
  end

  assign bid = '0;

  // Drivers change their signals at the falling edge and sample them there
  // once they have settled, then step past the rising edge of the transfer.
  task automatic wait_ready(ref logic ready);
    #1;
    while (!ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    @(negedge clk);
  endtask

  // HEAD STATE DRIVER
  initial begin
    head_state.valid = 1'b0;
    wait (rst_n);
    @(negedge clk);
    foreach (jobs[index]) begin
      Job job;
      runmax_t [NumHeads-1:0] runmax;
      fp32_t [NumHeads-1:0] sums;
      logic [NumHeads-1:0] empty;
      logic [NumHeads-1:0] poison;
      job = jobs[index];
      repeat ($urandom_range(0, 40)) @(negedge clk);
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
      wait_ready(head_state.ready);
      head_state.valid = 1'b0;
      if (job.head_mark == MARK_ABORT && abort_cycle < 0) abort_cycle = cycle;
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
      job = jobs[index];
      while (!(compute_job.active && compute_job.tag == job.tag)) @(negedge clk);
      for (int row = 0; row < AccRows; row++) begin
        for (int lane = 0; lane < AccPerRow; lane++) begin
          acc_memory[row][lane] = (job.op == OP_MERGE) ? random_element() : job.acc_rows[row][lane];
        end
      end
      repeat ($urandom_range(0, 60)) @(negedge clk);
      acc.evalid = 1'b1;
      acc.emark  = job.event_mark;
      acc.etag   = job.tag;
      wait_ready(acc.eready);
      acc.evalid = 1'b0;
      if (job.event_mark == MARK_ABORT && abort_cycle < 0) abort_cycle = cycle;
    end
  end

  // PARTIAL STREAM DRIVER
  task automatic send_beat(mark_e mark, tag_t tag, data_t data);
    if ($urandom_range(0, 3) == 0) begin
      partial_in.valid = 1'b0;
      repeat ($urandom_range(1, 4)) @(negedge clk);
    end
    partial_in.valid = 1'b1;
    partial_in.mark  = mark;
    partial_in.tag   = tag;
    partial_in.data  = data;
    wait_ready(partial_in.ready);
    partial_in.valid = 1'b0;
  endtask

  initial begin
    partial_in.valid = 1'b0;
    wait (rst_n);
    @(negedge clk);
    foreach (jobs[index]) begin
      Job job;
      int sent;
      job  = jobs[index];
      sent = 0;
      if (job.op == OP_MERGE) begin
        for (int record = 0; record < job.part_count; record++) begin
          data_t m_beat;
          data_t l_beat;
          for (int head = 0; head < NumHeads; head++) begin
            m_beat[32*head+:32] = job.record_m[record][head];
            l_beat[32*head+:32] = job.record_l[record][head];
          end
          if (job.partial_mark != MARK_ABORT || sent < job.abort_after_beats)
            send_beat(MARK_DATA, job.tag, m_beat);
          sent++;
          if (job.partial_mark != MARK_ABORT || sent < job.abort_after_beats)
            send_beat(MARK_DATA, job.tag, l_beat);
          sent++;
        end
        for (int record = 0; record < job.part_count; record++) begin
          for (int row = 0; row < job.rows(); row++) begin
            data_t beat;
            for (int lane = 0; lane < AccPerRow; lane++) begin
              beat[32*lane+:32] = job.record_body[record][row][lane];
            end
            if (job.partial_mark != MARK_ABORT || sent < job.abort_after_beats) begin
              send_beat(MARK_DATA, job.tag, beat);
            end
            sent++;
          end
        end
      end
      send_beat(job.partial_mark, job.tag, '0);
    end
  end

  // COMPUTE JOB DRIVER AND CHECKS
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
    // Only the two adds already queued may follow an abort on another input
    if (late_adds > 2) begin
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
    end
    written.delete();
    errors += job_errors;
    if (job_errors == 0) checked_jobs++;
    if (job.expect_err == ERR_WRITE) write_error_jobs++;
    if (job.aborted()) abort_jobs++;
  endtask

  initial begin
    compute_job.active = 1'b0;
    compute_job.tag = '0;
    compute_job.desc = '0;
    build_jobs();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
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
      current_job = job;
      burst_base = total_bursts;
      abort_cycle = -1;
      late_adds = 0;
      compute_job.desc = desc;
      compute_job.tag = job.tag;
      compute_job.active = 1'b1;
      wait_ready(compute_job.done);
      check_job(job, compute_job.done_err, compute_job.done_nan);
      compute_job.active = 1'b0;
      repeat ($urandom_range(1, 3)) @(negedge clk);
    end
    while (recip_checked < RecipVectors || round_checked < RoundVectors) @(negedge clk);
    if (errors != 0) begin
      $fatal(1, "unit-writeback: FAIL, %0d errors over %0d jobs", errors, jobs.size());
    end
    $display(
        "unit-writeback: PASS, %0d jobs (%0d with write errors, %0d aborted), %0d bytes checked",
        checked_jobs, write_error_jobs, abort_jobs, checked_bytes);
    $display("unit-writeback: %0d reciprocals and %0d BF16 products checked", recip_checked,
             round_checked);
    $finish;
  end

  // SUB-MODULE SWEEPS
  // The reciprocal and the BF16 product are also driven directly, because a
  // one-ulp error in a weight rarely shows in a BF16 output.
  localparam int unsigned RecipVectors = 4000;
  localparam int unsigned RoundVectors = 40000;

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
      .rst_n    (rst_n),
      .in_valid (recip_in_valid),
      .in_ready (recip_in_ready),
      .in_value (recip_in_value),
      .out_valid(recip_out_valid),
      .out_value(recip_out_value)
  );

  initial begin
    wait (rst_n);
    @(negedge clk);
    for (int count = 0; count < RecipVectors; count++) begin
      recip_operand = sweep_operand();
      if (count < 8)
        recip_operand = {
          count[0],
          (count < 2) ? 31'h7F80_0000 : (count < 4) ? 31'd0 : (count < 6) ? 31'd1 : 31'h7F7F_FFFF
        };
      recip_in_value = recip_operand;
      recip_in_valid = 1'b1;
      wait_ready(recip_in_ready);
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

  logic round_in_valid = 1'b0;
  data_t round_in_row;
  fp32_t round_in_weight;
  logic round_out_valid;
  logic [AccPerRow-1:0][15:0] round_out_row;
  logic [31:0] round_in_side;
  logic [31:0] round_out_side;
  data_t round_rows[$];
  fp32_t round_weights[$];
  int round_checked = 0;

  rpa_wb_round #(
      .SideWidth(32)
  ) u_round_sweep (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (round_in_valid),
      .in_row   (round_in_row),
      .in_weight(round_in_weight),
      .in_side  (round_in_side),
      .out_valid(round_out_valid),
      .out_row  (round_out_row),
      .out_side (round_out_side)
  );

  initial begin
    wait (rst_n);
    @(negedge clk);
    for (int count = 0; count < RoundVectors / AccPerRow; count++) begin
      data_t row;
      fp32_t weight;
      weight = sweep_operand();
      for (int lane = 0; lane < AccPerRow; lane++) begin
        row[32*lane+:32] = sweep_operand();
        // Steer some products into the BF16 subnormal and overflow ranges
        if (lane >= 6 && weight[30:23] != 0 && weight[30:23] != 8'hFF) begin
          row[32*lane+23+:8] = 8'(int'(lane == 6 ? 127 - 130 + 127 : 127 + 128 - 1 + 127)
              - int'(weight[30:23]) + $urandom_range(0, 8) - 4);
        end
      end
      round_in_valid = 1'b1;
      round_in_row = row;
      round_in_weight = weight;
      round_in_side = count;
      round_rows.push_back(row);
      round_weights.push_back(weight);
      @(negedge clk);
    end
    round_in_valid = 1'b0;
  end

  always @(posedge clk) begin
    if (rst_n && round_out_valid) begin
      if (int'(round_out_side) != round_checked / AccPerRow) begin
        $error("round sweep out of order");
        errors++;
      end
      for (int lane = 0; lane < AccPerRow; lane++) begin
        shortint unsigned expected;
        expected = rpa_dpi_bf16_product(round_rows[0][32*lane+:32], round_weights[0]);
        if (round_out_row[lane] != expected) begin
          if (errors < 20) begin
            $error("bf16(%h * %h) = %h, expected %h", round_rows[0][32*lane+:32], round_weights[0],
                   round_out_row[lane], expected);
          end
          errors++;
        end
      end
      round_checked += AccPerRow;
      void'(round_rows.pop_front());
      void'(round_weights.pop_front());
    end
  end

  // WATCHDOG
  initial begin
    repeat (CycleLimit) @(posedge clk);
    $fatal(1, "unit-writeback: watchdog expired at cycle %0d", cycle);
  end

endmodule
