// Head-of-buffer release of the KV read engine into the beat streams and staging rings.
module rpa_kv_reader_release
  import rpa_pkg::*;
  import rpa_kv_reader_pkg::*;
#(
    localparam int unsigned BeatWidth = $clog2(BurstBeats)
) (
    input logic clk,
    input logic rst_n,

    // HEAD
    input  logic                       head_valid,
    output logic                       head_ready,
    input  logic                       head_end,
    input  logic                       head_abort,
    input  tag_t                       head_tag,
    input  logic       [BeatWidth-1:0] head_beat,
    input  logic                       head_last,
    input  slot_info_t                 head_info,
    input  logic                       head_drop,
    input  data_t                      release_data,

    // STREAMS
    rpa_beat_if.src    table_out,
    rpa_beat_if.src    query_out,
    rpa_beat_if.src    partial_out,
    rpa_page_if.src    key_pages,
    rpa_stage_if.owner key_stage,
    rpa_page_if.src    value_pages,
    rpa_stage_if.owner value_stage
);

  // Marker bits follow dest_e: table, query, partial, K, V.
  logic [   NumStreams-1:0] marker_credit;
  logic [   NumStreams-1:0] marker_done;
  logic [   NumStreams-1:0] marker_push;
  logic                     marker_all;
  logic                     beat_ok;
  logic                     release_beat;
  logic                     page_opens;
  logic                     page_closes;
  logic [PageBeatWidth-1:0] page_offset;

  logic                     table_ready;
  logic                     query_ready;
  logic                     partial_ready;
  logic                     key_open_ready;
  logic                     key_marker_ready;
  logic                     value_open_ready;
  logic                     value_marker_ready;

  // BEAT ADMISSION
  assign page_opens  = head_info.page_start && (head_beat == '0);
  assign page_closes = head_info.page_end && head_last;
  assign page_offset = {head_info.burst, head_beat};

  always_comb begin
    case (head_info.dest)
      DEST_TABLE:   beat_ok = table_ready;
      DEST_QUERY:   beat_ok = query_ready;
      DEST_PARTIAL: beat_ok = partial_ready;
      DEST_KEY:     beat_ok = !page_opens || key_open_ready;
      DEST_VALUE:   beat_ok = !page_opens || value_open_ready;
      default:      beat_ok = 1'b0;
    endcase
  end

  // MARKERS
  // Each stream takes the marker when it has room, and the slot leaves once all five have it.
  assign marker_credit = {
    value_marker_ready, key_marker_ready, partial_ready, query_ready, table_ready
  };
  assign marker_push = {NumStreams{head_valid && head_end}} & ~marker_done & marker_credit;
  assign marker_all = &(marker_done | marker_credit);

  assign head_ready = head_end ? marker_all : beat_ok;
  assign release_beat = head_valid && head_ready && !head_end;

  always_ff @(posedge clk) begin
    if (!rst_n) marker_done <= '0;
    else if (head_valid && head_end && marker_all) marker_done <= '0;
    else marker_done <= marker_done | marker_push;
  end

  // BEAT STREAMS
  rpa_kv_reader_stream u_table (
      .clk         (clk),
      .rst_n       (rst_n),
      .ready       (table_ready),
      .beat        (release_beat && head_info.dest == DEST_TABLE),
      .marker      (marker_push[DEST_TABLE]),
      .marker_abort(head_abort),
      .tag         (head_tag),
      .release_data(release_data),
      .out         (table_out)
  );

  rpa_kv_reader_stream u_query (
      .clk         (clk),
      .rst_n       (rst_n),
      .ready       (query_ready),
      .beat        (release_beat && head_info.dest == DEST_QUERY),
      .marker      (marker_push[DEST_QUERY]),
      .marker_abort(head_abort),
      .tag         (head_tag),
      .release_data(release_data),
      .out         (query_out)
  );

  rpa_kv_reader_stream u_partial (
      .clk         (clk),
      .rst_n       (rst_n),
      .ready       (partial_ready),
      .beat        (release_beat && head_info.dest == DEST_PARTIAL),
      .marker      (marker_push[DEST_PARTIAL]),
      .marker_abort(head_abort),
      .tag         (head_tag),
      .release_data(release_data),
      .out         (partial_out)
  );

  // STAGING RINGS
  // A dropped slot abandons any page still filling, so the ring slot is reused.
  rpa_kv_reader_stage #(
      .Layout(STAGE_LINEAR)
  ) u_key (
      .clk         (clk),
      .rst_n       (rst_n),
      .head_fmt    (head_info.fmt),
      .head_dim128 (head_info.dim128),
      .head_tag    (head_tag),
      .head_first  (head_info.first),
      .head_last   (head_info.last),
      .open_ready  (key_open_ready),
      .marker_ready(key_marker_ready),
      .write       (release_beat && head_info.dest == DEST_KEY),
      .open        (release_beat && head_info.dest == DEST_KEY && page_opens),
      .close       (release_beat && head_info.dest == DEST_KEY && page_closes),
      .offset      (page_offset),
      .cancel      (head_drop),
      .marker      (marker_push[DEST_KEY]),
      .marker_abort(head_abort),
      .release_data(release_data),
      .pages       (key_pages),
      .stage       (key_stage)
  );

  rpa_kv_reader_stage #(
      .Layout(STAGE_SKEWED)
  ) u_value (
      .clk         (clk),
      .rst_n       (rst_n),
      .head_fmt    (head_info.fmt),
      .head_dim128 (head_info.dim128),
      .head_tag    (head_tag),
      .head_first  (head_info.first),
      .head_last   (head_info.last),
      .open_ready  (value_open_ready),
      .marker_ready(value_marker_ready),
      .write       (release_beat && head_info.dest == DEST_VALUE),
      .open        (release_beat && head_info.dest == DEST_VALUE && page_opens),
      .close       (release_beat && head_info.dest == DEST_VALUE && page_closes),
      .offset      (page_offset),
      .cancel      (head_drop),
      .marker      (marker_push[DEST_VALUE]),
      .marker_abort(head_abort),
      .release_data(release_data),
      .pages       (value_pages),
      .stage       (value_stage)
  );

endmodule
