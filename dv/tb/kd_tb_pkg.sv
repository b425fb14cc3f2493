`timescale 1ns / 1ps
`include "kd_defs.vh"

// Constructor arguments carry the names of the members they set, and several
// small classes share one file.
/* verilator lint_off VARHIDDEN */
/* verilator lint_off DECLFILENAME */
// Model arithmetic mixes 32-bit and 64-bit integers with field slices on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
// Class members are set and read through handles and virtual interfaces,
// which the unused and undriven checks do not follow.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
package kd_tb_pkg;
  `include "kd_util.svh"
  `include "kd_level_model.svh"
  `include "kd_stat_model.svh"
  `include "kd_ref_model.svh"
  `include "kd_frame_model.svh"
  `include "kd_bmon_model.svh"
  `include "kd_axil_sw.svh"
  `include "kd_onu.svh"
  `include "kd_mac.svh"
  `include "kd_map_sink.svh"
  `include "kd_scoreboard.svh"
  `include "kd_env.svh"
  `include "kd_test_base.svh"
  `include "kd_tests_stat.svh"
  `include "kd_tests_frame.svh"
  `include "kd_tests_fault.svh"
  `include "kd_tests_intake.svh"
  `include "kd_tests_recovery.svh"
  `include "kd_tests_discovery.svh"
  `include "kd_tests_spacing.svh"
  `include "kd_tests_perf.svh"
  `include "kd_tests_alloc.svh"
  `include "kd_tests_timeline.svh"
  `include "kd_tests.svh"
endpackage
