// =============================================================================
// hist_model_pkg.sv : reference model of the transmit history store
// =============================================================================

package hist_model_pkg;

  localparam int STREAMS = 6;
  localparam int LAG_RANGE = 1024;
  // a sampled lag holds from the second frame boundary after its sampling
  localparam int SETTLE_EN = 16;
  localparam int CANC_LMS_E0 = 20;

  class hist_model;
    // every DAC sample of the run by symbol index, from index 0
    int     samples   [      $];
    int     lag       [STREAMS];
    longint valid_from[STREAMS];

    function void restart();
      samples.delete();
      for (int s = 0; s < STREAMS; s++) begin
        lag[s]        = -1;
        valid_from[s] = 64'h7fff_ffff_ffff_ffff;
      end
    endfunction

    function int sample (longint index);
      int position;
      if (index < 0) return 0;
      if (index >= longint'(samples.size())) begin
        $fatal(1, "model: sample %0d asked before it was sent", index);
      end
      position = int'(index);
      return samples[position];
    endfunction

    function void push(int value);
      samples.push_back(value);
    endfunction

    // lag as sampled at the end of an enabled cycle e with phase 7
    function void sample_lag(int s, int value, longint e);
      if (value != lag[s]) begin
        lag[s]        = value;
        valid_from[s] = e + 1 + longint'(SETTLE_EN);
      end
    endfunction

    function bit stream_valid(int s, longint t);
      return lag[s] >= 0 && t >= valid_from[s];
    endfunction

    function int stream_expect(int s, longint t, int lane);
      return sample (2 * (t - 2) - longint'(lag[s]) + longint'(lane));
    endfunction

    // odd-level code clamp(2 * floor(v / 2^shift) + 1, -7, 7)
    function int regq(int value, int shift);
      int level;
      level = 2 * (value >>> shift) + 1;
      if (level > 7) level = 7;
      if (level < -7) level = -7;
      return level;
    endfunction

    // canceller LMS frame F covers cycles 8F + 20 to 8F + 27
    function int regr_expect(longint e, int block);
      longint frame;
      frame = (e - longint'(CANC_LMS_E0)) >>> 3;
      return regq(sample (16 * (frame - longint'(block) - 2) + 8), 7);
    endfunction
  endclass

endpackage
