module irz_gemm_merge_load #(
    localparam int unsigned Rows = 2 ** irz_pkg::BlkRowTagW,
    localparam int unsigned EntryAddrW = $clog2(irz_pkg::MergeEntries),
    localparam int unsigned EntryCountW = EntryAddrW + 1,
    localparam int unsigned BufAddrW = EntryAddrW + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic plan_valid_i,
    output logic plan_ready_o,
    input irz_pkg::irz_gemm_plan_t plan_i,
    output logic wr_valid_o,
    output logic [BufAddrW-1:0] wr_addr_o,
    output logic [irz_pkg::BlkDimW-1:0] wr_k_o,
    output logic [irz_pkg::BlkIdxW-1:0] wr_pos_o,
    output logic [irz_pkg::BlkIdxW-1:0] wr_b_first_o,
    output logic [irz_pkg::BlkIdxW-1:0] wr_b_count_o,
    output logic [1:0] full_o,
    output irz_pkg::irz_gemm_plan_t start_rec_o[2],
    output logic [1:0][Rows-1:0][EntryCountW-1:0] row_end_o,
    input logic [1:0] release_i,
    output logic fill_active_o,
    output logic fill_half_o,
    output logic fill_seen_o,
    output logic [irz_pkg::BlkRowTagW-1:0] fill_row_o,
    output logic byp_valid_o,
    input logic byp_ready_i,
    output irz_pkg::irz_gemm_plan_t byp_o,
    output logic idle_o
);

  import irz_pkg::*;

  typedef enum logic [1:0] {
    LoadIdle,
    LoadFill,
    LoadBypass
  } load_state_e;

  load_state_e                                                 state_q;
  logic                                                        half_q;
  logic           [            1:0]                            full_q;
  logic           [EntryCountW-1:0]                            count_q;
  logic                                                        seen_q;
  logic           [ BlkRowTagW-1:0]                            last_row_q;
  irz_gemm_plan_t                                              start_q     [2];
  logic           [            1:0][Rows-1:0][EntryCountW-1:0] row_end_q;
  logic                                                        take;
  logic                                                        open_fill;
  logic                                                        open_bypass;
  logic                                                        fill_entry;
  logic                                                        fill_end;

  // window routing
  assign open_fill = (state_q == LoadIdle) && plan_valid_i && (plan_i.kind == PlanWinStart) &&
      !plan_i.win.fifo && !full_q[half_q];
  assign open_bypass = (state_q == LoadIdle) && plan_valid_i && (plan_i.kind == PlanWinStart) &&
      plan_i.win.fifo && (full_q == '0);
  assign fill_entry = (state_q == LoadFill) && plan_valid_i && (plan_i.kind == PlanEntry);
  assign fill_end = (state_q == LoadFill) && plan_valid_i && (plan_i.kind == PlanWinEnd);

  // a fifo window waits for both halves, so its records follow every merged window
  always_comb begin
    byp_valid_o = 1'b0;
    if (open_bypass || ((state_q == LoadBypass) && plan_valid_i)) begin
      byp_valid_o = 1'b1;
    end
  end

  assign byp_o = plan_i;

  always_comb begin
    take = 1'b0;
    case (state_q)
      LoadIdle:   take = open_fill || (open_bypass && byp_ready_i);
      LoadFill:   take = plan_valid_i;
      LoadBypass: take = plan_valid_i && byp_ready_i;
      default:    take = 1'b0;
    endcase
  end

  assign plan_ready_o = take && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= LoadIdle;
      half_q  <= 1'b0;
      full_q  <= '0;
      count_q <= '0;
    end else if (flush_i) begin
      state_q <= LoadIdle;
      half_q  <= 1'b0;
      full_q  <= '0;
      count_q <= '0;
    end else begin
      full_q <= full_q & ~release_i;
      case (state_q)
        LoadIdle: begin
          if (open_fill) begin
            state_q <= LoadFill;
            count_q <= '0;
          end else if (open_bypass && byp_ready_i) begin
            state_q <= LoadBypass;
          end
        end
        LoadFill: begin
          if (fill_entry) begin
            count_q <= count_q + 1'b1;
          end
          if (fill_end) begin
            state_q <= LoadIdle;
            full_q[half_q] <= 1'b1;
            half_q <= !half_q;
          end
        end
        LoadBypass: begin
          if (take && (plan_i.kind == PlanWinEnd)) begin
            state_q <= LoadIdle;
          end
        end
        default: state_q <= LoadIdle;
      endcase
    end
  end

  // rows below the last written row are final and can be read ahead by the core
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= 1'b0;
    end else if (flush_i || open_fill) begin
      seen_q <= 1'b0;
    end else if (fill_entry) begin
      seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_entry) begin
      last_row_q <= plan_i.row;
    end
  end

  assign fill_active_o = (state_q == LoadFill);
  assign fill_half_o = half_q;
  assign fill_seen_o = seen_q;
  assign fill_row_o = last_row_q;

  // a row's end is the address after its last entry, and later rows copy it
  always_ff @(posedge clk_i) begin
    if (open_fill) begin
      start_q[half_q]   <= plan_i;
      row_end_q[half_q] <= '0;
    end else if (fill_entry) begin
      for (int r = 0; r < Rows; r++) begin
        if (BlkRowTagW'(r) >= plan_i.row) begin
          row_end_q[half_q][r] <= count_q + 1'b1;
        end
      end
    end
  end

  assign wr_valid_o = fill_entry;
  assign wr_addr_o = {half_q, count_q[EntryAddrW-1:0]};
  assign wr_k_o = plan_i.k;
  assign wr_pos_o = plan_i.pos;
  assign wr_b_first_o = plan_i.b_first;
  assign wr_b_count_o = plan_i.b_count;
  assign full_o = full_q;
  assign start_rec_o = start_q;
  assign row_end_o = row_end_q;
  assign idle_o = (state_q == LoadIdle) && (full_q == '0);

`ifndef SYNTHESIS
  property p_fill_capacity;
    @(posedge clk_i) disable iff (!rst_ni) fill_entry |-> count_q < EntryCountW'(MergeEntries);
  endproperty
  assert property (p_fill_capacity);

  property p_rows_ascending;
    @(posedge clk_i) disable iff (!rst_ni) fill_entry |-> row_end_q[half_q][plan_i.row] == count_q;
  endproperty
  assert property (p_rows_ascending);

  property p_release_full;
    @(posedge clk_i) disable iff (!rst_ni) (release_i & ~full_q) == '0;
  endproperty
  assert property (p_release_full);

  property p_window_start_first;
    @(posedge clk_i) disable iff (!rst_ni)
        plan_valid_i && (state_q == LoadIdle) |-> plan_i.kind == PlanWinStart;
  endproperty
  assert property (p_window_start_first);

  property p_plan_hold;
    @(posedge clk_i) disable iff (!rst_ni || flush_i)
        plan_valid_i && !plan_ready_o |=> plan_valid_i && $stable(
        plan_i
    );
  endproperty
  assert property (p_plan_hold);
`endif

endmodule
