// Estimator unit testbench

module tb_kdb_cf_estimate;
  import kdb_cf_pkg::*;

  parameter int SEED = 1;
  parameter int RANDOM_GATES = 4000;

  localparam int LATENCY = 32;
  localparam int LOG_LATENCY = 5;
  localparam int EXP_LATENCY = 4;
  localparam int WATCHDOG = 600_000;
  localparam int VELOCITY_TOLERANCE = 3;
  localparam longint SUM_TOP = (64'd1 << 61) - 1;

  // Check groups, each reported as one case
  typedef enum int {
    G_TABLES,
    G_LOG2_SMALL,
    G_LOG2_MANTISSA,
    G_LOG2_POSITION,
    G_EXP2,
    G_AXES,
    G_CIRCLE,
    G_OCTANTS,
    G_MAGNITUDE,
    G_ZERO,
    G_SHAPE,
    G_POWER,
    G_VARIANCE,
    G_THRESHOLD,
    G_RANDOM,
    G_RESET,
    G_VELOCITY_FLOAT,
    G_LATENCY,
    GROUPS
  } group_e;

  string group_names[GROUPS] = '{
      "tables",
      "log2_small_values",
      "log2_every_mantissa",
      "log2_every_position",
      "exp2_every_fraction",
      "axes_and_pi",
      "circle",
      "octant_boundaries",
      "magnitudes",
      "r0_and_r1_zero",
      "rows_and_window_count",
      "power_floor_and_top",
      "variance_clips",
      "threshold",
      "random",
      "reset_in_traffic",
      "velocity_against_atan2",
      "latency"
  };

  typedef struct {
    logic [R_W-1:0] r0;
    longint         re;
    longint         im;
    int             rows;
    int             count;
    int             threshold;
    bit             fault;
    int             slot;
    bit [3:0]       marks;
    group_e         group;
  } gate_t;

  typedef struct {
    int               due;
    kdb_cf_out_word_t word;
    gate_t            gate;
  } expect_t;

  typedef struct {
    int               due;
    logic [LOG_W-1:0] value;
    logic [63:0]      input_value;
    group_e           group;
  } log_expect_t;

  typedef struct {
    int due;
    int value;
    int fraction;
    int shift;
  } exp_expect_t;

  logic clk;
  logic rst_n;
  kdb_cf_corr_t corr;
  kdb_cf_est_t est;
  logic [63:0] log_in;
  logic [LOG_W-1:0] log_out;
  logic [15:0] exp_fraction;
  logic [4:0] exp_shift;
  logic [16:0] exp_ratio;

  int cycle = 0;
  int errors[GROUPS];
  int checks[GROUPS];
  int worst_velocity = 0;
  expect_t pending[$];
  log_expect_t log_pending[$];
  exp_expect_t exp_pending[$];
  gate_t gates[$];
  int log_table[65];
  int exp_table[65];
  int atan_table[16] = '{
      131072,
      77376,
      40884,
      20753,
      10417,
      5213,
      2607,
      1304,
      652,
      326,
      163,
      81,
      41,
      20,
      10,
      5
  };

  kdb_cf_estimate dut (
      .clk   (clk),
      .rst_n (rst_n),
      .corr_i(corr),
      .est_o (est)
  );

  // Mark each stage of the log2 and exp2 pipelines once it holds a driven input
  logic [LOG_LATENCY:1] log_stage_valid;
  logic [EXP_LATENCY:1] exp_stage_valid;

  always @(posedge clk) begin
    log_stage_valid <= {log_stage_valid[LOG_LATENCY-1:1], 1'b1};
    exp_stage_valid <= {exp_stage_valid[EXP_LATENCY-1:1], 1'b1};
  end

  kdb_cf_log2 #(
      .VALUE_W(64)
  ) log_dut (
      .clk          (clk),
      .stage_valid_i(log_stage_valid),
      .value_i      (log_in),
      .log_o        (log_out)
  );

  kdb_cf_exp2 exp_dut (
      .clk          (clk),
      .stage_valid_i(exp_stage_valid),
      .fraction_i   (exp_fraction),
      .shift_i      (exp_shift),
      .ratio_o      (exp_ratio)
  );

  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle > WATCHDOG) begin
      $display("FAIL watchdog: no end after %0d cycles", WATCHDOG);
      $display("0 passed, 1 failed");
      $finish;
    end
  end

  // Reference arithmetic, written from the datapath document

  function automatic int round_half_up(real value);
    return int'($floor(value + 0.5));
  endfunction

  function automatic void build_tables();
    for (int j = 0; j <= 64; j++) begin
      log_table[j] = round_half_up($ln(1.0 + j / 64.0) / $ln(2.0) * 65536.0);
      exp_table[j] = round_half_up($pow(2.0, j / 64.0) * 65536.0);
    end
  endfunction

  function automatic int leading_position(logic [63:0] value);
    int position = 0;
    for (int b = 0; b < 64; b++) if (value[b]) position = b;
    return position;
  endfunction

  function automatic longint ref_log2(logic [63:0] value);
    int q;
    longint f;
    longint j;
    longint r;
    q = leading_position(value);
    if (q >= 16) f = longint'((value >> (q - 16)) & 64'hFFFF);
    else f = longint'((value << (16 - q)) & 64'hFFFF);
    j = f >> 10;
    r = f % 1024;
    return longint'(q) * 65536 + log_table[j] + (((log_table[j+1] - log_table[j]) * r + 512) >> 10);
  endfunction

  function automatic int ref_exp2_ratio(int u, int shift);
    longint j;
    longint r;
    longint e_value;
    j = u >> 10;
    r = u % 1024;
    e_value = exp_table[j] + (((exp_table[j+1] - exp_table[j]) * r + 512) >> 10);
    return int'((e_value + (longint'(1) << (shift - 1))) >> shift);
  endfunction

  function automatic logic [63:0] magnitude(longint value);
    return value < 0 ? 64'(-value) : 64'(value);
  endfunction

  function automatic kdb_cf_out_word_t ref_estimate(gate_t g);
    kdb_cf_out_word_t word;
    longint p_power;
    int p;
    longint x;
    longint y;
    longint z;
    longint x_next;
    longint l1;
    longint d;
    longint e;
    longint u;
    longint ratio;
    longint variance;
    word = '0;
    word.fault = g.fault;
    if (g.r0 == 0) begin
      word.zero  = 1'b1;
      word.below = 0 < g.threshold;
      return word;
    end
    p_power = ref_log2(g.r0) - ref_log2(64'(g.rows * g.count)) - 12 * 65536;
    if (p_power <= 0) word.power = '0;
    else if (((p_power + 32) >>> 6) > 65535) word.power = 16'hFFFF;
    else word.power = 16'((p_power + 32) >>> 6);
    word.below = int'(word.power) < g.threshold;
    if (g.re == 0 && g.im == 0) begin
      word.velocity = '0;
      word.variance = 16'hFFFF;
      return word;
    end
    p = leading_position(magnitude(g.re) | magnitude(g.im));
    if (p >= 29) begin
      x = g.re >>> (p - 29);
      y = g.im >>> (p - 29);
    end else begin
      x = g.re << (29 - p);
      y = g.im << (29 - p);
    end
    z = 0;
    if (x < 0) begin
      x = -x;
      y = -y;
      z = 1 << 19;
    end
    for (int i = 0; i < 16; i++) begin
      if (y >= 0) begin
        x_next = x + (y >>> i);
        y = y - (x >>> i);
        z = z + atan_table[i];
      end else begin
        x_next = x - (y >>> i);
        y = y + (x >>> i);
        z = z - atan_table[i];
      end
      x = x_next;
      if (x >= (longint'(1) << 33) || y >= (longint'(1) << 33) || y < -(longint'(1) << 33)) begin
        $display("reference CORDIC left 34 bits");
      end
    end
    z = z & ((1 << 20) - 1);
    word.velocity = 16'(((z + 8) & ((1 << 20) - 1)) >> 4);
    l1 = ref_log2(64'(x)) + longint'(p - 29) * 65536 - 47162;
    d = l1 - ref_log2(64'(g.rows - 1)) - ref_log2(g.r0) + ref_log2(64'(g.rows));
    if (d >= 0) begin
      variance = 0;
    end else if (d < -17 * 65536) begin
      variance = 65535;
    end else begin
      e = d >>> 16;
      u = d - e * 65536;
      ratio = ref_exp2_ratio(int'(u), int'(-e));
      variance = 65536 - ratio;
      if (variance < 0) variance = 0;
      if (variance > 65535) variance = 65535;
    end
    word.variance = 16'(variance);
    return word;
  endfunction

  // Stimulus helpers

  function automatic logic [63:0] random64();
    return {$urandom(), $urandom()};
  endfunction

  // Random value with its leading one at a random position up to top
  function automatic logic [63:0] random_scale(int top);
    int k = $urandom_range(top, 0);
    return (random64() & ((64'd1 << k) - 1)) | (64'd1 << k);
  endfunction

  function automatic void add_gate(logic [63:0] r0, longint re, longint im, int rows, int count,
                                   group_e group, int threshold = -1);
    gate_t g;
    g.r0 = r0;
    g.re = re;
    g.im = im;
    g.rows = rows;
    g.count = count;
    g.threshold = threshold >= 0 ? threshold : $urandom_range(20000, 0);
    g.fault = $urandom_range(3, 0) == 0;
    g.slot = $urandom_range(31, 0);
    g.marks = 4'($urandom());
    g.group = group;
    gates.push_back(g);
  endfunction

  // R0 near the bound that Cauchy's inequality sets, so the variance is mid-range
  function automatic logic [63:0] matching_r0(longint re, longint im, int rows);
    real amplitude;
    real value;
    amplitude = $sqrt(real'(re) * real'(re) + real'(im) * real'(im));
    value = amplitude * rows / (rows - 1) * (1.0 + 3.0 * $urandom_range(1000, 0) / 1000.0);
    if (value >= real'(SUM_TOP)) return SUM_TOP;
    if (value < 1.0) return 64'd1;
    return 64'(longint'(value));
  endfunction

  function automatic void add_vector(longint re, longint im, group_e group);
    int rows = $urandom_range(16, 2);
    add_gate(matching_r0(re, im, rows), re, im, rows, $urandom_range(8, 1), group);
  endfunction

  function automatic void build_gates();
    longint a;
    longint values[$];
    real angle;
    real amplitude;

    // Axes, pi and the unit vectors
    values = '{1, 2, 3, 1000, 1 << 29, 1 << 30, 64'd1 << 40, (64'd1 << 60) + 12345, SUM_TOP};
    foreach (values[k]) begin
      a = values[k];
      add_vector(a, 0, G_AXES);
      add_vector(-a, 0, G_AXES);
      add_vector(0, a, G_AXES);
      add_vector(0, -a, G_AXES);
      add_vector(-a, 1, G_AXES);
      add_vector(-a, -1, G_AXES);
    end

    // Angles around the circle at several magnitudes
    for (int m = 0; m < 4; m++) begin
      amplitude = m == 0 ? 1000.0 : m == 1 ? 536870912.0 : m == 2 ? 3.0e13 : 2.0e18;
      for (int k = 0; k < 1024; k++) begin
        angle = 2.0 * 3.14159265358979323846 * (k + 0.25 * m) / 1024.0;
        add_vector(longint'(amplitude * $cos(angle)), longint'(amplitude * $sin(angle)), G_CIRCLE);
      end
    end

    // Octant boundaries and their neighbours
    values = '{1, 5, 1 << 15, 1 << 29, (1 << 29) + 1, 64'd1 << 45, (64'd1 << 60) - 1};
    foreach (values[k]) begin
      a = values[k];
      for (int sx = -1; sx <= 1; sx += 2) begin
        for (int sy = -1; sy <= 1; sy += 2) begin
          add_vector(sx * a, sy * a, G_OCTANTS);
          add_vector(sx * (a + 1), sy * a, G_OCTANTS);
          add_vector(sx * a, sy * (a + 1), G_OCTANTS);
        end
      end
    end

    // Magnitudes from 1 to 2^61, each position of the leading one
    for (int k = 0; k <= 60; k++) begin
      a = longint'(64'd1 << k);
      add_vector(a, 0, G_MAGNITUDE);
      add_vector(0, -a, G_MAGNITUDE);
      add_vector(longint'(random_scale(k)), -longint'(random_scale(k)), G_MAGNITUDE);
      add_vector(-longint'((64'd1 << (k + 1)) - 1), longint'(random_scale(k)), G_MAGNITUDE);
    end
    add_vector(SUM_TOP, SUM_TOP, G_MAGNITUDE);
    add_vector(-SUM_TOP, -SUM_TOP, G_MAGNITUDE);

    // R0 = 0 and R1 = 0
    add_gate(0, 0, 0, 2, 1, G_ZERO, 0);
    add_gate(0, 0, 0, 16, 8, G_ZERO, 1);
    add_gate(0, 1000, -5, 4, 3, G_ZERO);
    add_gate(1, 0, 0, 2, 1, G_ZERO);
    add_gate(SUM_TOP, 0, 0, 16, 8, G_ZERO);
    for (int k = 0; k < 20; k++)
    add_gate(random_scale(60), 0, 0, $urandom_range(16, 2), $urandom_range(8, 1), G_ZERO);

    // Every M and window count
    for (int rows = 2; rows <= 16; rows++) begin
      for (int count = 1; count <= 8; count++) begin
        for (int k = 0; k < 3; k++) begin
          a = longint'(random_scale(58));
          add_gate(matching_r0(a, -a / 3, rows), a, -a / 3, rows, count, G_SHAPE);
        end
        add_gate(64'(rows * count) << 12, 7, 7, rows, count, G_SHAPE);
      end
    end

    // Power at zero, just above and at its top
    for (int rows = 2; rows <= 16; rows += 7) begin
      for (int count = 1; count <= 8; count += 7) begin
        for (int delta = -2; delta <= 2; delta++) begin
          add_gate(64'(longint'(rows * count * 4096) + delta), 100, 0, rows, count, G_POWER);
        end
        add_gate(1, 1, 0, rows, count, G_POWER);
      end
    end
    add_gate(SUM_TOP, 1000, 1000, 2, 1, G_POWER);
    add_gate(SUM_TOP, SUM_TOP, 0, 2, 1, G_POWER);
    add_gate(SUM_TOP - 1, 5, 0, 16, 8, G_POWER);

    // Variance at both clips and across each boundary
    for (int k = 0; k < 40; k++) begin
      int rows = $urandom_range(16, 2);
      a = longint'(random_scale(40));
      add_gate(64'(a) * rows / (rows - 1), a, 0, rows, 1, G_VARIANCE);
      add_gate(64'(a) * rows / (rows - 1) + 1, a, 0, rows, 1, G_VARIANCE);
      add_gate(64'(a), a, a, rows, 2, G_VARIANCE);
      add_gate(1, a, 0, rows, 3, G_VARIANCE);
      add_gate(64'(a) * rows / (rows - 1) * 131072, a, 0, rows, 4, G_VARIANCE);
      add_gate(64'(a) * rows / (rows - 1) * 131072 + 64'(a), a, 0, rows, 4, G_VARIANCE);
      add_gate(64'(a) * 2 * 140000, a, 0, rows, 4, G_VARIANCE);
      add_gate(SUM_TOP, 1, 0, rows, 5, G_VARIANCE);
    end

    // Thresholds at the power and its neighbours
    for (int k = 0; k < 30; k++) begin
      gate_t probe;
      kdb_cf_out_word_t word;
      probe.r0 = random_scale(60);
      probe.re = 5;
      probe.im = -9;
      probe.rows = $urandom_range(16, 2);
      probe.count = $urandom_range(8, 1);
      probe.threshold = 0;
      word = ref_estimate(probe);
      for (int delta = -1; delta <= 1; delta++) begin
        add_gate(probe.r0, 5, -9, probe.rows, probe.count, G_THRESHOLD,
                 int'(word.power) + delta < 0 ? 0 : int'(word.power) + delta);
      end
    end
    add_gate(1, 1, 1, 2, 1, G_THRESHOLD, 65535);
    add_gate(SUM_TOP, 1, 1, 2, 1, G_THRESHOLD, 0);

    // Random sums
    for (int k = 0; k < RANDOM_GATES; k++) begin
      int rows = $urandom_range(16, 2);
      int count = $urandom_range(8, 1);
      case ($urandom_range(
          2, 0
      ))
        0: begin
          a = longint'(random_scale(60));
          amplitude = real'(a);
          angle = 2.0 * 3.14159265358979323846 * $urandom_range(1 << 20, 0) / real'(1 << 20);
          add_gate(matching_r0(
                   longint'(amplitude * $cos(angle)), longint'(amplitude * $sin(angle)), rows),
                   longint'(amplitude * $cos(angle)), longint'(amplitude * $sin(angle)), rows,
                   count, G_RANDOM);
        end
        1:
        add_gate(random_scale(60), longint'(random_scale(60)) * ($urandom_range(1, 0) ? 1 : -1),
                 longint'(random_scale(60)) * ($urandom_range(1, 0) ? 1 : -1), rows, count,
                 G_RANDOM);
        default:
        add_gate(random_scale(60), longint'(random_scale(30)) - longint'(random_scale(30)),
                 longint'(random_scale(30)) - longint'(random_scale(30)), rows, count, G_RANDOM);
      endcase
    end
  endfunction

  // Drive one gate into the estimator, or a bubble
  task automatic drive_gate(gate_t g, bit accepted);
    expect_t item;
    corr = '0;
    corr.valid = 1'b1;
    corr.r0 = g.r0;
    corr.r1_re = g.re;
    corr.r1_im = g.im;
    corr.count = COUNT_W'(g.count);
    corr.tag.rows = N_W'(g.rows);
    corr.tag.window = W_W'(8);
    corr.tag.threshold = POWER_W'(g.threshold);
    corr.tag.fault = g.fault;
    corr.tag.slot = SLOT_W'(g.slot);
    {corr.tag.line_first, corr.tag.line_last, corr.tag.ens_first, corr.tag.ens_last} = g.marks;
    if (accepted) begin
      item.due  = cycle + LATENCY;
      item.word = ref_estimate(g);
      item.gate = g;
      pending.push_back(item);
    end
  endtask

  // Compare the estimator's output every cycle
  always @(posedge clk) begin
    #0.4;
    if (rst_n) begin
      if (pending.size() > 0 && pending[0].due == cycle) begin
        expect_t item;
        group_e  group;
        item  = pending.pop_front();
        group = item.gate.group;
        checks[group]++;
        checks[G_LATENCY]++;
        if (est.valid !== 1'b1) begin
          errors[G_LATENCY]++;
          if (errors[G_LATENCY] <= 5) $display("latency: no beat at cycle %0d", cycle);
        end else if (est.data !== item.word || est.slot !== SLOT_W'(item.gate.slot)
                     || {est.slot_first, est.slot_last, est.ens_first, est.ens_last} !== item.gate.marks) begin
          errors[group]++;
          if (errors[group] <= 5) begin
            $display(
                "%s: r0 %0d r1 (%0d, %0d) M %0d c %0d threshold %0d: got v %0d p %0d var %0d flags %b, want v %0d p %0d var %0d flags %b",
                group_names[group], item.gate.r0, item.gate.re, item.gate.im, item.gate.rows,
                item.gate.count, item.gate.threshold, $signed(est.data.velocity), est.data.power,
                est.data.variance, {est.data.fault, est.data.below, est.data.zero},
                $signed(item.word.velocity), item.word.power, item.word.variance, {
                item.word.fault, item.word.below, item.word.zero});
          end
        end
        if (est.valid === 1'b1 && item.gate.r0 != 0 && (item.gate.re != 0 || item.gate.im != 0)) begin
          check_velocity(item.gate, $signed(est.data.velocity));
        end
      end else if (est.valid !== 1'b0) begin
        errors[G_LATENCY]++;
        if (errors[G_LATENCY] <= 5) $display("latency: unexpected beat at cycle %0d", cycle);
      end
    end else if (est.valid !== 1'b0) begin
      errors[G_RESET]++;
      $display("reset: valid high in reset at cycle %0d", cycle);
    end
  end

  // Velocity against float64 atan2, modulo a full turn
  task automatic check_velocity(gate_t g, int velocity);
    real ideal;
    real error;
    ideal = $atan2(real'(g.im), real'(g.re)) / 3.14159265358979323846 * 32768.0;
    error = real'(velocity) - ideal;
    while (error > 32768.0) error -= 65536.0;
    while (error < -32768.0) error += 65536.0;
    if (error < 0) error = -error;
    checks[G_VELOCITY_FLOAT]++;
    if (int'($ceil(error)) > worst_velocity) worst_velocity = int'($ceil(error));
    if (error > VELOCITY_TOLERANCE) begin
      errors[G_VELOCITY_FLOAT]++;
      if (errors[G_VELOCITY_FLOAT] <= 5) begin
        $display("velocity_against_atan2: r1 (%0d, %0d) got %0d, atan2 gives %f", g.re, g.im,
                 velocity, ideal);
      end
    end
  endtask

  // Compare the log2 and exp2 pipelines every cycle
  always @(posedge clk) begin
    #0.4;
    if (log_pending.size() > 0 && log_pending[0].due == cycle) begin
      log_expect_t item;
      item = log_pending.pop_front();
      checks[item.group]++;
      if (log_out !== item.value) begin
        errors[item.group]++;
        if (errors[item.group] <= 5) begin
          $display("%s: log2(%0d) got %0d, want %0d", group_names[item.group], item.input_value,
                   log_out, item.value);
        end
      end
    end
    if (exp_pending.size() > 0 && exp_pending[0].due == cycle) begin
      exp_expect_t item;
      item = exp_pending.pop_front();
      checks[G_EXP2]++;
      if (exp_ratio !== 17'(item.value)) begin
        errors[G_EXP2]++;
        if (errors[G_EXP2] <= 5) begin
          $display("exp2_every_fraction: u %0d shift %0d got %0d, want %0d", item.fraction,
                   item.shift, exp_ratio, item.value);
        end
      end
    end
  end

  task automatic log_case(logic [63:0] value, group_e group);
    log_expect_t item;
    log_in = value;
    item.due = cycle + LOG_LATENCY;
    item.value = LOG_W'(ref_log2(value));
    item.input_value = value;
    item.group = group;
    log_pending.push_back(item);
    @(posedge clk);
    #0.1;
  endtask

  task automatic exp_case(int fraction, int shift);
    exp_expect_t item;
    exp_fraction = 16'(fraction);
    exp_shift = 5'(shift);
    item.due = cycle + EXP_LATENCY;
    item.value = ref_exp2_ratio(fraction, shift);
    item.fraction = fraction;
    item.shift = shift;
    exp_pending.push_back(item);
    @(posedge clk);
    #0.1;
  endtask

  // Check the tables against the values that the datapath document lists
  task automatic check_tables();
    real gain;
    gain = 1.0;
    checks[G_TABLES]++;
    for (int i = 0; i < 16; i++) begin
      if (round_half_up(
              $atan($pow(2.0, -i)) * 524288.0 / 3.14159265358979323846
          ) != atan_table[i]) begin
        errors[G_TABLES]++;
        $display("tables: A_%0d is not round(atan(2^-i) 2^19 / pi)", i);
      end
      gain = gain * $sqrt(1.0 + $pow(2.0, -2.0 * i));
    end
    if (round_half_up($ln(gain) / $ln(2.0) * 65536.0) != 47162) begin
      errors[G_TABLES]++;
      $display("tables: the CORDIC gain term is not 47,162");
    end
    if (log_table[0] != 0 || log_table[64] != 65536 || exp_table[0] != 65536 || exp_table[64] != 131072) begin
      errors[G_TABLES]++;
      $display("tables: table ends are wrong");
    end
  endtask

  task automatic report();
    int passed = 0;
    int failed = 0;
    for (int group = 0; group < GROUPS; group++) begin
      if (checks[group] == 0) begin
        failed++;
        $display("FAIL %s: nothing checked", group_names[group]);
      end else if (errors[group] != 0) begin
        failed++;
        $display("FAIL %s: %0d of %0d checks", group_names[group], errors[group], checks[group]);
      end else begin
        passed++;
        $display("pass %s: %0d checks", group_names[group], checks[group]);
      end
    end
    $display("velocity error against atan2 at most %0d LSB, tolerance %0d", worst_velocity,
             VELOCITY_TOLERANCE);
    $display("%0d passed, %0d failed", passed, failed);
  endtask

  initial begin
    process::self().srandom(SEED);
    void'($urandom(SEED));
    build_tables();
    corr = '0;
    log_in = '0;
    exp_fraction = '0;
    exp_shift = 5'd1;
    log_stage_valid = '0;
    exp_stage_valid = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.3 rst_n = 1'b1;
    @(posedge clk);
    #0.1;
    check_tables();

    // Log2 over every small value, every mantissa and every position
    $display("log2: every value below 2^16");
    for (int v = 0; v < 65536; v++) log_case(64'(v), G_LOG2_SMALL);
    $display("log2: every mantissa");
    for (int f = 0; f < 65536; f++) begin
      int q;
      q = 16 + f % 48;
      log_case((64'd1 << q) | (64'(f) << (q - 16)) | (random64() & ((64'd1 << (q - 16)) - 1)),
               G_LOG2_MANTISSA);
    end
    $display("log2: every position");
    for (int q = 0; q < 64; q++) begin
      for (int k = 0; k < 64; k++)
      log_case((64'd1 << q) | (random64() & ((64'd1 << q) - 1)), G_LOG2_POSITION);
      log_case((q == 63) ? 64'hFFFF_FFFF_FFFF_FFFF : ((64'd1 << (q + 1)) - 1), G_LOG2_POSITION);
    end

    // Exp2 over every fraction, and every shift at a spread of fractions
    $display("exp2: every fraction");
    for (int u = 0; u < 65536; u++) exp_case(u, 1 + u % 17);
    for (int shift = 1; shift <= 17; shift++) begin
      for (int u = 0; u < 65536; u += 257) exp_case(u, shift);
      exp_case(65535, shift);
    end
    repeat (8) @(posedge clk);
    #0.1;

    // Estimator gates with random bubbles and a reset in the middle
    build_gates();
    $display("estimator: %0d gates", gates.size());
    foreach (gates[k]) begin
      if (k == gates.size() / 2) begin
        $display("estimator: reset in traffic");
        #0.2 rst_n = 1'b0;
        checks[G_RESET] += pending.size() + 1;
        pending.delete();
        for (int c = 0; c < 4; c++) begin
          drive_gate(gates[k], 1'b0);
          @(posedge clk);
          #0.1;
        end
        #0.2 rst_n = 1'b1;
      end
      while ($urandom_range(
          3, 0
      ) == 0) begin
        corr.valid = 1'b0;
        @(posedge clk);
        #0.1;
      end
      drive_gate(gates[k], 1'b1);
      @(posedge clk);
      #0.1;
    end
    corr.valid = 1'b0;
    repeat (LATENCY + 4) @(posedge clk);
    #0.5;
    if (pending.size() != 0 || log_pending.size() != 0 || exp_pending.size() != 0) begin
      errors[G_LATENCY]++;
      $display("latency: %0d beats never came out", pending.size());
    end
    report();
    $finish;
  end

endmodule
