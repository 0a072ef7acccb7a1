// ============================================================================
// pbd_tb_pkg.sv : top-level testbench classes
// ============================================================================

package pbd_tb_pkg;
  import pbd_pkg::*;

  typedef class pbd_ref_model;
  typedef class pbd_chan;
  typedef class pbd_err_tests;
  typedef class pbd_status_tests;
  typedef class pbd_mcb_tests;
  typedef class pbd_flush_tests;
  typedef class pbd_rate_tests;
  typedef class pbd_bounds_tests;

  `include "pbd_tb_util.svh"
  `include "pbd_tb_mem.svh"
  `include "pbd_tb_chan.svh"
  `include "pbd_tb_ctrl.svh"
  `include "pbd_ref_model.svh"
  `include "pbd_tb_mon.svh"
  `include "pbd_tb_cover.svh"
  `include "pbd_tb_env.svh"
  `include "pbd_tb_tests.svh"
  `include "pbd_tb_tests_err.svh"
  `include "pbd_tb_tests_status.svh"
  `include "pbd_tb_tests_mcb.svh"
  `include "pbd_tb_tests_flush.svh"
  `include "pbd_tb_tests_rate.svh"
  `include "pbd_tb_tests_bounds.svh"
endpackage
