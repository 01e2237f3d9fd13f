// Merge of partial records: header fold, per-record shifts, merged sums and accumulator adds.
module rpa_wb_merge
  import rpa_pkg::*;
#(
    localparam int unsigned CountWidth = $clog2(MaxPartials + 1),
    localparam int unsigned RowCountWidth = $clog2(AccRows + 1)
) (
    input logic clk,
    input logic rst_n,

    // JOB
    input logic                  clear,
    input logic                  collect,
    input tag_t                  tag,
    input logic                  merge_job,
    input logic [           3:0] heads,
    input logic                  dim128,
    input logic [CountWidth-1:0] part_count,
    input logic                  discard,

    rpa_beat_if.dst partial_in,

    // ACCUMULATOR ADDS
    output logic                     add_valid,
    input  logic                     add_ready,
    output logic   [AccRowWidth-1:0] add_row,
    output data_t                    add_data,
    output shift_t                   add_shift,
    output logic                     add_fresh,

    // RESULT
    output logic                 marker_seen,
    output logic                 marker_abort,
    output logic                 merged,
    output logic                 quiet,
    output logic  [NumHeads-1:0] poison,
    output logic  [NumHeads-1:0] live,
    output fp32_t [NumHeads-1:0] total
);

  localparam int unsigned RecordWidth = $clog2(MaxPartials);
  localparam int unsigned HeaderCountWidth = CountWidth + 1;
  localparam int unsigned FieldBits = 8;
  localparam int unsigned FracBits = 23;
  localparam int unsigned SigBits = FracBits + 1;
  localparam int unsigned FieldMax = (1 << FieldBits) - 1;
  localparam int unsigned DropWidth = $clog2(SigBits);
  localparam int unsigned WholeBits = RunMaxWidth - 1;
  localparam int Bias = 127;
  localparam runmax_t RunMaxMin = runmax_t'(-(1 << (RunMaxWidth - 1)));
  localparam runmax_t RunMaxMax = runmax_t'((1 << (RunMaxWidth - 1)) - 1);
  localparam int unsigned EntryWidth = DataWidth + NumHeads * RunMaxWidth + NumHeads;
  localparam int unsigned AddWidth = AccRowWidth + DataWidth + ShiftWidth + 1;

  typedef struct packed {
    logic [NumHeads-1:0]    contrib;
    runmax_t [NumHeads-1:0] ceiling;
    fp32_t [NumHeads-1:0]   partial_sum;
  } entry_t;

  typedef struct packed {
    logic [AccRowWidth-1:0] row;
    data_t                  data;
    shift_t                 shift;
    logic                   fresh;
  } add_t;

  // ceil(m) saturated to the running-maximum range
  function automatic runmax_t ceil_saturated(input fp32_t value);
    logic sign;
    logic [FieldBits-1:0] field;
    logic [SigBits-1:0] sig;
    logic [DropWidth-1:0] drop;
    logic [WholeBits-1:0] whole;
    logic fraction;
    logic [RunMaxWidth-1:0] rounded_up;
    sign = value[31];
    field = value[30:FracBits];
    sig = {1'b1, value[FracBits-1:0]};
    drop = DropWidth'(Bias + FracBits - int'(field));
    whole = WholeBits'(sig >> drop);
    fraction = |(sig & ~({SigBits{1'b1}} << drop));
    rounded_up = {1'b0, whole} + RunMaxWidth'(fraction);
    if (field == FieldBits'(FieldMax) || field >= FieldBits'(Bias + WholeBits)) begin
      return sign ? RunMaxMin : RunMaxMax;
    end else if (field < FieldBits'(Bias)) begin
      return runmax_t'(!sign && value[30:0] != '0);
    end else if (sign) begin
      return -runmax_t'(whole);
    end else if (rounded_up[RunMaxWidth-1]) begin
      return RunMaxMax;
    end
    return runmax_t'(rounded_up);
  endfunction

  function automatic logic is_nan(input logic [30:0] magnitude);
    return magnitude[30:FracBits] == FieldBits'(FieldMax) && magnitude[FracBits-1:0] != '0;
  endfunction

  logic [NumHeads-1:0] head_used;
  logic [RowCountWidth-1:0] body_rows;
  logic [HeaderCountWidth-1:0] header_beats;
  logic in_header;
  logic take;
  logic data_fire;
  logic header_fire;

  // HEADER INTAKE
  logic [HeaderCountWidth-1:0] header_taken;
  data_t m_beat;
  data_t l_beat;
  logic fold_valid;
  logic [RecordWidth-1:0] fold_record;
  logic max_valid;
  runmax_t [NumHeads-1:0] max_ceiling;
  logic [NumHeads-1:0] max_contrib;
  logic [NumHeads-1:0] max_nan;
  logic [CountWidth-1:0] folded;
  logic headers_done;
  runmax_t [NumHeads-1:0] merged_max;
  entry_t fold_entry;

  // RECORD LOADER
  logic [CountWidth-1:0] load_record;
  logic read_pending;
  logic read_issue;
  entry_t read_entry;
  logic [NumHeads-1:0][RunMaxWidth:0] distance;
  logic next_full;
  shift_t [NumHeads-1:0] next_shift;
  logic [NumHeads-1:0] next_contrib;
  fp32_t [NumHeads-1:0] next_sum;

  // CURRENT RECORD
  logic cur_valid;
  shift_t [NumHeads-1:0] cur_shift;
  logic [NumHeads-1:0] cur_contrib;
  logic [NumHeads-1:0] cur_fresh;
  fp32_t [NumHeads-1:0] cur_sum;
  logic [AccRowWidth-1:0] cur_row;
  logic cur_body_done;
  logic [HeadWidth:0] sum_head;
  logic [NumHeads-1:0] started;
  logic [CountWidth-1:0] records_done;
  head_t body_head;
  logic body_contrib;
  logic body_fire;
  logic body_last;
  logic sums_issued;
  logic release_record;
  logic transfer;

  // MERGED SUMS
  logic term_valid;
  fp32_t term_base;
  fp32_t term_sum;
  shift_t term_shift;
  head_t term_head;
  head_t issue_head;
  logic issue_sum;
  logic [NumHeads-1:0] sum_pending;
  head_t [ScaleAddLatency-1:0] term_head_pipe;
  logic term_out_valid;
  fp32_t term_result;

  // ADD QUEUE
  add_t add_in;
  add_t add_out;
  logic add_in_ready;
  logic [1:0] add_count;

  assign head_used = NumHeads'((1 << heads) - 1);
  assign body_rows = RowCountWidth'({heads, 3'b000}) << dim128;
  assign header_beats = HeaderCountWidth'({part_count, 1'b0});
  assign in_header = header_taken != header_beats;

  // STREAM INTAKE
  // Beats of a job that is not a merge, of an aborted job, or beyond the
  // expected count are dropped so that the stream reaches its marker.
  assign body_head = dim128 ? head_t'(cur_row >> 4) : head_t'(cur_row >> 3);
  assign body_contrib = cur_contrib[body_head];
  assign take = collect && partial_in.valid && (partial_in.tag == tag);

  always_comb begin
    partial_in.ready = 1'b0;
    if (collect && partial_in.tag == tag) begin
      if (partial_in.mark != MARK_DATA) begin
        partial_in.ready = !marker_seen;
      end else if (!merge_job || discard || marker_seen || in_header) begin
        partial_in.ready = 1'b1;
      end else if (records_done == part_count) begin
        partial_in.ready = 1'b1;
      end else begin
        partial_in.ready = cur_valid && !cur_body_done && (!body_contrib || add_in_ready);
      end
    end
  end

  assign data_fire = take && partial_in.ready && (partial_in.mark == MARK_DATA) && merge_job
      && !discard && !marker_seen;
  assign header_fire = data_fire && in_header;
  assign body_fire = data_fire && !in_header && (records_done != part_count);
  assign body_last = body_fire && (RowCountWidth'(cur_row) == body_rows - 1'b1);

  // MARKER
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      marker_seen  <= 1'b0;
      marker_abort <= 1'b0;
    end else if (take && partial_in.mark != MARK_DATA && !marker_seen) begin
      marker_seen  <= 1'b1;
      marker_abort <= (partial_in.mark == MARK_ABORT);
    end
  end

  // HEADER BEATS
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      header_taken <= '0;
      fold_valid   <= 1'b0;
    end else begin
      fold_valid <= header_fire && header_taken[0];
      if (header_fire) header_taken <= header_taken + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (header_fire && !header_taken[0]) m_beat <= partial_in.data;
    if (header_fire && header_taken[0]) begin
      l_beat      <= partial_in.data;
      fold_record <= RecordWidth'(header_taken >> 1);
    end
  end

  // FOLD STAGE 1: CEILINGS AND RECORD ENTRY
  always_comb begin
    for (int head = 0; head < NumHeads; head++) begin
      fold_entry.partial_sum[head] = l_beat[32*head+:32];
      fold_entry.ceiling[head] = ceil_saturated(m_beat[32*head+:32]);
      fold_entry.contrib[head] = head_used[head] && !is_nan(m_beat[32*head+:31]) &&
          !is_nan(l_beat[32*head+:31]) && (l_beat[32*head+:31] != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      max_valid <= 1'b0;
    end else begin
      max_valid <= fold_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (fold_valid) begin
      max_ceiling <= fold_entry.ceiling;
      max_contrib <= fold_entry.contrib;
      for (int head = 0; head < NumHeads; head++) begin
        max_nan[head] <= head_used[head] &&
            (is_nan(m_beat[32*head+:31]) || is_nan(l_beat[32*head+:31]));
      end
    end
  end

  // FOLD STAGE 2: MERGED MAXIMUM AND POISON
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      folded <= '0;
      live   <= '0;
      poison <= '0;
    end else if (max_valid) begin
      folded <= folded + 1'b1;
      live   <= live | max_contrib;
      poison <= poison | max_nan;
    end
  end

  always_ff @(posedge clk) begin
    for (int head = 0; head < NumHeads; head++) begin
      if (max_valid && max_contrib[head]
          && (!live[head] || max_ceiling[head] > merged_max[head])) begin
        merged_max[head] <= max_ceiling[head];
      end
    end
  end

  assign headers_done = (folded == part_count);

  // RECORD STORE
  rpa_ram_1r1w #(
      .Depth(MaxPartials),
      .Width(EntryWidth)
  ) u_records (
      .clk  (clk),
      .we   (fold_valid),
      .waddr(fold_record),
      .wdata(fold_entry),
      .re   (read_issue),
      .raddr(RecordWidth'(load_record)),
      .rdata(read_entry)
  );

  // RECORD LOADER
  assign read_issue = headers_done && !discard && (load_record != part_count) && !next_full
      && !read_pending;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      load_record  <= '0;
      read_pending <= 1'b0;
      next_full    <= 1'b0;
    end else begin
      read_pending <= read_issue;
      if (read_issue) load_record <= load_record + 1'b1;
      if (read_pending) begin
        next_full <= 1'b1;
      end else if (transfer) begin
        next_full <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int head = 0; head < NumHeads; head++) begin
      distance[head] = (RunMaxWidth + 1)'(merged_max[head])
          - (RunMaxWidth + 1)'(read_entry.ceiling[head]);
    end
  end

  always_ff @(posedge clk) begin
    if (read_pending) begin
      next_contrib <= read_entry.contrib;
      next_sum <= read_entry.partial_sum;
      for (int head = 0; head < NumHeads; head++) begin
        next_shift[head] <= (distance[head] > (RunMaxWidth + 1)'(ShiftMax)) ? shift_t'(ShiftMax)
            : shift_t'(distance[head]);
      end
    end
  end

  // CURRENT RECORD
  assign sums_issued = (sum_head == (HeadWidth + 1)'(heads));
  assign release_record = cur_valid && sums_issued && (cur_body_done || body_last);
  assign transfer = next_full && (!cur_valid || release_record);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      cur_valid     <= 1'b0;
      cur_row       <= '0;
      cur_body_done <= 1'b0;
      sum_head      <= '0;
      started       <= '0;
      records_done  <= '0;
    end else begin
      if (transfer) begin
        cur_valid     <= 1'b1;
        cur_row       <= '0;
        cur_body_done <= 1'b0;
        sum_head      <= '0;
        started       <= started | next_contrib;
      end else begin
        if (release_record) cur_valid <= 1'b0;
        if (body_fire) cur_row <= body_last ? '0 : cur_row + 1'b1;
        if (body_last) cur_body_done <= 1'b1;
        if (issue_sum || (cur_valid && !sums_issued && !cur_contrib[issue_head])) begin
          sum_head <= sum_head + 1'b1;
        end
      end
      if (release_record) records_done <= records_done + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (transfer) begin
      cur_shift   <= next_shift;
      cur_contrib <= next_contrib;
      cur_fresh   <= next_contrib & ~started;
      cur_sum     <= next_sum;
    end
  end

  // MERGED SUMS
  // A head waits for its previous sum to return before the next record's
  // term is issued, so one scale-add serves every head in turn.
  assign issue_head = head_t'(sum_head);
  assign issue_sum = cur_valid && !sums_issued && !discard && cur_contrib[issue_head]
      && !sum_pending[issue_head];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      term_valid  <= 1'b0;
      sum_pending <= '0;
    end else begin
      term_valid <= issue_sum;
      for (int head = 0; head < NumHeads; head++) begin
        if (issue_sum && issue_head == head_t'(head)) begin
          sum_pending[head] <= 1'b1;
        end else if (term_out_valid && term_head_pipe[ScaleAddLatency-1] == head_t'(head)) begin
          sum_pending[head] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_sum) begin
      term_base  <= cur_fresh[issue_head] ? Fp32PosZero : total[issue_head];
      term_sum   <= cur_sum[issue_head];
      term_shift <= cur_shift[issue_head];
      term_head  <= issue_head;
    end
    if (term_out_valid) total[term_head_pipe[ScaleAddLatency-1]] <= term_result;
  end

  rpa_fp32_scale_add u_term_add (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (term_valid),
      .a        (term_base),
      .ka       ('0),
      .b        (term_sum),
      .kb       (term_shift),
      .out_valid(term_out_valid),
      .result   (term_result)
  );

  always_ff @(posedge clk) begin
    term_head_pipe <= {term_head_pipe[ScaleAddLatency-2:0], term_head};
  end

  // ADD QUEUE
  assign add_in.row   = cur_row;
  assign add_in.data  = partial_in.data;
  assign add_in.shift = cur_shift[body_head];
  assign add_in.fresh = cur_fresh[body_head];

  rpa_fifo #(
      .Depth(2),
      .Width(AddWidth)
  ) u_add_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (body_fire && body_contrib),
      .in_ready (add_in_ready),
      .in_data  (add_in),
      .out_valid(add_valid),
      .out_ready(add_ready),
      .out_data (add_out),
      .count    (add_count)
  );

  assign add_row = add_out.row;
  assign add_data = add_out.data;
  assign add_shift = add_out.shift;
  assign add_fresh = add_out.fresh;

  // STATUS
  assign merged = headers_done && (records_done == part_count) && (sum_pending == '0)
      && (add_count == '0);
  assign quiet = !read_pending && (sum_pending == '0) && (add_count == '0);

endmodule
