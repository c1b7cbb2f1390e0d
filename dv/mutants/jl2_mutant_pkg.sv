// ============================================================================
// jl2_mutant_pkg : run-time select of the mutant copy
// ============================================================================
package jl2_mutant_pkg;

  // Row of dv/mutants/mutants.tsv taken from +MUTANT=<id>, 0 for none
  function automatic int plusarg_select();
    int value;
    if (!$value$plusargs("MUTANT=%d", value)) value = 0;
    return value;
  endfunction

  int select = plusarg_select();

endpackage
