// ============================================================================
// exact_vectors.svh
// Vector loop of the exact arithmetic testbenches
// ============================================================================
// The including testbench declares clk, vector_t, LATENCY, load_directed(),
// apply(), outputs_match() and show(). Each line of the vector file holds one
// vector_t as a hex word.

localparam int MAX_REPORTS = 20;

vector_t vectors[$];

task automatic load_file(input string path);
  int fd;
  bit [$bits(vector_t)-1:0] raw;
  fd = $fopen(path, "r");
  if (fd == 0) begin
    $display("TEST FAILED: cannot open %s", path);
    $finish;
  end
  while ($fscanf(
      fd, "%h\n", raw
  ) == 1) begin
    vectors.push_back(vector_t'(raw));
  end
  $fclose(fd);
endtask

initial begin : main
  string path;
  int directed;
  int total;
  int errors;

  if (!$value$plusargs("vectors=%s", path)) begin
    $display("TEST FAILED: no +vectors=FILE given");
    $finish;
  end
  load_directed();
  directed = vectors.size();
  load_file(path);
  total = vectors.size();
  errors = 0;
  if (total == directed) begin
    $display("TEST FAILED: no vectors read from %s", path);
    $finish;
  end

  // Drive on the falling edge, compare LATENCY cycles later
  for (int cycle = 0; cycle < total + LATENCY; cycle++) begin
    @(negedge clk);
    if (cycle >= LATENCY && !outputs_match(vectors[cycle-LATENCY])) begin
      errors++;
      if (errors <= MAX_REPORTS) $error("vector %0d: %s", cycle - LATENCY, show(vectors[cycle-LATENCY]));
    end
    if (cycle < total) apply(vectors[cycle]);
  end

  $display("%0d vectors checked (%0d directed), %0d mismatches", total, directed, errors);
  if (errors == 0) $display("TEST PASSED");
  else $display("TEST FAILED: %0d of %0d results differ", errors, total);
  $finish;
end
