// =============================================================================
// tb.sv : fast-FIR unit testbench at reduced and full size
// =============================================================================

module tb #(
    parameter bit FULL_SIZE = 1'b0
) ;

  import apd_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam int NUM_CHECKS = 7;

  logic                  clk;
  logic [NUM_CHECKS-1:0] done;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // reduced sizes
  apd_ffir_check #(
      .KIND    (KIND_ECHO),
      .NUM_TAPS(16),
      .SALT    (1),
      .RUN_LEN (3000),
      .SWEEP   (1)
  ) u_echo_16 (
      .i_clk (clk),
      .o_done(done[0])
  );

  apd_ffir_check #(
      .KIND    (KIND_ECHO),
      .NUM_TAPS(32),
      .SALT    (2),
      .RUN_LEN (3000)
  ) u_echo_32 (
      .i_clk (clk),
      .o_done(done[1])
  );

  apd_ffir_check #(
      .KIND    (KIND_NEXT),
      .NUM_TAPS(16),
      .SALT    (3),
      .RUN_LEN (3000),
      .SWEEP   (1)
  ) u_next_16 (
      .i_clk (clk),
      .o_done(done[2])
  );

  apd_ffir_check #(
      .KIND    (KIND_NEXT),
      .NUM_TAPS(32),
      .SALT    (4),
      .RUN_LEN (3000)
  ) u_next_32 (
      .i_clk (clk),
      .o_done(done[3])
  );

  // Full sizes run outside CI (make unit_ffir_full), because CI takes no
  // full-size work but the target runs.
  if (FULL_SIZE) begin : g_full
    apd_ffir_check #(
        .KIND    (KIND_ECHO),
        .NUM_TAPS(192),
        .SALT    (5),
        .RUN_LEN (2000)
    ) u_echo_192 (
        .i_clk (clk),
        .o_done(done[4])
    );

    apd_ffir_check #(
        .KIND    (KIND_NEXT),
        .NUM_TAPS(96),
        .SALT    (6),
        .RUN_LEN (2000)
    ) u_next_96 (
        .i_clk (clk),
        .o_done(done[5])
    );
  end else begin : g_reduced
    assign done[5:4] = 2'b11;
  end

  // window engine: one and a half blocks
  apd_ffir_check #(
      .KIND    (KIND_WINDOW),
      .NUM_TAPS(WIN_TAPS),
      .SALT    (7),
      .RUN_LEN (3000),
      .SWEEP   (1)
  ) u_window_24 (
      .i_clk (clk),
      .o_done(done[6])
  );

  initial begin
    wait (&done);
    $display("PASS unit_ffir: %0d fast-FIR instances match the model", FULL_SIZE ? NUM_CHECKS :
             NUM_CHECKS - 2);
    $finish;
  end

  initial begin
    #5ms;
    $fatal(1, "FAIL unit_ffir: timeout");
  end

endmodule
