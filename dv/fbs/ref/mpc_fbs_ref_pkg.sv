package mpc_fbs_ref_pkg;

  `include "mpc_fbs_params.vh"
  `include "mpc_fbs_regmap.vh"

  typedef logic [WORD_W-1:0] fbs_word_t;

  `include "fbs_ref_words.svh"
  `include "fbs_ref_model.svh"
  `include "fbs_ref_gen.svh"
  `include "fbs_ref_selftest.svh"

endpackage
