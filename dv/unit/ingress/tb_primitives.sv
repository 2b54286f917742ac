// ============================================================================
// tb_primitives.sv
// Random checks of the FIFO, arbiter and RAM wrapper
// ============================================================================

module tb_primitives;

  localparam int WIDTH = 8;
  localparam int CYCLES = 20000;
  localparam int ARB_N = 5;
  localparam int RAM_DEPTH = 10;
  localparam int RAM_WIDTH = 16;
  localparam int MAX_REPORTS = 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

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
  // FIFOs of depth 1, 2 and 5
  // ==========================================================================

  localparam int FIFOS = 3;
  localparam int DEPTHS[FIFOS] = '{1, 2, 5};

  logic [FIFOS-1:0] in_valid = '0;
  logic [FIFOS-1:0] out_ready = '0;
  logic [WIDTH-1:0] in_data[FIFOS];
  wire [FIFOS-1:0] in_ready;
  wire [FIFOS-1:0] out_valid;
  wire [WIDTH-1:0] out_data[FIFOS];
  wire [2:0] count[FIFOS];

  genvar fifo;
  generate
    for (fifo = 0; fifo < FIFOS; fifo++) begin : g_fifo
      localparam int COUNT_W = $clog2(DEPTHS[fifo] + 1);
      wire [COUNT_W-1:0] fifo_count;

      kay_fifo #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTHS[fifo])
      ) u_fifo (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (in_valid[fifo]),
          .in_ready (in_ready[fifo]),
          .in_data  (in_data[fifo]),
          .out_valid(out_valid[fifo]),
          .out_ready(out_ready[fifo]),
          .out_data (out_data[fifo]),
          .count    (fifo_count)
      );

      assign count[fifo] = 3'(fifo_count);
    end
  endgenerate

  logic [WIDTH-1:0] model[FIFOS][$];
  int pops[FIFOS];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int index = 0; index < FIFOS; index++) begin
        if (count[index] != model[index].size()) begin
          fail($sformatf(
               "fifo %0d count %0d, expected %0d", index, count[index], model[index].size()));
        end
        if (out_valid[index] != (model[index].size() != 0)) begin
          fail($sformatf("fifo %0d out_valid %b", index, out_valid[index]));
        end
        if (out_valid[index] && out_data[index] !== model[index][0]) begin
          fail($sformatf(
               "fifo %0d out_data %h, expected %h", index, out_data[index], model[index][0]));
        end
        if (in_ready[index] != (model[index].size() < DEPTHS[index])) begin
          fail($sformatf("fifo %0d in_ready %b", index, in_ready[index]));
        end
        if (out_valid[index] && out_ready[index]) begin
          void'(model[index].pop_front());
          pops[index]++;
        end
        if (in_valid[index] && in_ready[index]) begin
          model[index].push_back(in_data[index]);
        end
      end
    end
    for (int index = 0; index < FIFOS; index++) begin
      in_valid[index]  <= ($urandom_range(1) != 0);
      in_data[index]   <= $urandom;
      out_ready[index] <= ($urandom_range(2) != 0);
    end
  end

  // ==========================================================================
  // Round-robin arbiter
  // ==========================================================================

  logic [ARB_N-1:0] request = '0;
  logic advance = 1'b0;
  wire [ARB_N-1:0] grant;
  int last_grant = ARB_N - 1;

  kay_rr_arb #(
      .N(ARB_N)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(request),
      .advance(advance),
      .grant  (grant)
  );

  always @(posedge clk) begin
    if (rst_n) begin
      int wanted;
      wanted = -1;
      for (int step = 1; step <= ARB_N; step++) begin
        int candidate;
        candidate = (last_grant + step) % ARB_N;
        if (wanted < 0 && request[candidate]) begin
          wanted = candidate;
        end
      end
      if (wanted < 0) begin
        if (grant != '0) begin
          fail($sformatf("grant %b with no request", grant));
        end
      end else begin
        if (grant != (ARB_N'(1) << wanted)) begin
          fail($sformatf("grant %b for requests %b after %0d", grant, request, last_grant));
        end
        if (advance) begin
          last_grant = wanted;
        end
      end
    end
    request <= $urandom;
    advance <= ($urandom_range(1) != 0);
  end

  // ==========================================================================
  // RAM wrapper, old word on a read of the word being written
  // ==========================================================================

  logic wr_en = 1'b0;
  logic [3:0] wr_addr = '0;
  logic [RAM_WIDTH-1:0] wr_data = '0;
  logic rd_en = 1'b0;
  logic [3:0] rd_addr = '0;
  wire [RAM_WIDTH-1:0] rd_data;
  logic [RAM_WIDTH-1:0] ram_model[RAM_DEPTH];
  logic [RAM_WIDTH-1:0] read_expected;
  bit read_check = 1'b0;
  bit ram_loaded = 1'b0;
  int ram_index = 0;

  kay_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(RAM_WIDTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  always @(posedge clk) begin
    if (read_check && rd_data !== read_expected) begin
      fail($sformatf("ram read %h, expected %h", rd_data, read_expected));
    end
    if (rd_en) begin
      read_expected = ram_model[rd_addr];
      read_check = 1'b1;
    end else begin
      read_check = 1'b0;
    end
    if (wr_en) begin
      ram_model[wr_addr] = wr_data;
    end

    // Fill every word first, then access at random
    if (!ram_loaded) begin
      wr_en   <= 1'b1;
      wr_addr <= 4'(ram_index);
      wr_data <= $urandom;
      rd_en   <= 1'b0;
      ram_index++;
      ram_loaded = (ram_index == RAM_DEPTH);
    end else begin
      wr_en   <= ($urandom_range(1) != 0);
      wr_addr <= 4'($urandom_range(RAM_DEPTH - 1));
      wr_data <= $urandom;
      rd_en   <= ($urandom_range(1) != 0);
      rd_addr <= 4'($urandom_range(RAM_DEPTH - 1));
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES) @(posedge clk);
    for (int index = 0; index < FIFOS; index++) begin
      if (pops[index] < CYCLES / 8) begin
        fail($sformatf("fifo %0d popped only %0d words", index, pops[index]));
      end
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
