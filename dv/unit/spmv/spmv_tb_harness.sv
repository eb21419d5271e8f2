// metadata fetcher and spmv path against memory, array and write models
module spmv_tb_harness #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg,
    parameter bit Large = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i
);

  import irz_pkg::*;
  import spmv_tb_pkg::*;

  localparam int unsigned NumUnits = Cfg.NumUnits;

  typedef struct {
    int         m;
    int         k;
    irz_dtype_e dtype;
    int         permille;
    int         empty_pct;
    bit         long_row;
    int         alpha;
    int         beta;
    bit         beta_neg_zero;
    int         err_mode;
    int         kill_after;
    bit         perf;
  } case_t;

  localparam int ErrNone = 0;
  localparam int ErrRowFirst = 1;
  localparam int ErrRowOrder = 2;
  localparam int ErrRowLast = 3;
  localparam int ErrColRange = 4;
  localparam int ErrColOrder = 5;

  logic                              cmd_start;
  irz_cmd_t                          cmd;
  logic                              kill;
  logic                              meta_idle;
  logic                              path_idle;
  logic                              err_valid;
  irz_err_t                          err;
  logic                              flag_invalid;
  logic                              flag_overflow;

  logic                              row_req_valid;
  logic                              row_req_ready;
  irz_rd_req_t                       row_req;
  logic                              row_rsp_valid;
  logic                              row_rsp_ready;
  irz_rd_rsp_t                       row_rsp;
  logic                              idx_req_valid;
  logic                              idx_req_ready;
  irz_rd_req_t                       idx_req;
  logic                              idx_rsp_valid;
  logic                              idx_rsp_ready;
  irz_rd_rsp_t                       idx_rsp;
  logic                              spmv_row_valid;
  logic                              spmv_row_ready;
  irz_spmv_row_t                     spmv_row;
  logic                              spmv_idx_req_valid;
  logic                              spmv_idx_req_ready;
  irz_spmv_idx_req_t                 spmv_idx_req;
  logic                              spmv_idx_valid;
  logic                              spmv_idx_ready;
  irz_spmv_idx_beat_t                spmv_idx;
  logic               [NumUnits-1:0] a_req_valid;
  logic               [NumUnits-1:0] a_req_ready;
  irz_rd_req_t                       a_req              [NumUnits];
  logic               [NumUnits-1:0] a_rsp_valid;
  logic               [NumUnits-1:0] a_rsp_ready;
  irz_rd_rsp_t                       a_rsp              [NumUnits];
  logic               [         1:0] x_req_valid;
  logic               [         1:0] x_req_ready;
  irz_rd_req_t                       x_req              [       2];
  logic               [         1:0] x_rsp_valid;
  logic               [         1:0] x_rsp_ready;
  irz_rd_rsp_t                       x_rsp              [       2];
  logic                              yold_req_valid;
  logic                              yold_req_ready;
  irz_rd_req_t                       yold_req;
  logic                              yold_rsp_valid;
  logic                              yold_rsp_ready;
  irz_rd_rsp_t                       yold_rsp;
  logic               [NumUnits-1:0] prod_valid;
  logic               [NumUnits-1:0] prod_ready;
  irz_spmv_prod_t                    prod               [NumUnits];
  logic               [ RawVecW-1:0] prod_sum           [NumUnits];
  logic               [NumUnits-1:0] res_valid;
  irz_spmv_sum_t                     res                [NumUnits];
  logic                              y_valid;
  logic                              y_ready;
  irz_wr_beat_t                      y_beat;
  int unsigned                       y_beats;
  axi_addr_t                         region_base;
  axi_addr_t                         region_limit;

  irz_meta_fetch #(
      .Cfg(Cfg)
  ) u_meta (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cmd_start_i         (cmd_start),
      .cmd_i               (cmd),
      .kill_i              (kill),
      .idle_o              (meta_idle),
      .err_valid_o         (err_valid),
      .err_o               (err),
      .row_rd_req_valid_o  (row_req_valid),
      .row_rd_req_ready_i  (row_req_ready),
      .row_rd_req_o        (row_req),
      .row_rd_rsp_valid_i  (row_rsp_valid),
      .row_rd_rsp_ready_o  (row_rsp_ready),
      .row_rd_rsp_i        (row_rsp),
      .idx_rd_req_valid_o  (idx_req_valid),
      .idx_rd_req_ready_i  (idx_req_ready),
      .idx_rd_req_o        (idx_req),
      .idx_rd_rsp_valid_i  (idx_rsp_valid),
      .idx_rd_rsp_ready_o  (idx_rsp_ready),
      .idx_rd_rsp_i        (idx_rsp),
      .spmv_row_valid_o    (spmv_row_valid),
      .spmv_row_ready_i    (spmv_row_ready),
      .spmv_row_o          (spmv_row),
      .spmv_idx_req_valid_i(spmv_idx_req_valid),
      .spmv_idx_req_ready_o(spmv_idx_req_ready),
      .spmv_idx_req_i      (spmv_idx_req),
      .spmv_idx_valid_o    (spmv_idx_valid),
      .spmv_idx_ready_i    (spmv_idx_ready),
      .spmv_idx_o          (spmv_idx)
  );

  irz_spmv_path #(
      .Cfg(Cfg)
  ) u_path (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cmd_start_i        (cmd_start),
      .cmd_i              (cmd),
      .kill_i             (kill),
      .idle_o             (path_idle),
      .flag_invalid_o     (flag_invalid),
      .flag_overflow_o    (flag_overflow),
      .row_valid_i        (spmv_row_valid),
      .row_ready_o        (spmv_row_ready),
      .row_i              (spmv_row),
      .idx_req_valid_o    (spmv_idx_req_valid),
      .idx_req_ready_i    (spmv_idx_req_ready),
      .idx_req_o          (spmv_idx_req),
      .idx_valid_i        (spmv_idx_valid),
      .idx_ready_o        (spmv_idx_ready),
      .idx_i              (spmv_idx),
      .a_rd_req_valid_o   (a_req_valid),
      .a_rd_req_ready_i   (a_req_ready),
      .a_rd_req_o         (a_req),
      .a_rd_rsp_valid_i   (a_rsp_valid),
      .a_rd_rsp_ready_o   (a_rsp_ready),
      .a_rd_rsp_i         (a_rsp),
      .x_rd_req_valid_o   (x_req_valid),
      .x_rd_req_ready_i   (x_req_ready),
      .x_rd_req_o         (x_req),
      .x_rd_rsp_valid_i   (x_rsp_valid),
      .x_rd_rsp_ready_o   (x_rsp_ready),
      .x_rd_rsp_i         (x_rsp),
      .yold_rd_req_valid_o(yold_req_valid),
      .yold_rd_req_ready_i(yold_req_ready),
      .yold_rd_req_o      (yold_req),
      .yold_rd_rsp_valid_i(yold_rsp_valid),
      .yold_rd_rsp_ready_o(yold_rsp_ready),
      .yold_rd_rsp_i      (yold_rsp),
      .spmv_valid_o       (prod_valid),
      .spmv_ready_i       (prod_ready),
      .spmv_prod_o        (prod),
      .spmv_sum_o         (prod_sum),
      .spmv_res_valid_i   (res_valid),
      .spmv_res_i         (res),
      .y_wr_valid_o       (y_valid),
      .y_wr_ready_i       (y_ready),
      .y_wr_o             (y_beat),
      .cblk_valid_i       (1'b0),
      .cblk_ready_o       (),
      .cblk_i             ('0)
  );

  // memory clients through the read engine, so the ID quotas, reorder slots and port sharing of the
  // design apply
  localparam int unsigned NumPorts = Cfg.NumRdPorts;

  logic        [NumRdClients-1:0] rd_req_valid;
  logic        [NumRdClients-1:0] rd_req_ready;
  irz_rd_req_t                    rd_req       [NumRdClients];
  logic        [NumRdClients-1:0] rd_rsp_valid;
  logic        [NumRdClients-1:0] rd_rsp_ready;
  irz_rd_rsp_t                    rd_rsp       [NumRdClients];
  axi_rd_req_t                    axi_req      [    NumPorts];
  axi_rd_rsp_t                    axi_rsp      [    NumPorts];
  logic                           rd_idle;
  logic                           rd_err_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  irz_err_t                       rd_err;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    rd_req_valid = '0;
    rd_rsp_ready = '1;
    for (int c = 0; c < NumRdClients; c++) begin
      rd_req[c] = '0;
    end
    rd_req_valid[RdMetaRow] = row_req_valid;
    rd_req[RdMetaRow] = row_req;
    rd_rsp_ready[RdMetaRow] = row_rsp_ready;
    rd_req_valid[RdMetaIdx] = idx_req_valid;
    rd_req[RdMetaIdx] = idx_req;
    rd_rsp_ready[RdMetaIdx] = idx_rsp_ready;
    for (int u = 0; u < NumUnits; u++) begin
      rd_req_valid[RdSpmvA0+u] = a_req_valid[u];
      rd_req[RdSpmvA0+u] = a_req[u];
      rd_rsp_ready[RdSpmvA0+u] = a_rsp_ready[u];
    end
    for (int c = 0; c < 2; c++) begin
      rd_req_valid[RdGather0+c] = x_req_valid[c];
      rd_req[RdGather0+c] = x_req[c];
      rd_rsp_ready[RdGather0+c] = x_rsp_ready[c];
    end
    rd_req_valid[RdYOld] = yold_req_valid;
    rd_req[RdYOld] = yold_req;
    rd_rsp_ready[RdYOld] = yold_rsp_ready;
  end

  assign row_req_ready = rd_req_ready[RdMetaRow];
  assign row_rsp_valid = rd_rsp_valid[RdMetaRow];
  assign row_rsp = rd_rsp[RdMetaRow];
  assign idx_req_ready = rd_req_ready[RdMetaIdx];
  assign idx_rsp_valid = rd_rsp_valid[RdMetaIdx];
  assign idx_rsp = rd_rsp[RdMetaIdx];
  for (genvar u = 0; u < NumUnits; u++) begin : gen_a_rsp
    assign a_req_ready[u] = rd_req_ready[RdSpmvA0+u];
    assign a_rsp_valid[u] = rd_rsp_valid[RdSpmvA0+u];
    assign a_rsp[u] = rd_rsp[RdSpmvA0+u];
  end
  for (genvar c = 0; c < 2; c++) begin : gen_x_rsp
    assign x_req_ready[c] = rd_req_ready[RdGather0+c];
    assign x_rsp_valid[c] = rd_rsp_valid[RdGather0+c];
    assign x_rsp[c] = rd_rsp[RdGather0+c];
  end
  assign yold_req_ready = rd_req_ready[RdYOld];
  assign yold_rsp_valid = rd_rsp_valid[RdYOld];
  assign yold_rsp = rd_rsp[RdYOld];

  irz_rd_engine #(
      .Cfg(Cfg)
  ) u_rd (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .kill_i     (kill),
      .idle_o     (rd_idle),
      .err_valid_o(rd_err_valid),
      .err_o      (rd_err),
      .req_valid_i(rd_req_valid),
      .req_ready_o(rd_req_ready),
      .req_i      (rd_req),
      .rsp_valid_o(rd_rsp_valid),
      .rsp_ready_i(rd_rsp_ready),
      .rsp_o      (rd_rsp),
      .axi_req_o  (axi_req),
      .axi_rsp_i  (axi_rsp)
  );

  for (genvar p = 0; p < NumPorts; p++) begin : gen_port
    spmv_tb_axi_rd #(
        .NumIds(Cfg.RdIds)
    ) u_mem (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .axi_req_i(axi_req[p]),
        .axi_rsp_o(axi_rsp[p])
    );
  end

  always @(posedge clk_i) begin
    if (rst_ni && rd_err_valid) begin
      $fatal(1, "read engine reported an error without an error response");
    end
  end

  spmv_tb_array #(
      .Cfg(Cfg)
  ) u_array (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .kill_i     (kill),
      .dtype_i    (irz_dtype_e'(cmd.desc.dtype)),
      .valid_i    (prod_valid),
      .ready_o    (prod_ready),
      .prod_i     (prod),
      .sum_i      (prod_sum),
      .res_valid_o(res_valid),
      .res_o      (res)
  );

  spmv_tb_wr u_sink (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .kill_i        (kill),
      .region_base_i (region_base),
      .region_limit_i(region_limit),
      .valid_i       (y_valid),
      .ready_o       (y_ready),
      .beat_i        (y_beat),
      .beats_o       (y_beats)
  );


  // occupancy counters of unit 0, printed with a throughput case
  longint unsigned stat_cycles;
  longint unsigned stat_busy;
  longint unsigned stat_ready;
  longint unsigned stat_inflight;
  longint unsigned stat_no_head;
  longint unsigned stat_no_x;
  longint unsigned stat_look_wait;
  longint unsigned stat_look_idle;
  longint unsigned stat_prod;
  longint unsigned stat_idx_reqs;
  longint unsigned stat_idx_count;
  longint unsigned stat_idx_wait;
  longint unsigned stat_idx_tags;
  longint unsigned stat_rsp_valid;
  longint unsigned stat_rsp_blocked;
  longint unsigned stat_beat_blocked;

  always @(posedge clk_i) begin
    if (enable_i && !meta_idle) begin
      stat_cycles++;
      stat_busy += $countones(u_path.gen_unit[0].u_unit.u_ctx.valid_q);
      stat_ready += $countones(u_path.gen_unit[0].u_unit.u_ctx.ready);
      stat_inflight += $countones(u_path.gen_unit[0].u_unit.u_ctx.inflight_q);
      stat_no_head += $countones(
          u_path.gen_unit[0].u_unit.u_ctx.valid_q & ~u_path.gen_unit[0].u_unit.u_idx_buf.head_valid_q
      );
      stat_no_x += $countones(
          u_path.gen_unit[0].u_unit.u_idx_buf.head_valid_q &
                              ~u_path.gen_unit[0].u_unit.u_idx_buf.head_xready_q
      );
      stat_look_wait += (u_path.look_valid[0] && !u_path.look_grant[0]);
      stat_look_idle += !u_path.look_valid[0];
      stat_prod += (prod_valid[0] && prod_ready[0]);
      stat_idx_reqs += (spmv_idx_req_valid && spmv_idx_req_ready);
      stat_idx_count += (spmv_idx_req_valid && spmv_idx_req_ready) ? spmv_idx_req.count : 0;
      stat_idx_wait += (spmv_idx_req_valid && !spmv_idx_req_ready);
      stat_idx_tags += u_meta.u_colidx.tag_count;
      stat_rsp_valid += idx_rsp_valid;
      stat_rsp_blocked += (idx_rsp_valid && !idx_rsp_ready);
      stat_beat_blocked += (spmv_idx_valid && !spmv_idx_ready);
    end
  end

  task automatic print_stats();
    $display(
        "STATS unit0 cycles=%0d busy=%0.2f ready=%0.2f inflight=%0.2f no_head=%0.2f no_x=%0.2f look_wait=%0.2f look_idle=%0.2f prod=%0.2f",
        stat_cycles, real'(stat_busy) / stat_cycles, real'(stat_ready) / stat_cycles,
        real'(stat_inflight) / stat_cycles, real'(stat_no_head) / stat_cycles,
        real'(stat_no_x) / stat_cycles, real'(stat_look_wait) / stat_cycles,
        real'(stat_look_idle) / stat_cycles, real'(stat_prod) / stat_cycles);
    $display("STATS index requests=%0d indices=%0d wait=%0.2f outstanding=%0.2f", stat_idx_reqs,
             stat_idx_count, real'(stat_idx_wait) / stat_cycles,
             real'(stat_idx_tags) / stat_cycles);
    $display("STATS index beats valid=%0.3f blocked=%0.3f delivery_blocked=%0.3f",
             real'(stat_rsp_valid) / stat_cycles, real'(stat_rsp_blocked) / stat_cycles,
             real'(stat_beat_blocked) / stat_cycles);
  endtask

  // case data
  localparam axi_addr_t RowptrBase = 64'h0000_0001_0000_0000;
  localparam axi_addr_t ColidxBase = 64'h0000_0002_0000_0000;
  localparam axi_addr_t ValuesBase = 64'h0000_0003_0000_0000;
  localparam axi_addr_t XBase = 64'h0000_0004_0000_0000;
  localparam axi_addr_t YBase = 64'h0000_0005_0000_0000;
  localparam int GuardBytes = 320;

  longint unsigned        rowptr          [];
  int unsigned            colidx          [$         ];
  axi_addr_t              rp_addr;
  axi_addr_t              ci_addr;
  logic            [ 7:0] guard_before    [GuardBytes];
  logic            [ 7:0] guard_after     [GuardBytes];
  logic            [63:0] expect_y        [];
  int                     err_expect_code;
  axi_addr_t              err_expect_addr;
  bit                     err_seen;
  irz_err_t               err_got;
  int unsigned            cases_run;

  always @(posedge clk_i) begin
    if (enable_i && err_valid) begin
      if (err_seen) begin
        $display("note: further error event %0d at %h", err.code, err.addr);
      end else begin
        err_seen = 1'b1;
        err_got  = err;
      end
    end
  end

  function automatic int small_value(irz_dtype_e t);
    if (t == TypeInt8) begin
      return int'($urandom % 256) - 128;
    end
    return int'($urandom % 7) - 3;
  endfunction

  function automatic logic [63:0] pad_value(irz_dtype_e t);
    case (t)
      TypeFp64: return 64'h7FF0_0000_0000_0001;
      TypeFp32: return 64'h7F80_0001;
      TypeBf16: return 64'h7F81;
      default:  return 64'($urandom);
    endcase
  endfunction

  task automatic build_case(input case_t c);
    int mb;
    int kb;
    int e;
    int o;
    int long_row;
    real xv[];
    int xi[];
    longint unsigned nnz;
    axi_addr_t yaddr;
    mem.delete();
    mb = (c.m + 3) / 4;
    kb = (c.k + 3) / 4;
    e = elem_bytes_in(c.dtype);
    o = elem_bytes_out(c.dtype);
    rowptr = new[mb + 1];
    colidx.delete();
    long_row = c.long_row ? int'($urandom % mb) : -1;
    rp_addr = RowptrBase + 8 * ($urandom % 8);
    ci_addr = ColidxBase + 4 * ($urandom % 16);

    // x with padding elements that would poison a sum
    xi = new[kb * 4];
    for (int j = 0; j < kb * 4; j++) begin
      xi[j] = small_value(c.dtype);
      mem_put(XBase + j * e, (j < c.k) ? encode_in(c.dtype, xi[j]) : pad_value(c.dtype), e);
    end

    // structure and values
    rowptr[0] = 0;
    nnz = 0;
    expect_y = new[c.m];
    for (int r = 0; r < mb; r++) begin
      longint signed isum[4];
      real rsum[4];
      bit empty;
      empty = (int'($urandom % 100) < c.empty_pct);
      for (int i = 0; i < 4; i++) begin
        isum[i] = 0;
        rsum[i] = 0.0;
      end
      for (int j = 0; j < kb; j++) begin
        bit take;
        take = (r == long_row) || (!empty && (int'($urandom % 1000) < c.permille));
        if (take) begin
          axi_addr_t vaddr;
          logic [RawBlockW-1:0] blk;
          blk   = '0;
          vaddr = ValuesBase + nnz * 16 * e;
          for (int i = 0; i < 4; i++) begin
            for (int kk = 0; kk < 4; kk++) begin
              int v;
              logic [63:0] bits;
              v = small_value(c.dtype);
              if (j * 4 + kk < c.k) begin
                bits = encode_in(c.dtype, v);
                if (c.dtype == TypeInt8) begin
                  isum[i] = longint'(32'(isum[i] + v * xi[j*4+kk]));
                end else begin
                  rsum[i] = real'(v) * real'(xi[j*4+kk]) + rsum[i];
                end
              end else begin
                bits = pad_value(c.dtype);
              end
              for (int b = 0; b < e; b++) begin
                blk[8*(e*(4*i+kk)+b)+:8] = bits[8*b+:8];
              end
            end
          end
          for (int w = 0; w < (16 * e + 63) / 64; w++) begin
            axi_addr_t waddr;
            axi_strb_t wstrb;
            waddr = vaddr + 64 * w;
            wstrb = (e >= 4) ? '1 : ((AxiStrbW'(1) << (16 * e)) - 1'b1) << waddr[5:0];
            mem_write({waddr[63:6], 6'd0}, AxiDataW'(blk[512*w+:512]) << {waddr[5:0], 3'd0}, wstrb);
          end
          colidx.push_back(j);
          nnz++;
        end
      end
      rowptr[r+1] = nnz;
      for (int i = 0; i < 4; i++) begin
        if (r * 4 + i < c.m) begin
          int yold;
          yold  = small_value(c.dtype);
          yaddr = YBase + (r * 4 + i) * o;
          if (c.dtype == TypeInt8) begin
            yold = int'($urandom);
            mem_put(yaddr, 64'(yold), 4);
            expect_y[r*4+i] = 64'(32'(32'(c.alpha) * 32'(isum[i]) + 32'(c.beta) * 32'(yold)));
          end else begin
            real y;
            mem_put(yaddr, encode_out(c.dtype, real'(yold)), o);
            if (c.beta == 0) begin
              y = real'(c.alpha) * rsum[i] + (-0.0);
            end else begin
              real t;
              t = real'(c.beta) * real'(yold) + (-0.0);
              y = real'(c.alpha) * rsum[i] + t;
            end
            expect_y[r*4+i] = encode_out(c.dtype, y);
          end
        end
      end
    end

    // guard bytes around y
    for (int b = 0; b < GuardBytes; b++) begin
      guard_before[b] = 8'($urandom);
      guard_after[b]  = 8'($urandom);
      mem_put_byte(YBase - GuardBytes + b, guard_before[b]);
      mem_put_byte(YBase + c.m * o + b, guard_after[b]);
    end

    // metadata with an optional fault
    err_expect_code = StatusOk;
    err_expect_addr = '0;
    case (c.err_mode)
      ErrRowFirst: begin
        rowptr[0] = 1;
        err_expect_code = StatusBadRowptr;
        err_expect_addr = rp_addr;
      end
      ErrRowOrder: begin
        for (int r = 1; r < mb; r++) begin
          if (rowptr[r] > 0) begin
            rowptr[r+1] = rowptr[r] - 1;
            err_expect_code = StatusBadRowptr;
            err_expect_addr = rp_addr + 8 * (r + 1);
            break;
          end
        end
      end
      ErrRowLast: begin
        rowptr[mb] = nnz + 1;
        err_expect_code = StatusBadRowptr;
        err_expect_addr = rp_addr + 8 * mb;
      end
      ErrColRange: begin
        for (int r = 0; r < mb; r++) begin
          if (rowptr[r+1] > rowptr[r]) begin
            colidx[rowptr[r+1]-1] = kb + ($urandom % 3);
            err_expect_code = StatusBadColidx;
            err_expect_addr = ci_addr + 4 * (rowptr[r+1] - 1);
            break;
          end
        end
      end
      ErrColOrder: begin
        for (int r = 0; r < mb; r++) begin
          if (rowptr[r+1] > rowptr[r] + 1) begin
            colidx[rowptr[r]+1] = colidx[rowptr[r]];
            err_expect_code = StatusBadColidx;
            err_expect_addr = ci_addr + 4 * (rowptr[r] + 1);
            break;
          end
        end
      end
      default: ;
    endcase
    for (int r = 0; r <= mb; r++) begin
      mem_put(rp_addr + 8 * r, rowptr[r], 8);
    end
    for (int j = 0; j < colidx.size(); j++) begin
      mem_put(ci_addr + 4 * j, 64'(colidx[j]), 4);
    end

    // descriptor
    cmd = '0;
    cmd.desc.opcode = OpSpmv;
    cmd.desc.dtype = c.dtype;
    cmd.desc.m = c.m;
    cmd.desc.k = c.k;
    cmd.desc.a_rowptr = rp_addr;
    cmd.desc.a_colidx = ci_addr;
    cmd.desc.a_values = ValuesBase;
    cmd.desc.a_nnz = nnz;
    cmd.desc.b_rowptr = XBase;
    cmd.desc.c_rowptr = YBase;
    if (c.dtype == TypeFp64) begin
      cmd.desc.b_values = $realtobits(real'(c.alpha));
      cmd.desc.b_nnz = (c.beta == 0) ? (c.beta_neg_zero ? 64'h8000_0000_0000_0000 : 64'd0) :
          $realtobits(real'(c.beta));
    end else if (c.dtype == TypeInt8) begin
      cmd.desc.b_values = 64'(32'(c.alpha));
      cmd.desc.b_nnz = 64'(32'(c.beta));
    end else begin
      cmd.desc.b_values = 64'($shortrealtobits(shortreal'(c.alpha)));
      cmd.desc.b_nnz = (c.beta == 0) ? (c.beta_neg_zero ? 64'h8000_0000 : 64'd0) :
          64'($shortrealtobits(shortreal'(c.beta)));
    end
    cmd.mb = BlkDimW'(mb);
    cmd.kb = BlkDimW'(kb);
    cmd.nb = '0;
    region_base = YBase;
    region_limit = YBase + c.m * o - 1;
  endtask

  task automatic check_y(input case_t c, input string name);
    int o;
    o = elem_bytes_out(c.dtype);
    for (int i = 0; i < c.m; i++) begin
      logic [63:0] got;
      logic [63:0] want;
      got  = mem_get(YBase + i * o, o);
      want = (o == 8) ? expect_y[i] : (expect_y[i] & 64'hFFFF_FFFF);
      if (got != want) begin
        $fatal(1, "%s: y[%0d] = %h, expected %h", name, i, got, want);
      end
    end
    for (int b = 0; b < GuardBytes; b++) begin
      if (mem_byte(YBase - GuardBytes + b) != guard_before[b]) begin
        $fatal(1, "%s: guard byte %0d before y changed", name, b);
      end
      if (mem_byte(YBase + c.m * o + b) != guard_after[b]) begin
        $fatal(1, "%s: guard byte %0d after y changed", name, b);
      end
    end
  endtask

  task automatic wait_idle(input string name, input longint unsigned limit);
    longint unsigned waited;
    waited = 0;
    while (!(meta_idle && path_idle)) begin
      @(posedge clk_i);
      waited++;
      if (waited > limit) begin
        $fatal(1, "%s: watchdog, not idle after %0d cycles", name, limit);
      end
      if (err_seen && (err_expect_code == StatusOk)) begin
        $fatal(1, "%s: unexpected error %0d at %h", name, err_got.code, err_got.addr);
      end
      if (err_seen && (err_expect_code != StatusOk)) begin
        break;
      end
    end
  endtask

  task automatic do_kill(input string name);
    int waited;
    @(negedge clk_i);
    kill   = 1'b1;
    waited = 0;
    do begin
      @(posedge clk_i);
      waited++;
      if (waited > 1000) begin
        $fatal(1, "%s: not idle 1000 cycles into the kill", name);
      end
    end while (!(meta_idle && path_idle && rd_idle));
    @(negedge clk_i);
    kill = 1'b0;
  endtask

  task automatic run_case(input case_t c, input string name);
    longint unsigned start_cycle;
    longint unsigned cycles;
    longint unsigned limit;
    build_case(c);
    err_seen = 1'b0;
    limit = 20000 + 400 * longint'(rowptr[(c.m+3)/4] + (c.m + 3) / 4);
    @(negedge clk_i);
    cmd_start = 1'b1;
    @(negedge clk_i);
    cmd_start   = 1'b0;
    start_cycle = tb_cycle;
    // the fetcher and the path take the start through their boundary registers
    @(negedge clk_i);
    if (meta_idle || path_idle) begin
      $fatal(1, "%s: not busy after the start", name);
    end
    if (c.kill_after != 0) begin
      repeat (c.kill_after) @(posedge clk_i);
      do_kill(name);
      cases_run++;
      return;
    end
    wait_idle(name, limit);
    cycles = tb_cycle - start_cycle;
    if (err_expect_code != StatusOk) begin
      if (!err_seen) begin
        $fatal(1, "%s: expected error %0d at %h, saw none", name, err_expect_code, err_expect_addr);
      end
      if ((err_got.code != irz_status_e'(err_expect_code)) || (err_got.addr != err_expect_addr)) begin
        $fatal(1, "%s: error %0d at %h, expected %0d at %h", name, err_got.code, err_got.addr,
               err_expect_code, err_expect_addr);
      end
      do_kill(name);
    end else begin
      check_y(c, name);
      if (flag_invalid || flag_overflow) begin
        $fatal(1, "%s: flags raised on integer-valued data", name);
      end
      if (c.perf) begin
        $display("PERF %s blocks=%0d cycles=%0d blocks_per_cycle_per_unit=%0.3f", name,
                 rowptr[(c.m+3)/4], cycles,
                 real'(rowptr[(c.m+3)/4]) / real'(cycles) / real'(NumUnits));
        print_stats();
      end
    end
    cases_run++;
  endtask

  function automatic case_t base_case(irz_dtype_e t);
    case_t c;
    c.m = 16;
    c.k = 16;
    c.dtype = t;
    c.permille = 300;
    c.empty_pct = 0;
    c.long_row = 0;
    c.alpha = (t == TypeInt8) ? int'($urandom) : int'($urandom % 5) - 2;
    c.beta = 0;
    c.beta_neg_zero = 0;
    c.err_mode = ErrNone;
    c.kill_after = 0;
    c.perf = 0;
    return c;
  endfunction

  function automatic int edge_dim();
    int dims[] = '{1, 2, 3, 4, 5, 7, 8, 9, 13, 17, 30, 33, 63, 66};
    return dims[$urandom%dims.size()];
  endfunction

  // scenarios
  initial begin
    string test;
    int unsigned seed;
    int unsigned cases;
    int dtype_arg;
    irz_dtype_e t;
    case_t c;
    cmd_start = 1'b0;
    kill = 1'b0;
    cmd = '0;
    region_base = '0;
    region_limit = '0;
    cases_run = 0;
    err_seen = 1'b0;
    // the first case starts after the reset pulse and the units' reset stage
    wait (rst_ni === 1'b0);
    wait (rst_ni === 1'b1);
    repeat (4) @(posedge clk_i);
    if (enable_i) begin
      if (!$value$plusargs("test=%s", test)) test = "random";
      if (!$value$plusargs("cases=%d", cases)) cases = 10;
      if (!$value$plusargs("dtype=%d", dtype_arg)) dtype_arg = -1;
      for (int n = 0; n < int'(cases); n++) begin
        t = (dtype_arg < 0) ? irz_dtype_e'($urandom % 4) : irz_dtype_e'(dtype_arg);
        c = base_case(t);
        case (test)
          "random": begin
            c.m = int'(rand_range(1, 120));
            c.k = int'(rand_range(1, 120));
            c.permille = int'(rand_range(20, 600));
            c.empty_pct = int'(rand_range(0, 30));
          end
          "edges": begin
            c.m = edge_dim();
            c.k = edge_dim();
            c.permille = int'(rand_range(200, 1000));
          end
          "empty_rows": begin
            c.m = int'(rand_range(8, 80));
            c.k = int'(rand_range(8, 80));
            c.empty_pct = (n % 3 == 0) ? 100 : 70;
          end
          "one_block": begin
            c.m = int'(rand_range(1, 40));
            c.k = int'(rand_range(1, 40));
            c.permille = 0;
            c.long_row = 1;
            if (c.k > 4) c.k = int'(rand_range(1, 4));
          end
          "dense": begin
            c.m = int'(rand_range(4, 33));
            c.k = int'(rand_range(4, 33));
            c.permille = 1000;
          end
          "long_rows": begin
            c.m = int'(rand_range(16, 48));
            c.k = int'(rand_range(300, 900));
            c.permille = 30;
            c.long_row = 1;
          end
          "beta": begin
            c.m = int'(rand_range(1, 90));
            c.k = int'(rand_range(1, 90));
            c.beta = (t == TypeInt8) ? int'($urandom) : int'($urandom % 5) - 2;
            c.beta_neg_zero = (c.beta == 0) && ($urandom % 2);
          end
          "bad_rowptr": begin
            c.m = int'(rand_range(9, 80));
            c.k = int'(rand_range(4, 80));
            c.permille = 200;
            c.err_mode = (n % 3 == 0) ? ErrRowFirst : ((n % 3 == 1) ? ErrRowOrder : ErrRowLast);
          end
          "bad_colidx": begin
            c.m = int'(rand_range(4, 80));
            c.k = int'(rand_range(8, 80));
            c.permille = 300;
            c.err_mode = (n % 2 == 0) ? ErrColRange : ErrColOrder;
          end
          "kill": begin
            c.m = int'(rand_range(20, 120));
            c.k = int'(rand_range(20, 120));
            c.permille = 300;
            c.kill_after = int'(rand_range(1, 400));
          end
          "perf": begin
            c.m = 8192;
            c.k = 8192;
            c.dtype = TypeFp32;
            c.alpha = 1;
            c.permille = 77;
            c.perf = 1;
          end
          default: $fatal(1, "unknown test %s", test);
        endcase
        if ((c.err_mode != ErrNone) && (c.m <= 4)) c.m = 9;
        run_case(c, $sformatf("%s case %0d (type %0d, m %0d, k %0d)", test, n, c.dtype, c.m, c.k));

        // the engine must run a clean command after a kill
        if ((c.kill_after != 0) || (c.err_mode != ErrNone)) begin
          case_t again;
          again   = base_case(t);
          again.m = int'(rand_range(1, 60));
          again.k = int'(rand_range(1, 60));
          run_case(again, $sformatf("%s recovery %0d", test, n));
        end
      end
      $display("spmv_tb: %0d commands, test %s", cases_run, test);
      $display("PASS");
      $finish;
    end
  end

endmodule
