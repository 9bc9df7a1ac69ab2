// =============================================================================
// apd_prbs.svh : PRBS15 training sequence table
// =============================================================================

class apd_prbs;
  protected bit table_bits [PRBS_PERIOD];

  function new();
    bit [PRBS_ORDER-1:0] shift;
    shift = '1;
    for (int i = 0; i < PRBS_PERIOD; i++) begin
      bit feedback;
      feedback      = shift[14] ^ shift[13];
      table_bits[i] = shift[14];
      shift         = {shift[13:0], feedback};
    end
  endfunction

  // bit of the sequence at symbol index, wrapped to the period
  function bit at(longint index);
    longint wrapped;
    wrapped = index % PRBS_PERIOD;
    if (wrapped < 0) wrapped += PRBS_PERIOD;
    return table_bits[wrapped];
  endfunction

  // PAM2 level of the sequence
  function int level(longint index);
    return at(index) ? 1 : -1;
  endfunction
endclass
