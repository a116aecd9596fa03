// I/O port testbench classes

package io_tb_pkg;
  import gw_pkg::*;

  `include "gw_tb_io.svh"
  `include "bank_model.svh"
  `include "stash_model.svh"

endpackage
