// =============================================================================
// ffir_vectors.sv : fast-FIR vectors for the gate-level run, echo at 32 taps
// =============================================================================

module tb;

  import apd_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  parameter string VECTOR_FILE = "ffir_vectors.txt";

  logic clk;
  logic done;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  apd_ffir_check #(
      .KIND       (KIND_ECHO),
      .NUM_TAPS   (32),
      .SALT       (2),
      .RUN_LEN    (3000),
      .VECTOR_FILE(VECTOR_FILE)
  ) u_echo_32 (
      .i_clk (clk),
      .o_done(done)
  );

  initial begin
    @(posedge done);
    $display("PASS ffir vectors: RTL checked against the model while writing %s", VECTOR_FILE);
    $finish;
  end

endmodule
