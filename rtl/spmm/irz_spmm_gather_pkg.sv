package irz_spmm_gather_pkg;

  localparam int unsigned NumRows = 4;
  localparam int unsigned BeatAddrW = irz_pkg::AxiAddrW - 6;
  localparam int unsigned ByteOffW = 6;

  // a strip row holds at most 4 col_count elements of 8 bytes
  localparam int unsigned ElemCountW = irz_pkg::AccAddrW + 3;
  localparam int unsigned RowBytesW = ElemCountW + 3;
  localparam int unsigned RowBeatsW = RowBytesW - ByteOffW + 2;

  // element row of one breq, to its read channel
  typedef struct packed {
    logic [BeatAddrW-1:0] beat;
    logic [RowBeatsW-1:0] beats;
  } irz_spmm_gather_row_t;

  // breq as the assembler sees it
  typedef struct packed {
    logic [NumRows-1:0]               kmask;
    logic [irz_pkg::BlkDimW-1:0]      col_first;
    logic [irz_pkg::AccAddrW:0]       col_count;
    logic [NumRows-1:0][ByteOffW-1:0] offset;
    logic [NumRows-1:0]               final_two;
  } irz_spmm_gather_plan_t;

endpackage
