// ============================================================================
// kay_tree_pkg.sv
// Tree-mode verification environment
// ============================================================================

package kay_tree_pkg;

  `include "kay_defs.vh"

  localparam int MAX_ENGINES = 3;
  localparam int MAX_PORTS = 8;
  localparam int MAX_LANES = 128;
  localparam int MAX_DATA_W = 8 * MAX_LANES;

  // Format codes and flag bit of the interface specification
  localparam int FMT_FP16 = 4;
  localparam int FMT_MX_E4M3 = 5;
  localparam int FMT_MX_E5M2 = 6;
  localparam int FLAG_RANGE = 5;
  localparam int MX_BLOCK = 32;

  longint cycle;

  virtual kay_axis_if ingress_ports[MAX_ENGINES][MAX_PORTS];
  virtual kay_axis_if egress_ports[MAX_ENGINES][MAX_PORTS];
  virtual kay_axil_if control_ports[MAX_ENGINES];

  // Memory error requests, served by the taps bound into the RAM wrappers
  int flip_serial;
  string flip_engine;
  string flip_match;
  int flip_words;
  string ram_paths[$];

  // Accepted results from the parent, by engine
  longint result_accepted[MAX_ENGINES][$];

  function automatic bit tree_has(string text, string part);
    for (int start = 0; start + part.len() <= text.len(); start++)
    if (text.substr(start, start + part.len() - 1) == part) return 1;
    return 0;
  endfunction

  `include "kay_tree_cover.svh"
  `include "kay_tree_ports.svh"
  `include "kay_tree_host.svh"
  `include "kay_tree_nodes.svh"
  `include "kay_tree_env.svh"
  `include "kay_tree_tests.svh"
  `include "kay_tree_perf.svh"
  `include "kay_tree_second.svh"
  `include "kay_tree_tests_uplink.svh"
  `include "kay_tree_tests_cross.svh"

endpackage
