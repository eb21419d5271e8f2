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
  localparam int unsigned ExpIntW = ExpW + 3;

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

  // unpack a and b
  logic [ExpW-1:0] a_exp, b_exp;
  logic [FracW-1:0] a_frac, b_frac;
  logic [PadW-1:0] a_sig, b_sig;
  logic a_nan, b_nan, a_snan, b_snan, a_inf, b_inf, a_zero, b_zero;
  exp_t a_eff_exp, b_eff_exp;
  mul_part_t part_d, part_q;
  logic part_valid;

  assign a_exp = a_i[Width-2-:ExpW];
  assign b_exp = b_i[Width-2-:ExpW];
  assign a_frac = a_i[FracW-1:0];
  assign b_frac = b_i[FracW-1:0];
  assign a_sig = PadW'({|a_exp, a_frac});
  assign b_sig = PadW'({|b_exp, b_frac});
  assign a_nan = (&a_exp) & (|a_frac);
  assign b_nan = (&b_exp) & (|b_frac);
  assign a_snan = a_nan & ~a_frac[FracW-1];
  assign b_snan = b_nan & ~b_frac[FracW-1];
  assign a_inf = (&a_exp) & ~(|a_frac);
  assign b_inf = (&b_exp) & ~(|b_frac);
  assign a_zero = ~(|a_i[Width-2:0]);
  assign b_zero = ~(|b_i[Width-2:0]);
  assign a_eff_exp = (a_exp == '0) ? exp_t'(1) : exp_t'({1'b0, a_exp});
  assign b_eff_exp = (b_exp == '0) ? exp_t'(1) : exp_t'({1'b0, b_exp});

  // partial products
  for (genvar i = 0; i < Chunks; i++) begin : g_part_row
    for (genvar j = 0; j < Chunks; j++) begin : g_part_col
      assign part_d.part[i*Chunks+j] =
          PartW'(a_sig[i*ChunkW+:ChunkW]) * PartW'(b_sig[j*ChunkW+:ChunkW]);
    end
  end

  assign part_d.exp = a_eff_exp + b_eff_exp - exp_t'(Bias);
  assign part_d.cls.sign = a_i[Width-1] ^ b_i[Width-1];
  assign part_d.cls.nan = a_nan | b_nan;
  assign part_d.cls.snan = a_snan | b_snan;
  assign part_d.cls.infinite = (a_inf | b_inf) & ~(a_nan | b_nan);
  assign part_d.cls.inf_zero = (a_inf & b_zero) | (a_zero & b_inf);
  assign part_d.cls.zero = a_zero | b_zero;
  assign part_d.skip = skip_i;

  irz_arith_delay #(
      .T(mul_part_t),
      .Depth(1)
  ) u_part_reg (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(in_valid_i),
      .data_i (part_d),
      .valid_o(part_valid),
      .data_o (part_q)
  );

  // sum partial products
  logic [ProdW-1:0] prod_sig;
  exp_t prod_exp;
  prod_class_t prod_cls;
  logic prod_skip;
  logic prod_valid_d;

  if (MulStages == 3) begin : g_mul_rows
    mul_row_t row_d, row_q;

    always_comb begin
      for (int unsigned i = 0; i < Chunks; i++) begin
        row_d.row[i] = '0;
        for (int unsigned j = 0; j < Chunks; j++) begin
          row_d.row[i] = row_d.row[i] + (RowW'(part_q.part[i*Chunks+j]) << (j * ChunkW));
        end
      end
    end

    assign row_d.exp  = part_q.exp;
    assign row_d.cls  = part_q.cls;
    assign row_d.skip = part_q.skip;

    irz_arith_delay #(
        .T(mul_row_t),
        .Depth(1)
    ) u_row_reg (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(part_valid),
        .data_i (row_d),
        .valid_o(prod_valid_d),
        .data_o (row_q)
    );

    always_comb begin
      prod_sig = '0;
      for (int unsigned i = 0; i < Chunks; i++) begin
        prod_sig = prod_sig + ProdW'((2 * PadW)'(row_q.row[i]) << (i * ChunkW));
      end
    end

    assign prod_exp  = row_q.exp;
    assign prod_cls  = row_q.cls;
    assign prod_skip = row_q.skip;
  end else begin : g_mul_flat
    always_comb begin
      prod_sig = '0;
      for (int unsigned i = 0; i < Chunks; i++) begin
        for (int unsigned j = 0; j < Chunks; j++) begin
          prod_sig = prod_sig + ProdW'((2 * PadW)'(part_q.part[i*Chunks+j]) << ((i + j) * ChunkW));
        end
      end
    end

    assign prod_valid_d = part_valid;
    assign prod_exp = part_q.exp;
    assign prod_cls = part_q.cls;
    assign prod_skip = part_q.skip;
  end

  // a tiny product is shifted right so the window never needs a right shift after the add
  prod_t prod_d, prod_q;
  logic prod_valid;
  exp_t prod_deficit;

  assign prod_deficit = exp_t'(WinExpMin) - prod_exp;
  assign prod_d.sig   = prod_sig;
  assign prod_d.cls   = prod_cls;
  assign prod_d.skip  = prod_skip;

  always_comb begin
    prod_d.win_exp = prod_exp;
    prod_d.shift   = '0;
    if (prod_cls.zero) begin
      prod_d.win_exp = exp_t'(WinExpMin);
    end else if (prod_deficit > 0) begin
      prod_d.win_exp = exp_t'(WinExpMin);
      prod_d.shift   = (prod_deficit > exp_t'(WinW)) ? ShiftW'(WinW) : ShiftW'(prod_deficit);
    end
  end

  irz_arith_delay #(
      .T(prod_t),
      .Depth(1)
  ) u_prod_reg (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(prod_valid_d),
      .data_i (prod_d),
      .valid_o(prod_valid),
      .data_o (prod_q)
  );

  // unpack c
  logic [ ExpW-1:0] c_exp;
  logic [FracW-1:0] c_frac;
  logic [ SigW-1:0] c_sig;
  logic c_sign, c_nan, c_snan, c_inf;
  exp_t c_eff_exp;

  assign c_sign = c_i[Width-1];
  assign c_exp = c_i[Width-2-:ExpW];
  assign c_frac = c_i[FracW-1:0];
  assign c_sig = {|c_exp, c_frac};
  assign c_nan = (&c_exp) & (|c_frac);
  assign c_snan = c_nan & ~c_frac[FracW-1];
  assign c_inf = (&c_exp) & ~(|c_frac);
  assign c_eff_exp = (c_exp == '0) ? exp_t'(1) : exp_t'({1'b0, c_exp});

  // align addend and product
  align_t align_d, align_q;
  logic align_valid;
  exp_t addend_far_exp, addend_dist;
  logic addend_dom;
  logic [ShiftW-1:0] addend_shift;
  logic [2*WinW-1:0] addend_wide, prod_wide;
  logic [WinW-1:0] prod_place;
  logic eff_sub, inf_diff;

  assign eff_sub = prod_q.cls.sign ^ c_sign;
  assign addend_far_exp = c_eff_exp - exp_t'(AddendOffset);
  assign addend_dist = exp_t'(AddendOffset) + prod_q.win_exp - c_eff_exp;
  assign addend_dom = addend_far_exp > prod_q.win_exp;

  always_comb begin
    if (addend_dom) begin
      addend_shift = '0;
    end else if (addend_dist > exp_t'(WinW)) begin
      addend_shift = ShiftW'(WinW);
    end else begin
      addend_shift = ShiftW'(addend_dist);
    end
  end

  assign addend_wide = {c_sig, {(2 * WinW - SigW) {1'b0}}} >> addend_shift;
  assign prod_place  = {{(WinW - ProdW - Guard) {1'b0}}, prod_q.sig, {Guard{1'b0}}};
  assign prod_wide   = {prod_place, {WinW{1'b0}}} >> prod_q.shift;

  // window bit 0 stands for everything at or below it
  always_comb begin
    align_d.addend = addend_wide[2*WinW-1:WinW];
    align_d.addend[0] = addend_wide[WinW] | (|addend_wide[WinW-1:0]);
    if (addend_dom) begin
      align_d.prod = {{(WinW - 1) {1'b0}}, ~prod_q.cls.zero};
      align_d.win_exp = addend_far_exp;
    end else begin
      align_d.prod = prod_wide[2*WinW-1:WinW];
      align_d.prod[0] = prod_wide[WinW] | (|prod_wide[WinW-1:0]);
      align_d.win_exp = prod_q.win_exp;
    end
  end

  assign align_d.eff_sub = eff_sub;
  assign align_d.prod_sign = prod_q.cls.sign;
  assign align_d.addend_sign = c_sign;

  // special operands
  assign inf_diff = prod_q.cls.infinite & c_inf & eff_sub;
  assign align_d.spec.skip = prod_q.skip;
  assign align_d.spec.nan = prod_q.cls.nan | c_nan | prod_q.cls.inf_zero | inf_diff;
  assign align_d.spec.infinite = prod_q.cls.infinite | c_inf;
  assign align_d.spec.inf_sign = prod_q.cls.infinite ? prod_q.cls.sign : c_sign;
  assign align_d.spec.invalid = prod_q.cls.snan | c_snan | prod_q.cls.inf_zero | inf_diff;
  assign align_d.spec.addend = c_i;

  irz_arith_delay #(
      .T(align_t),
      .Depth(1)
  ) u_align_reg (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(prod_valid),
      .data_i (align_d),
      .valid_o(align_valid),
      .data_o (align_q)
  );

  // add
  sum_t sum_d, sum_q;
  logic sum_valid;
  logic [SumW:0] sum_prod_first;
  logic [SumW-1:0] sum_addend_first;
  exp_t floor_limit;

  assign sum_prod_first = {2'b00, align_q.prod} +
      ({2'b00, align_q.addend} ^ {(SumW + 1) {align_q.eff_sub}}) + (SumW + 1)'(align_q.eff_sub);
  assign sum_addend_first = {1'b0, align_q.addend} - {1'b0, align_q.prod};

  always_comb begin
    if (align_q.eff_sub && sum_prod_first[SumW]) begin
      sum_d.mag  = sum_addend_first;
      sum_d.sign = align_q.addend_sign;
    end else begin
      sum_d.mag  = sum_prod_first[SumW-1:0];
      sum_d.sign = align_q.prod_sign;
    end
  end

  // the floor bit stops normalization at the subnormal exponent
  assign floor_limit = align_q.win_exp + exp_t'(NormOffset);
  assign sum_d.floor_bit = (floor_limit < exp_t'(SumW)) ?
      (SumW'(1) << (SumW - 1 - int'(floor_limit))) : '0;
  assign sum_d.zero_sign = align_q.eff_sub ? 1'b0 : align_q.prod_sign;
  assign sum_d.top_exp = floor_limit + exp_t'(1);
  assign sum_d.spec = align_q.spec;

  irz_arith_delay #(
      .T(sum_t),
      .Depth((AddStages == 4) ? 1 : 0)
  ) u_sum_reg (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(align_valid),
      .data_i (sum_d),
      .valid_o(sum_valid),
      .data_o (sum_q)
  );

  // leading zeros
  lead_t lead_d, lead_q;
  logic lead_valid;

  irz_lzc #(
      .Width(SumW)
  ) u_lzc (
      .data_i (sum_q.mag | sum_q.floor_bit),
      .count_o(lead_d.shift)
  );

  assign lead_d.mag = sum_q.mag;
  assign lead_d.zero = ~(|sum_q.mag);
  assign lead_d.sign = sum_q.sign;
  assign lead_d.zero_sign = sum_q.zero_sign;
  assign lead_d.top_exp = sum_q.top_exp;
  assign lead_d.spec = sum_q.spec;

  irz_arith_delay #(
      .T(lead_t),
      .Depth((AddStages == 3) ? 1 : 0)
  ) u_lead_reg (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(sum_valid),
      .data_i (lead_d),
      .valid_o(lead_valid),
      .data_o (lead_q)
  );

  // normalize
  norm_t norm_d, norm_q;
  logic norm_valid;

  assign norm_d.norm = lead_q.mag << lead_q.shift;
  assign norm_d.exp = lead_q.top_exp - exp_t'({1'b0, lead_q.shift});
  assign norm_d.zero = lead_q.zero;
  assign norm_d.sign = lead_q.sign;
  assign norm_d.zero_sign = lead_q.zero_sign;
  assign norm_d.spec = lead_q.spec;

  irz_arith_delay #(
      .T(norm_t),
      .Depth((AddStages == 4) ? 1 : 0)
  ) u_norm_reg (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(lead_valid),
      .data_i (norm_d),
      .valid_o(norm_valid),
      .data_o (norm_q)
  );

  // round to nearest even
  out_t out_d, out_q;
  logic [ExpW-1:0] exp_field;
  logic [ExpW+FracW-1:0] rounded;
  logic round_bit, sticky, lsb, round_up, exp_huge, overflow;

  assign lsb = norm_q.norm[SumW-1-FracW];
  assign round_bit = norm_q.norm[SumW-2-FracW];
  assign sticky = |norm_q.norm[SumW-3-FracW:0];
  assign round_up = round_bit & (sticky | lsb);
  assign exp_field = norm_q.norm[SumW-1] ? norm_q.exp[ExpW-1:0] : '0;
  assign exp_huge = norm_q.norm[SumW-1] & (norm_q.exp >= exp_t'(ExpAllOnes));
  assign rounded = {exp_field, norm_q.norm[SumW-2-:FracW]} + (ExpW + FracW)'(round_up);
  assign overflow = exp_huge | (&rounded[ExpW+FracW-1:FracW]);

  always_comb begin
    out_d.invalid  = 1'b0;
    out_d.overflow = 1'b0;
    if (norm_q.spec.skip) begin
      out_d.result = norm_q.spec.addend;
    end else if (norm_q.spec.nan) begin
      out_d.result  = CanonicalNan;
      out_d.invalid = norm_q.spec.invalid;
    end else if (norm_q.spec.infinite) begin
      out_d.result = {norm_q.spec.inf_sign, {ExpW{1'b1}}, {FracW{1'b0}}};
    end else if (norm_q.zero) begin
      out_d.result = {norm_q.zero_sign, {(Width - 1) {1'b0}}};
    end else if (overflow) begin
      out_d.result   = {norm_q.sign, {ExpW{1'b1}}, {FracW{1'b0}}};
      out_d.overflow = 1'b1;
    end else begin
      out_d.result = {norm_q.sign, rounded};
    end
  end

  irz_arith_delay #(
      .T(out_t),
      .Depth(1)
  ) u_out_reg (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(norm_valid),
      .data_i (out_d),
      .valid_o(out_valid_o),
      .data_o (out_q)
  );

  assign result_o   = out_q.result;
  assign invalid_o  = out_valid_o & out_q.invalid;
  assign overflow_o = out_valid_o & out_q.overflow;

`ifndef SYNTHESIS
  initial begin
    assert (MulStages == 2 || MulStages == 3)
    else $fatal(1, "MulStages must be 2 or 3");
    assert (AddStages == 3 || AddStages == 4)
    else $fatal(1, "AddStages must be 3 or 4");
  end

  flags_need_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (invalid_o || overflow_o) |-> out_valid_o);
  invalid_gives_nan_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) invalid_o |-> result_o == CanonicalNan);
  overflow_gives_inf_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      overflow_o |-> result_o[Width-2:0] == {{ExpW{1'b1}}, {FracW{1'b0}}});
`endif

endmodule
