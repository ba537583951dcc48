// Reciprocal and quotient pipelines against the ratio rule and exact rational arithmetic.
module tb_recip;

  localparam int unsigned DEN_W = 21;
  localparam int unsigned RECIP_W = 21;
  localparam int unsigned EXP_W = 5;
  localparam int unsigned NUM_W = 30;
  localparam int unsigned SHIFT_W = 6;
  localparam int unsigned QUO_W = 32;
  localparam int unsigned RECIP_STAGES = 6;
  localparam int unsigned QUO_STAGES = 4;
  localparam int unsigned NUM_CASES = 6;
  localparam int unsigned TABLE_SIZE = 1025;
  localparam int unsigned DEN_END = 1 << DEN_W;
  localparam longint unsigned WATCHDOG_CYCLES = DEN_END + 1000;
  localparam longint unsigned FEATURE_MAX = 65535;
  localparam int unsigned MAX_REPORTS = 20;

  // Numerator cases: ratio at one, just below, seven eighths, the largest second moment,
  // the largest isolation numerator and a quotient next to the 16-bit limit. The one-LSB
  // bound is checked on the 16-bit clamped value, which is what a feature carries.
  localparam int FRAC[NUM_CASES] = '{15, 15, 15, 13, 8, 8};

  logic clk;
  logic rst_n;
  logic den_valid;
  logic [DEN_W-1:0] den;
  logic recip_valid;
  logic [RECIP_W-1:0] recip;
  logic [EXP_W-1:0] exp_k;
  logic [NUM_CASES-1:0][NUM_W-1:0] num;
  logic [NUM_CASES-1:0][SHIFT_W-1:0] shift;
  logic [NUM_CASES-1:0] quo_valid;
  logic [NUM_CASES-1:0][QUO_W-1:0] quo;

  // DUT
  mzg_recip #(
      .DEN_W  (DEN_W),
      .RECIP_W(RECIP_W),
      .EXP_W  (EXP_W)
  ) u_recip (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush_i(1'b0),
      .valid_i(den_valid),
      .den_i  (den),
      .valid_o(recip_valid),
      .recip_o(recip),
      .exp_o  (exp_k)
  );

  for (genvar j = 0; j < NUM_CASES; j++) begin : g_quot
    assign shift[j] = SHIFT_W'(exp_k) + SHIFT_W'(20 - FRAC[j]);

    mzg_feature_quot #(
        .NUM_W  (NUM_W),
        .RECIP_W(RECIP_W),
        .SHIFT_W(SHIFT_W),
        .QUO_W  (QUO_W)
    ) u_quot (
        .clk    (clk),
        .rst_n  (rst_n),
        .flush_i(1'b0),
        .valid_i(recip_valid),
        .num_i  (num[j]),
        .recip_i(recip),
        .shift_i(shift[j]),
        .valid_o(quo_valid[j]),
        .quo_o  (quo[j])
    );
  end

  // REFERENCE
  longint unsigned seed_table[TABLE_SIZE];

  function automatic longint unsigned rne_div(longint unsigned n, longint unsigned d);
    longint unsigned q;
    longint unsigned r;
    q = n / d;
    r = n % d;
    if (2 * r > d || (2 * r == d && q[0])) begin
      q++;
    end
    return q;
  endfunction

  function automatic int floor_log2(longint unsigned d);
    int k;
    k = 0;
    for (int b = 0; b < 64; b++) begin
      if (d[b]) begin
        k = b;
      end
    end
    return k;
  endfunction

  // y1 of the ratio rule, step by step as written
  function automatic longint unsigned spec_recip(longint unsigned d);
    int k;
    longint unsigned m;
    longint unsigned a;
    longint unsigned r;
    longint unsigned y0;
    longint unsigned p;
    longint unsigned c;
    k = floor_log2(d);
    m = d << (23 - k);
    a = m >> 13;
    r = m % (1 << 13);
    if (r > (1 << 12) || (r == (1 << 12) && a[0])) begin
      a++;
    end
    y0 = seed_table[a-1024];
    p  = (m * y0) >> 23;
    c  = (1 << 21) - p;
    return (y0 * c) >> 20;
  endfunction

  function automatic longint unsigned spec_rq(longint unsigned n, longint unsigned d, int f);
    int k;
    k = floor_log2(d);
    return rne_div(n * spec_recip(d), longint'(1) << (k + 20 - f));
  endfunction

  function automatic longint unsigned exact_rq(longint unsigned n, longint unsigned d, int f);
    return rne_div(n << f, d);
  endfunction

  function automatic longint unsigned case_num(int j, longint unsigned d);
    case (j)
      0: return d;
      1: return d - 1;
      2: return (7 * d) / 8;
      3: return 4 * d - 1;
      4: return 65520;
      default: return (d * 131071) / 512;
    endcase
  endfunction

  // CLOCK, RESET AND WATCHDOG
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) begin
        $fatal(1, "watchdog: no result after %0d cycles", WATCHDOG_CYCLES);
      end
    end
  end

  // SCOREBOARD
  typedef struct {
    longint unsigned den;
    longint unsigned due;
  } pending_t;

  pending_t recip_expect[$];
  pending_t quo_expect[$];
  int passed;
  int failed;
  longint unsigned worst_spec_error[NUM_CASES];  // after the 16-bit clamp
  longint unsigned worst_raw_error[NUM_CASES];  // before it
  longint unsigned worst_rtl_error[NUM_CASES];
  longint unsigned worst_den[NUM_CASES];
  longint unsigned worst_raw_den[NUM_CASES];
  longint unsigned dens_checked;

  function automatic longint unsigned distance(longint unsigned a, longint unsigned b);
    return (a > b) ? a - b : b - a;
  endfunction

  function automatic longint unsigned sat16(longint unsigned value);
    return (value > FEATURE_MAX) ? FEATURE_MAX : value;
  endfunction

  function automatic void fail(string what);
    failed++;
    if (failed <= MAX_REPORTS) begin
      $error("%s", what);
    end
  endfunction

  task automatic check_outputs();
    pending_t item;
    if (recip_valid) begin
      if (recip_expect.size() == 0) begin
        fail("reciprocal result with nothing pending");
      end else begin
        item = recip_expect.pop_front();
        if (item.due != cycle) begin
          fail($sformatf("reciprocal of %0d at cycle %0d, expected %0d", item.den, cycle, item.due
               ));
        end else if (recip != RECIP_W'(spec_recip(
                item.den
            )) || exp_k != EXP_W'(floor_log2(
                item.den
            ))) begin
          fail($sformatf(
               "reciprocal of %0d: y1 %0d k %0d, expected %0d k %0d",
               item.den,
               recip,
               exp_k,
               spec_recip(
                   item.den
               ),
               floor_log2(
                   item.den
               )
               ));
        end else begin
          passed++;
        end
        for (int j = 0; j < NUM_CASES; j++) begin
          num[j] = NUM_W'(case_num(j, item.den));
        end
        quo_expect.push_back('{den: item.den, due: cycle + QUO_STAGES});
      end
    end else begin
      num = '0;
    end

    if (quo_valid != '0) begin
      if (quo_valid != '1 || quo_expect.size() == 0) begin
        fail("quotient valid bits out of step");
      end else begin
        item = quo_expect.pop_front();
        if (item.due != cycle) begin
          fail($sformatf("quotient for %0d at cycle %0d, expected %0d", item.den, cycle, item.due));
        end
        dens_checked++;
        for (int j = 0; j < NUM_CASES; j++) begin
          longint unsigned n;
          longint unsigned want;
          longint unsigned exact;
          n = case_num(j, item.den);
          want = spec_rq(n, item.den, FRAC[j]);
          exact = exact_rq(n, item.den, FRAC[j]);
          if (distance(sat16(want), sat16(exact)) > worst_spec_error[j]) begin
            worst_spec_error[j] = distance(sat16(want), sat16(exact));
            worst_den[j] = item.den;
          end
          if (distance(want, exact) > worst_raw_error[j]) begin
            worst_raw_error[j] = distance(want, exact);
            worst_raw_den[j]   = item.den;
          end
          if (distance(sat16(quo[j]), sat16(exact)) > worst_rtl_error[j]) begin
            worst_rtl_error[j] = distance(sat16(quo[j]), sat16(exact));
          end
          if (quo[j] != QUO_W'(want)) begin
            fail($sformatf(
                 "RQ(%0d, %0d, %0d) = %0d, rule gives %0d", n, item.den, FRAC[j], quo[j], want));
          end else if (distance(sat16(want), sat16(exact)) > 1) begin
            fail($sformatf(
                 "RQ(%0d, %0d, %0d) = %0d is %0d LSB from the exact %0d",
                 n,
                 item.den,
                 FRAC[j],
                 want,
                 distance(
                     want, exact
                 ),
                 exact
                 ));
          end else begin
            passed++;
          end
        end
      end
    end
  endtask

  task automatic issue(longint unsigned d);
    @(negedge clk);
    check_outputs();
    den_valid = 1'b1;
    den = DEN_W'(d);
    recip_expect.push_back('{den: d, due: cycle + RECIP_STAGES});
  endtask

  // STIMULUS
  initial begin
    for (int i = 0; i < TABLE_SIZE; i++) begin
      seed_table[i] = rne_div(longint'(1) << 30, 1024 + i);
    end
    passed = 0;
    failed = 0;
    dens_checked = 0;
    for (int j = 0; j < NUM_CASES; j++) begin
      worst_spec_error[j] = 0;
      worst_raw_error[j] = 0;
      worst_rtl_error[j] = 0;
      worst_den[j] = 0;
      worst_raw_den[j] = 0;
    end
    rst_n = 1'b0;
    den_valid = 1'b0;
    den = '0;
    num = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // every denominator of the rule's range
    for (longint unsigned d = 1; d < DEN_END; d++) begin
      issue(d);
    end

    // drain
    repeat (RECIP_STAGES + QUO_STAGES + 2) begin
      @(negedge clk);
      check_outputs();
      den_valid = 1'b0;
    end

    if (recip_expect.size() != 0 || quo_expect.size() != 0) begin
      fail("results still pending after the drain");
    end
    if (dens_checked != DEN_END - 1) begin
      fail($sformatf("%0d of %0d denominators checked", dens_checked, DEN_END - 1));
    end
    for (int j = 0; j < NUM_CASES; j++) begin
      $display(
          "case %0d (f=%0d): worst error %0d LSB at D=%0d (RTL %0d), unclamped %0d LSB at D=%0d",
          j, FRAC[j], worst_spec_error[j], worst_den[j], worst_rtl_error[j], worst_raw_error[j],
          worst_raw_den[j]);
    end
    $display("denominators checked: %0d of 1 to 2^21-1", dens_checked);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "reciprocal sweep failed");
    end
    $finish;
  end

endmodule
