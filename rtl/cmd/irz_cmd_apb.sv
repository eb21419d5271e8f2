module irz_cmd_apb
  import irz_cmd_pkg::*;
#(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg,
    parameter type apb_req_t = irz_pkg::apb_req_t,
    parameter type apb_rsp_t = irz_pkg::apb_rsp_t
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    // pprot is accepted and ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  apb_req_t                                        apb_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output apb_rsp_t                                        apb_rsp_o,
    output logic                 [NumQueues-1:0]            queue_access_o,
    output logic                                            queue_write_o,
    output logic                 [          7:0]            queue_offset_o,
    output logic                 [         31:0]            queue_wdata_o,
    input  logic                 [NumQueues-1:0]            queue_refuse_i,
    input  logic                 [NumQueues-1:0][     31:0] queue_rdata_i,
    input  logic                 [NumQueues-1:0][SlotW-1:0] queue_tail_i,
    output logic                                            ram_req_o,
    output logic                                            ram_we_o,
    output logic                 [ RamAddrW-1:0]            ram_addr_o,
    output logic                 [     RowW-1:0]            ram_wdata_o,
    input  logic                 [     RowW-1:0]            ram_rdata_i,
    input  logic                                            busy_i,
    input  queue_idx_t                                      busy_queue_i,
    input  logic                 [          7:0]            busy_opcode_i,
    input  logic                 [     IrqW-1:0]            irq_set_i,
    input  logic                                            err_set_i,
    input  irz_pkg::irz_status_e                            err_code_i,
    input  queue_idx_t                                      err_queue_i,
    input  irz_pkg::axi_addr_t                              err_addr_i,
    input  logic                 [         63:0]            perf_cycles_i,
    input  logic                 [         63:0]            perf_busy_i,
    output logic                                            irq_o
);

  localparam logic [31:0] ConfigValue = {
    8'(Cfg.NumUnits), 4'(Cfg.NumWrPorts), 4'(Cfg.NumRdPorts), 8'(Cfg.RingSlots), 8'(Cfg.NumQueues)
  };

  // paddr fields
  localparam int unsigned OffsetW = irz_pkg::QueueStrideLog2;
  localparam int unsigned PageLsb = OffsetW + QueueW;
  localparam int unsigned PageW = irz_pkg::ApbAddrW - PageLsb;
  localparam int unsigned WindowBit = $clog2(irz_pkg::QRegWindow);
  localparam int unsigned WordLsb = $clog2(irz_pkg::ApbDataW / 8);
  localparam int unsigned RegIdxW = OffsetW - WordLsb;
  localparam int unsigned StrobeW = irz_pkg::ApbDataW / 8;

  localparam logic [PageW-1:0] GlobalPage = '0;
  localparam logic [PageW-1:0] QueuePage = PageW'(irz_pkg::QueueBase >> PageLsb);
  localparam logic [RegIdxW-1:0] LastQueueReg = RegIdxW'(irz_pkg::QRegWordMask >> WordLsb);
  localparam logic [StrobeW-1:0] FullStrobe = '1;

  apb_state_e                                   state_q;
  logic                 [irz_pkg::ApbAddrW-1:0] addr_q;
  logic                                         write_q;
  logic                 [irz_pkg::ApbDataW-1:0] wdata_q;
  logic                 [          StrobeW-1:0] strb_q;

  // decoded access
  logic                                         dec_global_q;
  logic                                         dec_queue_q;
  logic                                         dec_window_q;
  logic                                         dec_error_q;
  queue_idx_t                                   dec_qidx_q;
  logic                 [                  7:0] dec_offset_q;
  logic                                         global_mapped;
  logic                                         global_ro;
  logic                                         queue_mapped;
  logic                                         queue_ro;
  logic                                         is_global;
  logic                                         is_queue;

  // response
  logic                                         pready_q;
  logic                                         pslverr_q;
  logic                 [irz_pkg::ApbDataW-1:0] prdata_q;
  logic                                         accept_q;
  logic                 [         RamAddrW-1:0] ram_addr_q;
  logic                 [         LaneIdxW-1:0] lane_q;

  // global registers
  logic                 [             IrqW-1:0] irq_status_q;
  logic                 [             IrqW-1:0] irq_enable_q;
  logic                                         err_valid_q;
  irz_pkg::irz_status_e                         err_code_q;
  queue_idx_t                                   err_queue_q;
  irz_pkg::axi_addr_t                           err_addr_q;
  logic                                         irq_q;

  logic                                         access;
  logic                                         exec;
  logic                                         exec_global_write;
  logic                                         window_write;
  logic                                         queue_refuse;
  logic                 [irz_pkg::ApbDataW-1:0] global_rdata;
  logic                 [irz_pkg::ApbDataW-1:0] exec_rdata;
  logic                                         exec_error;
  logic                 [             RowW-1:0] merged_row;

  assign access = apb_req_i.psel && apb_req_i.penable;

  // address decode
  assign is_global = (addr_q[irz_pkg::ApbAddrW-1:PageLsb] == GlobalPage);
  assign is_queue = (addr_q[irz_pkg::ApbAddrW-1:PageLsb] == QueuePage);

  always_comb begin
    global_mapped = 1'b0;
    global_ro = 1'b0;
    case (addr_q)
      irz_pkg::RegId, irz_pkg::RegConfig, irz_pkg::RegStatus, irz_pkg::RegErrStatus,
      irz_pkg::RegErrAddrLo, irz_pkg::RegErrAddrHi, irz_pkg::RegPerfCyclesLo,
      irz_pkg::RegPerfCyclesHi, irz_pkg::RegPerfBusyLo, irz_pkg::RegPerfBusyHi: begin
        global_mapped = 1'b1;
        global_ro = 1'b1;
      end
      irz_pkg::RegIrqStatus, irz_pkg::RegIrqEnable, irz_pkg::RegErrClear: begin
        global_mapped = 1'b1;
      end
      default: begin
        global_mapped = 1'b0;
      end
    endcase
  end

  assign queue_mapped = addr_q[WindowBit] || (addr_q[OffsetW-1:WordLsb] <= LastQueueReg);

  always_comb begin
    case (addr_q[OffsetW-1:0])
      irz_pkg::QRegStatus, irz_pkg::QRegHead, irz_pkg::QRegTail, irz_pkg::QRegSeq,
      irz_pkg::QRegCplWrite, irz_pkg::QRegWordMask:
      queue_ro = 1'b1;
      default: queue_ro = 1'b0;
    endcase
  end

  // transfer sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ApbIdle;
    end else begin
      case (state_q)
        ApbIdle: begin
          if (access) begin
            state_q <= ApbDecode;
          end
        end
        ApbDecode: state_q <= ApbExec;
        ApbExec:   state_q <= (window_write && !queue_refuse) ? ApbMerge : ApbResp;
        ApbMerge:  state_q <= ApbResp;
        default:   state_q <= ApbIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == ApbIdle && access) begin
      addr_q  <= apb_req_i.paddr;
      write_q <= apb_req_i.pwrite;
      wdata_q <= apb_req_i.pwdata;
      strb_q  <= apb_req_i.pstrb;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_global_q <= 1'b0;
      dec_queue_q  <= 1'b0;
      dec_window_q <= 1'b0;
      dec_error_q  <= 1'b0;
      dec_qidx_q   <= '0;
      dec_offset_q <= '0;
    end else if (state_q == ApbDecode) begin
      dec_global_q <= is_global && global_mapped;
      dec_queue_q <= is_queue && queue_mapped;
      dec_window_q <= is_queue && addr_q[WindowBit];
      dec_error_q  <= (addr_q[WordLsb-1:0] != '0) ||
          !((is_global && global_mapped) || (is_queue && queue_mapped)) ||
          (write_q && (strb_q != FullStrobe)) ||
          (write_q && ((is_global && global_ro) || (is_queue && queue_ro)));
      dec_qidx_q <= addr_q[PageLsb-1:OffsetW];
      dec_offset_q <= addr_q[OffsetW-1:0];
    end
  end

  // execute
  assign exec = (state_q == ApbExec) && !dec_error_q;
  assign exec_global_write = exec && dec_global_q && write_q;
  assign window_write = exec && dec_queue_q && dec_window_q && write_q;

  for (genvar q = 0; q < NumQueues; q++) begin : gen_queue_access
    assign queue_access_o[q] = exec && dec_queue_q && (dec_qidx_q == queue_idx_t'(q));
  end

  assign queue_write_o  = write_q;
  assign queue_offset_o = dec_offset_q;
  assign queue_wdata_o  = wdata_q;
  assign queue_refuse   = queue_refuse_i[dec_qidx_q];

  always_comb begin
    global_rdata = '0;
    case (dec_offset_q)
      irz_pkg::RegId[7:0]: global_rdata = irz_pkg::IrzIdValue;
      irz_pkg::RegConfig[7:0]: global_rdata = ConfigValue;
      irz_pkg::RegStatus[7:0]: begin
        global_rdata[0] = busy_i;
        global_rdata[7:4] = busy_i ? busy_queue_i : '0;
        global_rdata[15:8] = busy_i ? busy_opcode_i : '0;
      end
      irz_pkg::RegIrqStatus[7:0]: global_rdata[IrqW-1:0] = irq_status_q;
      irz_pkg::RegIrqEnable[7:0]: global_rdata[IrqW-1:0] = irq_enable_q;
      irz_pkg::RegErrStatus[7:0]: begin
        global_rdata[0] = err_valid_q;
        global_rdata[7:4] = err_code_q;
        global_rdata[11:8] = err_queue_q;
      end
      irz_pkg::RegErrAddrLo[7:0]: global_rdata = err_addr_q[31:0];
      irz_pkg::RegErrAddrHi[7:0]: global_rdata = err_addr_q[63:32];
      irz_pkg::RegPerfCyclesLo[7:0]: global_rdata = perf_cycles_i[31:0];
      irz_pkg::RegPerfCyclesHi[7:0]: global_rdata = perf_cycles_i[63:32];
      irz_pkg::RegPerfBusyLo[7:0]: global_rdata = perf_busy_i[31:0];
      irz_pkg::RegPerfBusyHi[7:0]: global_rdata = perf_busy_i[63:32];
      default: global_rdata = '0;
    endcase
  end

  assign exec_error = dec_error_q || (dec_queue_q && queue_refuse);
  assign exec_rdata = (dec_error_q || write_q) ? '0 :
                      dec_global_q ? global_rdata : queue_rdata_i[dec_qidx_q];

  // response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
      accept_q  <= 1'b0;
    end else begin
      pready_q <= 1'b0;
      if (state_q == ApbExec) begin
        pready_q  <= !(window_write && !queue_refuse);
        pslverr_q <= exec_error;
        prdata_q  <= exec_rdata;
        accept_q  <= window_write && !queue_refuse;
      end else if (state_q == ApbMerge) begin
        pready_q <= 1'b1;
        accept_q <= 1'b0;
      end else if (state_q == ApbResp) begin
        pslverr_q <= 1'b0;
        prdata_q  <= '0;
      end
    end
  end

  assign apb_rsp_o.pready  = pready_q;
  assign apb_rsp_o.pslverr = pslverr_q;
  assign apb_rsp_o.prdata  = prdata_q;

  // window word merge
  // The row is read in the execute cycle whether or not the write is accepted.
  always_ff @(posedge clk_i) begin
    if (state_q == ApbExec) begin
      ram_addr_q <= {dec_qidx_q, queue_tail_i[dec_qidx_q], dec_offset_q[WordIdxW+1:LaneIdxW+2]};
      lane_q     <= dec_offset_q[LaneIdxW+1:2];
    end
  end

  always_comb begin
    merged_row = ram_rdata_i;
    merged_row[lane_q*32+:32] = wdata_q;
  end

  assign ram_req_o = window_write || (state_q == ApbMerge && accept_q);
  assign ram_we_o = (state_q == ApbMerge);
  assign ram_addr_o = (state_q == ApbMerge) ? ram_addr_q :
      {dec_qidx_q, queue_tail_i[dec_qidx_q], dec_offset_q[WordIdxW+1:LaneIdxW+2]};
  assign ram_wdata_o = merged_row;

  // interrupt status and enable
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      if (exec_global_write && dec_offset_q == irz_pkg::RegIrqStatus[7:0]) begin
        irq_status_q <= (irq_status_q & ~wdata_q[IrqW-1:0]) | irq_set_i;
      end else begin
        irq_status_q <= irq_status_q | irq_set_i;
      end
      if (exec_global_write && dec_offset_q == irz_pkg::RegIrqEnable[7:0]) begin
        irq_enable_q <= wdata_q[IrqW-1:0];
      end
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq_o = irq_q;

  // first error
  // An error offered in the cycle of an ERR_CLEAR write is kept.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_code_q  <= irz_pkg::StatusOk;
      err_queue_q <= '0;
      err_addr_q  <= '0;
    end else begin
      if (err_set_i && (!err_valid_q ||
          (exec_global_write && dec_offset_q == irz_pkg::RegErrClear[7:0]))) begin
        err_valid_q <= 1'b1;
        err_code_q  <= err_code_i;
        err_queue_q <= err_queue_i;
        err_addr_q  <= err_addr_i;
      end else if (exec_global_write && dec_offset_q == irz_pkg::RegErrClear[7:0]) begin
        err_valid_q <= 1'b0;
        err_code_q  <= irz_pkg::StatusOk;
        err_queue_q <= '0;
        err_addr_q  <= '0;
      end
    end
  end

`ifndef SYNTHESIS
  property p_ready_in_access;
    @(posedge clk_i) disable iff (!rst_ni) pready_q |-> apb_req_i.psel && apb_req_i.penable;
  endproperty
  assert property (p_ready_in_access);

  property p_ready_one_cycle;
    @(posedge clk_i) disable iff (!rst_ni) pready_q |=> !pready_q;
  endproperty
  assert property (p_ready_one_cycle);

  property p_error_with_ready;
    @(posedge clk_i) disable iff (!rst_ni) pslverr_q |-> pready_q;
  endproperty
  assert property (p_error_with_ready);

  property p_request_held;
    @(posedge clk_i) disable iff (!rst_ni)
    (state_q != ApbIdle) && (state_q != ApbResp) |-> access && $stable(
        apb_req_i.paddr
    ) && $stable(
        apb_req_i.pwrite
    );
  endproperty
  assert property (p_request_held);

  property p_merge_after_read;
    @(posedge clk_i) disable iff (!rst_ni) (state_q == ApbMerge) |-> $past(
        ram_req_o && !ram_we_o
    );
  endproperty
  assert property (p_merge_after_read);
`endif

endmodule
