module irz_gemm_merge_emit #(
    localparam int unsigned Rows = 2 ** irz_pkg::BlkRowTagW,
    localparam int unsigned EntryAddrW = $clog2(irz_pkg::MergeEntries),
    localparam int unsigned BufAddrW = EntryAddrW + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic wr_valid_i,
    input logic [BufAddrW-1:0] wr_addr_i,
    input logic [irz_pkg::BlkIdxW-1:0] wr_pos_i,
    input logic [irz_pkg::BlkIdxW-1:0] wr_b_first_i,
    input logic [irz_pkg::BlkIdxW-1:0] wr_b_count_i,
    input logic half_i,
    input logic open_window_i,
    input logic close_window_i,
    input logic group_valid_i,
    output logic group_ready_o,
    input logic [irz_pkg::BlkDimW-1:0] group_k_i,
    input logic [Rows-1:0] group_mask_i,
    input logic [Rows-1:0][EntryAddrW-1:0] group_addr_i,
    input irz_pkg::irz_gemm_plan_t start_rec_i[2],
    output logic [1:0] release_o,
    input logic byp_open_i,
    input logic byp_valid_i,
    output logic byp_ready_o,
    input irz_pkg::irz_gemm_plan_t byp_i,
    output logic grp_valid_o,
    input logic grp_ready_i,
    output irz_pkg::irz_gemm_plan_t grp_o,
    output logic grp_first_o,
    output logic grp_last_o,
    output logic idle_o
);

  import irz_pkg::*;

  localparam int unsigned RowW = BlkRowTagW;
  localparam int unsigned BufEntries = 2 * MergeEntries;
  localparam int unsigned PayloadRamW = 128;
  localparam int unsigned SplitSize = GroupSlots;
  localparam int unsigned SplitW = $clog2(SplitSize);
  localparam int unsigned OutDepth = 4;
  localparam int unsigned GroupDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);

  typedef struct packed {
    logic [PayloadRamW-3*BlkIdxW-1:0] pad;
    logic [BlkIdxW-1:0]               pos;
    logic [BlkIdxW-1:0]               b_first;
    logic [BlkIdxW-1:0]               b_count;
  } payload_word_t;

  typedef enum logic [1:0] {
    GroupMembers,
    GroupOpen,
    GroupClose
  } group_kind_e;

  typedef struct packed {
    group_kind_e                     kind;
    logic                            half;
    logic [BlkDimW-1:0]              k;
    logic [Rows-1:0]                 mask;
    logic [Rows-1:0][EntryAddrW-1:0] addr;
  } group_t;

  typedef struct packed {
    irz_gemm_plan_t rec;
    logic           first;
    logic           last;
  } out_t;

  payload_word_t                            payload_wdata;
  /* verilator lint_off UNUSEDSIGNAL */
  payload_word_t                            payload_rdata;
  logic          [$clog2(GroupDepth+1)-1:0] group_fill;
  /* verilator lint_on UNUSEDSIGNAL */

  // group queue and emitter
  logic                                     grpq_push;
  logic                                     grpq_ready;
  group_t                                   grpq_in;
  logic                                     grpq_valid;
  group_t                                   grpq_head;
  logic                                     grpq_pop;
  logic          [                Rows-1:0] taken_q;
  logic          [                Rows-1:0] remaining;
  logic          [                Rows-1:0] pick_onehot;
  logic          [                RowW-1:0] pick_row;
  logic          [              SplitW-1:0] split_count_q;
  logic                                     emit;
  logic                                     emit_last;
  logic                                     marker;
  logic                                     marker_push;
  logic                                     pl_valid_q;
  logic          [                RowW-1:0] pl_row_q;
  logic          [             BlkDimW-1:0] pl_k_q;
  logic                                     pl_first_q;
  logic                                     pl_last_q;

  // output fifo
  logic                                     out_push;
  logic                                     out_ready;
  out_t                                     out_in;
  out_t                                     out_head;
  logic          [           OutCountW-1:0] out_count;
  logic                                     out_room;

  // entry payloads of both windows
  assign payload_wdata = '{
          pad: '0,
          pos: wr_pos_i,
          b_first: wr_b_first_i,
          b_count: wr_b_count_i
      };

  irz_ram_1r1w #(
      .Width(PayloadRamW),
      .Depth(BufEntries)
  ) u_payload_ram (
      .clk_i  (clk_i),
      .we_i   (wr_valid_i),
      .waddr_i(wr_addr_i),
      .wdata_i(payload_wdata),
      .re_i   (emit),
      .raddr_i({grpq_head.half, grpq_head.addr[pick_row]}),
      .rdata_o(payload_rdata)
  );

  // group queue, with window open and close markers in order
  always_comb begin
    grpq_push = 1'b0;
    grpq_in.kind = GroupMembers;
    grpq_in.half = half_i;
    grpq_in.k = group_k_i;
    grpq_in.mask = group_mask_i;
    grpq_in.addr = group_addr_i;
    if (group_valid_i) begin
      grpq_push = 1'b1;
    end else if (open_window_i) begin
      grpq_push = 1'b1;
      grpq_in.kind = GroupOpen;
    end else if (close_window_i) begin
      grpq_push = 1'b1;
      grpq_in.kind = GroupClose;
    end
  end

  irz_fifo #(
      .T    (group_t),
      .Depth(GroupDepth)
  ) u_group_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (grpq_push),
      .in_ready_o (grpq_ready),
      .in_data_i  (grpq_in),
      .out_valid_o(grpq_valid),
      .out_ready_i(grpq_pop),
      .out_data_o (grpq_head),
      .count_o    (group_fill)
  );

  assign group_ready_o = grpq_ready;

  // member emit, lowest row first
  assign marker = grpq_valid && (grpq_head.kind != GroupMembers);
  assign remaining = (grpq_valid && !marker) ? (grpq_head.mask & ~taken_q) : '0;
  assign pick_onehot = remaining & (~remaining + 1'b1);

  always_comb begin
    pick_row = '0;
    for (int r = 0; r < Rows; r++) begin
      if (pick_onehot[r]) begin
        pick_row = RowW'(r);
      end
    end
  end

  assign out_room = (out_count + OutCountW'(pl_valid_q)) < OutCountW'(OutDepth);
  assign emit = (remaining != '0) && out_room;
  assign emit_last = (remaining == pick_onehot);
  assign marker_push = marker && !pl_valid_q && out_ready && !flush_i;
  assign grpq_pop = (emit && emit_last) || marker_push;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q       <= '0;
      split_count_q <= '0;
      pl_valid_q    <= 1'b0;
    end else if (flush_i) begin
      taken_q       <= '0;
      split_count_q <= '0;
      pl_valid_q    <= 1'b0;
    end else begin
      pl_valid_q <= emit;
      if (emit) begin
        taken_q <= emit_last ? '0 : (taken_q | pick_onehot);
        split_count_q <= (emit_last || (split_count_q == SplitW'(SplitSize - 1))) ? '0 :
            split_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      pl_row_q   <= pick_row;
      pl_k_q     <= grpq_head.k;
      pl_first_q <= (split_count_q == '0);
      pl_last_q  <= emit_last || (split_count_q == SplitW'(SplitSize - 1));
    end
  end

  always_comb begin
    release_o = '0;
    release_o[grpq_head.half] = marker_push && (grpq_head.kind == GroupClose);
  end

  assign byp_ready_o = byp_open_i && !grpq_valid && !pl_valid_q && out_ready;

  // output record
  always_comb begin
    out_in   = '0;
    out_push = 1'b0;
    if (pl_valid_q) begin
      out_push = 1'b1;
      out_in.rec.kind = PlanEntry;
      out_in.rec.row = pl_row_q;
      out_in.rec.k = pl_k_q;
      out_in.rec.pos = payload_rdata.pos;
      out_in.rec.b_first = payload_rdata.b_first;
      out_in.rec.b_count = payload_rdata.b_count;
      out_in.first = pl_first_q;
      out_in.last = pl_last_q;
    end else if (marker_push && (grpq_head.kind == GroupOpen)) begin
      out_push   = 1'b1;
      out_in.rec = start_rec_i[grpq_head.half];
    end else if (marker_push) begin
      out_push = 1'b1;
      out_in.rec.kind = PlanWinEnd;
    end else if (byp_valid_i && byp_ready_o) begin
      out_push = 1'b1;
      out_in.rec = byp_i;
      out_in.first = 1'b1;
      out_in.last = 1'b1;
    end
  end

  irz_fifo #(
      .T    (out_t),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (out_push),
      .in_ready_o (out_ready),
      .in_data_i  (out_in),
      .out_valid_o(grp_valid_o),
      .out_ready_i(grp_ready_i),
      .out_data_o (out_head),
      .count_o    (out_count)
  );

  assign grp_o = out_head.rec;
  assign grp_first_o = out_head.first;
  assign grp_last_o = out_head.last;
  assign idle_o = !grpq_valid && !pl_valid_q && !grp_valid_o;

`ifndef SYNTHESIS
  property p_group_push_room;
    @(posedge clk_i) disable iff (!rst_ni) group_valid_i && !flush_i |-> grpq_ready;
  endproperty
  assert property (p_group_push_room);

  property p_member_push_room;
    @(posedge clk_i) disable iff (!rst_ni) pl_valid_q && !flush_i |-> out_ready;
  endproperty
  assert property (p_member_push_room);

  property p_grp_hold;
    @(posedge clk_i) disable iff (!rst_ni || flush_i)
        grp_valid_o && !grp_ready_i |=> grp_valid_o && $stable(
        out_head
    );
  endproperty
  assert property (p_grp_hold);
`endif

endmodule
