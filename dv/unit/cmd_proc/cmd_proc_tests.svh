// host traffic

task automatic traffic(input int q, input int n, input int err_pct, input int run_max,
                       input int gap_max = 40);
  traffic_active++;
  for (int i = 0; i < n && !traffic_stop; i++) begin
    post_when_room(q, make_desc(q, rand_plan(err_pct, run_max)));
    host.idle($urandom_range(0, gap_max));
  end
  traffic_active--;
endtask

task automatic stop_host();
  traffic_stop   = 1;
  consumer_run   = 0;
  resume_on_halt = 0;
  resume_list.delete();
  while (traffic_active > 0 || host.busy || consumer_busy || resumer_busy) @(negedge clk);
  host.idle(2);
  traffic_stop = 0;
endtask

task automatic quiesce_ring(input int q);
  while (recorded[q] != committed[q] || acked[q] != issued[q] || consumed[q] != acked[q] ||
           consumer_busy)
    @(negedge clk);
endtask

task automatic wait_records(input int q, input int n, input int limit = 50000);
  int waited;
  waited = 0;
  while (recorded[q] < n) begin
    @(negedge clk);
    waited++;
    if (waited > limit) $fatal(1, "queue %0d has %0d records, waiting for %0d", q, recorded[q], n);
  end
endtask

task automatic wait_starts(input int n, input int limit = 50000);
  int waited;
  waited = 0;
  while (starts < n) begin
    @(negedge clk);
    waited++;
    if (waited > limit) $fatal(1, "%0d starts, waiting for %0d", starts, n);
  end
endtask

function automatic int starts_of(int q);
  int n;
  n = 0;
  foreach (start_log[i]) if (start_log[i] == q) n++;
  return n;
endfunction

// register reset values and the first access after reset

