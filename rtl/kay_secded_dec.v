// ============================================================================
// kay_secded_dec.v
// SECDED decoder, corrects one error and detects two
// ============================================================================

`default_nettype none

module kay_secded_dec (
    input  wire [38:0] code,
    output wire [31:0] data,
    output wire        single_error,
    output wire        double_error
);

  localparam DATA_W = 32;
  localparam CODE_W = 39;
  localparam CHECK_W = 6;

  // Same layout as the encoder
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

  // Syndrome and overall parity
  wire [CHECK_W-1:0] syndrome;

  genvar k;
  generate
    for (k = 0; k < CHECK_W; k = k + 1) begin : g_syndrome
      localparam [CODE_W-1:0] COVER = cover_mask(k);
      assign syndrome[k] = ^(code & COVER);
    end
  endgenerate

  wire parity_error = ^code;
  wire syndrome_zero = (syndrome == {CHECK_W{1'b0}});

  // A parity error whose syndrome points past bit 38 needs three or more flips
  // and is reported as uncorrectable.
  wire syndrome_in_range = (syndrome < CODE_W);

  assign single_error = parity_error && syndrome_in_range;
  assign double_error = (!parity_error && !syndrome_zero) || (parity_error && !syndrome_in_range);

  // Correction
  genvar index;
  generate
    for (index = 0; index < DATA_W; index = index + 1) begin : g_data
      localparam integer POSITION = data_position(index);
      localparam [CHECK_W-1:0] SYNDROME_HIT = POSITION[CHECK_W-1:0];
      assign data[index] = code[POSITION] ^ (single_error && (syndrome == SYNDROME_HIT));
    end
  endgenerate

endmodule

`default_nettype wire
