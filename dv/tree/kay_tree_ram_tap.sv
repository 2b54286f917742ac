// ============================================================================
// kay_tree_ram_tap.sv
// Double-bit error injection into RAM wrapper arrays
// ============================================================================

// The wrapper's shape is passed in although the body does not use it,
// because Verilator otherwise shares one tap body between wrappers of
// different widths and generates code that does not compile.
module kay_tree_ram_tap #(
    parameter int DEPTH = 32,
    parameter int WIDTH = 32
);

  // The array is reached by an upward name from the wrapper this tap is
  // bound into; two low bits of every word give a double-bit error in the
  // first code word
  initial kay_tree_pkg::ram_paths.push_back($sformatf("%m"));

  always @(kay_tree_pkg::flip_serial) begin
    string path;
    path = $sformatf("%m");
    if (kay_tree_pkg::tree_has(
            path, kay_tree_pkg::flip_engine
        ) && kay_tree_pkg::tree_has(
            path, kay_tree_pkg::flip_match
        )) begin
      foreach (g_flops.mem[address]) begin
        g_flops.mem[address][0] = ~g_flops.mem[address][0];
        g_flops.mem[address][1] = ~g_flops.mem[address][1];
        kay_tree_pkg::flip_words++;
      end
    end
  end

endmodule

bind kay_ram_1r1w kay_tree_ram_tap #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_tree_tap ();
