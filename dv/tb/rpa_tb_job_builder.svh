typedef struct {
  int exp_lo;            // unbiased exponent range of normal elements
  int exp_hi;
  int sign_mode;         // 0 random, 1 positive, 2 negative
  int special_permille;
  int special_mask;      // 1 NaN, 2 infinity, 4 subnormal, 8 zero
} elem_profile_t;

localparam int SpecialNan = 1;
localparam int SpecialInf = 2;
localparam int SpecialSubnormal = 4;
localparam int SpecialZero = 8;

class rpa_tb_job_builder;
  longint cursor;
  elem_profile_t query_profile;
  elem_profile_t key_profile;
  elem_profile_t value_profile;
  int masked_special_permille = 150;
  int stride_pad_max = 2;
  bit duplicate_page;  // two table entries name one physical page
  int page_repeat = 0;  // above 0, logical page i reuses the physical page of page i mod page_repeat
  bit odd_half_out;  // 128-aligned outputs at an odd 128-byte offset
  bit odd_half_query;
  bit [31:0] k_scale = 32'h0;  // zero picks a random scale
  bit [31:0] v_scale = 32'h0;
  longint page_number_base = 0;  // added to every physical page number

  function new(longint base);
    cursor = base;
    query_profile = '{
        exp_lo: -3,
        exp_hi: 1,
        sign_mode: 0,
        special_permille: 0,
        special_mask: 0
    };
    key_profile = '{exp_lo: -3, exp_hi: 2, sign_mode: 0, special_permille: 0, special_mask: 0};
    value_profile = '{
        exp_lo: -3,
        exp_hi: 2,
        sign_mode: 0,
        special_permille: 0,
        special_mask: 0
    };
  endfunction

  function longint alloc(longint bytes, longint align);
    longint addr;
    cursor = align_up(cursor + 256 * rand_range(0, 4), align);
    addr   = cursor;
    cursor += bytes;
    return addr & AddrMask;
  endfunction

  function void fill(longint addr, int count, int fmt, elem_profile_t profile);
    int bias = fmt == 1 ? 127 : 7;
    int max_field = fmt == 1 ? 254 : 15;
    int lo = profile.exp_lo + bias;
    int hi = profile.exp_hi + bias;
    if (lo < 1) lo = 1;
    if (hi > max_field) hi = max_field;
    tb_mem_fill(addr, count, fmt, lo, hi, profile.sign_mode, profile.special_permille,
                profile.special_mask, int'($urandom));
  endfunction

  function void fill_garbage(longint addr, int count, int fmt);
    elem_profile_t garbage = '{
        exp_lo: -10,
        exp_hi: 10,
        sign_mode: 0,
        special_permille: masked_special_permille,
        special_mask: SpecialNan | SpecialInf | SpecialSubnormal
    };
    fill(addr, count, fmt, garbage);
  endfunction

  function bit [31:0] pick_k_scale();
    return k_scale != 0 ? k_scale : rand_fp32(125, 127, 1'b0);
  endfunction

  function bit [31:0] pick_v_scale();
    if (v_scale != 0) return v_scale;
    return chance(30) ? 32'h3F80_0000 : rand_fp32(126, 129, 1'b0);
  endfunction

  function longint alloc_out(int op, int bytes);
    longint addr;
    if (op == 1) addr = alloc(bytes, 256);
    else begin
      addr = alloc(bytes + 128, 256);
      if (odd_half_out || chance(50)) addr += 128;
    end
    tb_mem_fill_bytes(addr, bytes, int'($urandom));
    return addr;
  endfunction

  // ATTENTION JOBS
  function rpa_tb_job attention(string name, int copy, int op, int fmt, int head_dim, int heads,
                                int unsigned tok_begin, int unsigned tok_end,
                                int unsigned win_begin = 0);
    rpa_tb_job job = new(name);
    int elem_bytes = fmt == 1 ? 2 : 1;
    int row_bytes = head_dim * elem_bytes;
    int page_bytes = 16 * row_bytes;
    longint first = tok_begin > win_begin ? tok_begin : win_begin;
    bit empty = first >= longint'(tok_end);
    longint first_page = empty ? 0 : first / 16;
    longint last_page = empty ? 0 : (longint'(tok_end) - 1) / 16;
    int num_pages = empty ? 0 : int'(last_page - first_page + 1);
    int pool = 2 * num_pages + rand_range(1, 12);
    int order[$];
    longint physical[];
    bit [15:0] rows_used[longint];
    int unsigned stride = page_bytes + 256 * rand_range(0, stride_pad_max);
    longint table_addr;
    longint k_base;
    longint v_base;
    longint query;

    job.copy = copy;
    job.set_cfg(op, fmt, head_dim, heads, 1'b0);
    job.regs[REG_TOK_BEGIN] = tok_begin;
    job.regs[REG_TOK_END]   = tok_end;
    job.regs[REG_WIN_BEGIN] = win_begin;

    // physical pages
    for (int i = 0; i < pool; i++) order.push_back(i);
    order.shuffle();
    physical = new[num_pages];
    foreach (physical[i]) physical[i] = page_number_base + order[i];
    if (duplicate_page && num_pages >= 2) physical[num_pages-1] = physical[0];
    if (page_repeat > 0) foreach (physical[i]) physical[i] = physical[i%page_repeat];

    // block table
    table_addr = alloc(4 * (last_page + 1) + 256, 256);
    foreach (physical[i]) tb_mem_write32(table_addr + 4 * (first_page + i), int'(physical[i]));
    job.set_addr(REG_BT_LO, table_addr);

    // K and V pages
    // Rows that no attended token uses get NaN and infinity, which must not
    // reach any output. Large page numbers move the base down, so the used
    // pages still land in the allocated region modulo 2^40.
    job.k_span = longint'(pool) * stride;
    job.k_region = alloc(job.k_span, 256);
    k_base = (job.k_region - page_number_base * stride) & AddrMask;
    v_base = (alloc(job.k_span, 256) - page_number_base * stride) & AddrMask;
    foreach (physical[i]) begin
      if (!rows_used.exists(physical[i])) rows_used[physical[i]] = '0;
      for (int row = 0; row < 16; row++) begin
        longint token = (first_page + i) * 16 + row;
        if (token >= first && token < longint'(tok_end)) rows_used[physical[i]][row] = 1'b1;
      end
    end
    foreach (rows_used[page]) begin
      for (int row = 0; row < 16; row++) begin
        longint k_row = k_base + page * stride + row * row_bytes;
        longint v_row = v_base + page * stride + row * row_bytes;
        if (rows_used[page][row]) begin
          fill(k_row, head_dim, fmt, key_profile);
          fill(v_row, head_dim, fmt, value_profile);
        end else begin
          fill_garbage(k_row, head_dim, fmt);
          fill_garbage(v_row, head_dim, fmt);
        end
      end
    end
    job.set_addr(REG_K_LO, k_base);
    job.set_addr(REG_V_LO, v_base);
    job.regs[REG_PAGE_STRIDE] = stride;

    // query and output
    query = alloc(2 * heads * head_dim + 128, 256);
    if (odd_half_query || chance(50)) query += 128;
    fill(query, heads * head_dim, 1, query_profile);
    job.set_addr(REG_Q_LO, query);
    job.set_addr(REG_OUT_LO, alloc_out(op, job.out_bytes()));
    job.regs[REG_K_SCALE] = pick_k_scale();
    job.regs[REG_V_SCALE] = pick_v_scale();

    // fields that attention does not use
    job.set_addr(REG_PART_LO, {8'($urandom), 32'($urandom)});
    job.regs[REG_PART_COUNT]  = $urandom_range(31, 0);
    job.regs[REG_PART_STRIDE] = $urandom;
    return job;
  endfunction

  // MERGE JOBS
  function longint alloc_records(int count, int head_dim, int heads, output int unsigned stride);
    stride = int'(align_up(256 + 4 * heads * head_dim, 256)) + 256 * rand_range(0, 1);
    return alloc(longint'(count) * stride, 256);
  endfunction

  // A partial record written by the testbench. kind 0 makes every head
  // contribute, kind 1 leaves every head empty and kind 2 mixes empty,
  // poisoned and non-contributing heads in.
  function void synth_record(longint addr, int head_dim, int heads, int kind);
    for (int h = 0; h < NumHeads; h++) begin
      bit [31:0] m = 32'hFF80_0000;
      bit [31:0] l = 32'h0;
      int head_kind = kind == 2 ? rand_range(0, 5) : (kind == 1 ? 1 : 0);
      if (h < heads) begin
        case (head_kind)
          1: ;
          2: begin
            m = 32'h7FC0_0000;
            l = rand_fp32(127, 133, 1'b0);
          end
          3: m = rand_fp32(128, 132, 1'b1);
          4: begin
            m = rand_fp32(128, 133, 1'b1);
            l = 32'h7FC0_0000;
          end
          default: begin
            m = rand_fp32(120, 132, 1'b1);
            l = rand_fp32(127, 134, 1'b0);
          end
        endcase
      end
      tb_mem_write32(addr + 4 * h, int'(m));
      tb_mem_write32(addr + 32 + 4 * h, int'(l));
      for (int j = 0; j < head_dim; j++) begin
        bit [31:0] body = 32'h0;
        if (h < heads && head_kind != 1) body = rand_fp32(118, 134, 1'b1);
        if (h < heads) tb_mem_write32(addr + 256 + 4 * (h * head_dim + j), int'(body));
      end
    end
    for (int b = 64; b < 256; b += 4) tb_mem_write32(addr + b, 0);
  endfunction

  function rpa_tb_job merge(string name, int copy, int head_dim, int heads, longint part_addr,
                            int count, int unsigned part_stride);
    rpa_tb_job job = new(name);
    job.copy = copy;
    job.set_cfg(2, rand_range(0, 1), head_dim, heads, 1'b0);
    job.set_addr(REG_PART_LO, part_addr);
    job.regs[REG_PART_COUNT]  = count;
    job.regs[REG_PART_STRIDE] = part_stride;
    job.set_addr(REG_OUT_LO, alloc_out(2, 2 * heads * head_dim));

    // fields that a merge does not use
    job.regs[REG_TOK_BEGIN] = $urandom;
    job.regs[REG_TOK_END]   = $urandom;
    job.regs[REG_WIN_BEGIN] = $urandom;
    job.set_addr(REG_BT_LO, {8'($urandom), 32'($urandom)});
    job.set_addr(REG_K_LO, {8'($urandom), 32'($urandom)});
    job.set_addr(REG_V_LO, {8'($urandom), 32'($urandom)});
    job.regs[REG_PAGE_STRIDE] = $urandom;
    job.regs[REG_K_SCALE] = $urandom;
    job.regs[REG_V_SCALE] = $urandom;
    job.set_addr(REG_Q_LO, {8'($urandom), 32'($urandom)});
    return job;
  endfunction
endclass
