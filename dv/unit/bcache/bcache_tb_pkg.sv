package bcache_tb_pkg;

  import irz_pkg::*;

  longint unsigned tb_cycle;

  typedef struct {
    logic [BlkDimW-1:0] k;
    logic [3:0]         kmask;
    longint unsigned    b_first;
    longint unsigned    b_count;
  } kgroup_t;

  function automatic logic [63:0] mix(logic [63:0] x);
    logic [63:0] z;
    z = x + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  // memory contents are a function of the address
  function automatic axi_data_t beat_of(axi_addr_t addr);
    axi_data_t d;
    for (int w = 0; w < AxiDataW / 64; w++) begin
      d[w*64+:64] = mix({addr[63:6], 6'b0} ^ (64'(w) << 58));
    end
    return d;
  endfunction

  // raw B block at byte address addr, element 0 in the low bits
  function automatic logic [RawBlockW-1:0] block_of(axi_addr_t addr, int unsigned bytes);
    logic [RawBlockW-1:0] b;
    axi_data_t beat;
    b = '0;
    if (bytes == 128) begin
      b[511:0] = beat_of(addr);
      b[1023:512] = beat_of(addr + 64);
    end else begin
      beat = beat_of(addr);
      for (int i = 0; i < int'(bytes) * 8; i++) begin
        b[i] = beat[int'(addr[5:0])*8+i];
      end
    end
    return b;
  endfunction

  // next-use reference, replaying the line checks of a k-group sequence on a set-associative
  // directory where the lines of the last `pinned` checks cannot be replaced
  function automatic longint unsigned reference_fills(
      kgroup_t seq[$], int unsigned block_bytes, longint unsigned base_low, int unsigned sets,
      int unsigned ways, int unsigned ahead, int unsigned pinned, bit next_use, int unsigned key_w);
    longint unsigned tag   []  [];
    longint unsigned key   []  [];
    longint unsigned stamp []  [];
    bit              valid []  [];
    longint unsigned recent[$];
    longint unsigned fills;
    longint unsigned now;
    tag   = new[sets];
    key   = new[sets];
    stamp = new[sets];
    valid = new[sets];
    for (int s = 0; s < sets; s++) begin
      tag[s]   = new[ways];
      key[s]   = new[ways];
      stamp[s] = new[ways];
      valid[s] = new[ways];
      for (int w = 0; w < ways; w++) valid[s][w] = 0;
    end
    fills = 0;
    now   = 0;
    for (int g = 0; g < seq.size(); g++) begin
      longint unsigned first_line;
      longint unsigned last_line;
      longint unsigned k_key;
      first_line = (base_low + seq[g].b_first * block_bytes) >> 8;
      last_line = (base_low + (seq[g].b_first + seq[g].b_count) * block_bytes - 1) >> 8;
      k_key = seq[g].k & ((64'd1 << key_w) - 1);
      for (longint unsigned line = first_line; line <= last_line; line++) begin
        int unsigned s;
        longint unsigned t;
        int hit;
        int victim;
        s   = int'(line % sets);
        t   = line / sets;
        hit = -1;
        for (int w = 0; w < ways; w++) begin
          if (valid[s][w] && tag[s][w] == t) hit = w;
        end
        now++;
        if (hit < 0) begin
          int best_dist;
          longint unsigned best_stamp;
          victim = -1;
          for (int w = 0; w < ways; w++) begin
            if (!valid[s][w] && victim < 0) victim = w;
          end
          if (victim < 0) begin
            best_dist  = -1;
            best_stamp = 0;
            for (int w = 0; w < ways; w++) begin
              int d;
              bit is_pinned;
              is_pinned = 0;
              foreach (recent[i]) begin
                if (recent[i] == tag[s][w] * sets + s) is_pinned = 1;
              end
              if (is_pinned) continue;
              d = int'(ahead);
              if (next_use) begin
                for (int q = 0; q < int'(ahead) && g + q < seq.size(); q++) begin
                  if ((seq[g+q].k & ((64'd1 << key_w) - 1)) == key[s][w]) begin
                    d = q;
                    break;
                  end
                end
              end
              if (d > best_dist || (d == best_dist && stamp[s][w] < best_stamp)) begin
                best_dist = d;
                best_stamp = stamp[s][w];
                victim = w;
              end
            end
          end
          if (victim < 0) begin
            victim = 0;
          end
          fills++;
          valid[s][victim] = 1;
          tag[s][victim] = t;
          hit = victim;
        end
        key[s][hit]   = k_key;
        stamp[s][hit] = now;
        recent.push_back(line);
        if (recent.size() > pinned) void'(recent.pop_front());
      end
    end
    return fills;
  endfunction

endpackage
