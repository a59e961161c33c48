// Transaction-level reference model of hm_top and its scoreboard.
package hm_model_pkg;

  `include "hm_model_util.svh"
  `include "hm_model_state.svh"
  `include "hm_model.svh"
  `include "hm_scoreboard.svh"

endpackage
