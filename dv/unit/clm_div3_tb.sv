module clm_div3_tb;

  localparam int CYCLE_LIMIT = 2_000_000;
  localparam int WIDE = 49;
  localparam int NARROW = 30;
  localparam int RANDOM_CASES = 200_000;

  logic clk;
  longint cycle;
  int errors;
  int checks;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // cycle watchdog
  initial cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(CYCLE_LIMIT))
      $fatal(1, "clm_div3_tb: watchdog expired at cycle %0d", cycle);
  end

  logic              advance;
  logic              by3;
  logic [  WIDE-1:0] dividend;
  logic [  WIDE-1:0] addend;
  logic [       1:0] wide_residue;
  logic [  WIDE-1:0] wide_quotient;
  logic [       1:0] narrow_residue;
  logic [NARROW-1:0] narrow_quotient;

  clm_div3 #(
      .WIDTH(WIDE)
  ) u_wide (
      .i_clk     (clk),
      .i_advance (advance),
      .i_by3     (by3),
      .i_dividend(dividend),
      .i_addend  (addend),
      .o_residue (wide_residue),
      .o_quotient(wide_quotient)
  );

  clm_div3 #(
      .WIDTH(NARROW)
  ) u_narrow (
      .i_clk     (clk),
      .i_advance (advance),
      .i_by3     (by3),
      .i_dividend(dividend[NARROW-1:0]),
      .i_addend  (addend[NARROW-1:0]),
      .o_residue (narrow_residue),
      .o_quotient(narrow_quotient)
  );

  // reference: the dividend plus the addend times the divisor, divided by 3 in 64-bit arithmetic
  function automatic longint unsigned model_quotient(longint unsigned value, longint unsigned add,
                                                     bit divide, int width);
    longint unsigned mask;
    longint unsigned total;
    mask  = (longint'(1) << width) - 1;
    value = value & mask;
    add   = add & mask;
    total = (value + add * (divide ? 3 : 1)) & mask;
    return divide ? total / 3 : total;
  endfunction

  function automatic int model_residue(longint unsigned value, int width);
    return int'((value & ((longint'(1) << width) - 1)) % 3);
  endfunction

  longint unsigned held_wide;
  longint unsigned held_narrow;

  // drive one operand set at the falling edge, check the residue at the rising edge and the
  // quotient at the falling edge after it
  task automatic apply(input longint unsigned value, input longint unsigned add, input bit divide,
                       input bit step);
    int wide_expected;
    int narrow_expected;
    @(negedge clk);
    dividend = WIDE'(value);
    addend   = WIDE'(add);
    by3      = divide;
    advance  = step;
    @(posedge clk);
    checks++;
    wide_expected   = model_residue(value, WIDE);
    narrow_expected = model_residue(value, NARROW);
    if (int'(wide_residue) != wide_expected || int'(narrow_residue) != narrow_expected) begin
      errors++;
      if (errors <= 10) begin
        $display("clm_div3_tb: residue of 0x%0h is %0d and %0d, expected %0d and %0d", value,
                 wide_residue, narrow_residue, wide_expected, narrow_expected);
      end
    end
    if (step) begin
      held_wide   = model_quotient(value, add, divide, WIDE);
      held_narrow = model_quotient(value, add, divide, NARROW);
    end
    @(negedge clk);
    advance = 1'b0;
    if (longint'(wide_quotient) != held_wide || longint'(narrow_quotient) != held_narrow) begin
      errors++;
      if (errors <= 10) begin
        $display("clm_div3_tb: 0x%0h + 0x%0h (by3 %0d, advance %0d) gives 0x%0h and 0x%0h", value,
                 add, divide, step, wide_quotient, narrow_quotient);
        $display("clm_div3_tb: expected 0x%0h and 0x%0h", held_wide, held_narrow);
      end
    end
  endtask

  // operands of every magnitude, so each digit position sees every remainder
  function automatic longint unsigned random_operand(int width);
    int bits;
    bits = int'($urandom_range(width, 1));
    return {$urandom(), $urandom()} & ((longint'(1) << bits) - 1);
  endfunction

  initial begin
    void'($urandom(32'hd173_0003));
    errors = 0;
    checks = 0;
    advance = 1'b0;
    by3 = 1'b0;
    dividend = '0;
    addend = '0;
    held_wide = 0;
    held_narrow = 0;

    // small values, every digit pair of the low digits
    for (int value = 0; value < 1024; value++) begin
      apply(longint'(value), 0, 1'b1, 1'b1);
      apply(longint'(value), longint'(value) % 7, 1'b1, 1'b1);
      apply(longint'(value), longint'(value) % 5, 1'b0, 1'b1);
    end

    // all ones, powers of two and their neighbours
    for (int bit_index = 0; bit_index < WIDE; bit_index++) begin
      longint unsigned power;
      power = longint'(1) << bit_index;
      apply(power, 0, 1'b1, 1'b1);
      apply(power - 1, 0, 1'b1, 1'b1);
      apply(power + 1, 3, 1'b1, 1'b1);
      apply(power * 3, power, 1'b1, 1'b1);
    end

    // a held stage keeps its quotient while new operands wait
    apply(1000, 2, 1'b1, 1'b1);
    apply(77, 1, 1'b1, 1'b0);
    apply(5, 9, 1'b0, 1'b0);

    for (int i = 0; i < RANDOM_CASES; i++) begin
      apply(random_operand(WIDE), random_operand(WIDE - 2), $urandom_range(3, 0) != 0,
            $urandom_range(7, 0) != 0);
    end

    if ($test$plusargs("verbose")) $display("clm_div3_tb: %0d checks", checks);
    if (errors != 0) $fatal(1, "clm_div3_tb: %0d errors in %0d checks", errors, checks);
    $display("PASS clm_div3_tb");
    $finish;
  end

endmodule
