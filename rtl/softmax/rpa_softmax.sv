// Online softmax that turns score pages into probability tiles and keeps the per-head state.
module rpa_softmax
  import rpa_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          rpa_cjob_if.unit compute_job,
          rpa_score_if.dst scores,
          rpa_ptile_if.src prob_tiles,
          rpa_head_if.src  head_state
);

  localparam int unsigned Banks = 2;
  localparam int unsigned HeadCountWidth = HeadWidth + 1;
  localparam int unsigned PairWidth = HeadWidth - 1;
  localparam int unsigned WordAddrWidth = 1 + RowWidth + PairWidth;
  localparam int unsigned WordWidth = 64;
  localparam int unsigned BufferWords = 1 << WordAddrWidth;
  localparam int unsigned ProgressWidth = PairWidth + RowWidth;
  localparam int unsigned RunMaxDiffWidth = RunMaxWidth + 1;
  localparam row_t LastToken = row_t'(PageTokens - 1);

  typedef enum logic {
    STATE_RUN,
    STATE_MARKER
  } state_e;

  typedef struct packed {
    logic                 tile;
    logic [PairWidth-1:0] pair;
    row_t                 token;
    logic                 odd_valid;  // head 2 * pair + 1 is below G
    logic                 page_last;
  } read_side_t;

  typedef logic signed [RunMaxDiffWidth-1:0] runmax_diff_t;

  state_e state;
  logic clear;
  logic [HeadCountWidth-1:0] heads;
  logic [PairWidth:0] pair_count;

  assign heads = compute_job.desc.heads;
  assign pair_count = heads[HeadCountWidth-1:1] + PairWidth'(heads[0]);

  // INTAKE
  logic take;
  logic marker_take;
  logic write_bank;
  logic intake_busy;
  logic buffer_we;
  logic [WordAddrWidth-1:0] buffer_waddr;
  logic [WordWidth-1:0] buffer_wdata;
  logic release_valid;
  logic release_bank;
  logic complete;
  logic complete_bank;
  logic [Banks-1:0][NumHeads-1:0] page_live;
  logic [Banks-1:0][NumHeads-1:0] page_poison;
  runmax_t [Banks-1:0][NumHeads-1:0] page_ceiling;

  rpa_softmax_intake u_intake (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .heads        (heads),
      .take         (take),
      .head         (scores.head),
      .token        (scores.token),
      .pair         (scores.pair),
      .last         (scores.last),
      .score0       (scores.score0),
      .score1       (scores.score1),
      .write_bank   (write_bank),
      .busy         (intake_busy),
      .buffer_we    (buffer_we),
      .buffer_waddr (buffer_waddr),
      .buffer_wdata (buffer_wdata),
      .release_valid(release_valid),
      .release_bank (release_bank),
      .complete     (complete),
      .complete_bank(complete_bank),
      .page_live    (page_live),
      .page_poison  (page_poison),
      .page_ceiling (page_ceiling)
  );

  // PAGE BUFFER
  // Both banks fit one 128 x 64 register file, far smaller than 8 Kbit of
  // flops. A word holds heads 2k and 2k + 1 of one token.
  logic buffer_re;
  logic [WordAddrWidth-1:0] buffer_raddr;
  logic [WordWidth-1:0] buffer_rdata;

  rpa_ram_1r1w #(
      .Depth(BufferWords),
      .Width(WordWidth)
  ) u_buffer (
      .clk  (clk),
      .we   (buffer_we),
      .waddr(buffer_waddr),
      .wdata(buffer_wdata),
      .re   (buffer_re),
      .raddr(buffer_raddr),
      .rdata(buffer_rdata)
  );

  // BANK AND TILE STATE
  logic [Banks-1:0] filled;  // complete page not yet being read
  logic [Banks-1:0] tile_free;
  logic [Banks-1:0] tile_done;  // all probabilities written, hand-off pending
  logic [Banks-1:0] summing;  // running sums of the tile's page not yet updated
  logic next_bank;
  logic alloc_tile;
  logic handoff_tile;

  logic reading;
  logic read_bank;
  logic read_tile;
  logic [PairWidth-1:0] read_pair;
  row_t read_token;
  logic last_word;
  logic start;

  logic handoff;
  logic sum_done;
  logic sum_done_tile;
  logic exp_out_valid;
  read_side_t exp_side;
  logic drained;

  // The reader walks a bank in head-pair order while the next page of that
  // bank arrives in token order, so a new word may only land on a word that
  // has already been read.
  logic [ProgressWidth-1:0] incoming_index;
  logic [ProgressWidth-1:0] read_index;
  logic bank_writable;
  logic job_match;

  assign incoming_index = {scores.head[HeadWidth-1:1], scores.token};
  assign read_index = {read_pair, read_token};
  assign bank_writable = !filled[write_bank]
      && !(reading && read_bank == write_bank && incoming_index > read_index);
  assign job_match = compute_job.active && scores.tag == compute_job.tag;

  assign drained = (filled == '0) && !reading && (summing == '0) && (tile_done == '0)
      && !intake_busy;

  always_comb begin
    scores.ready = 1'b0;
    if (state == STATE_RUN && job_match) begin
      scores.ready = (scores.mark == MARK_DATA) ? bank_writable : drained;
    end
  end

  assign take = scores.valid && scores.ready && scores.mark == MARK_DATA;
  assign marker_take = scores.valid && scores.ready && scores.mark != MARK_DATA;

  // PAGE START
  assign last_word = reading && read_token == LastToken
      && (PairWidth + 1)'(read_pair) == pair_count - (PairWidth + 1)'(1);
  assign start = state == STATE_RUN && filled[next_bank] && tile_free[alloc_tile]
      && !summing[alloc_tile] && (!reading || last_word);
  assign release_valid = start;
  assign release_bank = next_bank;

  runmax_t [NumHeads-1:0] runmax;
  logic [NumHeads-1:0] empty;
  logic [NumHeads-1:0] poison;
  runmax_t [Banks-1:0][NumHeads-1:0] context_runmax;
  shift_t [Banks-1:0][NumHeads-1:0] context_shift;
  logic [Banks-1:0][NumHeads-1:0] context_fresh;
  runmax_t [NumHeads-1:0] start_runmax;
  shift_t [NumHeads-1:0] start_shift;
  logic [NumHeads-1:0] start_fresh;

  always_comb begin
    for (int head = 0; head < NumHeads; head++) begin
      runmax_diff_t rise;
      runmax_t ceiling;
      ceiling = page_ceiling[next_bank][head];
      rise = runmax_diff_t'(ceiling) - runmax_diff_t'(runmax[head]);
      start_runmax[head] = runmax[head];
      start_shift[head] = '0;
      start_fresh[head] = 1'b0;
      if (page_live[next_bank][head]) begin
        if (empty[head]) begin
          start_runmax[head] = ceiling;
          start_fresh[head]  = 1'b1;
        end else if (rise > 0) begin
          start_runmax[head] = ceiling;
          start_shift[head]  = (rise > runmax_diff_t'(ShiftMax))
              ? shift_t'(ShiftMax) : shift_t'(rise);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      runmax <= '0;
      empty  <= '1;
      poison <= '0;
    end else if (start) begin
      runmax <= start_runmax;
      empty  <= empty & ~page_live[next_bank];
      poison <= poison | page_poison[next_bank];
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      context_runmax[alloc_tile] <= start_runmax;
      context_shift[alloc_tile]  <= start_shift;
      context_fresh[alloc_tile]  <= start_fresh;
    end
  end

  // READER
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      reading    <= 1'b0;
      read_bank  <= 1'b0;
      read_tile  <= 1'b0;
      read_pair  <= '0;
      read_token <= '0;
      next_bank  <= 1'b0;
      alloc_tile <= 1'b0;
    end else begin
      if (reading) begin
        read_token <= read_token + row_t'(1);
        if (read_token == LastToken) read_pair <= read_pair + PairWidth'(1);
        if (last_word) reading <= 1'b0;
      end
      if (start) begin
        reading    <= 1'b1;
        read_bank  <= next_bank;
        read_tile  <= alloc_tile;
        read_pair  <= '0;
        read_token <= '0;
        next_bank  <= !next_bank;
        alloc_tile <= !alloc_tile;
      end
    end
  end

  assign buffer_re = reading;
  assign buffer_raddr = {read_bank, read_token, read_pair};

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      filled    <= '0;
      tile_free <= '1;
      tile_done <= '0;
      summing   <= '0;
    end else begin
      if (complete) filled[complete_bank] <= 1'b1;
      if (start) begin
        filled[next_bank]     <= 1'b0;
        tile_free[alloc_tile] <= 1'b0;
        summing[alloc_tile]   <= 1'b1;
      end
      if (exp_out_valid && exp_side.page_last) tile_done[exp_side.tile] <= 1'b1;
      if (sum_done) summing[sum_done_tile] <= 1'b0;
      if (handoff) begin
        tile_done[handoff_tile] <= 1'b0;
        tile_free[handoff_tile] <= 1'b1;
      end
    end
  end

  // EXPONENTIALS
  logic read_valid_q;
  read_side_t read_side_q;
  runmax_t [1:0] read_runmax_q;
  read_side_t read_side;
  prob_t [1:0] exp_prob;

  assign read_side = '{
          tile: read_tile,
          pair: read_pair,
          token: read_token,
          odd_valid: (HeadCountWidth'({read_pair, 1'b1}) < heads),
          page_last: last_word
      };

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= reading;
    end
  end

  always_ff @(posedge clk) begin
    read_side_q      <= read_side;
    read_runmax_q[0] <= context_runmax[read_tile][{read_pair, 1'b0}];
    read_runmax_q[1] <= context_runmax[read_tile][{read_pair, 1'b1}];
  end

  rpa_softmax_exp #(
      .Lanes    (2),
      .SideWidth($bits(read_side_t))
  ) u_exp (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_valid_q),
      .in_side  (read_side_q),
      .score    (buffer_rdata),
      .runmax   (read_runmax_q),
      .out_valid(exp_out_valid),
      .out_side (exp_side),
      .prob     (exp_prob)
  );

  // TILE WRITES
  assign prob_tiles.we = exp_out_valid;
  assign prob_tiles.wbuf = exp_side.tile;
  assign prob_tiles.whead = {exp_side.pair, 1'b0};
  assign prob_tiles.wtoken = exp_side.token;
  assign prob_tiles.wpair = exp_side.odd_valid;
  assign prob_tiles.wprob0 = exp_prob[0];
  assign prob_tiles.wprob1 = exp_prob[1];

  // RUNNING SUMS
  fp32_t [NumHeads-1:0] running_sum;

  rpa_softmax_sum u_sum (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .heads        (heads),
      .in_valid     (exp_out_valid),
      .in_pair      (exp_side.odd_valid),
      .in_tile      (exp_side.tile),
      .in_pair_index(exp_side.pair),
      .in_token     (exp_side.token),
      .in_prob0     (exp_prob[0]),
      .in_prob1     (exp_prob[1]),
      .context_shift(context_shift),
      .running_sum  (running_sum),
      .done         (sum_done),
      .done_tile    (sum_done_tile)
  );

  // TILE HAND-OFF AND MARKERS
  mark_e marker_mark;
  logic  tile_marker_sent;
  logic  head_state_sent;
  logic  tile_marker_handshake;
  logic  head_state_handshake;

  always_comb begin
    prob_tiles.valid  = 1'b0;
    prob_tiles.mark   = MARK_DATA;
    prob_tiles.buffer = handoff_tile;
    prob_tiles.shift  = '0;
    prob_tiles.fresh  = '0;
    if (state == STATE_RUN) begin
      prob_tiles.valid = tile_done[handoff_tile];
      prob_tiles.shift = context_shift[handoff_tile];
      prob_tiles.fresh = context_fresh[handoff_tile];
    end else begin
      prob_tiles.valid = !tile_marker_sent;
      prob_tiles.mark  = marker_mark;
    end
  end

  assign prob_tiles.tag = compute_job.tag;
  assign handoff = state == STATE_RUN && prob_tiles.valid && prob_tiles.ready;
  assign tile_marker_handshake = state == STATE_MARKER && prob_tiles.valid && prob_tiles.ready;

  logic [NumHeads-1:0] final_empty;
  logic [NumHeads-1:0] final_poison;
  runmax_t [NumHeads-1:0] final_runmax;
  fp32_t [NumHeads-1:0] final_sum;

  always_comb begin
    for (int head = 0; head < NumHeads; head++) begin
      logic present;
      present = HeadCountWidth'(head) < heads;
      final_empty[head] = !present || empty[head];
      final_poison[head] = present && poison[head];
      final_runmax[head] = final_empty[head] ? '0 : runmax[head];
      final_sum[head] = final_empty[head] ? Fp32PosZero : running_sum[head];
    end
  end

  assign head_state.valid = state == STATE_MARKER && !head_state_sent;
  assign head_state.mark = marker_mark;
  assign head_state.tag = compute_job.tag;
  assign head_state.runmax = final_runmax;
  assign head_state.sum = final_sum;
  assign head_state.empty = final_empty;
  assign head_state.poison = final_poison;

  assign head_state_handshake = head_state.valid && head_state.ready;
  assign clear = state == STATE_MARKER && (tile_marker_sent || tile_marker_handshake)
      && (head_state_sent || head_state_handshake);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state            <= STATE_RUN;
      marker_mark      <= MARK_END;
      tile_marker_sent <= 1'b0;
      head_state_sent  <= 1'b0;
    end else if (state == STATE_RUN) begin
      if (marker_take) begin
        state            <= STATE_MARKER;
        marker_mark      <= scores.mark;
        tile_marker_sent <= 1'b0;
        head_state_sent  <= 1'b0;
      end
    end else begin
      if (tile_marker_handshake) tile_marker_sent <= 1'b1;
      if (head_state_handshake) head_state_sent <= 1'b1;
      if (clear) state <= STATE_RUN;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      handoff_tile <= 1'b0;
    end else if (handoff) begin
      handoff_tile <= !handoff_tile;
    end
  end

endmodule
