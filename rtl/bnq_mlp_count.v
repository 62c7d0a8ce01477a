// Balanced adder tree that counts the set bits of a vector.
module bnq_mlp_count #(
    parameter LEVELS  = 7,  // the vector has 2^LEVELS bits
    parameter COUNT_W = 8
) (
    input  wire [(1<<LEVELS)-1:0] count_bits,
    output wire [    COUNT_W-1:0] count_sum
);

  localparam BITS = 1 << LEVELS;

  genvar level;
  genvar node;
  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      wire [(BITS>>level)*COUNT_W-1:0] count_node;

      for (node = 0; node < (BITS >> level); node = node + 1) begin : g_node
        if (level == 0) begin : g_leaf
          assign count_node[node*COUNT_W+:COUNT_W] = {{(COUNT_W - 1) {1'b0}}, count_bits[node]};
        end else begin : g_pair
          assign count_node[node*COUNT_W+:COUNT_W] =
              g_level[level-1].count_node[(2*node)*COUNT_W+:COUNT_W] +
              g_level[level-1].count_node[(2*node+1)*COUNT_W+:COUNT_W];
        end
      end
    end
  endgenerate

  assign count_sum = g_level[LEVELS].count_node;

endmodule
