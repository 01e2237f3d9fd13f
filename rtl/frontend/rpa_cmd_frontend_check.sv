// Descriptor checks applied to the staging registers at the doorbell.
module rpa_cmd_frontend_check
  import rpa_pkg::*;
(
    input  desc_t       staged,
    input  logic  [7:0] head_dim,
    output logic        bad
);

  localparam int unsigned BlockAlignBits = 8;
  localparam int unsigned RowAlignBits = 7;

  logic attention;
  logic partial;
  logic merge;
  logic bad_common;
  logic bad_attention;
  logic bad_output;
  logic bad_merge;

  assign attention = (staged.op == OP_ATTN_NORM) || (staged.op == OP_ATTN_PARTIAL);
  assign partial = (staged.op == OP_ATTN_PARTIAL);
  assign merge = (staged.op == OP_MERGE);

  // EVERY OP
  assign bad_common = (staged.op == OP_RESERVED)
      || (staged.fmt != FMT_FP8 && staged.fmt != FMT_BF16)
      || (head_dim != 8'd64 && head_dim != 8'd128)
      || (staged.heads == '0)
      || (staged.heads > 4'(NumHeads));

  // ATTENTION
  assign bad_attention = (staged.tok_end < staged.tok_begin)
      || (staged.bt_addr[BlockAlignBits-1:0] != '0)
      || (staged.k_base[BlockAlignBits-1:0] != '0)
      || (staged.v_base[BlockAlignBits-1:0] != '0)
      || (staged.page_stride[BlockAlignBits-1:0] != '0)
      || (staged.q_addr[RowAlignBits-1:0] != '0);

  // OUTPUT ALIGNMENT
  assign bad_output = partial ? (staged.out_addr[BlockAlignBits-1:0] != '0)
                              : (staged.out_addr[RowAlignBits-1:0] != '0);

  // MERGE
  assign bad_merge = (staged.part_count == '0)
      || (staged.part_count > 5'(MaxPartials))
      || (staged.part_addr[BlockAlignBits-1:0] != '0)
      || (staged.part_stride[BlockAlignBits-1:0] != '0);

  // UNCHECKED FIELDS
  logic unused_fields;

  assign unused_fields = ^{
    staged.dim128, staged.irq_en, staged.win_begin, staged.k_scale, staged.v_scale
  };

  assign bad = bad_common || (attention && bad_attention) || bad_output || (merge && bad_merge);

endmodule
