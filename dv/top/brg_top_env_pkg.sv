package brg_top_env_pkg;
  import brg_model_pkg::*;

  typedef class brg_top_sb;
  typedef class brg_top_fabric;
  typedef class brg_rate_monitor;
  typedef class brg_msgq_item;

  `include "brg_top_sb.svh"
  `include "brg_top_host.svh"
  `include "brg_top_fabric.svh"
  `include "brg_top_env.svh"
  `include "brg_top_tests.svh"
  `include "brg_top_tests_adapt.svh"
  `include "brg_top_tests_rate.svh"
  `include "brg_top_tests_msgq.svh"

endpackage
