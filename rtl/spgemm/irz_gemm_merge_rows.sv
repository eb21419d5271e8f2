module irz_gemm_merge_rows #(
    localparam int unsigned Rows = 2 ** irz_pkg::BlkRowTagW,
    localparam int unsigned EntryAddrW = $clog2(irz_pkg::MergeEntries),
    localparam int unsigned EntryCountW = EntryAddrW + 1,
    localparam int unsigned BufAddrW = EntryAddrW + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic wr_valid_i,
    input logic [BufAddrW-1:0] wr_addr_i,
    input logic [irz_pkg::BlkDimW-1:0] wr_k_i,
    input logic [1:0][Rows-1:0][EntryCountW-1:0] row_end_i,
    input logic half_i,
    input logic merge_i,
    input logic open_window_i,
    input logic next_ready_i,
    input logic fill_active_i,
    input logic fill_half_i,
    input logic fill_seen_i,
    input logic [irz_pkg::BlkRowTagW-1:0] fill_row_i,
    output logic rows_done_o,
    output logic ahead_any_o,
    output logic group_valid_o,
    input logic group_ready_i,
    output logic [irz_pkg::BlkDimW-1:0] group_k_o,
    output logic [Rows-1:0] group_mask_o,
    output logic [Rows-1:0][EntryAddrW-1:0] group_addr_o
);

  import irz_pkg::*;

  localparam int unsigned RowW = BlkRowTagW;
  localparam int unsigned BufEntries = 2 * MergeEntries;
  localparam int unsigned KeyRamW = 64;
  localparam int unsigned Level1 = Rows / 4;
  localparam int unsigned Level2 = Rows / 16;

  typedef struct packed {
    logic [KeyRamW-BlkDimW-1:0] pad;
    logic [BlkDimW-1:0]         k;
  } key_word_t;

  typedef struct packed {
    logic [BlkDimW-1:0]    k;
    logic [EntryAddrW-1:0] addr;
  } head_t;

  typedef struct packed {
    logic               valid;
    logic [BlkDimW-1:0] k;
  } cand_t;

  function automatic cand_t min_cand(cand_t a, cand_t b);
    if (!b.valid) return a;
    if (!a.valid) return b;
    return (b.k < a.k) ? b : a;
  endfunction

  // row queues
  head_t     [      Rows-1:0]                  head_q;
  head_t     [      Rows-1:0]                  next_q;
  head_t                                       fill_entry;
  logic      [      Rows-1:0]                  head_valid_q;
  logic      [      Rows-1:0]                  next_valid_q;
  logic      [      Rows-1:0]                  ahead_q;
  logic      [      Rows-1:0]                  row_half_q;
  logic      [      Rows-1:0][EntryCountW-1:0] rd_ptr_q;
  logic      [      Rows-1:0][EntryCountW-1:0] end_ptr_q;
  logic      [      Rows-1:0]                  more;
  logic      [      Rows-1:0]                  filling;
  logic      [      Rows-1:0]                  urgent;
  logic      [      Rows-1:0]                  topup;
  logic      [      Rows-1:0]                  exhausted;
  logic      [      Rows-1:0]                  settled;
  logic      [      Rows-1:0]                  current;
  logic      [      Rows-1:0]                  ahead_load;
  logic      [      Rows-1:0]                  row_ready;
  logic                                        refill;
  logic      [      RowW-1:0]                  refill_row;
  logic                                        fill_valid_q;
  logic      [      RowW-1:0]                  fill_row_q;
  logic      [EntryAddrW-1:0]                  fill_addr_q;
  /* verilator lint_off UNUSEDSIGNAL */
  key_word_t                                   key_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  // selection pipeline
  logic                                        sel_start;
  logic                                        s1_valid_q;
  cand_t     [      Rows-1:0]                  head_cand;
  cand_t     [    Level1-1:0]                  s1_q;
  logic                                        s2_valid_q;
  cand_t     [    Level2-1:0]                  s2_q;
  cand_t                                       s3_min;
  logic      [      Rows-1:0]                  pop_mask;

  // keys of both windows
  irz_ram_1r1w #(
      .Width(KeyRamW),
      .Depth(BufEntries)
  ) u_key_ram (
      .clk_i  (clk_i),
      .we_i   (wr_valid_i),
      .waddr_i(wr_addr_i),
      .wdata_i(key_word_t'{pad: '0, k: wr_k_i}),
      .re_i   (refill),
      .raddr_i({row_half_q[refill_row], rd_ptr_q[refill_row][EntryAddrW-1:0]}),
      .rdata_o(key_rdata)
  );

  assign rows_done_o = (&(ahead_q | exhausted)) && !s1_valid_q && !s2_valid_q;
  assign ahead_any_o = ahead_q != '0;

  // row status, ahead rows hold the next window
  always_comb begin
    for (int r = 0; r < Rows; r++) begin
      more[r] = (rd_ptr_q[r] != end_ptr_q[r]);
      filling[r] = fill_valid_q && (fill_row_q == RowW'(r));
      urgent[r] = more[r] && !head_valid_q[r] && !filling[r];
      topup[r] = more[r] && (head_valid_q[r] ^ filling[r]) && !next_valid_q[r];
      exhausted[r] = !ahead_q[r] && !more[r] && !head_valid_q[r] && !filling[r];
      settled[r] = ahead_q[r] || head_valid_q[r] || exhausted[r];
      current[r] = head_valid_q[r] && !ahead_q[r];
      row_ready[r] = next_ready_i || (fill_active_i && (fill_half_i != half_i) && fill_seen_i &&
          (RowW'(r) < fill_row_i));
      ahead_load[r] = merge_i && exhausted[r] && row_ready[r] && !flush_i;
    end
  end

  // refill pick, empty rows of the current window first
  always_comb begin
    refill_row = '0;
    for (int r = Rows - 1; r >= 0; r--) begin
      if (topup[r] && ahead_q[r]) begin
        refill_row = RowW'(r);
      end
    end
    for (int r = Rows - 1; r >= 0; r--) begin
      if (urgent[r] && ahead_q[r]) begin
        refill_row = RowW'(r);
      end
    end
    for (int r = Rows - 1; r >= 0; r--) begin
      if (topup[r] && !ahead_q[r]) begin
        refill_row = RowW'(r);
      end
    end
    for (int r = Rows - 1; r >= 0; r--) begin
      if (urgent[r] && !ahead_q[r]) begin
        refill_row = RowW'(r);
      end
    end
  end

  assign refill = ((urgent | topup) != '0) && !flush_i;
  assign fill_entry = '{k: key_rdata.k, addr: fill_addr_q};

  always_ff @(posedge clk_i) begin
    if (refill) begin
      fill_row_q  <= refill_row;
      fill_addr_q <= rd_ptr_q[refill_row][EntryAddrW-1:0];
    end
  end

  // min tree, two levels per stage
  assign sel_start = merge_i && !s1_valid_q && !s2_valid_q && (&settled) && (current != '0) &&
      group_ready_i;

  always_comb begin
    for (int r = 0; r < Rows; r++) begin
      head_cand[r].valid = current[r];
      head_cand[r].k = head_q[r].k;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int g = 0; g < Level1; g++) begin
      s1_q[g] <= min_cand(min_cand(head_cand[4*g], head_cand[4*g+1]),
                          min_cand(head_cand[4*g+2], head_cand[4*g+3]));
    end
    for (int g = 0; g < Level2; g++) begin
      s2_q[g] <= min_cand(min_cand(s1_q[4*g], s1_q[4*g+1]), min_cand(s1_q[4*g+2], s1_q[4*g+3]));
    end
  end

  // last fold and member mask
  always_comb begin
    s3_min = min_cand(s2_q[0], s2_q[1]);
    for (int r = 0; r < Rows; r++) begin
      pop_mask[r] = s2_valid_q && s3_min.valid && current[r] && (head_q[r].k == s3_min.k);
    end
  end

  assign group_valid_o = s2_valid_q;
  assign group_k_o = s3_min.k;
  assign group_mask_o = pop_mask;

  always_comb begin
    for (int r = 0; r < Rows; r++) begin
      group_addr_o[r] = head_q[r].addr;
    end
  end

  // row queue update
  always_ff @(posedge clk_i) begin
    for (int r = 0; r < Rows; r++) begin
      if (pop_mask[r]) begin
        head_q[r] <= filling[r] && !next_valid_q[r] ? fill_entry : next_q[r];
        next_q[r] <= fill_entry;
      end else if (filling[r]) begin
        if (head_valid_q[r]) begin
          next_q[r] <= fill_entry;
        end else begin
          head_q[r] <= fill_entry;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= '0;
      next_valid_q <= '0;
      fill_valid_q <= 1'b0;
      s1_valid_q   <= 1'b0;
      s2_valid_q   <= 1'b0;
    end else if (flush_i) begin
      head_valid_q <= '0;
      next_valid_q <= '0;
      fill_valid_q <= 1'b0;
      s1_valid_q   <= 1'b0;
      s2_valid_q   <= 1'b0;
    end else begin
      fill_valid_q <= refill;
      s1_valid_q   <= sel_start;
      s2_valid_q   <= s1_valid_q;
      for (int r = 0; r < Rows; r++) begin
        if (pop_mask[r]) begin
          head_valid_q[r] <= next_valid_q[r] || filling[r];
          next_valid_q[r] <= next_valid_q[r] && filling[r];
        end else if (filling[r]) begin
          head_valid_q[r] <= 1'b1;
          next_valid_q[r] <= head_valid_q[r];
        end
      end
    end
  end

  // read pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q   <= '0;
      end_ptr_q  <= '0;
      row_half_q <= '0;
      ahead_q    <= '0;
    end else if (flush_i) begin
      rd_ptr_q   <= '0;
      end_ptr_q  <= '0;
      row_half_q <= '0;
      ahead_q    <= '0;
    end else begin
      for (int r = 0; r < Rows; r++) begin
        if (open_window_i && !ahead_q[r]) begin
          rd_ptr_q[r]   <= (r == 0) ? '0 : row_end_i[half_i][r-1];
          end_ptr_q[r]  <= row_end_i[half_i][r];
          row_half_q[r] <= half_i;
        end else if (ahead_load[r]) begin
          rd_ptr_q[r]   <= (r == 0) ? '0 : row_end_i[!half_i][r-1];
          end_ptr_q[r]  <= row_end_i[!half_i][r];
          row_half_q[r] <= !half_i;
        end else if (refill && (refill_row == RowW'(r))) begin
          rd_ptr_q[r] <= rd_ptr_q[r] + 1'b1;
        end
      end
      if (open_window_i) begin
        ahead_q <= '0;
      end else begin
        ahead_q <= ahead_q | ahead_load;
      end
    end
  end

`ifndef SYNTHESIS
  property p_next_implies_head;
    @(posedge clk_i) disable iff (!rst_ni) (next_valid_q & ~head_valid_q) == '0;
  endproperty
  assert property (p_next_implies_head);

  property p_ahead_not_selected;
    @(posedge clk_i) disable iff (!rst_ni) (pop_mask & ahead_q) == '0;
  endproperty
  assert property (p_ahead_not_selected);

  property p_group_nonempty;
    @(posedge clk_i) disable iff (!rst_ni) s2_valid_q |-> pop_mask != '0;
  endproperty
  assert property (p_group_nonempty);
`endif

endmodule
