// =============================================================================
// tb.sv : largest canceller coefficient per graded block
// =============================================================================

module tb;
  import apd_pkg::*;
  import apd_env_pkg::*;

  localparam int  SEEDS       = 48;
  localparam int  LENGTHS     = 10;
  localparam int  LENGTH_DM [LENGTHS] = '{10, 20, 50, 100, 200, 300, 500, 700, 850, 1000};
  localparam real LSB         = 65536.0;
  localparam real MARGIN_DB   = 6.0;
  localparam int  ECHO_BLOCKS = ECHO_TAPS_FULL / BLOCK_TAPS;
  localparam int  NEXT_BLOCKS = NEXT_TAPS_FULL / BLOCK_TAPS;

  real echo_peak [ECHO_BLOCKS];
  real next_peak [NEXT_BLOCKS];
  real reflection_peak;
  int  channels;
  int  short_blocks;

  function automatic real magnitude(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  // largest magnitude of a signed word, in LSB
  function automatic real full_scale(int width);
    return real'((64'sd1 <<< (width - 1)) - 1);
  endfunction

  function automatic real margin_db(real peak, int width);
    return 20.0 * $log10(full_scale(width) / peak);
  endfunction

  // narrowest signed word with the margin over the peak
  function automatic int width_needed(real peak);
    int width;
    width = 2;
    while (margin_db(peak, width) < MARGIN_DB) width++;
    return width;
  endfunction

  function automatic void collect(apd_channel channel);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      for (int j = 0; j < ECHO_TAPS_FULL; j++)
        if (magnitude(channel.echo_response[p][j]) * LSB > echo_peak[j / BLOCK_TAPS])
          echo_peak[j / BLOCK_TAPS] = magnitude(channel.echo_response[p][j]) * LSB;
      for (int q = 0; q < NUM_PAIRS; q++)
        if (q != p)
          for (int j = 0; j < NEXT_TAPS_FULL; j++)
            if (magnitude(channel.next_response[q][p][j]) * LSB > next_peak[j / BLOCK_TAPS])
              next_peak[j / BLOCK_TAPS] = magnitude(channel.next_response[q][p][j]) * LSB;
      foreach (channel.reflection_amp[p][r])
        if (magnitude(channel.reflection_amp[p][r]) * LSB > reflection_peak)
          reflection_peak = magnitude(channel.reflection_amp[p][r]) * LSB;
    end
    channels++;
  endfunction

  function automatic void print_line(string filter, int block, real peak, int graded);
    int    needed;
    string verdict;
    needed  = width_needed(peak);
    verdict = (needed <= graded) ? "ok" : "SHORT";
    $display("WIDTHS %-10s %6s  %9.1f  %6d  %6d  %7.2f  %s", filter,
             (block < 0) ? "--" : $sformatf("%0d", block), peak, needed, graded,
             margin_db(peak, graded), verdict);
  endfunction

  initial begin
    apd_channel channel;
    foreach (echo_peak[b]) echo_peak[b] = 0.0;
    foreach (next_peak[b]) next_peak[b] = 0.0;
    reflection_peak = 0.0;
    channels        = 0;
    short_blocks    = 0;

    // one randomize() per seed, every third seed with the strongest echo,
    // NEXT and reflections; each build draws new return-loss and NEXT tails
    for (int seed = 1; seed <= SEEDS; seed++) begin
      channel = new(seed, ECHO_TAPS_FULL, NEXT_TAPS_FULL);
      channel.use_skew(1'b1);
      channel.use_strongest(seed % 3 == 0);
      if (!channel.randomize()) $fatal(1, "FAIL widths: no channel for seed %0d", seed);
      for (int i = 0; i < LENGTHS; i++) begin
        channel.length_m = real'(LENGTH_DM[i]) / 10.0;
        channel.build();
        collect(channel);
      end
    end

    $display("WIDTHS %0d channels, %0d seeds, 1 to 100 m, LSB 2^-16 ADC code per DAC code",
             channels, SEEDS);
    $display("WIDTHS filter      block  largest|h|  needed  graded  margin   verdict");
    for (int b = 0; b < ECHO_BLOCKS; b++) begin
      print_line("echo", b, echo_peak[b], echo_coef_w(b));
      if (width_needed(echo_peak[b]) > echo_coef_w(b)) short_blocks++;
    end
    for (int b = 0; b < NEXT_BLOCKS; b++) begin
      print_line("next", b, next_peak[b], next_coef_w(b));
      if (width_needed(next_peak[b]) > next_coef_w(b)) short_blocks++;
    end
    // the reflection sets the window width, reported beside the blocks
    print_line("reflection", -1, reflection_peak, WIN_COEF_W);

    if (short_blocks != 0) $fatal(1, "FAIL widths: %0d blocks without %0.0f dB of margin",
                                  short_blocks, MARGIN_DB);
    $display("PASS widths: every block keeps %0.0f dB of margin", MARGIN_DB);
    $finish;
  end
endmodule
