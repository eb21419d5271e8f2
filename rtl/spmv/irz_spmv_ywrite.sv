module irz_spmv_ywrite (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      start_i,
    input  logic                      kill_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  irz_pkg::irz_cmd_t         cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      busy_o,
    input  logic                      in_valid_i,
    output logic                      in_ready_o,
    input  irz_pkg::irz_spmv_rowvec_t in_i,
    output logic                      wr_valid_o,
    input  logic                      wr_ready_i,
    output irz_pkg::irz_wr_beat_t     wr_o
);

  import irz_pkg::*;

  localparam int unsigned Entries = 4;
  localparam int unsigned EntryW = $clog2(Entries);

  typedef struct packed {
    axi_addr_t addr;
    axi_data_t data;
    axi_strb_t strb;
  } entry_t;

  logic                       active_q;
  logic         [  BlkDimW:0] rows_q;
  logic         [Entries-1:0] valid_q;
  entry_t                     entry_q       [Entries];
  logic         [ EntryW-1:0] victim_q;
  logic                       wr_valid_q;
  irz_wr_beat_t               wr_q;

  logic                       fp64_q;
  axi_addr_t                  y_base_q;
  axi_addr_t                  y_last_beat_q;
  axi_strb_t                  y_last_mask_q;
  axi_addr_t                  y_bytes;
  /* verilator lint_off UNUSEDSIGNAL */
  axi_addr_t                  y_end;
  /* verilator lint_on UNUSEDSIGNAL */
  axi_strb_t                  y_last_mask;
  axi_addr_t                  row_addr;
  axi_addr_t                  in_beat;
  axi_strb_t                  in_strb;
  axi_data_t                  in_data;
  axi_data_t                  in_bytes;
  logic         [Entries-1:0] hit;
  logic         [ EntryW-1:0] hit_idx;
  logic         [Entries-1:0] full;
  logic         [ EntryW-1:0] free_idx;
  logic                       free_found;
  logic                       flushing;
  logic                       out_free;
  logic                       emit;
  logic         [ EntryW-1:0] emit_idx;
  logic                       accept;

  // extent of y, computed at the start
  assign y_bytes = AxiAddrW'(cmd_i.desc.m) << ((irz_dtype_e'(cmd_i.desc.dtype) == TypeFp64) ?
      3'd3 : 3'd2);
  assign y_end = desc_out(cmd_i.desc) + y_bytes - 1'b1;

  always_comb begin
    logic [6:0] tail;
    tail = 7'(y_bytes[5:0]);
    y_last_mask = (tail == '0) ? '1 : ((AxiStrbW'(1) << tail) - 1'b1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fp64_q <= 1'b0;
      y_base_q <= '0;
      y_last_beat_q <= '0;
      y_last_mask_q <= '0;
    end else if (start_i) begin
      fp64_q <= (irz_dtype_e'(cmd_i.desc.dtype) == TypeFp64);
      y_base_q <= desc_out(cmd_i.desc);
      y_last_beat_q <= {y_end[AxiAddrW-1:6], 6'd0};
      y_last_mask_q <= y_last_mask;
    end
  end

  // place the row in its beat
  always_comb begin
    logic [5:0] offset;
    row_addr = y_base_q + (AxiAddrW'(in_i.row) << (3'd4 + 3'(fp64_q)));
    in_beat  = {row_addr[AxiAddrW-1:6], 6'd0};
    offset   = row_addr[5:0];
    in_strb  = '0;
    for (int i = 0; i < 4; i++) begin
      if ({in_i.row, 2'(i)} < (BlkDimW + 2)'(cmd_i.desc.m)) begin
        in_strb = in_strb | ((fp64_q ? AxiStrbW'(8'hFF) : AxiStrbW'(4'hF)) << (offset +
            (fp64_q ? 6'(8 * i) : 6'(4 * i))));
      end
    end
    in_data = fp64_q ? (AxiDataW'(in_i.vec) << {offset, 3'd0}) :
        (AxiDataW'(in_i.vec[127:0]) << {offset, 3'd0});
    for (int b = 0; b < AxiStrbW; b++) begin
      in_bytes[8*b+:8] = {8{in_strb[b]}};
    end
  end

  // entry match and state
  always_comb begin
    hit_idx = '0;
    free_idx = '0;
    free_found = 1'b0;
    for (int e = Entries - 1; e >= 0; e--) begin
      axi_strb_t needed;
      hit[e] = valid_q[e] && (entry_q[e].addr == in_beat);
      if (hit[e]) begin
        hit_idx = EntryW'(e);
      end
      if (!valid_q[e]) begin
        free_idx   = EntryW'(e);
        free_found = 1'b1;
      end
      needed  = (entry_q[e].addr == y_last_beat_q) ? y_last_mask_q : '1;
      full[e] = valid_q[e] && ((entry_q[e].strb & needed) == needed);
    end
  end

  // a full beat first, then an eviction for a new beat, then the final flush
  assign flushing = active_q && (rows_q == (BlkDimW + 1)'(cmd_i.mb));
  assign out_free = !wr_valid_q || wr_ready_i;

  always_comb begin
    emit = 1'b0;
    emit_idx = '0;
    if (out_free) begin
      for (int e = Entries - 1; e >= 0; e--) begin
        if (full[e]) begin
          emit = 1'b1;
          emit_idx = EntryW'(e);
        end
      end
      if (!emit && in_valid_i && !(|hit) && !free_found) begin
        emit = 1'b1;
        emit_idx = victim_q;
      end
      if (!emit && flushing) begin
        for (int e = Entries - 1; e >= 0; e--) begin
          if (valid_q[e]) begin
            emit = 1'b1;
            emit_idx = EntryW'(e);
          end
        end
      end
    end
  end

  assign accept = in_valid_i && active_q && !kill_i && !start_i &&
      ((|hit) ? !(emit && (emit_idx == hit_idx)) : free_found);
  assign in_ready_o = accept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      rows_q <= '0;
      valid_q <= '0;
      victim_q <= '0;
      wr_valid_q <= 1'b0;
      wr_q <= '0;
      for (int e = 0; e < Entries; e++) begin
        entry_q[e] <= '0;
      end
    end else if (kill_i) begin
      active_q <= 1'b0;
      valid_q <= '0;
      wr_valid_q <= 1'b0;
    end else if (start_i) begin
      active_q <= (cmd_i.desc.opcode == OpSpmv);
      rows_q <= '0;
      valid_q <= '0;
      wr_valid_q <= 1'b0;
    end else begin
      if (accept) begin
        rows_q <= rows_q + 1'b1;
        if (|hit) begin
          entry_q[hit_idx].strb <= entry_q[hit_idx].strb | in_strb;
          entry_q[hit_idx].data <= (entry_q[hit_idx].data & ~in_bytes) | (in_data & in_bytes);
        end else begin
          valid_q[free_idx] <= 1'b1;
          entry_q[free_idx] <= '{addr: in_beat, data: in_data & in_bytes, strb: in_strb};
        end
      end
      if (emit) begin
        valid_q[emit_idx] <= 1'b0;
        victim_q <= victim_q + 1'b1;
        wr_valid_q <= 1'b1;
        wr_q <= '{
            addr: entry_q[emit_idx].addr,
            len: 2'd0,
            region: RegionOut0,
            data: entry_q[emit_idx].data,
            strb: entry_q[emit_idx].strb,
            last: 1'b1
        };
      end else if (wr_ready_i) begin
        wr_valid_q <= 1'b0;
      end
      if (flushing && !(|valid_q) && !wr_valid_q) begin
        active_q <= 1'b0;
      end
    end
  end

  assign wr_valid_o = wr_valid_q;
  assign wr_o = wr_q;
  assign busy_o = active_q || wr_valid_q;

`ifndef SYNTHESIS
  property p_wr_hold;
    @(posedge clk_i) disable iff (!rst_ni || kill_i)
    wr_valid_o && !wr_ready_i |=> wr_valid_o && $stable(
        wr_o
    );
  endproperty
  assert property (p_wr_hold);

  property p_strobe_inside_y;
    @(posedge clk_i) disable iff (!rst_ni)
    wr_valid_o |-> (wr_o.addr >= {y_base_q[AxiAddrW-1:6], 6'd0}) && (wr_o.addr <= y_last_beat_q) &&
        ((wr_o.addr != y_last_beat_q) || ((wr_o.strb & ~y_last_mask_q) == '0));
  endproperty
  assert property (p_strobe_inside_y);

  property p_no_empty_write;
    @(posedge clk_i) disable iff (!rst_ni) wr_valid_o |-> wr_o.strb != '0;
  endproperty
  assert property (p_no_empty_write);

  property p_rows_bound;
    @(posedge clk_i) disable iff (!rst_ni) active_q |-> rows_q <= (BlkDimW + 1)'(cmd_i.mb);
  endproperty
  assert property (p_rows_bound);
`endif

endmodule
