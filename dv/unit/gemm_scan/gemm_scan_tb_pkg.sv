package gemm_scan_tb_pkg;

  // sparse word memory shared by the read channel models
  int unsigned mem_words[longint unsigned];

  function automatic int unsigned mem_read32(longint unsigned addr);
    longint unsigned key;
    key = addr >> 2;
    return mem_words.exists(key) ? mem_words[key] : 32'hdead_beef;
  endfunction

  function automatic void mem_write32(longint unsigned addr, int unsigned value);
    mem_words[addr>>2] = value;
  endfunction

  function automatic void mem_write64(longint unsigned addr, longint unsigned value);
    mem_words[addr>>2] = value[31:0];
    mem_words[(addr>>2)+1] = value[63:32];
  endfunction

endpackage
