module irz_tb_region_check #(
    parameter int unsigned NumWr = 2
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input irz_pkg::apb_req_t    apb_req_i,
    input irz_pkg::apb_rsp_t    apb_rsp_i,
    input irz_pkg::axi_wr_req_t wr_req_i [NumWr],
    input irz_pkg::axi_wr_rsp_t wr_rsp_i [NumWr]
);

  import irz_pkg::*;
  import irz_tb_pkg::*;

  localparam int unsigned MaxRegions = 3;
  localparam logic [7:0] CmdSpmv = 8'd1;
  localparam logic [7:0] CmdSpmm = 8'd2;
  localparam logic [7:0] CmdSpgemm = 8'd3;
  localparam logic [7:0] CmdSymbolic = 8'd4;
  localparam logic [7:0] CmdConvert = 8'd5;
  localparam logic [7:0] CmdDot = 8'd6;
  localparam logic [7:0] CmdAxpy = 8'd7;

  // sizes are kept wider than an address, so a region of a bad descriptor never wraps
  typedef logic [127:0] wide_t;

  typedef struct {
    int unsigned count;
    wide_t       base[MaxRegions];
    wide_t       size[MaxRegions];
  } regions_t;

  typedef struct {
    addr_t       addr;
    int unsigned len;
    int unsigned beat;
  } burst_t;

  logic [31:0] window[Queues][DescWords];
  int unsigned next_seq[Queues];
  addr_t cpl_base[Queues];
  int unsigned cpl_size[Queues];
  regions_t outstanding[longint unsigned];
  burst_t bursts[NumWr][$];

  bit region_error = 1'b0;
  string error_message;

  function automatic longint unsigned command_key(int unsigned queue, logic [31:0] seq);
    return {32'(queue), seq};
  endfunction

  function automatic wide_t field(int unsigned queue, int unsigned word);
    return wide_t'({window[queue][word+1], window[queue][word]});
  endfunction

  // output regions as the descriptor declares them

  function automatic regions_t declared(int unsigned queue);
    regions_t regions;
    logic [7:0] opcode = window[queue][0][7:0];
    logic [3:0] dtype = window[queue][0][11:8];
    bit to_csr = window[queue][1][1];
    wide_t m = wide_t'(window[queue][2]);
    wide_t n = wide_t'(window[queue][4]);
    wide_t ldc = wide_t'(window[queue][6]);
    wide_t mb = (m + 3) / 4;
    wide_t cap = field(queue, 30);
    wide_t out_size = (dtype == 4'd0 || dtype > 4'd3) ? 8 : 4;
    wide_t in_size = (dtype == 4'd0 || dtype > 4'd3) ? 8 : (dtype == 4'd1) ? 4 :
        (dtype == 4'd2) ? 2 : 1;
    regions.count = 1;
    regions.base[0] = field(queue, 24);
    regions.base[1] = field(queue, 26);
    regions.base[2] = field(queue, 28);
    case (opcode)
      CmdSpmv, CmdAxpy: regions.size[0] = m * out_size;
      CmdSpmm: regions.size[0] = (m == 0) ? 0 : ((m - 1) * ldc + n) * out_size;
      CmdSpgemm: begin
        regions.count = 3;
        regions.size[0] = 8 * (mb + 1);
        regions.size[1] = 4 * cap;
        regions.size[2] = 16 * out_size * cap;
      end
      CmdSymbolic: regions.size[0] = 8 * (mb + 1);
      CmdConvert: begin
        regions.count = 3;
        regions.size[0] = to_csr ? 8 * (m + 1) : 8 * (mb + 1);
        regions.size[1] = 4 * cap;
        regions.size[2] = to_csr ? in_size * cap : 16 * in_size * cap;
      end
      CmdDot: regions.size[0] = 8;
      default: regions.count = 0;
    endcase
    return regions;
  endfunction

  function automatic bit in_ring(wide_t beat);
    for (int q = 0; q < int'(Queues); q++) begin
      wide_t base = wide_t'(cpl_base[q]);
      if (cpl_size[q] != 0 && beat + BeatBytes > base &&
          beat < base + wide_t'(RecordBytes * cpl_size[q]))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit in_outputs(wide_t beat);
    foreach (outstanding[key]) begin
      for (int r = 0; r < int'(outstanding[key].count); r++) begin
        if (outstanding[key].size[r] != 0 && beat + BeatBytes > outstanding[key].base[r] &&
            beat < outstanding[key].base[r] + outstanding[key].size[r])
          return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // every beat of a burst must touch a completion ring or an output region of a command whose
  // record has not been written, whatever its strobes
  function automatic string check_burst(int unsigned port, addr_t addr, int unsigned len);
    for (int unsigned b = 0; b <= len; b++) begin
      wide_t beat = wide_t'(addr) + wide_t'(BeatBytes * b);
      if (!in_ring(beat) && !in_outputs(beat)) begin
        return $sformatf(
            "wr port %0d: AW at %h len %0d, beat %h lies outside every declared output region",
            port,
            addr,
            len,
            beat
        );
      end
    end
    return "";
  endfunction

  function automatic int ring_of(addr_t addr);
    for (int q = 0; q < int'(Queues); q++) begin
      if (cpl_size[q] != 0 && addr >= cpl_base[q] &&
          addr < cpl_base[q] + addr_t'(RecordBytes * cpl_size[q]))
        return q;
    end
    return -1;
  endfunction

  task automatic apb_write(logic [ApbAddrW-1:0] addr, logic [31:0] data);
    int unsigned queue = int'(addr[11:8]);
    if (addr[15:12] != 4'h1) return;
    if (addr[7:0] >= QRegWindow) begin
      window[queue][(addr[7:0]-QRegWindow)>>2] = data;
      return;
    end
    case (addr[7:0])
      QRegDoorbell: begin
        outstanding[command_key(queue, next_seq[queue])] = declared(queue);
        next_seq[queue]++;
      end
      QRegCplBaseLo: cpl_base[queue][31:0] = {data[31:5], 5'd0};
      QRegCplBaseHi: cpl_base[queue][63:32] = data;
      QRegCplSize: cpl_size[queue] = 32'(data[16:0]);
      default: ;
    endcase
  endtask

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int q = 0; q < int'(Queues); q++) begin
        next_seq[q] = 0;
        cpl_base[q] = '0;
        cpl_size[q] = 0;
      end
      outstanding.delete();
      for (int p = 0; p < int'(NumWr); p++) bursts[p].delete();
    end else begin
      if (apb_req_i.psel && apb_req_i.penable && apb_rsp_i.pready && apb_req_i.pwrite &&
          !apb_rsp_i.pslverr) begin
        apb_write(apb_req_i.paddr, apb_req_i.pwdata);
      end

      for (int p = 0; p < int'(NumWr); p++) begin
        if (wr_req_i[p].aw_valid && !region_error) begin
          automatic string message = check_burst(p, wr_req_i[p].aw.addr, int'(wr_req_i[p].aw.len));
          if (message != "") begin
            error_message = message;
            region_error <= 1'b1;
          end
        end
        if (wr_req_i[p].aw_valid && wr_rsp_i[p].aw_ready) begin
          burst_t burst;
          burst.addr = wr_req_i[p].aw.addr;
          burst.len  = int'(wr_req_i[p].aw.len);
          burst.beat = 0;
          bursts[p].push_back(burst);
        end

        // a record retires its command, whose data writes all have their B responses by then
        if (wr_req_i[p].w_valid && wr_rsp_i[p].w_ready && bursts[p].size() != 0) begin
          automatic addr_t beat_addr = bursts[p][0].addr + addr_t'(BeatBytes * bursts[p][0].beat);
          automatic int queue = ring_of(beat_addr);
          if (queue >= 0) begin
            automatic logic [31:0] seq = wr_req_i[p].w.strb[0] ? wr_req_i[p].w.data[31:0] :
                wr_req_i[p].w.data[RecordBits+:32];
            outstanding.delete(command_key(queue, seq));
          end
          if (bursts[p][0].beat == bursts[p][0].len) void'(bursts[p].pop_front());
          else bursts[p][0].beat++;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // no write address leaves for a beat outside the declared output regions and rings
  aw_in_region :
  assert property (@(posedge clk_i) !region_error)
  else fail(error_message);
`endif

endmodule
