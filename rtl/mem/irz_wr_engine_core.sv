module irz_wr_engine_core #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg,
    parameter type axi_req_t = irz_pkg::axi_wr_req_t,
    parameter type axi_rsp_t = irz_pkg::axi_wr_rsp_t,
    parameter int unsigned NumClients = irz_pkg::NumWrClients,
    parameter int unsigned BeatBufDepth = irz_wr_engine_pkg::BeatBufDepth,
    parameter int unsigned AwQueueDepth = irz_wr_engine_pkg::AwQueueDepth,
    parameter int unsigned WOutDepth = irz_wr_engine_pkg::WOutDepth,
    parameter int unsigned MergeHold = irz_wr_engine_pkg::MergeHold
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            active_i,
    input  irz_pkg::irz_region_t  [irz_pkg::NumRegions-1:0] region_i,
    input  logic                                            kill_i,
    output logic                                            idle_o,
    output logic                                            err_valid_o,
    output irz_pkg::irz_err_t                               err_o,
    input  logic                  [         NumClients-1:0] beat_valid_i,
    output logic                  [         NumClients-1:0] beat_ready_o,
    input  irz_pkg::irz_wr_beat_t                           beat_i      [    NumClients],
    input  logic                                            rec_valid_i,
    output logic                                            rec_ready_o,
    input  irz_pkg::irz_rec_req_t                           rec_i,
    output logic                                            rec_done_o,
    output logic                                            rec_err_o,
    output logic                                            rec_idle_o,
    output axi_req_t                                        axi_req_o   [Cfg.NumWrPorts],
    input  axi_rsp_t                                        axi_rsp_i   [Cfg.NumWrPorts]
);

  import irz_wr_engine_pkg::*;

  localparam int unsigned NumPorts = Cfg.NumWrPorts;
  localparam int unsigned PortIdxW = (NumPorts > 1) ? $clog2(NumPorts) : 1;
  localparam int unsigned RecCntW = $clog2(RecOutstanding + 1);

  if ((NumPorts & (NumPorts - 1)) != 0) begin : gen_ports_check
    $error("irz_wr_engine: NumWrPorts must be a power of two");
  end

  logic               [NumPorts-1:0][NumClients-1:0] port_beat_ready;
  logic               [NumPorts-1:0][NumClients-1:0] port_client_lock;
  logic               [NumPorts-1:0][NumClients-1:0] port_client_busy;
  logic               [NumPorts-1:0]                 port_rec_ready;
  logic               [NumPorts-1:0]                 stage_valid;
  irz_wr_stage_t                                     stage             [NumPorts];
  logic               [NumPorts-1:0]                 beat_room;
  logic               [NumPorts-1:0]                 burst_room;
  logic               [NumPorts-1:0]                 data_idle;
  logic               [NumPorts-1:0]                 bounds_valid;
  irz_pkg::axi_addr_t                                bounds_addr       [NumPorts];
  logic               [NumPorts-1:0]                 write_error_valid;
  irz_pkg::axi_addr_t                                write_error_addr  [NumPorts];
  logic               [NumPorts-1:0]                 rec_b_valid;
  logic               [NumPorts-1:0]                 rec_b_err;

  logic               [ RecCntW-1:0]                 rec_cnt_q;
  logic                                              rec_room;
  logic                                              rec_fire;
  logic               [PortIdxW-1:0]                 rec_port;
  logic                                              order_valid;
  logic               [PortIdxW-1:0]                 order_head;
  logic                                              order_in_ready;
  logic               [ RecCntW-1:0]                 order_count;
  logic               [NumPorts-1:0][   RecCntW-1:0] result_count;
  logic               [NumPorts-1:0]                 result_valid;
  logic               [NumPorts-1:0]                 result_err;
  logic               [NumPorts-1:0]                 result_in_ready;
  logic               [NumPorts-1:0]                 result_pop;
  logic                                              rec_finish;

  logic                                              err_valid_d;
  irz_pkg::irz_err_t                                 err_d;

  // ports
  for (genvar p = 0; p < NumPorts; p++) begin : gen_port
    always_comb begin
      port_client_busy[p] = '0;
      for (int q = 0; q < NumPorts; q++) begin
        if (q != p) begin
          port_client_busy[p] = port_client_busy[p] | port_client_lock[q];
        end
      end
    end

    irz_wr_engine_ingress #(
        .Cfg       (Cfg),
        .NumClients(NumClients),
        .Port      (p)
    ) u_ingress (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .active_i     (active_i),
        .kill_i       (kill_i),
        .beat_valid_i (beat_valid_i),
        .beat_ready_o (port_beat_ready[p]),
        .beat_i       (beat_i),
        .client_busy_i(port_client_busy[p]),
        .client_lock_o(port_client_lock[p]),
        .rec_valid_i  (rec_valid_i),
        .rec_ready_o  (port_rec_ready[p]),
        .rec_i        (rec_i),
        .rec_room_i   (rec_room),
        .beat_room_i  (beat_room[p]),
        .burst_room_i (burst_room[p]),
        .stage_valid_o(stage_valid[p]),
        .stage_o      (stage[p])
    );

    irz_wr_engine_port #(
        .Cfg         (Cfg),
        .axi_req_t   (axi_req_t),
        .axi_rsp_t   (axi_rsp_t),
        .BeatBufDepth(BeatBufDepth),
        .AwQueueDepth(AwQueueDepth),
        .WOutDepth   (WOutDepth),
        .MergeHold   (MergeHold)
    ) u_port (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .active_i           (active_i),
        .region_i           (region_i),
        .stage_valid_i      (stage_valid[p]),
        .stage_i            (stage[p]),
        .beat_room_o        (beat_room[p]),
        .burst_room_o       (burst_room[p]),
        .data_idle_o        (data_idle[p]),
        .bounds_valid_o     (bounds_valid[p]),
        .bounds_addr_o      (bounds_addr[p]),
        .write_error_valid_o(write_error_valid[p]),
        .write_error_addr_o (write_error_addr[p]),
        .rec_b_valid_o      (rec_b_valid[p]),
        .rec_b_err_o        (rec_b_err[p]),
        .axi_req_o          (axi_req_o[p]),
        .axi_rsp_i          (axi_rsp_i[p])
    );
  end

  always_comb begin
    beat_ready_o = '0;
    for (int p = 0; p < NumPorts; p++) begin
      beat_ready_o = beat_ready_o | port_beat_ready[p];
    end
  end

  assign rec_ready_o = |port_rec_ready;
  assign idle_o = &data_idle;

  // record order
  assign rec_room = (rec_cnt_q < RecCntW'(RecOutstanding));
  assign rec_fire = rec_valid_i && rec_ready_o;

  if (NumPorts > 1) begin : gen_rec_port
    assign rec_port = rec_i.addr[GranuleLog2+:PortIdxW];
  end else begin : gen_rec_port_single
    assign rec_port = '0;
  end

  irz_fifo #(
      .T    (logic [PortIdxW-1:0]),
      .Depth(RecOutstanding)
  ) u_rec_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (rec_fire),
      .in_ready_o (order_in_ready),
      .in_data_i  (rec_port),
      .out_valid_o(order_valid),
      .out_ready_i(rec_finish),
      .out_data_o (order_head),
      .count_o    (order_count)
  );

  for (genvar p = 0; p < NumPorts; p++) begin : gen_rec_result
    assign result_pop[p] = rec_finish && (order_head == PortIdxW'(p));

    irz_fifo #(
        .T    (logic),
        .Depth(RecOutstanding)
    ) u_rec_result (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (rec_b_valid[p]),
        .in_ready_o (result_in_ready[p]),
        .in_data_i  (rec_b_err[p]),
        .out_valid_o(result_valid[p]),
        .out_ready_i(result_pop[p]),
        .out_data_o (result_err[p]),
        .count_o    (result_count[p])
    );
  end

  assign rec_finish = order_valid && result_valid[order_head];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_cnt_q  <= '0;
      rec_done_o <= 1'b0;
      rec_err_o  <= 1'b0;
    end else begin
      rec_cnt_q  <= rec_cnt_q + RecCntW'(rec_fire) - RecCntW'(rec_finish);
      rec_done_o <= rec_finish;
      rec_err_o  <= rec_finish && result_err[order_head];
    end
  end

  assign rec_idle_o = (rec_cnt_q == '0);

  // error events, lowest port first and bounds ahead of b errors within a port
  always_comb begin
    err_valid_d = 1'b0;
    err_d.code  = irz_pkg::StatusOk;
    err_d.addr  = '0;
    for (int p = NumPorts - 1; p >= 0; p--) begin
      if (write_error_valid[p]) begin
        err_valid_d = 1'b1;
        err_d.code  = irz_pkg::StatusWriteError;
        err_d.addr  = write_error_addr[p];
      end
      if (bounds_valid[p]) begin
        err_valid_d = 1'b1;
        err_d.code  = irz_pkg::StatusBounds;
        err_d.addr  = bounds_addr[p];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_o <= 1'b0;
      err_o.code  <= irz_pkg::StatusOk;
      err_o.addr  <= '0;
    end else begin
      err_valid_o <= err_valid_d;
      if (err_valid_d) begin
        err_o <= err_d;
      end
    end
  end

`ifndef SYNTHESIS
  // a flop whose reset saw no falling edge in simulation takes its reset value at the first clock
  // edge, so the checks of outputs in reset start after that edge
  logic first_edge_q;

  initial begin
    first_edge_q = 1'b0;
  end

  always @(posedge clk_i) begin
    first_edge_q <= 1'b1;
  end

  for (genvar c = 0; c < NumClients; c++) begin : gen_client_assert
    irz_pkg::irz_wr_beat_t beat_q;
    logic                  held_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q <= 1'b0;
      end else begin
        held_q <= beat_valid_i[c] && !beat_ready_o[c] && !kill_i;
      end
    end

    always_ff @(posedge clk_i) begin
      beat_q <= beat_i[c];
    end

    property p_beat_stable;
      @(posedge clk_i) disable iff (!rst_ni) held_q && !kill_i |-> beat_valid_i[c] && beat_i[c] == beat_q;
    endproperty
    assert property (p_beat_stable);
  end

  property p_rec_stable;
    @(posedge clk_i) disable iff (!rst_ni) rec_valid_i && !rec_ready_o |=> rec_valid_i && $stable(
        rec_i
    );
  endproperty
  assert property (p_rec_stable);

  property p_one_port_per_client;
    @(posedge clk_i) disable iff (!rst_ni) $onehot0(
        port_rec_ready
    ) && ((port_beat_ready[0] & port_beat_ready[NumPorts-1]) == '0 || NumPorts == 1);
  endproperty
  assert property (p_one_port_per_client);

  property p_client_locked_once;
    @(posedge clk_i) disable iff (!rst_ni)
    (port_client_lock[0] & port_client_lock[NumPorts-1]) == '0 || NumPorts == 1;
  endproperty
  assert property (p_client_locked_once);

  logic [RecCntW+PortIdxW-1:0] result_total;

  always_comb begin
    result_total = '0;
    for (int p = 0; p < NumPorts; p++) begin
      result_total = result_total + (RecCntW + PortIdxW)'(result_count[p]);
    end
  end

  property p_rec_cnt_bound;
    @(posedge clk_i) disable iff (!rst_ni)
    rec_cnt_q <= RecCntW'(RecOutstanding) && order_count == rec_cnt_q &&
        result_total <= (RecCntW + PortIdxW)'(rec_cnt_q);
  endproperty
  assert property (p_rec_cnt_bound);

  property p_rec_order_room;
    @(posedge clk_i) disable iff (!rst_ni) rec_fire |-> order_in_ready;
  endproperty
  assert property (p_rec_order_room);

  property p_rec_result_room;
    @(posedge clk_i) disable iff (!rst_ni) (rec_b_valid & ~result_in_ready) == '0;
  endproperty
  assert property (p_rec_result_room);

  property p_outputs_low_in_reset;
    @(posedge clk_i) disable iff (!first_edge_q) !rst_ni |-> !(|beat_ready_o) && !rec_ready_o && !err_valid_o && !rec_done_o;
  endproperty
  assert property (p_outputs_low_in_reset);
`endif

endmodule
