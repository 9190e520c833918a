// Tile announcements from tile fetch to ingress. Acceptance reserves the tile buffer space.
interface kt_tile_if;
  import kt_pkg::*;

  logic              valid;
  logic              ready;
  logic [KtTagW-1:0] tag;
  logic [ KtRbW-1:0] tile;  // RB index within the job
  logic              last;  // last tile of the job
  logic              upper;  // second half of a two-bank tile

  modport src(output valid, tag, tile, last, upper, input ready);
  modport dst(input valid, tag, tile, last, upper, output ready);
endinterface
