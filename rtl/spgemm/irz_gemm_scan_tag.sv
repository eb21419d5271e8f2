module irz_gemm_scan_tag (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic                                                start_i,
    input  logic                         [irz_pkg::BlkDimW-1:0] kb_i,
    input  logic                                                kill_i,
    output logic                                                busy_o,
    output logic                                                err_valid_o,
    output irz_pkg::irz_err_t                                   err_o,
    input  logic                                                beat_valid_i,
    output logic                                                beat_ready_o,
    input  irz_gemm_scan_pkg::idx_beat_t                        beat_i,
    output logic                                                look_valid_o,
    input  logic                                                look_ready_i,
    output irz_gemm_scan_pkg::lookup_t                          look_o,
    output logic                                                miss_valid_o,
    input  logic                                                miss_ready_i,
    output irz_gemm_scan_pkg::col_t                             miss_k_o,
    input  logic                                                fill_return_i
);

  import irz_pkg::*;
  import irz_gemm_scan_pkg::*;

  localparam int unsigned FillCountW = $clog2(FillDepth + 1);

  typedef logic [TagW-1:0] tag_t;

  logic                             halted_q;
  logic                             err_valid_q;
  irz_err_t                         err_q;
  logic                             held_q;
  axi_addr_t                        beat_addr_q;
  logic      [          31:0]       t2_index_q;
  axi_addr_t                        t2_addr_q;
  logic                             t2_bad;
  logic      [IdxPerBeat-1:0][31:0] index_q;
  logic      [   IdxPosW-1:0]       last_pos_q;
  logic      [   IdxPosW-1:0]       cursor_q;
  logic                             t2_valid_q;
  logic                             t2_forward_q;
  tag_t                             t2_forward_tag_q;
  logic      [TableSlots-1:0]       alloc_q;
  logic      [FillCountW-1:0]       fills_q;

  logic                             t1_last;
  col_t                             t2_k;
  logic                             t1_go;
  slot_t                            t1_slot;
  slot_t                            t2_slot;
  tag_t                             t2_tag;
  tag_t                             ram_tag;
  tag_t                             stored_tag;
  logic                             hit;
  logic                             credit_ok;
  logic                             t2_go;
  logic                             allocate;

  // unpack one index per cycle
  assign t1_last = (cursor_q == last_pos_q);
  assign t1_slot = index_q[cursor_q][SlotW-1:0];
  assign beat_ready_o = !held_q || (t1_go && t1_last);

  // tag compare, after the index is checked against the block columns of A
  assign t2_k = col_t'(t2_index_q);
  assign t2_bad = t2_valid_q && (t2_index_q >= 32'(kb_i));
  assign t2_slot = t2_k[SlotW-1:0];
  assign t2_tag = t2_k[BlkDimW-1:SlotW];
  assign stored_tag = t2_forward_q ? t2_forward_tag_q : ram_tag;
  assign hit = alloc_q[t2_slot] && (stored_tag == t2_tag);
  assign credit_ok = (fills_q != FillCountW'(FillDepth));
  assign t2_go = t2_valid_q && !t2_bad && !halted_q && look_ready_i && (hit || (miss_ready_i && credit_ok));
  assign allocate = t2_go && !hit;
  assign t1_go = held_q && (!t2_valid_q || t2_go);

  // the read of a slot can meet the allocation of the same slot by the index ahead
  irz_ram_1r1w #(
      .Width(TagW),
      .Depth(TableSlots)
  ) u_tags (
      .clk_i  (clk_i),
      .we_i   (allocate),
      .waddr_i(t2_slot),
      .wdata_i(t2_tag),
      .re_i   (t1_go),
      .raddr_i(t1_slot),
      .rdata_o(ram_tag)
  );

  assign look_valid_o = t2_valid_q && !t2_bad && !halted_q && (hit || (miss_ready_i && credit_ok));
  assign look_o = '{k: t2_k, miss: !hit};
  assign miss_valid_o = t2_valid_q && !t2_bad && !halted_q && !hit && look_ready_i && credit_ok;
  assign miss_k_o = t2_k;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halted_q <= 1'b0;
      err_valid_q <= 1'b0;
      err_q <= '{code: StatusOk, addr: '0};
      held_q <= 1'b0;
      cursor_q <= '0;
      t2_valid_q <= 1'b0;
      alloc_q <= '0;
      fills_q <= '0;
    end else if (kill_i || start_i) begin
      halted_q <= 1'b0;
      err_valid_q <= 1'b0;
      held_q <= 1'b0;
      cursor_q <= '0;
      t2_valid_q <= 1'b0;
      alloc_q <= '0;
      fills_q <= '0;
    end else begin
      err_valid_q <= 1'b0;
      if (t2_bad && !halted_q) begin
        halted_q <= 1'b1;
        err_valid_q <= 1'b1;
        err_q <= '{code: StatusBadColidx, addr: t2_addr_q};
      end

      fills_q <= fills_q + FillCountW'(allocate) - FillCountW'(fill_return_i);

      if (beat_valid_i && beat_ready_o) begin
        held_q   <= 1'b1;
        cursor_q <= beat_i.first_pos;
      end else if (t1_go) begin
        held_q   <= !t1_last;
        cursor_q <= cursor_q + 1'b1;
      end

      if (t1_go) begin
        t2_valid_q <= 1'b1;
      end else if (t2_go) begin
        t2_valid_q <= 1'b0;
      end

      if (allocate) begin
        alloc_q[t2_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_i && beat_ready_o) begin
      index_q <= beat_i.index;
      beat_addr_q <= beat_i.addr;
      last_pos_q <= beat_i.last_pos;
    end
    if (t1_go) begin
      t2_index_q <= index_q[cursor_q];
      t2_addr_q <= beat_addr_q + {58'd0, cursor_q, 2'd0};
      t2_forward_q <= allocate && (t2_slot == t1_slot);
      t2_forward_tag_q <= t2_tag;
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o = err_q;
  assign busy_o = halted_q || err_valid_q || held_q || t2_valid_q || (fills_q != '0);

`ifndef SYNTHESIS
  property p_miss_with_look;
    @(posedge clk_i) disable iff (!rst_ni) miss_valid_o && miss_ready_i |-> look_valid_o && look_ready_i;
  endproperty
  assert property (p_miss_with_look);

  property p_look_with_miss;
    @(posedge clk_i) disable iff (!rst_ni)
    look_valid_o && look_ready_i && look_o.miss |-> miss_valid_o && miss_ready_i;
  endproperty
  assert property (p_look_with_miss);

  property p_fill_credit;
    @(posedge clk_i) disable iff (!rst_ni) 32'(fills_q) <= FillDepth;
  endproperty
  assert property (p_fill_credit);
`endif

endmodule
