package bz_pe_tb_pkg;

  import bz_pkg::*;
  import bz_noc_pkg::*;

  // PASS DATA
  // Rows, weights, chain inputs and expected words of every pass of a run,
  // which each pass finds from its own base indices. Icarus Verilog cannot
  // index an array held in a class, so the data is kept here.
  logic [31:0] pass_entries[$];
  logic [7:0] pass_weights[$];
  lane_word_t pass_psums[$];
  lane_word_t pass_expected[$];

  `include "bz_pe_pass.svh"

endpackage
