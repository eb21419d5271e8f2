package irz_tb_pkg;

  import irz_pkg::*;

  localparam int unsigned Queues = 16;
  localparam int unsigned RdIdCount = 1 << AxiIdW;
  localparam int unsigned Forever = 32'hFFFF_FFFF;

  typedef logic [AxiAddrW-1:0] addr_t;
  typedef logic [AxiDataW-1:0] beat_t;
  typedef logic [RecordBits-1:0] record_bits_t;

  // run identity

  string case_dir = "";
  string case_name = "none";
  int unsigned seed = 1;
  longint unsigned cycle;
  string current_action = "start";

  // memory model settings

  int unsigned rd_latency = 300;
  int unsigned rd_jitter = 100;
  int unsigned rd_stall = 10;
  int unsigned rd_interleave = 1;
  int unsigned wr_latency = 40;
  int unsigned wr_jitter = 40;
  int unsigned wr_stall = 10;
  longint unsigned completion_bound = 4096;
  longint unsigned completion_gap_max;

  // shared sparse memory of 64-byte beats

  beat_t memory[addr_t];

  // error injection by beat address

  int unsigned rd_err_count[addr_t];
  logic [1:0] rd_err_resp[addr_t];
  int unsigned wr_err_count[addr_t];

  // data requests at the ports, records excluded, the most read IDs held at once per port and the
  // shortest cycles from an RLAST to the next AR of its ID

  longint unsigned rd_requests[4];
  longint unsigned wr_requests[2];
  int unsigned rd_ids_peak[4];
  longint unsigned rd_reuse_gap_min[4] = '{default: Forever};

  function automatic longint unsigned data_requests();
    return rd_requests[0] + rd_requests[1] + rd_requests[2] + rd_requests[3] + wr_requests[0] +
        wr_requests[1];
  endfunction

  // completion rings as programmed by the host

  addr_t ring_base[Queues];
  int unsigned ring_size[Queues];
  bit record_error_seen[addr_t];
  longint unsigned record_b_cycle[addr_t];

  // events that a script can wait for: the last R or W handshake of a watched beat, the last R
  // beat with an error response, the last record AW of each queue and the first data AW of each
  // write port since it was armed
  longint unsigned rd_watch[addr_t];
  longint unsigned wr_watch[addr_t];
  longint unsigned rd_error_cycle;
  longint unsigned record_aw_cycle[Queues];
  longint unsigned record_w_cycle[addr_t];
  longint unsigned wr_aw_watch[2];

  // a hold of AWREADY and WREADY on a write port, armed by the script with its length and started
  // by the port's next data AW handshake, and the cycle in which the running hold ends
  int unsigned wr_hold_armed[2];
  longint unsigned wr_hold_end[2];

  function automatic addr_t beat_of(addr_t addr);
    return addr & ~(addr_t'(BeatBytes) - addr_t'(1));
  endfunction

  task automatic fail(string msg);
    $display("FAIL case=%s seed=%0d cycle=%0d action=\"%s\"", case_name, seed, cycle,
             current_action);
    $display("  %s", msg);
    $fatal(1, "case %s failed", case_name);
  endtask

  function automatic beat_t mem_read(addr_t addr);
    addr_t key = beat_of(addr);
    if (memory.exists(key)) return memory[key];
    return '0;
  endfunction

  function automatic void mem_write(addr_t addr, beat_t data, axi_strb_t strb);
    addr_t key = beat_of(addr);
    beat_t old = mem_read(key);
    for (int b = 0; b < int'(AxiStrbW); b++) begin
      if (strb[b]) old[8*b+:8] = data[8*b+:8];
    end
    memory[key] = old;
  endfunction

  // returns the response for one read beat and uses up one injected error
  function automatic logic [1:0] rd_response(addr_t addr);
    addr_t key = beat_of(addr);
    if (!rd_err_count.exists(key) || rd_err_count[key] == 0) return AxiRespOkay;
    if (rd_err_count[key] != Forever) rd_err_count[key]--;
    return rd_err_resp[key];
  endfunction

  function automatic logic [1:0] wr_response(addr_t addr, int unsigned beats);
    logic [1:0] resp = AxiRespOkay;
    for (int unsigned i = 0; i < beats; i++) begin
      addr_t key = beat_of(addr) + addr_t'(64 * i);
      if (wr_err_count.exists(key) && wr_err_count[key] != 0) begin
        if (wr_err_count[key] != Forever) wr_err_count[key]--;
        resp = AxiRespSlverr;
      end
    end
    return resp;
  endfunction

  function automatic bit is_record_addr(addr_t addr);
    for (int q = 0; q < int'(Queues); q++) begin
      if (ring_size[q] != 0 && addr >= beat_of(
              ring_base[q]
          ) && addr < ring_base[q] + addr_t'(RecordBytes * ring_size[q]))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int record_queue(addr_t addr);
    for (int q = 0; q < int'(Queues); q++) begin
      if (ring_size[q] != 0 && addr >= beat_of(
              ring_base[q]
          ) && addr < ring_base[q] + addr_t'(RecordBytes * ring_size[q]))
        return q;
    end
    return -1;
  endfunction

  // text helpers

  function automatic void split(string line, ref string tokens[$]);
    int start = -1;
    tokens.delete();
    for (int i = 0; i < line.len(); i++) begin
      byte c = line.getc(i);
      bit  space = c == " " || c == "\t" || c == "\n" || c == "\r";
      if (start < 0) begin
        if (space) continue;
        if (c == "#" && tokens.size() == 0) return;
        start = i;
      end else if (space) begin
        tokens.push_back(line.substr(start, i - 1));
        start = -1;
      end
    end
    if (start >= 0) tokens.push_back(line.substr(start, line.len() - 1));
  endfunction

  // digits are placed from the right, so a long number keeps its low AxiDataW bits
  function automatic logic [AxiDataW-1:0] hex(string text);
    logic [AxiDataW-1:0] value = '0;
    int unsigned position = 0;
    for (int i = text.len() - 1; i >= 0; i--) begin
      byte c = text.getc(i);
      logic [3:0] digit;
      if (c >= "0" && c <= "9") digit = 4'(c - 8'("0"));
      else if (c >= "a" && c <= "f") digit = 4'(c - 8'("a") + 8'd10);
      else if (c >= "A" && c <= "F") digit = 4'(c - 8'("A") + 8'd10);
      else if (c == "_") continue;
      else begin
        $display("FAIL case=%s seed=%0d bad hex number \"%s\"", case_name, seed, text);
        $fatal(1, "bad case file");
      end
      if (position < AxiDataW / 4) value[4*position+:4] = digit;
      position++;
    end
    return value;
  endfunction

  // queue fields are hex, but other actions carry names in the same position
  function automatic bit is_hex(string text);
    if (text.len() == 0) return 1'b0;
    for (int i = 0; i < text.len(); i++) begin
      byte c = text[i];
      if (!((c >= "0" && c <= "9") || (c >= "a" && c <= "f") || (c >= "A" && c <= "F"))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic int unsigned dec(string text);
    return int'(text.atoi());
  endfunction

  function automatic bit read_lines(string path, ref string lines[$]);
    int fd;
    string line;
    lines.delete();
    fd = $fopen(path, "r");
    if (fd == 0) return 1'b0;
    while ($fgets(line, fd) != 0) lines.push_back(line);
    $fclose(fd);
    return 1'b1;
  endfunction

  // xorshift generator, one per model instance so that runs repeat from the seed
  class rng_t;
    logic [63:0] state;

    function new(int unsigned stream);
      // models are built at time 0, possibly before the host has read its plusargs
      void'($value$plusargs("seed=%d", seed));
      state = {32'(seed), 32'(stream)} ^ 64'h9E37_79B9_7F4A_7C15;
      state = state * 64'hBF58_476D_1CE4_E5B9;
      if (state == 0) state = 64'd1;
      for (int i = 0; i < 4; i++) void'(next());
    endfunction

    function logic [63:0] next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state;
    endfunction

    function int unsigned below(int unsigned limit);
      if (limit == 0) return 0;
      return int'(next() % 64'(limit));
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass

endpackage
