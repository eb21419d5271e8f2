module irz_convert_bcsr_merge (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic halt_i,
    input logic [irz_convert_bcsr_pkg::LaneCount-1:0] entry_valid_i,
    input irz_convert_bcsr_pkg::lane_entry_t entry_i[irz_convert_bcsr_pkg::LaneCount],
    output logic [irz_convert_bcsr_pkg::LaneCount-1:0] entry_pop_o,
    output logic rec_valid_o,
    input logic rec_ready_i,
    output irz_convert_bcsr_pkg::block_rec_t rec_o,
    output logic busy_o
);

  import irz_pkg::*;
  import irz_convert_bcsr_pkg::*;

  localparam int unsigned Lanes = LaneCount;
  localparam int unsigned Elements = 16;

  typedef logic [BlkDimW-1:0] bcol_t;

  logic                            open_q;
  bcol_t                           open_bcol_q;
  logic       [Elements-1:0][63:0] open_data_q;
  logic                            rec_valid_q;
  block_rec_t                      rec_q;

  logic       [   Lanes-1:0]       live;
  logic       [   Lanes-1:0]       is_min;
  logic       [   Lanes-1:0]       at_open;
  logic                            all_valid;
  logic                            all_eor;
  logic                            hit_open;
  bcol_t                           min_bcol;
  logic       [Elements-1:0]       place;
  logic       [Elements-1:0][63:0] placed;
  logic                            out_free;
  logic                            step;
  logic                            close_row;
  logic                            extend;
  logic                            begin_block;
  logic                            emit;

  assign all_valid = &entry_valid_i;
  always_comb begin
    for (int unsigned i = 0; i < Lanes; i++) begin
      live[i] = !entry_i[i].eor;
    end
  end
  assign all_eor = (live == '0);

  // lane i holds the smallest block column when no live lane is below it. The compares run
  // pairwise in parallel to keep the pop decision to one comparator level.
  always_comb begin
    for (int unsigned i = 0; i < Lanes; i++) begin
      is_min[i] = live[i];
      for (int unsigned j = 0; j < Lanes; j++) begin
        if (j != i && live[j] && (entry_i[j].bcol < entry_i[i].bcol)) begin
          is_min[i] = 1'b0;
        end
      end
      at_open[i] = (entry_i[i].bcol == open_bcol_q);
    end
  end

  always_comb begin
    min_bcol = '0;
    for (int unsigned i = 0; i < Lanes; i++) begin
      if (is_min[i]) begin
        min_bcol = min_bcol | entry_i[i].bcol;
      end
    end
  end
  assign hit_open = open_q && |(is_min & at_open);

  // element 4 r + c of the block comes from lane r
  always_comb begin
    for (int unsigned r = 0; r < Lanes; r++) begin
      for (int unsigned c = 0; c < 4; c++) begin
        place[4*r+c]  = is_min[r] && (entry_i[r].sub == 2'(c));
        placed[4*r+c] = place[4*r+c] ? entry_i[r].value : 64'd0;
      end
    end
  end

  assign out_free = !rec_valid_q || rec_ready_i;
  assign close_row = all_valid && all_eor;
  assign extend = all_valid && !all_eor && hit_open;
  assign begin_block = all_valid && !all_eor && !hit_open;
  assign emit = close_row || (begin_block && open_q);
  assign step = !halt_i && (extend || ((close_row || begin_block) && (!emit || out_free)));

  always_comb begin
    entry_pop_o = '0;
    if (step) begin
      entry_pop_o = close_row ? {Lanes{1'b1}} : is_min;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      rec_valid_q <= 1'b0;
    end else if (clear_i) begin
      open_q <= 1'b0;
      rec_valid_q <= 1'b0;
    end else begin
      if (step && emit) begin
        rec_valid_q <= 1'b1;
      end else if (rec_ready_i) begin
        rec_valid_q <= 1'b0;
      end
      if (step) begin
        open_q <= !close_row;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (step && emit) begin
      rec_q <= '{block: open_q, row_end: close_row, bcol: open_bcol_q, data: open_data_q};
    end
    if (step && begin_block) begin
      open_bcol_q <= min_bcol;
      open_data_q <= placed;
    end else if (step && extend) begin
      for (int unsigned e = 0; e < Elements; e++) begin
        if (place[e]) begin
          open_data_q[e] <= entry_i[e/4].value;
        end
      end
    end
  end

  assign rec_valid_o = rec_valid_q;
  assign rec_o = rec_q;
  assign busy_o = open_q || rec_valid_q;

`ifndef SYNTHESIS
  rec_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(
      rec_o
  ));
  pop_only_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (entry_pop_o & ~entry_valid_i) == '0);
  min_found_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) all_valid && !all_eor |-> is_min != '0);
  columns_rise_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      step && begin_block && open_q |-> min_bcol > open_bcol_q);
`endif

endmodule
