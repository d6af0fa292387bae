package bz_pe_tb_pkg;

  import bz_pkg::*;
  import bz_noc_pkg::*;

  `include "bz_pe_pass.svh"

endpackage
