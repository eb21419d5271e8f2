module irz_gemm_merge_core #(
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
    input logic [irz_pkg::BlkIdxW-1:0] wr_pos_i,
    input logic [irz_pkg::BlkIdxW-1:0] wr_b_first_i,
    input logic [irz_pkg::BlkIdxW-1:0] wr_b_count_i,
    input logic [1:0] full_i,
    input irz_pkg::irz_gemm_plan_t start_rec_i[2],
    input logic [1:0][Rows-1:0][EntryCountW-1:0] row_end_i,
    output logic [1:0] release_o,
    input logic fill_active_i,
    input logic fill_half_i,
    input logic fill_seen_i,
    input logic [irz_pkg::BlkRowTagW-1:0] fill_row_i,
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

  typedef enum logic {
    TreeIdle,
    TreeMerge
  } tree_state_e;

  tree_state_e                               state_q;
  logic                                      half_q;
  logic        [        1:0]                 taken_half_q;
  logic                                      open_ready;
  logic                                      next_ready;
  logic                                      open_window;
  logic                                      close_window;
  logic                                      window_done;
  logic                                      rows_done;
  logic                                      ahead_any;
  logic                                      emit_idle;

  // row heads to the group queue
  logic                                      group_valid;
  logic                                      group_ready;
  logic        [BlkDimW-1:0]                 group_k;
  logic        [   Rows-1:0]                 group_mask;
  logic        [   Rows-1:0][EntryAddrW-1:0] group_addr;

  // window sequencing
  assign open_ready   = full_i[half_q] && !taken_half_q[half_q];
  assign next_ready   = full_i[!half_q] && !taken_half_q[!half_q];
  assign window_done  = (state_q == TreeMerge) && rows_done;
  assign open_window  = (state_q == TreeIdle) && open_ready && group_ready && !flush_i;
  assign close_window = window_done && group_ready && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= TreeIdle;
      half_q  <= 1'b0;
    end else if (flush_i) begin
      state_q <= TreeIdle;
      half_q  <= 1'b0;
    end else if (open_window) begin
      state_q <= TreeMerge;
    end else if (close_window) begin
      state_q <= TreeIdle;
      half_q  <= !half_q;
    end
  end

  // row queues and min tree
  irz_gemm_merge_rows u_rows (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .wr_valid_i   (wr_valid_i),
      .wr_addr_i    (wr_addr_i),
      .wr_k_i       (wr_k_i),
      .row_end_i    (row_end_i),
      .half_i       (half_q),
      .merge_i      (state_q == TreeMerge),
      .open_window_i(open_window),
      .next_ready_i (next_ready),
      .fill_active_i(fill_active_i),
      .fill_half_i  (fill_half_i),
      .fill_seen_i  (fill_seen_i),
      .fill_row_i   (fill_row_i),
      .rows_done_o  (rows_done),
      .ahead_any_o  (ahead_any),
      .group_valid_o(group_valid),
      .group_ready_i(group_ready),
      .group_k_o    (group_k),
      .group_mask_o (group_mask),
      .group_addr_o (group_addr)
  );

  // group queue, member emit and output records
  irz_gemm_merge_emit u_emit (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush_i),
      .wr_valid_i    (wr_valid_i),
      .wr_addr_i     (wr_addr_i),
      .wr_pos_i      (wr_pos_i),
      .wr_b_first_i  (wr_b_first_i),
      .wr_b_count_i  (wr_b_count_i),
      .half_i        (half_q),
      .open_window_i (open_window),
      .close_window_i(close_window),
      .group_valid_i (group_valid),
      .group_ready_o (group_ready),
      .group_k_i     (group_k),
      .group_mask_i  (group_mask),
      .group_addr_i  (group_addr),
      .start_rec_i   (start_rec_i),
      .release_o     (release_o),
      .byp_open_i    ((state_q == TreeIdle) && (taken_half_q == '0)),
      .byp_valid_i   (byp_valid_i),
      .byp_ready_o   (byp_ready_o),
      .byp_i         (byp_i),
      .grp_valid_o   (grp_valid_o),
      .grp_ready_i   (grp_ready_i),
      .grp_o         (grp_o),
      .grp_first_o   (grp_first_o),
      .grp_last_o    (grp_last_o),
      .idle_o        (emit_idle)
  );

  // halves in use from window open to the close marker
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_half_q <= '0;
    end else if (flush_i) begin
      taken_half_q <= '0;
    end else begin
      for (int h = 0; h < 2; h++) begin
        if (open_window && (half_q == h[0])) begin
          taken_half_q[h] <= 1'b1;
        end else if (release_o[h]) begin
          taken_half_q[h] <= 1'b0;
        end
      end
    end
  end

  assign idle_o = (state_q == TreeIdle) && (taken_half_q == '0) && emit_idle;

`ifndef SYNTHESIS
  property p_bypass_only_when_free;
    @(posedge clk_i) disable iff (!rst_ni) byp_valid_i |-> !full_i[half_q];
  endproperty
  assert property (p_bypass_only_when_free);

  property p_release_taken;
    @(posedge clk_i) disable iff (!rst_ni) (release_o & ~taken_half_q) == '0;
  endproperty
  assert property (p_release_taken);

  property p_ahead_needs_next;
    @(posedge clk_i) disable iff (!rst_ni)
        ahead_any |-> (state_q == TreeMerge) || open_ready ||
        (fill_active_i && (fill_half_i == half_q));
  endproperty
  assert property (p_ahead_needs_next);
`endif

endmodule
