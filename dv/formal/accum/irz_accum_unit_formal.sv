module irz_accum_unit_formal #(
    parameter bit Fp64 = 1'b0,
    localparam int unsigned ValueW = 2
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         kill_i,
    input logic                  [ 1:0] open_i,
    input logic                  [ 1:0] clear_i,
    input logic                  [ 2:0] plog_i     [2],
    input logic                         req_valid_i,
    input logic                         req_half_i,
    input logic                  [ 1:0] req_row_i,
    input logic                  [ 3:0] req_col_i,
    input logic                  [ 7:0] rd_data_i,
    input logic                         written_i,
    input logic                         watch_half_i,
    input logic                  [ 1:0] watch_row_i,
    input logic                  [ 3:0] watch_col_i
);

  import irz_pkg::*;

  // four banks, 16 slots per half, so every slot of a 4-slot panel recurs within a few products
  function automatic irz_cfg_t formal_cfg();
    irz_cfg_t cfg;
    cfg = IrzTestCfg;
    cfg.NumUnits = 2;
    cfg.AccumBanks = 4;
    cfg.AccumBlocks = 32;
    return cfg;
  endfunction

  localparam irz_cfg_t Cfg = formal_cfg();
  localparam int unsigned HalfSlots = Cfg.AccumBlocks / 2;
  localparam int unsigned SlotW = $clog2(HalfSlots);
  localparam int unsigned BankW = $clog2(Cfg.AccumBanks);
  localparam int unsigned WordW = SlotW - BankW - 1;
  localparam int unsigned LogW = $clog2(SlotW + 1);
  localparam int unsigned LineW = AccBlockW / 2;
  localparam int unsigned SumDelay32 = Fp32MulStages;
  localparam int unsigned SumDelay64 = Fp64MulStages;
  localparam int unsigned Latency32 = Fp32MulStages + 4 * Fp32AddStages;
  localparam int unsigned Latency64 = Fp64MulStages + 4 * Fp64AddStages + 3;
  localparam int unsigned TrackDepth = Latency64;
  localparam int unsigned Depth = Latency64 + 2;
  localparam int unsigned Live = (Fp64 ? Latency64 - SumDelay64 : Latency32 - SumDelay32) + 1;
  localparam int unsigned CountW = 5;

  typedef logic [ValueW-1:0] value_t;

  // one command type per proof, the tag fields only as wide as a half needs
  logic         fp64_i;
  irz_blk_tag_t req_tag_i;
  irz_blk_tag_t watch_tag_i;

  assign fp64_i = Fp64;
  assign req_tag_i = '{half: req_half_i, row: BlkRowTagW'(req_row_i), col: BlkColTagW'(req_col_i)};
  assign watch_tag_i = '{
          half: watch_half_i,
          row: BlkRowTagW'(watch_row_i),
          col: BlkColTagW'(watch_col_i)
      };

  logic                              req_ready;
  logic [             AccBlockW-1:0] sum;
  logic                              rd_valid;
  logic                              rd_half;
  logic                              rd_bank_hi;
  logic                              rd_sub;
  logic [                 WordW-1:0] rd_word;
  logic [                       7:0][LineW-1:0] rd_data;
  logic                              look_valid;
  logic                              look_half;
  logic [             SlotW-BankW:0] look_index;
  logic                              look_written;
  logic                              res_valid;
  irz_blk_sum_t                      res;
  logic                              wr_valid;
  logic                              wr_half;
  logic                              wr_bank_hi;
  logic                              wr_sub;
  logic [                 WordW-1:0] wr_word;
  logic                              busy;
  logic [              LogW-1:0] plog[2];

  assign plog[0] = LogW'(plog_i[0]);
  assign plog[1] = LogW'(plog_i[1]);

  irz_accum_unit #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .unit_i        ('0),
      .kill_i        (kill_i),
      .fp64_i        (fp64_i),
      .open_i        (open_i),
      .plog_i        (plog),
      .req_valid_i   (req_valid_i),
      .req_ready_o   (req_ready),
      .req_tag_i     (req_tag_i),
      .sum_o         (sum),
      .rd_valid_o    (rd_valid),
      .rd_half_o     (rd_half),
      .rd_bank_hi_o  (rd_bank_hi),
      .rd_sub_o      (rd_sub),
      .rd_word_o     (rd_word),
      .rd_data_i     (rd_data),
      .look_valid_o  (look_valid),
      .look_half_o   (look_half),
      .look_index_o  (look_index),
      .look_written_i(look_written),
      .res_valid_i   (res_valid),
      .res_i         (res),
      .wr_valid_o    (wr_valid),
      .wr_half_o     (wr_half),
      .wr_bank_hi_o  (wr_bank_hi),
      .wr_sub_o      (wr_sub),
      .wr_word_o     (wr_word),
      .drain_half_i  (1'b0),
      .drain_bank_hi_i(1'b0),
      .drain_sub_i   (1'b0),
      .drain_block_o (),
      .busy_o        (busy)
  );

  // slot and ram place of a tag, from the storage table
  function automatic logic [SlotW-1:0] slot_of(irz_blk_tag_t tag, logic [LogW-1:0] plog);
    return (SlotW'(tag.row) << plog) | SlotW'(tag.col);
  endfunction

  logic                 fire;
  logic [    SlotW-1:0] watch_slot;
  logic                 watch_bank_hi;
  logic                 watch_sub;
  logic [    WordW-1:0] watch_word;
  logic                 watch_fire;

  assign fire = req_valid_i && req_ready;
  assign watch_slot = slot_of(watch_tag_i, plog[watch_tag_i.half]);
  assign watch_bank_hi = watch_slot[BankW-1];
  assign watch_sub = fp64_i ? 1'b0 : watch_slot[BankW];
  assign watch_word = fp64_i ? watch_slot[BankW+:WordW] : watch_slot[BankW+1+:WordW];
  assign watch_fire = fire && (req_tag_i == watch_tag_i);

  // block unit as a delay line: the result is the sum plus one, in the low bits
  logic   [Depth:1] stage_valid_q;
  logic   [Depth:1] stage_watch_q;
  logic   [Depth:1] stage_dead_q;
  irz_blk_tag_t     stage_tag_q   [Depth:1];
  value_t           stage_value_q [Depth:1];
  logic   [Depth:1] sum_due;
  logic   [Depth:1] result_due;
  logic             sum_valid;
  logic             sum_watch;
  logic             sum_dead;
  logic [CountW-1:0] watch_flight;
  logic [CountW-1:0] watch_older;
  logic [CountW-1:0] watch_pending;
  logic              dead_flight;
  logic [CountW-1:0] half_flight[2];

  for (genvar d = 1; d <= Depth; d++) begin : gen_due
    assign sum_due[d] = stage_valid_q[d] && (d == (fp64_i ? SumDelay64 : SumDelay32));
    assign result_due[d] = stage_valid_q[d] && (d == (fp64_i ? Latency64 : Latency32));
  end

  always_comb begin
    sum_valid = 1'b0;
    sum_watch = 1'b0;
    sum_dead = 1'b0;
    res_valid = 1'b0;
    res = '0;
    watch_flight = '0;
    watch_older = '0;
    watch_pending = '0;
    dead_flight = 1'b0;
    half_flight[0] = '0;
    half_flight[1] = '0;
    for (int d = 1; d <= Depth; d++) begin
      if (sum_due[d]) begin
        sum_valid  = 1'b1;
        sum_watch  = stage_watch_q[d];
        sum_dead   = stage_dead_q[d];
      end
      if (result_due[d]) begin
        res_valid = 1'b1;
        res.tag = stage_tag_q[d];
        res.sum = AccBlockW'(stage_value_q[d]);
      end
      if (stage_valid_q[d] && stage_watch_q[d] && (d > (fp64_i ? SumDelay64 : SumDelay32)) &&
          (d <= (fp64_i ? Latency64 : Latency32))) begin
        watch_older = watch_older + 1'b1;
      end
      if (stage_valid_q[d] && stage_watch_q[d] && !stage_dead_q[d] &&
          (d >= (fp64_i ? SumDelay64 : SumDelay32)) && (d <= (fp64_i ? Latency64 : Latency32))) begin
        watch_pending = watch_pending + 1'b1;
      end
      if (stage_valid_q[d] && stage_dead_q[d] && (d <= (fp64_i ? Latency64 : Latency32))) begin
        dead_flight = 1'b1;
      end
      // an fp64 product reads the ram one cycle after its handshake
      if (stage_valid_q[d] && (d <= (fp64_i ? Latency64 : Latency32))) begin
        if (d > int'(fp64_i)) begin
          watch_flight = watch_flight + CountW'(stage_watch_q[d]);
        end
        half_flight[stage_tag_q[d].half] = half_flight[stage_tag_q[d].half] + 1'b1;
      end
    end
  end

  // the watched slot: its last result since its flags were cleared, and its ram word
  logic   watch_has_q;
  value_t watch_last_q;
  logic   watch_written_q;
  value_t watch_ram_q;
  logic   watch_read_q;
  value_t watch_rdata_q;
  logic   watch_clear;

  assign watch_clear = kill_i || clear_i[watch_tag_i.half];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
      stage_watch_q <= '0;
      stage_dead_q <= '0;
      watch_has_q <= 1'b0;
      watch_written_q <= 1'b0;
      watch_read_q <= 1'b0;
    end else begin
      stage_valid_q[1] <= fire;
      stage_watch_q[1] <= watch_fire;
      stage_dead_q[1] <= kill_i;
      for (int d = 2; d <= Depth; d++) begin
        stage_valid_q[d] <= stage_valid_q[d-1];
        stage_watch_q[d] <= stage_watch_q[d-1];
        stage_dead_q[d]  <= stage_dead_q[d-1] || kill_i;
      end

      if (watch_clear) begin
        watch_has_q <= 1'b0;
      end else if (res_valid && (res.tag == watch_tag_i)) begin
        watch_has_q <= 1'b1;
      end

      if (watch_clear) begin
        watch_written_q <= 1'b0;
      end else if (look_valid && (look_half == watch_tag_i.half) &&
                   (look_index == watch_slot[SlotW-1:BankW-1])) begin
        watch_written_q <= 1'b1;
      end

      watch_read_q <= rd_valid && (rd_half == watch_tag_i.half) && (rd_bank_hi == watch_bank_hi) &&
          (fp64_i || (rd_sub == watch_sub)) && (rd_word == watch_word);
    end
  end

  always_ff @(posedge clk_i) begin
    stage_tag_q[1] <= req_tag_i;
    stage_value_q[1] <= '0;
    for (int d = 2; d <= Depth; d++) begin
      stage_tag_q[d] <= stage_tag_q[d-1];
      stage_value_q[d] <= sum_due[d-1] ? value_t'(sum) + 1'b1 : stage_value_q[d-1];
    end

    if (res_valid && (res.tag == watch_tag_i)) begin
      watch_last_q <= value_t'(res.sum);
    end
    if (wr_valid && (wr_half == watch_tag_i.half) && (wr_bank_hi == watch_bank_hi) &&
        (fp64_i || (wr_sub == watch_sub)) && (wr_word == watch_word)) begin
      watch_ram_q <= value_t'(res.sum);
    end
    watch_rdata_q <= watch_ram_q;
  end

  // ram data and written flag: exact for the watched word, free for every other
  logic [2:0] watch_entry;

  assign watch_entry = {watch_tag_i.half, watch_bank_hi, watch_sub};

  always_comb begin
    for (int e = 0; e < 8; e++) begin
      rd_data[e] = LineW'(rd_data_i[e]);
    end
    if (watch_read_q) begin
      rd_data[watch_entry] = LineW'(watch_rdata_q);
    end
    look_written = written_i;
    if ((look_half == watch_tag_i.half) && (look_index == watch_slot[SlotW-1:BankW-1])) begin
      look_written = watch_written_q;
    end
  end

`ifdef FORMAL
  logic first_q = 1'b1;
  logic kill_q;
  logic [1:0] open_q;
  logic [LogW-1:0] plog_q[2];
  irz_blk_tag_t watch_tag_q;
  logic req_wait_q;
  irz_blk_tag_t req_tag_q;
  logic [1:0] fire_gap_q;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
    plog_q[0] <= plog[0];
    plog_q[1] <= plog[1];
    watch_tag_q <= watch_tag_i;
    req_tag_q <= req_tag_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_q <= 1'b0;
      open_q <= '0;
      req_wait_q <= 1'b0;
      fire_gap_q <= '0;
    end else begin
      kill_q <= kill_i;
      open_q <= open_i;
      req_wait_q <= req_valid_i && !req_ready && !kill_i;
      fire_gap_q <= fire ? 2'd3 : ((fire_gap_q != '0) ? fire_gap_q - 1'b1 : '0);
    end
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
    if (rst_ni && !first_q) begin
      // kill is held until the unit is empty, and clears the flags of both halves
      if (kill_q && !kill_i) begin
        assume (!busy);
      end

      // the watched tag is fixed
      assume (watch_tag_i == watch_tag_q);

      for (int h = 0; h < 2; h++) begin
        // a half opens with its panel width, and its flags clear only once it is closed and
        // every result of it has returned, which is what the window control guarantees
        if (plog[h] != plog_q[h]) begin
          assume (!open_i[h] && !open_q[h] && (clear_i[h] || kill_i) && (half_flight[h] == '0));
        end
        if (clear_i[h]) begin
          assume (!open_i[h] && (half_flight[h] == '0));
        end
      end
    end
    if (rst_ni) begin
      for (int h = 0; h < 2; h++) begin
        assume ((plog[h] >= LogW'(BankW)) && (plog[h] <= LogW'(SlotW) - LogW'(fp64_i)));
      end

      // products name their own unit, fall inside the panel and are held while stalled
      if (req_valid_i) begin
        assume (req_tag_i.col < (BlkColTagW'(1) << plog[req_tag_i.half]));
        assume (req_tag_i.row < (BlkRowTagW'(HalfSlots >> fp64_i) >> plog[req_tag_i.half]));
        assume (req_tag_i.col[BankW-2:0] == '0);
        assume (open_i[req_tag_i.half]);
      end
      if (req_wait_q && !kill_i) begin
        assume (req_valid_i && (req_tag_i == req_tag_q));
      end
      assume (watch_tag_i.col[BankW-2:0] == '0);
      assume (watch_tag_i.col < (BlkColTagW'(1) << plog[watch_tag_i.half]));
      assume (watch_tag_i.row < (BlkRowTagW'(HalfSlots >> fp64_i) >> plog[watch_tag_i.half]));

      // the block unit takes an fp64 product every fourth cycle
      if (fp64_i && (fire_gap_q != '0)) begin
        assume (!req_valid_i);
      end
    end
  end

  always_comb begin
    if (rst_ni && !first_q) begin
      // the sum of a watched product is the last result of its slot, with no other result of it
      // in flight, so every product is applied once and in order
      if (sum_valid && sum_watch && !sum_dead && !kill_i) begin
        assert (value_t'(sum) == (watch_has_q ? watch_last_q : '0));
        assert (watch_older == '0);
      end

      // the ram is never read for the watched slot while one of its results is in flight
      if (rd_valid && !kill_i && (rd_half == watch_tag_i.half) &&
          (rd_bank_hi == watch_bank_hi) && (fp64_i || (rd_sub == watch_sub)) &&
          (rd_word == watch_word)) begin
        assert (watch_flight == '0);
      end

      // the watched slot is written by its first product before any result, and its ram word is
      // the last result once one has returned
      if (watch_has_q) begin
        assert (watch_written_q && (watch_ram_q == watch_last_q));
      end
      if (watch_written_q && !watch_has_q) begin
        assert (watch_pending != '0);
      end
      if (watch_pending != '0) begin
        assert (watch_written_q);
      end

      // a product in flight across a kill returns before the kill ends
      if (dead_flight) begin
        assert (kill_q);
      end

      // the tracker and the address stages follow the delivery line
      for (int d = 1; d <= Depth; d++) begin
        if (stage_valid_q[d] && (d <= (fp64_i ? Latency64 : Latency32))) begin
          assert (stage_tag_q[d].col < (BlkColTagW'(1) << plog[stage_tag_q[d].half]));
          assert (stage_tag_q[d].row <
                  (BlkRowTagW'(HalfSlots >> fp64_i) >> plog[stage_tag_q[d].half]));
          assert (stage_tag_q[d].col[BankW-2:0] == '0);
          assert (stage_watch_q[d] == (stage_tag_q[d] == watch_tag_i));
        end
      end
      for (int d = 1; d <= TrackDepth; d++) begin
        if (d <= (fp64_i ? Latency64 : Latency32)) begin
          assert (u_dut.track_valid_q[d] == stage_valid_q[d]);
          if (stage_valid_q[d]) begin
            assert (u_dut.track_tag_q[d] == stage_tag_q[d]);
          end
        end else begin
          assert (!u_dut.track_valid_q[d]);
        end
      end
      assert (u_dut.stage1_valid_q == stage_valid_q[1]);
      assert (u_dut.stage2_valid_q == stage_valid_q[2]);
      if (stage_valid_q[1]) begin
        assert (u_dut.stage1_q.slot == slot_of(stage_tag_q[1], plog[stage_tag_q[1].half]));
        assert (u_dut.stage1_q.place.half == stage_tag_q[1].half);
        assert (u_dut.stage1_q.live == (stage_valid_q[Live+1] &&
                (stage_tag_q[Live+1] == stage_tag_q[1])));
        assert (u_dut.stage1_q.registered == (stage_valid_q[Live+2] &&
                (stage_tag_q[Live+2] == stage_tag_q[1])));
      end
      if (fp64_i && stage_valid_q[2]) begin
        assert (u_dut.stage2_q.slot == slot_of(stage_tag_q[2], plog[stage_tag_q[2].half]));
        assert (u_dut.stage2_q.place.half == stage_tag_q[2].half);
        assert (u_dut.stage2_q.live == (stage_valid_q[Live+2] &&
                (stage_tag_q[Live+2] == stage_tag_q[2])));
        assert (u_dut.stage2_q.registered == (stage_valid_q[Live+3] &&
                (stage_tag_q[Live+3] == stage_tag_q[2])));
      end

      // no product is taken into a closed half, so a cleared half has nothing in flight
      if (fire) begin
        assert (open_i[req_tag_i.half] && !kill_i);
      end
      if (!busy) begin
        assert (half_flight[0] == '0 && half_flight[1] == '0);
      end
    end
  end
`endif

endmodule
