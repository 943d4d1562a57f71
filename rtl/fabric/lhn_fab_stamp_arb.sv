// -----------------------------------------------------------------------------
// lhn_fab_stamp_arb.sv
// Oldest-stamp arbiter, ties to the lower index
// -----------------------------------------------------------------------------

module lhn_fab_stamp_arb
  import lhn_pkg::*;
#(
    parameter  int N          = NUM_PORTS,
    localparam int IndexWidth = (N > 1) ? $clog2(N) : 1
) (
    input  logic [N-1:0]                  request,
    input  logic [N-1:0][STAMP_WIDTH-1:0] stamp,
    output logic [N-1:0]                  grant,
    output logic                          grant_valid
);

  localparam int Levels = IndexWidth;
  localparam int Leaves = 1 << Levels;

  logic                   node_valid  [Levels+1][Leaves];
  logic [STAMP_WIDTH-1:0] node_stamp  [Levels+1][Leaves];
  logic [ IndexWidth-1:0] node_index  [Levels+1][Leaves];
  logic [ IndexWidth-1:0] grant_index;

  // ---------------------------------------------------------------------------
  // Comparison tree
  // ---------------------------------------------------------------------------

  // The right input wins only when strictly older, so equal stamps go to the lower index
  always_comb begin
    for (int leaf = 0; leaf < Leaves; leaf++) begin
      node_valid[0][leaf] = (leaf < N) ? request[leaf] : 1'b0;
      node_stamp[0][leaf] = (leaf < N) ? stamp[leaf] : '0;
      node_index[0][leaf] = IndexWidth'(leaf);
    end
    for (int level = 0; level < Levels; level++) begin
      for (int node = 0; node < Leaves; node++) begin
        logic take_right;
        if (node < (Leaves >> (level + 1))) begin
          take_right = node_valid[level][2*node+1] &&
              (!node_valid[level][2*node] ||
               stamp_older(node_stamp[level][2*node+1], node_stamp[level][2*node]));
          node_valid[level+1][node] = node_valid[level][2*node] || node_valid[level][2*node+1];
          node_stamp[level+1][node] = take_right ? node_stamp[level][2*node+1]
                                                 : node_stamp[level][2*node];
          node_index[level+1][node] = take_right ? node_index[level][2*node+1]
                                                 : node_index[level][2*node];
        end else begin
          node_valid[level+1][node] = 1'b0;
          node_stamp[level+1][node] = '0;
          node_index[level+1][node] = '0;
        end
      end
    end
  end

  assign grant_valid = node_valid[Levels][0];
  assign grant_index = node_index[Levels][0];

  always_comb begin
    for (int index = 0; index < N; index++) begin
      grant[index] = grant_valid && (grant_index == IndexWidth'(index));
    end
  end

endmodule
