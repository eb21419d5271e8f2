package irz_wr_engine_pkg;

  // staging and queue sizes per port
  localparam int unsigned BeatBufDepth = 32;
  localparam int unsigned AwQueueDepth = 8;
  localparam int unsigned WOutDepth = 3;
  localparam int unsigned RecOutstanding = 16;

  // idle cycles a data burst is held for a following burst that continues it
  localparam int unsigned MergeHold = 8;

  // aw attributes
  localparam irz_pkg::axi_id_t WrAxiId = '0;
  localparam logic [3:0] WrAxiCache = 4'b0011;
  localparam logic [2:0] WrAxiProt = 3'b000;

  // staging word padded to whole 32x46 regfile slices
  localparam int unsigned StageWordW = 598;

  localparam int unsigned BeatIdxW = 2;
  localparam int unsigned ByteIdxW = $clog2(irz_pkg::BeatBytes);
  localparam int unsigned GranuleLog2 = $clog2(irz_pkg::GranuleBytes);

  // beat on its way from the port arbiter to the staging buffer
  typedef struct packed {
    logic                 rec;
    logic                 abandon;
    logic                 last;
    logic                 crosses;
    logic [BeatIdxW-1:0]  index;
    logic [BeatIdxW-1:0]  len;
    irz_pkg::irz_region_e region;
    irz_pkg::axi_addr_t   burst_addr;
    irz_pkg::axi_data_t   data;
    irz_pkg::axi_strb_t   strb;
  } irz_wr_stage_t;

  // burst waiting for its b response, padded to one 64-bit regfile word
  localparam int unsigned LineW = irz_pkg::AxiAddrW - ByteIdxW;

  typedef struct packed {
    logic                rec;
    logic [63-LineW-1:0] pad;
    logic [LineW-1:0]    line;
  } irz_wr_tag_t;

  // a beat without strobes gives its last byte here and its first byte in last_strobe, so the
  // region check passes it only when one of its bytes lies inside the region
  function automatic logic [ByteIdxW-1:0] first_strobe(irz_pkg::axi_strb_t strb);
    logic [ByteIdxW-1:0] index;
    index = '1;
    for (int i = irz_pkg::BeatBytes - 1; i >= 0; i--) begin
      if (strb[i]) begin
        index = ByteIdxW'(i);
      end
    end
    return index;
  endfunction

  function automatic logic [ByteIdxW-1:0] last_strobe(irz_pkg::axi_strb_t strb);
    logic [ByteIdxW-1:0] index;
    index = '0;
    for (int i = 0; i < irz_pkg::BeatBytes; i++) begin
      if (strb[i]) begin
        index = ByteIdxW'(i);
      end
    end
    return index;
  endfunction

endpackage
