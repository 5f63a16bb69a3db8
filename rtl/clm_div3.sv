module clm_div3 #(
    parameter int WIDTH = 49
) (
    input logic i_clk,
    input logic i_advance,

    // stage 2
    input  logic             i_by3,
    input  logic [WIDTH-1:0] i_dividend,
    input  logic [WIDTH-1:0] i_addend,
    output logic [      1:0] o_residue,

    // stage 3
    output logic [WIDTH-1:0] o_quotient
);

  localparam int DIGITS = (WIDTH + 1) >> 1;
  localparam int TREE_LEAVES = 1 << $clog2(DIGITS);
  localparam int PAD_W = 2 * DIGITS;

  function automatic logic [1:0] mod3_add(input logic [1:0] a, input logic [1:0] b);
    logic [2:0] total;
    total = {1'b0, a} + {1'b0, b};
    return (total >= 3'd3) ? 2'(total - 3'd3) : total[1:0];
  endfunction

  // radix-4 digits, and 4 is 1 mod 3
  function automatic logic [1:0] digit_residue(input logic [1:0] digit);
    return (digit == 2'd3) ? 2'd0 : digit;
  endfunction

  // one step of long division by 3 on a radix-4 digit
  function automatic logic [1:0] quotient_digit(input logic [1:0] remainder,
                                                input logic [1:0] digit);
    logic [3:0] partial;
    partial = {remainder, digit};
    if (partial >= 4'd9) return 2'd3;
    if (partial >= 4'd6) return 2'd2;
    if (partial >= 4'd3) return 2'd1;
    return 2'd0;
  endfunction

  // residue tree
  logic [PAD_W-1:0] dividend_pad;
  logic [      1:0] residue_node [TREE_LEAVES];

  assign dividend_pad = PAD_W'(i_dividend);

  always_comb begin
    for (int i = 0; i < TREE_LEAVES; i++) begin
      residue_node[i] = (i < DIGITS) ? digit_residue(dividend_pad[2*i+:2]) : 2'd0;
    end
    for (int span = TREE_LEAVES >> 1; span >= 1; span = span >> 1) begin
      for (int i = 0; i < span; i++) begin
        residue_node[i] = mod3_add(residue_node[2*i], residue_node[2*i+1]);
      end
    end
  end

  assign o_residue = residue_node[0];

  // the addend is folded in as 3 * addend, which passes through the division unchanged
  logic [WIDTH-1:0] scaled_addend;
  logic [WIDTH-1:0] sum;
  logic [WIDTH-1:0] sum_r;
  logic             by3_r;

  assign scaled_addend = i_by3 ? WIDTH'({i_addend, 1'b0}) : '0;
  assign sum = i_dividend + i_addend + scaled_addend;

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      sum_r <= sum;
      by3_r <= i_by3;
    end
  end

  // remainder entering each digit, from a prefix over the digits above it
  logic [PAD_W-1:0] sum_pad;
  logic [      1:0] suffix       [DIGITS];
  // the pad digit of an odd width always divides to zero
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PAD_W-1:0] quotient_pad;
  /* verilator lint_on UNUSEDSIGNAL */

  assign sum_pad = PAD_W'(sum_r);

  always_comb begin
    for (int j = 0; j < DIGITS; j++) begin
      suffix[j] = digit_residue(sum_pad[2*j+:2]);
    end
    for (int distance = 1; distance < DIGITS; distance = distance << 1) begin
      for (int j = 0; j < DIGITS - distance; j++) begin
        suffix[j] = mod3_add(suffix[j], suffix[j+distance]);
      end
    end
    for (int j = 0; j < DIGITS; j++) begin
      quotient_pad[2*j+:2] =
          quotient_digit((j == DIGITS - 1) ? 2'd0 : suffix[j+1], sum_pad[2*j+:2]);
    end
  end

  assign o_quotient = by3_r ? quotient_pad[WIDTH-1:0] : sum_r;

endmodule
