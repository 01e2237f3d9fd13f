// Bound checker of the command front end: APB, ring invariants and both job links.
module rpa_cmd_frontend_chk
  import rpa_pkg::*;
#(
    localparam int unsigned CountWidth = TagWidth + 1
) (
    input logic clk,
    input logic rst_n,

    // APB
    input logic                    psel,
    input logic                    penable,
    input logic                    pwrite,
    input logic [ApbAddrWidth-1:2] word,  // paddr without its byte bits
    input logic [            31:0] pwdata,
    input logic [             3:0] pstrb,
    input logic [            31:0] prdata,
    input logic                    pready,
    input logic                    pslverr,
    input logic                    irq,

    // STAGING
    input desc_t      staged,
    input logic       staged_error,
    input logic [1:0] irq_enable,

    // RING
    input logic [CountWidth-1:0] count,
    input tag_t                  head,
    input tag_t                  tail,
    input logic [CountWidth-1:0] read_backlog,
    input logic [CountWidth-1:0] compute_backlog,
    input logic                  doorbell,
    input logic                  retire,
    input logic                  head_done,
    input logic [QueueDepth-1:0] entry_bad,
    input logic [QueueDepth-1:0] entry_merge,
    input logic [QueueDepth-1:0] entry_dispatched,
    input tag_t                  compute_ptr,

    // JOB STATUS
    input logic [QueueDepth-1:0][1:0] job_state,
    input logic [QueueDepth-1:0][1:0] job_error,
    input logic [QueueDepth-1:0]      entry_nan,

    // READ JOB
    input logic  read_valid,
    input logic  read_ready,
    input tag_t  read_tag,
    input desc_t read_desc,

    // COMPUTE JOB
    input logic  loading,
    input logic  active,
    input tag_t  compute_tag,
    input desc_t compute_desc,
    input logic  done,
    input err_e  done_err,
    input logic  done_nan
);

  // RESET VALUES
  pready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready);

  irq_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !irq);

  // APB
  pready_only_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable);

  prdata_known :
  assert property (@(posedge clk) disable iff (!rst_n) pready && !pwrite |-> !$isunknown(prdata));

  response_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({pready, pslverr, irq}));

  // RING
  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= CountWidth'(QueueDepth));

  no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      doorbell |-> count != CountWidth'(QueueDepth));

  retire_needs_done :
  assert property (@(posedge clk) disable iff (!rst_n) retire |-> count != '0 && head_done);

  read_backlog_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n) read_backlog <= count);

  compute_backlog_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n) compute_backlog <= count);

  // READ JOB
  rpa_handshake_chk #(
      .Width(TagWidth + $bits(desc_t))
  ) u_read_job_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (read_valid),
      .ready  (read_ready),
      .payload({read_tag, read_desc})
  );

  no_bad_descriptor_offered :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> !entry_bad[read_tag]);

  merge_after_earlier_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid && entry_merge[read_tag] |-> compute_ptr == read_tag);

  // Taken from the offered descriptor, not from the entry's merge flag, so
  // that a wrong flag is caught too.
  logic reached;
  logic ahead_done;  // every entry from the oldest up to the offered one is done

  always_comb begin
    reached    = 1'b0;
    ahead_done = 1'b1;
    for (int unsigned step = 0; step < QueueDepth; step++) begin
      reached = reached || (tag_t'(head + tag_t'(step)) == read_tag);
      if (!reached && job_state[tag_t'(head + tag_t'(step))] != JOB_DONE) ahead_done = 1'b0;
    end
  end

  merge_offered_after_ahead_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid && read_desc.op == OP_MERGE |-> ahead_done);

  // JOB STATUS
  for (genvar entry = 0; entry < QueueDepth; entry++) begin : g_status
    free_entry_reads_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
        job_state[entry] == JOB_FREE |-> job_error[entry] == ERR_NONE && !entry_nan[entry]);

    queued_entry_has_no_nan :
    assert property (@(posedge clk) disable iff (!rst_n)
        job_state[entry] == JOB_QUEUED |-> !entry_nan[entry]);
  end

  // COMPUTE JOB
  active_holds :
  assert property (@(posedge clk) disable iff (!rst_n) active && !done |=> active);

  active_payload_holds :
  assert property (@(posedge clk) disable iff (!rst_n) active && !done |=> $stable(
      {compute_tag, compute_desc}
  ));

  // The fields are loaded from the store into a register once per job.
  active_after_load :
  assert property (@(posedge clk) disable iff (!rst_n) loading |=> active);

  load_only_while_idle :
  assert property (@(posedge clk) disable iff (!rst_n) loading |-> !active);

  compute_desc_changes_only_at_load :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(compute_desc) |-> $past(loading));

  active_drops_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) active && done |=> !active);

  active_payload_known :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> !$isunknown(
      {compute_tag, compute_desc}
  ));

  done_only_while_active :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> active);

  done_after_dispatch :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && active |-> entry_dispatched[compute_tag]);

  done_report_known :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !$isunknown({done_err, done_nan}));

  // ACCESS DECODE
  logic        first;
  logic [11:0] address;
  logic        mapped;
  logic        writable;
  logic        write_accepted;
  logic        doorbell_write;
  logic        retire_write;
  logic        expected_error;

  assign first   = psel && penable && !pready;
  assign address = {word, 2'b00};

  always_comb begin
    mapped   = 1'b1;
    writable = 1'b0;
    if (address inside {12'h000, 12'h004, 12'h018, 12'h020, 12'h024, 12'h028}) ;
    else if (address inside {12'h008, 12'h00C, 12'h010, 12'h014, 12'h02C}) writable = 1'b1;
    else if (address >= 12'h040 && address <= 12'h090) writable = 1'b1;
    else if (!(address >= 12'h100 && address <= 12'h13C)) mapped = 1'b0;
  end

  assign write_accepted = first && pwrite && writable && pstrb == 4'b1111;
  assign doorbell_write = write_accepted && address == 12'h008;
  assign retire_write   = write_accepted && address == 12'h00C;
  assign expected_error = !mapped || (pwrite && writable && pstrb != 4'b1111)
      || (doorbell_write && count == CountWidth'(QueueDepth))
      || (retire_write && (count == '0 || !head_done));

  // STAGING SHADOW
  localparam int unsigned StagingWords = 21;

  logic [StagingWords-1:0][31:0] shadow;
  logic                          staging_write;
  logic [                   4:0] staging_word;
  logic [                  31:0] staging_mask;

  assign staging_write = write_accepted && address >= 12'h040 && address <= 12'h090;
  assign staging_word  = 5'((address - 12'h040) >> 2);

  always_comb begin
    case (staging_word)
      5'd0:                                     staging_mask = 32'h010F_FF33;
      5'd5, 5'd7, 5'd9, 5'd14, 5'd16, 5'd18:    staging_mask = 32'h0000_00FF;
      5'd19:                                    staging_mask = 32'h0000_001F;
      default:                                  staging_mask = 32'hFFFF_FFFF;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) shadow <= '0;
    else if (staging_write) shadow[staging_word] <= pwdata & staging_mask;
  end

  // EXPECTED DESCRIPTOR
  desc_t      expected_desc;
  logic       expected_bad;
  logic [1:0] cfg_op;
  logic [1:0] cfg_fmt;
  logic [7:0] cfg_head_dim;
  logic [3:0] cfg_heads;

  assign cfg_op       = shadow[0][1:0];
  assign cfg_fmt      = shadow[0][5:4];
  assign cfg_head_dim = shadow[0][15:8];
  assign cfg_heads    = shadow[0][19:16];

  always_comb begin
    expected_desc.op          = op_e'(cfg_op);
    expected_desc.fmt         = fmt_e'(cfg_fmt);
    expected_desc.dim128      = (cfg_head_dim == 8'd128);
    expected_desc.heads       = cfg_heads;
    expected_desc.irq_en      = shadow[0][24];
    expected_desc.tok_begin   = shadow[1];
    expected_desc.tok_end     = shadow[2];
    expected_desc.win_begin   = shadow[3];
    expected_desc.bt_addr     = {shadow[5][7:0], shadow[4]};
    expected_desc.k_base      = {shadow[7][7:0], shadow[6]};
    expected_desc.v_base      = {shadow[9][7:0], shadow[8]};
    expected_desc.page_stride = shadow[10];
    expected_desc.k_scale     = shadow[11];
    expected_desc.v_scale     = shadow[12];
    expected_desc.q_addr      = {shadow[14][7:0], shadow[13]};
    expected_desc.out_addr    = {shadow[16][7:0], shadow[15]};
    expected_desc.part_addr   = {shadow[18][7:0], shadow[17]};
    expected_desc.part_count  = shadow[19][4:0];
    expected_desc.part_stride = shadow[20];
  end

  always_comb begin
    expected_bad = (cfg_op == 2'd3) || (cfg_fmt > 2'd1)
        || (cfg_head_dim != 8'd64 && cfg_head_dim != 8'd128)
        || (cfg_heads == 4'd0) || (cfg_heads > 4'd8);
    if (cfg_op == 2'd0 || cfg_op == 2'd1) begin
      if (expected_desc.tok_end < expected_desc.tok_begin) expected_bad = 1'b1;
      if (expected_desc.bt_addr[7:0] != '0 || expected_desc.k_base[7:0] != '0) expected_bad = 1'b1;
      if (expected_desc.v_base[7:0] != '0 || expected_desc.page_stride[7:0] != '0)
        expected_bad = 1'b1;
      if (expected_desc.q_addr[6:0] != '0) expected_bad = 1'b1;
    end
    if ((cfg_op == 2'd0 || cfg_op == 2'd2) && expected_desc.out_addr[6:0] != '0)
      expected_bad = 1'b1;
    if (cfg_op == 2'd1 && expected_desc.out_addr[7:0] != '0) expected_bad = 1'b1;
    if (cfg_op == 2'd2) begin
      if (expected_desc.part_count == '0 || expected_desc.part_count > 5'd16) expected_bad = 1'b1;
      if (expected_desc.part_addr[7:0] != '0 || expected_desc.part_stride[7:0] != '0)
        expected_bad = 1'b1;
    end
  end

  // DOORBELL PUSH
  staged_is_decode :
  assert property (@(posedge clk) disable iff (!rst_n) doorbell |-> staged == expected_desc);

  staged_error_is_check :
  assert property (@(posedge clk) disable iff (!rst_n) doorbell |-> staged_error == expected_bad);

  // WAIT STATE
  pready_after_first_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) first |=> pready);

  no_back_to_back_pready :
  assert property (@(posedge clk) disable iff (!rst_n) pready |=> !pready);

  first_cycle_after_setup_waits :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable ##1 psel && penable
      |-> !pready);

  first_cycle_after_reset_waits :
  assert property (@(posedge clk) !rst_n ##1 rst_n |-> !pready);

  // ERROR RESPONSE
  pslverr_as_listed :
  assert property (@(posedge clk) disable iff (!rst_n) first |=> pslverr == $past(expected_error));

  // REFUSED AND READ-ONLY ACCESSES
  no_change_without_accepted_write :
  assert property (@(posedge clk) disable iff (!rst_n) first && !write_accepted
      |=> $stable({staged, irq_enable, count, head, tail}));

  queue_empty_after_reset :
  assert property (@(posedge clk) !rst_n |=> count == '0 && head == '0 && tail == '0);

  // OCCUPANCY
  doorbell_only_from_write :
  assert property (@(posedge clk) disable iff (!rst_n) doorbell |-> doorbell_write);

  doorbell_taken_unless_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      doorbell_write && count != CountWidth'(QueueDepth) |-> doorbell);

  retire_only_from_write :
  assert property (@(posedge clk) disable iff (!rst_n) retire |-> retire_write);

  retire_taken_when_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_write && count != '0 && head_done |-> retire);

  count_is_pushes_less_pops :
  assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> count == $past(count + CountWidth'(doorbell) - CountWidth'(retire)));

  // DISPATCH ORDER
  // Every job that passes its checks is kept in two scoreboards, one for each side, and each
  // handshake must carry the oldest one with the fields that side keeps.
  localparam int unsigned BoardWidth = TagWidth + $bits(desc_t);

  logic [BoardWidth-1:0] read_board    [QueueDepth];
  logic [BoardWidth-1:0] compute_board [QueueDepth];
  tag_t                  read_first;
  tag_t                  read_last;
  tag_t                  compute_first;
  tag_t                  compute_last;
  logic [CountWidth-1:0] read_waiting;
  logic [CountWidth-1:0] compute_waiting;
  logic                  taken;
  logic                  active_q;
  logic                  started;
  desc_t                 read_part;
  desc_t                 compute_part;

  assign taken   = read_valid && read_ready;
  assign started = active && !active_q;

  always_comb begin
    read_part            = staged;
    read_part.irq_en     = 1'b0;
    read_part.k_scale    = '0;
    read_part.v_scale    = '0;
    read_part.out_addr   = '0;
    compute_part         = '0;
    compute_part.op      = staged.op;
    compute_part.fmt     = staged.fmt;
    compute_part.dim128  = staged.dim128;
    compute_part.heads   = staged.heads;
    compute_part.k_scale = staged.k_scale;
    compute_part.v_scale = staged.v_scale;
    compute_part.out_addr = staged.out_addr;
    compute_part.part_count = staged.part_count;
  end

  always_ff @(posedge clk) begin
    active_q <= active && rst_n;
    if (!rst_n) begin
      read_first      <= '0;
      read_last       <= '0;
      compute_first   <= '0;
      compute_last    <= '0;
      read_waiting    <= '0;
      compute_waiting <= '0;
    end else begin
      if (doorbell && !staged_error) begin
        read_board[read_last]       <= {tail, read_part};
        compute_board[compute_last] <= {tail, compute_part};
        read_last                   <= read_last + 1'b1;
        compute_last                <= compute_last + 1'b1;
      end
      if (taken) read_first <= read_first + 1'b1;
      if (started) compute_first <= compute_first + 1'b1;
      read_waiting <= read_waiting + CountWidth'(doorbell && !staged_error) - CountWidth'(taken);
      compute_waiting <= compute_waiting + CountWidth'(doorbell && !staged_error)
          - CountWidth'(started);
    end
  end

  read_dispatch_has_job :
  assert property (@(posedge clk) disable iff (!rst_n) taken |-> read_waiting != '0);

  read_dispatch_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      taken |-> {read_tag, read_desc} == read_board[read_first]);

  compute_start_has_job :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> compute_waiting != '0);

  compute_start_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      started |-> {compute_tag, compute_desc} == compute_board[compute_first]);

endmodule

bind rpa_cmd_frontend rpa_cmd_frontend_chk u_cmd_frontend_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .psel            (psel),
    .penable         (penable),
    .pwrite          (pwrite),
    .word            (paddr[ApbAddrWidth-1:2]),
    .pwdata          (pwdata),
    .pstrb           (pstrb),
    .prdata          (prdata),
    .pready          (pready),
    .pslverr         (pslverr),
    .irq             (irq),
    .staged          (staged),
    .staged_error    (staged_error),
    .irq_enable      (u_regs.irq_enable),
    .count           (count),
    .head            (head),
    .tail            (tail),
    .read_backlog    (read_backlog),
    .compute_backlog (compute_backlog),
    .doorbell        (doorbell),
    .retire          (retire),
    .head_done       (entry_state[head] == JOB_DONE),
    .entry_bad       (entry_bad),
    .entry_merge     (entry_merge),
    .entry_dispatched(entry_dispatched),
    .compute_ptr     (compute_ptr),
    .job_state       (job_state),
    .job_error       (job_error),
    .entry_nan       (entry_nan),
    .read_valid      (read_job.valid),
    .read_ready      (read_job.ready),
    .read_tag        (read_job.tag),
    .read_desc       (read_job.desc),
    .loading         (compute_loading),
    .active          (compute_job.active),
    .compute_tag     (compute_job.tag),
    .compute_desc    (compute_job.desc),
    .done            (compute_job.done),
    .done_err        (compute_job.done_err),
    .done_nan        (compute_job.done_nan)
);
