`ifndef SYNTHESIS
// slot reference for simulation only, instantiated by irz_accum
module irz_accum_check #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg,
    localparam int unsigned HalfSlots = Cfg.AccumBlocks / 2,
    localparam int unsigned SlotW = $clog2(HalfSlots),
    localparam int unsigned BankW = $clog2(Cfg.AccumBanks),
    localparam int unsigned WordW = SlotW - BankW - 1,
    localparam int unsigned LogW = $clog2(SlotW + 1)
) (
    input logic                                           clk_i,
    input logic                                           rst_ni,
    input logic                                           clear_i,
    input logic                                           kill_i,
    input logic                                           fp64_i,
    input logic                  [              LogW-1:0] plog_i         [           2],
    input logic                  [      Cfg.NumUnits-1:0] acc_req_valid_i,
    input logic                  [      Cfg.NumUnits-1:0] acc_req_ready_i,
    input irz_pkg::irz_blk_tag_t                          acc_req_tag_i  [Cfg.NumUnits],
    input logic                  [irz_pkg::AccBlockW-1:0] acc_sum_i      [Cfg.NumUnits],
    input logic                  [      Cfg.NumUnits-1:0] acc_res_valid_i,
    input irz_pkg::irz_blk_sum_t                          acc_res_i      [Cfg.NumUnits],
    input logic                  [      Cfg.NumUnits-1:0] unit_rd_valid_i,
    input logic                  [      Cfg.NumUnits-1:0] unit_rd_half_i,
    input logic                  [      Cfg.NumUnits-1:0] unit_rd_bank_i,
    input logic                  [      Cfg.NumUnits-1:0] unit_rd_sub_i,
    input logic                  [             WordW-1:0] unit_rd_word_i [Cfg.NumUnits],
    input logic                                           drain_done_i,
    input logic                                           drain_half_i
);

  import irz_pkg::*;

  localparam int unsigned NumUnits = Cfg.NumUnits;
  localparam int unsigned UnitW = BankW - 1;

  // shadow of every slot: a result owed, and a fold of the last result written
  logic busy_q[2][HalfSlots];
  logic has_q[2][HalfSlots];
  logic [31:0] fold_q[2][HalfSlots];

  // products between handshake and sum, one stage per cycle
  logic [2:0] wait_valid_q[NumUnits];
  logic wait_half_q[NumUnits][3];
  logic [SlotW-1:0] wait_slot_q[NumUnits][3];

  function automatic logic [SlotW-1:0] slot_of(logic [BlkRowTagW-1:0] row,
                                               logic [BlkColTagW-1:0] col, logic [LogW-1:0] plog);
    return (SlotW'(row) << plog) | SlotW'(col);
  endfunction

  function automatic logic [31:0] fold(logic [AccBlockW-1:0] block);
    logic [31:0] value;
    value = '0;
    for (int unsigned w = 0; w < AccBlockW / 32; w++) begin
      value = {value[30:0], value[31]} ^ block[w*32+:32];
    end
    return value;
  endfunction

  function automatic logic [SlotW-1:0] read_slot(logic [UnitW-1:0] unit, logic bank_hi, logic sub,
                                                 logic [WordW-1:0] word, logic wide);
    logic [BankW-1:0] bank;
    bank = {bank_hi, unit};
    if (wide) begin
      return {1'b0, word, bank};
    end
    return {word, sub, bank};
  endfunction

  logic [1:0] sum_stage;

  assign sum_stage = fp64_i ? 2'(Fp64MulStages - 1) : 2'(Fp32MulStages - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned u = 0; u < NumUnits; u++) begin
        wait_valid_q[u] <= '0;
      end
    end else begin
      for (int unsigned u = 0; u < NumUnits; u++) begin
        wait_valid_q[u] <= {wait_valid_q[u][1:0], acc_req_valid_i[u] & acc_req_ready_i[u]};
        wait_half_q[u][0] <= acc_req_tag_i[u].half;
        wait_slot_q[u][0] <= slot_of(
            acc_req_tag_i[u].row, acc_req_tag_i[u].col, plog_i[acc_req_tag_i[u].half]
        );
        for (int unsigned d = 1; d < 3; d++) begin
          wait_half_q[u][d] <= wait_half_q[u][d-1];
          wait_slot_q[u][d] <= wait_slot_q[u][d-1];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      for (int unsigned h = 0; h < 2; h++) begin
        for (int unsigned s = 0; s < HalfSlots; s++) begin
          busy_q[h][s] <= 1'b0;
          has_q[h][s]  <= 1'b0;
        end
      end
    end else begin
      for (int unsigned u = 0; u < NumUnits; u++) begin
        logic half;
        logic [SlotW-1:0] slot;

        // the sum of a product is the last result of its slot, and no other result is owed
        if (wait_valid_q[u][sum_stage]) begin
          half = wait_half_q[u][sum_stage];
          slot = wait_slot_q[u][sum_stage];
          assert (!busy_q[half][slot])
          else $error("accum: slot %0d.%0d summed with a result in flight", half, slot);
          assert (fold(acc_sum_i[u]) == (has_q[half][slot] ? fold_q[half][slot] : 32'd0))
          else $error("accum: unit %0d slot %0d.%0d got a stale sum", u, half, slot);
          busy_q[half][slot] <= 1'b1;
        end

        // exactly one result per product
        if (acc_res_valid_i[u]) begin
          half = acc_res_i[u].tag.half;
          slot = slot_of(acc_res_i[u].tag.row, acc_res_i[u].tag.col, plog_i[half]);
          assert (busy_q[half][slot])
          else $error("accum: result for slot %0d.%0d with no product", half, slot);
          busy_q[half][slot] <= 1'b0;
          has_q[half][slot]  <= 1'b1;
          fold_q[half][slot] <= fold(acc_res_i[u].sum);
        end

        // the ram is never read for a slot that still owes a result
        if (unit_rd_valid_i[u] && !kill_i) begin
          half = unit_rd_half_i[u];
          slot =
              read_slot(UnitW'(u), unit_rd_bank_i[u], unit_rd_sub_i[u], unit_rd_word_i[u], fp64_i);
          assert (!busy_q[half][slot])
          else $error("accum: ram read of slot %0d.%0d while its sum is in flight", half, slot);
        end
      end
      if (drain_done_i) begin
        for (int unsigned s = 0; s < HalfSlots; s++) begin
          has_q[drain_half_i][s] <= 1'b0;
        end
      end
    end
  end

  // the same slot checks as concurrent assertions
  logic sum_half[NumUnits];
  logic [SlotW-1:0] sum_slot[NumUnits];
  logic read_half[NumUnits];
  logic [SlotW-1:0] read_slot_index[NumUnits];
  logic [NumUnits-1:0] sum_owed;
  logic [NumUnits-1:0] sum_stale;
  logic [NumUnits-1:0] read_owed;

  always_comb begin
    for (int unsigned u = 0; u < NumUnits; u++) begin
      sum_half[u] = wait_half_q[u][sum_stage];
      sum_slot[u] = wait_slot_q[u][sum_stage];
      sum_owed[u] = wait_valid_q[u][sum_stage] && busy_q[sum_half[u]][sum_slot[u]];
      sum_stale[u] = wait_valid_q[u][sum_stage] &&
          (fold(acc_sum_i[u]) !=
           (has_q[sum_half[u]][sum_slot[u]] ? fold_q[sum_half[u]][sum_slot[u]] : 32'd0));
      read_half[u] = unit_rd_half_i[u];
      read_slot_index[u] =
          read_slot(UnitW'(u), unit_rd_bank_i[u], unit_rd_sub_i[u], unit_rd_word_i[u], fp64_i);
      read_owed[u] = unit_rd_valid_i[u] && !kill_i && busy_q[read_half[u]][read_slot_index[u]];
    end
  end

  sum_not_owed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) sum_owed == '0);
  sum_is_last_result_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) sum_stale == '0);
  read_not_owed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) read_owed == '0);

endmodule
`endif
