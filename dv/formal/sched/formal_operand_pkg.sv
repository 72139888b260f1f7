// Index, word and offset bits of a proof are free only around the places where the design splits
// its sums (the 16-bit product halves, the 14-bit window span, the 32-bit index halves) and are
// zero elsewhere, so that the solver's products and sums stay small.
package formal_operand_pkg;

  import hoh_pkg::*;

  function automatic logic [INDEX_W-1:0] spread_index(logic [7:0] bits);
    return {1'b0, bits[7], 13'd0, bits[6], 15'd0, bits[5], 2'd0, bits[4], 9'd0, bits[3:0]};
  endfunction

  function automatic logic [PHASE_W-1:0] spread_word(logic [2:0] bits);
    return {15'd0, bits[2], 14'd0, bits[1:0]};
  endfunction

  function automatic logic [PHASE_W-1:0] spread_offset(logic [3:0] bits);
    return {bits[3], 14'd0, bits[2], 14'd0, bits[1:0]};
  endfunction

endpackage
