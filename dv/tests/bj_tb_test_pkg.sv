// Test program: register and traffic helpers, and the tests

package bj_tb_test_pkg;
  import bj_pkg::*;
  import bj_tb_pkg::*;

  class bj_test_env;
    virtual bj_tb_if vif;

    function new(virtual bj_tb_if harness);
      vif = harness;
    endfunction

    `include "bj_tb_env.svh"
    `include "bj_tests.svh"
    `include "bj_tests_storm.svh"
    `include "bj_tests_small.svh"
    `include "bj_tests_sched.svh"
    `include "bj_tests_txorder.svh"
    `include "bj_tests_late.svh"
    `include "bj_tests_stats.svh"
    `include "bj_tests_learn.svh"
    `include "bj_tests_psfp.svh"
    `include "bj_tests_ct.svh"
    `include "bj_tests_ct_stream.svh"
    `include "bj_tests_overload.svh"
    `include "bj_tests_psfp_marks.svh"
    `include "bj_tests_bank.svh"
    `include "bj_tests_wheel.svh"
    `include "bj_tests_lanes.svh"
    `include "bj_tests_churn.svh"
    `include "bj_tests_inactive.svh"
  endclass

endpackage
