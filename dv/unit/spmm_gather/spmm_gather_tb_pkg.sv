package spmm_gather_tb_pkg;

  // memory content is a fixed function of the address, so no image has to be stored
  function automatic logic [7:0] mem_byte(longint unsigned addr);
    logic [63:0] mix;
    mix = addr * 64'h9E37_79B9_7F4A_7C15;
    return mix[63:56] ^ mix[36:29];
  endfunction

  // geometry of the dense B of the running command
  typedef struct {
    longint unsigned base;
    longint unsigned ldb;
    longint unsigned cols;
    longint unsigned rows;
    int unsigned     elem;
  } geom_t;

  // true when the beat at addr holds at least one element of B inside the matrix
  function automatic bit beat_legal(geom_t g, longint unsigned addr);
    longint unsigned lo;
    longint unsigned hi;
    longint unsigned pitch;
    longint unsigned first_row;
    longint unsigned last_row;
    if (addr + 64 <= g.base) return 0;
    lo = (addr > g.base) ? addr - g.base : 0;
    hi = addr + 63 - g.base;
    pitch = g.elem * g.ldb;
    first_row = lo / pitch;
    last_row = hi / pitch;
    if (last_row >= g.rows) last_row = g.rows - 1;
    for (longint unsigned r = first_row; r <= last_row; r++) begin
      longint unsigned row_lo = r * pitch;
      longint unsigned row_hi = row_lo + g.elem * g.cols;
      if (row_lo <= hi && row_hi > lo) return 1;
    end
    return 0;
  endfunction

endpackage
