// Aligned antenna rows of one subcarrier, two antennas per beat, from ingress to the Gram array.
interface kt_sc_if;
  import kt_pkg::*;

  logic                                           valid;
  logic                                           ready;
  kt_sc_flags_t                                   flags;  // stable over the subcarrier
  logic         [KtAntPairW-1:0]                  pair;  // antennas 2 pair and 2 pair + 1
  logic                                           last;  // last beat of the subcarrier
  kt_iq16_t     [           1:0][KtMaxLayers-1:0] h;  // H' rows, zero above U
  kt_iq16_t     [           1:0][  KtSymbols-1:0] y;  // y' rows

  modport src(output valid, flags, pair, last, h, y, input ready);
  modport dst(input valid, flags, pair, last, h, y, output ready);
endinterface
