// =============================================================================
// apd_tb.sv : Apus-DSP top-level testbench
// =============================================================================

module tb #(
  parameter int ECHO_TAPS = 192,
  parameter int NEXT_TAPS = 96
);
  import apd_pkg::*;
  import apd_env_pkg::*;

  localparam int HALF_PERIOD = 1;

  apd_if pins ();

  apd_top #(
    .ECHO_TAPS (ECHO_TAPS),
    .NEXT_TAPS (NEXT_TAPS)
  ) dut (
    .i_clk        (pins.clk),
    .i_rst_n      (pins.rst_n),
    .i_adc        (pins.adc),
    .i_dac        (pins.dac),
    .o_sym_strobe (pins.sym_strobe),
    .o_soft       (pins.soft_word),
    .o_hard       (pins.hard),
    .o_soft_valid (pins.soft_valid),
    .o_pi_code    (pins.pi_code),
    .i_psel       (pins.psel),
    .i_penable    (pins.penable),
    .i_pwrite     (pins.pwrite),
    .i_paddr      (pins.paddr),
    .i_pwdata     (pins.pwdata),
    .i_pstrb      (pins.pstrb),
    .i_pprot      (pins.pprot),
    .o_prdata     (pins.prdata),
    .o_pready     (pins.pready),
    .o_pslverr    (pins.pslverr)
  );

  initial pins.clk = 1'b0;
  always #HALF_PERIOD pins.clk = ~pins.clk;

  // ===========================================================================
  // Test selection
  // ===========================================================================
  initial begin
    apd_test_random test;
    string   test_name;
    longint  seed;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "cold_start";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    $display("TEST %s seed %0d ECHO_TAPS %0d NEXT_TAPS %0d", test_name, seed, ECHO_TAPS, NEXT_TAPS);
    test = new(pins, test_name, seed, ECHO_TAPS, NEXT_TAPS);
    test.run_selected();
    $display("PASS %s", test_name);
    $finish;
  end
endmodule
