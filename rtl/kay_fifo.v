// ============================================================================
// kay_fifo.v
// First-word fall-through FIFO with registered outputs
// ============================================================================

`default_nettype none

module kay_fifo #(
    parameter WIDTH   = 32,
    parameter DEPTH   = 4,
    parameter COUNT_W = $clog2(DEPTH + 1)
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               in_valid,
    output wire               in_ready,
    input  wire [  WIDTH-1:0] in_data,
    output wire               out_valid,
    input  wire               out_ready,
    output wire [  WIDTH-1:0] out_data,
    output wire [COUNT_W-1:0] count
);

  // The head sits in the output register, the rest in the store
  localparam STORE_DEPTH = (DEPTH > 1) ? DEPTH - 1 : 1;
  localparam PTR_W = (STORE_DEPTH > 1) ? $clog2(STORE_DEPTH) : 1;
  localparam [31:0] LAST_INDEX = STORE_DEPTH - 1;
  localparam [31:0] FULL_COUNT = DEPTH;
  localparam [PTR_W-1:0] PTR_LAST = LAST_INDEX[PTR_W-1:0];
  localparam [COUNT_W-1:0] COUNT_FULL = FULL_COUNT[COUNT_W-1:0];
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [PTR_W-1:0] PTR_ONE = 1;

  reg [WIDTH-1:0] store_reg[0:STORE_DEPTH-1];
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [COUNT_W-1:0] count_reg;
  reg out_valid_reg;
  reg [WIDTH-1:0] out_data_reg;

  // Handshakes
  wire push = in_valid && in_ready;
  wire pop = out_valid_reg && out_ready;
  wire store_empty = (count_reg == {{(COUNT_W - 1) {1'b0}}, out_valid_reg});
  wire head_open = !out_valid_reg || pop;
  wire load_store = head_open && !store_empty;
  wire load_input = head_open && store_empty && push;
  wire write_store = push && !load_input;

  assign in_ready  = (count_reg != COUNT_FULL);
  assign out_valid = out_valid_reg;
  assign out_data  = out_data_reg;
  assign count     = count_reg;

  // Control state
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg    <= {PTR_W{1'b0}};
      rd_ptr_reg    <= {PTR_W{1'b0}};
      count_reg     <= {COUNT_W{1'b0}};
      out_valid_reg <= 1'b0;
    end else begin
      if (write_store) begin
        wr_ptr_reg <= (wr_ptr_reg == PTR_LAST) ? {PTR_W{1'b0}} : wr_ptr_reg + PTR_ONE;
      end
      if (load_store) begin
        rd_ptr_reg <= (rd_ptr_reg == PTR_LAST) ? {PTR_W{1'b0}} : rd_ptr_reg + PTR_ONE;
      end
      if (push && !pop) begin
        count_reg <= count_reg + COUNT_ONE;
      end else if (pop && !push) begin
        count_reg <= count_reg - COUNT_ONE;
      end
      if (head_open) begin
        out_valid_reg <= load_store || load_input;
      end
    end
  end

  // Data
  // The store is indexed through compares so that a depth that is not a
  // power of two never reads past the array.
  reg     [WIDTH-1:0] store_head;
  integer             entry;
  integer             place;

  always @(*) begin
    store_head = store_reg[0];
    for (entry = 1; entry < STORE_DEPTH; entry = entry + 1) begin
      if (rd_ptr_reg == entry[PTR_W-1:0]) begin
        store_head = store_reg[entry];
      end
    end
  end

  always @(posedge clk) begin
    for (place = 0; place < STORE_DEPTH; place = place + 1) begin
      if (write_store && (wr_ptr_reg == place[PTR_W-1:0])) begin
        store_reg[place] <= in_data;
      end
    end
    if (load_store) begin
      out_data_reg <= store_head;
    end else if (load_input) begin
      out_data_reg <= in_data;
    end
  end

endmodule

`default_nettype wire
