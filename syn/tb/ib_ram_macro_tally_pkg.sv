// Macro count of the RAM shapes in the macro testbench.
package ib_ram_macro_tally_pkg;
  int unsigned census[string];  // by "<shape instance> <macro>"
endpackage
