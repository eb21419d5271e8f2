// A cycle without a ready context is charged to the context nearest to issuing. Only commands of
// at least MinProducts products are reported, which keeps the logs of short tests unchanged.
module irz_tb_spmv_stall #(
    parameter int unsigned NumCtx = 16,
    parameter int unsigned BlkW = 33,
    parameter int unsigned MinProducts = 20000
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              clear_i,
    input logic              busy_i,
    input logic [NumCtx-1:0] valid_i,
    input logic [NumCtx-1:0] finish_i,
    input logic [NumCtx-1:0] inflight_i,
    input logic [  BlkW-1:0] blk_i        [NumCtx],
    input logic [NumCtx-1:0] head_valid_i,
    input logic [NumCtx-1:0] head_xready_i,
    input logic [NumCtx-1:0] ready_i,
    input logic              pick_valid_i,
    input logic              pick_ready_i
);

  typedef enum int unsigned {
    StateIssue,
    StateOutFull,
    StateInflight,
    StateAData,
    StateXLine,
    StateIndex,
    StateRowStart,
    StateEmpty,
    NumStates
  } state_e;

  longint unsigned cycles;
  longint unsigned unit_count [NumStates];
  longint unsigned ctx_count  [NumStates];
  int unsigned     unit_index;
  logic            busy_q;

  initial begin
    string path;
    path = $sformatf("%m");
    unit_index = 0;
    for (int i = 0; i + 7 < path.len(); i++) begin
      if (path.substr(i, i + 7) == "gen_unit") begin
        for (int j = i + 8; j < path.len(); j++) begin
          if (path[j] >= "0" && path[j] <= "9") begin
            unit_index = int'(path[j] - "0");
            break;
          end
        end
      end
    end
  end

  // a context that is not ready for any other reason waits for its A words
  function automatic state_e ctx_state(int c);
    logic first;
    first = (blk_i[c] == '0);
    if (!valid_i[c] || finish_i[c]) return StateEmpty;
    if (ready_i[c]) return StateIssue;
    if (inflight_i[c]) return StateInflight;
    if (first) return StateRowStart;
    if (!head_valid_i[c]) return StateIndex;
    if (!head_xready_i[c]) return StateXLine;
    return StateAData;
  endfunction

  task automatic clear_counts();
    cycles = 0;
    for (int s = 0; s < NumStates; s++) begin
      unit_count[s] = 0;
      ctx_count[s]  = 0;
    end
  endtask

  task automatic report();
    real   total;
    string line;
    total = (cycles == 0) ? 1.0 : real'(cycles);
    line = $sformatf(
        "PERF spmv_stall_unit%0d cycles=%0d count=%0d rate=%0.3f out_full=%0.3f",
        unit_index,
        cycles,
        unit_count[StateIssue],
        real'(unit_count[StateIssue]) / total,
        real'(unit_count[StateOutFull]) / total
    );
    line = {
      line,
      $sformatf(
          " wait_inflight=%0.3f wait_a=%0.3f wait_x=%0.3f wait_idx=%0.3f",
          real'(unit_count[StateInflight]) / total,
          real'(unit_count[StateAData]) / total,
          real'(unit_count[StateXLine]) / total,
          real'(unit_count[StateIndex]) / total
      )
    };
    line = {
      line,
      $sformatf(
          " wait_row_start=%0.3f ctx_inflight=%0.2f ctx_a=%0.2f ctx_x=%0.2f",
          real'(unit_count[StateRowStart]) / total,
          real'(ctx_count[StateInflight]) / total,
          real'(ctx_count[StateAData]) / total,
          real'(ctx_count[StateXLine]) / total
      )
    };
    line = {
      line,
      $sformatf(
          " ctx_idx=%0.2f ctx_row_start=%0.2f ctx_empty=%0.2f ctx_ready=%0.2f",
          real'(ctx_count[StateIndex]) / total,
          real'(ctx_count[StateRowStart]) / total,
          real'(ctx_count[StateEmpty]) / total,
          real'(ctx_count[StateIssue]) / total
      )
    };
    line = {line, $sformatf(" wait_empty=%0.3f", real'(unit_count[StateEmpty]) / total)};
    $display("%s", line);
  endtask

  initial clear_counts();

  always @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      busy_q <= 1'b0;
      clear_counts();
    end else begin
      busy_q <= busy_i;
      if (busy_i) begin
        state_e blocker;
        cycles++;
        blocker = StateEmpty;
        for (int c = 0; c < NumCtx; c++) begin
          state_e s;
          s = ctx_state(c);
          ctx_count[s]++;
          if (s < blocker) blocker = s;
        end
        if (pick_valid_i && pick_ready_i) begin
          unit_count[StateIssue]++;
        end else if (pick_valid_i) begin
          unit_count[StateOutFull]++;
        end else begin
          unit_count[(blocker==StateIssue)?StateEmpty : blocker]++;
        end
      end
      if (busy_q && !busy_i) begin
        if (unit_count[StateIssue] >= MinProducts) report();
        clear_counts();
      end
    end
  end

endmodule

bind irz_spmv_unit irz_tb_spmv_stall #(
    .NumCtx(NumCtx),
    .BlkW  (irz_pkg::BlkIdxW)
) u_tb_stall (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .clear_i      (clear_i),
    .busy_i       (busy_o),
    .valid_i      (u_ctx.valid_q),
    .finish_i     (u_ctx.finish_q),
    .inflight_i   (u_ctx.inflight_q),
    .blk_i        (u_ctx.blk_q),
    .head_valid_i (u_idx_buf.head_valid_q),
    .head_xready_i(u_idx_buf.head_xready_q & u_idx_buf.head_xhave_q),
    .ready_i      (u_ctx.ready),
    .pick_valid_i (pick_valid),
    .pick_ready_i (pick_ready)
);
