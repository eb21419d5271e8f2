module irz_out_asm_formal
  import irz_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          cmd_start_i,
    input logic           [         7:0] opcode_i,
    input logic           [         3:0] dtype_i,
    input logic           [CountW-1:0]   cap_i,
    input logic           [BlkDimW-1:0]  mb_i,
    input axi_addr_t                     rowptr_base_i,
    input axi_addr_t                     colidx_base_i,
    input axi_addr_t                     value_base_i,
    input logic                          kill_i,
    input logic                          cblk_valid_i,
    input logic           [BlkDimW-1:0]  cblk_col_i,
    input logic                          cblk_block_i,
    input logic                          wr_ready_i
);

  irz_cmd_t       cmd;
  irz_cmd_t       cmd_q;
  irz_cmd_t       cmd_new;
  irz_gemm_cblk_t cblk;
  logic           idle;
  logic           cblk_ready;
  logic           wr_valid;
  irz_wr_beat_t   wr;
  logic [63:0]    count;
  logic           cap_overflow;

  // the command is held from its start until the next one
  always_comb begin
    cmd_new                = '0;
    cmd_new.desc.opcode    = opcode_i;
    cmd_new.desc.dtype     = dtype_i;
    cmd_new.desc.cap       = cap_i;
    cmd_new.desc.c_rowptr  = rowptr_base_i;
    cmd_new.desc.c_colidx  = colidx_base_i;
    cmd_new.desc.c_values  = value_base_i;
    cmd_new.mb             = mb_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_q <= '0;
    end else if (cmd_start_i) begin
      cmd_q <= cmd_new;
    end
  end

  assign cmd = cmd_start_i ? cmd_new : cmd_q;

  // the accumulator sees reset, start and kill as the assembler does, after its reset stage and
  // boundary register
  logic           rst_n;
  logic           unit_start;
  logic           unit_kill;

  assign rst_n = u_dut.rst_n;
  assign unit_start = u_dut.cmd_start;
  assign unit_kill = u_dut.kill;

  // a stalled c record is held
  logic           stall_q;
  irz_gemm_cblk_t stall_cblk_q;

  always_comb begin
    cblk         = '0;
    cblk.col     = cblk_col_i;
    cblk.block   = cblk_block_i;
    cblk.row_end = !cblk_block_i;
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      stall_q <= 1'b0;
    end else if (unit_start || unit_kill) begin
      stall_q <= 1'b0;
    end else begin
      stall_q      <= cblk_valid_i && !cblk_ready;
      stall_cblk_q <= cblk;
    end
  end

  irz_out_asm u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cmd_start_i   (cmd_start_i),
      .cmd_i         (cmd),
      .kill_i        (kill_i),
      .idle_o        (idle),
      .cblk_valid_i  (cblk_valid_i),
      .cblk_ready_o  (cblk_ready),
      .cblk_i        (cblk),
      .wr_valid_o    (wr_valid),
      .wr_ready_i    (wr_ready_i),
      .wr_o          (wr),
      .count_o       (count),
      .cap_overflow_o(cap_overflow)
  );

  // environment: aligned arrays, a start only while idle, a stalled record held, and fewer than
  // 2^63 blocks in a command
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
    if (unit_start) begin
      assume (idle && !unit_kill);
    end
    if (cmd_start_i) begin
      assume (idle && !kill_i && !unit_start);
      assume (rowptr_base_i[2:0] == '0);
      assume (colidx_base_i[1:0] == '0);
      assume (value_base_i[5:0] == '0);
    end
    if (cblk_valid_i && cblk_block_i) begin
      assume (!count[CountW-1]);
    end
    if (stall_q && !unit_start && !unit_kill) begin
      assume (cblk_valid_i && (cblk == stall_cblk_q));
    end
  end

  // the room flag is a register of its own, which the induction needs tied to the room
  always_comb begin
    if (rst_n && !first_q) begin
      assert (u_dut.room_left_q == (u_dut.room_q != '0));
    end
  end

endmodule
