package spmv_tb_pkg;

  import irz_pkg::*;

  // byte-addressed memory image kept as 64-byte beats
  axi_data_t mem[longint unsigned];
  longint unsigned tb_cycle = 0;
  int unsigned tb_lat_min = 20;
  int unsigned tb_lat_max = 60;
  int unsigned tb_req_stall = 10;
  int unsigned tb_rsp_stall = 10;
  int unsigned tb_wr_stall = 10;
  int unsigned tb_array_stall = 10;

  function automatic axi_data_t mem_read(axi_addr_t addr);
    longint unsigned key;
    key = longint'(addr >> 6);
    return mem.exists(key) ? mem[key] : '0;
  endfunction

  function automatic void mem_write(axi_addr_t addr, axi_data_t data, axi_strb_t strb);
    longint unsigned key;
    axi_data_t old;
    key = longint'(addr >> 6);
    old = mem.exists(key) ? mem[key] : '0;
    for (int b = 0; b < 64; b++) begin
      if (strb[b]) begin
        old[8*b+:8] = data[8*b+:8];
      end
    end
    mem[key] = old;
  endfunction

  function automatic logic [7:0] mem_byte(axi_addr_t addr);
    axi_data_t beat;
    beat = mem_read(addr);
    return beat[8*addr[5:0]+:8];
  endfunction

  function automatic void mem_put_byte(axi_addr_t addr, logic [7:0] value);
    axi_data_t data;
    data = '0;
    data[8*addr[5:0]+:8] = value;
    mem_write({addr[63:6], 6'd0}, data, axi_strb_t'(1) << addr[5:0]);
  endfunction

  function automatic void mem_put(axi_addr_t addr, logic [63:0] value, int unsigned bytes);
    for (int b = 0; b < bytes; b++) begin
      mem_put_byte(addr + b, value[8*b+:8]);
    end
  endfunction

  function automatic logic [63:0] mem_get(axi_addr_t addr, int unsigned bytes);
    logic [63:0] value;
    value = '0;
    for (int b = 0; b < bytes; b++) begin
      value[8*b+:8] = mem_byte(addr + b);
    end
    return value;
  endfunction

  function automatic int unsigned rand_range(int unsigned lo, int unsigned hi);
    return (hi <= lo) ? lo : lo + ($urandom % (hi - lo + 1));
  endfunction

  // element encodings of small integers, exact in every type
  function automatic logic [63:0] encode_in(irz_dtype_e t, int value);
    shortreal f;
    case (t)
      TypeFp64: return $realtobits(real'(value));
      TypeFp32: begin
        f = shortreal'(value);
        return 64'($shortrealtobits(f));
      end
      TypeBf16: begin
        f = shortreal'(value);
        return 64'($shortrealtobits(f) >> 16);
      end
      default:  return 64'(8'(value));
    endcase
  endfunction

  function automatic real decode_in(irz_dtype_e t, logic [63:0] bits);
    case (t)
      TypeFp64: return $bitstoreal(bits);
      TypeFp32: return real'($bitstoshortreal(bits[31:0]));
      TypeBf16: return real'($bitstoshortreal({bits[15:0], 16'd0}));
      default:  return real'($signed(bits[7:0]));
    endcase
  endfunction

  function automatic logic [63:0] encode_out(irz_dtype_e t, real value);
    shortreal f;
    if (t == TypeFp64) begin
      return $realtobits(value);
    end
    f = shortreal'(value);
    return 64'($shortrealtobits(f));
  endfunction

  function automatic real decode_out(irz_dtype_e t, logic [63:0] bits);
    if (t == TypeFp64) begin
      return $bitstoreal(bits);
    end
    return real'($bitstoshortreal(bits[31:0]));
  endfunction

endpackage
