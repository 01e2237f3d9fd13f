// Address pipeline of the page walker: entry select, page multiply and base adds.
module rpa_page_walker_pipe
  import rpa_pkg::*;
#(
    localparam int unsigned EntryWidth = $clog2(DataWidth / 32),
    localparam int unsigned BlockAddrWidth = AddrWidth - 8,
    localparam int unsigned StrideWidth = 24
) (
    input logic clk,
    input logic rst_n,

    // ISSUE
    input logic                     in_valid,
    input rd_cmd_t                  in_cmd,
    input logic    [EntryWidth-1:0] in_entry,    // table entry inside the beat read this cycle
    input data_t                    table_rdata,

    // JOB CONSTANTS
    input  logic [BlockAddrWidth-1:0] k_block,
    input  logic [BlockAddrWidth-1:0] v_block,
    input  logic [StrideWidth-1:0]    stride_blocks,

    // FAILURE
    input logic kill,
    input tag_t kill_tag,

    // RESULT
    output logic    out_valid,
    output logic    out_live,
    output rd_cmd_t out_cmd,
    output logic    page_busy  // a page command still reads the job constants
);

  localparam int unsigned HalfWidth = 16;

  typedef struct packed {
    logic valid;
    logic live;
  } stage_flags_t;

  // STAGE FLAGS
  stage_flags_t                      select_flags;
  stage_flags_t                      multiply_flags;
  stage_flags_t                      sum_flags;
  stage_flags_t                      add_flags;

  // STAGE PAYLOAD
  rd_cmd_t                           select_cmd;
  logic         [    EntryWidth-1:0] select_entry;
  rd_cmd_t                           multiply_cmd;
  logic         [              31:0] page_number;
  rd_cmd_t                           sum_cmd;
  logic         [   2*HalfWidth-1:0] product_low_low;
  logic         [     HalfWidth-1:0] product_high_low;
  logic         [     HalfWidth-1:0] product_low_high;
  rd_cmd_t                           add_cmd;
  logic         [BlockAddrWidth-1:0] page_offset;

  // A killed command stays in its slot as a dead bubble to keep the credit
  // count exact. An RD_END is never killed.
  function automatic logic killed(input rd_kind_e kind, input tag_t tag);
    return kill && (tag == kill_tag) && (kind != RD_END);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      select_flags   <= '0;
      multiply_flags <= '0;
      sum_flags      <= '0;
      add_flags      <= '0;
    end else begin
      select_flags.valid   <= in_valid;
      select_flags.live    <= in_valid && !killed(in_cmd.kind, in_cmd.tag);
      multiply_flags.valid <= select_flags.valid;
      multiply_flags.live  <= select_flags.live && !killed(select_cmd.kind, select_cmd.tag);
      sum_flags.valid      <= multiply_flags.valid;
      sum_flags.live       <= multiply_flags.live && !killed(multiply_cmd.kind, multiply_cmd.tag);
      add_flags.valid      <= sum_flags.valid;
      add_flags.live       <= sum_flags.live && !killed(sum_cmd.kind, sum_cmd.tag);
    end
  end

  // ENTRY SELECT
  always_ff @(posedge clk) begin
    select_cmd   <= in_cmd;
    select_entry <= in_entry;
  end

  always_ff @(posedge clk) begin
    multiply_cmd <= select_cmd;
    page_number  <= table_rdata[32*select_entry+:32];
  end

  // PAGE MULTIPLY
  // The high-by-high product is not formed because only the low 32 bits of
  // page_number * stride_blocks reach the address.
  always_ff @(posedge clk) begin
    sum_cmd <= multiply_cmd;
    product_low_low <= page_number[HalfWidth-1:0] * stride_blocks[HalfWidth-1:0];
    product_high_low <= HalfWidth'(page_number[31:HalfWidth] * stride_blocks[HalfWidth-1:0]);
    product_low_high <= HalfWidth'(page_number[HalfWidth-1:0]
        * stride_blocks[StrideWidth-1:HalfWidth]);
  end

  // PARTIAL SUM
  always_ff @(posedge clk) begin
    add_cmd <= sum_cmd;
    page_offset <= {
      product_low_low[2*HalfWidth-1:HalfWidth] + product_high_low + product_low_high,
      product_low_low[HalfWidth-1:0]
    };
  end

  // BASE ADD
  always_comb begin
    out_cmd = add_cmd;
    if (add_cmd.kind == RD_PAGE) begin
      out_cmd.addr   = {k_block + page_offset, 8'h00};
      out_cmd.v_addr = {v_block + page_offset, 8'h00};
    end
  end

  assign out_valid = add_flags.valid;
  assign out_live = add_flags.live && !killed(add_cmd.kind, add_cmd.tag);
  assign page_busy = (select_flags.valid && (select_cmd.kind == RD_PAGE))
      || (multiply_flags.valid && (multiply_cmd.kind == RD_PAGE))
      || (sum_flags.valid && (sum_cmd.kind == RD_PAGE))
      || (add_flags.valid && (add_cmd.kind == RD_PAGE));

endmodule
