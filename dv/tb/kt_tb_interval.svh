  // interval E of the small-matrix engine in the cycle bound, with P the array cycles of one step
  function automatic int unsigned engine_interval(input int unsigned layers, input int unsigned mode,
                                                  input int unsigned terms);
    int unsigned equalization = 12 * ((layers + 3) / 4) + layers;
    int unsigned step = layers <= 8 ? (layers * layers + 7) / 8 + (layers * (layers + 1) + 15) / 16
                                    : (layers * layers + 3) / 4 + (layers * (layers + 1) + 7) / 8;
    int unsigned with_terms = equalization + terms * step;
    if (mode == 0) return equalization;
    if (mode == 1) return equalization + step;
    return with_terms > 36 + 4 * layers ? with_terms : 36 + 4 * layers;
  endfunction
