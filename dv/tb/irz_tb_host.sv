module irz_tb_host (
    input  logic              clk_i,
    input  logic              guard_i,
    output logic              rst_no,
    output irz_pkg::apb_req_t apb_req_o,
    input  irz_pkg::apb_rsp_t apb_rsp_i,
    input  logic              irq_i
);

  import irz_pkg::*;
  import irz_tb_pkg::*;

  localparam int unsigned ApbWaitLimit = 16;
  localparam logic [31:0] IrqBits = 32'h0001_FFFF;
  localparam longint unsigned IrqClearSlack = 4;

  typedef struct {
    addr_t           addr;
    beat_t           data;
    axi_strb_t       mask;
    string           line;
    bit              conditional;
    longint unsigned record;
    bit              guarded;
    addr_t           guard_addr;
    beat_t           guard_data;
    beat_t           guard_mask;
  } mem_check_t;

  // expectations
  record_bits_t expect_record[longint unsigned];
  record_bits_t expect_mask[longint unsigned];
  record_bits_t other_record[longint unsigned];
  record_bits_t other_mask[longint unsigned];
  bit took_other[longint unsigned];
  bit follows_other[longint unsigned];
  int unsigned expect_total[int unsigned];
  mem_check_t mem_checks[$];

  // host state
  int unsigned records_seen[Queues];
  int unsigned host_read[Queues];
  int unsigned posted[Queues];
  bit desc_irq[longint unsigned];
  logic [31:0] irq_enable_model;
  logic [31:0] irq_status_model;
  longint unsigned irq_clear_cycle;
  longint unsigned irq_enable_cycle;
  longint unsigned perf_start[string];
  longint unsigned action_cycle;
  longint unsigned access_mark;
  int unsigned irq_edges;
  logic irq_q;

  // armed events of the script
  string event_kind[string];
  addr_t event_key[string];
  longint unsigned event_armed[string];
  longint unsigned abort_cycle[Queues];

  // run settings
  int unsigned reset_cycles = 16;
  int unsigned poll_gap = 8;
  int unsigned drain_cycles = 2000;
  longint unsigned action_limit = 400000;
  longint unsigned cycle_limit = 20000000;

  // bus ownership between the script and the record poller
  bit bus_busy;
  bit script_waiting;

  // records are consumed only while the script waits for them, so a case can leave a
  // completion ring full on purpose
  bit consuming = 1'b0;
  string perf_missed = "";
  bit poll_stop;

  function automatic longint unsigned record_key(int unsigned queue, int unsigned index);
    return {32'(queue), 32'(index)};
  endfunction

  function automatic logic [ApbAddrW-1:0] queue_reg(int unsigned queue, logic [7:0] offset);
    return QueueBase + ApbAddrW'(queue << QueueStrideLog2) + ApbAddrW'(offset);
  endfunction

  // apb transfer

  task automatic apb(input bit write, input logic [ApbAddrW-1:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic slverr);
    int unsigned waits = 0;
    apb_req_t request = '0;
    request.paddr  = addr;
    request.pwrite = write;
    request.pwdata = write ? wdata : '0;
    request.pstrb  = write ? strb : '0;
    request.psel   = 1'b1;
    apb_req_o <= request;
    @(posedge clk_i);
    request.penable = 1'b1;
    apb_req_o <= request;
    forever begin
      @(posedge clk_i);
      if (apb_rsp_i.pready) break;
      if (!guard_i) waits++;
      if (waits > ApbWaitLimit) begin
        fail($sformatf(
             "apb %s at %h: PREADY low for more than %0d cycles",
             write ? "write" : "read",
             addr,
             ApbWaitLimit
             ));
      end
    end
    rdata  = apb_rsp_i.prdata;
    slverr = apb_rsp_i.pslverr;
    apb_req_o <= '0;
  endtask

  task automatic bus_get(bit from_script);
    if (from_script) script_waiting = 1'b1;
    while (bus_busy || (!from_script && script_waiting)) @(posedge clk_i);
    bus_busy = 1'b1;
    if (from_script) script_waiting = 1'b0;
  endtask

  task automatic bus_put();
    bus_busy = 1'b0;
  endtask

  // checked register access, expect_err 2 takes either response
  task automatic reg_write(logic [ApbAddrW-1:0] addr, logic [31:0] data, int unsigned expect_err,
                           logic [3:0] strb = 4'hF);
    logic [31:0] unused_data;
    logic err;
    apb(1'b1, addr, data, strb, unused_data, err);
    if (expect_err != 2 && err != expect_err[0]) begin
      fail($sformatf(
           "apb write %h data %h strb %h: PSLVERR expected %0d got %0d",
           addr,
           data,
           strb,
           expect_err,
           err
           ));
    end
    if (!err) track_write(addr, data);
  endtask

  task automatic reg_read(logic [ApbAddrW-1:0] addr, output logic [31:0] data);
    logic err;
    apb(1'b0, addr, '0, '0, data, err);
    if (err) fail($sformatf("apb read %h: unexpected PSLVERR", addr));
  endtask

  // the low word does not latch the high word, so the high word is read on both sides of it
  task automatic read_count(logic [ApbAddrW-1:0] low_addr, logic [ApbAddrW-1:0] high_addr,
                            output longint unsigned value);
    logic [31:0] high;
    logic [31:0] low;
    logic [31:0] high_again;
    reg_read(high_addr, high);
    reg_read(low_addr, low);
    reg_read(high_addr, high_again);
    if (high != high_again) reg_read(low_addr, low);
    value = {high_again, low};
  endtask

  // host bookkeeping of accepted writes
  function automatic void track_write(logic [ApbAddrW-1:0] addr, logic [31:0] data);
    logic [QueueIdxW-1:0] queue = addr[11:8];
    if (addr == RegIrqEnable) begin
      irq_enable_model = data & IrqBits;
      irq_enable_cycle = cycle;
    end
    if (addr == RegIrqStatus) begin
      irq_status_model &= ~data;
      irq_clear_cycle = cycle;
    end
    if (addr[15:12] != 4'h1) return;
    case (addr[7:0])
      QRegCplBaseLo: begin
        ring_base[queue][31:0] = {data[31:5], 5'd0};
        host_read[queue] = 0;
      end
      QRegCplBaseHi: begin
        ring_base[queue][63:32] = data;
        host_read[queue] = 0;
      end
      QRegCplSize: begin
        ring_size[queue] = 32'(data[16:0]);
        host_read[queue] = 0;
      end
      QRegDoorbell: posted[queue]++;
      default: ;
    endcase
  endfunction

  function automatic longint unsigned event_cycle(string name);
    case (event_kind[name])
      "rd": return rd_watch[event_key[name]];
      "wr": return wr_watch[event_key[name]];
      "rec": return record_aw_cycle[int'(event_key[name])];
      "aw": return wr_aw_watch[int'(event_key[name])];
      default: return rd_error_cycle;
    endcase
  endfunction

  function automatic bit event_seen(string name);
    longint unsigned at = event_cycle(name);
    return at != 0 && at >= event_armed[name];
  endfunction

  // record consumption

  function automatic string record_field(int word, logic [31:0] diff);
    case (word)
      0: return "seq";
      1: begin
        if (diff[15:0] != 0) return "tag";
        if (diff[19:16] != 0) return "status";
        if (diff[23:20] != 0) return "opcode";
        if (diff[24]) return "invalid";
        if (diff[25]) return "overflow";
        return (diff[30:26] != 0) ? "reserved" : (diff[31] ? "phase" : "none");
      end
      2, 3: return "count";
      4, 5: return "result";
      default: return "err_addr";
    endcase
  endfunction

  task automatic check_record(int unsigned queue, int unsigned index, record_bits_t got);
    longint unsigned key = record_key(queue, index);
    if (expect_total.exists(queue) && index >= expect_total[queue]) begin
      fail($sformatf(
           "record queue=%0d index=%0d is extra (records_total %0d), got %h",
           queue,
           index,
           expect_total[queue],
           got
           ));
    end
    if (!expect_record.exists(key)) return;

    // once an abort has taken a record, the records behind it in the queue are aborted too
    if (follows_other.exists(key) && took_other.exists(record_key(queue, index - 1))) begin
      if (((got ^ other_record[key]) & other_mask[key]) != '0) begin
        fail($sformatf(
             "record queue=%0d index=%0d must take its second outcome, as the one before it did, got %h",
             queue,
             index,
             got
             ));
      end
      took_other[key] = 1'b1;
      $display("record queue=%0d index=%0d took its second permitted outcome", queue, index);
      return;
    end

    // a record with a second permitted outcome is taken as that outcome when it matches it
    if (other_record.exists(
            key
        ) && ((got ^ other_record[key]) & other_mask[key]) == '0 &&
            ((got ^ expect_record[key]) & expect_mask[key]) != '0) begin
      took_other[key] = 1'b1;
      $display("record queue=%0d index=%0d took its second permitted outcome", queue, index);
      return;
    end
    for (int w = 0; w < 8; w++) begin
      logic [31:0] diff = (got[32*w+:32] ^ expect_record[key][32*w+:32]) & expect_mask[key][32*w+:32];
      if (diff != 0) begin
        fail($sformatf(
             "record queue=%0d index=%0d field=%s word=%0d expected=%h got=%h mask=%h",
             queue,
             index,
             record_field(
                 w, diff
             ),
             w,
             expect_record[key][32*w+:32],
             got[32*w+:32],
             expect_mask[key][32*w+:32]
             ));
      end
    end
  endtask

  task automatic consume_record(int unsigned queue);
    addr_t addr = ring_base[queue] + addr_t'(RecordBytes * host_read[queue]);
    beat_t beat = mem_read(addr);
    record_bits_t record = addr[5] ? beat[AxiDataW-1:RecordBits] : beat[RecordBits-1:0];
    logic [3:0] status = record[51:48];
    longint unsigned seq_key = record_key(queue, record[31:0]);
    bit flag = desc_irq.exists(seq_key) ? desc_irq[seq_key] : 1'b0;
    bit record_error = record_error_seen.exists(beat_of(addr));
    longint unsigned b_cycle = record_b_cycle.exists(
        beat_of(addr)
    ) ? record_b_cycle[beat_of(
        addr
    )] : 0;

    // the distance from the queue's last abort write to the record's W beat, for the races
    if (abort_cycle[queue] != 0 && record_w_cycle.exists(
            addr
        ) && record_w_cycle[addr] + 5000 > abort_cycle[queue] &&
            abort_cycle[queue] + 5000 > record_w_cycle[addr]) begin
      $display("record queue=%0d index=%0d status=%0d W at %0d cycles from the abort write", queue,
               records_seen[queue], status,
               longint'(record_w_cycle[addr]) - longint'(abort_cycle[queue]));
    end
    check_record(queue, records_seen[queue], record);
    records_seen[queue]++;

    // a clear close to the record's B response can hit either side, so the bit is not modelled
    if (irq_clear_cycle + IrqClearSlack < b_cycle) begin
      if (!record_error && (flag || status != StatusOk)) irq_status_model[queue] = 1'b1;
      if (record_error || (status >= StatusBadDescriptor && status <= StatusBadColidx))
        irq_status_model[IrqErrorBit] = 1'b1;
    end
    if (record_error) record_error_seen.delete(beat_of(addr));
  endtask

  task automatic poll_queue(int unsigned queue, bit from_script);
    logic [31:0] write_slot;
    logic err;
    bit moved = 1'b0;
    if (ring_size[queue] < 2) return;
    bus_get(from_script);

    // the ring can be dropped by a reset while the poller waits for the bus, and the script's
    // wait can end in that time, after which no record may be consumed
    if (ring_size[queue] < 2 || (!from_script && !consuming)) begin
      bus_put();
      return;
    end
    apb(1'b0, queue_reg(queue, QRegCplWrite), '0, '0, write_slot, err);
    if (err) fail($sformatf("queue %0d: PSLVERR on Q_CPL_WRITE", queue));
    if (write_slot >= ring_size[queue]) begin
      fail($sformatf(
           "queue %0d: Q_CPL_WRITE %0d outside ring of %0d", queue, write_slot, ring_size[queue]));
    end
    while (host_read[queue] != write_slot) begin
      consume_record(queue);
      host_read[queue] = (host_read[queue] + 1 == ring_size[queue]) ? 0 : host_read[queue] + 1;
      moved = 1'b1;
    end
    if (moved) begin
      reg_write(queue_reg(queue, QRegCplRead), host_read[queue], 0);
      if ((irq_status_model & irq_enable_model) != 0 && !irq_i) begin
        fail($sformatf(
             "irq_o low with IRQ_STATUS %h and IRQ_ENABLE %h expected",
             irq_status_model,
             irq_enable_model
             ));
      end
    end
    bus_put();
  endtask

  // script actions

  task automatic run_action(ref string t[$]);
    logic [31:0] data;
    logic err;
    int unsigned queue = (t.size() > 1 && is_hex(t[1])) ? int'(hex(t[1])) : 0;
    case (t[0])
      "cpl": begin
        addr_t base = addr_t'(hex(t[2]));
        bus_get(1'b1);
        reg_write(queue_reg(queue, QRegCplBaseLo), base[31:0], 0);
        reg_write(queue_reg(queue, QRegCplBaseHi), base[63:32], 0);
        reg_write(queue_reg(queue, QRegCplSize), dec(t[3]), 0);
        bus_put();
      end
      "weight": begin
        int unsigned weight = dec(t[2]);
        bus_get(1'b1);
        reg_write(queue_reg(queue, QRegWeight), weight, (weight == 0) ? 1 : (weight > 15) ? 2 : 0);
        bus_put();
      end
      "irqen": begin
        bus_get(1'b1);
        reg_write(RegIrqEnable, 32'(hex(t[1])), 0);
        bus_put();
      end
      "post", "post_expect_err": begin
        bit refuse = t[0] == "post_expect_err";
        if (t.size() != 34) fail($sformatf("%s needs 32 words", t[0]));
        bus_get(1'b1);
        for (int w = 0; w < 32; w++) begin
          reg_write(queue_reg(queue, QRegWindow + 8'(4 * w)), 32'(hex(t[w+2])), refuse ? 2 : 0);
        end
        if (!refuse) desc_irq[record_key(queue, posted[queue])] = 1'(hex(t[3]));
        reg_write(queue_reg(queue, QRegDoorbell), 32'd1, refuse ? 1 : 0);
        bus_put();
      end
      "enable", "disable": begin
        bus_get(1'b1);
        reg_write(queue_reg(queue, QRegEnable), (t[0] == "enable") ? 1 : 0, 0);
        bus_put();
      end
      "abort", "resume": begin
        bus_get(1'b1);
        reg_write(queue_reg(queue, QRegControl),
                  (t[0] == "abort") ? 32'd1 << QControlAbortBit : 32'd1 << QControlResumeBit, 0);
        if (t[0] == "abort") abort_cycle[queue] = cycle;
        bus_put();
      end
      "wait_records": begin
        int unsigned count = dec(t[2]);
        consuming = 1'b1;
        while (records_seen[queue] < count) @(posedge clk_i);
        consuming = 1'b0;
      end
      "wait_idle": begin
        bit idle = 1'b0;
        consuming = 1'b1;
        while (!idle) begin
          bus_get(1'b1);
          reg_read(RegStatus, data);
          idle = !data[0];
          for (int q = 0; q < int'(Queues); q++) begin
            reg_read(queue_reg(q, QRegStatus), data);
            if (data[19:16] != 0) idle = 1'b0;
          end
          bus_put();
          if (!idle) repeat (poll_gap) @(posedge clk_i);
        end
        consuming = 1'b0;
      end
      "delay": repeat (dec(t[1])) @(posedge clk_i);
      "arm": begin
        if (t.size() < 3) fail("arm needs a name and an event");
        if (!(t[2] inside {"rd", "wr", "rec", "rderr", "aw"})) begin
          fail($sformatf("unknown event %s", t[2]));
        end
        event_kind[t[1]]  = t[2];
        event_key[t[1]]   = (t.size() > 3) ? addr_t'(hex(t[3])) : '0;
        event_armed[t[1]] = cycle + 1;
        if (t[2] == "rd") rd_watch[beat_of(event_key[t[1]])] = 0;
        if (t[2] == "wr") wr_watch[beat_of(event_key[t[1]])] = 0;
        if (t[2] == "aw") wr_aw_watch[int'(event_key[t[1]])] = 0;
        if (t[2] inside {"rd", "wr"}) event_key[t[1]] = beat_of(event_key[t[1]]);
      end
      "wait_event": begin
        longint unsigned limit = (t.size() > 3) ? longint'(dec(t[3])) : 200000;
        longint unsigned start = cycle;
        if (!event_kind.exists(t[1])) fail($sformatf("event %s was never armed", t[1]));

        // an event that never comes is not a failure here, because the race it sets up can
        // end before it; the actions that follow still run under the watchdog
        while (!event_seen(t[1]) && cycle - start < limit) @(posedge clk_i);
        if (!event_seen(t[1])) begin
          $display("event %s not seen within %0d cycles", t[1], limit);
        end else begin
          while (cycle < event_cycle(t[1]) + longint'(dec(t[2]))) @(posedge clk_i);
        end
      end
      "rd_err", "rd_decerr": begin
        addr_t addr = beat_of(addr_t'(hex(t[1])));
        rd_err_count[addr] = (t.size() > 2) ? dec(t[2]) : Forever;
        rd_err_resp[addr]  = (t[0] == "rd_err") ? AxiRespSlverr : AxiRespDecerr;
      end
      "wr_err": begin
        addr_t addr = beat_of(addr_t'(hex(t[1])));
        wr_err_count[addr] = (t.size() > 2) ? dec(t[2]) : Forever;
      end
      "no_access_begin": access_mark = data_requests();
      "no_access_end": begin
        if (data_requests() != access_mark) begin
          fail($sformatf("%0d data requests since no_access_begin", data_requests() - access_mark));
        end
      end
      "wr_hold": wr_hold_armed[dec(t[1])] = dec(t[2]);
      "stall": begin
        rd_stall = dec(t[1]);
        wr_stall = dec(t[2]);
      end
      "apb_write": begin
        logic [3:0] strb = (t.size() > 4) ? 4'(hex(t[4])) : 4'hF;
        bus_get(1'b1);
        reg_write(ApbAddrW'(hex(t[1])), 32'(hex(t[2])), dec(t[3]), strb);
        bus_put();
      end
      "apb_read": begin
        logic [ApbAddrW-1:0] addr = ApbAddrW'(hex(t[1]));
        logic [31:0] expected = 32'(hex(t[2]));
        logic [31:0] mask = 32'(hex(t[3]));
        bus_get(1'b1);
        apb(1'b0, addr, '0, '0, data, err);
        bus_put();
        if (err != 1'(dec(t[4]))) begin
          fail($sformatf("apb read %h: PSLVERR expected %0d got %0d", addr, dec(t[4]), err));
        end
        if (((data ^ expected) & mask) != 0) begin
          fail($sformatf("apb read %h: expected %h got %h mask %h", addr, expected, data, mask));
        end
      end
      "reset": begin
        bus_get(1'b1);
        rst_no <= 1'b0;
        repeat (dec(t[1])) @(posedge clk_i);
        rst_no <= 1'b1;
        for (int q = 0; q < int'(Queues); q++) begin
          ring_size[q] = 0;
          host_read[q] = 0;
          posted[q] = 0;
        end
        desc_irq.delete();
        record_error_seen.delete();
        record_b_cycle.delete();
        irq_enable_model = '0;
        irq_status_model = '0;
        irq_enable_cycle = cycle;
        bus_put();
      end
      "perf_begin": perf_start[t[1]] = cycle;
      "perf_end": begin
        longint unsigned cycles = cycle - perf_start[t[1]];
        int unsigned useful = dec(t[2]);
        real ratio = real'(useful) / (4.0 * real'(cycles));
        $display("PERF %s cycles=%0d useful_beats=%0d ratio=%0.3f", t[1], cycles, useful, ratio);
        // a missed target fails the case only after the results are checked
        if (ratio * 100.0 < real'(dec(t[3]))) begin
          perf_missed =
              $sformatf("perf %s: ratio %0.3f below target %0d%%", t[1], ratio, dec(t[3]));
        end
      end
      "perf_busy", "perf_busy_aim": begin
        longint unsigned cycles;
        longint unsigned busy;
        longint unsigned expected;
        real ratio;
        string bound;
        bus_get(1'b1);
        read_count(RegPerfCyclesLo, RegPerfCyclesHi, cycles);
        read_count(RegPerfBusyLo, RegPerfBusyHi, busy);
        bus_put();
        ratio = (cycles == 0) ? 0.0 : real'(busy) / (4.0 * real'(cycles));
        if (t[0] == "perf_busy") bound = "target";
        else bound = "aim";
        $display("PERF %s cycles=%0d busy_cycles=%0d ratio=%0.3f %s=%0d", t[1], cycles, busy,
                 ratio, bound, dec(t[2]));
        expected = (t.size() > 3) ? longint'(dec(t[3])) : busy;
        if (busy != expected) begin
          fail($sformatf(
               "perf %s: PERF_BUSY expected %0d got %0d (PERF_CYCLES %0d)",
               t[1],
               expected,
               busy,
               cycles
               ));
        end
        // an aim is reported beside the figure and never fails the case
        if (t[0] == "perf_busy" && ratio * 100.0 < real'(dec(t[2]))) begin
          perf_missed = $sformatf("perf %s: busy %0.3f below target %0d%%", t[1], ratio, dec(t[2]));
        end
      end
      "perf_rate": begin
        longint unsigned cycles;
        longint unsigned count = longint'(dec(t[2]));
        real rate;
        bus_get(1'b1);
        read_count(RegPerfCyclesLo, RegPerfCyclesHi, cycles);
        bus_put();
        rate = (cycles == 0) ? 0.0 : real'(count) / real'(cycles);
        if (t.size() > 3) begin
          $display("PERF %s cycles=%0d count=%0d rate=%0.3f target=%s", t[1], cycles, count, rate,
                   t[3]);
          if (rate < t[3].atoreal()) begin
            perf_missed = $sformatf("perf %s: %0.3f per cycle below %s", t[1], rate, t[3]);
          end
        end else begin
          $display("PERF %s cycles=%0d count=%0d rate=%0.3f", t[1], cycles, count, rate);
        end
      end
      "irq_expect": begin
        if (irq_i != 1'(dec(t[1]))) fail($sformatf("irq_o is %0d", irq_i));
      end
      default: fail($sformatf("unknown script action %s", t[0]));
    endcase
  endtask

  // case files

  task automatic load_case();
    string lines[$];
    string t[$];
    if (!read_lines({case_dir, "/mem.txt"}, lines)) fail("cannot open mem.txt");
    foreach (lines[i]) begin
      split(lines[i], t);
      if (t.size() == 0) continue;
      if (t.size() != 2) fail($sformatf("mem.txt: bad line %s", lines[i]));
      memory[addr_t'(hex(t[0]))] = hex(t[1]);
    end
    if (!read_lines({case_dir, "/expect.txt"}, lines)) fail("cannot open expect.txt");
    foreach (lines[i]) begin
      split(lines[i], t);
      if (t.size() == 0) continue;
      case (t[0])
        "record": begin
          longint unsigned key;
          if (t.size() != 19) fail($sformatf("expect.txt: bad record line %s", lines[i]));
          key = record_key(int'(hex(t[1])), dec(t[2]));
          for (int w = 0; w < 8; w++) begin
            expect_record[key][32*w+:32] = 32'(hex(t[3+w]));
            expect_mask[key][32*w+:32]   = 32'(hex(t[11+w]));
          end
        end
        "record_other": begin
          longint unsigned key;
          if (t.size() != 19) fail($sformatf("expect.txt: bad record_other line %s", lines[i]));
          key = record_key(int'(hex(t[1])), dec(t[2]));
          for (int w = 0; w < 8; w++) begin
            other_record[key][32*w+:32] = 32'(hex(t[3+w]));
            other_mask[key][32*w+:32]   = 32'(hex(t[11+w]));
          end
        end
        "mem": begin
          mem_check_t check;
          if (t.size() != 4 && t.size() != 6) begin
            fail($sformatf("expect.txt: bad mem line %s", lines[i]));
          end
          check.addr = addr_t'(hex(t[1]));
          check.data = hex(t[2]);
          check.mask = axi_strb_t'(hex(t[3]));
          check.line = lines[i];

          // bytes of an output region, checked only when the record took its first outcome
          check.conditional = t.size() == 6;
          check.record = check.conditional ? record_key(int'(hex(t[4])), dec(t[5])) : 0;
          mem_checks.push_back(check);
        end
        "mem_if": begin
          mem_check_t check;
          if (t.size() != 7) fail($sformatf("expect.txt: bad mem_if line %s", lines[i]));
          check.addr = addr_t'(hex(t[1]));
          check.data = hex(t[2]);
          check.mask = axi_strb_t'(hex(t[3]));
          check.line = lines[i];

          // checked only when the bits of the guard beat under its mask hold the given value
          check.guarded = 1'b1;
          check.guard_addr = addr_t'(hex(t[4]));
          check.guard_data = hex(t[5]);
          check.guard_mask = hex(t[6]);
          mem_checks.push_back(check);
        end
        "records_total": expect_total[int'(hex(t[1]))] = dec(t[2]);
        "record_follows": follows_other[record_key(int'(hex(t[1])), dec(t[2]))] = 1'b1;
        default: fail($sformatf("expect.txt: unknown line %s", lines[i]));
      endcase
    end
  endtask

  task automatic final_checks();
    int unsigned guards_held = 0;
    int unsigned guards_open = 0;
    foreach (expect_record[key]) begin
      int unsigned queue = int'(key >> 32);
      int unsigned index = int'(key[31:0]);
      if (index >= records_seen[queue]) begin
        fail(
            $sformatf(
            "record queue=%0d index=%0d never arrived (%0d seen)", queue, index, records_seen[queue]
            ));
      end
    end
    foreach (expect_total[queue]) begin
      if (records_seen[queue] != expect_total[queue]) begin
        fail($sformatf(
             "queue %0d: %0d records seen, records_total %0d",
             queue,
             records_seen[queue],
             expect_total[queue]
             ));
      end
    end
    foreach (mem_checks[i]) begin
      beat_t got = mem_read(mem_checks[i].addr);
      beat_t bytes;
      if (mem_checks[i].conditional && took_other.exists(mem_checks[i].record)) continue;
      if (mem_checks[i].guarded) begin
        if (((mem_read(
                mem_checks[i].guard_addr
            ) ^ mem_checks[i].guard_data) & mem_checks[i].guard_mask) != '0) begin
          guards_open++;
          continue;
        end
        guards_held++;
      end
      for (int b = 0; b < int'(AxiStrbW); b++) bytes[8*b+:8] = {8{mem_checks[i].mask[b]}};
      if (((got ^ mem_checks[i].data) & bytes) != 0) begin
        int first = 0;
        for (int b = AxiStrbW - 1; b >= 0; b--) begin
          if (mem_checks[i].mask[b] && got[8*b+:8] != mem_checks[i].data[8*b+:8]) first = b;
        end
        fail($sformatf(
             "beat %h byte %0d\n  expected %h\n  got      %h\n  mask %h",
             mem_checks[i].addr,
             first,
             mem_checks[i].data,
             got,
             mem_checks[i].mask
             ));
      end
    end
    if (guards_held + guards_open != 0) begin
      $display("guarded beats checked %0d, left unchecked %0d", guards_held, guards_open);
    end
  endtask

  // script runner

  initial begin
    string lines[$];
    string t[$];
    int separator;

    if (!$value$plusargs("case=%s", case_dir)) begin
      $display("FAIL missing +case=<dir>");
      $fatal(1, "no case");
    end
    case_name = case_dir;
    separator = -1;
    for (int i = 0; i < case_dir.len(); i++) if (case_dir.getc(i) == "/") separator = i;
    if (separator >= 0 && separator + 1 < case_dir.len())
      case_name = case_dir.substr(separator + 1, case_dir.len() - 1);
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("rd_latency=%d", rd_latency));
    void'($value$plusargs("rd_jitter=%d", rd_jitter));
    void'($value$plusargs("rd_stall=%d", rd_stall));
    void'($value$plusargs("rd_interleave=%d", rd_interleave));
    void'($value$plusargs("wr_latency=%d", wr_latency));
    void'($value$plusargs("wr_jitter=%d", wr_jitter));
    void'($value$plusargs("wr_stall=%d", wr_stall));
    void'($value$plusargs("reset_cycles=%d", reset_cycles));
    void'($value$plusargs("poll_gap=%d", poll_gap));
    void'($value$plusargs("drain=%d", drain_cycles));
    void'($value$plusargs("action_limit=%d", action_limit));
    void'($value$plusargs("cycle_limit=%d", cycle_limit));
    void'($value$plusargs("completion_bound=%d", completion_bound));

    // a falling edge before the first clock edge resets the asynchronous flops at once
    rst_no = 1'b1;
    #1 rst_no = 1'b0;
    apb_req_o = '0;
    cycle = 0;
    completion_gap_max = 0;
    irq_enable_model = '0;
    irq_status_model = '0;
    irq_clear_cycle = 0;
    irq_enable_cycle = 0;
    for (int q = 0; q < int'(Queues); q++) begin
      ring_base[q] = '0;
      ring_size[q] = 0;
      records_seen[q] = 0;
      host_read[q] = 0;
      posted[q] = 0;
    end
    load_case();
    if (!read_lines({case_dir, "/script.txt"}, lines)) fail("cannot open script.txt");
    $display("case %s seed %0d", case_name, seed);

    repeat (reset_cycles) @(posedge clk_i);
    rst_no <= 1'b1;

    // an access in the first cycle after reset is part of every case
    action_cycle = cycle;
    foreach (lines[i]) begin
      split(lines[i], t);
      if (t.size() == 0) continue;
      current_action = $sformatf("%0d: %s", i + 1, t[0]);
      for (int k = 1; k < t.size() && k < 4; k++) current_action = {current_action, " ", t[k]};
      action_cycle = cycle;
      run_action(t);
    end

    current_action = "end of script";
    action_cycle   = cycle;
    repeat (drain_cycles) @(posedge clk_i);
    poll_stop = 1'b1;
    for (int q = 0; q < int'(Queues); q++) poll_queue(q, 1'b1);
    final_checks();
    if (perf_missed != "") fail(perf_missed);
    $display("irq edges %0d, longest record gap %0d cycles", irq_edges, completion_gap_max);
    $display("read IDs held at most per port %p", rd_ids_peak);
    $display("read ID reuse after RLAST at least per port %p cycles", rd_reuse_gap_min);
    $display("PASS");
    $finish;
  end

  // record poller
  initial begin
    poll_stop = 1'b0;
    bus_busy = 1'b0;
    script_waiting = 1'b0;
    forever begin
      @(posedge clk_i);
      for (int q = 0; q < int'(Queues) && !poll_stop; q++) begin
        if (ring_size[q] >= 2 && rst_no && consuming) begin
          poll_queue(q, 1'b0);
          repeat (poll_gap) @(posedge clk_i);
        end
      end
    end
  end

  // watchdog and interrupt sink
  always @(posedge clk_i) begin
    if (cycle - action_cycle > action_limit) begin
      fail($sformatf(
           "watchdog: action open for %0d cycles, records seen per queue %p",
           action_limit,
           records_seen
           ));
    end
    if (cycle > cycle_limit) fail($sformatf("watchdog: cycle limit %0d reached", cycle_limit));
    irq_q <= irq_i;
    if (irq_i && !irq_q) irq_edges++;
    if (!guard_i && irq_i && irq_enable_model == 0 && cycle > irq_enable_cycle + IrqClearSlack) begin
      fail("irq_o high while IRQ_ENABLE is 0");
    end
  end

endmodule
