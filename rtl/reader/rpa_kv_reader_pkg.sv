// Slot descriptor and sizes shared by the parts of the KV read engine.
package rpa_kv_reader_pkg;
  import rpa_pkg::*;

  // PAGE GEOMETRY
  localparam int unsigned PageBursts = 16;  // bursts of the largest page (BF16, d = 128)
  localparam int unsigned PageBurstWidth = $clog2(PageBursts);
  localparam int unsigned PageBeatWidth = PageBurstWidth + $clog2(BurstBeats);
  localparam int unsigned StageSlotsMax = 8;
  localparam int unsigned PageQueueDepth = StageSlotsMax + 2;
  localparam int unsigned BeatQueueDepth = 3;

  // STAGING RING LAYOUT
  localparam int unsigned BeatChunks = DataWidth / StageWordWidth;
  localparam int unsigned ChunkWidth = $clog2(BeatChunks);

  typedef enum logic {
    STAGE_LINEAR = 1'b0,  // token-major, one K row a read
    STAGE_SKEWED = 1'b1   // chunk c of token t in macro (t + c) mod 16
  } stage_layout_e;

  // RELEASE STREAMS
  typedef enum logic [2:0] {
    DEST_TABLE   = 3'd0,
    DEST_QUERY   = 3'd1,
    DEST_PARTIAL = 3'd2,
    DEST_KEY     = 3'd3,
    DEST_VALUE   = 3'd4
  } dest_e;

  localparam int unsigned NumStreams = 5;

  // Per-slot routing carried through the reorder buffer.
  typedef struct packed {
    dest_e                     dest;
    fmt_e                      fmt;
    logic                      dim128;
    logic [PageBurstWidth-1:0] burst;       // burst index inside the page
    logic                      page_start;  // first burst of the page in its ring
    logic                      page_end;    // last burst of the page in its ring
    row_t                      first;
    row_t                      last;
  } slot_info_t;

  localparam int unsigned SlotInfoWidth = $bits(slot_info_t);

  // Page item or marker on a page stream.
  typedef struct packed {
    mark_e                     mark;
    tag_t                      tag;
    logic [StageSlotWidth-1:0] slot;
    row_t                      first;
    row_t                      last;
  } page_item_t;

  // Queued AR request.
  typedef struct packed {
    logic [IdWidth-1:0] id;
    addr_t              addr;
    logic [7:0]         len;
  } ar_request_t;

  // Beat or marker on a beat stream.
  typedef struct packed {
    mark_e mark;
    tag_t  tag;
    data_t data;
  } beat_item_t;

  // log2 of the row beats: 1, 2 or 3.
  function automatic logic [1:0] row_beats_log2(input fmt_e fmt, input logic dim128);
    return 2'd1 + 2'(fmt == FMT_BF16) + 2'(dim128);
  endfunction

endpackage
