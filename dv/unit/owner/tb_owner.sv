// ============================================================================
// tb_owner.sv
// Self-checking testbench for the chunk owner
// ============================================================================

`include "kay_defs.vh"

module tb_owner;

  parameter int MAX_MEMBERS = 64;

  localparam int TAG_W = 4;
  localparam int LATENCY = 3;
  localparam int CHUNKS = 1 << `KAY_CHUNK_W;
  localparam int RANDOM_VECTORS = 4000;
  localparam int MAX_REPORTS = 20;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic start_valid = 1'b0;
  logic [`KAY_CHUNK_W-1:0] start_chunk = '0;
  logic [`KAY_MEMBERS_W-1:0] start_count = '0;
  logic [TAG_W-1:0] start_tag = '0;
  wire owner_valid;
  wire [`KAY_RANK_W-1:0] owner_rank;
  wire [TAG_W-1:0] owner_tag;

  kay_owner #(
      .MAX_MEMBERS(MAX_MEMBERS),
      .TAG_W      (TAG_W)
  ) u_owner (
      .clk        (clk),
      .rst_n      (rst_n),
      .start_valid(start_valid),
      .start_chunk(start_chunk),
      .start_count(start_count),
      .start_tag  (start_tag),
      .owner_valid(owner_valid),
      .owner_rank (owner_rank),
      .owner_tag  (owner_tag)
  );

  // ==========================================================================
  // Error reporting
  // ==========================================================================

  int errors = 0;

  function automatic void fail(input string text);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $display("ERROR at %0t: %s", $time, text);
    end
    if ($test$plusargs("stop_on_error")) begin
      $display("TEST FAILED: first error at %0t", $time);
      $finish;
    end
  endfunction

  // ==========================================================================
  // Driver and checker
  // ==========================================================================

  typedef struct {
    int     chunk;
    int     count;
    int     tag;
    longint due;
  } vector_t;

  vector_t vectors[$];
  vector_t started[$];
  longint cycle = 0;
  int valid_percent = 100;
  int checked = 0;
  int next_tag = 0;

  function automatic void add_vector(input int chunk, input int count);
    vector_t vector;
    vector.chunk = chunk;
    vector.count = count;
    vector.tag = next_tag;
    vector.due = 0;
    next_tag = (next_tag + 1) % (1 << TAG_W);
    vectors.push_back(vector);
  endfunction

  bit reset_held = 1'b0;

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      start_valid <= 1'b0;
      if (reset_held && owner_valid !== 1'b0) begin
        fail("owner_valid high in reset");
      end
      reset_held = 1'b1;
    end else begin
      reset_held = 1'b0;
      // Result due at this edge, computed by the integer reference
      if (started.size() != 0 && started[0].due == cycle) begin
        vector_t want;
        want = started.pop_front();
        checked++;
        if (owner_valid !== 1'b1) begin
          fail($sformatf("no owner for chunk %0d of %0d members after %0d cycles", want.chunk,
                         want.count, LATENCY));
        end else if (owner_rank !== want.chunk % want.count || owner_tag !== want.tag[TAG_W-1:0])
        begin
          fail($sformatf("chunk %0d of %0d members: owner %0d tag %0d, expected %0d tag %0d",
                         want.chunk, want.count, owner_rank, owner_tag, want.chunk % want.count,
                         want.tag));
        end
      end else if (owner_valid !== 1'b0) begin
        fail("owner_valid with no chunk due");
      end

      // The start the DUT takes at this edge
      if (start_valid) begin
        vector_t taken;
        taken = vectors.pop_front();
        taken.due = cycle + LATENCY;
        started.push_back(taken);
      end

      // Next start, with random gaps when asked for
      if (vectors.size() != 0 && $urandom_range(99) < valid_percent) begin
        vector_t next;
        next = vectors[0];
        start_valid <= 1'b1;
        start_chunk <= next.chunk[`KAY_CHUNK_W-1:0];
        start_count <= next.count[`KAY_MEMBERS_W-1:0];
        start_tag   <= next.tag[TAG_W-1:0];
      end else begin
        start_valid <= 1'b0;
        start_chunk <= $urandom;
        start_count <= $urandom;
      end
    end
  end

  // Wait until every vector has been started and checked
  task automatic drain(input string step);
    int waited;
    waited = 0;
    while ((vectors.size() != 0 || started.size() != 0 || start_valid) && waited < 10000000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 10000000) begin
      fail($sformatf("%s: %0d vectors left", step, vectors.size() + started.size()));
    end
    repeat (LATENCY + 2) @(posedge clk);
  endtask

  // ==========================================================================
  // Main sequence
  // ==========================================================================

  initial begin
    int seed;
    int count_total;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Every count: the first chunks past the count and the last chunks
    // before the wrap, one per cycle
    for (int count = 1; count <= MAX_MEMBERS; count++) begin
      for (int chunk = 0; chunk <= count + 3; chunk++) begin
        add_vector(chunk, count);
        add_vector(CHUNKS - 1 - chunk, count);
      end
    end
    drain("edges");
    count_total = checked;

    // Random chunks and counts with gaps between the starts
    valid_percent = 60;
    for (int index = 0; index < RANDOM_VECTORS; index++) begin
      add_vector($urandom_range(CHUNKS - 1), $urandom_range(MAX_MEMBERS, 1));
    end
    drain("random");

    // Reset with chunks in the pipeline, then every stage must be empty
    valid_percent = 100;
    for (int index = 0; index < 8; index++) begin
      add_vector($urandom_range(CHUNKS - 1), $urandom_range(MAX_MEMBERS, 1));
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    vectors.delete();
    started.delete();
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    repeat (LATENCY + 4) @(posedge clk);
    for (int index = 0; index < 100; index++) begin
      add_vector($urandom_range(CHUNKS - 1), $urandom_range(MAX_MEMBERS, 1));
    end
    drain("after reset");

    // Every chunk of every count, when asked for
    if ($test$plusargs("exhaustive")) begin
      for (int count = 1; count <= MAX_MEMBERS; count++) begin
        for (int chunk = 0; chunk < CHUNKS; chunk++) begin
          add_vector(chunk, count);
        end
        drain("exhaustive");
      end
    end

    $display("owner vectors checked %0d, %0d at the edges", checked, count_total);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
