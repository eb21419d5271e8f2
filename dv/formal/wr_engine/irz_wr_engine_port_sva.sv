module irz_wr_engine_port_sva #(
    parameter type axi_req_t = irz_pkg::axi_wr_req_t,
    parameter type axi_rsp_t = irz_pkg::axi_wr_rsp_t,
    parameter int unsigned WBound = 4
) (
    input logic                                                       clk_i,
    input logic                                                       rst_ni,
    input irz_pkg::irz_region_t             [irz_pkg::NumRegions-1:0] region_i,
    input logic                                                       commit,
    input irz_wr_engine_pkg::irz_wr_stage_t                           s2_q,
    input logic                                                       data_idle_o,
    input axi_req_t                                                   axi_req_o,
    input axi_rsp_t                                                   axi_rsp_i
);

  typedef struct packed {
    logic               rec;
    irz_pkg::axi_addr_t addr;
    int unsigned        len;
    logic               valid;
    irz_pkg::axi_addr_t base;
    irz_pkg::axi_addr_t limit;
  } burst_t;

  // committed bursts, once in aw order and once in w order
  burst_t               aw_queue    [$];
  burst_t               w_queue     [$];
  int                   open_bursts;
  int unsigned          w_beat;
  int unsigned          w_wait;
  logic                 aw_fire;
  logic                 w_fire;
  burst_t               committed;
  burst_t               aw_head;
  burst_t               w_head;
  logic                 aw_known;
  logic                 w_known;
  logic                 w_outside;
  logic                 data_open;
  irz_pkg::irz_region_t region;

  assign aw_fire = axi_req_o.aw_valid && axi_rsp_i.aw_ready;
  assign w_fire  = axi_req_o.w_valid && axi_rsp_i.w_ready;

  always_comb begin
    region = '0;
    if (int'(s2_q.region) < irz_pkg::NumRegions) begin
      region = region_i[s2_q.region];
    end
    committed.rec = s2_q.rec;
    committed.addr = s2_q.burst_addr;
    committed.len = int'(s2_q.len);
    committed.valid = region.valid;
    committed.base = region.base;
    committed.limit = region.limit;

    aw_known = (aw_queue.size() != 0);
    w_known = (w_queue.size() != 0);
    aw_head = aw_known ? aw_queue[0] : committed;
    w_head = w_known ? w_queue[0] : committed;

    // every strobed byte of a data beat against the region the burst was checked with
    w_outside = !w_head.rec && !w_head.valid;
    for (int i = 0; i < irz_pkg::BeatBytes; i++) begin
      irz_pkg::axi_addr_t byte_addr;
      byte_addr = w_head.addr + irz_pkg::axi_addr_t'(w_beat) * irz_pkg::BeatBytes +
          irz_pkg::axi_addr_t'(i);
      if (!w_head.rec && axi_req_o.w.strb[i] &&
          ((byte_addr < w_head.base) || (byte_addr > w_head.limit))) begin
        w_outside = 1'b1;
      end
    end

    data_open = 1'b0;
    foreach (w_queue[i]) begin
      if (!w_queue[i].rec) begin
        data_open = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_queue.delete();
      w_queue.delete();
      open_bursts <= 0;
      w_beat <= 0;
      w_wait <= 0;
    end else begin
      if (commit) begin
        aw_queue.push_back(committed);
        w_queue.push_back(committed);
      end
      if (aw_fire && aw_known) begin
        void'(aw_queue.pop_front());
      end
      if (w_fire && w_known) begin
        if (axi_req_o.w.last) begin
          void'(w_queue.pop_front());
          w_beat <= 0;
        end else begin
          w_beat <= w_beat + 1;
        end
      end
      open_bursts <= open_bursts + int'(aw_fire) - int'(w_fire && axi_req_o.w.last);
      if (open_bursts > 0 && !axi_req_o.w_valid) begin
        w_wait <= w_wait + 1;
      end else begin
        w_wait <= 0;
      end
    end
  end

  property p_aw_committed;
    @(posedge clk_i) disable iff (!rst_ni)
    aw_fire |-> aw_known && axi_req_o.aw.addr == aw_head.addr &&
        int'(axi_req_o.aw.len) == aw_head.len;
  endproperty
  assert property (p_aw_committed);

  property p_w_committed;
    @(posedge clk_i) disable iff (!rst_ni) axi_req_o.w_valid |-> w_known;
  endproperty
  assert property (p_w_committed);

  property p_w_inside;
    @(posedge clk_i) disable iff (!rst_ni) w_fire |-> !w_outside;
  endproperty
  assert property (p_w_inside);

  property p_w_count;
    @(posedge clk_i) disable iff (!rst_ni) w_fire |-> axi_req_o.w.last == (w_beat == w_head.len);
  endproperty
  assert property (p_w_count);

  property p_w_follows_aw;
    @(posedge clk_i) disable iff (!rst_ni) w_wait < WBound;
  endproperty
  assert property (p_w_follows_aw);

  property p_idle_empty;
    @(posedge clk_i) disable iff (!rst_ni) data_idle_o |-> !data_open;
  endproperty
  assert property (p_idle_empty);

endmodule

bind irz_wr_engine_port irz_wr_engine_port_sva #(
    .axi_req_t(axi_req_t),
    .axi_rsp_t(axi_rsp_t)
) u_port_sva (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .region_i   (region_i),
    .commit     (commit),
    .s2_q       (s2_q),
    .data_idle_o(data_idle_o),
    .axi_req_o  (axi_req_o),
    .axi_rsp_i  (axi_rsp_i)
);
