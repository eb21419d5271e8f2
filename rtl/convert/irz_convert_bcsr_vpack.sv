module irz_convert_bcsr_vpack (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              clear_i,
    input  logic                  [      1:0] shift_i,
    input  logic                              block_valid_i,
    output logic                              block_ready_o,
    input  irz_pkg::axi_addr_t                block_addr_i,
    input  logic                  [16*64-1:0] block_data_i,
    input  logic                              drain_i,
    output logic                              drained_o,
    // queue 2 p + h holds beats for write port p with address bit 6 equal to h
    output logic                  [      3:0] queue_push_o,
    input  logic                  [      3:0] queue_ready_i,
    input  logic                  [      3:0] queue_empty_i,
    output irz_pkg::irz_wr_beat_t             queue_beat_o [4]
);

  import irz_pkg::*;

  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned PortBit = 8;
  localparam int unsigned Queues = 4;
  localparam int unsigned Slots = 2;
  localparam int unsigned Elements = 16;

  typedef logic [AxiAddrW-1:BeatShift] beat_addr_t;

  logic                           cur_valid_q;
  beat_addr_t                     cur_beat_q;
  axi_data_t                      cur_data_q;
  axi_strb_t                      cur_strb_q;

  logic         [Elements*64-1:0] packed_data;
  beat_addr_t                     block_beat;
  logic                           narrow;
  logic                           wide;
  axi_data_t                      narrow_data;
  axi_strb_t                      narrow_strb;
  logic                           other_beat;
  logic                           take;
  logic                           drain_now;
  logic         [      Slots-1:0] slot_valid;
  irz_wr_beat_t                   slot_beat   [ Slots];
  logic         [            1:0] slot_queue  [ Slots];
  logic                           slots_ready;
  logic         [     Queues-1:0] queue_ready;
  logic         [     Queues-1:0] queue_push;
  irz_wr_beat_t                   queue_in    [Queues];

  // block elements, low e bytes of each slot, packed in element order
  always_comb begin
    packed_data = '0;
    for (int unsigned i = 0; i < Elements; i++) begin
      case (shift_i)
        2'd0: packed_data[8*i+:8] = block_data_i[64*i+:8];
        2'd1: packed_data[16*i+:16] = block_data_i[64*i+:16];
        2'd2: packed_data[32*i+:32] = block_data_i[64*i+:32];
        default: packed_data[64*i+:64] = block_data_i[64*i+:64];
      endcase
    end
  end

  // int8 and bf16 blocks share a beat and are replicated to every slot, with strobes on one
  assign narrow = (shift_i < 2'd2);
  assign wide   = (shift_i == 2'd3);
  always_comb begin
    if (shift_i == 2'd0) begin
      narrow_data = {4{packed_data[127:0]}};
      narrow_strb = axi_strb_t'(16'hFFFF) << {block_addr_i[5:4], 4'd0};
    end else begin
      narrow_data = {2{packed_data[255:0]}};
      narrow_strb = axi_strb_t'(32'hFFFF_FFFF) << {block_addr_i[5], 5'd0};
    end
  end

  assign block_beat = block_addr_i[AxiAddrW-1:BeatShift];
  assign other_beat = cur_valid_q && (block_beat != cur_beat_q);
  assign drain_now  = drain_i && !block_valid_i && cur_valid_q;

  // slot 0 carries the open narrow beat or the first beat of a block, slot 1 the second fp64 beat
  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      slot_beat[slot] = '0;
      slot_beat[slot].len = '0;
      slot_beat[slot].region = RegionOut2;
      slot_beat[slot].last = 1'b1;
      slot_beat[slot].strb = '1;
    end
    if (narrow) begin
      slot_beat[0].addr = {cur_beat_q, BeatShift'(0)};
      slot_beat[0].data = cur_data_q;
      slot_beat[0].strb = cur_strb_q;
      slot_valid[0] = (block_valid_i && other_beat) || drain_now;
    end else begin
      slot_beat[0].addr = {block_beat, BeatShift'(0)};
      slot_beat[0].data = packed_data[511:0];
      slot_valid[0] = block_valid_i;
    end
    slot_beat[1].addr = {block_beat + 1'b1, BeatShift'(0)};
    slot_beat[1].data = packed_data[1023:512];
    slot_valid[1] = block_valid_i && wide;
  end

  // queue index is the write port and beat address bit 6, so the two beats of an fp64 block
  // always land in different queues
  for (genvar slot = 0; slot < Slots; slot++) begin : gen_slot
    assign slot_queue[slot] = {slot_beat[slot].addr[PortBit], slot_beat[slot].addr[BeatShift]};
  end
  assign slots_ready = queue_ready[slot_queue[0]] && (!wide || queue_ready[slot_queue[1]]);

  always_comb begin
    if (narrow) begin
      block_ready_o = !other_beat || queue_ready[slot_queue[0]];
    end else begin
      block_ready_o = slots_ready;
    end
  end
  assign take = block_valid_i && block_ready_o;

  always_comb begin
    for (int unsigned q = 0; q < Queues; q++) begin
      queue_push[q] = 1'b0;
      queue_in[q]   = slot_beat[0];
      if (slot_valid[0] && (slot_queue[0] == 2'(q))) begin
        queue_push[q] = narrow || slots_ready;
      end else if (slot_valid[1] && (slot_queue[1] == 2'(q))) begin
        queue_push[q] = slots_ready;
        queue_in[q]   = slot_beat[1];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
    end else if (clear_i) begin
      cur_valid_q <= 1'b0;
    end else begin
      if (narrow && take) begin
        cur_valid_q <= 1'b1;
      end else if (drain_now && queue_ready[slot_queue[0]]) begin
        cur_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (narrow && take) begin
      cur_beat_q <= block_beat;
      if (other_beat || !cur_valid_q) begin
        cur_data_q <= narrow_data;
        cur_strb_q <= narrow_strb;
      end else begin
        for (int unsigned b = 0; b < BeatBytes; b++) begin
          if (narrow_strb[b]) begin
            cur_data_q[8*b+:8] <= narrow_data[8*b+:8];
          end
        end
        cur_strb_q <= cur_strb_q | narrow_strb;
      end
    end
  end

  // the queues sit with their write port
  assign queue_push_o = queue_push;
  assign queue_beat_o = queue_in;
  assign queue_ready = queue_ready_i;

  assign drained_o = !cur_valid_q && (&queue_empty_i);

`ifndef SYNTHESIS
  block_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      block_valid_i && !block_ready_o |=> block_valid_i && $stable(
      block_addr_i
  ));
  block_aligned_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      block_valid_i |-> (block_addr_i[3:0] == '0) && (narrow || block_addr_i[5:0] == '0));
  strobes_with_beat_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cur_valid_q |-> cur_strb_q != '0);
`endif

endmodule
