// Transaction-level reference model of hm_dpc_top and its scoreboard.
package hm_dpc_model_pkg;

  import hm_dpc_pkg::*;
  import hm_dpc_reg_pkg::*;

  `include "hm_dpc_model_types.svh"
  `include "hm_dpc_reg_model.svh"
  `include "hm_dpc_sense_model.svh"
  `include "hm_dpc_grant_model.svh"
  `include "hm_dpc_power_path.svh"
  `include "hm_dpc_power_model.svh"
  `include "hm_dpc_model.svh"
  `include "hm_dpc_scoreboard.svh"

endpackage
