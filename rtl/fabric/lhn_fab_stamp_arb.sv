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

  // Four candidates meet at each node, so 17 ports need three compare levels
  localparam int Radix = 4;
  localparam int Levels = (N > 1) ? ($clog2(N) + 1) / 2 : 1;
  localparam int Leaves = 1 << (2 * Levels);

  logic                   node_valid  [Levels+1][Leaves];
  logic [STAMP_WIDTH-1:0] node_stamp  [Levels+1][Leaves];
  logic [ IndexWidth-1:0] node_index  [Levels+1][Leaves];
  logic [ IndexWidth-1:0] grant_index;

  // ---------------------------------------------------------------------------
  // Tournament
  // ---------------------------------------------------------------------------

  // Every pair in a node is compared at once. The higher candidate beats the
  // lower only when strictly older, so equal stamps go to the lower index. A
  // node whose stamps span more than half the stamp range can have no winner,
  // and then takes its lowest valid candidate.
  always_comb begin
    for (int leaf = 0; leaf < Leaves; leaf++) begin
      node_valid[0][leaf] = (leaf < N) ? request[leaf] : 1'b0;
      node_stamp[0][leaf] = (leaf < N) ? stamp[leaf] : '0;
      node_index[0][leaf] = IndexWidth'(leaf);
    end
    for (int level = 0; level < Levels; level++) begin
      for (int node = 0; node < Leaves; node++) begin
        logic [Radix-1:0] valid;
        logic [Radix-1:0] wins;
        logic [Radix-1:0] lowest;
        logic [Radix-1:0] select;
        valid  = '0;
        wins   = '0;
        lowest = '0;
        select = '0;
        if (node < (Leaves >> (2 * (level + 1)))) begin
          for (int slot = 0; slot < Radix; slot++) begin
            valid[slot] = node_valid[level][Radix*node+slot];
          end
          for (int slot = 0; slot < Radix; slot++) begin
            wins[slot] = valid[slot];
            for (int other = 0; other < Radix; other++) begin
              if (other < slot) begin
                wins[slot] &= !valid[other] || stamp_older(node_stamp[level][Radix*node+slot],
                                                           node_stamp[level][Radix*node+other]);
              end else if (other > slot) begin
                wins[slot] &= !valid[other] || !stamp_older(node_stamp[level][Radix*node+other],
                                                            node_stamp[level][Radix*node+slot]);
              end
            end
          end
          lowest = valid & (~valid + 1'b1);
          select = (wins != '0) ? wins : lowest;
          node_valid[level+1][node] = valid != '0;
          node_stamp[level+1][node] = '0;
          node_index[level+1][node] = '0;
          for (int slot = 0; slot < Radix; slot++) begin
            node_stamp[level+1][node] |= node_stamp[level][Radix*node+slot]
                                       & {STAMP_WIDTH{select[slot]}};
            node_index[level+1][node] |= node_index[level][Radix*node+slot]
                                       & {IndexWidth{select[slot]}};
          end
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
