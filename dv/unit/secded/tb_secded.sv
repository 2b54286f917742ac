// ============================================================================
// tb_secded.sv
// Self-checking testbench for the SECDED encoder and decoder
// ============================================================================

module tb_secded;

  localparam int MAX_REPORTS = 20;

  logic [31:0] enc_data = '0;
  wire  [38:0] enc_code;
  logic [38:0] dec_code = '0;
  wire  [31:0] dec_data;
  wire         single_error;
  wire         double_error;

  kay_secded_enc enc (
      .data(enc_data),
      .code(enc_code)
  );

  kay_secded_dec dec (
      .code        (dec_code),
      .data        (dec_data),
      .single_error(single_error),
      .double_error(double_error)
  );

  int errors = 0;
  int checked = 0;
  int singles = 0;
  int doubles = 0;

  task automatic report(input string what);
    errors++;
    if (errors <= MAX_REPORTS) $error("%s", what);
  endtask

  initial begin : main
    string path;
    int fd;
    bit [31:0] word;
    bit [38:0] code;
    bit [38:0] mask;
    bit want_single;
    bit want_double;

    if (!$value$plusargs("vectors=%s", path)) begin
      $display("TEST FAILED: no +vectors=FILE given");
      $finish;
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open %s", path);
      $finish;
    end

    while ($fscanf(
        fd, "%h %h %h %h %h\n", word, code, mask, want_single, want_double
    ) == 5) begin
      enc_data = word;
      #1;
      dec_code = enc_code ^ mask;
      #1;
      checked++;
      singles += want_single;
      doubles += want_double;
      if (enc_code !== code)
        report($sformatf("encode %08h: expected %010h seen %010h", word, code, enc_code));
      if (single_error !== want_single || double_error !== want_double)
        report($sformatf(
               "data %08h flips %010h: expected single=%0b double=%0b seen single=%0b double=%0b",
               word,
               mask,
               want_single,
               want_double,
               single_error,
               double_error
               ));
      if (!want_double && dec_data !== word)
        report($sformatf(
               "data %08h flips %010h: expected data %08h seen %08h", word, mask, word, dec_data));
    end
    $fclose(fd);

    $display("%0d vectors checked (%0d single, %0d double), %0d mismatches", checked, singles,
             doubles, errors);
    if (checked == 0) $display("TEST FAILED: no vectors read from %s", path);
    else if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d mismatches", errors);
    $finish;
  end

endmodule
