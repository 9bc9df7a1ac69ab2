// =============================================================================
// tb.sv : LMS engine unit testbench at full and reduced sizes
// =============================================================================

module tb #(
    parameter bit       FULL_SIZE = 1'b0,
    // environments built, one bit each: 0 full 10G, 1 full random enable,
    // 2 tiny 2.5G, 3 mid 5G. The unit test builds all four; a mutant run
    // first builds only those of dv/unit/lms/mutant_flags (make unit_lms_mutant)
    parameter bit [3:0] ENV_MASK  = 4'b1111
) ;
  localparam int NUM_ENVS = 4;
  localparam int BUILT_ENVS = int'(ENV_MASK[0]) + int'(ENV_MASK[1]) + int'(ENV_MASK[2]) +
      int'(ENV_MASK[3]);

  // CI takes no full-size work but the target runs, so the two environments
  // of the full engine run only in make unit_lms_full and shrink otherwise.
  localparam int BIG_ECHO = FULL_SIZE ? 192 : 48;
  localparam int BIG_NEXT = FULL_SIZE ? 96 : 32;

  logic                clk;
  logic [NUM_ENVS-1:0] done;
  int                  errors[NUM_ENVS];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // full size at 10G and on a random enable, reduced sizes at the other rates
  if (ENV_MASK[0]) begin : g_env0
    lms_env #(
        .ECHO_TAPS  (BIG_ECHO),
        .NEXT_TAPS  (BIG_NEXT),
        .EN_MODE    (0),
        .ENV_ID     (0),
        .SOAK_CYCLES(6000)
    ) u_full_10g (
        .i_clk   (clk),
        .o_done  (done[0]),
        .o_errors(errors[0])
    );
  end else begin : g_skip0
    assign done[0] = 1'b1;
    assign errors[0] = 0;
  end

  if (ENV_MASK[1]) begin : g_env1
    lms_env #(
        .ECHO_TAPS  (BIG_ECHO),
        .NEXT_TAPS  (BIG_NEXT),
        .EN_MODE    (3),
        .ENV_ID     (1),
        .SOAK_CYCLES(6000)
    ) u_full_random (
        .i_clk   (clk),
        .o_done  (done[1]),
        .o_errors(errors[1])
    );
  end else begin : g_skip1
    assign done[1] = 1'b1;
    assign errors[1] = 0;
  end

  if (ENV_MASK[2]) begin : g_env2
    lms_env #(
        .ECHO_TAPS  (16),
        .NEXT_TAPS  (16),
        .EN_MODE    (2),
        .ENV_ID     (2),
        .SOAK_CYCLES(24000)
    ) u_tiny_2g5 (
        .i_clk   (clk),
        .o_done  (done[2]),
        .o_errors(errors[2])
    );
  end else begin : g_skip2
    assign done[2] = 1'b1;
    assign errors[2] = 0;
  end

  if (ENV_MASK[3]) begin : g_env3
    lms_env #(
        .ECHO_TAPS  (48),
        .NEXT_TAPS  (32),
        .EN_MODE    (1),
        .ENV_ID     (3),
        .SOAK_CYCLES(16000)
    ) u_mid_5g (
        .i_clk   (clk),
        .o_done  (done[3]),
        .o_errors(errors[3])
    );
  end else begin : g_skip3
    assign done[3] = 1'b1;
    assign errors[3] = 0;
  end

  initial begin
    int total;
    wait (&done);
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total != 0) $fatal(1, "FAIL: %0d mismatches", total);
    $display("PASS lms: %0d of %0d environments, no mismatches", BUILT_ENVS, NUM_ENVS);
    $finish;
  end
endmodule
