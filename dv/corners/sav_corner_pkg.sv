// Values the bound corner monitors leave for the corner testbench.
package sav_corner_pkg;
  import sav_pkg::*;
  import sav_bpu_pkg::*;

  // BTB write handshake of the current cycle
  bit btb_write_seen;
  bit btb_write_offered;
  btb_write_t btb_write_value;
endpackage
