module irz_fma_core #(
    parameter int unsigned ExpW = 8,
    parameter int unsigned FracW = 23,
    parameter int unsigned MulStages = 2,
    parameter int unsigned AddStages = 3,
    parameter int unsigned ChunkW = 12,
    localparam int unsigned Width = 1 + ExpW + FracW
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             in_valid_i,
    input  logic             skip_i,
    input  logic [Width-1:0] a_i,
    input  logic [Width-1:0] b_i,
    input  logic [Width-1:0] c_i,
    output logic             out_valid_o,
    output logic [Width-1:0] result_o,
    output logic             invalid_o,
    output logic             overflow_o
);

  // kept as a module in simulation, because 80 inlined copies per block unit make the model too large
  // verilator no_inline_module

  // each stage computes its next value inside its enabled register block, so a simulator skips
  // the datapath of an idle lane

  // significand and window geometry
  localparam int unsigned SigW = FracW + 1;
  localparam int unsigned ProdW = 2 * SigW;
  localparam int unsigned Chunks = (SigW + ChunkW - 1) / ChunkW;
  localparam int unsigned PadW = Chunks * ChunkW;
  localparam int unsigned PartW = 2 * ChunkW;
  localparam int unsigned RowW = PadW + ChunkW;
  localparam int unsigned Guard = 3;
  localparam int unsigned AlignTop = 2 * SigW + 5;
  localparam int unsigned WinW = AlignTop + SigW;
  localparam int unsigned SumW = WinW + 1;
  localparam int unsigned ShiftW = $clog2(WinW + 1);
  localparam int unsigned LzcW = $clog2(SumW + 1);
  localparam int unsigned LzcLeaves = 2 ** LzcW;
  localparam int unsigned ExpIntW = ExpW + 3;
  localparam int unsigned Stages = MulStages + AddStages;

  if (MulStages != 2 && MulStages != 3) begin : gen_mul_stages_check
    $error("irz_fma_core: MulStages must be 2 or 3");
  end

  if (AddStages != 3 && AddStages != 4) begin : gen_add_stages_check
    $error("irz_fma_core: AddStages must be 3 or 4");
  end

  // exponent constants, window bit i weighs 2^(win_exp - Bias - 2 FracW - Guard + i)
  localparam int Bias = 2 ** (ExpW - 1) - 1;
  localparam int ExpAllOnes = 2 ** ExpW - 1;
  localparam int WinExpMin = 1;
  localparam int AddendOffset = SigW + 3;
  localparam int NormOffset = SumW - 2 - 2 * FracW - Guard;

  localparam logic [Width-1:0] CanonicalNan = {1'b0, {ExpW{1'b1}}, 1'b1, {(FracW - 1) {1'b0}}};

  typedef logic signed [ExpIntW-1:0] exp_t;

  typedef struct packed {
    logic sign;
    logic nan;
    logic snan;
    logic infinite;
    logic inf_zero;
    logic zero;
  } prod_class_t;

  typedef struct packed {
    logic [Chunks*Chunks-1:0][PartW-1:0] part;
    exp_t exp;
    prod_class_t cls;
    logic skip;
  } mul_part_t;

  typedef struct packed {
    logic [Chunks-1:0][RowW-1:0] row;
    exp_t exp;
    prod_class_t cls;
    logic skip;
  } mul_row_t;

  typedef struct packed {
    logic [ProdW-1:0] sig;
    exp_t win_exp;
    logic [ShiftW-1:0] shift;
    prod_class_t cls;
    logic skip;
  } prod_t;

  typedef struct packed {
    logic skip;
    logic nan;
    logic infinite;
    logic inf_sign;
    logic invalid;
    logic [Width-1:0] addend;
  } special_t;

  typedef struct packed {
    logic [WinW-1:0] prod;
    logic [WinW-1:0] addend;
    logic eff_sub;
    logic prod_sign;
    logic addend_sign;
    exp_t win_exp;
    special_t spec;
  } align_t;

  typedef struct packed {
    logic [SumW-1:0] mag;
    logic [SumW-1:0] floor_bit;
    logic sign;
    logic zero_sign;
    exp_t top_exp;
    special_t spec;
  } sum_t;

  typedef struct packed {
    logic [SumW-1:0] mag;
    logic [LzcW-1:0] shift;
    logic zero;
    logic sign;
    logic zero_sign;
    exp_t top_exp;
    special_t spec;
  } lead_t;

  typedef struct packed {
    logic [SumW-1:0] norm;
    exp_t exp;
    logic zero;
    logic sign;
    logic zero_sign;
    special_t spec;
  } norm_t;

  typedef struct packed {
    logic [Width-1:0] result;
    logic invalid;
    logic overflow;
  } out_t;

  typedef struct packed {
    logic [PadW-1:0] sig;
    exp_t eff_exp;
    logic nan;
    logic snan;
    logic infinite;
    logic zero;
  } operand_t;

  // operand fields
  function automatic operand_t operand_of(logic [Width-2:0] magnitude);
    operand_t operand;
    logic [ExpW-1:0] exp_bits;
    logic [FracW-1:0] frac;
    exp_bits = magnitude[Width-2-:ExpW];
    frac = magnitude[FracW-1:0];
    operand.sig = PadW'({|exp_bits, frac});
    operand.nan = (&exp_bits) & (|frac);
    operand.snan = operand.nan & ~frac[FracW-1];
    operand.infinite = (&exp_bits) & ~(|frac);
    operand.zero = ~(|magnitude);
    operand.eff_exp = (exp_bits == '0) ? exp_t'(1) : exp_t'({1'b0, exp_bits});
    return operand;
  endfunction

  // partial products
  function automatic mul_part_t part_of(logic [Width-1:0] a, logic [Width-1:0] b, logic skip);
    mul_part_t part;
    operand_t  a_op;
    operand_t  b_op;
    a_op = operand_of(a[Width-2:0]);
    b_op = operand_of(b[Width-2:0]);
    for (int unsigned i = 0; i < Chunks; i++) begin
      for (int unsigned j = 0; j < Chunks; j++) begin
        part.part[i*Chunks+j] =
            PartW'(a_op.sig[i*ChunkW+:ChunkW]) * PartW'(b_op.sig[j*ChunkW+:ChunkW]);
      end
    end
    part.exp = a_op.eff_exp + b_op.eff_exp - exp_t'(Bias);
    part.cls.sign = a[Width-1] ^ b[Width-1];
    part.cls.nan = a_op.nan | b_op.nan;
    part.cls.snan = a_op.snan | b_op.snan;
    part.cls.infinite = (a_op.infinite | b_op.infinite) & ~(a_op.nan | b_op.nan);
    part.cls.inf_zero = (a_op.infinite & b_op.zero) | (a_op.zero & b_op.infinite);
    part.cls.zero = a_op.zero | b_op.zero;
    part.skip = skip;
    return part;
  endfunction

  // row sums of the three-stage multiplier
  function automatic mul_row_t rows_of(mul_part_t part);
    mul_row_t rows;
    for (int unsigned i = 0; i < Chunks; i++) begin
      rows.row[i] = '0;
      for (int unsigned j = 0; j < Chunks; j++) begin
        rows.row[i] = rows.row[i] + (RowW'(part.part[i*Chunks+j]) << (j * ChunkW));
      end
    end
    rows.exp  = part.exp;
    rows.cls  = part.cls;
    rows.skip = part.skip;
    return rows;
  endfunction

  // a tiny product is shifted right so the window never needs a right shift after the add
  function automatic prod_t prod_of(logic [ProdW-1:0] sig, exp_t exp, prod_class_t cls, logic skip);
    prod_t prod;
    exp_t  deficit;
    deficit = exp_t'(WinExpMin) - exp;
    prod.sig = sig;
    prod.cls = cls;
    prod.skip = skip;
    prod.win_exp = exp;
    prod.shift = '0;
    if (cls.zero) begin
      prod.win_exp = exp_t'(WinExpMin);
    end else if (deficit > 0) begin
      prod.win_exp = exp_t'(WinExpMin);
      prod.shift   = (deficit > exp_t'(WinW)) ? ShiftW'(WinW) : ShiftW'(deficit);
    end
    return prod;
  endfunction

  function automatic prod_t prod_of_parts(mul_part_t part);
    logic [ProdW-1:0] sig;
    sig = '0;
    for (int unsigned i = 0; i < Chunks; i++) begin
      for (int unsigned j = 0; j < Chunks; j++) begin
        sig = sig + ProdW'((2 * PadW)'(part.part[i*Chunks+j]) << ((i + j) * ChunkW));
      end
    end
    return prod_of(sig, part.exp, part.cls, part.skip);
  endfunction

  function automatic prod_t prod_of_rows(mul_row_t rows);
    logic [ProdW-1:0] sig;
    sig = '0;
    for (int unsigned i = 0; i < Chunks; i++) begin
      sig = sig + ProdW'((2 * PadW)'(rows.row[i]) << (i * ChunkW));
    end
    return prod_of(sig, rows.exp, rows.cls, rows.skip);
  endfunction

  // align addend and product, window bit 0 stands for everything at or below it
  function automatic align_t align_of(prod_t prod, logic [Width-1:0] c);
    align_t align;
    logic c_sign;
    logic [ExpW-1:0] c_exp;
    logic [FracW-1:0] c_frac;
    logic [SigW-1:0] c_sig;
    logic c_nan;
    logic c_snan;
    logic c_inf;
    exp_t c_eff_exp;
    exp_t addend_far_exp;
    exp_t addend_dist;
    logic addend_dom;
    logic [ShiftW-1:0] addend_shift;
    logic [2*WinW-1:0] addend_wide;
    logic [2*WinW-1:0] prod_wide;
    logic [WinW-1:0] prod_place;
    logic eff_sub;
    logic inf_diff;

    c_sign = c[Width-1];
    c_exp = c[Width-2-:ExpW];
    c_frac = c[FracW-1:0];
    c_sig = {|c_exp, c_frac};
    c_nan = (&c_exp) & (|c_frac);
    c_snan = c_nan & ~c_frac[FracW-1];
    c_inf = (&c_exp) & ~(|c_frac);
    c_eff_exp = (c_exp == '0) ? exp_t'(1) : exp_t'({1'b0, c_exp});

    eff_sub = prod.cls.sign ^ c_sign;
    addend_far_exp = c_eff_exp - exp_t'(AddendOffset);
    addend_dist = exp_t'(AddendOffset) + prod.win_exp - c_eff_exp;
    addend_dom = addend_far_exp > prod.win_exp;
    if (addend_dom) begin
      addend_shift = '0;
    end else if (addend_dist > exp_t'(WinW)) begin
      addend_shift = ShiftW'(WinW);
    end else begin
      addend_shift = ShiftW'(addend_dist);
    end

    addend_wide = {c_sig, {(2 * WinW - SigW) {1'b0}}} >> addend_shift;
    prod_place = {{(WinW - ProdW - Guard) {1'b0}}, prod.sig, {Guard{1'b0}}};
    prod_wide = {prod_place, {WinW{1'b0}}} >> prod.shift;

    align.addend = addend_wide[2*WinW-1:WinW];
    align.addend[0] = addend_wide[WinW] | (|addend_wide[WinW-1:0]);
    if (addend_dom) begin
      align.prod = {{(WinW - 1) {1'b0}}, ~prod.cls.zero};
      align.win_exp = addend_far_exp;
    end else begin
      align.prod = prod_wide[2*WinW-1:WinW];
      align.prod[0] = prod_wide[WinW] | (|prod_wide[WinW-1:0]);
      align.win_exp = prod.win_exp;
    end
    align.eff_sub = eff_sub;
    align.prod_sign = prod.cls.sign;
    align.addend_sign = c_sign;

    // special operands
    inf_diff = prod.cls.infinite & c_inf & eff_sub;
    align.spec.skip = prod.skip;
    align.spec.nan = prod.cls.nan | c_nan | prod.cls.inf_zero | inf_diff;
    align.spec.infinite = prod.cls.infinite | c_inf;
    align.spec.inf_sign = prod.cls.infinite ? prod.cls.sign : c_sign;
    align.spec.invalid = prod.cls.snan | c_snan | prod.cls.inf_zero | inf_diff;
    align.spec.addend = c;
    return align;
  endfunction

  // add
  function automatic sum_t sum_of(align_t align);
    sum_t sum;
    logic [SumW:0] prod_first;
    logic [SumW-1:0] addend_first;
    exp_t floor_limit;
    prod_first = {2'b00, align.prod} +
        ({2'b00, align.addend} ^ {(SumW + 1) {align.eff_sub}}) + (SumW + 1)'(align.eff_sub);
    addend_first = {1'b0, align.addend} - {1'b0, align.prod};
    if (align.eff_sub && prod_first[SumW]) begin
      sum.mag  = addend_first;
      sum.sign = align.addend_sign;
    end else begin
      sum.mag  = prod_first[SumW-1:0];
      sum.sign = align.prod_sign;
    end

    // the floor bit stops normalization at the subnormal exponent
    floor_limit = align.win_exp + exp_t'(NormOffset);
    sum.floor_bit = (floor_limit < exp_t'(SumW)) ? (SumW'(1) << (SumW - 1 - int'(floor_limit))) : '0;
    sum.zero_sign = align.eff_sub ? 1'b0 : align.prod_sign;
    sum.top_exp = floor_limit + exp_t'(1);
    sum.spec = align.spec;
    return sum;
  endfunction

  // leading zeros by a pairwise tree, a one below the lsb bounds the count at SumW
  function automatic logic [LzcW-1:0] lead_zeros(logic [SumW-1:0] data);
    logic [LzcLeaves-1:0] padded;
    logic [LzcLeaves-1:0] node_valid;
    logic [LzcLeaves-1:0][LzcW-1:0] node_count;
    padded = LzcLeaves'({data, 1'b1}) << (LzcLeaves - SumW - 1);
    for (int unsigned n = 0; n < LzcLeaves; n++) begin
      node_valid[n] = padded[LzcLeaves-1-n];
      node_count[n] = '0;
    end
    for (int unsigned l = 1; l <= LzcW; l++) begin
      for (int unsigned n = 0; n < (LzcLeaves >> l); n++) begin
        node_count[n] = node_valid[2*n] ? node_count[2*n] :
            (node_count[2*n+1] | LzcW'(2 ** (l - 1)));
        node_valid[n] = node_valid[2*n] | node_valid[2*n+1];
      end
    end
    return node_count[0];
  endfunction

  function automatic lead_t lead_of(sum_t sum);
    lead_t lead;
    lead.shift = lead_zeros(sum.mag | sum.floor_bit);
    lead.mag = sum.mag;
    lead.zero = ~(|sum.mag);
    lead.sign = sum.sign;
    lead.zero_sign = sum.zero_sign;
    lead.top_exp = sum.top_exp;
    lead.spec = sum.spec;
    return lead;
  endfunction

  // normalize
  function automatic norm_t norm_of(lead_t lead);
    norm_t norm;
    norm.norm = lead.mag << lead.shift;
    norm.exp = lead.top_exp - exp_t'({1'b0, lead.shift});
    norm.zero = lead.zero;
    norm.sign = lead.sign;
    norm.zero_sign = lead.zero_sign;
    norm.spec = lead.spec;
    return norm;
  endfunction

  // round to nearest even
  function automatic out_t out_of(norm_t norm);
    out_t out;
    logic [ExpW-1:0] exp_field;
    logic [ExpW+FracW-1:0] rounded;
    logic round_bit;
    logic sticky;
    logic lsb;
    logic round_up;
    logic exp_huge;
    logic overflow;
    lsb = norm.norm[SumW-1-FracW];
    round_bit = norm.norm[SumW-2-FracW];
    sticky = |norm.norm[SumW-3-FracW:0];
    round_up = round_bit & (sticky | lsb);
    exp_field = norm.norm[SumW-1] ? norm.exp[ExpW-1:0] : '0;
    exp_huge = norm.norm[SumW-1] & (norm.exp >= exp_t'(ExpAllOnes));
    rounded = {exp_field, norm.norm[SumW-2-:FracW]} + (ExpW + FracW)'(round_up);
    overflow = exp_huge | (&rounded[ExpW+FracW-1:FracW]);

    out.invalid = 1'b0;
    out.overflow = 1'b0;
    if (norm.spec.skip) begin
      out.result = norm.spec.addend;
    end else if (norm.spec.nan) begin
      out.result  = CanonicalNan;
      out.invalid = norm.spec.invalid;
    end else if (norm.spec.infinite) begin
      out.result = {norm.spec.inf_sign, {ExpW{1'b1}}, {FracW{1'b0}}};
    end else if (norm.zero) begin
      out.result = {norm.zero_sign, {(Width - 1) {1'b0}}};
    end else if (overflow) begin
      out.result   = {norm.sign, {ExpW{1'b1}}, {FracW{1'b0}}};
      out.overflow = 1'b1;
    end else begin
      out.result = {norm.sign, rounded};
    end
    return out;
  endfunction

  // pipeline, data flops load only behind a valid stage
  logic [Stages-1:0] valid_q;
  mul_part_t part_q;
  prod_t prod_q;
  align_t align_q;
  out_t out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], in_valid_i};
    end
  end

  // multiply
  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      part_q <= part_of(a_i, b_i, skip_i);
    end
  end

  if (MulStages == 3) begin : g_mul_rows
    mul_row_t row_q;

    always_ff @(posedge clk_i) begin
      if (valid_q[0]) begin
        row_q <= rows_of(part_q);
      end
      if (valid_q[1]) begin
        prod_q <= prod_of_rows(row_q);
      end
    end
  end else begin : g_mul_flat
    always_ff @(posedge clk_i) begin
      if (valid_q[0]) begin
        prod_q <= prod_of_parts(part_q);
      end
    end
  end

  // align, the addend joins here
  always_ff @(posedge clk_i) begin
    if (valid_q[MulStages-1]) begin
      align_q <= align_of(prod_q, c_i);
    end
  end

  // add, normalize and round
  if (AddStages == 4) begin : g_add4
    sum_t  sum_q;
    norm_t norm_q;

    always_ff @(posedge clk_i) begin
      if (valid_q[MulStages]) begin
        sum_q <= sum_of(align_q);
      end
      if (valid_q[MulStages+1]) begin
        norm_q <= norm_of(lead_of(sum_q));
      end
      if (valid_q[MulStages+2]) begin
        out_q <= out_of(norm_q);
      end
    end
  end else begin : g_add3
    lead_t lead_q;

    always_ff @(posedge clk_i) begin
      if (valid_q[MulStages]) begin
        lead_q <= lead_of(sum_of(align_q));
      end
      if (valid_q[MulStages+1]) begin
        out_q <= out_of(norm_of(lead_q));
      end
    end
  end

  assign out_valid_o = valid_q[Stages-1];
  assign result_o    = out_q.result;
  assign invalid_o   = out_valid_o & out_q.invalid;
  assign overflow_o  = out_valid_o & out_q.overflow;

`ifndef SYNTHESIS
  flags_need_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (invalid_o || overflow_o) |-> out_valid_o);
  invalid_gives_nan_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) invalid_o |-> result_o == CanonicalNan);
  overflow_gives_inf_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      overflow_o |-> result_o[Width-2:0] == {{ExpW{1'b1}}, {FracW{1'b0}}});
`endif

endmodule
