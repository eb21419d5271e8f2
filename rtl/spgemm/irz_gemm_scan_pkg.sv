package irz_gemm_scan_pkg;

  import irz_pkg::*;

  // b row table
  localparam int unsigned SlotW = 9;
  localparam int unsigned TableSlots = 1 << SlotW;
  localparam int unsigned TagW = BlkDimW - SlotW;
  localparam int unsigned FillDepth = 64;

  // lookahead between the index requests and the walk
  localparam int unsigned AheadIndices = 1024;
  localparam int unsigned AheadW = $clog2(AheadIndices + 1);
  localparam int unsigned RowInfoDepth = 128;
  localparam int unsigned SegDepth = 256;

  // panel column bounds carry one extra bit so that col_base + H cannot wrap
  localparam int unsigned PanelColW = BlkDimW + 1;

  typedef logic [BlkDimW-1:0] col_t;
  typedef logic [BlkIdxW-1:0] pos_t;
  typedef logic [SlotW-1:0] slot_t;

  typedef struct packed {
    pos_t b_first;
    pos_t b_count;
    col_t first_col;
    col_t last_col;
  } brow_t;

  typedef struct packed {
    col_t k;
    logic miss;
  } lookup_t;

  // b fetch records of misses in flight
  localparam int unsigned RecordDepth = 32;
  localparam int unsigned BeatAddrW = AxiAddrW - 6;
  localparam int unsigned WordPosW = $clog2(BeatBytes / 4);

  typedef logic [BeatAddrW-1:0] beat_addr_t;

  // blocks of one missed row
  typedef struct packed {
    pos_t b_first;
    pos_t b_count;
    pos_t b_last;
  } crec_t;

  // index read of one missed row
  typedef struct packed {
    pos_t                b_first;
    pos_t                b_count;
    logic [1:0]          new_beats;
    logic [WordPosW-1:0] first_word;
    logic [WordPosW-1:0] last_word;
    logic                first_in_older;
  } ctag_t;

  // index read of up to one granule
  typedef struct packed {
    axi_addr_t            addr;
    logic [1:0]           len;
    logic [IdxPosW-1:0]   first_pos;
    logic [IdxCountW-1:0] count;
  } idx_req_t;

  typedef struct packed {
    logic [IdxPerBeat-1:0][31:0] index;
    logic [IdxPosW-1:0]          first_pos;
    logic [IdxPosW-1:0]          last_pos;
    axi_addr_t                   addr;
  } idx_beat_t;

  typedef enum logic [1:0] {
    SegRow      = 2'd0,
    SegWinStart = 2'd1,
    SegReplay   = 2'd2,
    SegWinEnd   = 2'd3
  } seg_kind_e;

  // row segments carry row, first and count, window segments the window and its A range
  typedef struct packed {
    seg_kind_e          kind;
    logic               final_window;
    logic [BlkDimW-1:0] row;
    pos_t               first;
    pos_t               count;
    irz_gemm_win_t      win;
  } seg_t;

  typedef struct packed {
    logic [BlkDimW-1:0] row;
    pos_t               first;
    pos_t               count;
    logic               has_ext;
    col_t               min_col;
    col_t               max_col;
  } row_sum_t;

  typedef struct packed {
    logic                panel;
    logic [BlkDimW-1:0]  row0;
    logic [WinRowsW-1:0] rows;
    logic [WinLogW-1:0]  wlog;
    col_t                col_base;
    col_t                max_col;
    pos_t                a_first;
    pos_t                a_count;
  } decision_t;

  function automatic logic [WinLogW-1:0] win_log(logic [WinRowsW-1:0] rows);
    logic [WinLogW-1:0] result;
    result = '0;
    for (int i = 0; i < 6; i++) begin
      if (32'(rows) > (32'd1 << i)) begin
        result = WinLogW'(i + 1);
      end
    end
    return result;
  endfunction

  function automatic col_t floor8(col_t col);
    return col & ~col_t'(7);
  endfunction

endpackage
