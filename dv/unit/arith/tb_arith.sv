module tb_arith;
  import rpa_pkg::*;

  // REFERENCE MODEL
  import "DPI-C" function int unsigned rpa_dpi_fp32_mul(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int unsigned rpa_dpi_scale_add(
    input int unsigned a,
    input int unsigned ka,
    input int unsigned b,
    input int unsigned kb
  );

  // HOST FLOATING-POINT CROSS-CHECK
  import "DPI-C" function int unsigned arith_ref_fp32_mul(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int unsigned arith_ref_scale_add(
    input int unsigned a,
    input int unsigned ka,
    input int unsigned b,
    input int unsigned kb
  );
  import "DPI-C" function int unsigned arith_ref_round(
    input bit sign,
    input longint unsigned magnitude,
    input int exponent
  );
  import "DPI-C" function bit arith_ref_mul_is_tie(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function bit arith_ref_scale_add_is_tie(
    input int unsigned a,
    input int unsigned ka,
    input int unsigned b,
    input int unsigned kb
  );

  localparam int unsigned MulVectors = 150000;
  localparam int unsigned ScaleAddVectors = 150000;
  localparam int unsigned RoundVectors = 150000;
  localparam int unsigned CycleLimit = 400000;
  localparam int unsigned ReportLimit = 10;
  localparam int MinCoverage = 20;

  typedef struct {
    longint unsigned due;
    int unsigned     expected;
    int unsigned     host;
    string           stimulus;
  } pending_t;

  logic clk;
  logic rst_n;
  longint unsigned cycle;
  int errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  function automatic void report(input string unit_name, input string stimulus,
                                 input int unsigned got, input int unsigned expected,
                                 input int unsigned host);
    errors++;
    if (errors <= ReportLimit) begin
      $display("MISMATCH %s: %s got %08h model %08h host %08h", unit_name, stimulus, got, expected,
               host);
    end
  endfunction

  // STIMULUS
  function automatic logic [7:0] field_between(input int unsigned low, input int unsigned high);
    return 8'($urandom_range(high, low));
  endfunction

  function automatic fp32_t random_fp32();
    logic sign;
    logic [7:0] field;
    logic [22:0] frac;
    int unsigned pick;
    sign = 1'($urandom);
    frac = 23'($urandom);
    pick = $urandom_range(99);
    if (pick < 5) return {sign, 31'h0};
    if (pick < 15) begin
      if ($urandom_range(1) == 0) frac = frac >> $urandom_range(22);
      return {sign, 8'h00, frac};
    end
    if (pick < 19) return Fp32PosInf | {sign, 31'h0};
    if (pick < 23) return {sign, 8'hFF, frac | 23'h1};
    if (pick < 28) field = field_between(248, 254);
    else if (pick < 33) field = field_between(1, 3);
    else if (pick < 55) begin
      field = field_between(100, 154);
      frac  = frac & ~(23'h7F_FFFF >> $urandom_range(12));
    end else field = field_between(1, 254);
    return {sign, field, frac};
  endfunction

  function automatic fp32_t random_finite();
    fp32_t value;
    value = random_fp32();
    while (value[30:23] == 8'hFF) value = random_fp32();
    return value;
  endfunction

  function automatic shift_t random_shift();
    int unsigned pick;
    pick = $urandom_range(9);
    if (pick < 3) return '0;
    if (pick < 6) return shift_t'($urandom_range(30));
    if (pick < 9) return shift_t'($urandom_range(ShiftMax));
    return shift_t'($urandom_range(ShiftMax, ShiftMax - 11));
  endfunction

  function automatic shift_t clamp_shift(input int value);
    if (value < 0) return '0;
    if (value > int'(ShiftMax)) return shift_t'(ShiftMax);
    return shift_t'(value);
  endfunction

  // FP32 MULTIPLY
  logic mul_in_valid;
  fp32_t mul_a;
  fp32_t mul_b;
  logic mul_out_valid;
  fp32_t mul_result;
  pending_t mul_pending[$];
  int unsigned mul_sent;
  int unsigned mul_checked;
  int mul_ties;
  int mul_subnormals;
  int mul_overflows;

  rpa_fp32_mul u_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mul_in_valid),
      .a        (mul_a),
      .b        (mul_b),
      .out_valid(mul_out_valid),
      .result   (mul_result)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      mul_in_valid <= 1'b0;
    end else begin
      if (mul_out_valid) begin
        if (mul_pending.size() == 0) begin
          report("mul", "unexpected output", mul_result, 0, 0);
        end else begin
          pending_t head;
          head = mul_pending.pop_front();
          if (head.due != cycle) report("mul", {head.stimulus, " latency"}, mul_result, 0, 0);
          if (mul_result != head.expected || mul_result != head.host) begin
            report("mul", head.stimulus, mul_result, head.expected, head.host);
          end
          mul_checked++;
        end
      end else if (mul_pending.size() != 0 && mul_pending[0].due <= cycle) begin
        report("mul", {mul_pending[0].stimulus, " missing"}, 0, 0, 0);
        void'(mul_pending.pop_front());
      end

      mul_in_valid <= 1'b0;
      if (mul_sent < MulVectors && $urandom_range(7) != 0) begin
        fp32_t a;
        fp32_t b;
        pending_t entry;
        a = random_fp32();
        b = random_fp32();
        if ($urandom_range(3) == 0) begin
          a[10:0] = '0;
          b[12:0] = '0;
        end
        entry.due = cycle + Fp32MulLatency + 1;
        entry.expected = rpa_dpi_fp32_mul(a, b);
        entry.host = arith_ref_fp32_mul(a, b);
        entry.stimulus = $sformatf("a %08h b %08h", a, b);
        if (arith_ref_mul_is_tie(a, b)) mul_ties++;
        if (entry.host[30:23] == 8'h00 && entry.host[22:0] != '0) mul_subnormals++;
        if (entry.host[30:0] == Fp32PosInf[30:0] && a[30:23] != 8'hFF && b[30:23] != 8'hFF) begin
          mul_overflows++;
        end
        mul_pending.push_back(entry);
        mul_in_valid <= 1'b1;
        mul_a <= a;
        mul_b <= b;
        mul_sent++;
      end
    end
  end

  // FP32 SCALE-ADD
  logic add_in_valid;
  fp32_t add_a;
  fp32_t add_b;
  shift_t add_ka;
  shift_t add_kb;
  logic add_out_valid;
  fp32_t add_result;
  pending_t add_pending[$];
  int unsigned add_sent;
  int unsigned add_checked;
  int add_ties;
  int add_cancels;
  int add_subnormals;
  int add_far;

  rpa_fp32_scale_add u_scale_add (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (add_in_valid),
      .a        (add_a),
      .ka       (add_ka),
      .b        (add_b),
      .kb       (add_kb),
      .out_valid(add_out_valid),
      .result   (add_result)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      add_in_valid <= 1'b0;
    end else begin
      if (add_out_valid) begin
        if (add_pending.size() == 0) begin
          report("scale_add", "unexpected output", add_result, 0, 0);
        end else begin
          pending_t head;
          head = add_pending.pop_front();
          if (head.due != cycle) report("scale_add", {head.stimulus, " latency"}, add_result, 0, 0);
          if (add_result != head.expected || add_result != head.host) begin
            report("scale_add", head.stimulus, add_result, head.expected, head.host);
          end
          add_checked++;
        end
      end else if (add_pending.size() != 0 && add_pending[0].due <= cycle) begin
        report("scale_add", {add_pending[0].stimulus, " missing"}, 0, 0, 0);
        void'(add_pending.pop_front());
      end

      add_in_valid <= 1'b0;
      if (add_sent < ScaleAddVectors && $urandom_range(7) != 0) begin
        fp32_t a;
        fp32_t b;
        shift_t ka;
        shift_t kb;
        int unsigned mode;
        pending_t entry;
        a = random_fp32();
        b = random_fp32();
        ka = random_shift();
        kb = random_shift();
        mode = $urandom_range(9);

        // Related operands: effective exponents within a few significand widths
        if (mode >= 4 && mode <= 6) begin
          a = random_finite();
          b = random_finite();
          if ($urandom_range(1) == 0) b[14:0] = '0;
          kb = clamp_shift(int'(ka) + int'(b[30:23]) - int'(a[30:23]) + $urandom_range(56) - 28);
        end else if (mode == 7) begin
          a  = random_finite();
          b  = a ^ 32'h8000_0000;
          kb = ka;
          if ($urandom_range(1) == 0) b = b + 32'(1);
        end else if (mode == 8) begin
          a  = {1'($urandom), 8'h00, 23'($urandom)};
          b  = {1'($urandom), field_between(1, 30), 23'($urandom)};
          kb = clamp_shift(int'(ka) + int'(b[30:23]) + $urandom_range(24));
        end

        entry.due = cycle + ScaleAddLatency + 1;
        entry.expected = rpa_dpi_scale_add(a, 32'(ka), b, 32'(kb));
        entry.host = arith_ref_scale_add(a, 32'(ka), b, 32'(kb));
        entry.stimulus = $sformatf("a %08h ka %0d b %08h kb %0d", a, ka, b, kb);
        if (arith_ref_scale_add_is_tie(a, 32'(ka), b, 32'(kb))) add_ties++;
        if (entry.host == Fp32PosZero && a[30:0] != '0 && b[30:0] != '0) add_cancels++;
        if (entry.host[30:23] == 8'h00 && entry.host[22:0] != '0) add_subnormals++;
        if (a[30:0] != '0 && b[30:0] != '0 && (ka > kb + 100 || kb > ka + 100)) add_far++;
        add_pending.push_back(entry);
        add_in_valid <= 1'b1;
        add_a <= a;
        add_b <= b;
        add_ka <= ka;
        add_kb <= kb;
        add_sent++;
      end
    end
  end

  // FP32 ROUNDING
  localparam int unsigned RoundMagWidth = 40;
  localparam int unsigned RoundExpWidth = 12;

  logic round_sign;
  logic [RoundMagWidth-1:0] round_magnitude;
  logic signed [RoundExpWidth-1:0] round_exponent;
  fp32_t round_result;
  int unsigned round_checked;

  rpa_fp32_round #(
      .MagWidth(RoundMagWidth),
      .ExpWidth(RoundExpWidth)
  ) u_round (
      .sign     (round_sign),
      .magnitude(round_magnitude),
      .exponent (round_exponent),
      .result   (round_result)
  );

  always @(posedge clk) begin
    if (rst_n && round_checked < RoundVectors) begin
      logic [RoundMagWidth-1:0] magnitude;
      int exponent;
      int unsigned pick;
      int unsigned expected;
      magnitude = {$urandom, $urandom};
      magnitude = magnitude >> $urandom_range(RoundMagWidth);
      pick = $urandom_range(3);
      if (pick == 0) exponent = $urandom_range(2047) - 1024;
      else if (pick == 1) exponent = $urandom_range(110) - 200;
      else if (pick == 2) exponent = $urandom_range(120) + 40;
      else exponent = $urandom_range(4095) - 2048;
      round_sign = 1'($urandom);
      round_magnitude = magnitude;
      round_exponent = RoundExpWidth'(exponent);
      #1;
      expected = arith_ref_round(round_sign, 64'(magnitude), exponent);
      if (round_result != expected) begin
        report("round", $sformatf(
               "sign %0d magnitude %010h exponent %0d", round_sign, magnitude, exponent),
               round_result, expected, expected);
      end
      round_checked++;
    end
  end

  // COMPLETION
  function automatic void require_coverage(input string name, input int count);
    $display("coverage %-28s %0d", name, count);
    if (count < MinCoverage) begin
      $display("COVERAGE HOLE %s: %0d cases, need %0d", name, count, MinCoverage);
      errors++;
    end
  endfunction

  initial begin
    errors = 0;
    wait (rst_n);
    forever begin
      @(posedge clk);
      if (mul_checked == MulVectors && add_checked == ScaleAddVectors
          && round_checked == RoundVectors) begin
        break;
      end
      if (cycle > CycleLimit) begin
        $display("WATCHDOG: mul %0d add %0d round %0d", mul_checked, add_checked, round_checked);
        errors++;
        break;
      end
    end
    $display("checked: mul %0d, scale_add %0d, round %0d", mul_checked, add_checked,
             round_checked);
    require_coverage("mul ties", mul_ties);
    require_coverage("mul subnormal results", mul_subnormals);
    require_coverage("mul overflows", mul_overflows);
    require_coverage("scale_add ties", add_ties);
    require_coverage("scale_add exact zeros", add_cancels);
    require_coverage("scale_add subnormal results", add_subnormals);
    require_coverage("scale_add shift gaps over 100", add_far);
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
