// =============================================================================
// apd_prbs.svh : PRBS15 training sequence table of one role
// =============================================================================

class apd_prbs;
  protected bit table_bits [PRBS_PERIOD];
  bit           slave_poly;

  // PRBS_M b[n] = b[n-14] ^ b[n-15], PRBS_S adds b[n-5] and b[n-10]
  function new(bit slave_poly = 1'b0);
    this.slave_poly = slave_poly;
    for (int i = 0; i < PRBS_PERIOD; i++) begin
      if (i < PRBS_ORDER) table_bits[i] = 1'b1;
      else if (slave_poly)
        table_bits[i] = table_bits[i-5] ^ table_bits[i-10] ^ table_bits[i-14] ^ table_bits[i-15];
      else table_bits[i] = table_bits[i-14] ^ table_bits[i-15];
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
