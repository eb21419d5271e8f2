package irz_pkg;

  // configuration

  typedef struct packed {
    int unsigned NumRdPorts;
    int unsigned NumWrPorts;
    int unsigned RdIds;
    int unsigned WrOutstanding;
    int unsigned NumQueues;
    int unsigned RingSlots;
    int unsigned NumUnits;
    int unsigned SpmvCtxPerUnit;
    int unsigned StageBlocksPerCtx;
    int unsigned GatherLines;
    int unsigned BcacheLines;
    int unsigned BcacheWays;
    int unsigned Lookahead;
    int unsigned AccumBlocks;
    int unsigned AccumBanks;
    int unsigned AwinBytes;
    int unsigned MaxWindowRows;
  } irz_cfg_t;

  localparam irz_cfg_t IrzDefaultCfg = '{
      NumRdPorts: 4,
      NumWrPorts: 2,
      RdIds: 128,
      WrOutstanding: 128,
      NumQueues: 16,
      RingSlots: 8,
      NumUnits: 4,
      SpmvCtxPerUnit: 32,
      StageBlocksPerCtx: 32,
      GatherLines: 1024,
      BcacheLines: 1024,
      BcacheWays: 8,
      Lookahead: 64,
      AccumBlocks: 4096,
      AccumBanks: 8,
      AwinBytes: 65536,
      MaxWindowRows: 32
  };

  // reduced sizes for unit tests and proofs; port counts stay fixed
  localparam irz_cfg_t IrzTestCfg = '{
      NumRdPorts: 4,
      NumWrPorts: 2,
      RdIds: 16,
      WrOutstanding: 16,
      NumQueues: 16,
      RingSlots: 8,
      NumUnits: 4,
      SpmvCtxPerUnit: 4,
      StageBlocksPerCtx: 8,
      GatherLines: 64,
      BcacheLines: 64,
      BcacheWays: 4,
      Lookahead: 16,
      AccumBlocks: 256,
      AccumBanks: 8,
      AwinBytes: 4096,
      MaxWindowRows: 8
  };

  // layout sizes: fewer outstanding bursts, staging words and lookahead than IrzTestCfg, and the
  // same ram sizes, because a ram of 4,096 bits or less becomes flops
  localparam irz_cfg_t IrzLayoutCfg = '{
      NumRdPorts: 4,
      NumWrPorts: 2,
      RdIds: 16,
      WrOutstanding: 8,
      NumQueues: 16,
      RingSlots: 8,
      NumUnits: 4,
      SpmvCtxPerUnit: 4,
      StageBlocksPerCtx: 4,
      GatherLines: 64,
      BcacheLines: 64,
      BcacheWays: 4,
      Lookahead: 8,
      AccumBlocks: 256,
      AccumBanks: 8,
      AwinBytes: 4096,
      MaxWindowRows: 8
  };

  // fixed widths

  localparam int unsigned AxiAddrW = 64;
  localparam int unsigned AxiDataW = 512;
  localparam int unsigned AxiStrbW = AxiDataW / 8;
  localparam int unsigned AxiIdW = 7;
  localparam int unsigned BeatBytes = 64;
  localparam int unsigned GranuleBytes = 256;
  localparam int unsigned MaxBurstBeats = 4;
  localparam int unsigned ApbAddrW = 16;
  localparam int unsigned ApbDataW = 32;
  localparam int unsigned DescWords = 32;
  localparam int unsigned DescBits = DescWords * 32;
  localparam int unsigned RecordBytes = 32;
  localparam int unsigned RecordBits = RecordBytes * 8;
  localparam int unsigned QueueIdxW = 4;
  localparam int unsigned DimW = 32;
  localparam int unsigned BlkDimW = 30;
  localparam int unsigned CountW = 64;
  localparam int unsigned RawBlockW = 1024;
  localparam int unsigned RawVecW = 256;

  // unit boundary: reset stages after the top's synchronizer, and command registers
  localparam int unsigned UnitResetStages = 2;
  localparam int unsigned AccBlockW = 16 * 64;

  // axi4

  typedef logic [AxiAddrW-1:0] axi_addr_t;
  typedef logic [AxiIdW-1:0] axi_id_t;
  typedef logic [AxiDataW-1:0] axi_data_t;
  typedef logic [AxiStrbW-1:0] axi_strb_t;

  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [2:0] AxiSize64B = 3'b110;
  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespExokay = 2'b01;
  localparam logic [1:0] AxiRespSlverr = 2'b10;
  localparam logic [1:0] AxiRespDecerr = 2'b11;

  typedef struct packed {
    axi_id_t    id;
    axi_addr_t  addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic       lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
    logic [3:0] region;
  } axi_ax_t;

  typedef struct packed {
    axi_data_t data;
    axi_strb_t strb;
    logic      last;
  } axi_w_t;

  typedef struct packed {
    axi_id_t    id;
    logic [1:0] resp;
  } axi_b_t;

  typedef struct packed {
    axi_id_t    id;
    axi_data_t  data;
    logic [1:0] resp;
    logic       last;
  } axi_r_t;

  typedef struct packed {
    axi_ax_t ar;
    logic    ar_valid;
    logic    r_ready;
  } axi_rd_req_t;

  typedef struct packed {
    logic   ar_ready;
    axi_r_t r;
    logic   r_valid;
  } axi_rd_rsp_t;

  typedef struct packed {
    axi_ax_t aw;
    logic    aw_valid;
    axi_w_t  w;
    logic    w_valid;
    logic    b_ready;
  } axi_wr_req_t;

  typedef struct packed {
    logic   aw_ready;
    logic   w_ready;
    axi_b_t b;
    logic   b_valid;
  } axi_wr_rsp_t;

  // apb4

  typedef struct packed {
    logic [ApbAddrW-1:0] paddr;
    logic [2:0]          pprot;
    logic                psel;
    logic                penable;
    logic                pwrite;
    logic [ApbDataW-1:0] pwdata;
    logic [3:0]          pstrb;
  } apb_req_t;

  typedef struct packed {
    logic [ApbDataW-1:0] prdata;
    logic                pready;
    logic                pslverr;
  } apb_rsp_t;

  // register map

  localparam logic [31:0] IrzIdValue = 32'h495A_0100;

  localparam logic [ApbAddrW-1:0] RegId = 16'h0000;
  localparam logic [ApbAddrW-1:0] RegConfig = 16'h0004;
  localparam logic [ApbAddrW-1:0] RegStatus = 16'h0008;
  localparam logic [ApbAddrW-1:0] RegIrqStatus = 16'h0010;
  localparam logic [ApbAddrW-1:0] RegIrqEnable = 16'h0014;
  localparam logic [ApbAddrW-1:0] RegErrStatus = 16'h0020;
  localparam logic [ApbAddrW-1:0] RegErrAddrLo = 16'h0024;
  localparam logic [ApbAddrW-1:0] RegErrAddrHi = 16'h0028;
  localparam logic [ApbAddrW-1:0] RegErrClear = 16'h002C;
  localparam logic [ApbAddrW-1:0] RegPerfCyclesLo = 16'h0040;
  localparam logic [ApbAddrW-1:0] RegPerfCyclesHi = 16'h0044;
  localparam logic [ApbAddrW-1:0] RegPerfBusyLo = 16'h0048;
  localparam logic [ApbAddrW-1:0] RegPerfBusyHi = 16'h004C;

  localparam logic [ApbAddrW-1:0] QueueBase = 16'h1000;
  localparam int unsigned QueueStrideLog2 = 8;
  localparam logic [7:0] QRegEnable = 8'h00;
  localparam logic [7:0] QRegWeight = 8'h04;
  localparam logic [7:0] QRegStatus = 8'h08;
  localparam logic [7:0] QRegControl = 8'h0C;
  localparam logic [7:0] QRegDoorbell = 8'h10;
  localparam logic [7:0] QRegHead = 8'h14;
  localparam logic [7:0] QRegTail = 8'h18;
  localparam logic [7:0] QRegSeq = 8'h1C;
  localparam logic [7:0] QRegCplBaseLo = 8'h20;
  localparam logic [7:0] QRegCplBaseHi = 8'h24;
  localparam logic [7:0] QRegCplSize = 8'h28;
  localparam logic [7:0] QRegCplWrite = 8'h2C;
  localparam logic [7:0] QRegCplRead = 8'h30;
  localparam logic [7:0] QRegWordMask = 8'h34;
  localparam logic [7:0] QRegWindow = 8'h80;

  localparam int unsigned IrqErrorBit = 16;
  localparam int unsigned QControlAbortBit = 0;
  localparam int unsigned QControlResumeBit = 1;
  localparam int unsigned MaxCplRecords = 65536;

  typedef enum logic [1:0] {
    QueueDisabled = 2'd0,
    QueueEnabled  = 2'd1,
    QueueHalted   = 2'd2,
    QueueAborting = 2'd3
  } irz_queue_state_e;

  // commands, types, status

  typedef enum logic [7:0] {
    OpNone     = 8'd0,
    OpSpmv     = 8'd1,
    OpSpmm     = 8'd2,
    OpSpgemm   = 8'd3,
    OpSymbolic = 8'd4,
    OpConvert  = 8'd5,
    OpDot      = 8'd6,
    OpAxpy     = 8'd7
  } irz_opcode_e;

  typedef enum logic [3:0] {
    TypeFp64 = 4'd0,
    TypeFp32 = 4'd1,
    TypeBf16 = 4'd2,
    TypeInt8 = 4'd3
  } irz_dtype_e;

  typedef enum logic [3:0] {
    StatusOk            = 4'd0,
    StatusBadDescriptor = 4'd1,
    StatusReadError     = 4'd2,
    StatusWriteError    = 4'd3,
    StatusBounds        = 4'd4,
    StatusBadRowptr     = 4'd5,
    StatusBadColidx     = 4'd6,
    StatusOverflow      = 4'd7,
    StatusAborted       = 4'd8,
    StatusRecordError   = 4'd9
  } irz_status_e;

  localparam int unsigned FlagIrqBit = 0;
  localparam int unsigned FlagToCsrBit = 1;

  // descriptor, 32 little-endian words; word 0 sits in the low bits
  typedef struct packed {
    logic [63:0] cap;
    logic [63:0] c_values;
    logic [63:0] c_colidx;
    logic [63:0] c_rowptr;
    logic [63:0] b_nnz;
    logic [63:0] b_values;
    logic [63:0] b_colidx;
    logic [63:0] b_rowptr;
    logic [63:0] a_nnz;
    logic [63:0] a_values;
    logic [63:0] a_colidx;
    logic [63:0] a_rowptr;
    logic [31:0] reserved7;
    logic [31:0] ldc;
    logic [31:0] ldb;
    logic [31:0] n;
    logic [31:0] k;
    logic [31:0] m;
    logic [31:0] flags;
    logic [15:0] tag;
    logic [3:0]  reserved0;
    logic [3:0]  dtype;
    logic [7:0]  opcode;
  } irz_desc_t;

  // operand aliases of the shared descriptor words
  function automatic logic [63:0] desc_x(irz_desc_t d);
    return d.b_rowptr;
  endfunction

  function automatic logic [63:0] desc_dot_y(irz_desc_t d);
    return d.b_colidx;
  endfunction

  function automatic logic [63:0] desc_alpha(irz_desc_t d);
    return d.b_values;
  endfunction

  function automatic logic [63:0] desc_beta(irz_desc_t d);
    return d.b_nnz;
  endfunction

  function automatic logic [63:0] desc_out(irz_desc_t d);
    return d.c_rowptr;
  endfunction

  // declared output region; limit is the last byte, so no 65-bit sum is needed
  typedef struct packed {
    logic      valid;
    axi_addr_t base;
    axi_addr_t limit;
  } irz_region_t;

  localparam int unsigned NumRegions = 3;

  // dispatched command, held stable from start until the record is issued
  typedef struct packed {
    irz_region_t [NumRegions-1:0] region;
    irz_desc_t                    desc;
    logic [QueueIdxW-1:0]         queue;
    logic [31:0]                  seq;
    logic [BlkDimW-1:0]           mb;
    logic [BlkDimW-1:0]           kb;
    logic [BlkDimW-1:0]           nb;
  } irz_cmd_t;

  // completion record, 8 little-endian words
  typedef struct packed {
    logic [63:0] err_addr;
    logic [63:0] result;
    logic [63:0] count;
    logic        phase;
    logic [4:0]  reserved;
    logic        overflow;
    logic        invalid;
    logic [3:0]  opcode;
    logic [3:0]  status;
    logic [15:0] tag;
    logic [31:0] seq;
  } irz_record_t;

  // error event from a unit to the command processor
  typedef struct packed {
    irz_status_e code;
    axi_addr_t   addr;
  } irz_err_t;

  // read engine client channels

  typedef struct packed {
    axi_addr_t  addr;
    logic [1:0] len;
  } irz_rd_req_t;

  typedef struct packed {
    axi_data_t data;
    logic      last;
    logic      err;
  } irz_rd_rsp_t;

  typedef enum logic [4:0] {
    RdMetaRow   = 5'd0,
    RdMetaIdx   = 5'd1,
    RdSpmvA0    = 5'd2,
    RdSpmvA1    = 5'd3,
    RdSpmvA2    = 5'd4,
    RdSpmvA3    = 5'd5,
    RdGather0   = 5'd6,
    RdGather1   = 5'd7,
    RdYOld      = 5'd8,
    RdMetaB     = 5'd9,
    RdALoad     = 5'd10,
    RdBcache0   = 5'd11,
    RdBcache1   = 5'd12,
    RdBcache2   = 5'd13,
    RdBcache3   = 5'd14,
    RdConvert0  = 5'd15,
    RdConvert1  = 5'd16,
    RdVecX      = 5'd17,
    RdVecY      = 5'd18,
    RdMetaBWalk = 5'd19
  } irz_rd_client_e;

  localparam int unsigned NumRdClients = 20;

  // ids per port at 128 ids; the clients of any one command sum to at most 128. both metadata
  // fetchers use RdMetaRow and RdMetaIdx together, so moving ids between the two keeps every sum.
  function automatic int unsigned rd_quota_base(int unsigned client);
    case (irz_rd_client_e'(client))
      RdMetaRow: return 1;
      RdMetaIdx: return 11;
      RdSpmvA0, RdSpmvA1, RdSpmvA2, RdSpmvA3: return 24;
      RdGather0, RdGather1: return 6;
      RdYOld: return 8;
      RdMetaB, RdMetaBWalk: return 8;
      RdALoad: return 12;
      RdBcache0, RdBcache1, RdBcache2, RdBcache3: return 22;
      RdConvert0, RdConvert1: return 48;
      RdVecX, RdVecY: return 48;
      default: return 0;
    endcase
  endfunction

  function automatic int unsigned rd_quota(irz_cfg_t cfg, int unsigned client);
    int unsigned q;
    q = rd_quota_base(client) * cfg.RdIds / 128;
    return (q == 0) ? 1 : q;
  endfunction

  // order fifo entries of a client, one per id it may hold on any port, and at least the four of
  // the smallest irz_fifo_ram
  function automatic int unsigned rd_order_depth(irz_cfg_t cfg, int unsigned client);
    int unsigned depth;
    depth = cfg.NumRdPorts * rd_quota(cfg, client);
    return (depth < 4) ? 4 : depth;
  endfunction

  // bits of an order fifo entry: port, slot and burst length
  function automatic int unsigned rd_order_width(irz_cfg_t cfg);
    return $clog2(cfg.NumRdPorts) + $clog2(cfg.RdIds) + $clog2(MaxBurstBeats);
  endfunction

  // reorder slots per port at 128 slots. a client always finds its reserve free and may draw past
  // it from the shared rest up to its cap. reserves are dropped where the slots cannot hold two per
  // client, as at IrzTestCfg.
  function automatic int unsigned rd_slot_reserve(irz_cfg_t cfg, int unsigned client);
    if (cfg.RdIds < 2 * NumRdClients) return 0;
    return (irz_rd_client_e'(client) == RdMetaIdx) ? 11 * cfg.RdIds / 128 : 1;
  endfunction

  function automatic int unsigned rd_slot_cap_base(int unsigned client);
    case (irz_rd_client_e'(client))
      RdMetaRow: return 4;
      RdMetaIdx: return 20;
      RdSpmvA0, RdSpmvA1, RdSpmvA2, RdSpmvA3: return 30;
      RdGather0, RdGather1: return 8;
      RdYOld: return 8;
      RdMetaB, RdMetaBWalk: return 12;
      RdALoad: return 16;
      RdBcache0, RdBcache1, RdBcache2, RdBcache3: return 30;
      RdConvert0, RdConvert1: return 64;
      RdVecX, RdVecY: return 64;
      default: return 0;
    endcase
  endfunction

  function automatic int unsigned rd_slot_cap(irz_cfg_t cfg, int unsigned client);
    int unsigned q;
    q = rd_slot_cap_base(client) * cfg.RdIds / 128;
    return (q == 0) ? 1 : q;
  endfunction

  // write engine client channels

  typedef enum logic [1:0] {
    RegionOut0 = 2'd0,
    RegionOut1 = 2'd1,
    RegionOut2 = 2'd2
  } irz_region_e;

  // addr, len and region are taken from the first beat of a burst
  typedef struct packed {
    axi_addr_t   addr;
    logic [1:0]  len;
    irz_region_e region;
    axi_data_t   data;
    axi_strb_t   strb;
    logic        last;
  } irz_wr_beat_t;

  typedef enum logic [2:0] {
    WrSpmvY    = 3'd0,
    WrOutAsm   = 3'd1,
    WrConvert0 = 3'd2,
    WrConvert1 = 3'd3,
    WrVec      = 3'd4
  } irz_wr_client_e;

  localparam int unsigned NumWrClients = 5;

  typedef struct packed {
    axi_addr_t             addr;
    logic [RecordBits-1:0] data;
  } irz_rec_req_t;

  // fp lane pipeline depths
  localparam int unsigned Fp32MulStages = 2;
  localparam int unsigned Fp32AddStages = 3;
  localparam int unsigned Fp64MulStages = 3;
  localparam int unsigned Fp64AddStages = 4;

  // block array, spmv form: x is a 4x1 block in column 0
  localparam int unsigned SpmvUnitCtxW = 5;

  typedef struct packed {
    logic [RawBlockW-1:0]    a;
    logic [RawVecW-1:0]      x;
    logic [3:0]              kmask;
    logic [3:0]              rmask;
    logic [SpmvUnitCtxW-1:0] ctx;
  } irz_spmv_prod_t;

  typedef struct packed {
    logic [RawVecW-1:0]      sum;
    logic [SpmvUnitCtxW-1:0] ctx;
  } irz_spmv_sum_t;

  // accumulator half H in blocks of the command type
  function automatic int unsigned acc_half_blocks(irz_cfg_t cfg, logic fp64);
    return fp64 ? cfg.AccumBlocks / 4 : cfg.AccumBlocks / 2;
  endfunction

  // element and block sizes

  function automatic int unsigned elem_bytes_in(irz_dtype_e t);
    case (t)
      TypeFp64: return 8;
      TypeFp32: return 4;
      TypeBf16: return 2;
      default:  return 1;
    endcase
  endfunction

  function automatic int unsigned elem_bytes_out(irz_dtype_e t);
    return (t == TypeFp64) ? 8 : 4;
  endfunction

  function automatic logic [2:0] elem_shift_in(irz_dtype_e t);
    case (t)
      TypeFp64: return 3'd3;
      TypeFp32: return 3'd2;
      TypeBf16: return 3'd1;
      default:  return 3'd0;
    endcase
  endfunction

  function automatic logic [2:0] elem_shift_out(irz_dtype_e t);
    return (t == TypeFp64) ? 3'd3 : 3'd2;
  endfunction

  function automatic logic [BlkDimW-1:0] blocks_of(logic [DimW-1:0] dim);
    return BlkDimW'((33'(dim) + 33'd3) >> 2);
  endfunction

  // spmv links between the metadata fetcher and the spmv path

  localparam int unsigned SpmvCtxW = 7;
  localparam int unsigned BlkIdxW = 33;
  localparam int unsigned IdxPerBeat = 16;
  localparam int unsigned IdxPosW = 4;
  localparam int unsigned IdxCountW = 7;

  typedef struct packed {
    logic [BlkDimW-1:0] row;
    logic [BlkIdxW-1:0] first;
    logic [BlkIdxW-1:0] count;
  } irz_spmv_row_t;

  // indices first_pos.. of the first beat, count indices over len + 1 beats
  typedef struct packed {
    logic [SpmvCtxW-1:0]  ctx;
    axi_addr_t            addr;
    logic [1:0]           len;
    logic [IdxPosW-1:0]   first_pos;
    logic [IdxCountW-1:0] count;
    logic                 row_start;
  } irz_spmv_idx_req_t;

  typedef struct packed {
    logic [SpmvCtxW-1:0]         ctx;
    logic [IdxPerBeat-1:0][31:0] index;
    logic [IdxPosW-1:0]          first_pos;
    logic [IdxPosW-1:0]          last_pos;
  } irz_spmv_idx_beat_t;

  // finished row sum, and the scaled y elements of a block row
  typedef struct packed {
    logic [BlkDimW-1:0] row;
    logic [RawVecW-1:0] vec;
  } irz_spmv_rowvec_t;

  // block array links: block products, group operand loads, stationary B jobs

  localparam int unsigned BlkRowTagW = 5;
  localparam int unsigned BlkColTagW = 11;
  localparam int unsigned GroupSlots = 16;
  localparam int unsigned GroupSlotW = 4;

  // accumulator address of a C block: half, window row and column block within the panel
  typedef struct packed {
    logic                  half;
    logic [BlkRowTagW-1:0] row;
    logic [BlkColTagW-1:0] col;
  } irz_blk_tag_t;

  // one block product; in spmv form b holds x as four elements from the low bits
  typedef struct packed {
    logic [RawBlockW-1:0] a;
    logic [RawBlockW-1:0] b;
    logic [3:0]           kmask;
    logic [3:0]           rmask;
    logic [3:0]           cmask;
    logic                 spmv;
    irz_blk_tag_t         tag;
  } irz_blk_prod_t;

  // accumulate-type block, 16 elements from the low bits (FP64 16x64, others 16x32)
  typedef struct packed {
    logic [AccBlockW-1:0] sum;
    irz_blk_tag_t         tag;
  } irz_blk_sum_t;

  // one A block into a slot of a group operand buffer; last commits the buffer
  typedef struct packed {
    logic                  group_buf;
    logic [GroupSlotW-1:0] slot;
    logic                  last;
    logic [RawBlockW-1:0]  a;
    logic [3:0]            rmask;
    logic [BlkRowTagW-1:0] row;
  } irz_grp_load_t;

  // B block (k, j) for unit j mod 4 with the group slots that need it; group_done releases the
  // buffer for this unit once its members are issued
  typedef struct packed {
    logic [RawBlockW-1:0]  b;
    logic [3:0]            kmask;
    logic [3:0]            cmask;
    logic [BlkColTagW-1:0] col;
    logic                  half;
    logic                  group_buf;
    logic [GroupSlots-1:0] members;
    logic                  group_done;
  } irz_bjob_t;

  // spgemm and symbolic links

  localparam int unsigned AccAddrW = 11;
  localparam int unsigned WinLogW = 3;
  localparam int unsigned WinRowsW = 6;
  localparam int unsigned WinProductW = 48;

  localparam int unsigned MergeEntries = 1024;

  // one window of up to 32 C block rows, or one panel pass of a single row; column blocks
  // col_base .. col_base + P - 1 with P = H >> wlog map to accumulator slot (row << log2 P) + col
  typedef struct packed {
    logic                half;
    logic [BlkDimW-1:0]  row0;
    logic [WinRowsW-1:0] rows;
    logic [WinLogW-1:0]  wlog;
    logic [BlkDimW-1:0]  col_base;
    logic                first_panel;
    logic                last_panel;
    logic                fifo;
  } irz_gemm_win_t;

  // A value blocks of a window or panel pass, loaded into A buffer half 'half'
  typedef struct packed {
    logic               half;
    logic               fifo;
    logic [BlkIdxW-1:0] first;
    logic [BlkIdxW-1:0] count;
  } irz_gemm_aload_t;

  typedef enum logic [1:0] {
    FeedWinStart = 2'd0,
    FeedMember   = 2'd1,
    FeedWinEnd   = 2'd2
  } irz_gemm_feed_e;

  // ordered dispatcher stream: window start, the members of each k-group in k order, window end
  typedef struct packed {
    irz_gemm_feed_e        kind;
    irz_gemm_win_t         win;
    logic [BlkIdxW-1:0]    pos;
    logic [BlkRowTagW-1:0] row;
    logic                  last;
  } irz_gemm_feed_t;

  // B side of one k-group: block row k of B, its in-panel blocks b_first .. b_first + b_count - 1
  typedef struct packed {
    logic [BlkDimW-1:0] k;
    logic [3:0]         kmask;
    logic [BlkIdxW-1:0] b_first;
    logic [BlkIdxW-1:0] b_count;
  } irz_gemm_kgrp_t;

  // block column of each B block named by the k-group stream, in the same order
  typedef struct packed {
    logic [BlkDimW-1:0] col;
    logic               last;
  } irz_gemm_bcol_t;

  // B block delivered by the cache, last marks the end of its k-group
  typedef struct packed {
    logic [RawBlockW-1:0] b;
    logic [BlkDimW-1:0]   col;
    logic [3:0]           kmask;
    logic                 last;
  } irz_gemm_bblk_t;

  // window control from the dispatcher to the accumulator
  typedef struct packed {
    logic                   finish;
    irz_gemm_win_t          win;
    logic [WinProductW-1:0] products;
  } irz_gemm_wctl_t;

  // window plan inside the metadata fetcher, from the row scan to the k-merge: a window start, the
  // window's A blocks in row order whose B row has blocks, a window end
  typedef enum logic [1:0] {
    PlanWinStart = 2'd0,
    PlanEntry    = 2'd1,
    PlanWinEnd   = 2'd2
  } irz_gemm_plan_e;

  typedef struct packed {
    irz_gemm_plan_e        kind;
    irz_gemm_win_t         win;
    logic [BlkIdxW-1:0]    a_first;
    logic [BlkIdxW-1:0]    a_count;
    logic [BlkRowTagW-1:0] row;
    logic [BlkIdxW-1:0]    pos;
    logic [BlkDimW-1:0]    k;
    logic [BlkIdxW-1:0]    b_first;
    logic [BlkIdxW-1:0]    b_count;
  } irz_gemm_plan_t;

  // drained C block, or a row end with no block
  typedef struct packed {
    logic [BlkDimW-1:0]   row;
    logic [BlkDimW-1:0]   col;
    logic [AccBlockW-1:0] sum;
    logic                 block;
    logic                 row_end;
  } irz_gemm_cblk_t;

  // spmm link: dense B blocks (k, col_first) to (k, col_first + col_count - 1) of one k-group
  typedef struct packed {
    logic [BlkDimW-1:0] k;
    logic [3:0]         kmask;
    logic [BlkDimW-1:0] col_first;
    logic [AccAddrW:0]  col_count;
  } irz_spmm_breq_t;

endpackage
