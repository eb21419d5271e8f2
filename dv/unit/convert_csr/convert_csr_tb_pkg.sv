package convert_csr_tb_pkg;

  import irz_pkg::*;

  // source image as 64-byte beats, and the bytes the unit wrote
  axi_data_t mem[longint unsigned];
  logic [7:0] written[longint unsigned];

  longint unsigned tb_cycle = 0;
  int unsigned tb_errors = 0;
  int unsigned tb_lat_min = 10;
  int unsigned tb_lat_max = 40;
  int unsigned tb_req_stall = 10;
  int unsigned tb_rsp_stall = 10;
  int unsigned tb_wr_stall = 10;
  int unsigned tb_max_bursts = 192;

  // source arrays the unit may read, as [first, last] byte ranges
  longint unsigned read_first[3];
  longint unsigned read_last[3];

  // a burst that covers this beat answers with an error
  bit err_armed = 1'b0;
  longint unsigned err_beat = 0;
  bit err_sent = 1'b0;

  function automatic void fail(string text);
    $display("ERROR (cycle %0d): %s", tb_cycle, text);
    tb_errors++;
  endfunction

  function automatic axi_data_t mem_read(axi_addr_t addr);
    longint unsigned key;
    key = longint'(addr >> 6);
    return mem.exists(key) ? mem[key] : '0;
  endfunction

  function automatic void mem_put_byte(axi_addr_t addr, logic [7:0] value);
    longint unsigned key;
    axi_data_t beat;
    key = longint'(addr >> 6);
    beat = mem.exists(key) ? mem[key] : '0;
    beat[8*addr[5:0]+:8] = value;
    mem[key] = beat;
  endfunction

  function automatic void mem_put(axi_addr_t addr, logic [63:0] value, int unsigned bytes);
    for (int unsigned b = 0; b < bytes; b++) mem_put_byte(addr + b, value[8*b+:8]);
  endfunction

  function automatic logic [63:0] mem_get(axi_addr_t addr, int unsigned bytes);
    logic [63:0] value;
    axi_data_t beat;
    value = '0;
    for (int unsigned b = 0; b < bytes; b++) begin
      beat = mem_read(addr + b);
      value[8*b+:8] = beat[8*((addr+b)%64)+:8];
    end
    return value;
  endfunction

  function automatic logic [63:0] out_get(longint unsigned addr, int unsigned bytes,
                                          output bit missing);
    logic [63:0] value;
    value   = '0;
    missing = 1'b0;
    for (int unsigned b = 0; b < bytes; b++) begin
      if (!written.exists(addr + b)) missing = 1'b1;
      else value[8*b+:8] = written[addr+b];
    end
    return value;
  endfunction

  function automatic bit beat_readable(longint unsigned beat_addr);
    for (int unsigned a = 0; a < 3; a++) begin
      if (read_last[a] >= read_first[a] && beat_addr + 63 >= read_first[a] &&
          beat_addr <= read_last[a]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int unsigned rand_range(int unsigned lo, int unsigned hi);
    return (hi <= lo) ? lo : lo + ($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic int unsigned elem_bytes(irz_dtype_e t);
    case (t)
      TypeFp64: return 8;
      TypeFp32: return 4;
      TypeBf16: return 2;
      default:  return 1;
    endcase
  endfunction

  // zero as the specification defines it: either sign for floating point
  function automatic bit is_zero(irz_dtype_e t, logic [63:0] value);
    case (t)
      TypeFp64: return value[62:0] == '0;
      TypeFp32: return value[30:0] == '0;
      TypeBf16: return value[14:0] == '0;
      default:  return value[7:0] == '0;
    endcase
  endfunction

  // element value: zeros of both signs, NaNs and random patterns
  function automatic logic [63:0] draw_elem(irz_dtype_e t, int unsigned zero_percent);
    logic [63:0] value;
    int unsigned bytes;
    bytes = elem_bytes(t);
    value = {$urandom, $urandom};
    if (chance(zero_percent)) begin
      value = '0;
      if (chance(50) && t != TypeInt8) value[8*bytes-1] = 1'b1;
    end else if (chance(3)) begin
      case (t)
        TypeFp64: value = 64'h7FF0_0000_0000_0001;
        TypeFp32: value = 64'hFFC0_0001;
        TypeBf16: value = 64'h7FC1;
        default:  value = 64'h80;
      endcase
    end
    if (bytes < 8) value &= (64'd1 << (8 * bytes)) - 1;
    return value;
  endfunction

endpackage
