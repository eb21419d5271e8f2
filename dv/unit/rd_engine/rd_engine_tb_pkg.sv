package rd_engine_tb_pkg;

  import irz_pkg::*;

  // test knobs, set once from plusargs
  int unsigned tb_latency = 300;
  int unsigned tb_jitter = 100;
  int unsigned tb_ar_stall = 0;
  int unsigned tb_r_gap = 0;
  bit tb_interleave = 1'b1;
  int unsigned tb_err_permille = 0;
  longint unsigned tb_err_salt = 0;
  longint unsigned tb_cycle;
  bit tb_trace;

  typedef struct packed {
    logic       hit;
    int         beat;
    logic [1:0] resp;
  } err_t;

  function automatic logic [63:0] mix(logic [63:0] x);
    logic [63:0] z;
    z = x + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  // every beat carries its own address, so any beat is checkable on its own
  function automatic axi_data_t data_of(axi_addr_t addr);
    axi_data_t d;
    for (int w = 0; w < AxiDataW / 64; w++) begin
      d[w*64+:64] = mix(addr ^ (64'(w) << 58));
    end
    d[63:0] = addr;
    return d;
  endfunction

  // error pattern is a function of the burst, so the client knows it without the memory
  function automatic err_t burst_error(axi_addr_t addr, int unsigned len);
    err_t e;
    logic [63:0] h;
    h = mix(addr ^ tb_err_salt);
    e.hit = (h[15:0] % 1000) < tb_err_permille;
    e.beat = int'(h[31:16] % (len + 1));
    e.resp = h[40] ? AxiRespSlverr : AxiRespDecerr;
    return e;
  endfunction

endpackage
