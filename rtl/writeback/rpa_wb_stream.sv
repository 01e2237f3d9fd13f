// Output sequence of a job: partial header words, accumulator rows through the lanes, and beat store writes.
module rpa_wb_stream
  import rpa_pkg::*;
  import rpa_fp32_pkg::*;
#(
    parameter  int unsigned Slots     = 16,
    localparam int unsigned SlotWidth = $clog2(Slots)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // JOB
    input  logic                 partial,
    input  logic  [         3:0] heads,
    input  logic                 dim128,
    input  fp32_t                v_scale,
    input  logic                 header_enable,
    output logic                 header_done,
    input  logic                 body_start,
    input  logic          [NumHeads-1:0] nan_heads,
    input  logic          [NumHeads-1:0] zero_heads,
    input  fp32_operand_t [NumHeads-1:0] weight,
    input  logic          [NumHeads-1:0] weight_ready,
    output logic                         nan_seen,

    // PARTIAL HEADER
    output logic  [3:0] header_index,  // m of head i for i < 8, then l of head i - 8
    input  fp32_t       header_word,

    // WEIGHT PRODUCTS
    input  logic          op_valid,
    output logic          op_ready,
    input  head_t         op_head,
    input  fp32_t         op_value,
    output logic          result_valid,
    output head_t         result_head,
    output fp32_operand_t result_weight,

    // ACCUMULATOR READ
    output logic                    acc_ren,
    output logic  [AccRowWidth-1:0] acc_raddr,
    input  data_t                   acc_rdata,

    // BEAT STORE
    output logic                  store_we,
    output logic  [SlotWidth-1:0] store_slot,
    output data_t                 store_wdata,
    output data_t                 store_wmask,
    output logic                  beat_done,
    input  logic                  beat_free
);

  localparam int unsigned Lanes = 4;
  localparam int unsigned HalfWidth = DataWidth / 2;
  localparam int unsigned QuarterWidth = DataWidth / 4;
  localparam int unsigned HeaderWords = 2 * NumHeads;
  localparam int unsigned HeaderWrites = HeaderWords + 6;  // then six zero beats
  localparam int unsigned HeaderCountWidth = $clog2(HeaderWrites + 1);
  localparam int unsigned GroupWidth = $clog2(AccRows * 2 + 1);
  localparam int unsigned CreditWidth = $clog2(Slots + 1);

  typedef struct packed {
    logic  weight_op;  // a weight product for lane 0, not an accumulator group
    head_t head;
    logic  nan;
    logic  zero;
  } lane_side_t;

  typedef struct packed {
    lane_side_t lane;
    logic       half;  // elements 4 to 7 of the row
    logic       bf16;
  } side_t;

  // CREDITS
  logic [CreditWidth-1:0] free_slots;
  logic credit;
  logic reserve;

  assign credit = (free_slots != '0);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      free_slots <= CreditWidth'(Slots);
    end else begin
      free_slots <= free_slots - CreditWidth'(reserve) + CreditWidth'(beat_free);
    end
  end

  // HEADER WRITER
  logic [HeaderCountWidth-1:0] header_count;
  logic header_words;
  logic header_first;
  logic header_last;
  logic header_write;
  fp32_t header_word_q;

  assign header_done  = (header_count == HeaderCountWidth'(HeaderWrites));
  assign header_words = (header_count < HeaderCountWidth'(HeaderWords));
  assign header_first = !header_words || (header_count[2:0] == 3'd0);
  assign header_last  = !header_words || (header_count[2:0] == 3'd7);
  assign header_write = header_enable && !header_done && (!header_first || credit);

  // The word comes from the head state link and is registered before it is
  // written, so the index runs one word ahead of the writes.
  assign header_index = header_count[3:0] + 4'(header_write);

  always_ff @(posedge clk) begin
    header_word_q <= header_word;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      header_count <= '0;
    end else if (header_write) begin
      header_count <= header_count + 1'b1;
    end
  end

  // BODY ISSUE
  logic body_active;
  logic [GroupWidth-1:0] group;
  logic [GroupWidth-1:0] body_groups;
  logic [AccRowWidth-1:0] row;
  head_t row_head;
  logic beat_first;
  logic op_inflight;
  logic op_issue;
  logic body_issue;
  side_t issue_side;

  assign body_groups = GroupWidth'({heads, 4'b0000}) << dim128;
  assign row = AccRowWidth'(group >> 1);
  assign row_head = dim128 ? head_t'(row >> 4) : head_t'(row >> 3);
  assign beat_first = partial ? !group[0] : (group[1:0] == 2'd0);

  // A weight product takes the issue slot ahead of the rows, which may be waiting for it.
  assign op_issue = op_valid && !op_inflight;
  assign body_issue = body_active && (group != body_groups) && !op_issue
      && (partial || weight_ready[row_head]) && (!beat_first || credit);
  assign reserve = (header_write && header_first) || (body_issue && beat_first);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      body_active <= 1'b0;
      group       <= '0;
      op_inflight <= 1'b0;
    end else begin
      if (body_start) body_active <= 1'b1;
      if (body_issue) group <= group + 1'b1;
      if (op_issue) begin
        op_inflight <= 1'b1;
      end else if (op_ready) begin
        op_inflight <= 1'b0;
      end
    end
  end

  assign acc_ren   = body_issue;
  assign acc_raddr = row;

  always_comb begin
    issue_side.lane.weight_op = op_issue;
    issue_side.lane.head = op_issue ? op_head : row_head;
    issue_side.lane.nan = !op_issue && nan_heads[row_head];
    issue_side.lane.zero = !op_issue && zero_heads[row_head];
    issue_side.half = group[0];
    issue_side.bf16 = !op_issue && !partial;
  end

  // READ LATENCY
  logic [AccReadLatency-1:0] read_valid;
  side_t [AccReadLatency-1:0] read_side;
  side_t lane_side;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      read_valid <= '0;
    end else begin
      read_valid <= {read_valid[AccReadLatency-2:0], body_issue || op_issue};
    end
  end

  always_ff @(posedge clk) begin
    read_side <= {read_side[AccReadLatency-2:0], issue_side};
  end

  assign lane_side = read_side[AccReadLatency-1];

  // The weight product is taken when it enters the lanes, so its operand stays held
  // until then.
  assign op_ready  = read_valid[AccReadLatency-1] && lane_side.lane.weight_op;

  // LANES
  fp32_t [Lanes-1:0] lane_a;
  fp32_operand_t lane_b;
  logic out_valid;
  fp32_t [Lanes-1:0] out_word;
  fp32_operand_t out_weight;
  logic out_bf16;
  lane_side_t out_side;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      lane_a[lane] = acc_rdata[HalfWidth*lane_side.half+32*lane+:32];
    end
    if (lane_side.lane.weight_op) lane_a[0] = op_value;
    lane_b = (lane_side.lane.weight_op || partial) ? fp32_unpack(v_scale)
        : weight[lane_side.lane.head];
  end

  rpa_wb_lanes #(
      .Lanes    (Lanes),
      .SideWidth($bits(lane_side_t))
  ) u_lanes (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (read_valid[AccReadLatency-1]),
      .in_a     (lane_a),
      .in_b     (lane_b),
      .in_bf16  (lane_side.bf16),
      .in_side  (lane_side.lane),
      .out_valid(out_valid),
      .out_word  (out_word),
      .out_weight(out_weight),
      .out_bf16 (out_bf16),
      .out_side (out_side)
  );

  // WEIGHT RESULTS
  assign result_valid  = out_valid && out_side.weight_op;
  assign result_head   = out_side.head;
  assign result_weight = out_weight;

  // STORE WRITES
  logic body_write;
  logic [1:0] chunk;
  logic chunk_last;
  logic [SlotWidth-1:0] write_slot;
  fp32_t [Lanes-1:0] body_word;
  logic [HalfWidth-1:0] fp32_chunk;
  logic [QuarterWidth-1:0] bf16_chunk;

  assign body_write = out_valid && !out_side.weight_op;
  assign chunk_last = out_bf16 ? (chunk == 2'd3) : (chunk == 2'd1);

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      if (out_side.nan) begin
        body_word[lane] = out_bf16 ? fp32_t'(Bf16QuietNan) : Fp32QuietNan;
      end else if (out_side.zero) begin
        body_word[lane] = Fp32PosZero;
      end else begin
        body_word[lane] = out_word[lane];
      end
      fp32_chunk[32*lane+:32] = body_word[lane];
      bf16_chunk[16*lane+:16] = body_word[lane][15:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      chunk      <= '0;
      write_slot <= '0;
    end else begin
      if (body_write) chunk <= chunk_last ? '0 : chunk + 1'b1;
      if (beat_done) write_slot <= write_slot + 1'b1;
    end
  end

  assign store_we   = header_write || body_write;
  assign store_slot = write_slot;
  assign beat_done  = (header_write && header_last) || (body_write && chunk_last);

  // Header words are written before the body starts, so the registered body flag
  // selects the write data.
  always_comb begin
    if (!body_active) begin
      store_wdata = {(DataWidth / 32) {header_words ? header_word_q : Fp32PosZero}};
      store_wmask = header_words ? (data_t'(32'hFFFF_FFFF) << (32 * header_count[2:0])) : '1;
    end else if (out_bf16) begin
      store_wdata = {(DataWidth / QuarterWidth) {bf16_chunk}};
      store_wmask = data_t'({QuarterWidth{1'b1}}) << (QuarterWidth * chunk);
    end else begin
      store_wdata = {2{fp32_chunk}};
      store_wmask = data_t'({HalfWidth{1'b1}}) << (HalfWidth * chunk[0]);
    end
  end

  // NAN FLAG
  logic write_nan;

  always_comb begin
    write_nan = 1'b0;
    if (!body_active) begin
      write_nan = header_words && (header_word_q[30:23] == 8'hFF) && (header_word_q[22:0] != '0);
    end else begin
      for (int lane = 0; lane < Lanes; lane++) begin
        if (out_bf16) begin
          write_nan |= (body_word[lane][14:7] == 8'hFF) && (body_word[lane][6:0] != '0);
        end else begin
          write_nan |= (body_word[lane][30:23] == 8'hFF) && (body_word[lane][22:0] != '0);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      nan_seen <= 1'b0;
    end else if (store_we && write_nan) begin
      nan_seen <= 1'b1;
    end
  end

endmodule
