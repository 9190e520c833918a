// Tile announcements from tile fetch to ingress. Acceptance reserves the tile buffer space.
interface kt_tile_if;
  import kt_pkg::*;

  logic              valid;
  logic              ready;
  logic [KtTagW-1:0] tag;
  logic [ KtRbW-1:0] tile;  // RB index within the job
  logic              last;  // last tile of the job

  modport src(output valid, tag, tile, last, input ready);
  modport dst(input valid, tag, tile, last, output ready);
endinterface
