package nb_tb_pkg;
  import nb_pkg::*;
  import nb_model_pkg::*;

  `include "nb_tb_base.svh"
  `include "nb_tb_drivers.svh"
  `include "nb_tb_ref.svh"
  `include "nb_tb_env.svh"
  `include "nb_tb_models.svh"
  `include "nb_tb_tests_model.svh"
  `include "nb_tb_tests.svh"
  `include "nb_tb_tests_link.svh"
  `include "nb_tb_tests_edge.svh"
  `include "nb_tb_tests_spy.svh"
  `include "nb_tb_tests_epoch.svh"
  `include "nb_tb_tests_spy_edge.svh"
  `include "nb_tb_tests_clear.svh"
  `include "nb_tb_tests_status.svh"
  `include "nb_tb_tests_sine.svh"
  `include "nb_tb_tests_ttc.svh"
  `include "nb_tb_tests_next_run.svh"
  `include "nb_tb_tests_model_change.svh"
  `include "nb_tb_tests_regs.svh"
  `include "nb_tb_tests_spy_traffic.svh"
  `include "nb_tb_tests_window_end.svh"
  `include "nb_tb_tests_prescale.svh"
endpackage
