  // block array under test, with two units so the model stays small enough to build quickly
  function automatic irz_cfg_t array_cfg();
    irz_cfg_t cfg;
    cfg = IrzDefaultCfg;
    cfg.NumUnits = 2;
    return cfg;
  endfunction

  localparam irz_cfg_t ArrayCfg = array_cfg();
  localparam int unsigned NumUnits = ArrayCfg.NumUnits;
  localparam int unsigned FileUnits = 4;
  localparam int unsigned ArraySched = 64;
  // the context field the block array carries through, unsigned so a product index wraps in it
  localparam int unsigned CtxW = irz_pkg::SpmvUnitCtxW;

  logic arr_start;
  irz_cmd_t arr_cmd;
  logic arr_kill;
  logic arr_idle;
  logic [NumUnits-1:0] spmv_valid, spmv_ready, spmv_res_valid;
  irz_spmv_prod_t spmv_prod[NumUnits];
  logic [RawVecW-1:0] spmv_sum[NumUnits];
  irz_spmv_sum_t spmv_res[NumUnits];
  logic grp_valid, grp_ready;
  irz_grp_load_t grp_load;
  logic [NumUnits-1:0] bjob_valid, bjob_ready;
  irz_bjob_t bjob[NumUnits];
  logic [NumUnits-1:0] acc_req_valid, acc_req_ready, acc_res_valid;
  irz_blk_tag_t acc_req_tag[NumUnits];
  logic [AccBlockW-1:0] acc_sum[NumUnits];
  irz_blk_sum_t acc_res[NumUnits];
  logic arr_invalid, arr_overflow;

  irz_block_array #(
      .Cfg(ArrayCfg)
  ) u_array (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cmd_start_i     (arr_start),
      .cmd_i           (arr_cmd),
      .kill_i          (arr_kill),
      .idle_o          (arr_idle),
      .spmv_valid_i    (spmv_valid),
      .spmv_ready_o    (spmv_ready),
      .spmv_prod_i     (spmv_prod),
      .spmv_sum_i      (spmv_sum),
      .spmv_res_valid_o(spmv_res_valid),
      .spmv_res_o      (spmv_res),
      .grp_valid_i     (grp_valid),
      .grp_ready_o     (grp_ready),
      .grp_i           (grp_load),
      .bjob_valid_i    (bjob_valid),
      .bjob_ready_o    (bjob_ready),
      .bjob_i          (bjob),
      .acc_req_valid_o (acc_req_valid),
      .acc_req_ready_i (acc_req_ready),
      .acc_req_tag_o   (acc_req_tag),
      .acc_sum_i       (acc_sum),
      .acc_res_valid_o (acc_res_valid),
      .acc_res_o       (acc_res),
      .flag_invalid_o  (arr_invalid),
      .flag_overflow_o (arr_overflow)
  );

  // handshakes seen at the last rising edge
  logic [NumUnits-1:0] spmv_hs, bjob_hs, acc_hs;
  irz_blk_tag_t acc_hs_tag[NumUnits];
  logic grp_hs;

  always @(posedge clk) begin
    spmv_hs <= spmv_valid & spmv_ready;
    bjob_hs <= bjob_valid & bjob_ready;
    acc_hs <= acc_req_valid & acc_req_ready;
    acc_hs_tag <= acc_req_tag;
    grp_hs <= grp_valid & grp_ready;
  end

  task automatic array_init();
    arr_start = 1'b0;
    arr_cmd = '0;
    arr_kill = 1'b0;
    spmv_valid = '0;
    grp_valid = 1'b0;
    grp_load = '0;
    bjob_valid = '0;
    acc_req_ready = '0;
    foreach (spmv_prod[u]) begin
      spmv_prod[u] = '0;
      spmv_sum[u] = '0;
      bjob[u] = '0;
      acc_sum[u] = '0;
    end
  endtask

  task automatic array_start(input irz_opcode_e opcode, input irz_dtype_e dtype);
    @(negedge clk);
    arr_cmd.desc.opcode <= opcode;
    arr_cmd.desc.dtype <= dtype;
    arr_start <= 1'b1;
    @(negedge clk);
    arr_start <= 1'b0;
    // the start reaches the array through its boundary register
    @(negedge clk);
    if (arr_invalid || arr_overflow) $fatal(1, "flags not cleared at command start");
  endtask

  localparam int unsigned DrainCycles = 40;
  localparam int unsigned ResetCycles = 3;

  // Reset in mid-traffic. Nothing may leave the array while reset is asserted or while its
  // reset stage still holds it, and the next command starts in the first cycle after that.
  task automatic array_reset();
    rst_n = 1'b0;
    arr_kill <= 1'b0;
    spmv_valid <= '0;
    grp_valid <= 1'b0;
    bjob_valid <= '0;
    acc_req_ready <= '0;
    for (int unsigned step = 0; step < ResetCycles + UnitResetStages; step++) begin
      if (step == ResetCycles) rst_n = 1'b1;
      @(negedge clk);
      checked++;
      if (spmv_ready != '0 || spmv_res_valid != '0 || acc_req_valid != '0 ||
          acc_res_valid != '0) begin
        errors++;
        $display("OUTPUT in reset: spmv ready %b res %b, acc req %b res %b", spmv_ready,
                 spmv_res_valid, acc_req_valid, acc_res_valid);
      end
    end
  endtask

  task automatic array_start_now(input irz_opcode_e opcode, input irz_dtype_e dtype);
    arr_cmd.desc.opcode <= opcode;
    arr_cmd.desc.dtype <= dtype;
    arr_start <= 1'b1;
    @(negedge clk);
    arr_start <= 1'b0;
  endtask

  // after a kill has drained, the array stays silent and reports idle
  task automatic array_quiet_after_kill();
    spmv_valid <= '0;
    grp_valid <= 1'b0;
    bjob_valid <= '0;
    repeat (DrainCycles) begin
      @(negedge clk);
      if (spmv_res_valid != '0 || acc_res_valid != '0 || acc_req_valid != '0) begin
        $fatal(1, "array output after the kill drained");
      end
    end
    checked++;
    if (!arr_idle) begin
      errors++;
      $display("IDLE array not idle %0d cycles after the kill", DrainCycles);
    end
  endtask

  function automatic logic [AccBlockW-1:0] keep_mask(input irz_dtype_e dtype, input int elems);
    int unsigned width;
    width = ((dtype == TypeFp64) ? 64 : 32) * elems;
    return (width == AccBlockW) ? '1 : ((AccBlockW'(1) << width) - 1);
  endfunction

  // A kill or reset at cycle `at` of the stream ends the run early. After a kill every product
  // already accepted must still return, bit-exact and within DrainCycles, and nothing else.
  task automatic run_array_spmv(input irz_dtype_e dtype, input string disturb = "",
                                input int unsigned at = 0, input bit started = 1'b0);
    logic [RawVecW-1:0] sched_sum[NumUnits][ArraySched];
    bit sched_due[NumUnits][ArraySched];
    int queue[NumUnits][$];
    int expect_idx[NumUnits][$];
    int pend[NumUnits];
    logic [AccBlockW-1:0] last_result[int];
    bit returned[int];
    logic [AccBlockW-1:0] keep;
    logic [1:0] want_sticky;
    int unsigned sum_delay;
    int idx;
    int remaining;
    int unsigned loop_cycles;
    bit stopping;
    longint unsigned stop_cycle;

    keep = keep_mask(dtype, 4);
    sum_delay = (dtype == TypeFp64) ? Fp64MulStages : Fp32MulStages;
    want_sticky = '0;
    foreach (block_vecs[i]) begin
      queue[block_vecs[i].chain%NumUnits].push_back(i);
      want_sticky |= block_vecs[i].flags;
    end
    foreach (pend[u]) pend[u] = -1;
    foreach (sched_due[u, s]) sched_due[u][s] = 1'b0;
    remaining = block_vecs.size();
    loop_cycles = 0;
    stopping = 1'b0;
    stop_cycle = 0;
    if (!started) array_start(OpSpmv, dtype);

    while (remaining != 0) begin
      @(negedge clk);
      loop_cycles++;

      // disturbance
      if (disturb == "reset" && loop_cycles == at) begin
        array_reset();
        return;
      end
      // the sources see the kill through their own boundary registers, so they withdraw their
      // offers in the cycle after it is raised, together with the array
      if (arr_kill) begin
        if (spmv_ready != '0) $fatal(1, "spmv product accepted during the kill");
        arr_kill <= 1'b0;
        stopping = 1'b1;
      end
      if (disturb == "kill" && loop_cycles == at) begin
        arr_kill <= 1'b1;
        stop_cycle = cycle;
      end

      for (int u = 0; u < NumUnits; u++) begin
        // results
        if (spmv_res_valid[u]) begin
          if (expect_idx[u].size() == 0) $fatal(1, "spmv result without product");
          if (stopping && cycle > stop_cycle + DrainCycles) begin
            $fatal(1, "spmv result %0d cycles after the kill", cycle - stop_cycle);
          end
          idx = expect_idx[u].pop_front();
          checked++;
          remaining--;
          if ((AccBlockW'(spmv_res[u].sum) & keep) !== block_vecs[idx].sum_out ||
              spmv_res[u].ctx !== CtxW'(unsigned'(idx))) begin
            errors++;
            if (errors < 10) begin
              $display("MISMATCH array spmv unit %0d product %0d\n got  %h\n want %h", u, idx,
                       spmv_res[u].sum, block_vecs[idx].sum_out);
            end
          end
          last_result[block_vecs[idx].chain] = AccBlockW'(spmv_res[u].sum) & keep;
          returned[block_vecs[idx].chain] = 1'b1;
        end

        // handshake at the last edge
        if (spmv_hs[u]) begin
          idx = pend[u];
          sched_sum[u][(cycle-1+sum_delay)%ArraySched] = RawVecW'(block_vecs[idx].cont ?
              last_result[block_vecs[idx].chain] : block_vecs[idx].sum_in);
          sched_due[u][(cycle-1+sum_delay)%ArraySched] = 1'b1;
          expect_idx[u].push_back(idx);
          pend[u] = -1;
        end

        spmv_sum[u] <= sched_due[u][cycle%ArraySched] ? sched_sum[u][cycle%ArraySched] :
            {8{$urandom}};
        sched_due[u][cycle%ArraySched] = 1'b0;

        // next product
        if (pend[u] < 0 && queue[u].size() != 0 && ($urandom % 100) >= gap_percent) begin
          idx = queue[u][0];
          if (!block_vecs[idx].cont || returned[block_vecs[idx].chain]) begin
            void'(queue[u].pop_front());
            returned[block_vecs[idx].chain] = 1'b0;
            pend[u] = idx;
            spmv_prod[u].a <= block_vecs[idx].a;
            spmv_prod[u].x <= RawVecW'(block_vecs[idx].b);
            spmv_prod[u].kmask <= block_vecs[idx].kmask;
            spmv_prod[u].rmask <= block_vecs[idx].rmask;
            spmv_prod[u].ctx <= CtxW'(unsigned'(idx));
          end
        end

        // the product offered at the kill is withdrawn with the rest of the stream
        if (stopping) begin
          queue[u].delete();
          pend[u] = -1;
        end
        spmv_valid[u] <= (pend[u] >= 0);
      end

      if (stopping) begin
        remaining = 0;
        for (int u = 0; u < NumUnits; u++) remaining += expect_idx[u].size();
      end
    end

    if (stopping) begin
      array_quiet_after_kill();
      return;
    end

    repeat (4) @(negedge clk);
    checked++;
    if ({arr_overflow, arr_invalid} !== want_sticky) begin
      errors++;
      $display("STICKY array flags got %b want %b", {arr_overflow, arr_invalid}, want_sticky);
    end
    if (!arr_idle) $fatal(1, "array not idle at the end");
  endtask

  typedef struct {
    logic group_buf;
    logic [3:0] slot;
    logic [4:0] row;
    logic [3:0] rmask;
    logic last;
    logic [RawBlockW-1:0] a;
  } grp_vec_t;

  task automatic run_array_spgemm(input irz_dtype_e dtype, input string path,
                                  input string disturb = "", input int unsigned at = 0,
                                  input bit started = 1'b0);
    grp_vec_t grps[$];
    irz_bjob_t jobs[NumUnits][$];
    logic [AccBlockW-1:0] final_c[int];
    logic [AccBlockW-1:0] store[int];
    int inflight[int];
    logic [AccBlockW-1:0] sched_sum[NumUnits][ArraySched];
    bit sched_due[NumUnits][ArraySched];
    bit grp_pend;
    bit job_pend[NumUnits];
    logic [AccBlockW-1:0] keep;
    logic [1:0] want_sticky;
    int unsigned sum_delay;
    int fd;
    int n;
    string kind;
    int key;
    int quiet;
    int jobs_left;
    int unsigned loop_cycles;
    bit stopping;
    longint unsigned stop_cycle;

    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(fd, "%s", kind) == 1) begin
      if (kind == "grp") begin
        grp_vec_t g;
        g.a = '0;
        n = $fscanf(fd, "%d %d %d %h %d %h\n", g.group_buf, g.slot, g.row, g.rmask, g.last, g.a);
        grps.push_back(g);
      end else if (kind == "job") begin
        irz_bjob_t j;
        int unit;
        int col;
        int group_buf;
        int group_done;
        logic [3:0] kmask;
        logic [3:0] cmask;
        logic [GroupSlots-1:0] members;
        logic [RawBlockW-1:0] b;
        b = '0;
        n = $fscanf(fd, "%d %d %h %h %d %h %d %h\n", unit, group_buf, kmask, cmask, col, members,
                    group_done, b);
        j = '0;
        j.group_buf = group_buf[0];
        j.kmask = kmask;
        j.cmask = cmask;
        j.col = BlkColTagW'(col);
        j.members = members;
        // units that share a model unit end each group once, after the last of them
        j.group_done = group_done[0] && (unit + NumUnits >= FileUnits);
        j.b = b;
        jobs[unit%NumUnits].push_back(j);
      end else if (kind == "fin") begin
        int row;
        int col;
        logic [AccBlockW-1:0] v;
        v = '0;
        n = $fscanf(fd, "%d %d %h\n", row, col, v);
        final_c[{row[4:0], col[10:0]}] = v;
      end else if (kind == "flags") begin
        n = $fscanf(fd, "%d\n", want_sticky);
      end
    end
    $fclose(fd);
    $display("loaded %0d group slots and %0d final blocks from %s", grps.size(), final_c.size(),
             path);

    keep = keep_mask(dtype, 16);
    sum_delay = (dtype == TypeFp64) ? Fp64MulStages : Fp32MulStages;
    foreach (sched_due[u, s]) sched_due[u][s] = 1'b0;
    grp_pend = 1'b0;
    foreach (job_pend[u]) job_pend[u] = 1'b0;
    quiet = 0;
    loop_cycles = 0;
    stopping = 1'b0;
    stop_cycle = 0;
    if (!started) array_start(OpSpgemm, dtype);

    while (quiet < 40) begin
      @(negedge clk);
      loop_cycles++;

      // disturbance
      if (disturb == "reset" && loop_cycles == at) begin
        array_reset();
        return;
      end
      // the sources withdraw their offers a cycle after the kill is raised, as the array does
      if (arr_kill) begin
        if (acc_req_valid != '0 || grp_ready) $fatal(1, "array took work during the kill");
        arr_kill <= 1'b0;
        stopping = 1'b1;
        grps.delete();
        grp_pend = 1'b0;
        foreach (jobs[u]) jobs[u].delete();
        foreach (job_pend[u]) job_pend[u] = 1'b0;
      end
      if (disturb == "kill" && loop_cycles == at) begin
        arr_kill <= 1'b1;
        stop_cycle = cycle;
      end
      if (stopping && acc_res_valid != '0 && cycle > stop_cycle + DrainCycles) begin
        $fatal(1, "accumulator result %0d cycles after the kill", cycle - stop_cycle);
      end

      // group loads
      if (grp_hs && !stopping) begin
        void'(grps.pop_front());
        grp_pend = 1'b0;
      end
      if (!grp_pend && grps.size() != 0 && ($urandom % 100) >= gap_percent) begin
        grp_load.group_buf <= grps[0].group_buf;
        grp_load.slot <= grps[0].slot;
        grp_load.row <= grps[0].row;
        grp_load.rmask <= grps[0].rmask;
        grp_load.last <= grps[0].last;
        grp_load.a <= grps[0].a;
        grp_pend = 1'b1;
      end
      grp_valid <= grp_pend;

      for (int u = 0; u < NumUnits; u++) begin
        // jobs
        if (bjob_hs[u] && !stopping) begin
          void'(jobs[u].pop_front());
          job_pend[u] = 1'b0;
        end
        if (!job_pend[u] && jobs[u].size() != 0 && ($urandom % 100) >= gap_percent) begin
          bjob[u] <= jobs[u][0];
          job_pend[u] = 1'b1;
        end
        bjob_valid[u] <= job_pend[u];

        // accumulator model with a hazard stall on blocks in flight
        if (acc_res_valid[u]) begin
          key = int'(acc_res[u].tag);
          store[key] = acc_res[u].sum & keep;
          inflight[key]--;
          checked++;
        end
        if (acc_hs[u]) begin
          key = int'(acc_hs_tag[u]);
          sched_sum[u][(cycle-1+sum_delay)%ArraySched] = store.exists(key) ? store[key] : '0;
          sched_due[u][(cycle-1+sum_delay)%ArraySched] = 1'b1;
          inflight[key] = inflight.exists(key) ? inflight[key] + 1 : 1;
        end
        acc_sum[u] <= sched_due[u][cycle%ArraySched] ? sched_sum[u][cycle%ArraySched] :
            {32{$urandom}};
        sched_due[u][cycle%ArraySched] = 1'b0;
        if ($test$plusargs("trace")) begin
          $display("%0d u%0d req v%b r%b tag %h hs %b res %b", cycle, u, acc_req_valid[u],
                   acc_req_ready[u], acc_req_tag[u], acc_hs[u], acc_res_valid[u]);
        end
        key = int'(acc_req_tag[u]);
        acc_req_ready[u] <= acc_req_valid[u] && !(inflight.exists(key) && inflight[key] != 0) &&
            (($urandom % 100) >= gap_percent);
      end

      jobs_left = 0;
      for (int u = 0; u < NumUnits; u++) jobs_left += jobs[u].size();
      if (grps.size() == 0 && arr_idle && acc_res_valid == '0 && jobs_left == 0) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end

    if (stopping) begin
      array_quiet_after_kill();
      return;
    end

    foreach (final_c[k]) begin
      checked++;
      if (!store.exists(k) || store[k] !== final_c[k]) begin
        errors++;
        if (errors < 10) begin
          $display("MISMATCH spgemm C row %0d col %0d\n got  %h\n want %h", k >> 11, k & 'h7ff,
                   store.exists(k) ? store[k] : 'x, final_c[k]);
        end
      end
    end
    if (store.size() != final_c.size()) begin
      errors++;
      $display("spgemm touched %0d blocks, model %0d", store.size(), final_c.size());
    end
    checked++;
    if ({arr_overflow, arr_invalid} !== want_sticky) begin
      errors++;
      $display("STICKY array flags got %b want %b", {arr_overflow, arr_invalid}, want_sticky);
    end
  endtask
