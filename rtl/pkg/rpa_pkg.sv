// Shared sizes, field types and descriptor layout of the attention engine.
package rpa_pkg;

  // ENGINE LIMITS
  localparam int unsigned NumHeads = 8;
  localparam int unsigned HeadDimMax = 128;
  localparam int unsigned PageTokens = 16;
  localparam int unsigned NumLanes = 128;
  localparam int unsigned QueueDepth = 16;
  localparam int unsigned MaxPartials = 16;

  // AXI AND APB
  localparam int unsigned AddrWidth = 40;
  localparam int unsigned DataWidth = 256;
  localparam int unsigned StrbWidth = DataWidth / 8;
  localparam int unsigned IdWidth = 3;
  localparam int unsigned NumIds = 1 << IdWidth;
  localparam int unsigned BurstBeats = 8;
  localparam int unsigned BeatBytes = DataWidth / 8;
  localparam int unsigned BurstBytes = BurstBeats * BeatBytes;
  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned MaxWriteBursts = 4;

  // READ PATH
  localparam int unsigned RobSlots = 32;
  localparam int unsigned RobSlotWidth = $clog2(RobSlots);
  localparam int unsigned StageSlotWidth = 3;

  // STAGING RINGS: 16 macros of 64 words of 64 bits, one row of all 16 a read
  localparam int unsigned StageMacros = 16;
  localparam int unsigned StageWordWidth = 64;
  localparam int unsigned StageRows = 64;
  localparam int unsigned StageRowWidth = $clog2(StageRows);
  localparam int unsigned StageReadWidth = StageMacros * StageWordWidth;
  localparam int unsigned StageMacroWidth = $clog2(StageMacros);

  // ACCUMULATORS
  localparam int unsigned AccRows = 128;
  localparam int unsigned AccRowWidth = $clog2(AccRows);
  localparam int unsigned AccPerRow = DataWidth / 32;
  localparam int unsigned AccReadLatency = 2;

  // ARITHMETIC PIPELINE LATENCIES
  localparam int unsigned Fp32MulLatency = 3;
  localparam int unsigned ScaleAddLatency = 3;

  // FIELD WIDTHS
  localparam int unsigned TagWidth = $clog2(QueueDepth);
  localparam int unsigned HeadWidth = $clog2(NumHeads);
  localparam int unsigned TokenWidth = 32;
  localparam int unsigned RowWidth = $clog2(PageTokens);
  localparam int unsigned ShiftWidth = 9;
  localparam int unsigned ShiftMax = (1 << ShiftWidth) - 1;
  localparam int unsigned RunMaxWidth = 16;
  localparam int unsigned ProbSigWidth = 24;
  localparam int unsigned ProbExpWidth = 8;
  localparam int unsigned ScoreFracBits = 24;
  localparam int unsigned ScoreWidth = 41;  // 17 integer bits, saturated to +-2^16

  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [DataWidth-1:0] data_t;
  typedef logic [HeadWidth-1:0] head_t;
  typedef logic [RowWidth-1:0] row_t;
  typedef logic [31:0] fp32_t;
  typedef logic [15:0] bf16_t;
  typedef logic [ShiftWidth-1:0] shift_t;
  typedef logic signed [RunMaxWidth-1:0] runmax_t;
  typedef logic signed [ScoreWidth-1:0] score_value_t;

  // BASE-2 SCORE
  // A finite score is value * 2^-24. Poison stands for NaN and plus infinity,
  // and neg_inf for minus infinity; value is zero with either flag.
  typedef struct packed {
    logic         poison;
    logic         neg_inf;
    score_value_t value;
  } score_t;

  // FP32 CONSTANTS
  localparam fp32_t Fp32PosZero = 32'h0000_0000;
  localparam fp32_t Fp32NegInf = 32'hFF80_0000;
  localparam fp32_t Fp32PosInf = 32'h7F80_0000;
  localparam fp32_t Fp32QuietNan = 32'h7FC0_0000;
  localparam bf16_t Bf16QuietNan = 16'h7FC0;
  localparam score_t ScoreZero = '{poison: 1'b0, neg_inf: 1'b0, value: '0};
  localparam score_t ScoreNegInf = '{poison: 1'b0, neg_inf: 1'b1, value: '0};

  // SCORE SCALE
  // log2(e) / sqrt(d) as a 32-bit significand times 2^ScaleConstExp
  localparam logic [31:0] ScaleConst64 = 32'hB8AA_3B29;
  localparam logic [31:0] ScaleConst128 = 32'h8293_EDEC;
  localparam int ScaleConstExp = -34;

  // DESCRIPTOR FIELDS
  typedef enum logic [1:0] {
    OP_ATTN_NORM    = 2'd0,
    OP_ATTN_PARTIAL = 2'd1,
    OP_MERGE        = 2'd2,
    OP_RESERVED     = 2'd3
  } op_e;

  typedef enum logic [1:0] {
    FMT_FP8  = 2'd0,
    FMT_BF16 = 2'd1
  } fmt_e;

  typedef enum logic [1:0] {
    ERR_NONE  = 2'd0,
    ERR_DESC  = 2'd1,
    ERR_READ  = 2'd2,
    ERR_WRITE = 2'd3
  } err_e;

  typedef enum logic [1:0] {
    JOB_FREE    = 2'd0,
    JOB_QUEUED  = 2'd1,
    JOB_RUNNING = 2'd2,
    JOB_DONE    = 2'd3
  } job_state_e;

  typedef struct packed {
    op_e              op;
    fmt_e             fmt;
    logic             dim128;
    logic [3:0]       heads;
    logic             irq_en;
    logic [31:0]      tok_begin;
    logic [31:0]      tok_end;
    logic [31:0]      win_begin;
    addr_t            bt_addr;
    addr_t            k_base;
    addr_t            v_base;
    logic [31:0]      page_stride;
    fp32_t            k_scale;
    fp32_t            v_scale;
    addr_t            q_addr;
    addr_t            out_addr;
    addr_t            part_addr;
    logic [4:0]       part_count;
    logic [31:0]      part_stride;
  } desc_t;

  // STREAM MARKERS
  typedef enum logic [1:0] {
    MARK_DATA  = 2'd0,
    MARK_END   = 2'd1,
    MARK_ABORT = 2'd2
  } mark_e;

  // READ COMMANDS
  typedef enum logic [2:0] {
    RD_TABLE   = 3'd0,
    RD_QUERY   = 3'd1,
    RD_PAGE    = 3'd2,
    RD_PARTIAL = 3'd3,
    RD_END     = 3'd4
  } rd_kind_e;

  typedef struct packed {
    rd_kind_e    kind;
    tag_t        tag;
    fmt_e        fmt;
    logic        dim128;
    addr_t       addr;
    addr_t       v_addr;
    logic [8:0]  beats;
    row_t        first;
    row_t        last;
  } rd_cmd_t;

  // PROBABILITY VALUE: sig * 2^(-nexp - 23), or exactly zero
  // A token with attended clear contributes exactly zero whatever its value
  // holds. An attended token with zero set follows the special-value rules of
  // its value element.
  typedef struct packed {
    logic                      attended;
    logic                      zero;
    logic [ProbExpWidth-1:0]   nexp;
    logic [ProbSigWidth-1:0]   sig;
  } prob_t;

  // PAGE GEOMETRY
  // Beats of one K or V token row: 2, 4 or 8.
  function automatic logic [3:0] row_beats(input fmt_e fmt, input logic dim128);
    logic [3:0] beats;
    beats = 4'd2;
    if (fmt == FMT_BF16) beats = beats << 1;
    if (dim128) beats = beats << 1;
    return beats;
  endfunction

  // Staging slots per 8 KiB ring: 8, 4 or 2.
  function automatic logic [3:0] stage_slots(input fmt_e fmt, input logic dim128);
    logic [3:0] slots;
    slots = 4'd8;
    if (fmt == FMT_BF16) slots = slots >> 1;
    if (dim128) slots = slots >> 1;
    return slots;
  endfunction

endpackage
