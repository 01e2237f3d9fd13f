// Merge of partial records: header store and fold, per-record shifts, merged sums and accumulator adds.
module rpa_wb_merge
  import rpa_pkg::*;
#(
    localparam int unsigned CountWidth = $clog2(MaxPartials + 1),
    localparam int unsigned StoreAddrWidth = $clog2(2 * MaxPartials)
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

    // RECORD STORE: the m beat of record i in row 2 i, its l beat in row 2 i + 1
    output logic                       store_we,
    output logic  [StoreAddrWidth-1:0] store_waddr,
    output logic                       store_re,
    output logic  [StoreAddrWidth-1:0] store_raddr,
    input  data_t                      store_rdata,

    // MERGED SUMS
    input  fp32_t [NumHeads-1:0] total,
    output logic                 total_valid,
    output head_t                total_head,
    output fp32_t                total_value,

    // STATUS
    output logic                marker_seen,
    output logic                marker_abort,
    output logic                totals_done,
    output logic                merged,
    output logic                quiet,
    output logic [NumHeads-1:0] poison,
    output logic [NumHeads-1:0] live
);

  localparam int unsigned FieldBits = 8;
  localparam int unsigned FracBits = 23;
  localparam int unsigned SigBits = FracBits + 1;
  localparam int unsigned FieldMax = (1 << FieldBits) - 1;
  localparam int unsigned DropWidth = $clog2(SigBits);
  localparam int unsigned WholeBits = RunMaxWidth - 1;
  localparam int unsigned RowCountWidth = $clog2(AccRows + 1);
  localparam int Bias = 127;
  localparam runmax_t RunMaxMin = runmax_t'(-(1 << (RunMaxWidth - 1)));
  localparam runmax_t RunMaxMax = runmax_t'((1 << (RunMaxWidth - 1)) - 1);

  typedef enum logic [1:0] {
    FETCH_WAIT,
    FETCH_M,
    FETCH_L,
    FETCH_DECODE
  } fetch_state_e;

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

  function automatic fp32_t word(input data_t beat, input head_t head);
    return beat[32*head+:32];
  endfunction

  logic take;
  logic data_beat;
  logic drop_all;
  logic stopped;

  // HEADER INTAKE
  logic [CountWidth-1:0] header_record;
  logic header_l;
  logic m_visible;
  head_t fold_head;
  logic in_header;
  logic m_write;
  logic fold_step;
  logic fold_last;
  logic header_read;

  // FOLD
  logic fold_valid;
  head_t fold_head_q;
  runmax_t fold_ceiling;
  logic fold_contrib;
  logic fold_nan;
  runmax_t [NumHeads-1:0] merged_max;
  logic folded;

  // RECORD FETCH
  fetch_state_e fetch_state;
  logic [CountWidth-1:0] fetch_record;
  head_t fetch_head;
  runmax_t hold_ceiling;
  logic hold_m_nan;
  fp32_t fetch_l;
  logic fetch_contrib;
  logic [RunMaxWidth:0] distance;
  logic [NumHeads-1:0] started;
  logic next_valid;
  shift_t next_shift;
  logic next_fresh;
  logic next_contrib;
  fp32_t next_sum;
  head_t next_head;
  logic fetch_last;

  // BODY
  logic [CountWidth-1:0] body_record;
  logic [AccRowWidth-1:0] body_row;
  logic [RowCountWidth-1:0] body_rows;
  logic cur_valid;
  shift_t cur_shift;
  logic cur_fresh;
  logic cur_contrib;
  logic body_beat;
  logic body_fire;
  logic head_end;
  logic record_end;
  logic transfer;
  logic add_hold;

  // MERGED SUMS
  logic sum_request;
  logic [ScaleAddLatency-1:0] sum_flight;
  head_t [ScaleAddLatency-1:0] sum_head_pipe;
  logic sum_busy;
  logic sum_out_valid;

  // STREAM INTAKE
  // Beats of a job that is not a merge, of a discarded job or beyond the
  // expected count are dropped so that the stream reaches its marker.
  assign take = collect && partial_in.valid && (partial_in.tag == tag);
  assign data_beat = take && (partial_in.mark == MARK_DATA) && !marker_seen;
  assign stopped = discard || marker_abort;
  assign drop_all = !merge_job || stopped;

  assign in_header = (header_record != part_count);
  assign body_rows = RowCountWidth'({heads, 3'b000}) << dim128;
  assign body_beat = data_beat && !drop_all && !in_header && (body_record != part_count);
  assign fold_last = (fold_head == head_t'(heads - 1'b1));

  assign m_write = data_beat && !drop_all && in_header && !header_l;
  assign fold_step = data_beat && !drop_all && in_header && header_l && m_visible;

  always_comb begin
    partial_in.ready = 1'b0;
    if (take) begin
      if (partial_in.mark != MARK_DATA) begin
        partial_in.ready = !marker_seen;
      end else if (add_hold) begin
        partial_in.ready = add_ready;
      end else if (drop_all || marker_seen) begin
        partial_in.ready = 1'b1;
      end else if (in_header) begin
        partial_in.ready = m_write || (fold_step && fold_last);
      end else if (body_record == part_count) begin
        partial_in.ready = 1'b1;
      end else begin
        partial_in.ready = cur_valid && (!cur_contrib || add_ready);
      end
    end
  end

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

  // HEADER INTAKE
  // The l beat stays on the link while the heads are folded one a cycle against
  // the m beat, which is read back from the store.
  assign header_read = header_l && !drop_all;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      header_record <= '0;
      header_l      <= 1'b0;
      fold_head     <= '0;
      m_visible     <= 1'b0;
    end else begin
      m_visible <= header_read;
      if (m_write) header_l <= 1'b1;
      if (fold_step) begin
        fold_head <= fold_last ? '0 : fold_head + 1'b1;
        if (fold_last) begin
          header_l      <= 1'b0;
          header_record <= header_record + 1'b1;
        end
      end
    end
  end

  // FOLD
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      fold_valid <= 1'b0;
    end else begin
      fold_valid <= fold_step;
    end
  end

  always_ff @(posedge clk) begin
    if (fold_step) begin
      fp32_t m_word;
      logic [30:0] l_magnitude;
      m_word = word(store_rdata, fold_head);
      l_magnitude = 31'(word(partial_in.data, fold_head));
      fold_head_q  <= fold_head;
      fold_ceiling <= ceil_saturated(m_word);
      fold_nan     <= is_nan(m_word[30:0]) || is_nan(l_magnitude);
      fold_contrib <= !is_nan(m_word[30:0]) && !is_nan(l_magnitude) && (l_magnitude != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      poison <= '0;
      live   <= '0;
    end else if (fold_valid) begin
      if (fold_nan) poison[fold_head_q] <= 1'b1;
      if (fold_contrib) live[fold_head_q] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (fold_valid && fold_contrib
        && (!live[fold_head_q] || fold_ceiling > merged_max[fold_head_q])) begin
      merged_max[fold_head_q] <= fold_ceiling;
    end
  end

  assign folded = !in_header && !fold_valid;

  // RECORD FETCH
  // One head of one record is fetched ahead of its body rows. A fetch takes as
  // long as a merged sum, so the sum that a fetch issues sees the total of the
  // previous record even with one head.
  assign fetch_last = (fetch_head == head_t'(heads - 1'b1));
  assign distance = (RunMaxWidth + 1)'(merged_max[fetch_head]) - (RunMaxWidth + 1)'(hold_ceiling);

  always_comb begin
    fp32_t l_word;
    l_word = word(store_rdata, fetch_head);
    fetch_l = l_word;
    fetch_contrib = !hold_m_nan && !is_nan(l_word[30:0]) && (l_word[30:0] != '0);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      fetch_state  <= FETCH_WAIT;
      fetch_record <= '0;
      fetch_head   <= '0;
      started      <= '0;
      next_valid   <= 1'b0;
    end else begin
      if (transfer) next_valid <= 1'b0;
      case (fetch_state)
        FETCH_WAIT: begin
          if (merge_job && folded && !stopped && (fetch_record != part_count) && !next_valid) begin
            fetch_state <= FETCH_M;
          end
        end
        FETCH_M: fetch_state <= FETCH_L;
        FETCH_L: fetch_state <= FETCH_DECODE;
        FETCH_DECODE: begin
          fetch_state <= FETCH_WAIT;
          next_valid  <= 1'b1;
          if (fetch_contrib) started[fetch_head] <= 1'b1;
          fetch_head <= fetch_last ? '0 : fetch_head + 1'b1;
          if (fetch_last) fetch_record <= fetch_record + 1'b1;
        end
        default: fetch_state <= FETCH_WAIT;
      endcase
    end
  end

  assign store_re = header_read || (fetch_state == FETCH_M) || (fetch_state == FETCH_L);
  assign store_raddr = header_read ? {header_record[StoreAddrWidth-2:0], 1'b0}
      : {fetch_record[StoreAddrWidth-2:0], fetch_state == FETCH_L};

  assign store_we = m_write || (fold_step && fold_last);
  assign store_waddr = {header_record[StoreAddrWidth-2:0], header_l};

  always_ff @(posedge clk) begin
    if (fetch_state == FETCH_L) begin
      fp32_t m_word;
      m_word = word(store_rdata, fetch_head);
      hold_ceiling <= ceil_saturated(m_word);
      hold_m_nan   <= is_nan(m_word[30:0]);
    end
    if (fetch_state == FETCH_DECODE) begin
      next_contrib <= fetch_contrib;
      next_fresh <= fetch_contrib && !started[fetch_head];
      next_sum <= fetch_l;
      next_head <= fetch_head;
      next_shift   <= (distance > (RunMaxWidth + 1)'(ShiftMax)) ? shift_t'(ShiftMax)
          : shift_t'(distance);
    end
  end

  // BODY ROWS
  assign head_end   = dim128 ? (body_row[3:0] == 4'hF) : (body_row[2:0] == 3'h7);
  assign record_end = (RowCountWidth'(body_row) == body_rows - 1'b1);
  assign body_fire  = body_beat && partial_in.ready;
  assign transfer   = next_valid && (!cur_valid || (body_fire && head_end));

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      cur_valid   <= 1'b0;
      body_row    <= '0;
      body_record <= '0;
    end else begin
      if (transfer) begin
        cur_valid <= 1'b1;
      end else if (body_fire && head_end) begin
        cur_valid <= 1'b0;
      end
      if (body_fire) begin
        body_row <= record_end ? '0 : body_row + 1'b1;
        if (record_end) body_record <= body_record + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (transfer) begin
      cur_shift   <= next_shift;
      cur_fresh   <= next_fresh;
      cur_contrib <= next_contrib;
    end
  end

  // ACCUMULATOR ADDS
  // A body row goes straight to the add port. Once offered it stays offered until
  // taken, even if the job is discarded meanwhile.
  assign add_valid = body_beat && cur_valid && cur_contrib || add_hold;
  assign add_row   = body_row;
  assign add_data  = partial_in.data;
  assign add_shift = cur_shift;
  assign add_fresh = cur_fresh;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      add_hold <= 1'b0;
    end else begin
      add_hold <= add_valid && !add_ready;
    end
  end

  // MERGED SUMS
  // The term of a record is issued the cycle after its fetch, from the fetch registers.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      sum_request <= 1'b0;
      sum_flight  <= '0;
    end else begin
      sum_request <= (fetch_state == FETCH_DECODE) && fetch_contrib && !stopped;
      sum_flight  <= {sum_flight[ScaleAddLatency-2:0], sum_request};
    end
  end

  always_ff @(posedge clk) begin
    sum_head_pipe <= {sum_head_pipe[ScaleAddLatency-2:0], next_head};
  end

  assign sum_busy = sum_request || (|sum_flight);

  rpa_fp32_scale_add u_sum (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sum_request),
      .a        (next_fresh ? Fp32PosZero : total[next_head]),
      .ka       ('0),
      .b        (next_sum),
      .kb       (next_shift),
      .out_valid(sum_out_valid),
      .result   (total_value)
  );

  assign total_valid = sum_out_valid;
  assign total_head = sum_head_pipe[ScaleAddLatency-1];

  // STATUS
  assign totals_done = folded && (fetch_record == part_count) && (fetch_state == FETCH_WAIT)
      && !sum_busy;
  assign merged = totals_done && (body_record == part_count);
  assign quiet = !sum_busy && !add_valid;

endmodule
