package gemm_feed_tb_pkg;

  import irz_pkg::*;

  // one expected product job of a unit; empty jobs compare only buffer, members and group_done
  typedef struct {
    irz_bjob_t job;
    bit        empty;
  } exp_job_t;

  typedef struct {
    irz_gemm_win_t win;
    bit [BlkIdxW-1:0] first;
    bit [BlkIdxW-1:0] count;
    longint unsigned products;
  } win_rec_t;

  // test knobs
  int unsigned tb_gap;
  int unsigned tb_latency;
  int unsigned tb_jitter;
  bit tb_trace;

  function automatic bit [7:0] mem_byte(longint unsigned addr);
    longint unsigned x;
    x = addr * 64'h9E37_79B9_7F4A_7C15;
    return 8'(x >> 40) ^ 8'(addr);
  endfunction

  function automatic bit [AxiDataW-1:0] mem_beat(longint unsigned addr);
    bit [AxiDataW-1:0] beat;
    for (int unsigned i = 0; i < BeatBytes; i++) begin
      beat[i*8+:8] = mem_byte(addr + i);
    end
    return beat;
  endfunction

  function automatic bit [RawBlockW-1:0] a_block(longint unsigned base, longint unsigned pos,
                                                 int unsigned bytes);
    bit [RawBlockW-1:0] block;
    block = '0;
    for (int unsigned i = 0; i < bytes; i++) begin
      block[i*8+:8] = mem_byte(base + pos * bytes + i);
    end
    return block;
  endfunction

  function automatic bit [3:0] lane_mask(longint unsigned blk, longint unsigned dim);
    bit [3:0] mask;
    for (int unsigned i = 0; i < 4; i++) begin
      mask[i] = (4 * blk + i) < dim;
    end
    return mask;
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

endpackage
