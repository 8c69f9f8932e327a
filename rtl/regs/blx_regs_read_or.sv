// OR of one group of read words, of which the read decode selects one at most. The words are
// joined in a tree of fours, so the depth grows with the log of the count.
module blx_regs_read_or
  import blx_pkg::*;
#(
    parameter int NUM_WORDS = 2
) (
    input  logic [  NUM_WORDS-1:0][AXIL_DATA_W-1:0] words,
    output logic [AXIL_DATA_W-1:0]                  data
);

  localparam int FAN_IN = 4;
  localparam int DEPTH = (NUM_WORDS > 1) ? ($clog2(NUM_WORDS) + 1) / 2 : 1;

  // Nodes at a level of the tree, the last one taking the words left over
  function automatic int level_nodes(input int level);
    int count;
    count = NUM_WORDS;
    for (int step = 0; step < level; step++) count = (count + FAN_IN - 1) / FAN_IN;
    return count;
  endfunction

  // Every node above the words is a kept net. A build for area alone otherwise turns the tree
  // into one chain of gates through all the words, which the read cycle cannot hold.
  for (genvar level = 0; level <= DEPTH; level++) begin : g_level
    if (level == 0) begin : g_row
      logic [NUM_WORDS-1:0][AXIL_DATA_W-1:0] node;

      assign node = words;
    end else begin : g_row
      (* keep *) logic [level_nodes(level)-1:0][AXIL_DATA_W-1:0] node;

      for (genvar index = 0; index < level_nodes(level); index++) begin : g_node
        localparam int CHILDREN = level_nodes(level - 1);
        localparam int FIRST = FAN_IN * index;
        localparam int LAST = (FIRST + FAN_IN > CHILDREN) ? CHILDREN - 1 : FIRST + FAN_IN - 1;

        always_comb begin
          logic [AXIL_DATA_W-1:0] joined;
          joined = '0;
          for (int child = FIRST; child <= LAST; child++) begin
            joined = joined | g_level[level-1].g_row.node[child];
          end
          node[index] = joined;
        end
      end
    end
  end

  assign data = g_level[DEPTH].g_row.node[0];

endmodule