task automatic check_reset_values();
  host.expect_reg(16'h0000, IrzIdValue);
  host.expect_reg(16'h0004, 32'h0424_0810);
  host.expect_reg(16'h0008, 32'h0);
  host.expect_reg(16'h0010, 32'h0);
  host.expect_reg(16'h0014, 32'h0);
  host.expect_reg(16'h0020, 32'h0);
  host.expect_reg(16'h0024, 32'h0);
  host.expect_reg(16'h0028, 32'h0);
  host.expect_reg(16'h002C, 32'h0);
  for (int q = 0; q < NumQ; q++) begin
    host.expect_reg(qaddr(q, 'h00), 32'h0);
    host.expect_reg(qaddr(q, 'h04), 32'h1);
    host.expect_reg(qaddr(q, 'h08), 32'h0);
    host.expect_reg(qaddr(q, 'h0C), 32'h0);
    host.expect_reg(qaddr(q, 'h10), 32'h0);
    host.expect_reg(qaddr(q, 'h14), 32'h0);
    host.expect_reg(qaddr(q, 'h18), 32'h0);
    host.expect_reg(qaddr(q, 'h1C), 32'h0);
    host.expect_reg(qaddr(q, 'h20), 32'h0);
    host.expect_reg(qaddr(q, 'h24), 32'h0);
    host.expect_reg(qaddr(q, 'h28), 32'h0);
    host.expect_reg(qaddr(q, 'h2C), 32'h0);
    host.expect_reg(qaddr(q, 'h30), 32'h0);
    host.expect_reg(qaddr(q, 'h34), 32'h0);
    host.expect_reg(qaddr(q, 'h80 + 4 * $urandom_range(31)), 32'h0);
  end
endtask

task automatic test_reset_values();
  check_reset_values();
  for (int q = 0; q < NumQ; q++) begin
    host.wr(qaddr(q, 'h04), 32'($urandom_range(1, 15)));
    host.wr(qaddr(q, 'h20), 32'hFFFF_FFE0);
    host.wr(qaddr(q, 'h28), 32'd100);
    host.wr(qaddr(q, 'h80), $urandom);
  end
  host.wr(16'h0014, 32'h1_FFFF);
  host.expect_reg(qaddr(3, 'h34), 32'h1);
  do_reset(3, 1);
  check_reset_values();
  do_reset(1, 1);
  check_reset_values();
  do_reset(2, 1, int'(UnitResetStages));
  check_reset_values();
endtask

// every pslverr case

task automatic test_apb_errors();
  logic [15:0] unmapped[] = '{
      16'h000C,
      16'h0018,
      16'h001C,
      16'h0030,
      16'h00FC,
      16'h0100,
      16'h0800,
      16'h0FFC,
      16'h1038,
      16'h107C,
      16'h1F3C,
      16'h2000,
      16'h8000,
      16'hFFFC
  };
  logic [15:0] misaligned_addr[] = '{16'h0001, 16'h0002, 16'h0013, 16'h1001, 16'h1082, 16'h10FF};
  logic [15:0] read_only[] = '{16'h0000, 16'h0004, 16'h0008, 16'h0020, 16'h0024, 16'h0028};
  int q_read_only[] = '{'h08, 'h14, 'h18, 'h1C, 'h2C, 'h34};
  logic [3:0] bad_strobes[] = '{4'h0, 4'h1, 4'h7, 4'hE, 4'h8};
  logic [31:0] data;
  irz_desc_t d;
  bit ok;

  // address, alignment, strobes, read-only
  foreach (unmapped[i]) begin
    host.rd(unmapped[i], data, 1);
    host.wr(unmapped[i], $urandom, 1);
  end
  foreach (misaligned_addr[i]) begin
    host.rd(misaligned_addr[i], data, 1);
    host.wr(misaligned_addr[i], $urandom, 1);
  end
  foreach (read_only[i]) host.wr(read_only[i], $urandom, 1);
  for (int q = 0; q < NumQ; q += 5)
    foreach (q_read_only[i]) host.wr(qaddr(q, q_read_only[i]), $urandom, 1);
  foreach (bad_strobes[i]) begin
    host.wr_strb(16'h0014, 32'h1_FFFF, bad_strobes[i]);
    host.wr_strb(qaddr(1, 'h04), 32'h7, bad_strobes[i]);
    host.wr_strb(qaddr(1, 'h84), 32'h7, bad_strobes[i]);
    host.wr_strb(qaddr(1, 'h0C), 32'h1, bad_strobes[i]);
  end
  check_reset_values();

  // write-only registers read as zero
  host.rd(16'h002C, data);
  if (data != 0) $fatal(1, "ERR_CLEAR read %h", data);
  host.rd(qaddr(2, 'h0C), data);
  host.rd(qaddr(2, 'h10), data);
  host.rd(qaddr(2, 'hFC), data);
  if (data != 0) $fatal(1, "window read %h", data);

  // weight of zero
  host.wr(qaddr(4, 'h04), 32'h9);
  host.wr(qaddr(4, 'h04), 32'h0, 1);
  host.wr(qaddr(4, 'h04), 32'h10, 1);
  host.expect_reg(qaddr(4, 'h04), 32'h9);
  host.wr(qaddr(4, 'h04), 32'hFFFF_FFF5);
  host.expect_reg(qaddr(4, 'h04), 32'h5);

  // completion ring size and read index
  host.wr(qaddr(6, 'h28), 32'd65537, 1);
  host.wr(qaddr(6, 'h28), 32'hFFFF_FFFF, 1);
  host.wr(qaddr(6, 'h28), 32'h8001_0000, 1);
  host.expect_reg(qaddr(6, 'h28), 32'h0);
  host.wr(qaddr(6, 'h30), 32'h0, 1);
  host.wr(qaddr(6, 'h28), 32'd65536);
  host.expect_reg(qaddr(6, 'h28), 32'd65536);
  host.wr(qaddr(6, 'h30), 32'd65535);
  host.expect_reg(qaddr(6, 'h30), 32'd65535);
  host.wr(qaddr(6, 'h30), 32'd65536, 1);
  host.wr(qaddr(6, 'h28), 32'd10);
  host.expect_reg(qaddr(6, 'h30), 32'h0);
  host.wr(qaddr(6, 'h30), 32'd10, 1);
  host.wr(qaddr(6, 'h30), 32'd9);
  host.wr(qaddr(6, 'h20), 32'h1234_567F);
  host.expect_reg(qaddr(6, 'h20), 32'h1234_5660);
  host.expect_reg(qaddr(6, 'h30), 32'h0);

  // completion ring registers locked while enabled
  setup_queue(1, 16, 1, 1);
  consumer_on[1] = 1;
  consumer_run   = 1;
  host.wr(qaddr(1, 'h20), 32'h0, 1);
  host.wr(qaddr(1, 'h24), 32'h0, 1);
  host.wr(qaddr(1, 'h28), 32'h4, 1);
  host.expect_reg(qaddr(1, 'h28), 32'd16);

  // locked while a command of a disabled queue runs, and while its record is outstanding
  b_lat_min = 150;
  b_lat_max = 160;
  ready_pct = 100;
  post_ok(1, make_desc(1, quiet_plan(300)));
  wait_starts(1);
  host.wr(qaddr(1, 'h00), 32'h0);
  host.expect_reg(qaddr(1, 'h08), 32'h0010_0000, 32'h001F_0003);
  host.wr(qaddr(1, 'h28), 32'h4, 1);
  while (issued[1] == 0) @(negedge clk);
  if (acked[1] != 0) $fatal(1, "b response came too early for this check");
  host.wr(qaddr(1, 'h24), 32'h1, 1);
  quiesce_ring(1);
  host.wr(qaddr(1, 'h24), 32'h0);
  host.expect_reg(qaddr(1, 'h2C), 32'h0);
  host.expect_reg(qaddr(1, 'h30), 32'h0);
  b_lat_min = 1;
  b_lat_max = 20;

  // locked while halted
  d = make_desc(1, quiet_plan(5));
  d.dtype = 4'hA;
  setup_queue(1, 16, 1, 1);
  post_ok(1, d);
  wait_state(1, 2);
  host.wr(qaddr(1, 'h00), 32'h0);
  quiesce_ring(1);
  wait_state(1, 2);
  host.wr(qaddr(1, 'h28), 32'h4, 1);
  host.wr(qaddr(1, 'h0C), 32'h2);
  wait_state(1, 0);
  host.wr(qaddr(1, 'h28), 32'h4);
  cpl_size[1] = 4;
  exp_slot[1] = 0;
  exp_phase[1] = 1;
  cons_slot[1] = 0;
  cons_phase[1] = 1;
  issued[1] = 0;
  acked[1] = 0;
  consumed[1] = 0;

  // doorbell with an incomplete word mask
  host.wr(qaddr(1, 'h80), 32'h1);
  host.wr(qaddr(1, 'h88), 32'h1);
  host.expect_reg(qaddr(1, 'h34), 32'h5);
  host.wr(qaddr(1, 'h10), 32'h0, 1);
  host.expect_reg(qaddr(1, 'h34), 32'h0);
  host.expect_reg(qaddr(1, 'h1C), 32'(committed[1]));

  // locked and doorbells refused while aborting, held by a ring of 2
  setup_queue(5, 2, 1, 0);
  post_ok(5, make_desc(5, quiet_plan(5)));
  post_ok(5, make_desc(5, quiet_plan(5)));
  abort_queue(5);
  wait_records(5, 1);
  host.idle(100);
  host.expect_reg(qaddr(5, 'h08), 32'h0001_0003, 32'h001F_0003);
  post(5, make_desc(5, quiet_plan(5)), 1, ok);
  host.wr(qaddr(5, 'h28), 32'h8, 1);
  consumer_on[5] = 1;
  wait_state(5, 0);
  wait_all_done();
  check_irq_err_regs();
endtask

// weighted round robin against a model of the rule

int wrr_last = 15;
int wrr_count = 16;

function automatic int wrr_pick(bit eligible[NumQ], int weight[NumQ]);
  if (eligible[wrr_last] && wrr_count < weight[wrr_last]) begin
    wrr_count++;
    return wrr_last;
  end
  for (int i = 1; i <= NumQ; i++) begin
    int j;
    j = (wrr_last + i) % NumQ;
    if (eligible[j]) begin
      wrr_last  = j;
      wrr_count = 1;
      return j;
    end
  end
  return -1;
endfunction

task automatic wrr_phase(input int first, input bit set_weights);
  int weight[NumQ];
  int pending[NumQ];
  bit eligible[NumQ];
  int expected[$];
  int base;
  int pick;
  logic [31:0] data;
  for (int q = 0; q < NumQ; q++) begin
    host.wr(qaddr(q, 'h00), 32'h0);
    host.rd(qaddr(q, 'h04), data);
    weight[q] = int'(data[3:0]);
    if (set_weights) begin
      weight[q] = $urandom_range(1, 15);
      if ($urandom_range(3) == 0) weight[q] = 1;
      host.wr(qaddr(q, 'h04), weight[q]);
    end
  end
  for (int q = 0; q < NumQ; q++) begin
    for (int i = 0; i < 8; i++) begin
      post_ok(q, make_desc(q, quiet_plan((q == first && i == 0) ? 600 : $urandom_range(3, 30))));
    end
    pending[q] = 8;
  end
  base = start_log.size();
  host.wr(qaddr(first, 'h00), 32'h1);
  wait_starts(base + 1);
  for (int q = 0; q < NumQ; q++) begin
    eligible[q] = (q == first);
    if (q != first) host.wr(qaddr(q, 'h00), 32'h1);
  end
  if (stub_state == StubIdle) $fatal(1, "the first command ended before every queue was enabled");
  pick = wrr_pick(eligible, weight);
  expected.push_back(pick);
  pending[pick]--;
  forever begin
    bit any;
    any = 0;
    for (int q = 0; q < NumQ; q++) begin
      eligible[q] = (pending[q] > 0);
      any |= eligible[q];
    end
    if (!any) break;
    pick = wrr_pick(eligible, weight);
    expected.push_back(pick);
    pending[pick]--;
  end
  wait_all_done();
  if (start_log.size() != base + expected.size())
    $fatal(1, "%0d starts, expected %0d", start_log.size() - base, expected.size());
  foreach (expected[i]) begin
    if (start_log[base+i] != expected[i])
      $fatal(
          1, "dispatch %0d went to queue %0d, expected queue %0d", i, start_log[base+i], expected[i]
      );
  end
endtask

task automatic test_wrr();
  ready_pct = 100;
  b_lat_max = 8;
  for (int q = 0; q < NumQ; q++) begin
    setup_queue(q, 64, 1, 0);
    consumer_on[q] = 1;
  end
  consumer_run = 1;
  wrr_phase(0, 1);
  wrr_phase($urandom_range(1, 15), 1);
  wrr_phase($urandom_range(0, 15), 0);
endtask

// full ring and the drop flag

task automatic test_full_ring();
  irz_desc_t d;
  setup_queue(0, 64, 1, 0);
  consumer_on[0] = 1;
  consumer_run   = 1;
  for (int i = 0; i < 8; i++) post_ok(0, make_desc(0, quiet_plan(i == 0 ? 500 : 20)));
  host.expect_reg(qaddr(0, 'h08), 32'h0008_0000);
  host.expect_reg(qaddr(0, 'h18), 32'h8);
  host.expect_reg(qaddr(0, 'h14), 32'h0);
  d = make_desc(0, quiet_plan(10));
  host.wr(qaddr(0, 'h80), d[31:0], 1);
  host.expect_reg(qaddr(0, 'h08), 32'h0008_0100);
  host.expect_reg(qaddr(0, 'h34), 32'h0);
  for (int w = 1; w < 32; w++) host.wr(qaddr(0, 'h80 + 4 * w), d[32*w+:32], 1);
  host.wr(qaddr(0, 'h10), 32'h0, 1);
  host.expect_reg(qaddr(0, 'h08), 32'h0008_0000);
  host.expect_reg(qaddr(0, 'h1C), 32'd8);

  // free one slot and keep the rest
  host.wr(qaddr(0, 'h00), 32'h1);
  wait_starts(1);
  host.wr(qaddr(0, 'h00), 32'h0);
  host.expect_reg(qaddr(0, 'h08), 32'h0017_0000);
  host.expect_reg(qaddr(0, 'h14), 32'h1);
  host.wr(qaddr(0, 'h10), 32'h0, 1);
  host.expect_reg(qaddr(0, 'h1C), 32'd8);
  host.idle(700);
  if (starts != 1) $fatal(1, "a refused doorbell started a command");
  post_ok(0, d);
  host.expect_reg(qaddr(0, 'h08), 32'h0008_0000, 32'h000F_0003);
  host.wr(qaddr(0, 'h00), 32'h1);
  wait_all_done();
  if (starts != 9 || recorded[0] != 9) $fatal(1, "%0d starts and %0d records", starts, recorded[0]);
endtask

// retried doorbells never commit stale or mixed words

task automatic test_retry_doorbell();
  irz_desc_t d;
  irz_desc_t d2;
  irz_desc_t d3;
  setup_queue(0, 64, 1, 0);
  consumer_on[0] = 1;
  consumer_run   = 1;
  for (int i = 0; i < 8; i++) post_ok(0, make_desc(0, quiet_plan(i < 3 ? 500 : 20)));

  // half written while full, then the second half lands in a freed slot
  d = make_desc(0, quiet_plan(10));
  for (int w = 0; w < 16; w++) host.wr(qaddr(0, 'h80 + 4 * w), d[32*w+:32], 1);
  host.expect_reg(qaddr(0, 'h08), 32'h0008_0100);
  host.wr(qaddr(0, 'h00), 32'h1);
  wait_starts(1);
  host.wr(qaddr(0, 'h00), 32'h0);
  for (int w = 16; w < 32; w++) host.wr(qaddr(0, 'h80 + 4 * w), d[32*w+:32]);
  host.expect_reg(qaddr(0, 'h34), 32'hFFFF_0000);
  host.expect_reg(qaddr(0, 'h08), 32'h0017_0100);
  host.wr(qaddr(0, 'h10), 32'h0, 1);
  host.expect_reg(qaddr(0, 'h08), 32'h0017_0000);
  host.expect_reg(qaddr(0, 'h34), 32'h0);
  host.wr(qaddr(0, 'h10), 32'h0, 1);
  host.expect_reg(qaddr(0, 'h1C), 32'd8);

  // fill again, then every word of the next one is dropped
  post_ok(0, d);
  d2 = make_desc(0, quiet_plan(10));
  for (int w = 0; w < 32; w++) host.wr(qaddr(0, 'h80 + 4 * w), d2[32*w+:32], 1);
  host.wr(qaddr(0, 'h00), 32'h1);
  wait_starts(2);
  host.wr(qaddr(0, 'h00), 32'h0);
  host.expect_reg(qaddr(0, 'h08), 32'h0007_0100, 32'h000F_0103);
  host.wr(qaddr(0, 'h10), 32'h0, 1);
  host.wr(qaddr(0, 'h10), 32'h0, 1);
  host.expect_reg(qaddr(0, 'h1C), 32'd9);
  host.expect_reg(qaddr(0, 'h34), 32'h0);
  host.idle(600);
  if (starts != 2) $fatal(1, "a refused doorbell started a command");

  // a complete rewrite after a dropped word is still refused
  post_ok(0, d2);
  d3 = make_desc(0, quiet_plan(10));
  host.wr(qaddr(0, 'h80 + 4 * 7), d3[32*7+:32], 1);
  host.wr(qaddr(0, 'h00), 32'h1);
  wait_starts(3);
  host.wr(qaddr(0, 'h00), 32'h0);
  for (int w = 0; w < 32; w++) host.wr(qaddr(0, 'h80 + 4 * w), d3[32*w+:32]);
  host.expect_reg(qaddr(0, 'h34), 32'hFFFF_FFFF);
  host.expect_reg(qaddr(0, 'h08), 32'h0000_0100, 32'h0000_0103);
  host.wr(qaddr(0, 'h10), 32'h0, 1);
  host.expect_reg(qaddr(0, 'h1C), 32'd10);
  post_ok(0, d3);
  host.wr(qaddr(0, 'h00), 32'h1);
  wait_all_done();
  if (starts != 11 || recorded[0] != 11)
    $fatal(1, "%0d starts and %0d records", starts, recorded[0]);
endtask

// completion ring flow control with reservations

task automatic test_cpl_flow();
  logic [31:0] data;
  b_lat_min = 20;
  b_lat_max = 90;
  setup_queue(0, 8, 1, 1);
  setup_queue(1, 16, 2, 1);
  consumer_on[0] = 0;
  consumer_on[1] = 1;
  consumer_run   = 1;
  fork
    traffic(1, 40, 0, 30);
  join_none
  for (int i = 0; i < 15; i++) post_when_room(0, make_desc(0, quiet_plan($urandom_range(2, 30))));
  host.idle(2500);
  if (issued[0] != 7) $fatal(1, "%0d records in a ring of 8 that is never read", issued[0]);
  host.expect_reg(qaddr(0, 'h08), 32'h0008_0001, 32'h001F_0003);
  host.expect_reg(qaddr(0, 'h2C), 32'd7);

  // an abort waits for room as well
  abort_queue(0);
  host.idle(600);
  host.expect_reg(qaddr(0, 'h08), 32'h0008_0003, 32'h001F_0003);
  if (issued[0] != 7) $fatal(1, "an abort overwrote an unread record");
  consumer_on[0] = 1;
  wait_state(0, 1);
  wait_all_done();
  if (recorded[0] != 15) $fatal(1, "queue 0 has %0d records", recorded[0]);
  for (int i = 0; i < 20; i++) post_when_room(0, make_desc(0, quiet_plan($urandom_range(2, 30))));
  wait_all_done();
  host.rd(qaddr(0, 'h2C), data);
  if (int'(data) != acked[0] % 8) $fatal(1, "Q_CPL_WRITE %0d after %0d records", data, acked[0]);
endtask

// aborts

task automatic test_abort_running();
  for (int q = 0; q < 4; q++) begin
    setup_queue(q, 16, $urandom_range(1, 4), 1);
    consumer_on[q] = 1;
  end
  consumer_run = 1;
  host.wr(qaddr(0, 'h00), 32'h0);
  post_ok(0, make_desc(0, quiet_plan(900)));
  for (int i = 0; i < 4; i++) post_ok(0, make_desc(0, quiet_plan(20)));
  fork
    traffic(1, 20, 0, 40, 10);
    traffic(2, 20, 0, 40, 10);
    traffic(3, 20, 0, 40, 10);
  join_none
  host.wr(qaddr(0, 'h00), 32'h1);
  while (!(stub_state == StubRun && stub_cmd.queue == 0)) @(negedge clk);
  $display("cycle %0d: queue 0 seq %0d running, plan %0d cycles", cycle, stub_cmd.seq, plan_of(
           stub_desc).run_cycles);
  host.idle(50);
  abort_queue(0);
  $display("cycle %0d: queue 0 aborted", cycle);
  wait_state(0, 1);
  wait_records(0, 5);
  for (int s = 0; s < 5; s++) begin
    if (rec_status[key(0, s)] != StatusAborted)
      $fatal(1, "queue 0 seq %0d not aborted: %0d", s, rec_status[key(0, s)]);
  end
  for (int i = 0; i < 3; i++) post_ok(0, make_desc(0, quiet_plan(20)));
  while (traffic_active > 0) @(negedge clk);
  wait_all_done();
  for (int s = 5; s < 8; s++) begin
    if (rec_status[key(0, s)] != StatusOk && rec_status[key(0, s)] != StatusOverflow)
      $fatal(1, "queue 0 seq %0d did not run after the abort", s);
  end
  // abort of an empty queue
  abort_queue(2);
  wait_state(2, 1);
  check_irq_err_regs();
endtask

task automatic test_abort_pending();
  irz_desc_t d;
  for (int q = 0; q < 5; q++) begin
    setup_queue(q, 16, 2, q < 2);
    consumer_on[q] = 1;
  end
  consumer_run = 1;
  for (int i = 0; i < 5; i++) post_ok(2, make_desc(2, quiet_plan(20)));
  fork
    traffic(0, 15, 0, 40, 10);
    traffic(1, 15, 0, 40, 10);
  join_none
  host.idle(200);
  abort_queue(2);
  wait_state(2, 0);
  wait_records(2, 5);
  if (starts_of(2) != 0) $fatal(1, "an aborted descriptor of a disabled queue ran");

  // abort of a halted queue clears the halt
  d   = make_desc(3, quiet_plan(5));
  d.m = 0;
  host.wr(qaddr(3, 'h00), 32'h1);
  post_ok(3, d);
  wait_state(3, 2);
  post_ok(3, make_desc(3, quiet_plan(5)));
  post_ok(3, make_desc(3, quiet_plan(5)));
  host.idle(200);
  abort_queue(3);
  wait_state(3, 1);
  wait_records(3, 3);

  // abort and resume together on a halted queue: the abort wins
  d = make_desc(4, quiet_plan(5));
  d.opcode = 8'h9;
  host.wr(qaddr(4, 'h00), 32'h1);
  post_ok(4, d);
  wait_state(4, 2);
  post_ok(4, make_desc(4, quiet_plan(5)));
  host.wr(qaddr(4, 'h0C), 32'h3);
  for (int s = recorded[4]; s < committed[4]; s++) must_abort[key(4, s)] = 1;
  wait_state(4, 1);
  while (traffic_active > 0) @(negedge clk);
  wait_all_done();
  if (rec_status[key(4, 1)] != StatusAborted) $fatal(1, "abort with resume did not abort");
  check_irq_err_regs();
endtask

task automatic test_abort_race();
  int queues = 4;
  ready_pct = 60;
  b_lat_max = 40;
  for (int q = 0; q < queues; q++) begin
    setup_queue(q, $urandom_range(2, 12), $urandom_range(1, 3), 1);
    consumer_on[q] = 1;
  end
  consumer_run   = 1;
  resume_on_halt = 1;
  for (int q = 0; q < queues; q++) begin
    fork
      automatic int qq = q;
      begin
        traffic_active++;
        for (int i = 0; i < 40; i++) begin
          bit ok;
          post(qq, make_desc(qq, rand_plan(10, 400)), 2, ok);
          host.idle($urandom_range(0, 20));
        end
        traffic_active--;
      end
    join_none
  end
  fork
    begin
      traffic_active++;
      for (int i = 0; i < 30; i++) begin
        host.idle($urandom_range(20, 400));
        abort_queue($urandom_range(0, queues - 1));
      end
      traffic_active--;
    end
  join_none
  host.idle(10);
  while (traffic_active > 0) @(negedge clk);
  for (int q = 0; q < queues; q++) wait_state(q, 1, 40000);
  wait_all_done();
  check_irq_err_regs();
endtask

// halt and resume

task automatic test_halt_resume();
  stub_plan_t p;
  irz_desc_t d;
  int earlier;
  for (int q = 0; q < 2; q++) begin
    setup_queue(q, 32, 1, 1);
    consumer_on[q] = 1;
  end
  consumer_run = 1;
  fork
    traffic(1, 30, 0, 40, 30);
  join_none
  p = quiet_plan(30);
  p.err_enable = 1;
  p.err_delay = 8'd10;
  p.err_source = 2'd1;
  post_ok(0, make_desc(0, p));
  for (int i = 0; i < 3; i++) post_ok(0, make_desc(0, quiet_plan(10)));
  wait_state(0, 2);
  host.expect_reg(qaddr(0, 'h08), 32'h0003_0002, 32'h001F_0003);
  earlier = starts_of(0);
  host.idle(400);
  if (starts_of(0) != earlier) $fatal(1, "a halted queue dispatched");
  host.wr(qaddr(0, 'h00), 32'h0);
  host.expect_reg(qaddr(0, 'h08), 32'h2, 32'h3);
  host.wr(qaddr(0, 'h28), 32'd8, 1);
  host.wr(qaddr(0, 'h0C), 32'h2);
  host.expect_reg(qaddr(0, 'h08), 32'h0, 32'h3);
  host.wr(qaddr(0, 'h00), 32'h1);
  wait_records(0, 4);

  // resume has no effect unless halted
  host.wr(qaddr(0, 'h0C), 32'h2);
  host.expect_reg(qaddr(0, 'h08), 32'h1, 32'h3);

  // overflow and bad descriptors halt as well
  p = quiet_plan(20);
  p.cap_overflow = 1;
  post_ok(0, make_desc(0, p));
  post_ok(0, make_desc(0, quiet_plan(10)));
  wait_state(0, 2);
  host.wr(qaddr(0, 'h0C), 32'h2);
  wait_records(0, 6);
  d = make_desc(0, quiet_plan(10));
  d.a_values[5] = 1'b1;
  post_ok(0, d);
  post_ok(0, make_desc(0, quiet_plan(10)));
  wait_state(0, 2);
  if (rec_status[key(0, 6)] != StatusBadDescriptor) $fatal(1, "misaligned A values accepted");
  host.wr(qaddr(0, 'h0C), 32'h2);
  while (traffic_active > 0) @(negedge clk);
  wait_all_done();
  check_irq_err_regs();
endtask

// interrupts

task automatic test_irq();
  stub_plan_t p;
  irz_desc_t  d;
  ready_pct = 100;
  b_lat_max = 30;
  for (int q = 0; q < 4; q++) begin
    setup_queue(q, 16, 1, 1);
    consumer_on[q] = 1;
  end
  consumer_run = 1;
  set_irq_enable(17'h1_0005);

  d = make_desc(0, quiet_plan(10));
  d.flags[0] = 1;
  post_ok(0, d);
  wait_all_done();
  if (!irq) $fatal(1, "no interrupt for queue 0");
  d = make_desc(1, quiet_plan(10));
  d.flags[0] = 1;
  post_ok(1, d);
  wait_all_done();
  check_irq_err_regs();
  clear_irq(17'h1);
  host.idle(4);
  if (irq) $fatal(1, "interrupt stays with only a disabled bit set");
  set_irq_enable(17'h1_000F);
  host.idle(4);
  if (!irq) $fatal(1, "enable did not raise the interrupt");
  clear_irq(17'h2);

  // no flag and status ok: no bit
  d = make_desc(2, quiet_plan(10));
  d.flags[0] = 0;
  post_ok(2, d);
  wait_all_done();
  check_irq_err_regs();
  if (exp_irq_status != 0) $fatal(1, "model set a bit without the flag");

  // error status without the flag sets the queue and the error bit
  p = quiet_plan(30);
  p.err_enable = 1;
  p.err_delay = 8'd5;
  d = make_desc(2, p);
  d.flags[0] = 0;
  post_ok(2, d);
  wait_state(2, 2);
  wait_all_done();
  check_irq_err_regs();
  host.wr(qaddr(2, 'h0C), 32'h2);
  clear_irq(17'h1_0004);
  clear_err();

  // record error: no completion bit, error bit and RECORD_ERROR
  d = make_desc(3, quiet_plan(10));
  d.flags[0] = 1;
  rec_err_next = 1;
  post_ok(3, d);
  wait_all_done();
  check_irq_err_regs();
  if (exp_irq_status != 17'h1_0000 || exp_err_code != StatusRecordError)
    $fatal(1, "record error was not reported as expected");
  clear_irq(17'h1_FFFF);
  set_irq_enable(17'h0);
  d = make_desc(3, quiet_plan(10));
  d.flags[0] = 1;
  post_ok(3, d);
  wait_all_done();
  if (irq) $fatal(1, "interrupt with every enable clear");
  check_irq_err_regs();
endtask

// first-error capture

task automatic test_err_reg();
  stub_plan_t p;
  irz_desc_t  d;
  ready_pct = 80;
  for (int q = 0; q < 3; q++) begin
    setup_queue(q, 16, 1, 1);
    consumer_on[q] = 1;
  end
  consumer_run   = 1;
  resume_on_halt = 1;
  set_irq_enable(17'h1_0000);

  p = quiet_plan(40);
  p.err_enable = 1;
  p.err_kind = 3'd1;
  p.err_source = 2'd2;
  p.err_delay = 8'd3;
  post_ok(0, make_desc(0, p));
  wait_all_done();
  check_irq_err_regs();
  p.err_kind   = 3'd3;
  p.err_source = 2'd0;
  post_ok(1, make_desc(1, p));
  wait_all_done();
  check_irq_err_regs();
  if (exp_err_queue != 0) $fatal(1, "model lost the first error");
  clear_err();
  check_irq_err_regs();

  // ties go to the lowest source, a late error is ignored
  p = quiet_plan(40);
  p.err_enable = 1;
  p.err_source = 2'd1;
  p.tie = 1;
  p.late_error = 1;
  p.err_delay = 8'd7;
  post_ok(2, make_desc(2, p));
  wait_all_done();
  check_irq_err_regs();
  if (exp_err_code != err_code_of(p.err_kind, 1)) $fatal(1, "tie resolved the wrong way");
  clear_err();

  // bad descriptor: code 1 with address 0
  d   = make_desc(1, quiet_plan(5));
  d.k = 0;
  post_ok(1, d);
  wait_all_done();
  check_irq_err_regs();
  clear_err();

  // record error after a clear, then a command error wins over its own record error
  rec_err_next = 1;
  post_ok(0, make_desc(0, quiet_plan(5)));
  wait_all_done();
  check_irq_err_regs();
  clear_err();
  p = quiet_plan(20);
  p.err_enable = 1;
  rec_err_next = 1;
  post_ok(2, make_desc(2, p));
  wait_all_done();
  check_irq_err_regs();
  if (exp_err_code == StatusRecordError) $fatal(1, "record error hid the command error");
  clear_irq(17'h1_FFFF);
  check_irq_err_regs();
endtask

// bad descriptors through the whole block

task automatic bad_case(input irz_desc_t d, input bit bad);
  check_result_t m;
  m = check_model(d, BuildOpcodes);
  if (m.bad != bad) $fatal(1, "check model disagrees on a directed case");
  post_ok(0, d);
  wait_all_done();
  if (rec_status[key(0, committed[0]-1)] != (bad ? StatusBadDescriptor : StatusOk))
    $fatal(1, "descriptor %0d: status %0d", committed[0] - 1, rec_status[key(0, committed[0]-1)]);
endtask

function automatic irz_desc_t good_desc();
  irz_desc_t d;
  d = make_desc(0, quiet_plan(8));
  d.dtype = TypeFp32;
  d.m = 32'd100;
  d.k = 32'd77;
  d.a_nnz = 64'd1000;
  return d;
endfunction

// aligned operands for the matrix and vector opcodes, m of 100 (mb 25), k of 100 (kb 25), 1,000
// blocks of A, 16 of B
function automatic irz_desc_t spgemm_desc(irz_opcode_e opcode);
  irz_desc_t d;
  d = good_desc();
  d.opcode = opcode;
  d.k = 32'd100;
  d.n = 32'd4;
  d.ldb = 32'd4;
  d.ldc = 32'd4;
  d.a_rowptr = 64'h0000_0100_0000_0000;
  d.a_colidx = 64'h0000_0200_0000_0000;
  d.a_values = 64'h0000_0300_0000_0000;
  d.b_rowptr = 64'h0000_0400_0000_0000;
  d.b_colidx = 64'h0000_0500_0000_0000;
  d.b_values = 64'h0000_0600_0000_0000;
  d.b_nnz = 64'd16;
  d.c_rowptr = 64'h0000_0700_0000_0000;
  d.c_colidx = 64'h0000_0800_0000_0000;
  d.c_values = 64'h0000_0900_0000_0000;
  d.cap = 64'd64;
  return d;
endfunction

task automatic test_bad_desc();
  irz_desc_t cases[$];
  bit bad[$];
  irz_desc_t d;
  logic [7:0] opcodes[] = '{8'd0, 8'd2, 8'd3, 8'd4, 8'd5, 8'd6, 8'd7, 8'd8, 8'd16, 8'd129, 8'hFF};
  setup_queue(0, 64, 1, 1);
  consumer_on[0] = 1;
  consumer_run = 1;
  resume_on_halt = 1;
  d = good_desc();
  cases.push_back(d);
  bad.push_back(0);
  foreach (opcodes[i]) begin
    d = good_desc();
    d.opcode = opcodes[i];
    cases.push_back(d);
    bad.push_back(1);
  end
  d = good_desc();
  d.dtype = 4'd4;
  cases.push_back(d);
  bad.push_back(1);
  d = good_desc();
  d.dtype = 4'd15;
  cases.push_back(d);
  bad.push_back(1);
  d = good_desc();
  d.dtype = TypeInt8;
  cases.push_back(d);
  bad.push_back(0);
  d   = good_desc();
  d.m = 0;
  cases.push_back(d);
  bad.push_back(1);
  d   = good_desc();
  d.m = 32'h8000_0001;
  cases.push_back(d);
  bad.push_back(1);
  d   = good_desc();
  d.m = 32'hFFFF_FFFF;
  cases.push_back(d);
  bad.push_back(1);
  d   = good_desc();
  d.m = 32'h8000_0000;
  cases.push_back(d);
  bad.push_back(0);
  d   = good_desc();
  d.k = 0;
  cases.push_back(d);
  bad.push_back(1);
  d   = good_desc();
  d.k = 32'h8000_0001;
  cases.push_back(d);
  bad.push_back(1);
  d   = good_desc();
  d.k = 32'h8000_0000;
  cases.push_back(d);
  bad.push_back(0);
  d = good_desc();
  d.n = 0;
  d.ldb = 0;
  d.ldc = 0;
  cases.push_back(d);
  bad.push_back(0);
  d = good_desc();
  d.a_nnz = 64'h1_0000_0001;
  cases.push_back(d);
  bad.push_back(1);
  d = good_desc();
  d.a_nnz = 64'h8000_0000_0000_0000;
  cases.push_back(d);
  bad.push_back(1);
  d = good_desc();
  d.a_nnz = 64'h1_0000_0000;
  cases.push_back(d);
  bad.push_back(0);
  d = good_desc();
  d.b_nnz = '1;
  d.cap = '1;
  cases.push_back(d);
  bad.push_back(0);
  d = good_desc();
  d.reserved0 = 4'hF;
  d.flags[31:1] = '1;
  cases.push_back(d);
  bad.push_back(0);
  d = good_desc();
  d.a_rowptr[2] = 1;
  cases.push_back(d);
  bad.push_back(1);
  d = good_desc();
  d.a_rowptr[1:0] = 2'b01;
  cases.push_back(d);
  bad.push_back(1);
  d = good_desc();
  d.a_colidx[1] = 1;
  cases.push_back(d);
  bad.push_back(1);
  d = good_desc();
  d.a_colidx[2] = 1;
  cases.push_back(d);
  bad.push_back(0);
  d = good_desc();
  d.a_values[4] = 1;
  cases.push_back(d);
  bad.push_back(1);
  d = good_desc();
  d.b_rowptr[3] = 1;
  cases.push_back(d);
  bad.push_back(1);
  d = good_desc();
  d.c_rowptr[0] = 1;
  cases.push_back(d);
  bad.push_back(1);
  d = good_desc();
  d.c_rowptr[5] = 1;
  cases.push_back(d);
  bad.push_back(1);

  // y region against the top of the address space
  d = good_desc();
  d.m = 16;
  d.c_rowptr = 64'hFFFF_FFFF_FFFF_FFC0;
  cases.push_back(d);
  bad.push_back(0);
  d = good_desc();
  d.m = 17;
  d.c_rowptr = 64'hFFFF_FFFF_FFFF_FFC0;
  cases.push_back(d);
  bad.push_back(1);
  d = good_desc();
  d.m = 32'h8000_0000;
  d.dtype = TypeFp64;
  d.c_rowptr = 64'hFFFF_FFFC_0000_0000;
  cases.push_back(d);
  bad.push_back(0);
  d = good_desc();
  d.m = 32'h8000_0000;
  d.dtype = TypeFp64;
  d.c_rowptr = 64'hFFFF_FFFC_0000_0040;
  cases.push_back(d);
  bad.push_back(1);
  d = good_desc();
  d.m = 32'h8000_0000;
  d.dtype = TypeBf16;
  d.c_rowptr = 64'hFFFF_FFFE_0000_0000;
  cases.push_back(d);
  bad.push_back(0);

  // spmv operand arrays against the top of the address space
  d = good_desc();
  d.b_rowptr = 64'hFFFF_FFFF_FFFF_FEC0;
  cases.push_back(d);
  bad.push_back(0);
  d = good_desc();
  d.b_rowptr = 64'hFFFF_FFFF_FFFF_FF00;
  cases.push_back(d);
  bad.push_back(1);
  d = good_desc();
  d.a_rowptr = 64'hFFFF_FFFF_FFFF_FF30;
  cases.push_back(d);
  bad.push_back(0);
  d = good_desc();
  d.a_rowptr = 64'hFFFF_FFFF_FFFF_FF38;
  cases.push_back(d);
  bad.push_back(1);
  d = good_desc();
  d.a_colidx = 64'hFFFF_FFFF_FFFF_F060;
  cases.push_back(d);
  bad.push_back(0);
  d = good_desc();
  d.a_colidx = 64'hFFFF_FFFF_FFFF_F064;
  cases.push_back(d);
  bad.push_back(1);
  foreach (cases[i]) bad_case(cases[i], bad[i]);
  check_irq_err_regs();
endtask

// operand arrays of every opcode against the top of the address space, on the check unit

task automatic check_case(input irz_desc_t d, input bit bad);
  if (check_model(d, AllOpcodes).bad != bad) $fatal(1, "check model disagrees on a directed case");
  check_one(d);
endtask

task automatic test_operand_bounds();
  irz_desc_t cases[$];
  bit bad[$];
  irz_desc_t d;
  logic [3:0] symbolic_types[] = '{4'd0, 4'd3, 4'd4, 4'd15};
  d = spgemm_desc(OpSpmm);
  d.k = 1000;
  d.b_rowptr = 64'hFFFF_FFFF_FFFF_C180;
  cases.push_back(d);
  bad.push_back(0);
  d = spgemm_desc(OpSpmm);
  d.k = 1000;
  d.b_rowptr = 64'hFFFF_FFFF_FFFF_C1C0;
  cases.push_back(d);
  bad.push_back(1);
  d = spgemm_desc(OpSpmm);
  d.k = 32'h8000_0000;
  d.ldb = 32'hFFFF_FFFF;
  d.b_rowptr = 64'h4000_0000_0000_0000;
  cases.push_back(d);
  bad.push_back(1);
  d = spgemm_desc(OpSpgemm);
  d.dtype = TypeFp64;
  d.a_values = 64'hFFFF_FFFF_FFFE_0C00;
  cases.push_back(d);
  bad.push_back(0);
  d = spgemm_desc(OpSpgemm);
  d.dtype = TypeFp64;
  d.a_values = 64'hFFFF_FFFF_FFFE_0C40;
  cases.push_back(d);
  bad.push_back(1);
  d = spgemm_desc(OpSpgemm);
  d.b_values = 64'hFFFF_FFFF_FFFF_FC00;
  cases.push_back(d);
  bad.push_back(0);
  d = spgemm_desc(OpSpgemm);
  d.b_values = 64'hFFFF_FFFF_FFFF_FC40;
  cases.push_back(d);
  bad.push_back(1);
  d = spgemm_desc(OpSymbolic);
  d.b_colidx = 64'hFFFF_FFFF_FFFF_FFC0;
  cases.push_back(d);
  bad.push_back(0);
  d = spgemm_desc(OpSymbolic);
  d.b_colidx = 64'hFFFF_FFFF_FFFF_FFC4;
  cases.push_back(d);
  bad.push_back(1);
  d = spgemm_desc(OpSymbolic);
  d.b_rowptr = 64'hFFFF_FFFF_FFFF_FF30;
  cases.push_back(d);
  bad.push_back(0);
  d = spgemm_desc(OpSymbolic);
  d.b_rowptr = 64'hFFFF_FFFF_FFFF_FF38;
  cases.push_back(d);
  bad.push_back(1);
  d = spgemm_desc(OpConvert);
  d.flags[FlagToCsrBit] = 1'b0;
  d.a_nnz = 64'd4;
  d.a_values = 64'hFFFF_FFFF_FFFF_FFF0;
  cases.push_back(d);
  bad.push_back(0);
  d = spgemm_desc(OpConvert);
  d.flags[FlagToCsrBit] = 1'b0;
  d.a_nnz = 64'd4;
  d.a_values = 64'hFFFF_FFFF_FFFF_FFF4;
  cases.push_back(d);
  bad.push_back(1);
  d = spgemm_desc(OpConvert);
  d.flags[FlagToCsrBit] = 1'b1;
  d.a_rowptr = 64'hFFFF_FFFF_FFFF_FF30;
  cases.push_back(d);
  bad.push_back(0);
  d = spgemm_desc(OpConvert);
  d.flags[FlagToCsrBit] = 1'b1;
  d.a_rowptr = 64'hFFFF_FFFF_FFFF_FF38;
  cases.push_back(d);
  bad.push_back(1);
  d = spgemm_desc(OpDot);
  d.b_colidx = 64'hFFFF_FFFF_FFFF_FE40;
  cases.push_back(d);
  bad.push_back(0);
  d = spgemm_desc(OpDot);
  d.b_colidx = 64'hFFFF_FFFF_FFFF_FE80;
  cases.push_back(d);
  bad.push_back(1);
  d = spgemm_desc(OpAxpy);
  d.b_rowptr = 64'hFFFF_FFFF_FFFF_FEC0;
  cases.push_back(d);
  bad.push_back(1);

  // symbolic has no type, so every type field passes
  foreach (symbolic_types[i]) begin
    d = spgemm_desc(OpSymbolic);
    d.dtype = symbolic_types[i];
    cases.push_back(d);
    bad.push_back(0);
  end
  foreach (cases[i]) check_case(cases[i], bad[i]);
  $display("operand bounds: %0d cases", cases.size());
endtask

// descriptor check of every opcode, against the model

function automatic logic [31:0] pick_dim();
  case ($urandom_range(
      11
  ))
    0: return 32'h0;
    1: return 32'h8000_0000;
    2: return 32'h8000_0001;
    3: return 32'hFFFF_FFFF;
    4, 5: return 32'($urandom_range(1, 9));
    default: return 32'($urandom_range(1, 32'h7FFF_FFFF));
  endcase
endfunction

function automatic logic [63:0] pick_addr();
  logic [63:0] a;
  case ($urandom_range(
      7
  ))
    0: a = 64'hFFFF_FFFF_FFFF_FFC0 - (64'($urandom_range(0, 1 << 20)) << 6);
    1: a = {32'hFFFF_FFFF, $urandom} & ~64'h3F;
    2: a = {$urandom, $urandom};
    3: a = 64'h0;
    default: a = {$urandom, $urandom} & ~64'h3F;
  endcase
  if ($urandom_range(9) == 0) a[5:0] = 6'($urandom);
  return a;
endfunction

function automatic logic [63:0] pick_count();
  case ($urandom_range(
      7
  ))
    0: return 64'h1_0000_0000;
    1: return 64'h1_0000_0001;
    2: return {$urandom, $urandom};
    3: return 64'h0;
    default: return 64'($urandom);
  endcase
endfunction

task automatic check_one(input irz_desc_t d);
  check_result_t m;
  @(negedge clk);
  chk_desc  = d;
  chk_start = 1;
  @(negedge clk);
  chk_start = 0;
  while (!chk_done) @(negedge clk);
  m = check_model(d, AllOpcodes);
  if (chk_bad != m.bad)
    $fatal(
        1, "check of opcode %0d type %0d: bad %0d, model %0d", d.opcode, d.dtype, chk_bad, m.bad
    );
  if (!m.bad) begin
    for (int r = 0; r < 3; r++) begin
      if (chk_region[r].valid != m.valid[r] ||
            (m.valid[r] && (chk_region[r].base != m.base[r] || chk_region[r].limit != m.limit[r])))
        $fatal(
            1,
            "opcode %0d region %0d: %0d %h %h, model %0d %h %h",
            d.opcode,
            r,
            chk_region[r].valid,
            chk_region[r].base,
            chk_region[r].limit,
            m.valid[r],
            m.base[r],
            m.limit[r]
        );
    end
    if (chk_mb != blocks_of(d.m) || chk_kb != blocks_of(d.k) || chk_nb != blocks_of(d.n))
      $fatal(1, "block dimensions wrong");
  end
endtask

task automatic test_check_unit();
  irz_desc_t d;
  int bad_seen;
  int good_seen;
  bad_seen  = 0;
  good_seen = 0;
  for (int i = 0; i < 6000; i++) begin
    d = '0;
    d.opcode = 8'($urandom_range(0, 8));
    if ($urandom_range(15) == 0) d.opcode = 8'($urandom);
    d.dtype = ($urandom_range(15) == 0) ? 4'($urandom) : 4'($urandom_range(3));
    d.tag = 16'($urandom);
    d.flags = $urandom;
    d.m = pick_dim();
    d.k = pick_dim();
    d.n = pick_dim();
    d.ldb = ($urandom_range(5) == 0) ? d.n - 1 : d.n + 32'($urandom_range(0, 100));
    d.ldc = ($urandom_range(5) == 0) ? d.n - 1 : d.n + 32'($urandom_range(0, 100));
    if ($urandom_range(7) == 0) d.ldc = $urandom;
    d.a_rowptr = pick_addr();
    d.a_colidx = pick_addr();
    d.a_values = pick_addr();
    d.a_nnz = pick_count();
    d.b_rowptr = pick_addr();
    d.b_colidx = pick_addr();
    d.b_values = pick_addr();
    d.b_nnz = pick_count();
    d.c_rowptr = pick_addr();
    d.c_colidx = pick_addr();
    d.c_values = pick_addr();
    d.cap = pick_count();
    d.reserved7 = $urandom;
    check_one(d);
    if (check_model(d, AllOpcodes).bad) bad_seen++;
    else good_seen++;
  end
  $display("check unit: %0d good, %0d bad", good_seen, bad_seen);
  if (good_seen < 300) $fatal(1, "too few good descriptors to compare regions");
endtask

// random traffic

task automatic test_random();
  int queues[$];
  ready_pct   = $urandom_range(30, 100);
  b_lat_max   = $urandom_range(1, 60);
  rec_err_pct = 3;
  drain_max   = 20;
  for (int q = 0; q < NumQ; q++) begin
    if ($urandom_range(1) == 1 || q < 2) begin
      setup_queue(q, $urandom_range(2, 24), $urandom_range(1, 6), 1);
      consumer_on[q] = 1;
      queues.push_back(q);
    end
  end
  consumer_run   = 1;
  resume_on_halt = 1;
  set_irq_enable(17'($urandom));
  foreach (queues[i]) begin
    fork
      automatic int qq = queues[i];
      traffic(qq, 15, 15, 80, 60);
    join_none
  end
  fork
    begin
      traffic_active++;
      for (int i = 0; i < 6; i++) begin
        host.idle($urandom_range(200, 1500));
        abort_queue(queues[$urandom_range(0, queues.size()-1)]);
      end
      traffic_active--;
    end
  join_none
  host.idle(10);
  while (traffic_active > 0) @(negedge clk);
  foreach (queues[i]) wait_state(queues[i], 1, 40000);
  wait_all_done();
  check_irq_err_regs();
endtask

// reset with commands, records and accesses in flight

task automatic test_reset_mid();
  int queues[] = '{0, 3, 7, 15};
  for (int round = 0; round < 3; round++) begin
    ready_pct = 50;
    b_lat_max = 80;
    foreach (queues[i]) begin
      setup_queue(queues[i], 8, 2, 1);
      consumer_on[queues[i]] = 1;
    end
    consumer_run   = 1;
    resume_on_halt = 1;
    foreach (queues[i]) begin
      fork
        automatic int qq = queues[i];
        traffic(qq, 30, 10, 100, 5);
      join_none
    end
    host.idle($urandom_range(500, 2500));
    stop_host();
    do_reset($urandom_range(1, 6), 1);
    for (int q = 0; q < NumQ; q++) consumer_on[q] = 0;
    check_reset_values();
    host.idle(300);
    if (start_log.size() != 0 || recorded[0] != 0) $fatal(1, "a command started after reset");
  end
  foreach (queues[i]) begin
    setup_queue(queues[i], 8, 2, 1);
    consumer_on[queues[i]] = 1;
  end
  consumer_run   = 1;
  resume_on_halt = 1;
  foreach (queues[i]) begin
    fork
      automatic int qq = queues[i];
      traffic(qq, 10, 10, 60, 20);
    join_none
  end
  host.idle(10);
  while (traffic_active > 0) @(negedge clk);
  wait_all_done();
  check_irq_err_regs();
endtask

task automatic run_test(input string name);
  case (name)
    "reset_values": test_reset_values();
    "apb_errors": test_apb_errors();
    "wrr": test_wrr();
    "full_ring": test_full_ring();
    "retry_doorbell": test_retry_doorbell();
    "cpl_flow": test_cpl_flow();
    "abort_running": test_abort_running();
    "abort_pending": test_abort_pending();
    "abort_race": test_abort_race();
    "halt_resume": test_halt_resume();
    "irq": test_irq();
    "err_reg": test_err_reg();
    "bad_desc": test_bad_desc();
    "check_unit": test_check_unit();
    "operand_bounds": test_operand_bounds();
    "random": test_random();
    "reset_mid": test_reset_mid();
    default: $fatal(1, "unknown test %s", name);
  endcase
endtask
