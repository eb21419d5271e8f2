  // block unit under test
  irz_dtype_e unit_dtype;
  logic unit_valid;
  logic unit_ready;
  irz_blk_prod_t unit_prod;
  logic [AccBlockW-1:0] unit_sum;
  logic unit_res_valid;
  irz_blk_sum_t unit_res;
  logic unit_invalid;
  logic unit_overflow;
  logic unit_idle;

  irz_block_unit u_unit (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .dtype_i        (unit_dtype),
      .prod_valid_i   (unit_valid),
      .prod_ready_o   (unit_ready),
      .prod_i         (unit_prod),
      .sum_i          (unit_sum),
      .res_valid_o    (unit_res_valid),
      .res_o          (unit_res),
      .flag_invalid_o (unit_invalid),
      .flag_overflow_o(unit_overflow),
      .idle_o         (unit_idle)
  );

  typedef struct {
    string name;
    int chain;
    bit cont;
    logic [3:0] kmask;
    logic [3:0] rmask;
    logic [3:0] cmask;
    logic [RawBlockW-1:0] a;
    logic [RawBlockW-1:0] b;
    logic [AccBlockW-1:0] sum_in;
    logic [AccBlockW-1:0] sum_out;
    logic [1:0] flags;
  } block_vec_t;

  block_vec_t block_vecs[$];

  task automatic block_init();
    array_init();
    unit_dtype = TypeFp32;
    unit_valid = 1'b0;
    unit_prod  = '0;
    unit_sum   = '0;
  endtask

  task automatic load_block(input string path);
    int fd;
    int n;
    block_vec_t v;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while (!$feof(
        fd
    )) begin
      v.a = '0;
      v.b = '0;
      v.sum_in = '0;
      v.sum_out = '0;
      n = $fscanf(fd, "%s %d %d %h %h %h %h %h %h %h %h\n", v.name, v.chain, v.cont, v.kmask,
                  v.rmask, v.cmask, v.a, v.b, v.sum_in, v.sum_out, v.flags);
      if (n == 11) block_vecs.push_back(v);
    end
    $fclose(fd);
    $display("loaded %0d block products from %s", block_vecs.size(), path);
  endtask

  // serial mode keeps one product in flight so flags can be matched to it
  task automatic run_unit(input irz_dtype_e dtype, input bit spmv, input bit serial);
    localparam int unsigned Sched = 64;
    logic [AccBlockW-1:0] sum_sched[Sched];
    bit sum_due[Sched];
    logic [AccBlockW-1:0] last_result[int];
    bit returned[int];
    int expect_idx[$];
    int next;
    int idx;
    int unsigned sum_delay;
    int unsigned width;
    logic [AccBlockW-1:0] keep;
    logic [1:0] seen_flags;
    logic [1:0] want_sticky;
    logic [1:0] got_sticky;
    bit pending;

    unit_dtype = dtype;
    sum_delay = (dtype == TypeFp64) ? Fp64MulStages : Fp32MulStages;
    width = ((dtype == TypeFp64) ? 64 : 32) * (spmv ? 4 : 16);
    keep = (width == AccBlockW) ? '1 : ((AccBlockW'(1) << width) - 1);
    foreach (sum_due[i]) sum_due[i] = 1'b0;
    next = 0;
    pending = 1'b0;
    seen_flags = '0;
    want_sticky = '0;
    got_sticky = '0;
    @(negedge clk);

    while (next < block_vecs.size() || expect_idx.size() != 0 || pending) begin
      @(negedge clk);

      // results
      seen_flags |= {unit_overflow, unit_invalid};
      got_sticky |= {unit_overflow, unit_invalid};
      if (unit_res_valid) begin
        if (expect_idx.size() == 0) $fatal(1, "block result without product");
        idx = expect_idx.pop_front();
        checked++;
        if ((unit_res.sum & keep) !== block_vecs[idx].sum_out) begin
          errors++;
          if (errors < 10) begin
            $display("MISMATCH %s product %0d chain %0d k%h r%h c%h\n got  %h\n want %h",
                     block_vecs[idx].name, idx, block_vecs[idx].chain, block_vecs[idx].kmask,
                     block_vecs[idx].rmask, block_vecs[idx].cmask, unit_res.sum & keep,
                     block_vecs[idx].sum_out);
          end
        end
        if (unit_res.tag !== irz_blk_tag_t'(idx)) $fatal(1, "tag mismatch on product %0d", idx);
        last_result[block_vecs[idx].chain] = unit_res.sum & keep;
        returned[block_vecs[idx].chain] = 1'b1;
        if (serial) begin
          // flags of the last k-stage land one cycle after the result
          @(negedge clk);
          seen_flags |= {unit_overflow, unit_invalid};
          got_sticky |= {unit_overflow, unit_invalid};
          checked++;
          if (seen_flags !== block_vecs[idx].flags) begin
            errors++;
            $display("FLAGS %s product %0d got %b want %b", block_vecs[idx].name, idx,
                     seen_flags, block_vecs[idx].flags);
          end
          seen_flags = '0;
        end
      end
      if (unit_idle && (expect_idx.size() != 0)) $fatal(1, "unit idle with products in flight");

      // chain sums
      unit_sum <= sum_due[cycle%Sched] ? sum_sched[cycle%Sched] : {$urandom, $urandom};
      sum_due[cycle%Sched] = 1'b0;

      // products
      if (!pending && next < block_vecs.size() && ($urandom % 100) >= gap_percent &&
          (!serial || expect_idx.size() == 0) &&
          (!block_vecs[next].cont || returned[block_vecs[next].chain])) begin
        unit_prod.a <= block_vecs[next].a;
        unit_prod.b <= block_vecs[next].b;
        unit_prod.kmask <= block_vecs[next].kmask;
        unit_prod.rmask <= block_vecs[next].rmask;
        unit_prod.cmask <= block_vecs[next].cmask;
        unit_prod.spmv <= spmv;
        unit_prod.tag <= irz_blk_tag_t'(next);
        unit_valid <= 1'b1;
        pending = 1'b1;
        want_sticky |= block_vecs[next].flags;
        returned[block_vecs[next].chain] = 1'b0;
        next++;
      end else if (!pending) begin
        unit_valid <= 1'b0;
        unit_prod <= {$urandom, $urandom, $urandom, $urandom};
      end

      // handshake in this cycle
      if (pending && unit_ready) begin
        idx = next - 1;
        sum_sched[(cycle+sum_delay)%Sched] =
            block_vecs[idx].cont ? last_result[block_vecs[idx].chain] : block_vecs[idx].sum_in;
        sum_due[(cycle+sum_delay)%Sched] = 1'b1;
        expect_idx.push_back(idx);
        pending = 1'b0;
      end
    end

    repeat (3) begin
      @(negedge clk);
      got_sticky |= {unit_overflow, unit_invalid};
    end
    unit_valid <= 1'b0;
    checked++;
    if (got_sticky !== want_sticky) begin
      errors++;
      $display("STICKY flags got %b want %b", got_sticky, want_sticky);
    end
    if (!unit_idle) $fatal(1, "unit not idle after the last result");
  endtask

  task automatic run_block_test(input string name);
    string file;
    irz_dtype_e dtype;
    bit spmv;
    bit serial;
    serial = $test$plusargs("serial");
    if (name.substr(0, 4) == "unit_") begin
      file = name.substr(5, name.len() - 1);
      spmv = (file.substr(0, 4) == "spmv_");
      case (file.substr(file.len() - 4, file.len() - 1))
        "fp64": dtype = TypeFp64;
        "fp32": dtype = TypeFp32;
        "bf16": dtype = TypeBf16;
        "int8": dtype = TypeInt8;
        default: $fatal(1, "unknown type in %s", name);
      endcase
      load_block({cases_dir, "/", file, ".txt"});
      run_unit(dtype, spmv, serial);
    end else if (name.substr(0, 10) == "array_spmv_") begin
      file = name.substr(6, name.len() - 1);
      case (file.substr(file.len() - 4, file.len() - 1))
        "fp64": dtype = TypeFp64;
        "fp32": dtype = TypeFp32;
        "bf16": dtype = TypeBf16;
        default: dtype = TypeInt8;
      endcase
      load_block({cases_dir, "/", file, ".txt"});
      run_array_spmv(dtype);
    end else if (name.substr(0, 12) == "array_spgemm_") begin
      file = name.substr(6, name.len() - 1);
      case (file.substr(file.len() - 4, file.len() - 1))
        "fp64": dtype = TypeFp64;
        "fp32": dtype = TypeFp32;
        "bf16": dtype = TypeBf16;
        default: dtype = TypeInt8;
      endcase
      run_array_spgemm(dtype, {cases_dir, "/", file, ".txt"});
    end else if (name.substr(0, 10) == "array_kill_" || name.substr(0, 11) == "array_reset_") begin
      run_disturbed(name);
    end else begin
      $fatal(1, "unknown test %s", name);
    end
  endtask

  // A kill or a reset in mid-traffic, then the same vectors again from a clean start. The
  // disturbance lands at a random cycle of the first pass, so products are in every stage.
  task automatic run_disturbed(input string name);
    string disturb;
    string file;
    irz_dtype_e dtype;
    bit spgemm;
    int unsigned at;
    disturb = (name.substr(6, 9) == "kill") ? "kill" : "reset";
    file = name.substr((disturb == "kill") ? 11 : 12, name.len() - 1);
    spgemm = (file.substr(0, 6) == "spgemm_");
    case (file.substr(file.len() - 4, file.len() - 1))
      "fp64": dtype = TypeFp64;
      "fp32": dtype = TypeFp32;
      "bf16": dtype = TypeBf16;
      default: dtype = TypeInt8;
    endcase
    for (int pass = 0; pass < 3; pass++) begin
      at = 10 + ($urandom % 150);
      $display("%s at cycle %0d of pass %0d", disturb, at, pass);
      if (spgemm) begin
        run_array_spgemm(dtype, {cases_dir, "/", file, ".txt"}, disturb, at);
        if (disturb == "reset") begin
          array_start_now(OpSpgemm, dtype);
        end
        run_array_spgemm(dtype, {cases_dir, "/", file, ".txt"}, "", 0, disturb == "reset");
      end else begin
        if (block_vecs.size() == 0) load_block({cases_dir, "/", file, ".txt"});
        run_array_spmv(dtype, disturb, at);
        if (disturb == "reset") begin
          array_start_now(OpSpmv, dtype);
        end
        run_array_spmv(dtype, "", 0, disturb == "reset");
      end
    end
  endtask
