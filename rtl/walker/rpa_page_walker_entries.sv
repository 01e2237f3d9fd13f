// Entry buffer of the page walker: four table blocks, at most two held by each job.
module rpa_page_walker_entries
  import rpa_pkg::*;
#(
    localparam int unsigned BeatWidth = $clog2(BurstBeats)
) (
    input logic clk,
    input logic rst_n,

    // TABLE BEATS
    input logic  beat_valid,
    input mark_e beat_mark,
    input tag_t  beat_tag,
    input data_t beat_data,

    // RESERVATION
    output logic room,           // reserve_tag may request one more block
    input  logic reserve,
    input  tag_t reserve_tag,
    input  logic reserve_parity, // block index bit 0

    // WALK JOB
    input  tag_t                  walk_tag,
    input  logic                  walk_parity,
    input  logic  [BeatWidth-1:0] walk_beat,     // beat of the block that holds the page entry
    output logic                  present,
    input  logic                  read,
    input  logic                  used_up,       // the read takes the last entry of its block
    input  logic                  release_walk,
    output data_t                 rdata,

    // FAILURE
    input logic kill,
    input tag_t kill_tag
);

  localparam int unsigned Blocks = 4;
  localparam int unsigned SlotWidth = $clog2(Blocks);
  localparam int unsigned ArrivedWidth = BeatWidth + 1;
  localparam int unsigned BufferBeats = Blocks * BurstBeats;

  // BLOCK STATE
  logic [      Blocks-1:0] slot_valid;
  tag_t                    slot_tag                                                 [Blocks];
  logic [      Blocks-1:0] slot_parity;
  logic [      Blocks-1:0] slot_second;  // fills after another block of its job
  logic [ArrivedWidth-1:0] slot_arrived                                             [Blocks];

  logic [      Blocks-1:0] free_mask;
  logic [      Blocks-1:0] reserve_match;
  logic [      Blocks-1:0] walk_job;
  logic [      Blocks-1:0] walk_match;
  logic [      Blocks-1:0] beat_match;
  logic [      Blocks-1:0] beat_first;
  logic [      Blocks-1:0] release_mask;
  logic [   SlotWidth-1:0] reserve_slot;
  logic [   SlotWidth-1:0] walk_slot;
  logic [   SlotWidth-1:0] beat_slot;
  logic [      Blocks-1:0] filling;  // blocks of the reserving job still owed beats
  logic                    beat_write;
  logic                    beat_fills;

  function automatic logic [SlotWidth-1:0] lowest(input logic [Blocks-1:0] mask);
    for (int slot = Blocks - 1; slot >= 0; slot--) if (mask[slot]) lowest = SlotWidth'(slot);
    if (mask == '0) lowest = '0;
  endfunction

  // LOOKUP
  // A job holds two consecutive blocks at most, so the block parity names
  // the one that a page uses. Beats fill a job's blocks in request order.
  always_comb begin
    for (int slot = 0; slot < Blocks; slot++) begin
      free_mask[slot] = !slot_valid[slot];
      reserve_match[slot] = slot_valid[slot] && (slot_tag[slot] == reserve_tag);
      walk_job[slot] = slot_valid[slot] && (slot_tag[slot] == walk_tag);
      walk_match[slot] = walk_job[slot] && (slot_parity[slot] == walk_parity);
      beat_match[slot]    = slot_valid[slot] && (slot_tag[slot] == beat_tag)
          && !slot_arrived[slot][BeatWidth];
      beat_first[slot] = beat_match[slot] && !slot_second[slot];
    end
  end

  assign room = (free_mask != '0) && ($countones(reserve_match) < 2);
  assign reserve_slot = lowest(free_mask);
  assign walk_slot = lowest(walk_match);
  assign beat_slot = (beat_first != '0) ? lowest(beat_first) : lowest(beat_match);
  assign present = (walk_match != '0) && (slot_arrived[walk_slot] > ArrivedWidth'(walk_beat));

  // Beats that match no reserved block belong to a job that has failed or
  // ended. They are dropped, which keeps the table stream always ready.
  assign beat_write = beat_valid && (beat_mark == MARK_DATA) && (beat_match != '0);
  assign beat_fills = beat_write && (slot_arrived[beat_slot] == ArrivedWidth'(BurstBeats - 1));

  // A new block fills after the job's earlier one unless that one is full,
  // released, or takes its last beat in this cycle.
  always_comb begin
    for (int slot = 0; slot < Blocks; slot++) begin
      filling[slot] = reserve_match[slot] && !release_mask[slot] && !slot_arrived[slot][BeatWidth]
          && !(beat_fills && (beat_slot == SlotWidth'(slot)));
    end
  end

  // RELEASE
  always_comb begin
    for (int slot = 0; slot < Blocks; slot++) begin
      release_mask[slot] = (read && used_up && (walk_slot == SlotWidth'(slot)))
          || (release_walk && walk_job[slot])
          || (kill && slot_valid[slot] && (slot_tag[slot] == kill_tag));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid  <= '0;
      slot_parity <= '0;
      slot_second <= '0;
      for (int slot = 0; slot < Blocks; slot++) begin
        slot_tag[slot]     <= '0;
        slot_arrived[slot] <= '0;
      end
    end else begin
      for (int slot = 0; slot < Blocks; slot++) begin
        if (reserve && (reserve_slot == SlotWidth'(slot))) begin
          slot_valid[slot]   <= 1'b1;
          slot_tag[slot]     <= reserve_tag;
          slot_parity[slot]  <= reserve_parity;
          slot_second[slot]  <= (filling != '0);
          slot_arrived[slot] <= '0;
        end else begin
          if (release_mask[slot]) slot_valid[slot] <= 1'b0;
          if (beat_write && (beat_slot == SlotWidth'(slot))) begin
            slot_arrived[slot] <= slot_arrived[slot] + 1'b1;
          end
          if (beat_fills && (slot_tag[slot] == beat_tag)) slot_second[slot] <= 1'b0;
        end
      end
    end
  end

  // STORAGE
  // The array enables are gated with rst_n because state is random during the
  // first reset cycle.
  rpa_ram_1r1w #(
      .Depth     (BufferBeats),
      .Width     (DataWidth),
      .MacroDepth(64)
  ) u_beats (
      .clk  (clk),
      .we   (beat_write && rst_n),
      .waddr({beat_slot, slot_arrived[beat_slot][BeatWidth-1:0]}),
      .wdata(beat_data),
      .wmask('1),
      .re   (read && rst_n),
      .raddr({walk_slot, walk_beat}),
      .rdata(rdata)
  );

endmodule
