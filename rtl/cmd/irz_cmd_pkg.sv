package irz_cmd_pkg;

  // rings and the descriptor ram
  localparam int unsigned NumQueues = 16;
  localparam int unsigned QueueW = 4;
  localparam int unsigned RingSlots = 8;
  localparam int unsigned SlotW = 3;
  localparam int unsigned SlotPtrW = SlotW + 1;
  localparam int unsigned RowW = 256;
  localparam int unsigned RowsPerDesc = irz_pkg::DescBits / RowW;
  localparam int unsigned RowIdxW = 2;
  localparam int unsigned LaneIdxW = 3;
  localparam int unsigned WordIdxW = RowIdxW + LaneIdxW;
  localparam int unsigned RamDepth = NumQueues * RingSlots * RowsPerDesc;
  localparam int unsigned RamAddrW = QueueW + SlotW + RowIdxW;

  // completion rings
  localparam int unsigned CplSlotW = 16;
  localparam int unsigned CplSizeW = 17;
  localparam int unsigned CplBaseLsb = 5;
  localparam int unsigned RecDepth = 8;
  localparam int unsigned InflightW = 5;

  localparam int unsigned WeightW = 4;
  localparam int unsigned IrqW = NumQueues + 1;
  // cycles from a start or kill until idle is trusted: the unit's boundary register, its busy
  // flop, the status register at this unit's input and one spare
  localparam int unsigned StartSettle = 4;

  typedef logic [QueueW-1:0] queue_idx_t;

  typedef enum logic [2:0] {
    ApbIdle,
    ApbDecode,
    ApbExec,
    ApbMerge,
    ApbResp
  } apb_state_e;

  typedef enum logic [2:0] {
    SeqIdle,
    SeqFetch,
    SeqCheck,
    SeqRun,
    SeqKill,
    SeqRecord
  } seq_state_e;

  // record contents handed from the sequencer to the record stage
  typedef struct packed {
    queue_idx_t           queue_id;
    logic                 irq;
    logic [31:0]          seq;
    logic [15:0]          tag;
    logic [3:0]           opcode;
    irz_pkg::irz_status_e status;
    logic                 invalid;
    logic                 overflow;
    logic [63:0]          count;
    logic [63:0]          result;
    irz_pkg::axi_addr_t   err_addr;
  } irz_cmd_done_t;

  // issued record waiting for its b response
  typedef struct packed {
    queue_idx_t           queue_id;
    logic                 irq;
    irz_pkg::irz_status_e status;
    irz_pkg::axi_addr_t   err_addr;
    irz_pkg::axi_addr_t   rec_addr;
  } irz_cmd_ack_t;

  function automatic logic is_error_status(irz_pkg::irz_status_e status);
    case (status)
      irz_pkg::StatusBadDescriptor,
      irz_pkg::StatusReadError,
      irz_pkg::StatusWriteError,
      irz_pkg::StatusBounds,
      irz_pkg::StatusBadRowptr,
      irz_pkg::StatusBadColidx:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

endpackage
