package cmd_proc_tb_pkg;

  import irz_pkg::*;

  // stub behaviour, carried in the reserved descriptor word 7
  typedef struct packed {
    logic       late_error;
    logic [7:0] err_delay;
    logic       flag_overflow;
    logic       flag_invalid;
    logic       cap_overflow;
    logic       tie;
    logic [2:0] err_kind;
    logic [1:0] err_source;
    logic       err_enable;
    logic [9:0] run_cycles;
  } stub_plan_t;

  localparam int unsigned PlanW = $bits(stub_plan_t);

  function automatic stub_plan_t plan_of(irz_desc_t d);
    /* verilator no_inline_task */
    return stub_plan_t'(d.reserved7[PlanW-1:0]);
  endfunction

  function automatic irz_status_e err_code_of(logic [2:0] kind, int source);
    /* verilator no_inline_task */
    int unsigned index;
    index = (int'(kind) + source) % 5;
    return irz_status_e'(4'(2 + index));
  endfunction

  function automatic logic [63:0] err_addr_of(int source, irz_desc_t d, logic [31:0] seq);
    /* verilator no_inline_task */
    return {8'hE0, 8'(source), d.tag, seq};
  endfunction

  function automatic logic [63:0] count_of(int queue_index, irz_desc_t d, logic [31:0] seq);
    /* verilator no_inline_task */
    return {8'hC0, 8'(queue_index), d.tag, seq};
  endfunction

  function automatic logic [63:0] result_of(int queue_index, irz_desc_t d, logic [31:0] seq);
    /* verilator no_inline_task */
    return ~count_of(queue_index, d, seq);
  endfunction

  function automatic bit is_error(irz_status_e s);
    /* verilator no_inline_task */
    return (s == StatusBadDescriptor) || (s == StatusReadError) || (s == StatusWriteError) ||
        (s == StatusBounds) || (s == StatusBadRowptr) || (s == StatusBadColidx);
  endfunction

  // descriptor check model, written from the specification's list
  typedef struct {
    bit          bad;
    bit          valid[3];
    logic [63:0] base[3];
    logic [63:0] limit[3];
  } check_result_t;

  function automatic bit misaligned(logic [63:0] addr, int bytes);
    /* verilator no_inline_task */
    return (addr % 64'(bytes)) != 0;
  endfunction

  function automatic check_result_t check_model(irz_desc_t d, logic [7:0] present);
    /* verilator no_inline_task */
    check_result_t r;
    int op;
    int ty;
    int e;
    int o;
    bit to_csr;
    logic [127:0] m;
    logic [127:0] mb;
    logic [127:0] cap;
    logic [127:0] size[3];
    logic [127:0] last;
    logic [127:0] k;
    logic [127:0] kb;
    logic [127:0] n;
    logic [127:0] a_nnz;
    logic [127:0] b_nnz;
    logic [63:0] op_base[6];
    logic [127:0] op_size[6];
    bit uses_k;
    bit uses_n;
    op = int'(d.opcode);
    ty = int'(d.dtype);
    to_csr = d.flags[1];
    r.bad = 0;
    if (op < 1 || op > 7) r.bad = 1;
    else if (!present[op]) r.bad = 1;
    if (op != 4 && ty > 3) r.bad = 1;
    e = (ty == 0) ? 8 : (ty == 1) ? 4 : (ty == 2) ? 2 : 1;
    o = (ty == 0) ? 8 : 4;
    uses_k = (op >= 1 && op <= 5);
    uses_n = (op >= 2 && op <= 4);
    if (d.m == 0 || d.m > 32'h8000_0000) r.bad = 1;
    if (uses_k && (d.k == 0 || d.k > 32'h8000_0000)) r.bad = 1;
    if (uses_n && (d.n == 0 || d.n > 32'h8000_0000)) r.bad = 1;
    if (op == 2 && (d.ldb < d.n || d.ldc < d.n)) r.bad = 1;
    if (op >= 1 && op <= 5 && d.a_nnz > 64'h1_0000_0000) r.bad = 1;
    if ((op == 3 || op == 4) && d.b_nnz > 64'h1_0000_0000) r.bad = 1;
    if ((op == 3 || op == 5) && d.cap > 64'h1_0000_0000) r.bad = 1;
    case (op)
      1, 2: begin
        if (misaligned(
                d.a_rowptr, 8
            ) || misaligned(
                d.a_colidx, 4
            ) || misaligned(
                d.a_values, 64
            ) || misaligned(
                d.b_rowptr, 64
            ) || misaligned(
                d.c_rowptr, 64
            ))
          r.bad = 1;
      end
      3: begin
        if (misaligned(
                d.a_rowptr, 8
            ) || misaligned(
                d.a_colidx, 4
            ) || misaligned(
                d.a_values, 64
            ) || misaligned(
                d.b_rowptr, 8
            ) || misaligned(
                d.b_colidx, 4
            ) || misaligned(
                d.b_values, 64
            ) || misaligned(
                d.c_rowptr, 8
            ) || misaligned(
                d.c_colidx, 4
            ) || misaligned(
                d.c_values, 64
            ))
          r.bad = 1;
      end
      4: begin
        if (misaligned(
                d.a_rowptr, 8
            ) || misaligned(
                d.a_colidx, 4
            ) || misaligned(
                d.b_rowptr, 8
            ) || misaligned(
                d.b_colidx, 4
            ) || misaligned(
                d.c_rowptr, 8
            ))
          r.bad = 1;
      end
      5: begin
        if (misaligned(
                d.a_rowptr, 8
            ) || misaligned(
                d.a_colidx, 4
            ) || misaligned(
                d.c_rowptr, 8
            ) || misaligned(
                d.c_colidx, 4
            ))
          r.bad = 1;
        if (to_csr && (misaligned(d.a_values, 64) || misaligned(d.c_values, e))) r.bad = 1;
        if (!to_csr && (misaligned(d.a_values, e) || misaligned(d.c_values, 64))) r.bad = 1;
      end
      6: begin
        if (misaligned(d.b_rowptr, 64) || misaligned(d.b_colidx, 64) || misaligned(d.c_rowptr, 8))
          r.bad = 1;
      end
      7: begin
        if (misaligned(d.b_rowptr, 64) || misaligned(d.c_rowptr, 64)) r.bad = 1;
      end
      default: ;
    endcase

    // output regions
    m = 128'(d.m);
    mb = (m + 3) / 4;
    cap = 128'(d.cap[32:0]);
    size[0] = 0;
    size[1] = 0;
    size[2] = 0;
    case (op)
      1, 7: size[0] = m * o;
      2: size[0] = ((m - 1) * 128'(d.ldc) + 128'(d.n)) * o;
      3: begin
        size[0] = 8 * (mb + 1);
        size[1] = 4 * cap;
        size[2] = 16 * o * cap;
      end
      4: size[0] = 8 * (mb + 1);
      5: begin
        size[0] = to_csr ? 8 * (m + 1) : 8 * (mb + 1);
        size[1] = 4 * cap;
        size[2] = to_csr ? e * cap : 16 * e * cap;
      end
      6: size[0] = 8;
      default: ;
    endcase
    r.base[0] = d.c_rowptr;
    r.base[1] = d.c_colidx;
    r.base[2] = d.c_values;
    for (int i = 0; i < 3; i++) begin
      r.valid[i] = (size[i] != 0);
      last = 128'(r.base[i]) + size[i] - 1;
      r.limit[i] = last[63:0];
      if (size[i] != 0 && last > 128'hFFFF_FFFF_FFFF_FFFF) r.bad = 1;
    end

    // operand arrays, each below 2^64 like the regions
    k = 128'(d.k);
    kb = (k + 3) / 4;
    n = 128'(d.n);
    a_nnz = 128'(d.a_nnz[32:0]);
    b_nnz = 128'(d.b_nnz[32:0]);
    foreach (op_size[i]) op_size[i] = 0;
    op_base[0] = d.a_rowptr;
    op_base[1] = d.a_colidx;
    op_base[2] = d.a_values;
    op_base[3] = d.b_rowptr;
    op_base[4] = d.b_colidx;
    op_base[5] = d.b_values;
    case (op)
      1, 2, 3, 4: begin
        op_size[0] = 8 * (mb + 1);
        op_size[1] = 4 * a_nnz;
        if (op != 4) op_size[2] = 16 * e * a_nnz;
        if (op == 1) op_size[3] = e * k;
        if (op == 2) op_size[3] = ((k - 1) * 128'(d.ldb) + n) * e;
        if (op == 3 || op == 4) begin
          op_size[3] = 8 * (kb + 1);
          op_size[4] = 4 * b_nnz;
        end
        if (op == 3) op_size[5] = 16 * e * b_nnz;
      end
      5: begin
        op_size[0] = to_csr ? 8 * (mb + 1) : 8 * (m + 1);
        op_size[1] = 4 * a_nnz;
        op_size[2] = to_csr ? 16 * e * a_nnz : e * a_nnz;
      end
      6: begin
        op_size[3] = e * m;
        op_size[4] = e * m;
      end
      7: op_size[3] = e * m;
      default: ;
    endcase
    for (int i = 0; i < 6; i++) begin
      last = 128'(op_base[i]) + op_size[i] - 1;
      if (op_size[i] != 0 && last > 128'hFFFF_FFFF_FFFF_FFFF) r.bad = 1;
    end
    return r;
  endfunction

  // testbench classes live in this package
  /* verilator lint_off DECLFILENAME */

  // random descriptors, the tag carries the queue
  class desc_factory;
    int serial = 0;

    function logic [31:0] rand_dim();
      case ($urandom_range(
          3
      ))
        0: return 32'($urandom_range(1, 16));
        1: return 32'($urandom_range(1, 100000));
        2: return 32'h8000_0000;
        default: return 32'($urandom_range(1, 32'h7FFF_FFFF));
      endcase
    endfunction

    function logic [63:0] rand_addr(int align);
      logic [63:0] a;
      a = {1'b0, 31'($urandom), 32'($urandom)};
      return a & ~64'(align - 1);
    endfunction

    function irz_desc_t make(int q, stub_plan_t plan);
      irz_desc_t d;
      d = '0;
      d.opcode = OpSpmv;
      d.dtype = 4'($urandom_range(3));
      d.tag = {4'(q), 12'(serial)};
      serial++;
      d.flags = {$urandom, 1'b0} | 32'($urandom_range(1));
      d.m = rand_dim();
      d.k = rand_dim();
      d.n = $urandom;
      d.ldb = $urandom;
      d.ldc = $urandom;
      d.a_rowptr = rand_addr(8);
      d.a_colidx = rand_addr(4);
      d.a_values = rand_addr(64);
      d.a_nnz = ($urandom_range(1) == 1) ? 64'h1_0000_0000 : 64'($urandom);
      d.b_rowptr = rand_addr(64);
      d.b_colidx = {$urandom, $urandom};
      d.b_values = {$urandom, $urandom};
      d.b_nnz = {$urandom, $urandom};
      d.c_rowptr = rand_addr(64);
      d.c_colidx = {$urandom, $urandom};
      d.c_values = {$urandom, $urandom};
      d.cap = {$urandom, $urandom};
      d.reserved7 = 32'(plan);
      return d;
    endfunction
  endclass

  // apb host, a class so that its transfer is not expanded at every call
  class apb_host;
    virtual cmd_proc_apb_if vif;
    bit busy;
    int next_ticket;
    int serving;

    function new(virtual cmd_proc_apb_if apb_vif);
      vif = apb_vif;
      busy = 0;
      next_ticket = 0;
      serving = 0;
    endfunction

    task xfer(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
              input logic [3:0] strb, output logic [31:0] rdata, output bit slverr);
      int waits;
      int ticket;
      ticket = next_ticket++;
      busy   = 1;
      while (serving != ticket) @(negedge vif.clk);
      @(negedge vif.clk);
      vif.req.psel = 1;
      vif.req.penable = 0;
      vif.req.paddr = addr;
      vif.req.pwrite = write;
      vif.req.pwdata = write ? wdata : 32'(~wdata);
      vif.req.pstrb = write ? strb : 4'h0;
      vif.req.pprot = 3'(addr);
      @(negedge vif.clk);
      vif.req.penable = 1;
      waits = 0;
      while (!vif.rsp.pready) begin
        @(negedge vif.clk);
        waits++;
        if (waits > 16) $fatal(1, "PREADY low for %0d cycles at %h", waits, addr);
      end
      rdata  = vif.rsp.prdata;
      slverr = vif.rsp.pslverr;
      @(negedge vif.clk);
      vif.req.psel = 0;
      vif.req.penable = 0;
      serving++;
      busy = (serving != next_ticket);
    endtask

    task wr(input logic [15:0] addr, input logic [31:0] data, input int expect_err = 0);
      logic [31:0] rdata;
      bit slverr;
      xfer(1, addr, data, 4'hF, rdata, slverr);
      if (expect_err != 2 && slverr != expect_err[0])
        $fatal(1, "write %h = %h: PSLVERR %0d, expected %0d", addr, data, slverr, expect_err);
    endtask

    task wr_strb(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb);
      logic [31:0] rdata;
      bit slverr;
      xfer(1, addr, data, strb, rdata, slverr);
      if (!slverr) $fatal(1, "write %h with PSTRB %h: no PSLVERR", addr, strb);
    endtask

    task rd(input logic [15:0] addr, output logic [31:0] data, input bit expect_err = 0);
      bit slverr;
      xfer(0, addr, 32'h0, 4'h0, data, slverr);
      if (slverr != expect_err)
        $fatal(1, "read %h: PSLVERR %0d, expected %0d", addr, slverr, expect_err);
    endtask

    task expect_reg(input logic [15:0] addr, input logic [31:0] value,
                    input logic [31:0] mask = 32'hFFFF_FFFF);
      logic [31:0] data;
      rd(addr, data);
      if ((data & mask) != (value & mask))
        $fatal(1, "register %h = %h, expected %h (mask %h)", addr, data, value, mask);
    endtask

    // 32 window words in random order, then the doorbell
    task post_words(input int q, input irz_desc_t d, input int mode, output bit ok);
      int order[$];
      logic [31:0] rdata;
      logic [15:0] block;
      bit slverr;
      block = 16'(32'h1000 + q * 256);
      for (int i = 0; i < 32; i++) order.push_back(i);
      order.shuffle();
      for (int i = 0; i < 32; i++) begin
        xfer(1, block + 16'('h80 + 4 * order[i]), d[32*order[i]+:32], 4'hF, rdata, slverr);
        if (slverr && mode == 0) $fatal(1, "window write of queue %0d refused", q);
      end
      xfer(1, block + 16'h10, $urandom, 4'hF, rdata, slverr);
      ok = !slverr;
      if (mode == 0 && !ok) $fatal(1, "doorbell of queue %0d refused", q);
      if (mode == 1 && ok) $fatal(1, "doorbell of queue %0d accepted", q);
    endtask

    task idle(input int n);
      repeat (n) @(negedge vif.clk);
    endtask
  endclass

  /* verilator lint_on DECLFILENAME */

endpackage
