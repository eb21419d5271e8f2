// An id is held from its AR to its last beat and a slot from the AR to the last beat read by the
// client. Only stretches of at least MinIssues bursts are reported.
module irz_tb_rd_port_use #(
    parameter int unsigned NumIds = 128,
    parameter int unsigned NumClients = 20,
    parameter int unsigned UsedW = 8,
    parameter int unsigned IdW = 7,
    parameter int unsigned ClientW = 5,
    parameter int unsigned MinIssues = 20000
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  busy_i,
    input logic                  issue_i,
    input logic [       IdW-1:0] issue_id_i,
    input logic [   ClientW-1:0] issue_client_i,
    input logic                  land_i,
    input logic [       IdW-1:0] land_id_i,
    input logic [   ClientW-1:0] owner_i       [    NumIds],
    input logic [     UsedW-1:0] id_used_i     [NumClients],
    input logic [     UsedW-1:0] slot_used_i   [NumClients],
    input logic [NumClients-1:0] want_i,
    input logic [NumClients-1:0] quota_ok_i
);

  localparam int unsigned FirstA = 2;
  localparam int unsigned NumA = 4;
  localparam int unsigned Idx = 1;

  longint unsigned cycles;
  longint unsigned issues;
  longint unsigned used_sum   [NumClients];
  longint unsigned slot_sum   [NumClients];
  longint unsigned issue_sum  [NumClients];
  longint unsigned full_sum   [NumClients];
  longint unsigned land_sum   [NumClients];
  longint unsigned land_count [NumClients];
  longint unsigned stamp      [    NumIds];
  logic            busy_q;
  int unsigned     port_index;

  initial begin
    string path;
    path = $sformatf("%m");
    port_index = 0;
    for (int i = 0; i + 6 < path.len(); i++) begin
      if (path.substr(i, i + 6) == "gen_por") begin
        for (int j = i + 7; j < path.len(); j++) begin
          if (path[j] >= "0" && path[j] <= "9") begin
            port_index = int'(path[j] - "0");
            break;
          end
        end
      end
    end
  end

  task automatic clear_counts();
    cycles = 0;
    issues = 0;
    for (int c = 0; c < NumClients; c++) begin
      used_sum[c]   = 0;
      slot_sum[c]   = 0;
      issue_sum[c]  = 0;
      full_sum[c]   = 0;
      land_sum[c]   = 0;
      land_count[c] = 0;
    end
  endtask

  function automatic real ratio(longint unsigned num, longint unsigned den);
    return (den == 0) ? 0.0 : real'(num) / real'(den);
  endfunction

  task automatic report();
    longint unsigned a_used, a_slot, a_issue, a_full, a_land, a_land_n;
    string line;
    a_used   = 0;
    a_slot   = 0;
    a_issue  = 0;
    a_full   = 0;
    a_land   = 0;
    a_land_n = 0;
    for (int c = FirstA; c < FirstA + NumA; c++) begin
      a_used += used_sum[c];
      a_slot += slot_sum[c];
      a_issue += issue_sum[c];
      a_full += full_sum[c];
      a_land += land_sum[c];
      a_land_n += land_count[c];
    end
    line = $sformatf(
        "PERF rd_port%0d_ids cycles=%0d count=%0d rate=%0.3f",
        port_index,
        cycles,
        issues,
        ratio(
            issues, cycles
        )
    );
    line = {
      line,
      $sformatf(
          " a_ids=%0.2f a_slots=%0.2f a_hold=%0.1f a_land=%0.1f a_wait=%0.3f",
          ratio(
              a_used, NumA * cycles
          ),
          ratio(
              a_slot, NumA * cycles
          ),
          ratio(
              a_slot, a_issue
          ),
          ratio(
              a_land, a_land_n
          ),
          ratio(
              a_full, NumA * cycles
          )
      )
    };
    line = {
      line,
      $sformatf(
          " idx_ids=%0.2f idx_slots=%0.2f idx_hold=%0.1f idx_land=%0.1f",
          ratio(
              used_sum[Idx], cycles
          ),
          ratio(
              slot_sum[Idx], cycles
          ),
          ratio(
              slot_sum[Idx], issue_sum[Idx]
          ),
          ratio(
              land_sum[Idx], land_count[Idx]
          )
      )
    };
    line = {line, $sformatf(" idx_wait=%0.3f", ratio(full_sum[Idx], cycles))};
    $display("%s", line);
  endtask

  initial clear_counts();

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      clear_counts();
    end else begin
      busy_q <= busy_i;
      if (busy_i) begin
        cycles++;
        for (int c = 0; c < NumClients; c++) begin
          used_sum[c] += longint'(id_used_i[c]);
          slot_sum[c] += longint'(slot_used_i[c]);
          if (want_i[c] && !quota_ok_i[c]) full_sum[c]++;
        end
      end
      if (issue_i) begin
        issues++;
        issue_sum[issue_client_i]++;
        stamp[issue_id_i] = cycles;
      end
      if (land_i) begin
        land_sum[owner_i[land_id_i]] += cycles - stamp[land_id_i];
        land_count[owner_i[land_id_i]]++;
      end
      if (busy_q && !busy_i) begin
        if (issues >= MinIssues) report();
        clear_counts();
      end
    end
  end

endmodule

bind irz_rd_engine_port irz_tb_rd_port_use #(
    .NumIds    (NumIds),
    .NumClients(NumClients),
    .UsedW     (SlotUsedW),
    .IdW       (IdW),
    .ClientW   (ClientW)
) u_tb_use (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .busy_i        (busy_o),
    .issue_i       (issue),
    .issue_id_i    (id_cand_q),
    .issue_client_i(issue_client),
    .land_i        (land_valid_q),
    .land_id_i     (land_id_q),
    .owner_i       (owner_q),
    .id_used_i     (id_used_q),
    .slot_used_i   (slot_used_q),
    .want_i        (issue_valid_i),
    .quota_ok_i    (quota_ok & slot_ok)
);
