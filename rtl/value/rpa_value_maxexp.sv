// Largest exponent key of one element over the sixteen tokens of a strip.
module rpa_value_maxexp #(
    parameter int unsigned Lanes = 16,
    parameter int unsigned KeyWidth = 9,
    parameter int unsigned Offset = 0  // added to the maximum while offset is set
) (
    input  logic [ Lanes-1:0]               present,
    input  logic [ Lanes-1:0][KeyWidth-1:0] key,
    input  logic                            offset,
    output logic                            any_present,
    output logic [KeyWidth:0]               key_max
);

  localparam int unsigned Levels = $clog2(Lanes);

  typedef struct packed {
    logic                present;
    logic [KeyWidth-1:0] key;
  } node_t;

  node_t [Levels:0][Lanes-1:0] tree;

  always_comb begin
    tree = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      tree[0][lane].present = present[lane];
      tree[0][lane].key = key[lane];
    end
    for (int level = 1; level <= Levels; level++) begin
      for (int node = 0; node < (Lanes >> level); node++) begin
        node_t left;
        node_t right;
        left  = tree[level-1][2*node];
        right = tree[level-1][2*node+1];
        if (left.present && (!right.present || left.key >= right.key)) begin
          tree[level][node] = left;
        end else begin
          tree[level][node] = right;
        end
      end
    end
  end

  // LAST LEVEL
  // The offset is added to both candidates while they are compared, so that it
  // costs one select after the search instead of an adder.
  node_t left;
  node_t right;
  logic [KeyWidth:0] left_offset;
  logic [KeyWidth:0] right_offset;

  assign left = tree[Levels-1][0];
  assign right = tree[Levels-1][1];
  assign left_offset = {1'b0, left.key} + (offset ? (KeyWidth + 1)'(Offset) : '0);
  assign right_offset = {1'b0, right.key} + (offset ? (KeyWidth + 1)'(Offset) : '0);

  assign any_present = tree[Levels][0].present;
  assign key_max = (left.present && (!right.present || left.key >= right.key))
      ? left_offset : right_offset;

endmodule
