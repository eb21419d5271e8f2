package irz_convert_bcsr_pkg;

  import irz_pkg::*;

  localparam int unsigned LaneCount = 4;
  localparam int unsigned SourceEntryW = 33;

  // one source entry of an element row, or the row end marker
  typedef struct packed {
    logic               eor;
    logic [BlkDimW-1:0] bcol;
    logic [1:0]         sub;
    logic [63:0]        value;
  } lane_entry_t;

  // one merge result, which is a block, a block row end or both
  typedef struct packed {
    logic               block;
    logic               row_end;
    logic [BlkDimW-1:0] bcol;
    logic [16*64-1:0]   data;
  } block_rec_t;

endpackage
