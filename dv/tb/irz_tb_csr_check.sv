module irz_tb_csr_check #(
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

  localparam int unsigned RowptrBytes = 8;
  localparam int unsigned ColidxBytes = 4;

  // outputs of more block rows than this are not scanned
  localparam longint unsigned MaxScanEntries = 64'd1 << 22;

  typedef struct {
    int unsigned     opcode;
    addr_t           rowptr;
    longint unsigned entries;
    addr_t           colidx;
    longint unsigned cap;
    longint unsigned col_blocks;
  } command_t;

  typedef struct {
    addr_t       addr;
    int unsigned len;
    int unsigned beat;
  } burst_t;

  // descriptors as committed over apb, keyed by queue and sequence number
  logic [31:0] window[Queues][DescWords];
  int unsigned next_seq[Queues];
  addr_t cpl_base[Queues];
  int unsigned cpl_size[Queues];
  command_t commands[longint unsigned];

  // output shadows, keyed by the address of each entry
  logic [63:0] rowptr_value[addr_t];
  logic [7:0] rowptr_bytes[addr_t];
  logic [31:0] colidx_value[addr_t];
  logic [3:0] colidx_bytes[addr_t];

  burst_t bursts[NumWr][$];

  bit csr_error = 1'b0;
  string error_message;

  function automatic longint unsigned command_key(int unsigned queue, logic [31:0] seq);
    return {32'(queue), seq};
  endfunction

  // shadow upkeep

  task automatic clear_range(addr_t base, longint unsigned bytes);
    addr_t key = base;
    addr_t limit = base + addr_t'(bytes);
    if (!rowptr_value.exists(key) && !rowptr_value.next(key)) key = limit;
    while (key < limit) begin
      addr_t current = key;
      bit more = rowptr_value.next(key);
      rowptr_value.delete(current);
      rowptr_bytes.delete(current);
      if (!more) break;
    end
    key = base;
    if (!colidx_value.exists(key) && !colidx_value.next(key)) key = limit;
    while (key < limit) begin
      addr_t current = key;
      bit more = colidx_value.next(key);
      colidx_value.delete(current);
      colidx_bytes.delete(current);
      if (!more) break;
    end
  endtask

  task automatic register_command(int unsigned queue);
    command_t command;
    logic [7:0] opcode = window[queue][0][7:0];
    longint unsigned m = 64'(window[queue][2]);
    longint unsigned n = 64'(window[queue][4]);
    longint unsigned key = command_key(queue, next_seq[queue]);
    next_seq[queue]++;
    if (commands.exists(key)) commands.delete(key);
    if (opcode != OpSpgemm && opcode != OpSymbolic) return;
    command.opcode = int'(opcode);
    command.rowptr = {window[queue][25], window[queue][24]};
    command.entries = (m + 3) / 4 + 1;
    command.colidx = {window[queue][27], window[queue][26]};
    command.cap = (opcode == OpSpgemm) ? {window[queue][31], window[queue][30]} : 0;
    command.col_blocks = (n + 3) / 4;
    clear_range(command.rowptr, RowptrBytes * command.entries);
    if (command.cap != 0) clear_range(command.colidx, ColidxBytes * command.cap);
    commands[key] = command;
  endtask

  function automatic bit rowptr_known(addr_t addr);
    return rowptr_bytes.exists(addr) && rowptr_bytes[addr] == 8'hFF;
  endfunction

  task automatic data_beat(addr_t beat_addr, beat_t data, axi_strb_t strb);
    foreach (commands[key]) begin
      automatic command_t command = commands[key];
      automatic addr_t rowptr_end = command.rowptr + addr_t'(RowptrBytes * command.entries);
      automatic addr_t colidx_end = command.colidx + addr_t'(ColidxBytes * command.cap);
      for (int b = 0; b < int'(AxiStrbW); b++) begin
        automatic addr_t addr = beat_addr + addr_t'(b);
        if (!strb[b]) continue;
        if (addr >= command.rowptr && addr < rowptr_end) begin
          automatic int unsigned lane = int'((addr - command.rowptr) % RowptrBytes);
          automatic addr_t entry = addr - addr_t'(lane);
          if (!rowptr_value.exists(entry)) begin
            rowptr_value[entry] = '0;
            rowptr_bytes[entry] = '0;
          end
          rowptr_value[entry][8*lane+:8] = data[8*b+:8];
          rowptr_bytes[entry][lane] = 1'b1;
        end
        if (addr >= command.colidx && addr < colidx_end) begin
          automatic int unsigned lane = int'((addr - command.colidx) % ColidxBytes);
          automatic addr_t entry = addr - addr_t'(lane);
          if (!colidx_value.exists(entry)) begin
            colidx_value[entry] = '0;
            colidx_bytes[entry] = '0;
          end
          colidx_value[entry][8*lane+:8] = data[8*b+:8];
          colidx_bytes[entry][lane] = 1'b1;
        end
      end
    end
  endtask

  // the output is checked as a whole once the record shows OK or OVERFLOW, because the regions
  // of a command that ends otherwise are undefined and a byte may be written more than once

  function automatic string final_order(command_t command, longint unsigned count);
    longint unsigned previous = 0;
    if (command.entries > MaxScanEntries) return "";
    for (longint unsigned entry = 0; entry < command.entries; entry++) begin
      addr_t addr = command.rowptr + addr_t'(RowptrBytes * entry);
      if (!rowptr_known(addr)) return $sformatf("row pointer %0d at %h never written", entry, addr);
      if (entry == 0 && rowptr_value[addr] != 0) begin
        return $sformatf("row pointer 0 at %h is %0d", addr, rowptr_value[addr]);
      end
      if (rowptr_value[addr] < previous) begin
        return $sformatf(
            "row pointer %0d at %h is %0d, below entry %0d (%0d)",
            entry,
            addr,
            rowptr_value[addr],
            entry - 1,
            previous
        );
      end
      previous = rowptr_value[addr];
    end
    if (previous != count) begin
      return $sformatf("last row pointer %0d differs from the record count %0d", previous, count);
    end
    if (command.opcode != OpSpgemm) return "";

    for (longint unsigned row = 0; row + 1 < command.entries; row++) begin
      longint unsigned first = rowptr_value[command.rowptr+addr_t'(RowptrBytes*row)];
      longint unsigned last = rowptr_value[command.rowptr+addr_t'(RowptrBytes*(row+1))];
      for (longint unsigned slot = first; slot < last && slot < command.cap; slot++) begin
        addr_t addr = command.colidx + addr_t'(ColidxBytes * slot);
        addr_t prior = addr - addr_t'(ColidxBytes);
        if (!colidx_bytes.exists(addr) || colidx_bytes[addr] != 4'hF) begin
          return $sformatf("column index %0d at %h (row %0d) never written", slot, addr, row);
        end
        if (64'(colidx_value[addr]) >= command.col_blocks) begin
          return $sformatf(
              "column index %0d at %h (row %0d) is %0d, not below %0d block columns",
              slot,
              addr,
              row,
              colidx_value[addr],
              command.col_blocks
          );
        end
        if (slot != first && colidx_value[addr] <= colidx_value[prior]) begin
          return $sformatf(
              "column index %0d at %h (row %0d) is %0d, not above %0d",
              slot,
              addr,
              row,
              colidx_value[addr],
              colidx_value[prior]
          );
        end
      end
    end
    return "";
  endfunction

  task automatic record_half(int unsigned queue, addr_t addr, logic [RecordBits-1:0] record);
    longint unsigned key = command_key(queue, record[31:0]);
    logic [3:0] status = record[51:48];
    longint unsigned count = record[127:64];
    string message;
    if (!commands.exists(key)) return;
    if (status == StatusOk || status == StatusOverflow) begin
      message = final_order(commands[key], count);
      if (message != "" && !csr_error) begin
        error_message =
            $sformatf("queue %0d seq %0d record at %h: %s", queue, record[31:0], addr, message);
        csr_error <= 1'b1;
      end
    end
    commands.delete(key);
  endtask

  function automatic int ring_of(addr_t addr);
    for (int q = 0; q < int'(Queues); q++) begin
      if (cpl_size[q] != 0 && addr >= cpl_base[q] &&
          addr < cpl_base[q] + addr_t'(RecordBytes * cpl_size[q]))
        return q;
    end
    return -1;
  endfunction

  // apb snoop

  task automatic apb_write(logic [ApbAddrW-1:0] addr, logic [31:0] data);
    int unsigned queue = int'(addr[11:8]);
    if (addr[15:12] != 4'h1) return;
    if (addr[7:0] >= QRegWindow) begin
      window[queue][(addr[7:0]-QRegWindow)>>2] = data;
      return;
    end
    case (addr[7:0])
      QRegDoorbell: register_command(queue);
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
      commands.delete();
      for (int p = 0; p < int'(NumWr); p++) bursts[p].delete();
    end else begin
      if (apb_req_i.psel && apb_req_i.penable && apb_rsp_i.pready && apb_req_i.pwrite &&
          !apb_rsp_i.pslverr) begin
        apb_write(apb_req_i.paddr, apb_req_i.pwdata);
      end

      // w beats belong to the oldest burst with beats left, as in the memory model
      for (int p = 0; p < int'(NumWr); p++) begin
        if (wr_req_i[p].aw_valid && wr_rsp_i[p].aw_ready) begin
          burst_t burst;
          burst.addr = wr_req_i[p].aw.addr;
          burst.len  = int'(wr_req_i[p].aw.len);
          burst.beat = 0;
          bursts[p].push_back(burst);
        end
        if (wr_req_i[p].w_valid && wr_rsp_i[p].w_ready && bursts[p].size() != 0) begin
          automatic addr_t beat_addr = bursts[p][0].addr + addr_t'(BeatBytes * bursts[p][0].beat);
          automatic int queue = ring_of(beat_addr);
          if (queue >= 0) begin
            if (wr_req_i[p].w.strb[0]) begin
              record_half(queue, beat_addr, wr_req_i[p].w.data[RecordBits-1:0]);
            end else begin
              record_half(queue, beat_addr + addr_t'(RecordBytes),
                          wr_req_i[p].w.data[AxiDataW-1:RecordBits]);
            end
          end else begin
            data_beat(beat_addr, wr_req_i[p].w.data, wr_req_i[p].w.strb);
          end
          if (bursts[p][0].beat == bursts[p][0].len) void'(bursts[p].pop_front());
          else bursts[p][0].beat++;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // row pointers never decrease and column indices strictly increase within a row
  csr_order :
  assert property (@(posedge clk_i) !csr_error)
  else fail(error_message);
`endif

endmodule
