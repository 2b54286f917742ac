// ============================================================================
// kay_secded_enc.v
// SECDED encoder, 32 data bits to 39 code bits
// ============================================================================

`default_nettype none

// Code layout. Bits 1 to 38 form a Hamming code indexed by position: check
// bit k sits at position 2^k (1, 2, 4, 8, 16, 32) and covers every position
// whose index has bit k set. Data bits fill the remaining positions in
// ascending order, so data[0] is at 3, data[1] at 5 and data[31] at 38. Bit 0
// holds even parity over bits 38 to 1.

module kay_secded_enc (
    input  wire [31:0] data,
    output wire [38:0] code
);

  localparam DATA_W = 32;
  localparam CODE_W = 39;
  localparam CHECK_W = 6;

  // Position of a data bit
  function integer data_position;
    input integer index;
    integer position;
    integer count;
    begin
      count = 0;
      data_position = 0;
      for (position = 1; position < CODE_W; position = position + 1) begin
        if ((position & (position - 1)) != 0) begin
          if (count == index) data_position = position;
          count = count + 1;
        end
      end
    end
  endfunction

  // Positions covered by check bit k
  function [CODE_W-1:0] cover_mask;
    input integer k;
    integer position;
    begin
      cover_mask = {CODE_W{1'b0}};
      for (position = 1; position < CODE_W; position = position + 1) begin
        cover_mask[position] = ((position >> k) & 1) == 1;
      end
    end
  endfunction

  wire [CODE_W-1:0] spread;
  wire [CODE_W-1:1] hamming;

  // Data placement
  assign spread[0] = 1'b0;

  genvar index;
  generate
    for (index = 0; index < DATA_W; index = index + 1) begin : g_data
      localparam integer POSITION = data_position(index);
      assign spread[POSITION] = data[index];
    end
  endgenerate

  // Check bits
  genvar k;
  generate
    for (k = 0; k < CHECK_W; k = k + 1) begin : g_check
      localparam [CODE_W-1:0] COVER = cover_mask(k);
      assign spread[2**k]  = 1'b0;
      assign hamming[2**k] = ^(spread & COVER);
    end
    for (index = 0; index < DATA_W; index = index + 1) begin : g_copy
      localparam integer POSITION = data_position(index);
      assign hamming[POSITION] = spread[POSITION];
    end
  endgenerate

  assign code = {hamming, ^hamming};

endmodule

`default_nettype wire
