// =============================================================================
// lms_vectors.sv : LMS engine vectors for the gate-level run, 16 and 16 taps
// =============================================================================

module tb;

  parameter string VECTOR_FILE = "lms_vectors.txt";
  // With seed 1, 2,100 clocks hold the reset, the flush, 251 frames of updates
  // and accesses, the soak's second reset, its flush and 6 more frames.
  parameter int VECTOR_CYCLES = 2100;

  logic clk;
  logic done;
  int   errors;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  lms_env #(
      .ECHO_TAPS    (16),
      .NEXT_TAPS    (16),
      .EN_MODE      (0),
      .ENV_ID       (2),
      .SOAK_CYCLES  (8000),
      .VECTOR_FILE  (VECTOR_FILE),
      .VECTOR_CYCLES(VECTOR_CYCLES)
  ) u_tiny (
      .i_clk   (clk),
      .o_done  (done),
      .o_errors(errors)
  );

  initial begin
    @(posedge done);
    if (errors != 0) $fatal(1, "FAIL lms vectors: %0d mismatches", errors);
    $display("PASS lms vectors: RTL checked against the model while writing %s", VECTOR_FILE);
    $finish;
  end

endmodule
