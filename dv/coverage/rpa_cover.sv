module rpa_cover
  import rpa_pkg::*;
  import rpa_tb_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    s_apb_psel,
    input logic                    s_apb_penable,
    input logic                    s_apb_pwrite,
    input logic [ApbAddrWidth-1:0] s_apb_paddr,
    input logic [            31:0] s_apb_pwdata,
    input logic [             3:0] s_apb_pstrb,
    input logic [            31:0] s_apb_prdata,
    input logic                    s_apb_pready,
    input logic                    s_apb_pslverr,
    input logic                    m_axi_arvalid,
    input logic                    m_axi_arready,
    input logic [     IdWidth-1:0] m_axi_arid,
    input logic [   AddrWidth-1:0] m_axi_araddr,
    input logic [             7:0] m_axi_arlen,
    input logic                    m_axi_rvalid,
    input logic                    m_axi_rready,
    input logic [     IdWidth-1:0] m_axi_rid,
    input logic [   DataWidth-1:0] m_axi_rdata,
    input logic [             1:0] m_axi_rresp,
    input logic                    m_axi_rlast,
    input logic                    m_axi_awvalid,
    input logic                    m_axi_awready,
    input logic [   AddrWidth-1:0] m_axi_awaddr,
    input logic [             7:0] m_axi_awlen,
    input logic                    m_axi_wvalid,
    input logic                    m_axi_wready,
    input logic [   DataWidth-1:0] m_axi_wdata,
    input logic                    m_axi_wlast,
    input logic                    m_axi_bvalid,
    input logic                    m_axi_bready,
    input logic [             1:0] m_axi_bresp,
    input logic                    irq
);

  import "DPI-C" function int rpa_cover_job_facts(
    input int cfg,
    input int tok_begin,
    input int tok_end,
    input int win_begin,
    input longint bt_addr,
    input longint k_base,
    input longint v_base,
    input int page_stride,
    input int k_scale,
    input longint q_addr
  );

  localparam int FactShiftWide = 1;
  localparam int FactSharedPage = 2;
  localparam int FactMaskedNanValue = 4;
  localparam int FactUnderflowSpecialValue = 8;
  localparam longint TokensPerPage = longint'(PageTokens);
  localparam longint ShortJobTokens = 4 * TokensPerPage;
  localparam fp32_t Fp32One = 32'h3F80_0000;

  // EVENTS
  typedef enum int {
    EV_ONE_TOKEN,
    EV_TOKENS_17,
    EV_WINDOW_IN_PAGE,
    EV_RANGE_IN_PAGE,
    EV_EMPTY_RANGE,
    EV_WINDOW_MASKS_ALL,
    EV_ODD_HEADS_D64,
    EV_SHIFT_ABOVE_150,
    EV_SHARED_PAGE,
    EV_NAN_FLAG,
    EV_UNUSED_MERGE_FIELDS,
    EV_UNUSED_ATTENTION_FIELDS,
    EV_MERGE_VALUE_SCALE,
    EV_POISONED_HEAD,
    EV_EMPTY_HEAD,
    EV_MERGE_EMPTY_RECORD,
    EV_READ_ERROR_TABLE,
    EV_READ_ERROR_QUERY,
    EV_READ_ERROR_KV,
    EV_READ_ERROR_PARTIAL,
    EV_WRITE_ERROR,
    EV_JOB_READ_ERROR,
    EV_JOB_WRITE_ERROR,
    EV_REUSE_AFTER_READ_ERROR,
    EV_QUEUE_FULL_REFUSED,
    EV_RETIRE_REFUSED,
    EV_UNMAPPED_ACCESS,
    EV_STROBE_REFUSED,
    EV_BF16_BEHIND_FP8,
    EV_SHORT_WRITE_BURST,
    EV_WRITE_OFF_BLOCK,
    EV_READS_32,
    EV_WRITES_4,
    EV_INTERLEAVED_BEATS,
    EV_RESET_WITH_READS,
    EV_RESET_WITH_WRITES,
    EV_APB_AFTER_RESET,
    EV_TABLE_AHEAD,
    EV_MASKED_NAN_VALUE,
    EV_UNDERFLOW_SPECIAL_VALUE,
    EV_DESC_ERROR_BEHIND_RUNNING,
    EV_SHORT_JOBS_OVERLAP
  } event_e;

  typedef enum int {
    BAD_OP,
    BAD_FORMAT,
    BAD_DIM,
    BAD_HEADS,
    BAD_TOKEN_ORDER,
    BAD_TABLE_ALIGN,
    BAD_KEY_ALIGN,
    BAD_VALUE_ALIGN,
    BAD_STRIDE_ALIGN,
    BAD_QUERY_ALIGN,
    BAD_OUTPUT_ALIGN,
    BAD_PARTIAL_OUTPUT_ALIGN,
    BAD_PART_COUNT,
    BAD_PART_ADDR_ALIGN,
    BAD_PART_STRIDE_ALIGN,
    NUM_CHECKS
  } check_e;

  typedef enum int {
    READ_TABLE,
    READ_QUERY,
    READ_KV,
    READ_PARTIAL,
    READ_OTHER
  } read_kind_e;

  typedef logic [NumDescRegs-1:0][31:0] regs_t;
  typedef logic [NUM_CHECKS-1:0] checks_t;

  typedef struct {
    regs_t       desc;
    logic [31:0] status;
    bit          done_seen;
    int          facts;
    longint      table_left;      // bytes not yet requested
    longint      query_left;
    longint      page_left;
    longint      partial_left;
    bit          table_started;
    int          in_flight;       // bursts whose last beat has not returned
    bit          closed;          // a read of the job returned an error
    bit          faulty;          // descriptor error
    bit          short_job;
    bit          behind_running;  // queued while an earlier job was reading
  } entry_t;

  typedef struct {
    read_kind_e kind;
    int         entry;
    bit         record_header;
    int         beat;
    bit         error;
    int         owner;
  } read_burst_t;

  typedef struct {
    bit header;
    int heads;
    int beat;
  } write_burst_t;

  // COVERGROUPS
  covergroup cg_attention_job with function sample (int op, int format, bit dim128, int heads);
    cp_op: coverpoint op {bins normalized = {OP_ATTN_NORM}; bins partial = {OP_ATTN_PARTIAL};}
    cp_format: coverpoint format {bins fp8 = {FMT_FP8}; bins bf16 = {FMT_BF16};}
    cp_dim: coverpoint dim128 {bins d64 = {0}; bins d128 = {1};}
    cp_heads: coverpoint heads {bins g1 = {1}; bins g2_7 = {[2 : 7]}; bins g8 = {8};}
    x_class: cross cp_op, cp_format, cp_dim, cp_heads;
  endgroup

  covergroup cg_merge_job with function sample (bit dim128, int heads, int records);
    cp_dim: coverpoint dim128 {bins d64 = {0}; bins d128 = {1};}
    cp_heads: coverpoint heads {bins g1 = {1}; bins g2_7 = {[2 : 7]}; bins g8 = {8};}
    cp_records: coverpoint records {
      bins one = {1}; bins several = {[2 : MaxPartials - 1]}; bins sixteen = {MaxPartials};
    }
    x_class: cross cp_dim, cp_heads;
  endgroup

  covergroup cg_descriptor_error with function sample (check_e check);
    cp_check: coverpoint check {
      bins op = {BAD_OP};
      bins format = {BAD_FORMAT};
      bins dim = {BAD_DIM};
      bins heads = {BAD_HEADS};
      bins token_order = {BAD_TOKEN_ORDER};
      bins table_align = {BAD_TABLE_ALIGN};
      bins key_align = {BAD_KEY_ALIGN};
      bins value_align = {BAD_VALUE_ALIGN};
      bins stride_align = {BAD_STRIDE_ALIGN};
      bins query_align = {BAD_QUERY_ALIGN};
      bins output_align = {BAD_OUTPUT_ALIGN};
      bins partial_output_align = {BAD_PARTIAL_OUTPUT_ALIGN};
      bins part_count = {BAD_PART_COUNT};
      bins part_addr_align = {BAD_PART_ADDR_ALIGN};
      bins part_stride_align = {BAD_PART_STRIDE_ALIGN};
    }
  endgroup

  covergroup cg_event with function sample (event_e kind);
    cp_event: coverpoint kind {
      bins one_token = {EV_ONE_TOKEN};
      bins tokens_17 = {EV_TOKENS_17};
      bins window_start_in_page = {EV_WINDOW_IN_PAGE};
      bins range_start_in_page = {EV_RANGE_IN_PAGE};
      bins empty_range = {EV_EMPTY_RANGE};
      bins window_masks_every_token = {EV_WINDOW_MASKS_ALL};
      bins odd_heads_d64_output = {EV_ODD_HEADS_D64};
      bins shift_above_150 = {EV_SHIFT_ABOVE_150};
      bins shared_physical_page = {EV_SHARED_PAGE};
      bins nan_flag = {EV_NAN_FLAG};
      bins unused_merge_fields = {EV_UNUSED_MERGE_FIELDS};
      bins unused_attention_fields = {EV_UNUSED_ATTENTION_FIELDS};
      bins merge_with_value_scale = {EV_MERGE_VALUE_SCALE};
      bins poisoned_head_record = {EV_POISONED_HEAD};
      bins empty_head_record = {EV_EMPTY_HEAD};
      bins merge_reads_empty_head = {EV_MERGE_EMPTY_RECORD};
      bins read_error_table = {EV_READ_ERROR_TABLE};
      bins read_error_query = {EV_READ_ERROR_QUERY};
      bins read_error_kv = {EV_READ_ERROR_KV};
      bins read_error_partial = {EV_READ_ERROR_PARTIAL};
      bins write_error_response = {EV_WRITE_ERROR};
      bins job_read_error = {EV_JOB_READ_ERROR};
      bins job_write_error = {EV_JOB_WRITE_ERROR};
      bins entry_reuse_after_read_error = {EV_REUSE_AFTER_READ_ERROR};
      bins queue_full_refusal = {EV_QUEUE_FULL_REFUSED};
      bins retire_refusal = {EV_RETIRE_REFUSED};
      bins unmapped_access = {EV_UNMAPPED_ACCESS};
      bins strobe_refusal = {EV_STROBE_REFUSED};
      bins bf16_d128_behind_fp8_d128 = {EV_BF16_BEHIND_FP8};
      bins short_write_burst = {EV_SHORT_WRITE_BURST};
      bins write_burst_off_block = {EV_WRITE_OFF_BLOCK};
      bins reads_outstanding_32 = {EV_READS_32};
      bins writes_outstanding_4 = {EV_WRITES_4};
      bins interleaved_read_beats = {EV_INTERLEAVED_BEATS};
      bins reset_with_reads_in_flight = {EV_RESET_WITH_READS};
      bins reset_with_writes_in_flight = {EV_RESET_WITH_WRITES};
      bins apb_first_cycle_after_reset = {EV_APB_AFTER_RESET};
      bins table_read_ahead_of_pages = {EV_TABLE_AHEAD};
      bins masked_nan_value_in_page = {EV_MASKED_NAN_VALUE};
      bins underflowed_token_special_value = {EV_UNDERFLOW_SPECIAL_VALUE};
      bins descriptor_error_behind_running_job = {EV_DESC_ERROR_BEHIND_RUNNING};
      bins short_jobs_overlap_on_reads = {EV_SHORT_JOBS_OVERLAP};
    }
  endgroup

  cg_attention_job    attention_jobs = new();
  cg_merge_job        merge_jobs = new();
  cg_descriptor_error descriptor_errors = new();
  cg_event            events = new();

  // DESCRIPTOR FIELDS
  function automatic op_e op_of(regs_t desc);
    return op_e'(desc[REG_CFG][1:0]);
  endfunction

  function automatic logic [1:0] format_of(regs_t desc);
    return desc[REG_CFG][5:4];
  endfunction

  function automatic int dim_of(regs_t desc);
    return int'(desc[REG_CFG][15:8]);
  endfunction

  function automatic int heads_of(regs_t desc);
    return int'(desc[REG_CFG][19:16]);
  endfunction

  function automatic int records_of(regs_t desc);
    return int'(desc[REG_PART_COUNT][4:0]);
  endfunction

  function automatic longint addr_of(regs_t desc, desc_reg_e low);
    return {24'h0, desc[low+1][7:0], desc[low]};
  endfunction

  function automatic longint range_first(regs_t desc);
    longint tok_begin = longint'(desc[REG_TOK_BEGIN]);
    longint win_begin = longint'(desc[REG_WIN_BEGIN]);
    return tok_begin > win_begin ? tok_begin : win_begin;
  endfunction

  function automatic longint range_tokens(regs_t desc);
    longint tokens = longint'(desc[REG_TOK_END]) - range_first(desc);
    return tokens > 0 ? tokens : 0;
  endfunction

  function automatic bit attention_op(regs_t desc);
    return op_of(desc) == OP_ATTN_NORM || op_of(desc) == OP_ATTN_PARTIAL;
  endfunction

  // Every descriptor check, whatever the op
  function automatic checks_t field_checks(regs_t desc);
    checks_t bad = '0;
    bad[BAD_OP] = op_of(desc) == OP_RESERVED;
    bad[BAD_FORMAT] = format_of(desc) > FMT_BF16;
    bad[BAD_DIM] = dim_of(desc) != 64 && dim_of(desc) != 128;
    bad[BAD_HEADS] = heads_of(desc) == 0 || heads_of(desc) > NumHeads;
    bad[BAD_TOKEN_ORDER] = desc[REG_TOK_END] < desc[REG_TOK_BEGIN];
    bad[BAD_TABLE_ALIGN] = desc[REG_BT_LO][7:0] != 0;
    bad[BAD_KEY_ALIGN] = desc[REG_K_LO][7:0] != 0;
    bad[BAD_VALUE_ALIGN] = desc[REG_V_LO][7:0] != 0;
    bad[BAD_STRIDE_ALIGN] = desc[REG_PAGE_STRIDE][7:0] != 0;
    bad[BAD_QUERY_ALIGN] = desc[REG_Q_LO][6:0] != 0;
    bad[BAD_OUTPUT_ALIGN] = desc[REG_OUT_LO][6:0] != 0;
    bad[BAD_PARTIAL_OUTPUT_ALIGN] = desc[REG_OUT_LO][7:0] != 0;
    bad[BAD_PART_COUNT] = records_of(desc) == 0 || records_of(desc) > MaxPartials;
    bad[BAD_PART_ADDR_ALIGN] = desc[REG_PART_LO][7:0] != 0;
    bad[BAD_PART_STRIDE_ALIGN] = desc[REG_PART_STRIDE][7:0] != 0;
    return bad;
  endfunction

  function automatic checks_t attention_checks();
    checks_t used = '0;
    used[BAD_TOKEN_ORDER] = 1'b1;
    used[BAD_TABLE_ALIGN] = 1'b1;
    used[BAD_KEY_ALIGN] = 1'b1;
    used[BAD_VALUE_ALIGN] = 1'b1;
    used[BAD_STRIDE_ALIGN] = 1'b1;
    used[BAD_QUERY_ALIGN] = 1'b1;
    return used;
  endfunction

  function automatic checks_t merge_checks();
    checks_t used = '0;
    used[BAD_PART_COUNT] = 1'b1;
    used[BAD_PART_ADDR_ALIGN] = 1'b1;
    used[BAD_PART_STRIDE_ALIGN] = 1'b1;
    return used;
  endfunction

  // The checks that apply to the op of the descriptor.
  function automatic checks_t descriptor_faults(regs_t desc);
    checks_t bad = field_checks(desc);
    checks_t used = '0;
    used[BAD_OP] = 1'b1;
    used[BAD_FORMAT] = 1'b1;
    used[BAD_DIM] = 1'b1;
    used[BAD_HEADS] = 1'b1;
    case (op_of(
        desc
    ))
      OP_ATTN_NORM: begin
        used |= attention_checks();
        used[BAD_OUTPUT_ALIGN] = 1'b1;
      end
      OP_ATTN_PARTIAL: begin
        used |= attention_checks();
        used[BAD_PARTIAL_OUTPUT_ALIGN] = 1'b1;
      end
      OP_MERGE: begin
        used |= merge_checks();
        used[BAD_OUTPUT_ALIGN] = 1'b1;
      end
      default: ;
    endcase
    return bad & used;
  endfunction

  function automatic bit in_window(longint addr, longint base, longint bytes);
    return ((addr - base) & AddrMask) < bytes;
  endfunction

  // READ VOLUME
  function automatic longint table_first_block(regs_t desc);
    return (4 * (range_first(desc) / TokensPerPage)) / 256 * 256;
  endfunction

  function automatic longint table_bytes(regs_t desc);
    longint last_block = (4 * ((longint'(desc[REG_TOK_END]) - 1) / TokensPerPage)) / 256 * 256;
    if (range_tokens(desc) == 0) return 0;
    return last_block - table_first_block(desc) + 256;
  endfunction

  // K and V blocks of 256 bytes that hold an attended row
  function automatic longint page_bytes(regs_t desc);
    longint row_bytes = longint'(dim_of(desc)) * (format_of(desc) == FMT_BF16 ? 2 : 1);
    longint first = range_first(desc);
    longint last = longint'(desc[REG_TOK_END]) - 1;
    longint total = 0;
    if (range_tokens(desc) == 0) return 0;
    for (longint page = first / TokensPerPage; page <= last / TokensPerPage; page++) begin
      longint page_first = page * TokensPerPage;
      longint row_first = first > page_first ? first - page_first : 0;
      longint row_last = last < page_first + TokensPerPage - 1 ? last - page_first : TokensPerPage - 1;
      total += 2 * 256 * ((row_last * row_bytes + row_bytes - 1) / 256 - row_first * row_bytes / 256 + 1);
    end
    return total;
  endfunction

  function automatic bit short_range(regs_t desc);
    return attention_op(desc) && descriptor_faults(desc) == '0 && range_tokens(desc) > 0 &&
        range_tokens(desc) <= ShortJobTokens;
  endfunction

  // MONITOR STATE
  regs_t        staged;
  entry_t       entries      [QueueDepth];
  err_e         last_error   [QueueDepth];
  int           oldest;
  int           next_entry;
  int           occupied;
  read_burst_t  reads        [    NumIds] [$];
  write_burst_t writes       [         $];
  int           reads_open;
  int           writes_open;
  bit           rst_n_before;

  // Which occupied job a read burst belongs to, and what it reads. Key and
  // value bursts are the ones that match no table, query or record window,
  // because their pages come from the block table.
  function automatic read_burst_t classify_read(longint addr);
    read_burst_t burst = '{
        kind: READ_OTHER,
        entry: -1,
        record_header: 1'b0,
        beat: 0,
        error: 1'b0,
        owner: -1
    };
    for (int i = 0; i < occupied; i++) begin
      int     index = (oldest + i) % QueueDepth;
      regs_t  desc = entries[index].desc;
      longint elem_bytes = longint'(heads_of(desc)) * dim_of(desc);
      if (descriptor_faults(desc) != '0) continue;
      if (op_of(desc) == OP_MERGE) begin
        for (int record = 0; record < records_of(desc); record++) begin
          longint base = addr_of(desc, REG_PART_LO) + longint'(record) * desc[REG_PART_STRIDE];
          if (in_window(addr, base, 256 + 4 * elem_bytes)) begin
            burst.kind = READ_PARTIAL;
            burst.entry = index;
            burst.record_header = ((addr - base) & AddrMask) == 0;
            return burst;
          end
        end
      end else if (range_tokens(desc) > 0) begin
        longint first_block = (4 * (range_first(desc) / TokensPerPage)) / 256 * 256;
        longint last_block = (4 * ((longint'(desc[REG_TOK_END]) - 1) / TokensPerPage)) / 256 * 256;
        longint table_base = addr_of(desc, REG_BT_LO) + first_block;
        if (in_window(addr, table_base, last_block - first_block + 256)) begin
          burst.kind  = READ_TABLE;
          burst.entry = index;
          return burst;
        end
        if (in_window(addr, addr_of(desc, REG_Q_LO), 2 * elem_bytes)) begin
          burst.kind  = READ_QUERY;
          burst.entry = index;
          return burst;
        end
        if (burst.entry < 0) begin
          burst.kind  = READ_KV;
          burst.entry = index;
        end
      end
    end
    return burst;
  endfunction

  function automatic int header_heads(longint addr);
    for (int i = 0; i < occupied; i++) begin
      int index = (oldest + i) % QueueDepth;
      regs_t desc = entries[index].desc;
      if (op_of(desc) == OP_ATTN_PARTIAL && addr_of(desc, REG_OUT_LO) == addr)
        return heads_of(desc);
    end
    return 0;
  endfunction

  // JOB EVENTS
  function automatic void doorbell();
    regs_t  desc = staged;
    longint table_addr = addr_of(desc, REG_BT_LO);
    longint key_base = addr_of(desc, REG_K_LO);
    longint value_base = addr_of(desc, REG_V_LO);
    longint query_addr = addr_of(desc, REG_Q_LO);
    longint elem_bytes = longint'(heads_of(desc)) * dim_of(desc);
    bit     good = descriptor_faults(desc) == '0;
    longint table_volume = 0;
    longint query_volume = 0;
    longint page_volume = 0;
    longint partial_volume = 0;
    int     facts = 0;
    if (good && attention_op(desc)) begin
      table_volume = table_bytes(desc);
      query_volume = 2 * elem_bytes;
      page_volume  = page_bytes(desc);
    end
    if (good && op_of(desc) == OP_MERGE) partial_volume = records_of(desc) * (64 + 4 * elem_bytes);
    if (descriptor_faults(desc) == '0 && attention_op(desc))
      facts = rpa_cover_job_facts(
          int'(desc[REG_CFG]),
          int'(desc[REG_TOK_BEGIN]),
          int'(desc[REG_TOK_END]),
          int'(desc[REG_WIN_BEGIN]),
          table_addr,
          key_base,
          value_base,
          int'(desc[REG_PAGE_STRIDE]),
          int'(desc[REG_K_SCALE]),
          query_addr
      );
    if (last_error[next_entry] == ERR_READ) events.sample(EV_REUSE_AFTER_READ_ERROR);
    for (int i = 0; i < occupied; i++) begin
      regs_t ahead = entries[(oldest+i)%QueueDepth].desc;
      if (attention_op(
              ahead
          ) && format_of(
              ahead
          ) == FMT_FP8 && dim_of(
              ahead
          ) == 128 && attention_op(
              desc
          ) && format_of(
              desc
          ) == FMT_BF16 && dim_of(
              desc
          ) == 128)
        events.sample(EV_BF16_BEHIND_FP8);
    end
    entries[next_entry] = '{
        desc: desc,
        status: '0,
        done_seen: 1'b0,
        facts: facts,
        table_left: table_volume,
        query_left: query_volume,
        page_left: page_volume,
        partial_left: partial_volume,
        table_started: 1'b0,
        in_flight: 0,
        closed: 1'b0,
        faulty: !good,
        short_job: short_range(desc),
        behind_running: 1'b0
    };
    next_entry = (next_entry + 1) % QueueDepth;
    occupied++;
  endfunction

  function automatic void completed_attention(entry_t entry);
    regs_t  desc = entry.desc;
    longint tokens = range_tokens(desc);
    longint tok_begin = longint'(desc[REG_TOK_BEGIN]);
    longint tok_end = longint'(desc[REG_TOK_END]);
    longint win_begin = longint'(desc[REG_WIN_BEGIN]);
    bit     dim128 = dim_of(desc) == 128;
    attention_jobs.sample(int'(op_of(desc)), int'(format_of(desc)), dim128, heads_of(desc));
    if (tokens == 1) events.sample(EV_ONE_TOKEN);
    if (tokens == TokensPerPage + 1) events.sample(EV_TOKENS_17);
    if (tokens > 0 && range_first(desc) % TokensPerPage != 0) events.sample(EV_RANGE_IN_PAGE);
    if (tokens == 0) events.sample(EV_EMPTY_RANGE);
    if (win_begin > tok_begin && win_begin < tok_end && win_begin % TokensPerPage != 0)
      events.sample(EV_WINDOW_IN_PAGE);
    if (tok_begin < tok_end && win_begin >= tok_end) events.sample(EV_WINDOW_MASKS_ALL);
    if (op_of(desc) == OP_ATTN_NORM && dim_of(desc) == 64 && heads_of(desc) % 2 == 1)
      events.sample(EV_ODD_HEADS_D64);
    if ((entry.facts & FactShiftWide) != 0) events.sample(EV_SHIFT_ABOVE_150);
    if ((entry.facts & FactSharedPage) != 0) events.sample(EV_SHARED_PAGE);
    if ((entry.facts & FactMaskedNanValue) != 0) events.sample(EV_MASKED_NAN_VALUE);
    if ((entry.facts & FactUnderflowSpecialValue) != 0) events.sample(EV_UNDERFLOW_SPECIAL_VALUE);
    if ((field_checks(desc) & merge_checks()) != '0) events.sample(EV_UNUSED_MERGE_FIELDS);
  endfunction

  function automatic void completed_merge(entry_t entry);
    regs_t desc = entry.desc;
    merge_jobs.sample(dim_of(desc) == 128, heads_of(desc), records_of(desc));
    if ((field_checks(desc) & attention_checks()) != '0) events.sample(EV_UNUSED_ATTENTION_FIELDS);
    if (desc[REG_V_SCALE] != Fp32One) events.sample(EV_MERGE_VALUE_SCALE);
  endfunction

  // The error code is taken from the last done status that software read.
  function automatic void retire();
    entry_t entry = entries[oldest];
    err_e   error = err_e'(entry.status[5:4]);
    last_error[oldest] = entry.done_seen ? error : ERR_NONE;
    oldest = (oldest + 1) % QueueDepth;
    occupied--;
    if (!entry.done_seen) return;

    if (entry.status[8]) events.sample(EV_NAN_FLAG);
    case (error)
      ERR_NONE: begin
        if (attention_op(entry.desc)) completed_attention(entry);
        else if (op_of(entry.desc) == OP_MERGE) completed_merge(entry);
      end
      ERR_DESC: begin
        checks_t bad = descriptor_faults(entry.desc);
        if (entry.behind_running) events.sample(EV_DESC_ERROR_BEHIND_RUNNING);
        for (int check = 0; check < NUM_CHECKS; check++) begin
          if ($onehot(bad) && bad[check]) descriptor_errors.sample(check_e'(check));
        end
      end
      ERR_READ:  events.sample(EV_JOB_READ_ERROR);
      ERR_WRITE: events.sample(EV_JOB_WRITE_ERROR);
      default:   ;
    endcase
  endfunction

  // APB
  function automatic bit in_block(int word, bit [11:0] base, int count);
    return word >= int'(base) && word < int'(base) + 4 * count;
  endfunction

  function automatic bit mapped(int word);
    return word <= int'(AddrRefused) || (word >= int'(AddrCntCycles) && word <= int'(AddrCntClear))
        || in_block(word, AddrDesc, NumDescRegs) || in_block(word, AddrJobStatus, QueueDepth);
  endfunction

  function automatic void apb_transfer();
    int word = int'({s_apb_paddr[ApbAddrWidth-1:2], 2'b00});
    if (!mapped(word) && s_apb_pslverr) events.sample(EV_UNMAPPED_ACCESS);
    if (s_apb_pwrite) begin
      if (s_apb_pslverr && s_apb_pstrb != 4'b1111 && mapped(word)) events.sample(EV_STROBE_REFUSED);
      if (in_block(word, AddrDesc, NumDescRegs) && !s_apb_pslverr)
        staged[(word-int'(AddrDesc))/4] = s_apb_pwdata;
      if (word == int'(AddrDoorbell)) begin
        if (!s_apb_pslverr) doorbell();
        else if (occupied == QueueDepth) events.sample(EV_QUEUE_FULL_REFUSED);
      end
      if (word == int'(AddrRetire)) begin
        if (!s_apb_pslverr && occupied > 0) retire();
        else if (s_apb_pslverr) events.sample(EV_RETIRE_REFUSED);
      end
    end else if (in_block(word, AddrJobStatus, QueueDepth) && !s_apb_pslverr) begin
      int index = (word - int'(AddrJobStatus)) / 4;
      if (s_apb_prdata[1:0] == JOB_DONE) begin
        entries[index].status = s_apb_prdata;
        entries[index].done_seen = 1'b1;
      end
    end
  endfunction

  // AXI
  // A beat interleaves when a burst of another ID has started and not ended.
  function automatic bit interleaved(int id);
    for (int other = 0; other < NumIds; other++) begin
      if (other != id && reads[other].size() > 0 && reads[other][0].beat > 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Which job a read burst belongs to, from the bytes that each job has
  // still to request. A burst outside every table, query and record window
  // goes to the oldest job that still has pages to read.
  function automatic int read_owner(longint addr, output read_kind_e kind);
    kind = READ_OTHER;
    for (int i = 0; i < occupied; i++) begin
      int     index = (oldest + i) % QueueDepth;
      regs_t  desc = entries[index].desc;
      longint elem_bytes = longint'(heads_of(desc)) * dim_of(desc);
      if (entries[index].closed) continue;
      if (entries[index].table_left > 0 && in_window(
              addr, addr_of(desc, REG_BT_LO) + table_first_block(desc), table_bytes(desc)
          )) begin
        kind = READ_TABLE;
        return index;
      end
      if (entries[index].query_left > 0 && in_window(
              addr, addr_of(desc, REG_Q_LO), 2 * elem_bytes
          )) begin
        kind = READ_QUERY;
        return index;
      end
      if (entries[index].partial_left > 0)
        for (int record = 0; record < records_of(desc); record++) begin
          longint base = addr_of(desc, REG_PART_LO) + longint'(record) * desc[REG_PART_STRIDE];
          if (in_window(addr, base, 256 + 4 * elem_bytes)) begin
            kind = READ_PARTIAL;
            return index;
          end
        end
    end
    for (int i = 0; i < occupied; i++) begin
      int index = (oldest + i) % QueueDepth;
      if (!entries[index].closed && entries[index].page_left > 0) begin
        kind = READ_KV;
        return index;
      end
    end
    return -1;
  endfunction

  // A job that issues a read is running, so every descriptor error queued
  // behind it waits on a running job. A page read of a job after a table
  // read of a later job shows that table read issued ahead of the page.
  function automatic void account_read(int owner, read_kind_e kind, longint bytes);
    int position = (owner - oldest + QueueDepth) % QueueDepth;
    for (int i = position + 1; i < occupied; i++) begin
      int index = (oldest + i) % QueueDepth;
      if (entries[index].faulty) entries[index].behind_running = 1'b1;
    end

    case (kind)
      READ_TABLE: begin
        entries[owner].table_left -= bytes;
        entries[owner].table_started = 1'b1;
      end
      READ_QUERY:   entries[owner].query_left -= bytes;
      READ_PARTIAL: entries[owner].partial_left -= bytes;
      default: begin
        entries[owner].page_left -= bytes;
        for (int i = position + 1; i < occupied; i++) begin
          int index = (oldest + i) % QueueDepth;
          if (entries[index].table_started && !entries[index].closed) events.sample(EV_TABLE_AHEAD);
        end
      end
    endcase

    if (entries[owner].short_job)
      for (int i = 0; i < position; i++) begin
        int index = (oldest + i) % QueueDepth;
        if (entries[index].in_flight > 0 && entries[index].short_job)
          events.sample(EV_SHORT_JOBS_OVERLAP);
      end
    entries[owner].in_flight++;
  endfunction

  function automatic void read_request();
    read_burst_t burst = classify_read(longint'(m_axi_araddr));
    read_kind_e  kind;
    burst.owner = read_owner(longint'(m_axi_araddr), kind);
    if (burst.owner >= 0) account_read(burst.owner, kind, 32 * (longint'(m_axi_arlen) + 1));
    reads[m_axi_arid].push_back(burst);
    reads_open++;
    if (reads_open == RobSlots) events.sample(EV_READS_32);
  endfunction

  function automatic void read_beat();
    int id = int'(m_axi_rid);
    if (reads[id].size() == 0) return;
    if (interleaved(id)) events.sample(EV_INTERLEAVED_BEATS);

    if (m_axi_rresp != 2'b00) begin
      reads[id][0].error = 1'b1;
      if (reads[id][0].owner >= 0) entries[reads[id][0].owner].closed = 1'b1;
    end
    if (reads[id][0].record_header && reads[id][0].beat == 1) begin
      regs_t desc = entries[reads[id][0].entry].desc;
      for (int h = 0; h < heads_of(desc); h++) begin
        if (m_axi_rdata[32*h+:32] == 32'h0) events.sample(EV_MERGE_EMPTY_RECORD);
      end
    end
    reads[id][0].beat++;
    if (!m_axi_rlast) return;

    if (reads[id][0].error)
      case (reads[id][0].kind)
        READ_TABLE: events.sample(EV_READ_ERROR_TABLE);
        READ_QUERY: events.sample(EV_READ_ERROR_QUERY);
        READ_KV: events.sample(EV_READ_ERROR_KV);
        READ_PARTIAL: events.sample(EV_READ_ERROR_PARTIAL);
        default: ;
      endcase
    if (reads[id][0].owner >= 0) entries[reads[id][0].owner].in_flight--;
    void'(reads[id].pop_front());
    reads_open--;
  endfunction

  function automatic void write_request();
    int heads = header_heads(longint'(m_axi_awaddr));
    writes.push_back('{header: heads > 0, heads: heads, beat: 0});
    writes_open++;
    if (writes_open == MaxWriteBursts) events.sample(EV_WRITES_4);
    if (m_axi_awlen < 8'(BurstBeats - 1)) events.sample(EV_SHORT_WRITE_BURST);
    if (m_axi_awaddr[7:0] != 0) events.sample(EV_WRITE_OFF_BLOCK);
  endfunction

  function automatic void write_beat();
    if (writes.size() == 0) return;
    if (writes[0].header && writes[0].beat == 0)
      for (int h = 0; h < writes[0].heads; h++) begin
        if (m_axi_wdata[32*h+:32] == Fp32QuietNan) events.sample(EV_POISONED_HEAD);
        if (m_axi_wdata[32*h+:32] == Fp32NegInf) events.sample(EV_EMPTY_HEAD);
      end
    writes[0].beat++;
    if (m_axi_wlast) void'(writes.pop_front());
  endfunction

  function automatic void clear();
    staged = '0;
    oldest = 0;
    next_entry = 0;
    occupied = 0;
    reads_open = 0;
    writes_open = 0;
    writes.delete();
    foreach (reads[id]) reads[id].delete();
    foreach (last_error[i]) last_error[i] = ERR_NONE;
  endfunction

  initial clear();

  always @(posedge clk) begin
    if (!rst_n) begin
      if (rst_n_before && reads_open > 0) events.sample(EV_RESET_WITH_READS);
      if (rst_n_before && writes_open > 0) events.sample(EV_RESET_WITH_WRITES);
      clear();
    end else begin
      if (!rst_n_before && s_apb_psel) events.sample(EV_APB_AFTER_RESET);
      if (s_apb_psel && s_apb_penable && s_apb_pready) apb_transfer();
      if (m_axi_rvalid && m_axi_rready) read_beat();
      if (m_axi_arvalid && m_axi_arready) read_request();
      if (m_axi_wvalid && m_axi_wready) write_beat();
      if (m_axi_awvalid && m_axi_awready) write_request();
      if (m_axi_bvalid && m_axi_bready) begin
        if (m_axi_bresp != 2'b00) events.sample(EV_WRITE_ERROR);
        writes_open--;
      end
    end
    rst_n_before = rst_n;
  end

  // BACKPRESSURE AND INTERRUPT
  c_ar_stall :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready);

  c_aw_stall :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready);

  c_w_stall :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready);

  c_irq :
  cover property (@(posedge clk) disable iff (!rst_n) irq);

endmodule

bind rpa_top rpa_cover u_cover (.*);
