// Testbench classes for the top level
package blx_tb_pkg;
  import blx_pkg::*;
  import blx_model_pkg::*;
  import blx_ref_pkg::*;
  import blx_eq_tap_pkg::*;

  `include "blx_tb_cfg.svh"
  `include "blx_coverage.svh"
  `include "blx_link_tx.svh"
  `include "blx_sample_driver.svh"
  `include "blx_rf_model.svh"
  `include "blx_llr_monitor.svh"
  `include "blx_axil_driver.svh"
  `include "blx_regs.svh"
  `include "blx_scoreboard.svh"
  `include "blx_env.svh"
endpackage
