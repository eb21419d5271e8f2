module irz_accum_unit #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg,
    localparam int unsigned HalfSlots = Cfg.AccumBlocks / 2,
    localparam int unsigned SlotW = $clog2(HalfSlots),
    localparam int unsigned BankW = $clog2(Cfg.AccumBanks),
    localparam int unsigned WordW = SlotW - BankW - 1,
    localparam int unsigned LogW = $clog2(SlotW + 1),
    localparam int unsigned LineW = irz_pkg::AccBlockW / 2
) (
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    // tied by the parent, so that the four units are one module in layout
    input  logic                  [             BankW-2:0]            unit_i,
    input  logic                                                      kill_i,
    input  logic                                                      fp64_i,
    // per half: window open and log2 of the panel width
    input  logic                  [                   1:0]            open_i,
    input  logic                  [              LogW-1:0]            plog_i         [2],
    // product handshake and sum
    input  logic                                                      req_valid_i,
    output logic                                                      req_ready_o,
    input  irz_pkg::irz_blk_tag_t                                     req_tag_i,
    output logic                  [irz_pkg::AccBlockW-1:0]            sum_o,
    // ram read, data indexed by {half, bank_hi, sub}
    output logic                                                      rd_valid_o,
    output logic                                                      rd_half_o,
    output logic                                                      rd_bank_hi_o,
    output logic                                                      rd_sub_o,
    output logic                  [             WordW-1:0]            rd_word_o,
    input  logic                  [                   7:0][LineW-1:0] rd_data_i,
    // written flag of the slot in the data stage, without the unit bits, set as it is used
    output logic                                                      look_valid_o,
    output logic                                                      look_half_o,
    output logic                  [         SlotW-BankW:0]            look_index_o,
    input  logic                                                      look_written_i,
    // result from the block unit, written straight into the ram
    input  logic                                                      res_valid_i,
    input  irz_pkg::irz_blk_sum_t                                     res_i,
    output logic                                                      wr_valid_o,
    output logic                                                      wr_half_o,
    output logic                                                      wr_bank_hi_o,
    output logic                                                      wr_sub_o,
    output logic                  [             WordW-1:0]            wr_word_o,
    // drain read of the unit's own banks, selected one cycle after the read
    input  logic                                                      drain_half_i,
    input  logic                                                      drain_bank_hi_i,
    input  logic                                                      drain_sub_i,
    output logic                  [irz_pkg::AccBlockW-1:0]            drain_block_o,
    output logic                                                      busy_o
);

  import irz_pkg::*;

  localparam int unsigned SumDelay32 = Fp32MulStages;
  localparam int unsigned SumDelay64 = Fp64MulStages;
  localparam int unsigned Latency32 = Fp32MulStages + 4 * Fp32AddStages;
  localparam int unsigned Fp64Rows = 4;
  // an fp64 block leaves with its last row, which starts three cycles after the first
  localparam int unsigned Latency64 = Fp64MulStages + 4 * Fp64AddStages + Fp64Rows - 1;
  // a match this many cycles back takes the result as it arrives, one more takes it registered
  localparam int unsigned Live32 = Latency32 - SumDelay32 + 1;
  localparam int unsigned Live64 = Latency64 - SumDelay64 + 1;
  localparam int unsigned Depth = Latency64;
  localparam int unsigned HazardDepth = Live64 + 1;

  typedef struct packed {
    logic             half;
    logic             bank_hi;
    logic             sub;
    logic [WordW-1:0] word;
  } place_t;

  typedef struct packed {
    logic             live;
    logic             registered;
    logic [SlotW-1:0] slot;
    place_t           place;
  } stage_t;

  function automatic logic [SlotW-1:0] slot_of(logic [BlkRowTagW-1:0] row,
                                               logic [BlkColTagW-1:0] col, logic [LogW-1:0] plog);
    return (SlotW'(row) << plog) | SlotW'(col);
  endfunction

  // the two low slot bits name the unit and are dropped
  function automatic place_t place_of(logic half, logic [SlotW-1:0] slot, logic wide);
    place_t p;
    logic [SlotW-BankW-1:0] index;
    index = slot[SlotW-1:BankW];
    p.half = half;
    p.bank_hi = slot[BankW-1];
    if (wide) begin
      p.sub  = 1'b0;
      p.word = index[WordW-1:0];
    end else begin
      p.sub  = index[0];
      p.word = index[SlotW-BankW-1:1];
    end
    return p;
  endfunction

  // in-flight products, entry d was accepted d cycles ago
  logic [Depth:1] track_valid_q;
  irz_blk_tag_t track_tag_q[Depth:1];
  logic [HazardDepth:1] match;
  logic [HazardDepth:1] stall_mask;
  logic stall;
  logic live_hit;
  logic registered_hit;
  logic fire;

  for (genvar d = 1; d <= HazardDepth; d++) begin : g_match
    assign match[d] = track_valid_q[d] & (track_tag_q[d] == req_tag_i);
    assign stall_mask[d] = fp64_i ? (d < Live64) : (d < Live32);
  end

  assign stall = |(match & stall_mask);
  assign live_hit = fp64_i ? match[Live64] : match[Live32];
  assign registered_hit = fp64_i ? match[Live64+1] : match[Live32+1];

  assign req_ready_o = open_i[req_tag_i.half] & ~stall & ~kill_i;
  assign fire = req_valid_i & req_ready_o;

  // an fp32 result leaves the tracker at its arrival, an fp64 one runs to the end
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_valid_q <= '0;
    end else begin
      track_valid_q[1] <= fire;
      for (int unsigned d = 2; d <= Depth; d++) begin
        track_valid_q[d] <= track_valid_q[d-1] & (fp64_i | (d - 1 < Latency32));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    track_tag_q[1] <= req_tag_i;
    for (int unsigned d = 2; d <= Depth; d++) begin
      track_tag_q[d] <= track_tag_q[d-1];
    end
  end

  assign busy_o = |track_valid_q;

  // address and bypass stages
  stage_t stage0;
  stage_t stage1_q;
  stage_t stage2_q;
  logic   stage1_valid_q;
  logic   stage2_valid_q;

  assign stage0.live = live_hit;
  assign stage0.registered = registered_hit;
  assign stage0.slot = slot_of(req_tag_i.row, req_tag_i.col, plog_i[req_tag_i.half]);
  assign stage0.place = place_of(req_tag_i.half, stage0.slot, fp64_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_valid_q <= 1'b0;
      stage2_valid_q <= 1'b0;
    end else begin
      stage1_valid_q <= fire;
      stage2_valid_q <= stage1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fire) begin
      stage1_q <= stage0;
    end
    if (stage1_valid_q) begin
      stage2_q <= stage1_q;
    end
  end

  // ram read one cycle before the sum register loads
  logic   read_valid;
  logic   read_bypass;
  place_t read_place;

  assign read_valid = fp64_i ? stage1_valid_q : fire;
  assign read_bypass = fp64_i ? (stage1_q.live | stage1_q.registered) : (live_hit | registered_hit);
  assign read_place = fp64_i ? stage1_q.place : stage0.place;

  // a bypassed product leaves the ram alone
  assign rd_valid_o = read_valid & ~read_bypass & ~kill_i;
  assign rd_half_o = read_place.half;
  assign rd_bank_hi_o = read_place.bank_hi;
  assign rd_sub_o = read_place.sub;
  assign rd_word_o = read_place.word;

  // sum register
  logic data_valid;
  stage_t data_stage;
  logic [AccBlockW-1:0] ram_block;
  logic [AccBlockW-1:0] res_q;
  logic [AccBlockW-1:0] sum_q;

  assign data_valid   = fp64_i ? stage2_valid_q : stage1_valid_q;
  assign data_stage   = fp64_i ? stage2_q : stage1_q;

  assign look_valid_o = data_valid & ~kill_i;
  assign look_half_o  = data_stage.place.half;
  assign look_index_o = data_stage.slot[SlotW-1:BankW-1];

  always_comb begin
    if (fp64_i) begin
      ram_block = {
        rd_data_i[{data_stage.place.half, data_stage.place.bank_hi, 1'b1}],
        rd_data_i[{data_stage.place.half, data_stage.place.bank_hi, 1'b0}]
      };
    end else begin
      ram_block = {
        LineW'(0),
        rd_data_i[{data_stage.place.half, data_stage.place.bank_hi, data_stage.place.sub}]
      };
    end
  end

  always_ff @(posedge clk_i) begin
    if (res_valid_i) begin
      res_q <= res_i.sum;
    end
    if (data_valid) begin
      if (data_stage.live) begin
        sum_q <= res_i.sum;
      end else if (data_stage.registered) begin
        sum_q <= res_q;
      end else if (look_written_i) begin
        sum_q <= ram_block;
      end else begin
        sum_q <= '0;
      end
    end
  end

  assign sum_o = sum_q;

  // result write
  place_t write_place;

  assign write_place = place_of(
      res_i.tag.half, slot_of(res_i.tag.row, res_i.tag.col, plog_i[res_i.tag.half]), fp64_i
  );
  assign wr_valid_o = res_valid_i & ~kill_i;
  assign wr_half_o = write_place.half;
  assign wr_bank_hi_o = write_place.bank_hi;
  assign wr_sub_o = write_place.sub;
  assign wr_word_o = write_place.word;

  // drain data
  assign drain_block_o = fp64_i ? {
    rd_data_i[{drain_half_i, drain_bank_hi_i, 1'b1}], rd_data_i[{drain_half_i, drain_bank_hi_i, 1'b0}]
  } : {
    LineW'(0), rd_data_i[{drain_half_i, drain_bank_hi_i, drain_sub_i}]
  };

`ifndef SYNTHESIS
  logic [Depth:1] result_due;

  for (genvar d = 1; d <= Depth; d++) begin : g_due
    assign result_due[d] = track_valid_q[d] & (fp64_i ? (d == Latency64) : (d == Latency32));
  end

  // every accepted product returns exactly one result, at its fixed latency and with its tag
  result_on_time_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_valid_i == |result_due);
  result_tag_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      res_valid_i |-> res_i.tag == (fp64_i ? track_tag_q[Latency64] : track_tag_q[Latency32]));

  // two products on one slot stay a full recurrence apart, so only one can be bypassed
  one_bypass_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(live_hit && registered_hit));
  never_two_in_flight_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fire |-> !stall);

  // a slot with a result in flight is never read from the ram
  live_has_result_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || kill_i)
      data_valid && data_stage.live |-> res_valid_i && res_i.tag.half == data_stage.place.half);
  unit_owns_slot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fire |-> stage0.slot[BankW-2:0] == unit_i);
  col_in_panel_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fire |-> (SlotW + 1)'(req_tag_i.col) < ((SlotW + 1)'(1) << plog_i[req_tag_i.half]));
  fp64_slot_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fire && fp64_i |-> stage0.slot < SlotW'(HalfSlots / 2));
  result_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(res_valid_i));
  fp64_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_o |-> $stable(fp64_i));
`endif

endmodule
