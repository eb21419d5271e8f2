module irz_spmv_dispatch #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg,
    localparam int unsigned NumUnits = Cfg.NumUnits,
    localparam int unsigned NumCtx = Cfg.SpmvCtxPerUnit,
    localparam int unsigned CtxW = $clog2(NumCtx)
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     clear_i,
    output logic                                     busy_o,
    input  logic                                     row_valid_i,
    output logic                                     row_ready_o,
    input  irz_pkg::irz_spmv_row_t                   row_i,
    input  logic                      [  NumCtx-1:0] ctx_free_i    [NumUnits],
    output logic                      [NumUnits-1:0] assign_valid_o,
    output logic                      [    CtxW-1:0] assign_ctx_o  [NumUnits],
    output irz_pkg::irz_spmv_row_t                   assign_row_o,
    output logic                                     empty_valid_o,
    input  logic                                     empty_ready_i,
    output irz_pkg::irz_spmv_rowvec_t                empty_row_o
);

  import irz_pkg::*;

  localparam int unsigned LoadW = $clog2(NumCtx + 1);
  localparam int unsigned UnitW = $clog2(NumUnits);

  logic [   LoadW-1:0] load           [NumUnits];
  logic [    CtxW-1:0] first_free     [NumUnits];
  logic [NumUnits-1:0] has_free;
  logic [   UnitW-1:0] unit;
  logic                unit_found;
  logic                empty_row;
  logic                empty_in_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [         1:0] empty_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // rows in flight and first free context of every unit
  always_comb begin
    for (int u = 0; u < NumUnits; u++) begin
      load[u] = '0;
      first_free[u] = '0;
      for (int c = NumCtx - 1; c >= 0; c--) begin
        load[u] = load[u] + LoadW'(!ctx_free_i[u][c]);
        if (ctx_free_i[u][c]) begin
          first_free[u] = CtxW'(c);
        end
      end
      has_free[u] = |ctx_free_i[u];
    end
  end

  // least loaded unit, lowest index on a tie
  always_comb begin
    logic [LoadW-1:0] best;
    unit = '0;
    unit_found = 1'b0;
    best = '1;
    for (int u = 0; u < NumUnits; u++) begin
      if (has_free[u] && (!unit_found || (load[u] < best))) begin
        unit = UnitW'(u);
        best = load[u];
        unit_found = 1'b1;
      end
    end
  end

  assign empty_row   = (row_i.count == '0);
  assign row_ready_o = !clear_i && (empty_row ? empty_in_ready : unit_found);

  always_comb begin
    for (int u = 0; u < NumUnits; u++) begin
      assign_valid_o[u] = row_valid_i && row_ready_o && !empty_row && (unit == UnitW'(u));
      assign_ctx_o[u]   = first_free[u];
    end
  end

  assign assign_row_o = row_i;

  // rows without blocks skip the contexts
  irz_fifo #(
      .T    (irz_spmv_rowvec_t),
      .Depth(2)
  ) u_empty (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (row_valid_i && row_ready_o && empty_row),
      .in_ready_o (empty_in_ready),
      .in_data_i  ('{row: row_i.row, vec: '0}),
      .out_valid_o(empty_valid_o),
      .out_ready_i(empty_ready_i),
      .out_data_o (empty_row_o),
      .count_o    (empty_count)
  );

  assign busy_o = empty_valid_o;

`ifndef SYNTHESIS
  property p_one_assign;
    @(posedge clk_i) disable iff (!rst_ni) $onehot0(
        assign_valid_o
    );
  endproperty
  assert property (p_one_assign);

  for (genvar u = 0; u < NumUnits; u++) begin : gen_unit_checks
    property p_assign_to_free;
      @(posedge clk_i) disable iff (!rst_ni) assign_valid_o[u] |-> ctx_free_i[u][assign_ctx_o[u]];
    endproperty
    assert property (p_assign_to_free);
  end
`endif

endmodule
