package irz_bcache_pkg;

  localparam int unsigned NumChannels = 4;
  localparam int unsigned BeatIdxW = 2;

  // line index relative to the granule holding the first byte of B's values
  localparam int unsigned OffsetW = irz_pkg::BlkIdxW + 8;
  localparam int unsigned RelLineW = OffsetW - 8;
  localparam int unsigned LineAddrW = irz_pkg::AxiAddrW - 8;
  localparam int unsigned UnitCountW = irz_pkg::BlkIdxW + 1;

  // low bits of k kept per way for the next-use match
  localparam int unsigned KeyW = 16;
  localparam int unsigned PinW = 6;

  // one line of a k-group, to the tag check
  typedef struct packed {
    logic [RelLineW-1:0]  rel;
    logic [LineAddrW-1:0] line;
    logic [KeyW-1:0]      key;
    logic [BeatIdxW-1:0]  first_beat;
    logic [BeatIdxW-1:0]  last_beat;
  } irz_bcache_look_t;

  // k-group waiting in the lookahead
  typedef struct packed {
    logic [KeyW-1:0]       key;
    logic [3:0]            kmask;
    logic [RelLineW-1:0]   rel_first;
    logic [RelLineW-1:0]   rel_last;
    logic [7:0]            offset;
    logic [UnitCountW-1:0] unit_count;
  } irz_bcache_ahead_t;

  // k-group waiting for delivery, counted in units of one beat or the part of a beat holding a block
  typedef struct packed {
    logic [3:0]            kmask;
    logic [7:0]            offset;
    logic [UnitCountW-1:0] unit_count;
  } irz_bcache_dgrp_t;

endpackage
