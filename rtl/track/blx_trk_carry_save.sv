// Carry-save reduction of a set of words to a sum word and a carry word, modulo 2^WIDTH.
// Each level takes the words three at a time through full adders, so the depth grows with the
// logarithm of the row count and no carry ripples along the word. The caller adds the two words
// in the next stage, where the add can share a stage with other terms.
module blx_trk_carry_save #(
    parameter int ROWS  = 3,
    parameter int WIDTH = 8
) (
    input  logic [ ROWS-1:0][WIDTH-1:0] rows,
    output logic [WIDTH-1:0]            sum,
    output logic [WIDTH-1:0]            carry
);

  // Words left after a number of levels: every group of three becomes two
  function automatic int words_after(input int levels);
    int words;
    words = ROWS;
    for (int level = 0; level < levels; level++) begin
      words = words - words / 3;
    end
    return words;
  endfunction

  function automatic int level_count();
    int levels;
    levels = 0;
    while (words_after(
        levels
    ) > 2) begin
      levels++;
    end
    return levels;
  endfunction

  localparam int LEVELS = level_count();

  // Level 0 holds the rows. The words of a level past its count are zero and never read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ROWS-1:0][WIDTH-1:0] level_words[LEVELS+1];
  /* verilator lint_on UNUSEDSIGNAL */

  assign level_words[0] = rows;

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int WORDS = words_after(level);
    localparam int GROUPS = WORDS / 3;

    for (genvar group = 0; group < GROUPS; group++) begin : g_group
      logic [WIDTH-1:0] a;
      logic [WIDTH-1:0] b;
      logic [WIDTH-1:0] c;

      assign a = level_words[level][3*group];
      assign b = level_words[level][3*group+1];
      assign c = level_words[level][3*group+2];
      assign level_words[level+1][2*group] = a ^ b ^ c;
      assign level_words[level+1][2*group+1] = ((a & b) | (a & c) | (b & c)) << 1;
    end

    for (genvar word = 3 * GROUPS; word < ROWS; word++) begin : g_pass
      assign level_words[level+1][word-GROUPS] = (word < WORDS) ? level_words[level][word] : '0;
    end

    for (genvar word = ROWS - GROUPS; word < ROWS; word++) begin : g_empty
      assign level_words[level+1][word] = '0;
    end
  end

  assign sum   = level_words[LEVELS][0];
  assign carry = level_words[LEVELS][1];

endmodule
