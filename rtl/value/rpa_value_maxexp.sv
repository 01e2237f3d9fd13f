// Largest exponent key of one element over the sixteen tokens of a strip.
module rpa_value_maxexp #(
    parameter int unsigned Lanes = 16,
    parameter int unsigned KeyWidth = 9
) (
    input  logic [   Lanes-1:0]               present,
    input  logic [   Lanes-1:0][KeyWidth-1:0] key,
    output logic                              any_present,
    output logic [KeyWidth-1:0]               key_max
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

  assign any_present = tree[Levels][0].present;
  assign key_max = tree[Levels][0].key;

endmodule
