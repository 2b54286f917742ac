// ============================================================================
// kay_tb_pkg.sv
// Top-level verification environment
// ============================================================================

package kay_tb_pkg;

`include "kay_defs.vh"

  import kay_model_pkg::*;

  typedef class kay_env;
  typedef class kay_member;

  virtual kay_axis_if ingress_ports[MAX_PORTS];
  virtual kay_axis_if egress_ports[MAX_PORTS];

  // Memory faults placed by the testbench top: the next word written to the
  // bank's accumulator or result-slice array gets this many bits flipped. An
  // accumulator fault goes to the even half (0) or the odd half (1).
  int flip_acc_bank = -1;
  int flip_acc_bits;
  int flip_acc_half = 0;
  int flip_result_bank = -1;
  int flip_result_bits;
  int flips_done;

`include "kay_tb_cover.svh"
`include "kay_tb_packet.svh"
`include "kay_tb_scenario.svh"
`include "kay_tb_member.svh"
`include "kay_tb_ingress.svh"
`include "kay_tb_egress.svh"
`include "kay_tb_host.svh"
`include "kay_tb_scoreboard.svh"
`include "kay_tb_env.svh"
`include "kay_tb_tests.svh"
`include "kay_tb_tests_queues.svh"
`include "kay_tb_tests_stats.svh"
`include "kay_tb_tests_work.svh"
`include "kay_tb_tests_formats.svh"
`include "kay_tb_tests_exact.svh"
`include "kay_tb_tests_coll.svh"
`include "kay_tb_tests_coll_faults.svh"
`include "kay_tb_perf_coll.svh"
`include "kay_tb_tests_links.svh"
`include "kay_tb_tests_opcodes.svh"

endpackage
