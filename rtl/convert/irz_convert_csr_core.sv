module irz_convert_csr_core #(
    parameter int unsigned IdxBufBeats = 64,
    parameter int unsigned ValBufBeats = 256
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           start_i,
    input  irz_pkg::irz_cmd_t              cmd_i,
    input  logic                           kill_i,
    input  logic                           halt_i,
    output logic                           busy_o,
    input  logic                           row_valid_i,
    output logic                           row_ready_o,
    input  irz_pkg::irz_spmv_row_t         row_i,
    output logic                           idx_rd_valid_o,
    input  logic                           idx_rd_ready_i,
    output irz_pkg::irz_rd_req_t           idx_rd_o,
    output logic                           val_rd_valid_o,
    input  logic                           val_rd_ready_i,
    output irz_pkg::irz_rd_req_t           val_rd_o,
    input  logic                           idx_beat_valid_i,
    output logic                           idx_beat_ready_o,
    input  irz_pkg::axi_data_t             idx_beat_i,
    input  logic                           val_beat_valid_i,
    output logic                           val_beat_ready_o,
    input  irz_pkg::axi_data_t             val_beat_i,
    output logic                           err_valid_o,
    output irz_pkg::irz_err_t              err_o,
    output logic                           rowptr_valid_o,
    input  logic                           rowptr_ready_i,
    output irz_pkg::axi_addr_t             rowptr_addr_o,
    output logic                   [ 63:0] rowptr_data_o,
    output logic                           colidx_valid_o,
    input  logic                           colidx_ready_i,
    output irz_pkg::axi_addr_t             colidx_addr_o,
    output logic                   [  4:0] colidx_bytes_o,
    output logic                   [127:0] colidx_data_o,
    output logic                           value_valid_o,
    input  logic                           value_ready_i,
    output irz_pkg::axi_addr_t             value_addr_o,
    output logic                   [  5:0] value_bytes_o,
    output logic                   [255:0] value_data_o,
    output logic                           done_o,
    output logic                   [ 63:0] count_o,
    output logic                           overflow_o
);

  import irz_pkg::*;

  localparam int unsigned EmitDepth = 64;
  localparam int unsigned BeatsW = 36;
  localparam int unsigned PassW = AxiAddrW + BlkIdxW + 8;
  localparam int unsigned PassPadW = 128 - PassW;

  // padded to 128 bits so that the pass queue tiles onto 64x64 register files
  typedef struct packed {
    logic [PassPadW-1:0] pad;
    axi_addr_t           idx_addr;
    logic [BlkIdxW-1:0]  count;
    logic [3:0]          lane;
    logic [1:0]          slot;
    logic [1:0]          r;
  } emit_pass_t;

  logic                                   clear;

  // passes
  logic                                   pass_busy;
  logic                                   idx_pass_valid;
  logic                                   idx_pass_ready;
  axi_addr_t                              idx_pass_addr;
  logic       [               BeatsW-1:0] idx_pass_beats;
  logic                                   val_pass_valid;
  logic                                   val_pass_ready;
  axi_addr_t                              val_pass_addr;
  logic       [               BeatsW-1:0] val_pass_beats;
  logic                                   val_pass_stride;
  logic                                   emit_pass_valid;
  logic                                   emit_pass_ready;
  emit_pass_t                             emit_pass;
  logic                                   idx_req_busy;
  logic                                   val_req_busy;

  // beat buffers
  logic                                   idx_buf_valid;
  logic                                   idx_buf_pop;
  axi_data_t                              idx_buf_data;
  logic                                   val_buf_valid;
  logic                                   val_buf_pop;
  axi_data_t                              val_buf_data;
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [$clog2(IdxBufBeats+1)-1:0] idx_buf_count;
  logic       [$clog2(ValBufBeats+1)-1:0] val_buf_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign clear = kill_i || start_i;

  irz_convert_csr_pass #(
      .BeatsW     (BeatsW),
      .EmitDepth  (EmitDepth),
      .emit_pass_t(emit_pass_t)
  ) u_pass (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .cmd_i       (cmd_i),
      .row_valid_i (row_valid_i),
      .row_ready_o (row_ready_o),
      .row_i       (row_i),
      .idx_valid_o (idx_pass_valid),
      .idx_ready_i (idx_pass_ready),
      .idx_addr_o  (idx_pass_addr),
      .idx_beats_o (idx_pass_beats),
      .val_valid_o (val_pass_valid),
      .val_ready_i (val_pass_ready),
      .val_addr_o  (val_pass_addr),
      .val_beats_o (val_pass_beats),
      .val_stride_o(val_pass_stride),
      .emit_valid_o(emit_pass_valid),
      .emit_ready_i(emit_pass_ready),
      .emit_o      (emit_pass),
      .busy_o      (pass_busy)
  );

  irz_convert_csr_req #(
      .BufBeats(IdxBufBeats),
      .BeatsW  (BeatsW)
  ) u_idx_req (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear),
      .halt_i       (halt_i),
      .pass_valid_i (idx_pass_valid),
      .pass_ready_o (idx_pass_ready),
      .pass_addr_i  (idx_pass_addr),
      .pass_beats_i (idx_pass_beats),
      .pass_stride_i(1'b0),
      .req_valid_o  (idx_rd_valid_o),
      .req_ready_i  (idx_rd_ready_i),
      .req_o        (idx_rd_o),
      .pop_i        (idx_buf_pop),
      .busy_o       (idx_req_busy)
  );

  irz_convert_csr_req #(
      .BufBeats(ValBufBeats),
      .BeatsW  (BeatsW)
  ) u_val_req (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear),
      .halt_i       (halt_i),
      .pass_valid_i (val_pass_valid),
      .pass_ready_o (val_pass_ready),
      .pass_addr_i  (val_pass_addr),
      .pass_beats_i (val_pass_beats),
      .pass_stride_i(val_pass_stride),
      .req_valid_o  (val_rd_valid_o),
      .req_ready_i  (val_rd_ready_i),
      .req_o        (val_rd_o),
      .pop_i        (val_buf_pop),
      .busy_o       (val_req_busy)
  );

  // response buffers, sized by the requesters' credits
  irz_fifo_ram #(
      .T    (axi_data_t),
      .Depth(IdxBufBeats)
  ) u_idx_buf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear),
      .in_valid_i (idx_beat_valid_i),
      .in_ready_o (idx_beat_ready_o),
      .in_data_i  (idx_beat_i),
      .out_valid_o(idx_buf_valid),
      .out_ready_i(idx_buf_pop),
      .out_data_o (idx_buf_data),
      .count_o    (idx_buf_count)
  );

  irz_fifo_ram #(
      .T    (axi_data_t),
      .Depth(ValBufBeats)
  ) u_val_buf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear),
      .in_valid_i (val_beat_valid_i),
      .in_ready_o (val_beat_ready_o),
      .in_data_i  (val_beat_i),
      .out_valid_o(val_buf_valid),
      .out_ready_i(val_buf_pop),
      .out_data_o (val_buf_data),
      .count_o    (val_buf_count)
  );

  irz_convert_csr_emit #(
      .emit_pass_t(emit_pass_t)
  ) u_emit (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start_i),
      .cmd_i         (cmd_i),
      .kill_i        (kill_i),
      .halt_i        (halt_i),
      .pass_valid_i  (emit_pass_valid),
      .pass_ready_o  (emit_pass_ready),
      .pass_i        (emit_pass),
      .idx_valid_i   (idx_buf_valid),
      .idx_pop_o     (idx_buf_pop),
      .idx_i         (idx_buf_data),
      .val_valid_i   (val_buf_valid),
      .val_pop_o     (val_buf_pop),
      .val_i         (val_buf_data),
      .err_valid_o   (err_valid_o),
      .err_o         (err_o),
      .rowptr_valid_o(rowptr_valid_o),
      .rowptr_ready_i(rowptr_ready_i),
      .rowptr_addr_o (rowptr_addr_o),
      .rowptr_data_o (rowptr_data_o),
      .colidx_valid_o(colidx_valid_o),
      .colidx_ready_i(colidx_ready_i),
      .colidx_addr_o (colidx_addr_o),
      .colidx_bytes_o(colidx_bytes_o),
      .colidx_data_o (colidx_data_o),
      .value_valid_o (value_valid_o),
      .value_ready_i (value_ready_i),
      .value_addr_o  (value_addr_o),
      .value_bytes_o (value_bytes_o),
      .value_data_o  (value_data_o),
      .done_o        (done_o),
      .count_o       (count_o),
      .overflow_o    (overflow_o)
  );

  assign busy_o = pass_busy || idx_req_busy || val_req_busy;

`ifndef SYNTHESIS
  // values are requested only against free buffer beats
  val_beat_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || kill_i)
      val_beat_valid_i |-> val_beat_ready_o);
`endif

endmodule
