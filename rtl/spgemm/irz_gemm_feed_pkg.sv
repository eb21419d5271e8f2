package irz_gemm_feed_pkg;

  import irz_pkg::*;

  // beat index from the start of A's values array
  localparam int unsigned BeatIdxW = BlkIdxW + 2;
  localparam int unsigned PosEndW = BlkIdxW + 1;
  localparam int unsigned MemberCountW = GroupSlotW + 1;

  typedef enum logic [1:0] {
    InfoWinStart = 2'd0,
    InfoGroup    = 2'd1,
    InfoWinEnd   = 2'd2
  } info_e;

  // window and k-group stream from the member side to the job side
  typedef struct packed {
    info_e                   kind;
    irz_gemm_win_t           win;
    logic [GroupSlots-1:0]   members;
    logic [MemberCountW-1:0] count;
    logic                    group_buf;
  } info_t;

  // one group slot load, or the end of a window's loads
  typedef struct packed {
    logic                  win_end;
    logic                  half;
    logic                  fifo;
    logic [BeatIdxW-1:0]   first_beat;
    logic                  two_beats;
    logic [1:0]            sub;
    logic [GroupSlotW-1:0] slot;
    logic                  group_buf;
    logic                  last;
    logic [3:0]            rmask;
    logic [BlkRowTagW-1:0] row;
  } member_t;

  // k-group number, so a job can wait for its group buffer to be committed
  localparam int unsigned GroupSeqW = 6;

  typedef struct packed {
    irz_bjob_t            job;
    logic [GroupSeqW-1:0] seq;
  } queued_job_t;

  // beat of a block position, rounded down or up, for 16 << shift bytes per block
  function automatic logic [BeatIdxW-1:0] beat_floor(logic [PosEndW-1:0] pos, logic [2:0] shift);
    logic [BeatIdxW+1:0] scaled;
    scaled = (BeatIdxW + 2)'(pos) << shift;
    return BeatIdxW'(scaled >> 2);
  endfunction

  function automatic logic [BeatIdxW-1:0] beat_ceil(logic [PosEndW-1:0] pos, logic [2:0] shift);
    logic [BeatIdxW+1:0] scaled;
    scaled = ((BeatIdxW + 2)'(pos) << shift) + (BeatIdxW + 2)'(3);
    return BeatIdxW'(scaled >> 2);
  endfunction

  // lanes 0 .. rem - 1 of an edge block
  function automatic logic [3:0] edge_mask(logic [1:0] rem);
    return 4'((5'd1 << rem) - 5'd1);
  endfunction

endpackage
