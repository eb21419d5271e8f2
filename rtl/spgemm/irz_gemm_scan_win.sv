module irz_gemm_scan_win #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg
) (
    input  logic                                                            clk_i,
    input  logic                                                            rst_ni,
    input  logic                                                            start_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  irz_pkg::irz_cmd_t                                               cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                            kill_i,
    output logic                                                            busy_o,
    input  logic                         [irz_gemm_scan_pkg::PanelColW-1:0] panel_cols_i,
    input  irz_gemm_scan_pkg::pos_t                                         block_limit_i,
    input  logic                                                            sum_valid_i,
    output logic                                                            sum_ready_o,
    input  irz_gemm_scan_pkg::row_sum_t                                     sum_i,
    output logic                                                            dec_valid_o,
    input  logic                                                            dec_ready_i,
    output irz_gemm_scan_pkg::decision_t                                    dec_o
);

  import irz_pkg::*;
  import irz_gemm_scan_pkg::*;

  typedef enum logic [1:0] {
    StateTake,
    StateEval,
    StatePanel,
    StateFinal
  } state_e;

  state_e                    state_q;
  logic                      open_q;
  logic      [  BlkDimW-1:0] row0_q;
  logic      [ WinRowsW-1:0] rows_q;
  logic                      has_q;
  col_t                      min_q;
  col_t                      max_q;
  pos_t                      a_first_q;
  logic      [    BlkIdxW:0] a_count_q;
  row_sum_t                  row_q;
  logic                      cand_has_q;
  col_t                      cand_min_q;
  col_t                      cand_max_q;
  logic      [ WinRowsW-1:0] cand_rows_q;
  logic      [    BlkIdxW:0] cand_count_q;

  logic      [  BlkDimW-1:0] last_row_q;
  logic                      row_last;
  logic                      row_panel;
  logic      [  WinLogW-1:0] cand_wlog;
  logic      [PanelColW-1:0] cand_cols;
  logic                      fits;
  decision_t                 close_dec;
  decision_t                 panel_dec;
  logic                      absorb;
  logic                      open_row;

  assign sum_ready_o = (state_q == StateTake);

  // last block row of A
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_row_q <= '0;
    end else if (start_i) begin
      last_row_q <= cmd_i.mb - 1'b1;
    end
  end

  // fit of the open window extended by the row
  assign row_last = (row_q.row == last_row_q);
  assign row_panel = row_q.has_ext && (PanelColW'(row_q.max_col - floor8(
      row_q.min_col
  )) >= panel_cols_i);
  assign cand_wlog = win_log(cand_rows_q);
  assign cand_cols = panel_cols_i >> cand_wlog;
  assign fits = (32'(cand_rows_q) <= Cfg.MaxWindowRows) &&
      (cand_count_q <= (BlkIdxW + 1)'(block_limit_i)) &&
      (!cand_has_q || (PanelColW'(cand_max_q - floor8(
      cand_min_q
  )) < cand_cols));

  assign close_dec = '{
          panel: 1'b0,
          row0: row0_q,
          rows: rows_q,
          wlog: win_log(rows_q),
          col_base: has_q ? floor8(min_q) : '0,
          max_col: max_q,
          a_first: a_first_q,
          a_count: pos_t'(a_count_q)
      };
  assign panel_dec = '{
          panel: 1'b1,
          row0: row_q.row,
          rows: WinRowsW'(1),
          wlog: '0,
          col_base: floor8(row_q.min_col),
          max_col: row_q.max_col,
          a_first: row_q.first,
          a_count: row_q.count
      };

  always_comb begin
    dec_valid_o = 1'b0;
    dec_o = close_dec;
    absorb = 1'b0;
    open_row = 1'b0;
    case (state_q)
      StateEval: begin
        if (row_panel) begin
          dec_valid_o = 1'b1;
          dec_o = open_q ? close_dec : panel_dec;
        end else if (open_q && !fits) begin
          dec_valid_o = 1'b1;
          open_row = dec_ready_i;
        end else if (open_q) begin
          absorb = 1'b1;
        end else begin
          open_row = 1'b1;
        end
      end
      StatePanel: begin
        dec_valid_o = 1'b1;
        dec_o = panel_dec;
      end
      StateFinal: begin
        dec_valid_o = 1'b1;
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StateTake;
      open_q  <= 1'b0;
    end else if (kill_i || start_i) begin
      state_q <= StateTake;
      open_q  <= 1'b0;
    end else begin
      case (state_q)
        StateTake: begin
          if (sum_valid_i) begin
            state_q <= StateEval;
          end
        end
        StateEval: begin
          if (row_panel) begin
            if (dec_ready_i) begin
              state_q <= open_q ? StatePanel : StateTake;
              open_q  <= 1'b0;
            end
          end else if (!open_q || fits || dec_ready_i) begin
            open_q  <= 1'b1;
            state_q <= row_last ? StateFinal : StateTake;
          end
        end
        StatePanel: begin
          if (dec_ready_i) begin
            state_q <= StateTake;
          end
        end
        StateFinal: begin
          if (dec_ready_i) begin
            open_q  <= 1'b0;
            state_q <= StateTake;
          end
        end
        default: begin
          state_q <= StateTake;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if ((state_q == StateTake) && sum_valid_i) begin
      row_q <= sum_i;
      cand_has_q <= has_q || sum_i.has_ext;
      cand_min_q <= (!has_q || (sum_i.has_ext && (sum_i.min_col < min_q))) ? sum_i.min_col : min_q;
      cand_max_q <= (!has_q || (sum_i.has_ext && (sum_i.max_col > max_q))) ? sum_i.max_col : max_q;
      cand_rows_q <= rows_q + 1'b1;
      cand_count_q <= a_count_q + (BlkIdxW + 1)'(sum_i.count);
    end
    if (absorb) begin
      rows_q <= cand_rows_q;
      has_q <= cand_has_q;
      min_q <= cand_min_q;
      max_q <= cand_max_q;
      a_count_q <= cand_count_q;
    end else if (open_row) begin
      row0_q <= row_q.row;
      rows_q <= WinRowsW'(1);
      has_q <= row_q.has_ext;
      min_q <= row_q.min_col;
      max_q <= row_q.max_col;
      a_first_q <= row_q.first;
      a_count_q <= (BlkIdxW + 1)'(row_q.count);
    end
  end

  assign busy_o = (state_q != StateTake) || open_q;

`ifndef SYNTHESIS
  property p_dec_hold;
    @(posedge clk_i) disable iff (!rst_ni || kill_i || start_i)
    dec_valid_o && !dec_ready_i |=> dec_valid_o && $stable(
        dec_o
    );
  endproperty
  assert property (p_dec_hold);

  property p_rows_bound;
    @(posedge clk_i) disable iff (!rst_ni) open_q |-> (32'(rows_q) <= Cfg.MaxWindowRows);
  endproperty
  assert property (p_rows_bound);
`endif

endmodule
