// Online softmax that turns score pages into probability tiles and keeps the per-head state.
module rpa_softmax
  import rpa_pkg::*;
  import rpa_softmax_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          rpa_cjob_if.unit compute_job,
          rpa_score_if.dst scores,
          rpa_ptile_if.src prob_tiles,
          rpa_head_if.src  head_state
);

  localparam int unsigned Tiles = 2;
  localparam row_t LastToken = row_t'(PageTokens - 1);

  typedef enum logic {
    STATE_RUN,
    STATE_MARKER
  } state_e;

  typedef struct packed {
    logic                 tile;
    logic [PairWidth-1:0] pair;
    row_t                 token;
    logic                 present1;   // head 2 * pair + 1 is below G
    logic                 page_last;  // last head pair of the page
  } side_t;

  typedef struct packed {
    mark_e  mark;
    tag_t   tag;
    head_t  head;
    row_t   token;
    row_t   row_first;
    row_t   row_last;
    logic   pair;
    logic   last;
    score_t score0;
    score_t score1;
  } score_beat_t;

  state_e state;
  logic clear;

  // JOB FIELDS
  // The fields are registered. A job's first transfer leaves the skid buffer
  // two cycles after active rises at the earliest, and the fields hold until
  // active falls after the job's head state.
  tag_t job_tag;
  logic [HeadCountWidth-1:0] heads;

  always_ff @(posedge clk) begin
    job_tag <= compute_job.tag;
    heads   <= compute_job.desc.heads;
  end

  // SCORE SKID
  // The link closes from the cycle after the job's marker until active falls,
  // because the source may offer the next job's transfers while the old job
  // is still active.
  rpa_score_if score_beat ();
  score_beat_t skid_in;
  score_beat_t skid_out;
  logic link_marker;
  logic link_closed;
  logic link_close;

  assign skid_in = '{
          mark: scores.mark,
          tag: scores.tag,
          head: scores.head,
          token: scores.token,
          row_first: scores.row_first,
          row_last: scores.row_last,
          pair: scores.pair,
          last: scores.last,
          score0: scores.score0,
          score1: scores.score1
      };
  assign link_marker = scores.valid && scores.ready && scores.mark != MARK_DATA;
  assign link_close = !compute_job.active || link_closed || link_marker;

  always_ff @(posedge clk) begin
    if (!rst_n || !compute_job.active) begin
      link_closed <= 1'b0;
    end else if (link_marker) begin
      link_closed <= 1'b1;
    end
  end

  rpa_skid #(
      .Depth(2),
      .Width($bits(score_beat_t))
  ) u_score_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .close    (link_close),
      .in_valid (scores.valid),
      .in_ready (scores.ready),
      .in_data  (skid_in),
      .out_valid(score_beat.valid),
      .out_ready(score_beat.ready),
      .out_data (skid_out)
  );

  assign score_beat.mark = skid_out.mark;
  assign score_beat.tag = skid_out.tag;
  assign score_beat.head = skid_out.head;
  assign score_beat.token = skid_out.token;
  assign score_beat.row_first = skid_out.row_first;
  assign score_beat.row_last = skid_out.row_last;
  assign score_beat.pair = skid_out.pair;
  assign score_beat.last = skid_out.last;
  assign score_beat.score0 = skid_out.score0;
  assign score_beat.score1 = skid_out.score1;

  // INTAKE
  logic job_match;
  logic accept;
  logic drained;
  logic take;
  logic marker_take;
  logic intake_busy;
  logic buffer_we;
  logic [WordAddrWidth-1:0] buffer_waddr;
  logic [WordWidth-1:0] buffer_wdata;
  logic [WordWidth-1:0] buffer_wmask;
  logic release_valid;
  logic release_bank;
  logic group_valid;
  logic group_take;
  group_t group;

  assign job_match = compute_job.active && score_beat.tag == job_tag;

  always_comb begin
    score_beat.ready = 1'b0;
    if (state == STATE_RUN && job_match) begin
      score_beat.ready = (score_beat.mark == MARK_DATA) ? accept : drained;
    end
  end

  assign take = score_beat.valid && score_beat.ready && score_beat.mark == MARK_DATA;
  assign marker_take = score_beat.valid && score_beat.ready && score_beat.mark != MARK_DATA;

  rpa_softmax_intake u_intake (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .heads        (heads),
      .head         (score_beat.head),
      .token        (score_beat.token),
      .row_first    (score_beat.row_first),
      .row_last     (score_beat.row_last),
      .pair         (score_beat.pair),
      .last         (score_beat.last),
      .score0       (score_beat.score0),
      .score1       (score_beat.score1),
      .accept       (accept),
      .take         (take),
      .busy         (intake_busy),
      .buffer_we    (buffer_we),
      .buffer_waddr (buffer_waddr),
      .buffer_wdata (buffer_wdata),
      .buffer_wmask (buffer_wmask),
      .release_valid(release_valid),
      .release_bank (release_bank),
      .group_valid  (group_valid),
      .group_take   (group_take),
      .group        (group)
  );

  // PAGE BUFFER
  logic buffer_re;
  logic [WordAddrWidth-1:0] buffer_raddr;
  logic [WordWidth-1:0] buffer_rdata;

  rpa_ram_1r1w #(
      .Depth     (BufferWords),
      .Width     (WordWidth),
      .MacroDepth(BufferWords)
  ) u_buffer (
      .clk  (clk),
      .we   (buffer_we),
      .waddr(buffer_waddr),
      .wdata(buffer_wdata),
      .wmask(buffer_wmask),
      .re   (buffer_re),
      .raddr(buffer_raddr),
      .rdata(buffer_rdata)
  );

  // READER
  logic [Tiles-1:0] tile_free;
  logic allocate;
  logic alloc_tile;
  logic start;
  logic start_page_first;
  logic start_tile;
  shift_t [Lanes-1:0] start_shift;
  logic [Lanes-1:0] start_fresh;
  shift_t [Lanes-1:0] group_shift;
  logic [Lanes-1:0][NexpWidth-1:0] group_nexp;
  logic read_valid;
  logic [Lanes-1:0] read_masked;
  runmax_t [Lanes-1:0] read_runmax;
  side_t read_side;
  logic reader_busy;
  runmax_t [NumHeads-1:0] runmax;
  logic [NumHeads-1:0] empty;
  logic [NumHeads-1:0] poison;

  rpa_softmax_reader u_reader (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .heads           (heads),
      .group_valid     (group_valid),
      .group_take      (group_take),
      .group           (group),
      .tile_free       (tile_free),
      .allocate        (allocate),
      .alloc_tile      (alloc_tile),
      .start           (start),
      .start_page_first(start_page_first),
      .start_tile      (start_tile),
      .start_shift     (start_shift),
      .start_fresh     (start_fresh),
      .group_shift     (group_shift),
      .group_nexp      (group_nexp),
      .buffer_re       (buffer_re),
      .buffer_raddr    (buffer_raddr),
      .release_valid   (release_valid),
      .release_bank    (release_bank),
      .exp_valid       (read_valid),
      .exp_masked      (read_masked),
      .exp_runmax      (read_runmax),
      .exp_pair        (read_side.pair),
      .exp_token       (read_side.token),
      .exp_present1    (read_side.present1),
      .exp_tile        (read_side.tile),
      .exp_page_last   (read_side.page_last),
      .busy            (reader_busy),
      .runmax          (runmax),
      .empty           (empty),
      .poison          (poison)
  );

  // EXPONENTIALS
  logic exp_valid;
  side_t exp_side;
  prob_t [Lanes-1:0] exp_prob;
  logic exp_busy;

  rpa_softmax_exp #(
      .Lanes    (Lanes),
      .SideWidth($bits(side_t))
  ) u_exp (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_valid),
      .in_side  (read_side),
      .masked   (read_masked),
      .score    (buffer_rdata),
      .runmax   (read_runmax),
      .out_valid(exp_valid),
      .out_side (exp_side),
      .prob     (exp_prob),
      .busy     (exp_busy)
  );

  logic exp_first;
  logic exp_last;

  assign exp_first = exp_side.token == '0;
  assign exp_last = exp_side.token == LastToken;

  // TILE WRITES
  // Both lanes hold heads 2p and 2p + 1 of one token.
  assign prob_tiles.we = {exp_valid && exp_side.present1, exp_valid};
  assign prob_tiles.wbuf = exp_side.tile;
  assign prob_tiles.whead = {{exp_side.pair, 1'b1}, {exp_side.pair, 1'b0}};
  assign prob_tiles.wtoken = {exp_side.token, exp_side.token};
  assign prob_tiles.wprob = exp_prob;

  // RUNNING SUMS
  fp32_t [NumHeads-1:0] running_sum;
  logic sum_busy;

  rpa_softmax_sum u_sum (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .in_valid   (exp_valid),
      .in_first   (exp_first),
      .in_last    (exp_last),
      .in_pair    (exp_side.pair),
      .in_present1(exp_side.present1),
      .in_prob    (exp_prob),
      .group_shift(group_shift),
      .group_nexp (group_nexp),
      .running_sum(running_sum),
      .busy       (sum_busy)
  );

  // TILE STATE
  // A tile is free until the first head pair of a page takes it, done once
  // its last probability is written, and free again after its hand-off.
  shift_t [Tiles-1:0][NumHeads-1:0] tile_shift;
  logic [Tiles-1:0][NumHeads-1:0] tile_fresh;
  logic [Tiles-1:0] tile_done;
  logic handoff;
  logic handoff_tile;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      tile_free <= '1;
      tile_done <= '0;
    end else begin
      if (allocate) tile_free[alloc_tile] <= 1'b0;
      if (exp_valid && exp_side.page_last && exp_last) tile_done[exp_side.tile] <= 1'b1;
      if (handoff) begin
        tile_done[handoff_tile] <= 1'b0;
        tile_free[handoff_tile] <= 1'b1;
      end
    end
  end

  // Heads that no pair of the page reaches keep shift 0 and fresh clear.
  always_ff @(posedge clk) begin
    if (start) begin
      for (int head = 0; head < NumHeads; head++) begin
        if (head_t'(head) >> 1 == head_t'(group.pair)) begin
          tile_shift[start_tile][head] <= start_shift[head%Lanes];
          tile_fresh[start_tile][head] <= start_fresh[head%Lanes];
        end else if (start_page_first) begin
          tile_shift[start_tile][head] <= '0;
          tile_fresh[start_tile][head] <= 1'b0;
        end
      end
    end
  end

  // TILE HAND-OFF AND MARKERS
  mark_e marker_mark;
  logic  tile_marker_sent;
  logic  head_state_sent;
  logic  tile_marker_handshake;
  logic  head_state_handshake;

  assign drained = !intake_busy && !group_valid && !reader_busy && !exp_busy && !sum_busy
      && (tile_done == '0);

  always_comb begin
    prob_tiles.valid  = 1'b0;
    prob_tiles.mark   = MARK_DATA;
    prob_tiles.buffer = handoff_tile;
    prob_tiles.shift  = '0;
    prob_tiles.fresh  = '0;
    if (state == STATE_RUN) begin
      prob_tiles.valid = tile_done[handoff_tile];
      prob_tiles.shift = tile_shift[handoff_tile];
      prob_tiles.fresh = tile_fresh[handoff_tile];
    end else begin
      prob_tiles.valid = !tile_marker_sent;
      prob_tiles.mark  = marker_mark;
    end
  end

  assign prob_tiles.tag = job_tag;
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
  assign head_state.tag = job_tag;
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
        marker_mark      <= score_beat.mark;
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
