module cmd_proc_tb;

  import irz_pkg::*;
  import cmd_proc_tb_pkg::*;

  localparam int NumErr = 4;
  localparam int NumQ = 16;
  localparam logic [7:0] BuildOpcodes = 8'b0000_0010;
  localparam logic [7:0] AllOpcodes = 8'b1111_1110;
  localparam longint unsigned CplRegion = 64'h0000_0040_0000_0000;

  // clock, reset, watchdog
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int   cycle = 0;
  int   max_cycles = 400000;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // flops start from random values and the staged reset may already be low, so the first edge of
  // reset is the one that clears them; assertions start after it
  initial begin
    $assertoff;
    repeat (2) @(posedge clk);
    $asserton;
  end

  // dut
  cmd_proc_apb_if apb (.clk(clk));
  logic                      irq;
  logic                      cmd_start;
  irz_cmd_t                  cmd;
  logic                      kill;
  logic                      units_idle;
  logic         [NumErr-1:0] err_valid;
  irz_err_t                  err           [NumErr];
  logic                      flag_invalid;
  logic                      flag_overflow;
  logic         [      63:0] count;
  logic         [      63:0] result;
  logic                      cap_overflow;
  logic                      rec_valid;
  logic                      rec_ready;
  irz_rec_req_t              rec;
  logic                      rec_done;
  logic                      rec_err;

  irz_cmd_proc #(
      .Cfg          (IrzDefaultCfg),
      .NumErrSources(NumErr),
      .OpcodeMask   (BuildOpcodes)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .apb_req_i      (apb.req),
      .apb_rsp_o      (apb.rsp),
      .irq_o          (irq),
      .cmd_start_o    (cmd_start),
      .cmd_o          (cmd),
      .kill_o         (kill),
      .units_idle_i   (units_idle),
      .err_valid_i    (err_valid),
      .err_i          (err),
      .flag_invalid_i (flag_invalid),
      .flag_overflow_i(flag_overflow),
      .count_i        (count),
      .result_i       (result),
      .cap_overflow_i (cap_overflow),
      .rec_valid_o    (rec_valid),
      .rec_ready_i    (rec_ready),
      .rec_o          (rec),
      .rec_done_i     (rec_done),
      .rec_err_i      (rec_err),
      .perf_busy_i    (3'd0)
  );

  // descriptor check with every opcode present
  logic                         chk_start;
  irz_desc_t                    chk_desc;
  logic                         chk_done;
  logic                         chk_bad;
  irz_region_t [NumRegions-1:0] chk_region;
  logic        [   BlkDimW-1:0] chk_mb;
  logic        [   BlkDimW-1:0] chk_kb;
  logic        [   BlkDimW-1:0] chk_nb;

  irz_cmd_check #(
      .OpcodeMask(AllOpcodes)
  ) u_check_all (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .start_i (chk_start),
      .desc_i  (chk_desc),
      .done_o  (chk_done),
      .bad_o   (chk_bad),
      .region_o(chk_region),
      .mb_o    (chk_mb),
      .kb_o    (chk_kb),
      .nb_o    (chk_nb)
  );

  // settings
  string test_name;
  int unsigned seed = 1;
  int ready_pct = 70;
  int b_lat_min = 1;
  int b_lat_max = 20;
  int rec_err_pct = 0;
  int drain_max = 12;
  bit rec_err_next = 0;

  // model state
  irz_desc_t desc_store[int];
  bit must_abort[int];
  bit may_abort[int];
  bit started[int];
  int committed[NumQ];
  int recorded[NumQ];
  int issued[NumQ];
  int acked[NumQ];
  int consumed[NumQ];
  int serial = 0;
  longint unsigned cpl_base[NumQ];
  int cpl_size[NumQ];
  int exp_slot[NumQ];
  bit exp_phase[NumQ];
  int cons_slot[NumQ];
  bit cons_phase[NumQ];
  bit consumer_on[NumQ];
  logic [255:0] rec_mem[longint unsigned];
  bit rec_mem_bad[longint unsigned];
  int start_log[$];
  int status_count[16];
  bit resume_on_halt = 0;
  int resume_list[$];
  logic [16:0] exp_irq_status;
  logic [16:0] exp_irq_enable;
  bit exp_err_valid;
  logic [3:0] exp_err_code;
  logic [3:0] exp_err_queue;
  logic [63:0] exp_err_addr;
  int irq_check_hold = 0;
  int starts = 0;
  irz_status_e rec_status[int];
  bit traffic_stop = 0;
  int traffic_active = 0;
  bit consumer_busy = 0;
  bit resumer_busy = 0;

  function automatic int key(int q, int s);
    return q * 65536 + s;
  endfunction

  function automatic logic [15:0] qaddr(int q, int offset);
    return 16'(32'h1000 + q * 256 + offset);
  endfunction

  // apb host
  apb_host host;

  task automatic apb_xfer(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output bit slverr);
    host.xfer(write, addr, wdata, strb, rdata, slverr);
  endtask

  // descriptors
  desc_factory factory;

  function automatic stub_plan_t quiet_plan(int run);
    stub_plan_t p;
    p = '0;
    p.run_cycles = 10'(run);
    return p;
  endfunction

  function automatic stub_plan_t rand_plan(int err_pct, int run_max);
    stub_plan_t p;
    p = '0;
    p.run_cycles = 10'($urandom_range(1, run_max));
    p.err_enable = ($urandom_range(99) < err_pct);
    p.err_source = 2'($urandom_range(3));
    p.err_kind = 3'($urandom_range(4));
    p.tie = ($urandom_range(3) == 0);
    p.err_delay = 8'($urandom_range(0, 40));
    p.late_error = ($urandom_range(3) == 0);
    p.cap_overflow = (err_pct > 0) && ($urandom_range(9) == 0);
    p.flag_invalid = $urandom_range(1);
    p.flag_overflow = $urandom_range(1);
    return p;
  endfunction

  function automatic irz_desc_t make_desc(int q, stub_plan_t plan);
    return factory.make(q, plan);
  endfunction

  // posting, where mode 0 expects success, 1 a refused doorbell and 2 either
  task automatic post(input int q, input irz_desc_t d, input int mode, output bit ok);
    host.post_words(q, d, mode, ok);
    if (ok) begin
      desc_store[key(q, committed[q])] = d;
      committed[q]++;
    end
  endtask

  task automatic post_ok(input int q, input irz_desc_t d);
    bit ok;
    post(q, d, 0, ok);
  endtask

  task automatic pending_of(input int q, output int pending, output int state);
    logic [31:0] data;
    host.rd(qaddr(q, 'h08), data);
    pending = int'(data[19:16]);
    state   = int'(data[1:0]);
  endtask

  // waits for a free descriptor slot in a queue that is not aborting
  task automatic post_when_room(input int q, input irz_desc_t d);
    int pending;
    int state;
    forever begin
      if (traffic_stop) return;
      pending_of(q, pending, state);
      if (pending < 8 && state != 3) break;
      host.idle($urandom_range(5, 40));
    end
    post_ok(q, d);
  endtask

  task automatic setup_queue(input int q, input int size, input int weight, input bit enable);
    cpl_base[q] = CplRegion + 64'(q) * 64'h0100_0000 + 64'(32 * $urandom_range(0, 7));
    cpl_size[q] = size;
    host.wr(qaddr(q, 'h20), cpl_base[q][31:0]);
    host.wr(qaddr(q, 'h24), cpl_base[q][63:32]);
    host.wr(qaddr(q, 'h28), size);
    exp_slot[q] = 0;
    exp_phase[q] = 1;
    cons_slot[q] = 0;
    cons_phase[q] = 1;
    issued[q] = 0;
    acked[q] = 0;
    consumed[q] = 0;
    host.wr(qaddr(q, 'h04), weight);
    host.wr(qaddr(q, 'h00), enable);
  endtask

  // stub datapath, behind the same boundary register as a unit
  logic     unit_start;
  irz_cmd_t unit_cmd;
  logic     unit_kill;

  irz_cmd_reg u_unit_reg (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .cmd_start_i(cmd_start),
      .cmd_i      (cmd),
      .kill_i     (kill),
      .cmd_start_o(unit_start),
      .cmd_o      (unit_cmd),
      .kill_o     (unit_kill)
  );

  typedef enum {
    StubIdle,
    StubRun,
    StubErrorWait,
    StubDrain
  } stub_state_e;

  stub_state_e stub_state = StubIdle;
  stub_plan_t  stub_plan;
  irz_cmd_t    stub_cmd;
  irz_desc_t   stub_desc;
  int          stub_age;
  int          stub_drain;
  bit          stub_late;
  bit          stub_holds = 0;
  bit          stub_kill_ok = 0;

  task automatic fire_error(int source, logic [2:0] kind);
    err_valid[source] = 1'b1;
    err[source].code  = err_code_of(kind, source);
    err[source].addr  = err_addr_of(source, stub_desc, stub_cmd.seq);
  endtask

  task automatic check_started_cmd();
    int q;
    check_result_t m;
    irz_desc_t broadcast_desc;
    q = int'(stub_cmd.queue);
    if (stub_cmd.seq != 32'(recorded[q]))
      $fatal(1, "start of queue %0d seq %0d, expected seq %0d", q, stub_cmd.seq, recorded[q]);
    if (!desc_store.exists(key(q, int'(stub_cmd.seq))))
      $fatal(1, "start of an uncommitted descriptor q%0d seq %0d", q, stub_cmd.seq);
    stub_desc = desc_store[key(q, int'(stub_cmd.seq))];
    // symbolic has no type and is broadcast as fp32
    broadcast_desc = stub_desc;
    if (stub_desc.opcode == OpSymbolic) broadcast_desc.dtype = TypeFp32;
    if (stub_cmd.desc != broadcast_desc)
      $fatal(1, "started descriptor differs from the committed one");
    if (must_abort.exists(key(q, int'(stub_cmd.seq))))
      $fatal(1, "aborted descriptor q%0d seq %0d was started", q, stub_cmd.seq);
    m = check_model(stub_desc, BuildOpcodes);
    if (m.bad) $fatal(1, "bad descriptor q%0d seq %0d was started", q, stub_cmd.seq);
    if (stub_cmd.mb != blocks_of(
            stub_desc.m
        ) || stub_cmd.kb != blocks_of(
            stub_desc.k
        ) || stub_cmd.nb != blocks_of(
            stub_desc.n
        ))
      $fatal(1, "block dimensions of the command are wrong");
    for (int r = 0; r < 3; r++) begin
      if (stub_cmd.region[r].valid != m.valid[r] ||
          (m.valid[r] && (stub_cmd.region[r].base != m.base[r] ||
                          stub_cmd.region[r].limit != m.limit[r])))
        $fatal(1, "region %0d of the command is wrong", r);
    end
    started[key(q, int'(stub_cmd.seq))] = 1;
    start_log.push_back(q);
    starts++;
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      stub_state = StubIdle;
      stub_kill_ok = 0;
      units_idle = 1'b1;
      err_valid = '0;
      for (int s = 0; s < NumErr; s++) err[s] = '0;
      flag_invalid = 0;
      flag_overflow = 0;
      count = '0;
      result = '0;
      cap_overflow = 0;
    end else begin
      err_valid = '0;
      if (stub_state != StubIdle) begin
        count = {$urandom, $urandom};
        result = {$urandom, $urandom};
        flag_invalid = $urandom_range(1);
        flag_overflow = $urandom_range(1);
        cap_overflow = $urandom_range(1);
      end
      case (stub_state)
        StubIdle: begin
          // a finished command can still be killed, or see its kill settle, until its record
          if (unit_kill && !stub_kill_ok) $fatal(1, "kill without a running command");
          if (unit_start && unit_kill) $fatal(1, "start seen during a kill");
          if (unit_start) begin
            stub_cmd = unit_cmd;
            check_started_cmd();
            stub_plan  = plan_of(stub_desc);
            stub_age   = 0;
            stub_late  = 0;
            stub_state = StubRun;
          end
        end
        StubRun: begin
          if (cmd != stub_cmd) $fatal(1, "command changed while running");
          units_idle = 1'b0;
          stub_age++;
          if (unit_kill) begin
            stub_drain = $urandom_range(0, drain_max);
            stub_state = StubDrain;
          end else if (stub_plan.err_enable && stub_age >= int'(stub_plan.err_delay)) begin
            fire_error(int'(stub_plan.err_source), stub_plan.err_kind);
            if (stub_plan.tie && stub_plan.err_source != 2'd3)
              fire_error(int'(stub_plan.err_source) + 1, stub_plan.err_kind);
            stub_state = StubErrorWait;
          end else if (stub_age >= int'(stub_plan.run_cycles) && !stub_plan.err_enable &&
                       !stub_holds) begin
            units_idle = 1'b1;
            flag_invalid = stub_plan.flag_invalid;
            flag_overflow = stub_plan.flag_overflow;
            cap_overflow = stub_plan.cap_overflow;
            count = count_of(int'(stub_cmd.queue), stub_desc, stub_cmd.seq);
            result = result_of(int'(stub_cmd.queue), stub_desc, stub_cmd.seq);
            stub_kill_ok = 1;
            stub_state = StubIdle;
          end
        end
        StubErrorWait: begin
          if (stub_plan.late_error && !stub_late) begin
            fire_error((int'(stub_plan.err_source) + 3) % 4, stub_plan.err_kind + 3'd1);
            stub_late = 1;
          end
          if (unit_kill) begin
            stub_drain = $urandom_range(0, drain_max);
            stub_state = StubDrain;
          end
        end
        StubDrain: begin
          if (!unit_kill) $fatal(1, "kill dropped before the units were idle");
          if (stub_drain == 0) begin
            units_idle = 1'b1;
            stub_kill_ok = 1;
            flag_invalid = stub_plan.flag_invalid;
            flag_overflow = stub_plan.flag_overflow;
            stub_state = StubIdle;
          end else begin
            stub_drain--;
          end
        end
        default: ;
      endcase
    end
  end

  // record sink
  typedef struct {
    int              due;
    bit              err;
    int              q;
    longint unsigned addr;
    logic [255:0]    data;
    irz_status_e     status;
    bit              irq_flag;
  } bresp_t;

  bresp_t bq[$];
  int last_due = 0;

  task automatic check_record(input longint unsigned addr, input irz_record_t r, output int q,
                              output bit irq_flag);
    int s;
    irz_desc_t d;
    check_result_t m;
    stub_plan_t p;
    irz_status_e st;
    irz_status_e exp;
    logic [63:0] exp_addr;
    bit started_here;
    q = int'(r.tag[15:12]);
    s = int'(r.seq);
    if (s != recorded[q])
      $fatal(1, "record of queue %0d has seq %0d, expected %0d", q, s, recorded[q]);
    if (s >= committed[q]) $fatal(1, "record of queue %0d seq %0d was never committed", q, s);
    d = desc_store[key(q, s)];
    irq_flag = d.flags[0];
    if (r.tag != d.tag || r.opcode != d.opcode[3:0]) $fatal(1, "record tag or opcode wrong");
    if (r.reserved != 0) $fatal(1, "record reserved bits set");
    if (addr != cpl_base[q] + 64'(32 * exp_slot[q]))
      $fatal(1, "record of queue %0d at %h, expected slot %0d", q, addr, exp_slot[q]);
    if (r.phase != exp_phase[q]) $fatal(1, "record of queue %0d has phase %0d", q, r.phase);
    if (issued[q] + 1 - consumed[q] > cpl_size[q] - 1)
      $fatal(
          1,
          "queue %0d completion ring overrun: %0d issued, %0d consumed, size %0d",
          q,
          issued[q] + 1,
          consumed[q],
          cpl_size[q]
      );
    exp_slot[q]++;
    if (exp_slot[q] == cpl_size[q]) begin
      exp_slot[q]  = 0;
      exp_phase[q] = !exp_phase[q];
    end
    st = irz_status_e'(r.status);
    started_here = started.exists(key(q, s));
    if (started_here && stub_state != StubIdle) $fatal(1, "record before the units went idle");
    m = check_model(d, BuildOpcodes);
    p = plan_of(d);
    if (must_abort.exists(key(q, s))) exp = StatusAborted;
    else if (may_abort.exists(key(q, s)) && st == StatusAborted) exp = StatusAborted;
    else if (m.bad) exp = StatusBadDescriptor;
    else if (p.err_enable) exp = err_code_of(p.err_kind, int'(p.err_source));
    else if (p.cap_overflow) exp = StatusOverflow;
    else exp = StatusOk;
    if (st != exp) $fatal(1, "record q%0d seq %0d status %0d, expected %0d", q, s, st, exp);
    if ((exp == StatusBadDescriptor) && started_here) $fatal(1, "bad descriptor was started");
    if ((exp == StatusOk || exp == StatusOverflow || is_error(
            exp
        ) && exp != StatusBadDescriptor) && !started_here)
      $fatal(1, "record q%0d seq %0d status %0d without a start", q, s, exp);
    if (exp == StatusOk || exp == StatusOverflow) begin
      if (r.count != count_of(q, d, r.seq) || r.result != result_of(q, d, r.seq))
        $fatal(1, "record count or result wrong");
      if (r.invalid != p.flag_invalid || r.overflow != p.flag_overflow)
        $fatal(1, "record flags wrong");
      if (r.err_addr != 0) $fatal(1, "error address set for status %0d", exp);
    end else begin
      if (r.count != 0 || r.result != 0) $fatal(1, "count or result set for status %0d", exp);
      if ((exp == StatusAborted || exp == StatusBadDescriptor) && (r.invalid || r.overflow))
        $fatal(1, "flags set for status %0d", exp);
      exp_addr = is_error(exp) && exp != StatusBadDescriptor ?
          err_addr_of(int'(p.err_source), d, r.seq) : 64'h0;
      if (r.err_addr != exp_addr) $fatal(1, "error address %h, expected %h", r.err_addr, exp_addr);
    end
    rec_status[key(q, s)] = st;
    recorded[q]++;
    issued[q]++;
    status_count[int'(st)]++;
    if (resume_on_halt && st != StatusOk && st != StatusAborted) resume_list.push_back(q);
  endtask

  task automatic apply_b(bresp_t b);
    acked[b.q]++;
    rec_mem[b.addr] = b.data;
    rec_mem_bad[b.addr] = b.err;
    if (!b.err && (b.irq_flag || b.status != StatusOk)) exp_irq_status[b.q] = 1;
    if (b.err || is_error(b.status)) begin
      exp_irq_status[16] = 1;
      if (!exp_err_valid) begin
        exp_err_valid = 1;
        exp_err_queue = 4'(b.q);
        if (is_error(b.status)) begin
          exp_err_code = b.status;
          exp_err_addr = b.data[255:192];
        end else begin
          exp_err_code = StatusRecordError;
          exp_err_addr = b.addr;
        end
      end
    end
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      rec_ready = 0;
      rec_done  = 0;
      rec_err   = 0;
      bq.delete();
    end else begin
      rec_done = 0;
      rec_err  = 0;
      if (bq.size() > 0 && bq[0].due <= cycle) begin
        rec_done = 1;
        rec_err  = bq[0].err;
        apply_b(bq[0]);
        void'(bq.pop_front());
      end
      rec_ready = ($urandom_range(99) < ready_pct);
      if (rec_valid && rec_ready) begin
        bresp_t b;
        int q;
        bit irq_flag;
        stub_kill_ok = 0;
        check_record(rec.addr, irz_record_t'(rec.data), q, irq_flag);
        b.q = q;
        b.addr = rec.addr;
        b.data = rec.data;
        b.status = irz_status_e'(rec.data[51:48]);
        b.irq_flag = irq_flag;
        b.err = rec_err_next || ($urandom_range(99) < rec_err_pct);
        rec_err_next = 0;
        b.due = cycle + $urandom_range(b_lat_min, b_lat_max);
        if (b.due <= last_due) b.due = last_due + 1;
        last_due = b.due;
        bq.push_back(b);
      end
    end
  end

  // interrupt output follows the model two cycles after each b response
  logic [16:0] irq_model_status;
  logic irq_model_out;
  always @(posedge clk) begin
    if (!rst_n) begin
      irq_model_status <= '0;
      irq_model_out <= 0;
    end else begin
      irq_model_status <= exp_irq_status;
      irq_model_out <= |(irq_model_status & exp_irq_enable);
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      if (irq_check_hold > 0) irq_check_hold--;
      else if (irq !== irq_model_out) $fatal(1, "irq_o %0d, expected %0d", irq, irq_model_out);
    end
  end

  // software side of the completion rings
  bit consumer_run = 0;

  task automatic consume(input int q);
    logic [31:0] data;
    int w;
    int n;
    longint unsigned a;
    host.rd(qaddr(q, 'h2C), data);
    w = int'(data[15:0]);
    n = (w - cons_slot[q] + cpl_size[q]) % cpl_size[q];
    if (n > acked[q] - consumed[q])
      $fatal(1, "queue %0d Q_CPL_WRITE %0d is ahead of the b responses", q, w);
    for (int i = 0; i < n; i++) begin
      a = cpl_base[q] + 64'(32 * cons_slot[q]);
      if (!rec_mem.exists(a)) $fatal(1, "queue %0d slot %0d never written", q, cons_slot[q]);
      if (!rec_mem_bad[a] && rec_mem[a][63] != cons_phase[q])
        $fatal(1, "queue %0d slot %0d has a stale phase", q, cons_slot[q]);
      cons_slot[q]++;
      if (cons_slot[q] == cpl_size[q]) begin
        cons_slot[q]  = 0;
        cons_phase[q] = !cons_phase[q];
      end
    end
    if (n > 0) begin
      host.wr(qaddr(q, 'h30), 32'(cons_slot[q]));
      consumed[q] += n;
    end
  endtask

  initial begin
    forever begin
      @(negedge clk);
      if (consumer_run && rst_n) begin
        consumer_busy = 1;
        for (int q = 0; q < NumQ; q++) begin
          if (consumer_run && consumer_on[q] && acked[q] > consumed[q]) consume(q);
        end
        consumer_busy = 0;
      end
    end
  end

  // resumes halted queues when asked to
  initial begin
    forever begin
      @(negedge clk);
      if (rst_n && resume_list.size() > 0) begin
        int q;
        resumer_busy = 1;
        q = resume_list.pop_front();
        host.idle($urandom_range(0, 30));
        if (resume_on_halt) host.wr(qaddr(q, 'h0C), 32'h2);
        resumer_busy = 0;
      end
    end
  end

  // every committed descriptor has a record and the rings are drained
  function automatic bit all_done();
    for (int q = 0; q < NumQ; q++) begin
      if (recorded[q] != committed[q] || acked[q] != issued[q]) return 0;
      if (consumer_on[q] && consumed[q] != acked[q]) return 0;
    end
    return (stub_state == StubIdle) && (bq.size() == 0) && (resume_list.size() == 0);
  endfunction

  task automatic wait_all_done(input int limit = 100000);
    int waited;
    waited = 0;
    while (!all_done()) begin
      @(negedge clk);
      waited++;
      if (waited > limit) begin
        for (int q = 0; q < NumQ; q++)
        if (committed[q] != 0)
          $display(
              "q%0d committed %0d recorded %0d acked %0d consumed %0d",
              q,
              committed[q],
              recorded[q],
              acked[q],
              consumed[q]
          );
        $fatal(1, "commands did not complete within %0d cycles", limit);
      end
    end
    host.idle(8);
  endtask

  task automatic check_irq_err_regs();
    host.expect_reg(16'h0010, 32'(exp_irq_status));
    host.expect_reg(16'h0014, 32'(exp_irq_enable));
    host.expect_reg(16'h0020, exp_err_valid ? {20'h0, exp_err_queue, exp_err_code, 4'h1} : 32'h0);
    host.expect_reg(16'h0024, exp_err_valid ? exp_err_addr[31:0] : 32'h0);
    host.expect_reg(16'h0028, exp_err_valid ? exp_err_addr[63:32] : 32'h0);
  endtask

  task automatic set_irq_enable(input logic [16:0] value);
    irq_check_hold = 8;
    host.wr(16'h0014, 32'(value));
    exp_irq_enable = value;
    irq_check_hold = 4;
  endtask

  task automatic clear_irq(input logic [16:0] bits);
    irq_check_hold = 8;
    host.wr(16'h0010, 32'(bits));
    exp_irq_status &= ~bits;
    irq_check_hold = 4;
  endtask

  task automatic clear_err();
    host.wr(16'h002C, $urandom);
    exp_err_valid = 0;
  endtask

  // marks the descriptors an abort may or must complete as aborted
  task automatic abort_queue(input int q);
    host.wr(qaddr(q, 'h0C), 32'h1);
    for (int s = recorded[q]; s < committed[q]; s++) begin
      if (s == recorded[q]) may_abort[key(q, s)] = 1;
      else must_abort[key(q, s)] = 1;
    end
  endtask

  task automatic wait_state(input int q, input int state, input int limit = 20000);
    int pending;
    int st;
    int waited;
    waited = 0;
    forever begin
      pending_of(q, pending, st);
      if (st == state) break;
      host.idle(10);
      waited += 10;
      if (waited > limit) $fatal(1, "queue %0d never reached state %0d", q, state);
    end
  endtask

  task automatic reset_model();
    desc_store.delete();
    must_abort.delete();
    may_abort.delete();
    started.delete();
    rec_mem.delete();
    rec_mem_bad.delete();
    rec_status.delete();
    start_log.delete();
    resume_list.delete();
    for (int q = 0; q < NumQ; q++) begin
      committed[q] = 0;
      recorded[q] = 0;
      issued[q] = 0;
      acked[q] = 0;
      consumed[q] = 0;
      cpl_base[q] = 0;
      cpl_size[q] = 0;
      exp_slot[q] = 0;
      exp_phase[q] = 1;
      cons_slot[q] = 0;
      cons_phase[q] = 1;
    end
    exp_irq_status = '0;
    exp_irq_enable = '0;
    exp_err_valid = 0;
    exp_err_code = '0;
    exp_err_queue = '0;
    exp_err_addr = '0;
    last_due = 0;
  endtask

  // reset, optionally with an access right after rst_n rises or, with a delay of
  // UnitResetStages, in the first cycle after the reset stage releases the unit
  task automatic do_reset(input int cycles, input bit first_access = 0, input int first_delay = 0);
    logic [31:0] data;
    int waited;
    @(negedge clk);
    rst_n = 0;
    apb.req = '0;
    host.busy = 0;
    host.serving = host.next_ticket;
    irq_check_hold = cycles + 8;
    reset_model();
    repeat (cycles) begin
      @(negedge clk);
      if (apb.rsp.pready || rec_valid || cmd_start || kill || irq)
        $fatal(1, "output active during reset");
      for (int r = 0; r < NumRegions; r++) begin
        if (cmd.region[r].valid || chk_region[r].valid) begin
          $fatal(1, "region %0d valid during reset", r);
        end
      end
    end
    rst_n = 1;
    repeat (first_delay) begin
      @(negedge clk);
      if (apb.rsp.pready || rec_valid || cmd_start || kill || irq)
        $fatal(1, "output active in the reset stage");
    end
    if (first_access) begin
      apb.req.psel = 1;
      apb.req.penable = 0;
      apb.req.paddr = 16'h0000;
      apb.req.pwrite = 0;
      @(negedge clk);
      apb.req.penable = 1;
      waited = 0;
      while (!apb.rsp.pready) begin
        @(negedge clk);
        waited++;
      end
      if (apb.rsp.pslverr || apb.rsp.prdata != IrzIdValue)
        $fatal(1, "first access after reset read %h", apb.rsp.prdata);
      // a register read completes in the fourth cycle of its access phase
      if (first_delay >= int'(UnitResetStages) && waited != 3)
        $fatal(1, "first access after the reset stage took %0d cycles", waited + 1);
      @(negedge clk);
      apb.req.psel = 0;
      apb.req.penable = 0;
    end
  endtask

  `include "cmd_proc_tests.svh"

  initial begin
    host = new(apb);
    factory = new();
    #1 rst_n = 1'b0;
    apb.req = '0;
    units_idle = 1;
    err_valid = '0;
    rec_ready = 0;
    rec_done = 0;
    rec_err = 0;
    chk_start = 0;
    chk_desc = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "reset_values";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($urandom(seed));
    $display("test %s seed %0d", test_name, seed);
    do_reset(5);
    run_test(test_name);
    $display(
        "%0d cycles, %0d starts, statuses ok %0d bad %0d error %0d overflow %0d aborted %0d",
        cycle, starts, status_count[0], status_count[1],
        status_count[2] + status_count[3] + status_count[4] + status_count[5] + status_count[6],
        status_count[7], status_count[8]);
    $display("PASS");
    $finish;
  end

  // protocol assertions
  property p_apb_enable_after_setup;
    @(posedge clk) disable iff (!rst_n) apb.req.penable |-> apb.req.psel;
  endproperty
  assert property (p_apb_enable_after_setup);

  property p_apb_held_until_ready;
    @(posedge clk) disable iff (!rst_n)
    apb.req.psel && apb.req.penable && !apb.rsp.pready |=> apb.req.psel && apb.req.penable &&
        $stable(
        apb.req.paddr
    ) && $stable(
        apb.req.pwrite
    ) && $stable(
        apb.req.pwdata
    );
  endproperty
  assert property (p_apb_held_until_ready);

  property p_apb_ready_only_in_access;
    @(posedge clk) disable iff (!rst_n) apb.rsp.pready |-> apb.req.psel && apb.req.penable;
  endproperty
  assert property (p_apb_ready_only_in_access);

  property p_apb_ready_bounded;
    @(posedge clk) disable iff (!rst_n) apb.req.psel && apb.req.penable |-> ##[0:16] apb.rsp.pready;
  endproperty
  assert property (p_apb_ready_bounded);

  property p_rec_held;
    @(posedge clk) disable iff (!rst_n) rec_valid && !rec_ready |=> rec_valid && $stable(
        rec
    );
  endproperty
  assert property (p_rec_held);

  property p_rec_after_idle;
    @(posedge clk) disable iff (!rst_n) rec_valid |-> units_idle && !kill;
  endproperty
  assert property (p_rec_after_idle);

  property p_kill_until_idle;
    @(posedge clk) disable iff (!rst_n) kill && !units_idle |=> kill;
  endproperty
  assert property (p_kill_until_idle);

  property p_kill_falls_on_idle;
    @(posedge clk) disable iff (!rst_n) $fell(
        kill
    ) |-> $past(
        units_idle
    );
  endproperty
  assert property (p_kill_falls_on_idle);

  property p_start_when_idle;
    @(posedge clk) disable iff (!rst_n) cmd_start |-> units_idle && !kill && !rec_valid;
  endproperty
  assert property (p_start_when_idle);

  // one record per committed descriptor
  int unsigned records_seen = 0;
  int unsigned commits_seen = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      records_seen <= 0;
      commits_seen <= 0;
    end else begin
      if (rec_valid && rec_ready) records_seen <= records_seen + 1;
      commits_seen <= commits_seen + $countones(
          dut.gen_queue[0].u_queue.commit
      ) + $countones(
          dut.gen_queue[1].u_queue.commit
      ) + $countones(
          dut.gen_queue[2].u_queue.commit
      ) + $countones(
          dut.gen_queue[3].u_queue.commit
      ) + $countones(
          dut.gen_queue[4].u_queue.commit
      ) + $countones(
          dut.gen_queue[5].u_queue.commit
      ) + $countones(
          dut.gen_queue[6].u_queue.commit
      ) + $countones(
          dut.gen_queue[7].u_queue.commit
      ) + $countones(
          dut.gen_queue[8].u_queue.commit
      ) + $countones(
          dut.gen_queue[9].u_queue.commit
      ) + $countones(
          dut.gen_queue[10].u_queue.commit
      ) + $countones(
          dut.gen_queue[11].u_queue.commit
      ) + $countones(
          dut.gen_queue[12].u_queue.commit
      ) + $countones(
          dut.gen_queue[13].u_queue.commit
      ) + $countones(
          dut.gen_queue[14].u_queue.commit
      ) + $countones(
          dut.gen_queue[15].u_queue.commit
      );
    end
  end

  property p_record_has_descriptor;
    @(posedge clk) disable iff (!rst_n) rec_valid && rec_ready |-> records_seen < commits_seen;
  endproperty
  assert property (p_record_has_descriptor);

endmodule
