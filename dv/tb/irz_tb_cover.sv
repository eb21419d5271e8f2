module irz_tb_cover #(
    parameter int unsigned NumRd = 4,
    parameter int unsigned NumWr = 2
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 active_i,
    input irz_pkg::apb_req_t    apb_req_i,
    input irz_pkg::apb_rsp_t    apb_rsp_i,
    input irz_pkg::axi_rd_req_t rd_req_i [NumRd],
    input irz_pkg::axi_rd_rsp_t rd_rsp_i [NumRd],
    input irz_pkg::axi_wr_req_t wr_req_i [NumWr],
    input irz_pkg::axi_wr_rsp_t wr_rsp_i [NumWr],
    input logic                 irq_i
);

  import irz_pkg::*;
  import irz_tb_pkg::*;

  localparam int unsigned Slots = 8;
  localparam int unsigned Types = 4;
  localparam int unsigned Opcodes = 8;
  localparam int unsigned HalfBlocks = 2048;
  localparam int unsigned HalfBlocksFp64 = 1024;
  localparam int unsigned LongRowBlocks = 512;
  localparam int unsigned ScanRowLimit = 65536;
  localparam int unsigned IrqClearWindow = 4;
  localparam int unsigned ReleaseEdges = 4;
  localparam longint unsigned HighDimension = 64'h7FFF_FFF0;
  localparam longint unsigned DimensionLimit = 64'h8000_0000;
  localparam longint unsigned CountLimit = 64'h1_0000_0000;
  localparam int unsigned GlobalRegs = 13;
  localparam int unsigned QueueRegs = 15;
  localparam longint unsigned CloseReuse = 4;

  typedef logic [DescBits-1:0] desc_bits_t;

  typedef struct {
    axi_id_t     id;
    addr_t       addr;
    int unsigned len;
    int unsigned beat;
    int          queue;
  } burst_t;

  typedef struct {
    longint unsigned last_cycle;
    int              queue;
  } pending_b_t;

  // pulses, one cycle per event
  typedef struct packed {
    // status codes
    logic status_ok;
    logic status_bad_descriptor;
    logic status_read_error;
    logic status_write_error;
    logic status_bad_rowptr;
    logic status_bad_colidx;
    logic status_overflow;
    logic status_aborted;
    logic record_error;
    // command details
    logic symbolic_ok;
    logic cap_exact_spgemm;
    logic cap_short1_spgemm;
    logic cap_zero_spgemm;
    logic cap_exact_convert_bcsr4;
    logic cap_short1_convert_bcsr4;
    logic cap_exact_convert_csr;
    logic cap_short1_convert_csr;
    logic spmv_beta_zero_pos;
    logic spmv_beta_zero_neg;
    logic spmv_beta_nonzero;
    logic spmv_no_blocks;
    logic spmv_empty_row;
    logic spmv_long_row;
    logic spmv_edge;
    logic spmv_high_index;
    logic spmv_invalid_flag;
    logic spmv_overflow_flag;
    logic spmm_beta_zero;
    logic spmm_beta_nonzero;
    logic spmm_edge;
    logic spmm_multi_panel;
    logic spgemm_edge;
    logic spgemm_multi_panel;
    logic spgemm_high_index;
    logic symbolic_edge;
    logic convert_edge;
    logic convert_high_index;
    logic dot_invalid_flag;
    logic axpy_overflow_flag;
    // errors
    logic read_error_slverr;
    logic read_error_decerr;
    logic read_error_with_abort;
    logic bad_rowptr_first;
    logic bad_rowptr_decrease;
    logic bad_rowptr_last;
    logic bad_rowptr_b;
    logic bad_colidx_range;
    logic bad_colidx_order;
    logic bad_colidx_b;
    logic bad_descriptor_opcode;
    logic bad_descriptor_type;
    logic bad_descriptor_dim_zero;
    logic bad_descriptor_dim_large;
    logic bad_descriptor_ld;
    logic bad_descriptor_count;
    logic bad_descriptor_align;
    logic bad_descriptor_region;
    // abort
    logic abort_running;
    logic abort_pending;
    logic abort_halted;
    logic abort_with_resume;
    logic abort_race_completed;
    logic resume_halted;
    // rings and arbitration
    logic commit;
    logic doorbell_missing_words;
    logic drop_flag_set;
    logic drop_flag_read;
    logic doorbell_refused_drop;
    logic doorbell_while_aborting;
    logic slot_reuse;
    logic weight_1_contended;
    logic weight_15_contended;
    logic weight_change_pending;
    logic disable_pending;
    logic cpl_ring_of_two;
    logic cpl_phase_wrap;
    logic cpl_size_max;
    logic cpl_ring_full;
    logic cpl_full_skip;
    logic sixteen_queues_mixed_weights;
    // register file
    logic global_regs_read_at_reset;
    logic queue_regs_read_at_reset;
    logic pslverr_unmapped;
    logic pslverr_misaligned;
    logic pslverr_strobe;
    logic pslverr_read_only;
    logic pslverr_weight_zero;
    logic pslverr_window_full;
    logic pslverr_doorbell;
    logic pslverr_cpl_busy;
    logic pslverr_cpl_size;
    logic pslverr_cpl_read;
    logic err_status_read_valid;
    logic err_clear_after_error;
    logic irq_raised;
    logic irq_cleared_w1c;
    logic irq_masked;
    logic apb_first_cycle;
    logic apb_first_cycle_later_reset;
  } hits_t;

  hits_t hit;
  hits_t hit_next;
  logic [Opcodes-1:0][Types-1:0] ok_hit;
  logic [Opcodes-1:0][Types-1:0] ok_next;
  logic [1:0][Types-1:0] convert_hit;
  logic [1:0][Types-1:0] convert_next;
  logic [Types-1:0] dot_partial_hit;
  logic [Types-1:0] axpy_partial_hit;
  logic [Types-1:0] dot_partial_next;
  logic [Types-1:0] axpy_partial_next;

  // per port events
  logic [NumRd-1:0] rd_reorder;
  logic [NumRd-1:0] rd_interleaved;
  logic [NumRd-1:0] rd_gap;
  logic [NumRd-1:0] rd_reuse_close;
  logic [NumRd-1:0] rd_slverr;
  logic [NumRd-1:0] rd_decerr;
  logic [NumWr-1:0] wr_b_held;
  logic [NumWr-1:0] wr_slverr_data;
  logic [3:0][3:0] rd_shape;
  logic [3:0][3:0] wr_shape;

  // reset events
  logic reset_mid_read;
  logic reset_mid_write;
  logic reset_record_in_flight;

  // apb view
  logic [31:0] window[Queues][DescWords];
  logic [31:0] word_mask[Queues];
  bit drop_flag[Queues];
  int unsigned next_seq[Queues];
  int unsigned committed[Queues];
  int unsigned completed[Queues];
  bit enabled[Queues];
  logic [3:0] weight[Queues];
  desc_bits_t descriptors[longint unsigned];

  // completion rings
  addr_t cpl_base[Queues];
  int unsigned cpl_size[Queues];
  int unsigned cpl_written[Queues];
  int unsigned cpl_read[Queues];
  bit cpl_full_waiting[Queues];

  // queue state as far as the ports show it
  bit halted[Queues];
  bit aborting[Queues];
  int unsigned abort_outstanding[Queues];
  int unsigned abort_records[Queues];
  longint unsigned abort_cycle[Queues];
  longint unsigned record_cycle[Queues];
  int unsigned records_in_flight[Queues];

  // register reads since the last reset
  logic [GlobalRegs-1:0] global_read;
  logic [QueueRegs-1:0] queue_read[Queues];
  bit queue_written[Queues];
  bit committed_any;
  bit err_valid_seen;
  longint unsigned irq_status_write_cycle;
  longint unsigned irq_enable_write_cycle;
  logic irq_q;

  // axi view
  burst_t wr_bursts[NumWr][$];
  pending_b_t b_waiting[NumWr][RdIdCount][$];
  longint unsigned rd_order[NumRd][RdIdCount];
  longint unsigned rd_next_order[NumRd];
  longint unsigned rd_oldest_order[NumRd];
  bit rd_order_done[NumRd][longint unsigned];
  bit rd_started[NumRd][RdIdCount];
  int unsigned rd_partial[NumRd];
  int unsigned rd_outstanding[NumRd];
  axi_id_t rd_last_id[NumRd];
  bit rd_last_open[NumRd];
  bit rd_done[NumRd][RdIdCount];
  longint unsigned rd_done_cycle[NumRd][RdIdCount];
  bit rd_ar_waiting[NumRd];
  int unsigned wr_data_open;
  int unsigned wr_record_open;
  bit traffic_since_record;
  logic [1:0] last_read_error;
  bit in_reset;
  int unsigned resets;
  int unsigned since_reset;

  function automatic longint unsigned command_key(int unsigned queue, logic [31:0] seq);
    return {32'(queue), seq};
  endfunction

  function automatic logic [31:0] word(desc_bits_t desc, int index);
    return desc[32*index+:32];
  endfunction

  function automatic logic [63:0] field64(desc_bits_t desc, int index);
    return {desc[32*(index+1)+:32], desc[32*index+:32]};
  endfunction

  function automatic longint unsigned mem_u64(addr_t addr);
    beat_t beat = mem_read(addr);
    return beat[8*addr[5:0]+:64];
  endfunction

  function automatic longint unsigned mem_u32(addr_t addr);
    beat_t beat = mem_read(addr);
    return 64'(beat[8*addr[5:0]+:32]);
  endfunction

  function automatic longint unsigned blocks(longint unsigned elements);
    return (elements + 3) >> 2;
  endfunction

  function automatic int unsigned input_bytes(logic [3:0] dtype);
    case (dtype)
      TypeFp64: return 8;
      TypeFp32: return 4;
      TypeBf16: return 2;
      default:  return 1;
    endcase
  endfunction

  function automatic int unsigned output_bytes(logic [3:0] dtype);
    return (dtype == TypeFp64) ? 8 : 4;
  endfunction

  function automatic bit beta_is_zero(desc_bits_t desc, logic [3:0] dtype, output bit negative);
    logic [63:0] beta = field64(desc, 22);
    negative = 1'b0;
    if (dtype == TypeFp64) begin
      negative = beta[63];
      return beta[62:0] == '0;
    end
    if (dtype == TypeInt8) return beta[31:0] == '0;
    negative = beta[31];
    return beta[30:0] == '0;
  endfunction

  // address decode of the register map

  function automatic bit global_mapped(logic [ApbAddrW-1:0] addr);
    case (addr)
      RegId, RegConfig, RegStatus, RegIrqStatus, RegIrqEnable, RegErrStatus, RegErrAddrLo,
      RegErrAddrHi, RegErrClear, RegPerfCyclesLo, RegPerfCyclesHi, RegPerfBusyLo, RegPerfBusyHi:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic int global_index(logic [ApbAddrW-1:0] addr);
    case (addr)
      RegId: return 0;
      RegConfig: return 1;
      RegStatus: return 2;
      RegIrqStatus: return 3;
      RegIrqEnable: return 4;
      RegErrStatus: return 5;
      RegErrAddrLo: return 6;
      RegErrAddrHi: return 7;
      RegErrClear: return 8;
      RegPerfCyclesLo: return 9;
      RegPerfCyclesHi: return 10;
      RegPerfBusyLo: return 11;
      default: return 12;
    endcase
  endfunction

  function automatic bit queue_mapped(logic [ApbAddrW-1:0] addr);
    return addr[15:12] == 4'h1 && (addr[7:0] <= QRegWordMask || addr[7:0] >= QRegWindow);
  endfunction

  function automatic bit read_only(logic [ApbAddrW-1:0] addr);
    if (addr[15:12] == 4'h1) begin
      case (addr[7:0])
        QRegStatus, QRegHead, QRegTail, QRegSeq, QRegCplWrite, QRegWordMask: return 1'b1;
        default: return 1'b0;
      endcase
    end
    case (addr)
      RegId, RegConfig, RegStatus, RegErrStatus, RegErrAddrLo, RegErrAddrHi, RegPerfCyclesLo,
      RegPerfCyclesHi, RegPerfBusyLo, RegPerfBusyHi:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // descriptor check causes, one bit each

  typedef enum int {
    CauseOpcode,
    CauseType,
    CauseDimZero,
    CauseDimLarge,
    CauseLd,
    CauseCount,
    CauseAlign,
    CauseRegion,
    CauseKinds
  } cause_e;

  function automatic bit region_past_end(logic [63:0] base, logic [127:0] bytes);
    return bytes != 0 && 128'(base) + bytes - 128'd1 > 128'hFFFF_FFFF_FFFF_FFFF;
  endfunction

  function automatic bit misaligned(logic [63:0] addr, int unsigned bytes);
    return (addr & 64'(bytes - 1)) != 0;
  endfunction

  function automatic logic [CauseKinds-1:0] bad_causes(desc_bits_t desc);
    logic [CauseKinds-1:0] causes = '0;
    logic [7:0] opcode = desc[7:0];
    logic [3:0] dtype = desc[11:8];
    bit to_csr = desc[33];
    longint unsigned m = 64'(word(desc, 2));
    longint unsigned k = 64'(word(desc, 3));
    longint unsigned n = 64'(word(desc, 4));
    bit uses_k = opcode != OpDot && opcode != OpAxpy;
    bit uses_n = opcode == OpSpmm || opcode == OpSpgemm || opcode == OpSymbolic;
    int unsigned e = input_bytes(dtype);
    int unsigned o = output_bytes(dtype);
    logic [127:0] mb = 128'(blocks(m));
    logic [127:0] cap = 128'(field64(desc, 30));
    bit align = 1'b0;
    bit region = 1'b0;

    if (opcode < OpSpmv || opcode > OpAxpy) begin
      causes[CauseOpcode] = 1'b1;
      return causes;
    end
    if (dtype > TypeInt8 && opcode != OpSymbolic) causes[CauseType] = 1'b1;

    // dimensions
    if (m == 0 || (uses_k && k == 0) || (uses_n && n == 0)) causes[CauseDimZero] = 1'b1;
    if (m > DimensionLimit || (uses_k && k > DimensionLimit) || (uses_n && n > DimensionLimit)) begin
      causes[CauseDimLarge] = 1'b1;
    end
    if (opcode == OpSpmm && (64'(word(desc, 5)) < n || 64'(word(desc, 6)) < n)) begin
      causes[CauseLd] = 1'b1;
    end

    // counts
    if (opcode != OpDot && opcode != OpAxpy && field64(desc, 14) > CountLimit) begin
      causes[CauseCount] = 1'b1;
    end
    if ((opcode == OpSpgemm || opcode == OpSymbolic) && field64(desc, 22) > CountLimit) begin
      causes[CauseCount] = 1'b1;
    end
    if ((opcode == OpSpgemm || opcode == OpConvert) && field64(desc, 30) > CountLimit) begin
      causes[CauseCount] = 1'b1;
    end

    // alignment and output regions
    case (opcode)
      OpSpmv, OpSpmm: begin
        align = misaligned(field64(desc, 8), 8) || misaligned(field64(desc, 10), 4) ||
            misaligned(field64(desc, 12), BeatBytes) || misaligned(field64(desc, 16), BeatBytes) ||
            misaligned(field64(desc, 24), BeatBytes);
        if (opcode == OpSpmv) region = region_past_end(field64(desc, 24), 128'(m) * o);
        else if (m != 0) begin
          region =
              region_past_end(field64(desc, 24), (128'(m - 1) * 128'(word(desc, 6)) + 128'(n)) * o);
        end
      end
      OpSpgemm: begin
        align = misaligned(field64(desc, 8), 8) || misaligned(field64(desc, 16), 8) ||
            misaligned(field64(desc, 24), 8) || misaligned(field64(desc, 10), 4) ||
            misaligned(field64(desc, 18), 4) || misaligned(field64(desc, 26), 4) ||
            misaligned(field64(desc, 12), BeatBytes) || misaligned(field64(desc, 20), BeatBytes) ||
            misaligned(field64(desc, 28), BeatBytes);
        region = region_past_end(field64(desc, 24), 8 * (mb + 1));
        region |= region_past_end(field64(desc, 26), 4 * cap);
        region |= region_past_end(field64(desc, 28), 16 * o * cap);
      end
      OpSymbolic: begin
        align = misaligned(field64(desc, 8), 8) || misaligned(field64(desc, 16), 8) ||
            misaligned(field64(desc, 24), 8) || misaligned(field64(desc, 10), 4) ||
            misaligned(field64(desc, 18), 4);
        region = region_past_end(field64(desc, 24), 8 * (mb + 1));
      end
      OpConvert: begin
        align = misaligned(field64(desc, 8), 8) || misaligned(field64(desc, 24), 8) ||
            misaligned(field64(desc, 10), 4) || misaligned(field64(desc, 26), 4) ||
            misaligned(field64(desc, 12), to_csr ? BeatBytes : e) ||
            misaligned(field64(desc, 28), to_csr ? e : BeatBytes);
        region = region_past_end(field64(desc, 24), 8 * ((to_csr ? 128'(m) : mb) + 1));
        region |= region_past_end(field64(desc, 26), 4 * cap);
        region |= region_past_end(field64(desc, 28), (to_csr ? 1 : 16) * e * cap);
      end
      OpDot: begin
        align = misaligned(field64(desc, 16), BeatBytes) ||
            misaligned(field64(desc, 18), BeatBytes) || misaligned(field64(desc, 24), 8);
        region = region_past_end(field64(desc, 24), 8);
      end
      default: begin
        align = misaligned(field64(desc, 16), BeatBytes) ||
            misaligned(field64(desc, 24), BeatBytes);
        region = region_past_end(field64(desc, 24), 128'(m) * o);
      end
    endcase
    if (align) causes[CauseAlign] = 1'b1;
    if (region) causes[CauseRegion] = 1'b1;
    return causes;
  endfunction

  // metadata errors, classified by the array that holds the reported address

  task automatic classify_metadata(desc_bits_t desc, logic [3:0] status, addr_t address);
    logic [7:0] opcode = desc[7:0];
    bit csr_source = opcode == OpConvert && !desc[33];
    bit has_b = opcode == OpSpgemm || opcode == OpSymbolic;
    longint unsigned m = 64'(word(desc, 2));
    longint unsigned k = 64'(word(desc, 3));
    longint unsigned n = 64'(word(desc, 4));
    longint unsigned a_entries = csr_source ? m + 1 : blocks(m) + 1;
    longint unsigned a_limit = csr_source ? k : blocks(k);
    addr_t array_base;
    longint unsigned entries;
    longint unsigned limit;
    bit in_b;

    if (status == StatusBadRowptr) begin
      in_b = has_b && address >= field64(desc, 16) &&
          address < field64(desc, 16) + 8 * (blocks(k) + 1);
      array_base = in_b ? field64(desc, 16) : field64(desc, 8);
      entries = in_b ? blocks(k) + 1 : a_entries;
      if (address < array_base || address >= array_base + 8 * entries) return;
      if (in_b) hit_next.bad_rowptr_b = 1'b1;
      if (address == array_base) hit_next.bad_rowptr_first = 1'b1;
      else if (address == array_base + 8 * (entries - 1)) hit_next.bad_rowptr_last = 1'b1;
      else hit_next.bad_rowptr_decrease = 1'b1;
    end else begin
      in_b = has_b && address >= field64(desc, 18) &&
          address < field64(desc, 18) + 4 * field64(desc, 22);
      array_base = in_b ? field64(desc, 18) : field64(desc, 10);
      limit = in_b ? blocks(n) : a_limit;
      if (address < array_base || address[1:0] != 0) return;
      if (in_b) hit_next.bad_colidx_b = 1'b1;
      if (mem_u32(address) >= limit) hit_next.bad_colidx_range = 1'b1;
      else hit_next.bad_colidx_order = 1'b1;
    end
  endtask

  // output scans at the record, bounded so that huge commands cost nothing

  task automatic scan_spmv(desc_bits_t desc);
    addr_t rowptr = field64(desc, 8);
    longint unsigned rows = blocks(64'(word(desc, 2)));
    longint unsigned previous;
    if (rows > ScanRowLimit) return;
    previous = mem_u64(rowptr);
    for (longint unsigned row = 1; row <= rows; row++) begin
      longint unsigned current = mem_u64(rowptr + 8 * row);
      if (current == previous && field64(desc, 14) != 0) hit_next.spmv_empty_row = 1'b1;
      if (current >= previous + LongRowBlocks) hit_next.spmv_long_row = 1'b1;
      previous = current;
    end
  endtask

  // a C row needs more than one panel when its extent from the rounded-down first column
  // reaches the accumulator half
  task automatic scan_spgemm(desc_bits_t desc, longint unsigned count);
    addr_t rowptr = field64(desc, 24);
    addr_t colidx = field64(desc, 26);
    longint unsigned cap = field64(desc, 30);
    longint unsigned rows = blocks(64'(word(desc, 2)));
    longint unsigned half = (desc[11:8] == TypeFp64) ? HalfBlocksFp64 : HalfBlocks;
    if (rows > ScanRowLimit) return;
    for (longint unsigned row = 0; row < rows; row++) begin
      longint unsigned first = mem_u64(rowptr + 8 * row);
      longint unsigned last = mem_u64(rowptr + 8 * (row + 1));
      if (last > first && last <= cap && last <= count) begin
        longint unsigned low = mem_u32(colidx + 4 * first) & ~64'd7;
        longint unsigned high = mem_u32(colidx + 4 * (last - 1));
        if (high >= low + half) hit_next.spgemm_multi_panel = 1'b1;
      end
    end
  endtask

  task automatic check_queue_activity();
    bit all_active = 1'b1;
    bit mixed = 1'b0;
    for (int q = 0; q < int'(Queues); q++) begin
      if (!enabled[q] || committed[q] == completed[q]) all_active = 1'b0;
      if (weight[q] != weight[0]) mixed = 1'b1;
    end
    if (all_active && mixed) hit_next.sixteen_queues_mixed_weights = 1'b1;
  endtask

  function automatic bit others_waiting(int unsigned queue);
    for (int q = 0; q < int'(Queues); q++) begin
      if (q != int'(queue) && enabled[q] && committed[q] != completed[q]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int ring_of(addr_t addr);
    for (int q = 0; q < int'(Queues); q++) begin
      if (cpl_size[q] != 0 && addr >= cpl_base[q] &&
          addr < cpl_base[q] + addr_t'(RecordBytes * cpl_size[q]))
        return q;
    end
    return -1;
  endfunction

  // record seen on W

  task automatic record(int unsigned queue, addr_t addr, logic [RecordBits-1:0] bits);
    logic [31:0] seq = bits[31:0];
    logic [3:0] status = bits[51:48];
    bit invalid = bits[56];
    bit overflow = bits[57];
    bit phase = bits[63];
    longint unsigned count = bits[127:64];
    addr_t err_addr = bits[255:192];
    longint unsigned key = command_key(queue, seq);
    int unsigned slot = int'((addr - cpl_base[queue]) / RecordBytes);

    case (status)
      StatusOk: hit_next.status_ok = 1'b1;
      StatusBadDescriptor: hit_next.status_bad_descriptor = 1'b1;
      StatusReadError: hit_next.status_read_error = 1'b1;
      StatusWriteError: hit_next.status_write_error = 1'b1;
      StatusBadRowptr: hit_next.status_bad_rowptr = 1'b1;
      StatusBadColidx: hit_next.status_bad_colidx = 1'b1;
      StatusOverflow: hit_next.status_overflow = 1'b1;
      StatusAborted: hit_next.status_aborted = 1'b1;
      default: ;
    endcase
    completed[queue]++;

    // completion ring
    if (cpl_size[queue] == 2) hit_next.cpl_ring_of_two = 1'b1;
    if (cpl_size[queue] == MaxCplRecords) hit_next.cpl_size_max = 1'b1;
    if (!phase) hit_next.cpl_phase_wrap = 1'b1;
    cpl_written[queue] = (slot + 1 == cpl_size[queue]) ? 0 : slot + 1;
    for (int q = 0; q < int'(Queues); q++) begin
      if (q != int'(queue) && cpl_full_waiting[q]) hit_next.cpl_full_skip = 1'b1;
    end
    if (cpl_size[queue] >= 2 && committed[queue] != completed[queue] &&
        (cpl_written[queue] + cpl_size[queue] - cpl_read[queue]) % cpl_size[queue] ==
        cpl_size[queue] - 1) begin
      hit_next.cpl_ring_full  = 1'b1;
      cpl_full_waiting[queue] = 1'b1;
    end

    // abort
    if (aborting[queue]) begin
      abort_records[queue]++;
      if (status == StatusAborted && abort_records[queue] == 1 && traffic_since_record) begin
        hit_next.abort_running = 1'b1;
      end
      if (status == StatusAborted && abort_records[queue] >= 2) hit_next.abort_pending = 1'b1;
      if (abort_records[queue] >= abort_outstanding[queue]) aborting[queue] = 1'b0;
    end
    if (status != StatusOk && status != StatusAborted) halted[queue] = 1'b1;

    if (status == StatusReadError) begin
      if (last_read_error == AxiRespSlverr) hit_next.read_error_slverr = 1'b1;
      if (last_read_error == AxiRespDecerr) hit_next.read_error_decerr = 1'b1;
      for (int q = 0; q < int'(Queues); q++) begin
        if (q != int'(queue) && abort_cycle[q] > record_cycle[queue]) begin
          hit_next.read_error_with_abort = 1'b1;
        end
      end
    end
    record_cycle[queue] = cycle;

    if (descriptors.exists(key)) begin
      automatic desc_bits_t desc = descriptors[key];
      automatic logic [7:0] opcode = desc[7:0];
      automatic logic [3:0] dtype = desc[11:8];
      automatic bit to_csr = desc[33];
      automatic longint unsigned m = 64'(word(desc, 2));
      automatic longint unsigned k = 64'(word(desc, 3));
      automatic longint unsigned n = 64'(word(desc, 4));
      automatic longint unsigned cap = field64(desc, 30);
      automatic bit ragged = m[1:0] != 0 || k[1:0] != 0;
      automatic bit negative;
      automatic bit zero;
      automatic longint unsigned x_bytes;
      automatic longint unsigned y_bytes;
      descriptors.delete(key);

      if (weight[queue] == 4'd1 && others_waiting(queue)) hit_next.weight_1_contended = 1'b1;
      if (weight[queue] == 4'd15 && others_waiting(queue)) hit_next.weight_15_contended = 1'b1;

      if (status == StatusOk && opcode <= OpAxpy && dtype < Types) begin
        ok_next[opcode][dtype] = 1'b1;
        if (opcode == OpConvert) convert_next[to_csr][dtype] = 1'b1;
      end
      if (status == StatusOk) begin
        case (opcode)
          OpSpmv: begin
            zero = beta_is_zero(desc, dtype, negative);
            if (zero && !negative) hit_next.spmv_beta_zero_pos = 1'b1;
            if (zero && negative) hit_next.spmv_beta_zero_neg = 1'b1;
            if (!zero) hit_next.spmv_beta_nonzero = 1'b1;
            if (field64(desc, 14) == 0) hit_next.spmv_no_blocks = 1'b1;
            if (ragged) hit_next.spmv_edge = 1'b1;
            if (k >= HighDimension) hit_next.spmv_high_index = 1'b1;
            if (invalid) hit_next.spmv_invalid_flag = 1'b1;
            if (overflow) hit_next.spmv_overflow_flag = 1'b1;
            scan_spmv(desc);
          end
          OpSpmm: begin
            zero = beta_is_zero(desc, dtype, negative);
            if (zero) hit_next.spmm_beta_zero = 1'b1;
            else hit_next.spmm_beta_nonzero = 1'b1;
            if (ragged || n[1:0] != 0) hit_next.spmm_edge = 1'b1;
            if (blocks(n) > ((dtype == TypeFp64) ? HalfBlocksFp64 : HalfBlocks)) begin
              hit_next.spmm_multi_panel = 1'b1;
            end
          end
          OpSymbolic: begin
            hit_next.symbolic_ok = 1'b1;
            if (ragged || n[1:0] != 0) hit_next.symbolic_edge = 1'b1;
          end
          OpConvert: begin
            if (ragged) hit_next.convert_edge = 1'b1;
            if (k >= HighDimension) hit_next.convert_high_index = 1'b1;
          end
          OpDot: begin
            x_bytes = m * input_bytes(dtype);
            if (x_bytes % BeatBytes != 0) dot_partial_next[dtype] = 1'b1;
            if (invalid) hit_next.dot_invalid_flag = 1'b1;
          end
          OpAxpy: begin
            x_bytes = m * input_bytes(dtype);
            y_bytes = m * output_bytes(dtype);
            if (x_bytes % BeatBytes != 0 || y_bytes % BeatBytes != 0) begin
              axpy_partial_next[dtype] = 1'b1;
            end
            if (overflow) hit_next.axpy_overflow_flag = 1'b1;
          end
          default: ;
        endcase
      end
      if (opcode == OpSpgemm && (status == StatusOk || status == StatusOverflow)) begin
        if (ragged || n[1:0] != 0) hit_next.spgemm_edge = 1'b1;
        if (k >= HighDimension || n >= HighDimension) hit_next.spgemm_high_index = 1'b1;
        if (status == StatusOk && count == cap) hit_next.cap_exact_spgemm = 1'b1;
        if (status == StatusOverflow && count == cap + 1) hit_next.cap_short1_spgemm = 1'b1;
        if (status == StatusOverflow && cap == 0) hit_next.cap_zero_spgemm = 1'b1;
        scan_spgemm(desc, count);
      end
      if (opcode == OpConvert && status == StatusOk && count == cap) begin
        if (to_csr) hit_next.cap_exact_convert_csr = 1'b1;
        else hit_next.cap_exact_convert_bcsr4 = 1'b1;
      end
      if (opcode == OpConvert && status == StatusOverflow && count == cap + 1) begin
        if (to_csr) hit_next.cap_short1_convert_csr = 1'b1;
        else hit_next.cap_short1_convert_bcsr4 = 1'b1;
      end
      if (status == StatusBadRowptr || status == StatusBadColidx) begin
        classify_metadata(desc, status, err_addr);
      end
      if (status == StatusBadDescriptor) begin
        automatic logic [CauseKinds-1:0] causes = bad_causes(desc);
        if (causes == (1 << CauseOpcode)) hit_next.bad_descriptor_opcode = 1'b1;
        if (causes == (1 << CauseType)) hit_next.bad_descriptor_type = 1'b1;
        if (causes == (1 << CauseDimZero)) hit_next.bad_descriptor_dim_zero = 1'b1;
        if (causes == (1 << CauseDimLarge)) hit_next.bad_descriptor_dim_large = 1'b1;
        if (causes == (1 << CauseLd)) hit_next.bad_descriptor_ld = 1'b1;
        if (causes == (1 << CauseCount)) hit_next.bad_descriptor_count = 1'b1;
        if (causes == (1 << CauseAlign)) hit_next.bad_descriptor_align = 1'b1;
        if (causes == (1 << CauseRegion)) hit_next.bad_descriptor_region = 1'b1;
      end
    end
    traffic_since_record = 1'b0;
    last_read_error = AxiRespOkay;
  endtask

  // apb transfer

  task automatic apb_access(logic [ApbAddrW-1:0] addr, bit write, logic [31:0] data,
                            logic [3:0] strb, logic [31:0] rdata, bit slverr);
    int unsigned queue = int'(addr[11:8]);
    bit in_queue = addr[15:12] == 4'h1;
    logic [7:0] offset = addr[7:0];
    bit mapped = global_mapped(addr) || queue_mapped(addr);

    // protocol refusals
    if (slverr && addr[1:0] != 0) hit_next.pslverr_misaligned = 1'b1;
    if (slverr && addr[1:0] == 0 && !mapped) hit_next.pslverr_unmapped = 1'b1;
    if (slverr && write && mapped && addr[1:0] == 0 && strb != 4'hF) begin
      hit_next.pslverr_strobe = 1'b1;
    end
    if (slverr && write && mapped && strb == 4'hF && read_only(addr)) begin
      hit_next.pslverr_read_only = 1'b1;
    end
    if (!mapped || addr[1:0] != 0) return;

    if (!write) begin
      if (!in_queue) begin
        global_read[global_index(addr)] = 1'b1;
        if (&global_read && !committed_any) hit_next.global_regs_read_at_reset = 1'b1;
        if (addr == RegErrStatus && rdata[0]) err_valid_seen = 1'b1;
        if (addr == RegErrStatus && rdata[0]) hit_next.err_status_read_valid = 1'b1;
      end else begin
        if (!queue_written[queue]) begin
          queue_read[queue][(offset>=QRegWindow)?(QueueRegs-1) : int'(offset>>2)] = 1'b1;
          if (&queue_read[queue]) hit_next.queue_regs_read_at_reset = 1'b1;
        end
        if (offset == QRegStatus && rdata[8]) hit_next.drop_flag_read = 1'b1;
      end
      return;
    end
    if (strb != 4'hF) return;

    if (!in_queue) begin
      if (addr == RegErrClear && err_valid_seen) begin
        hit_next.err_clear_after_error = 1'b1;
        err_valid_seen = 1'b0;
      end
      if (addr == RegIrqStatus && data != 0 && !slverr) irq_status_write_cycle = cycle;
      if (addr == RegIrqEnable && !slverr) irq_enable_write_cycle = cycle;
      return;
    end
    queue_written[queue] = 1'b1;

    if (offset >= QRegWindow) begin
      if (slverr) begin
        hit_next.pslverr_window_full = 1'b1;
        hit_next.drop_flag_set = 1'b1;
        drop_flag[queue] = 1'b1;
      end else begin
        window[queue][(offset-QRegWindow)>>2] = data;
        word_mask[queue][(offset-QRegWindow)>>2] = 1'b1;
      end
      return;
    end

    case (offset)
      QRegDoorbell: begin
        if (slverr) begin
          hit_next.pslverr_doorbell = 1'b1;
          if (drop_flag[queue]) hit_next.doorbell_refused_drop = 1'b1;
          else if (word_mask[queue] != '1) hit_next.doorbell_missing_words = 1'b1;
          else if (committed[queue] - completed[queue] < Slots) begin
            hit_next.doorbell_while_aborting = 1'b1;
          end
        end else begin
          automatic desc_bits_t desc;
          for (int w = 0; w < int'(DescWords); w++) desc[32*w+:32] = window[queue][w];
          descriptors[command_key(queue, next_seq[queue])] = desc;
          next_seq[queue]++;
          committed[queue]++;
          committed_any   = 1'b1;
          hit_next.commit = 1'b1;
          if (committed[queue] > Slots) hit_next.slot_reuse = 1'b1;
          check_queue_activity();
        end
        word_mask[queue] = '0;
        drop_flag[queue] = 1'b0;
      end
      QRegWeight: begin
        if (slverr && data[3:0] == 0) hit_next.pslverr_weight_zero = 1'b1;
        if (!slverr) begin
          if (committed[queue] != completed[queue] && data[3:0] != weight[queue]) begin
            hit_next.weight_change_pending = 1'b1;
          end
          weight[queue] = data[3:0];
          check_queue_activity();
        end
      end
      QRegEnable: begin
        if (!slverr) begin
          if (enabled[queue] && !data[0] && committed[queue] != completed[queue]) begin
            hit_next.disable_pending = 1'b1;
          end
          enabled[queue] = data[0];
          check_queue_activity();
        end
      end
      QRegControl: begin
        if (data[QControlAbortBit]) begin
          if (halted[queue]) hit_next.abort_halted = 1'b1;
          if (data[QControlResumeBit]) hit_next.abort_with_resume = 1'b1;
          if (records_in_flight[queue] != 0) hit_next.abort_race_completed = 1'b1;
          if (committed[queue] != completed[queue]) begin
            aborting[queue] = 1'b1;
            abort_outstanding[queue] = committed[queue] - completed[queue];
            abort_records[queue] = 0;
          end
          abort_cycle[queue] = cycle;
          halted[queue] = 1'b0;
        end else if (data[QControlResumeBit]) begin
          if (halted[queue]) hit_next.resume_halted = 1'b1;
          halted[queue] = 1'b0;
        end
      end
      QRegCplBaseLo, QRegCplBaseHi, QRegCplSize: begin
        if (slverr && (offset != QRegCplSize || data <= MaxCplRecords)) begin
          hit_next.pslverr_cpl_busy = 1'b1;
        end
        if (slverr && offset == QRegCplSize && data > MaxCplRecords) begin
          hit_next.pslverr_cpl_size = 1'b1;
        end
        if (!slverr) begin
          if (offset == QRegCplBaseLo) cpl_base[queue][31:0] = {data[31:5], 5'd0};
          if (offset == QRegCplBaseHi) cpl_base[queue][63:32] = data;
          if (offset == QRegCplSize) cpl_size[queue] = 32'(data[16:0]);
          cpl_written[queue] = 0;
          cpl_read[queue] = 0;
          cpl_full_waiting[queue] = 1'b0;
        end
      end
      QRegCplRead: begin
        if (slverr) hit_next.pslverr_cpl_read = 1'b1;
        else begin
          cpl_read[queue] = 32'(data[15:0]);
          cpl_full_waiting[queue] = 1'b0;
        end
      end
      default: ;
    endcase
  endtask

  function automatic addr_t burst_beat(burst_t burst);
    return burst.addr + addr_t'(BeatBytes * burst.beat);
  endfunction

  // oldest burst still open, so that a completion out of issue order shows as a reorder
  task automatic retire_read_order(int port);
    longint unsigned oldest = rd_oldest_order[port];
    while (rd_order_done[port].exists(
        oldest
    )) begin
      rd_order_done[port].delete(oldest);
      oldest++;
    end
    rd_oldest_order[port] = oldest;
  endtask

  task automatic clear_state();
    for (int q = 0; q < int'(Queues); q++) begin
      word_mask[q] = '0;
      drop_flag[q] = 1'b0;
      next_seq[q] = 0;
      committed[q] = 0;
      completed[q] = 0;
      enabled[q] = 1'b0;
      weight[q] = 4'd1;
      cpl_base[q] = '0;
      cpl_size[q] = 0;
      cpl_written[q] = 0;
      cpl_read[q] = 0;
      cpl_full_waiting[q] = 1'b0;
      halted[q] = 1'b0;
      aborting[q] = 1'b0;
      abort_outstanding[q] = 0;
      abort_records[q] = 0;
      abort_cycle[q] = 0;
      record_cycle[q] = 0;
      records_in_flight[q] = 0;
      queue_read[q] = '0;
      queue_written[q] = 1'b0;
    end
    descriptors.delete();
    global_read = '0;
    committed_any = 1'b0;
    err_valid_seen = 1'b0;
    for (int p = 0; p < int'(NumWr); p++) begin
      wr_bursts[p].delete();
      for (int id = 0; id < int'(RdIdCount); id++) b_waiting[p][id].delete();
    end
    for (int p = 0; p < int'(NumRd); p++) begin
      rd_order_done[p].delete();
      rd_next_order[p] = 0;
      rd_oldest_order[p] = 0;
      rd_partial[p] = 0;
      rd_outstanding[p] = 0;
      rd_last_open[p] = 1'b0;
      rd_ar_waiting[p] = 1'b0;
      for (int id = 0; id < int'(RdIdCount); id++) begin
        rd_started[p][id] = 1'b0;
        rd_done[p][id] = 1'b0;
      end
    end
    wr_data_open = 0;
    wr_record_open = 0;
    traffic_since_record = 1'b0;
    last_read_error = AxiRespOkay;
  endtask

  initial begin
    in_reset = 1'b0;
    resets = 0;
    since_reset = 0;
    irq_status_write_cycle = 0;
    irq_enable_write_cycle = 0;
    clear_state();
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      if (!in_reset) begin
        automatic int unsigned reads = 0;
        for (int p = 0; p < int'(NumRd); p++) reads += rd_outstanding[p];
        reset_mid_read <= reads != 0;
        reset_mid_write <= wr_data_open != 0;
        reset_record_in_flight <= wr_record_open != 0;
        resets++;
        in_reset = 1'b1;
      end
      since_reset = 0;
      clear_state();
      hit <= '0;
      ok_hit <= '0;
      convert_hit <= '0;
      dot_partial_hit <= '0;
      axpy_partial_hit <= '0;
      rd_reorder <= '0;
      rd_interleaved <= '0;
      rd_gap <= '0;
      rd_reuse_close <= '0;
      rd_slverr <= '0;
      rd_decerr <= '0;
      wr_b_held <= '0;
      wr_slverr_data <= '0;
      rd_shape <= '0;
      wr_shape <= '0;
      irq_q <= 1'b0;
    end else begin
      automatic logic [NumRd-1:0] reorder_next = '0;
      automatic logic [NumRd-1:0] interleave_next = '0;
      automatic logic [NumRd-1:0] gap_next = '0;
      automatic logic [NumRd-1:0] reuse_next = '0;
      automatic logic [NumRd-1:0] slverr_next = '0;
      automatic logic [NumRd-1:0] decerr_next = '0;
      automatic logic [NumWr-1:0] held_next = '0;
      automatic logic [NumWr-1:0] wr_slverr_next = '0;
      automatic logic [3:0][3:0] rd_shape_next = '0;
      automatic logic [3:0][3:0] wr_shape_next = '0;
      in_reset = 1'b0;
      hit_next = '0;
      ok_next = '0;
      convert_next = '0;
      dot_partial_next = '0;
      axpy_partial_next = '0;

      // first access after reset, setup phase right after the fourth edge
      if (apb_req_i.psel && !apb_req_i.penable && since_reset == ReleaseEdges) begin
        hit_next.apb_first_cycle = 1'b1;
        if (resets > 1) hit_next.apb_first_cycle_later_reset = 1'b1;
      end
      if (since_reset <= ReleaseEdges) since_reset++;

      // apb
      if (apb_req_i.psel && apb_req_i.penable && apb_rsp_i.pready) begin
        apb_access(apb_req_i.paddr, apb_req_i.pwrite, apb_req_i.pwdata, apb_req_i.pstrb,
                   apb_rsp_i.prdata, apb_rsp_i.pslverr);
      end

      // interrupt
      irq_q <= irq_i;
      if (active_i && irq_i && !irq_q) hit_next.irq_raised = 1'b1;
      if (active_i && !irq_i && irq_q) begin
        if (cycle <= irq_status_write_cycle + IrqClearWindow) hit_next.irq_cleared_w1c = 1'b1;
        if (cycle <= irq_enable_write_cycle + IrqClearWindow) hit_next.irq_masked = 1'b1;
      end

      // read ports
      for (int p = 0; p < int'(NumRd); p++) begin
        // an id issued again within one cycle of the three that the interface requires
        if (rd_req_i[p].ar_valid && !rd_ar_waiting[p] && rd_done[p][rd_req_i[p].ar.id] &&
            cycle <= rd_done_cycle[p][rd_req_i[p].ar.id] + CloseReuse) begin
          reuse_next[p] = 1'b1;
        end
        rd_ar_waiting[p] = rd_req_i[p].ar_valid && !rd_rsp_i[p].ar_ready;
        if (rd_req_i[p].ar_valid && rd_rsp_i[p].ar_ready) begin
          automatic axi_id_t id = rd_req_i[p].ar.id;
          rd_order[p][id] = rd_next_order[p]++;
          rd_outstanding[p]++;
          rd_shape_next[rd_req_i[p].ar.addr[7:6]][rd_req_i[p].ar.len[1:0]] = 1'b1;
          traffic_since_record = 1'b1;
        end
        if (rd_rsp_i[p].r_valid && rd_req_i[p].r_ready) begin
          automatic axi_id_t id = rd_rsp_i[p].r.id;
          if (rd_last_open[p] && id != rd_last_id[p]) interleave_next[p] = 1'b1;
          rd_last_id[p]   = id;
          rd_last_open[p] = !rd_rsp_i[p].r.last;
          if (rd_rsp_i[p].r.resp == AxiRespSlverr) slverr_next[p] = 1'b1;
          if (rd_rsp_i[p].r.resp == AxiRespDecerr) decerr_next[p] = 1'b1;
          if (rd_rsp_i[p].r.resp[1]) last_read_error = rd_rsp_i[p].r.resp;
          if (!rd_rsp_i[p].r.last && !rd_started[p][id]) begin
            rd_started[p][id] = 1'b1;
            rd_partial[p]++;
          end
          if (rd_rsp_i[p].r.last) begin
            rd_done[p][id] = 1'b1;
            rd_done_cycle[p][id] = cycle;
            if (rd_started[p][id]) begin
              rd_started[p][id] = 1'b0;
              rd_partial[p]--;
            end
            if (rd_order[p][id] != rd_oldest_order[p]) reorder_next[p] = 1'b1;
            rd_order_done[p][rd_order[p][id]] = 1'b1;
            retire_read_order(p);
            if (rd_outstanding[p] != 0) rd_outstanding[p]--;
          end
        end else if (rd_partial[p] != 0) begin
          gap_next[p] = 1'b1;
        end
      end

      // write ports
      for (int p = 0; p < int'(NumWr); p++) begin
        if (wr_req_i[p].aw_valid && wr_rsp_i[p].aw_ready) begin
          automatic burst_t burst;
          burst.id = wr_req_i[p].aw.id;
          burst.addr = wr_req_i[p].aw.addr;
          burst.len = int'(wr_req_i[p].aw.len);
          burst.beat = 0;
          burst.queue = ring_of(burst.addr);
          wr_bursts[p].push_back(burst);
          if (burst.queue >= 0) begin
            wr_record_open++;
            records_in_flight[burst.queue]++;
          end else begin
            wr_data_open++;
            traffic_since_record = 1'b1;
          end
          wr_shape_next[burst.addr[7:6]][burst.len[1:0]] = 1'b1;
        end
        if (wr_req_i[p].w_valid && wr_rsp_i[p].w_ready && wr_bursts[p].size() != 0) begin
          automatic addr_t beat_addr = burst_beat(wr_bursts[p][0]);
          if (wr_bursts[p][0].queue >= 0) begin
            automatic int queue = ring_of(beat_addr);
            if (queue >= 0 && wr_req_i[p].w.strb[0]) begin
              record(queue, beat_addr, wr_req_i[p].w.data[RecordBits-1:0]);
            end else if (queue >= 0) begin
              record(queue, beat_addr + addr_t'(RecordBytes),
                     wr_req_i[p].w.data[AxiDataW-1:RecordBits]);
            end
          end
          if (wr_bursts[p][0].beat == wr_bursts[p][0].len) begin
            automatic burst_t done = wr_bursts[p].pop_front();
            automatic pending_b_t pending;
            pending.last_cycle = cycle;
            pending.queue = done.queue;
            b_waiting[p][done.id].push_back(pending);
          end else begin
            wr_bursts[p][0].beat++;
          end
        end
        if (wr_rsp_i[p].b_valid && wr_req_i[p].b_ready) begin
          automatic axi_id_t id = wr_rsp_i[p].b.id;
          if (b_waiting[p][id].size() != 0) begin
            automatic pending_b_t pending = b_waiting[p][id].pop_front();
            if (cycle > pending.last_cycle + longint'(wr_latency + wr_jitter) + 2) begin
              held_next[p] = 1'b1;
            end
            if (pending.queue >= 0) begin
              if (wr_record_open != 0) wr_record_open--;
              if (records_in_flight[pending.queue] != 0) records_in_flight[pending.queue]--;
              if (wr_rsp_i[p].b.resp[1]) hit_next.record_error = 1'b1;
            end else begin
              if (wr_data_open != 0) wr_data_open--;
              if (wr_rsp_i[p].b.resp[1]) wr_slverr_next[p] = 1'b1;
            end
          end
        end
      end

      hit <= hit_next;
      ok_hit <= ok_next;
      convert_hit <= convert_next;
      dot_partial_hit <= dot_partial_next;
      axpy_partial_hit <= axpy_partial_next;
      rd_reorder <= reorder_next;
      rd_interleaved <= interleave_next;
      rd_gap <= gap_next;
      rd_reuse_close <= reuse_next;
      rd_slverr <= slverr_next;
      rd_decerr <= decerr_next;
      wr_b_held <= held_next;
      wr_slverr_data <= wr_slverr_next;
      rd_shape <= rd_shape_next;
      wr_shape <= wr_shape_next;
    end
  end

`ifndef SYNTHESIS
  // completion status
  cp_status_ok :
  cover property (@(posedge clk_i) hit.status_ok);
  cp_status_bad_descriptor :
  cover property (@(posedge clk_i) hit.status_bad_descriptor);
  cp_status_read_error :
  cover property (@(posedge clk_i) hit.status_read_error);
  cp_status_write_error :
  cover property (@(posedge clk_i) hit.status_write_error);
  cp_status_bad_rowptr :
  cover property (@(posedge clk_i) hit.status_bad_rowptr);
  cp_status_bad_colidx :
  cover property (@(posedge clk_i) hit.status_bad_colidx);
  cp_status_overflow :
  cover property (@(posedge clk_i) hit.status_overflow);
  cp_status_aborted :
  cover property (@(posedge clk_i) hit.status_aborted);
  cp_record_error :
  cover property (@(posedge clk_i) hit.record_error);

  // every command completed with OK in every type it takes
  cp_ok_spmv_fp64 :
  cover property (@(posedge clk_i) ok_hit[OpSpmv][TypeFp64]);
  cp_ok_spmv_fp32 :
  cover property (@(posedge clk_i) ok_hit[OpSpmv][TypeFp32]);
  cp_ok_spmv_bf16 :
  cover property (@(posedge clk_i) ok_hit[OpSpmv][TypeBf16]);
  cp_ok_spmv_int8 :
  cover property (@(posedge clk_i) ok_hit[OpSpmv][TypeInt8]);
  cp_ok_spmm_fp64 :
  cover property (@(posedge clk_i) ok_hit[OpSpmm][TypeFp64]);
  cp_ok_spmm_fp32 :
  cover property (@(posedge clk_i) ok_hit[OpSpmm][TypeFp32]);
  cp_ok_spmm_bf16 :
  cover property (@(posedge clk_i) ok_hit[OpSpmm][TypeBf16]);
  cp_ok_spmm_int8 :
  cover property (@(posedge clk_i) ok_hit[OpSpmm][TypeInt8]);
  cp_ok_spgemm_fp64 :
  cover property (@(posedge clk_i) ok_hit[OpSpgemm][TypeFp64]);
  cp_ok_spgemm_fp32 :
  cover property (@(posedge clk_i) ok_hit[OpSpgemm][TypeFp32]);
  cp_ok_spgemm_bf16 :
  cover property (@(posedge clk_i) ok_hit[OpSpgemm][TypeBf16]);
  cp_ok_spgemm_int8 :
  cover property (@(posedge clk_i) ok_hit[OpSpgemm][TypeInt8]);
  cp_ok_symbolic :
  cover property (@(posedge clk_i) hit.symbolic_ok);
  cp_ok_convert_bcsr4_fp64 :
  cover property (@(posedge clk_i) convert_hit[0][TypeFp64]);
  cp_ok_convert_bcsr4_fp32 :
  cover property (@(posedge clk_i) convert_hit[0][TypeFp32]);
  cp_ok_convert_bcsr4_bf16 :
  cover property (@(posedge clk_i) convert_hit[0][TypeBf16]);
  cp_ok_convert_bcsr4_int8 :
  cover property (@(posedge clk_i) convert_hit[0][TypeInt8]);
  cp_ok_convert_csr_fp64 :
  cover property (@(posedge clk_i) convert_hit[1][TypeFp64]);
  cp_ok_convert_csr_fp32 :
  cover property (@(posedge clk_i) convert_hit[1][TypeFp32]);
  cp_ok_convert_csr_bf16 :
  cover property (@(posedge clk_i) convert_hit[1][TypeBf16]);
  cp_ok_convert_csr_int8 :
  cover property (@(posedge clk_i) convert_hit[1][TypeInt8]);
  cp_ok_dot_fp64 :
  cover property (@(posedge clk_i) ok_hit[OpDot][TypeFp64]);
  cp_ok_dot_fp32 :
  cover property (@(posedge clk_i) ok_hit[OpDot][TypeFp32]);
  cp_ok_dot_bf16 :
  cover property (@(posedge clk_i) ok_hit[OpDot][TypeBf16]);
  cp_ok_dot_int8 :
  cover property (@(posedge clk_i) ok_hit[OpDot][TypeInt8]);
  cp_ok_axpy_fp64 :
  cover property (@(posedge clk_i) ok_hit[OpAxpy][TypeFp64]);
  cp_ok_axpy_fp32 :
  cover property (@(posedge clk_i) ok_hit[OpAxpy][TypeFp32]);
  cp_ok_axpy_bf16 :
  cover property (@(posedge clk_i) ok_hit[OpAxpy][TypeBf16]);
  cp_ok_axpy_int8 :
  cover property (@(posedge clk_i) ok_hit[OpAxpy][TypeInt8]);

  // command features
  cp_spmv_beta_zero_pos :
  cover property (@(posedge clk_i) hit.spmv_beta_zero_pos);
  cp_spmv_beta_zero_neg :
  cover property (@(posedge clk_i) hit.spmv_beta_zero_neg);
  cp_spmv_beta_nonzero :
  cover property (@(posedge clk_i) hit.spmv_beta_nonzero);
  cp_spmv_no_blocks :
  cover property (@(posedge clk_i) hit.spmv_no_blocks);
  cp_spmv_empty_row :
  cover property (@(posedge clk_i) hit.spmv_empty_row);
  cp_spmv_long_row :
  cover property (@(posedge clk_i) hit.spmv_long_row);
  cp_spmv_edge :
  cover property (@(posedge clk_i) hit.spmv_edge);
  cp_spmv_high_index :
  cover property (@(posedge clk_i) hit.spmv_high_index);
  cp_spmv_invalid_flag :
  cover property (@(posedge clk_i) hit.spmv_invalid_flag);
  cp_spmv_overflow_flag :
  cover property (@(posedge clk_i) hit.spmv_overflow_flag);
  cp_spmm_beta_zero :
  cover property (@(posedge clk_i) hit.spmm_beta_zero);
  cp_spmm_beta_nonzero :
  cover property (@(posedge clk_i) hit.spmm_beta_nonzero);
  cp_spmm_edge :
  cover property (@(posedge clk_i) hit.spmm_edge);
  cp_spmm_multi_panel :
  cover property (@(posedge clk_i) hit.spmm_multi_panel);
  cp_spgemm_edge :
  cover property (@(posedge clk_i) hit.spgemm_edge);
  cp_spgemm_multi_panel :
  cover property (@(posedge clk_i) hit.spgemm_multi_panel);
  cp_spgemm_high_index :
  cover property (@(posedge clk_i) hit.spgemm_high_index);
  cp_symbolic_edge :
  cover property (@(posedge clk_i) hit.symbolic_edge);
  cp_convert_edge :
  cover property (@(posedge clk_i) hit.convert_edge);
  cp_convert_high_index :
  cover property (@(posedge clk_i) hit.convert_high_index);
  cp_dot_invalid_flag :
  cover property (@(posedge clk_i) hit.dot_invalid_flag);
  cp_axpy_overflow_flag :
  cover property (@(posedge clk_i) hit.axpy_overflow_flag);
  cp_dot_partial_beat_fp64 :
  cover property (@(posedge clk_i) dot_partial_hit[TypeFp64]);
  cp_dot_partial_beat_fp32 :
  cover property (@(posedge clk_i) dot_partial_hit[TypeFp32]);
  cp_dot_partial_beat_bf16 :
  cover property (@(posedge clk_i) dot_partial_hit[TypeBf16]);
  cp_dot_partial_beat_int8 :
  cover property (@(posedge clk_i) dot_partial_hit[TypeInt8]);
  cp_axpy_partial_beat_fp64 :
  cover property (@(posedge clk_i) axpy_partial_hit[TypeFp64]);
  cp_axpy_partial_beat_fp32 :
  cover property (@(posedge clk_i) axpy_partial_hit[TypeFp32]);
  cp_axpy_partial_beat_bf16 :
  cover property (@(posedge clk_i) axpy_partial_hit[TypeBf16]);
  cp_axpy_partial_beat_int8 :
  cover property (@(posedge clk_i) axpy_partial_hit[TypeInt8]);

  // cap
  cp_cap_exact_spgemm :
  cover property (@(posedge clk_i) hit.cap_exact_spgemm);
  cp_cap_short1_spgemm :
  cover property (@(posedge clk_i) hit.cap_short1_spgemm);
  cp_cap_zero_spgemm :
  cover property (@(posedge clk_i) hit.cap_zero_spgemm);
  cp_cap_exact_convert_bcsr4 :
  cover property (@(posedge clk_i) hit.cap_exact_convert_bcsr4);
  cp_cap_short1_convert_bcsr4 :
  cover property (@(posedge clk_i) hit.cap_short1_convert_bcsr4);
  cp_cap_exact_convert_csr :
  cover property (@(posedge clk_i) hit.cap_exact_convert_csr);
  cp_cap_short1_convert_csr :
  cover property (@(posedge clk_i) hit.cap_short1_convert_csr);

  // error causes
  cp_read_error_slverr :
  cover property (@(posedge clk_i) hit.read_error_slverr);
  cp_read_error_decerr :
  cover property (@(posedge clk_i) hit.read_error_decerr);
  cp_read_error_with_abort :
  cover property (@(posedge clk_i) hit.read_error_with_abort);
  cp_bad_rowptr_first :
  cover property (@(posedge clk_i) hit.bad_rowptr_first);
  cp_bad_rowptr_decrease :
  cover property (@(posedge clk_i) hit.bad_rowptr_decrease);
  cp_bad_rowptr_last :
  cover property (@(posedge clk_i) hit.bad_rowptr_last);
  cp_bad_rowptr_b :
  cover property (@(posedge clk_i) hit.bad_rowptr_b);
  cp_bad_colidx_range :
  cover property (@(posedge clk_i) hit.bad_colidx_range);
  cp_bad_colidx_order :
  cover property (@(posedge clk_i) hit.bad_colidx_order);
  cp_bad_colidx_b :
  cover property (@(posedge clk_i) hit.bad_colidx_b);
  cp_bad_descriptor_opcode :
  cover property (@(posedge clk_i) hit.bad_descriptor_opcode);
  cp_bad_descriptor_type :
  cover property (@(posedge clk_i) hit.bad_descriptor_type);
  cp_bad_descriptor_dim_zero :
  cover property (@(posedge clk_i) hit.bad_descriptor_dim_zero);
  cp_bad_descriptor_dim_large :
  cover property (@(posedge clk_i) hit.bad_descriptor_dim_large);
  cp_bad_descriptor_ld :
  cover property (@(posedge clk_i) hit.bad_descriptor_ld);
  cp_bad_descriptor_count :
  cover property (@(posedge clk_i) hit.bad_descriptor_count);
  cp_bad_descriptor_align :
  cover property (@(posedge clk_i) hit.bad_descriptor_align);
  cp_bad_descriptor_region :
  cover property (@(posedge clk_i) hit.bad_descriptor_region);

  // abort
  cp_abort_running :
  cover property (@(posedge clk_i) hit.abort_running);
  cp_abort_pending :
  cover property (@(posedge clk_i) hit.abort_pending);
  cp_abort_halted :
  cover property (@(posedge clk_i) hit.abort_halted);
  cp_abort_with_resume :
  cover property (@(posedge clk_i) hit.abort_with_resume);
  cp_abort_race_completed :
  cover property (@(posedge clk_i) hit.abort_race_completed);
  cp_resume_halted :
  cover property (@(posedge clk_i) hit.resume_halted);

  // descriptor rings, arbitration and completion rings
  cp_commit :
  cover property (@(posedge clk_i) hit.commit);
  cp_doorbell_missing_words :
  cover property (@(posedge clk_i) hit.doorbell_missing_words);
  cp_drop_flag_set :
  cover property (@(posedge clk_i) hit.drop_flag_set);
  cp_drop_flag_read :
  cover property (@(posedge clk_i) hit.drop_flag_read);
  cp_doorbell_refused_drop :
  cover property (@(posedge clk_i) hit.doorbell_refused_drop);
  cp_doorbell_while_aborting :
  cover property (@(posedge clk_i) hit.doorbell_while_aborting);
  cp_slot_reuse :
  cover property (@(posedge clk_i) hit.slot_reuse);
  cp_weight_1_contended :
  cover property (@(posedge clk_i) hit.weight_1_contended);
  cp_weight_15_contended :
  cover property (@(posedge clk_i) hit.weight_15_contended);
  cp_weight_change_pending :
  cover property (@(posedge clk_i) hit.weight_change_pending);
  cp_disable_pending :
  cover property (@(posedge clk_i) hit.disable_pending);
  cp_cpl_ring_of_two :
  cover property (@(posedge clk_i) hit.cpl_ring_of_two);
  cp_cpl_phase_wrap :
  cover property (@(posedge clk_i) hit.cpl_phase_wrap);
  cp_cpl_size_max :
  cover property (@(posedge clk_i) hit.cpl_size_max);
  cp_cpl_ring_full :
  cover property (@(posedge clk_i) hit.cpl_ring_full);
  cp_cpl_full_skip :
  cover property (@(posedge clk_i) hit.cpl_full_skip);
  cp_sixteen_queues_mixed_weights :
  cover property (@(posedge clk_i) hit.sixteen_queues_mixed_weights);

  // register file and interrupt
  cp_global_regs_read_at_reset :
  cover property (@(posedge clk_i) hit.global_regs_read_at_reset);
  cp_queue_regs_read_at_reset :
  cover property (@(posedge clk_i) hit.queue_regs_read_at_reset);
  cp_pslverr_unmapped :
  cover property (@(posedge clk_i) hit.pslverr_unmapped);
  cp_pslverr_misaligned :
  cover property (@(posedge clk_i) hit.pslverr_misaligned);
  cp_pslverr_strobe :
  cover property (@(posedge clk_i) hit.pslverr_strobe);
  cp_pslverr_read_only :
  cover property (@(posedge clk_i) hit.pslverr_read_only);
  cp_pslverr_weight_zero :
  cover property (@(posedge clk_i) hit.pslverr_weight_zero);
  cp_pslverr_window_full :
  cover property (@(posedge clk_i) hit.pslverr_window_full);
  cp_pslverr_doorbell :
  cover property (@(posedge clk_i) hit.pslverr_doorbell);
  cp_pslverr_cpl_busy :
  cover property (@(posedge clk_i) hit.pslverr_cpl_busy);
  cp_pslverr_cpl_size :
  cover property (@(posedge clk_i) hit.pslverr_cpl_size);
  cp_pslverr_cpl_read :
  cover property (@(posedge clk_i) hit.pslverr_cpl_read);
  cp_err_status_read_valid :
  cover property (@(posedge clk_i) hit.err_status_read_valid);
  cp_err_clear_after_error :
  cover property (@(posedge clk_i) hit.err_clear_after_error);
  cp_irq_raised :
  cover property (@(posedge clk_i) hit.irq_raised);
  cp_irq_cleared_w1c :
  cover property (@(posedge clk_i) hit.irq_cleared_w1c);
  cp_irq_masked :
  cover property (@(posedge clk_i) hit.irq_masked);

  // reset
  cp_apb_first_cycle :
  cover property (@(posedge clk_i) hit.apb_first_cycle);
  cp_apb_first_cycle_later_reset :
  cover property (@(posedge clk_i) hit.apb_first_cycle_later_reset);
  cp_reset_mid_read :
  cover property (@(posedge clk_i) !rst_ni && reset_mid_read);
  cp_reset_mid_write :
  cover property (@(posedge clk_i) !rst_ni && reset_mid_write);
  cp_reset_record_in_flight :
  cover property (@(posedge clk_i) !rst_ni && reset_record_in_flight);

  // read ports
  cp_rd0_ar_stall :
  cover property (@(posedge clk_i) active_i && rd_req_i[0].ar_valid && !rd_rsp_i[0].ar_ready);
  cp_rd1_ar_stall :
  cover property (@(posedge clk_i) active_i && rd_req_i[1].ar_valid && !rd_rsp_i[1].ar_ready);
  cp_rd2_ar_stall :
  cover property (@(posedge clk_i) active_i && rd_req_i[2].ar_valid && !rd_rsp_i[2].ar_ready);
  cp_rd3_ar_stall :
  cover property (@(posedge clk_i) active_i && rd_req_i[3].ar_valid && !rd_rsp_i[3].ar_ready);
  cp_rd0_r_gap :
  cover property (@(posedge clk_i) rd_gap[0]);
  cp_rd1_r_gap :
  cover property (@(posedge clk_i) rd_gap[1]);
  cp_rd2_r_gap :
  cover property (@(posedge clk_i) rd_gap[2]);
  cp_rd3_r_gap :
  cover property (@(posedge clk_i) rd_gap[3]);
  cp_rd0_reorder :
  cover property (@(posedge clk_i) rd_reorder[0]);
  cp_rd1_reorder :
  cover property (@(posedge clk_i) rd_reorder[1]);
  cp_rd2_reorder :
  cover property (@(posedge clk_i) rd_reorder[2]);
  cp_rd3_reorder :
  cover property (@(posedge clk_i) rd_reorder[3]);
  cp_rd0_interleave :
  cover property (@(posedge clk_i) rd_interleaved[0]);
  cp_rd1_interleave :
  cover property (@(posedge clk_i) rd_interleaved[1]);
  cp_rd2_interleave :
  cover property (@(posedge clk_i) rd_interleaved[2]);
  cp_rd3_interleave :
  cover property (@(posedge clk_i) rd_interleaved[3]);
  cp_rd0_id_reuse_close :
  cover property (@(posedge clk_i) rd_reuse_close[0]);
  cp_rd1_id_reuse_close :
  cover property (@(posedge clk_i) rd_reuse_close[1]);
  cp_rd2_id_reuse_close :
  cover property (@(posedge clk_i) rd_reuse_close[2]);
  cp_rd3_id_reuse_close :
  cover property (@(posedge clk_i) rd_reuse_close[3]);
  cp_rd0_slverr :
  cover property (@(posedge clk_i) rd_slverr[0]);
  cp_rd1_slverr :
  cover property (@(posedge clk_i) rd_slverr[1]);
  cp_rd2_slverr :
  cover property (@(posedge clk_i) rd_slverr[2]);
  cp_rd3_slverr :
  cover property (@(posedge clk_i) rd_slverr[3]);
  cp_rd_decerr :
  cover property (@(posedge clk_i) rd_decerr != '0);

  // write ports
  cp_wr0_aw_stall :
  cover property (@(posedge clk_i) active_i && wr_req_i[0].aw_valid && !wr_rsp_i[0].aw_ready);
  cp_wr1_aw_stall :
  cover property (@(posedge clk_i) active_i && wr_req_i[1].aw_valid && !wr_rsp_i[1].aw_ready);
  cp_wr0_w_stall :
  cover property (@(posedge clk_i) active_i && wr_req_i[0].w_valid && !wr_rsp_i[0].w_ready);
  cp_wr1_w_stall :
  cover property (@(posedge clk_i) active_i && wr_req_i[1].w_valid && !wr_rsp_i[1].w_ready);
  cp_wr0_b_held :
  cover property (@(posedge clk_i) wr_b_held[0]);
  cp_wr1_b_held :
  cover property (@(posedge clk_i) wr_b_held[1]);
  cp_wr0_slverr :
  cover property (@(posedge clk_i) wr_slverr_data[0]);
  cp_wr1_slverr :
  cover property (@(posedge clk_i) wr_slverr_data[1]);

  // burst shapes, by 64-byte offset in the 256-byte granule and beat count
  cp_rd_burst_o0_b1 :
  cover property (@(posedge clk_i) rd_shape[0][0]);
  cp_rd_burst_o0_b2 :
  cover property (@(posedge clk_i) rd_shape[0][1]);
  cp_rd_burst_o0_b3 :
  cover property (@(posedge clk_i) rd_shape[0][2]);
  cp_rd_burst_o0_b4 :
  cover property (@(posedge clk_i) rd_shape[0][3]);
  cp_rd_burst_o1_b1 :
  cover property (@(posedge clk_i) rd_shape[1][0]);
  cp_rd_burst_o1_b2 :
  cover property (@(posedge clk_i) rd_shape[1][1]);
  cp_rd_burst_o1_b3 :
  cover property (@(posedge clk_i) rd_shape[1][2]);
  cp_rd_burst_o2_b1 :
  cover property (@(posedge clk_i) rd_shape[2][0]);
  cp_rd_burst_o2_b2 :
  cover property (@(posedge clk_i) rd_shape[2][1]);
  cp_rd_burst_o3_b1 :
  cover property (@(posedge clk_i) rd_shape[3][0]);
  cp_wr_burst_o0_b1 :
  cover property (@(posedge clk_i) wr_shape[0][0]);
  cp_wr_burst_o0_b2 :
  cover property (@(posedge clk_i) wr_shape[0][1]);
  cp_wr_burst_o0_b3 :
  cover property (@(posedge clk_i) wr_shape[0][2]);
  cp_wr_burst_o0_b4 :
  cover property (@(posedge clk_i) wr_shape[0][3]);
  cp_wr_burst_o1_b1 :
  cover property (@(posedge clk_i) wr_shape[1][0]);
  cp_wr_burst_o1_b2 :
  cover property (@(posedge clk_i) wr_shape[1][1]);
  cp_wr_burst_o1_b3 :
  cover property (@(posedge clk_i) wr_shape[1][2]);
  cp_wr_burst_o2_b1 :
  cover property (@(posedge clk_i) wr_shape[2][0]);
  cp_wr_burst_o2_b2 :
  cover property (@(posedge clk_i) wr_shape[2][1]);
  cp_wr_burst_o3_b1 :
  cover property (@(posedge clk_i) wr_shape[3][0]);
`endif

endmodule

bind irz_tb irz_tb_cover cover_points (
    .clk_i(clk),
    .rst_ni(rst_n),
    .active_i(active),
    .apb_req_i(apb_req),
    .apb_rsp_i(apb_rsp),
    .rd_req_i(rd_req),
    .rd_rsp_i(rd_rsp),
    .wr_req_i(wr_req),
    .wr_rsp_i(wr_rsp),
    .irq_i(irq)
);
