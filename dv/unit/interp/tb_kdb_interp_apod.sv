// Interpolation and apodization testbench

module tb_kdb_interp_apod;
  import kdb_pkg::*;

  localparam kdb_cfg_t CFG = KDB_CFG_PRODUCT;
  localparam int LANES = CFG.channels * CFG.beams / SLOTS;
  localparam int ENTRIES = CFG.line_entries;
  localparam int WIN_BANKS = 2;
  localparam int WATCHDOG_CYCLES = 200000;

  typedef struct packed {
    int                    cycle;
    kdb_slot_t             slot;
    logic                  saturate;
    kdb_term_t [LANES-1:0] term;
  } expect_t;

  logic                       clk;
  logic                       rst_n;
  kdb_line_t    [ENTRIES-1:0] line_tab;
  kdb_tab_req_t               tab_req;
  kdb_tab_rsp_t               tab_rsp;
  kdb_slot_t                  slot_in;
  kdb_tap_rsp_t               req      [LANES];
  kdb_slot_t                  slot_out;
  kdb_term_t                  term     [LANES];
  kdb_evt_t                   evt;

  kdb_interp_apod #(
      .CFG  (CFG),
      .req_t(kdb_tap_rsp_t),
      .rsp_t(kdb_term_t)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .line_tab_i(line_tab),
      .tab_req_i (tab_req),
      .tab_rsp_o (tab_rsp),
      .slot_i    (slot_in),
      .req_i     (req),
      .slot_o    (slot_out),
      .rsp_o     (term),
      .evt_o     (evt)
  );

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  // Reference tables
  int      ref_coef        [   PHASES] [       TAPS];
  int      ref_win         [WIN_BANKS] [WIN_ENTRIES];

  expect_t expected        [        $];
  int      cycle;
  int      latency;
  int      errors;
  int      checks;
  int      passed;
  int      failed;
  int      saturations;
  int      read_pending;
  int      read_expect;
  logic    saturate_last;

  // Traffic knobs
  int      slot_percent;
  int      valid_percent;
  int      active_percent;
  int      extreme_percent;

  function automatic int random_range(int low, int high);
    return low + int'($urandom_range(0, high - low));
  endfunction

  function automatic void error(string text);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  // Rational rounded to the nearest integer, halves away from zero
  function automatic int round_away(longint numerator, longint denominator);
    if (numerator >= 0) return int'((2 * numerator + denominator) / (2 * denominator));
    return -int'((-2 * numerator + denominator) / (2 * denominator));
  endfunction

  // Cubic Lagrange coefficient times 2^14, from mu = phase/16
  function automatic int lagrange(int phase, int tap);
    longint p = phase;
    case (tap)
      0: return round_away(-2 * p * (p - 16) * (p - 32), 3);
      1: return round_away(2 * (p + 16) * (p - 16) * (p - 32), 1);
      2: return round_away(-2 * (p + 16) * p * (p - 32), 1);
      default: return round_away(2 * (p + 16) * p * (p - 16), 3);
    endcase
  endfunction

  function automatic longint saturate(longint value, int width, ref logic clipped);
    longint high = (longint'(1) <<< (width - 1)) - 1;
    longint low = -(longint'(1) <<< (width - 1));
    if (value > high) begin
      clipped = 1'b1;
      return high;
    end
    if (value < low) begin
      clipped = 1'b1;
      return low;
    end
    return value;
  endfunction

  // Terms from the specification's formulas
  function automatic kdb_term_t model_term(kdb_tap_rsp_t request, logic bank, ref logic clipped);
    kdb_term_t result = '0;
    longint sum = 0;
    longint interp;
    longint weighted;
    logic clip_interp = 1'b0;
    logic clip_main = 1'b0;
    result.valid = request.valid;
    for (int tap = 0; tap < TAPS; tap++) begin
      sum += longint'(ref_coef[request.phase][tap]) * longint'($signed(request.taps[tap]));
    end
    interp = saturate((sum + 4096) >>> 13, INTERP_W, clip_interp);
    weighted =
        saturate((interp * longint'(ref_win[bank][request.win_idx]) + 64) >>> 7, TERM_W, clip_main);
    clipped = 1'b0;
    if (request.valid && request.active) begin
      result.main = TERM_W'(weighted);
      if (request.dax_b) result.dax_b = DAX_W'(interp);
      else result.dax_a = DAX_W'(interp);
      clipped = clip_interp || clip_main;
    end
    return result;
  endfunction

  function automatic logic [SAMPLE_W-1:0] random_sample();
    if (random_range(0, 99) < extreme_percent) begin
      return $urandom_range(0, 1) ? SAMPLE_W'(1 << (SAMPLE_W - 1)) :
          SAMPLE_W'((1 << (SAMPLE_W - 1)) - 1);
    end
    return SAMPLE_W'($urandom());
  endfunction

  // Compare the outputs registered at the last edge
  task automatic check_outputs();
    logic saturate_now = 1'b0;
    if (tab_req.valid && !tab_req.write && read_pending >= 0) begin
      checks++;
      if (tab_rsp.rdata !== APB_DW'(read_expect)) begin
        error($sformatf(
              "table read %0d index %0d: %h, want %h",
              read_pending,
              tab_req.index,
              tab_rsp.rdata,
              read_expect
              ));
      end
    end
    if (evt.flag[FLAG_SATURATE] !== saturate_last) begin
      error($sformatf("saturate event %b, want %b", evt.flag[FLAG_SATURATE], saturate_last));
    end
    if ((evt & ~(kdb_evt_t'(1) << (6 + FLAG_SATURATE))) != '0) error("unexpected event bit");
    if (slot_out.valid) begin
      if (expected.size() == 0) begin
        error("slot without a request");
      end else begin
        expect_t item = expected.pop_front();
        checks++;
        saturate_now = item.saturate;
        if (latency < 0) latency = cycle - item.cycle;
        else if (cycle - item.cycle != latency) error("latency changed");
        if (slot_out != item.slot) error("slot sideband differs");
        for (int lane = 0; lane < LANES; lane++) begin
          if (term[lane] != item.term[lane]) begin
            error($sformatf(
                  "lane %0d: valid %b main %0d a %0d b %0d, want valid %b main %0d a %0d b %0d",
                  lane,
                  term[lane].valid,
                  term[lane].main,
                  term[lane].dax_a,
                  term[lane].dax_b,
                  item.term[lane].valid,
                  item.term[lane].main,
                  item.term[lane].dax_a,
                  item.term[lane].dax_b
                  ));
          end
        end
      end
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (term[lane].valid) error($sformatf("lane %0d valid outside a slot", lane));
      end
    end
    saturate_last = saturate_now;
  endtask

  // Drive the lanes for the next edge
  task automatic drive_traffic();
    slot_in = $urandom();
    slot_in.valid = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      req[lane] = {$urandom(), $urandom(), $urandom()};
      req[lane].valid = 1'b0;
    end
    if (random_range(0, 99) < slot_percent) begin
      expect_t item = '0;
      logic bank;
      slot_in.valid = 1'b1;
      bank = line_tab[slot_in.tag.entry].win_bank;
      item.cycle = cycle;
      item.slot = slot_in;
      for (int lane = 0; lane < LANES; lane++) begin
        logic clipped;
        req[lane].valid  = random_range(0, 99) < valid_percent;
        req[lane].active = random_range(0, 99) < active_percent;
        for (int tap = 0; tap < TAPS; tap++) req[lane].taps[tap] = random_sample();
        item.term[lane] = model_term(req[lane], bank, clipped);
        if (clipped) begin
          item.saturate = 1'b1;
          saturations++;
        end
      end
      expected.push_back(item);
    end
  endtask

  task automatic step();
    @(negedge clk);
    cycle++;
    check_outputs();
    tab_req = '0;
    read_pending = -1;
    drive_traffic();
  endtask

  // Table access
  task automatic table_write(kdb_table_e table_sel, int index, int value);
    @(negedge clk);
    cycle++;
    check_outputs();
    drive_traffic();
    read_pending = -1;
    tab_req = '{
        valid: 1'b1,
        write: 1'b1,
        table_sel: table_sel,
        index: 10'(index),
        wdata: APB_DW'(value)
    };
    // Indices past a table's end change nothing
    if (table_sel == TAB_COEF && index < PHASES * TAPS) begin
      ref_coef[index/TAPS][index%TAPS] = int'($signed(16'(value)));
    end
    if (table_sel == TAB_WIN && index < WIN_BANKS * WIN_ENTRIES) begin
      ref_win[index/WIN_ENTRIES][index%WIN_ENTRIES] = value & 16'hFFFF;
    end
  endtask

  task automatic table_read(kdb_table_e table_sel, int index);
    @(negedge clk);
    cycle++;
    check_outputs();
    drive_traffic();
    tab_req = '{
        valid: 1'b1,
        write: 1'b0,
        table_sel: table_sel,
        index: 10'(index),
        wdata: $urandom()
    };
    read_pending = index;
    if (table_sel == TAB_COEF) read_expect = ref_coef[index/TAPS][index%TAPS] & 16'hFFFF;
    else read_expect = ref_win[index/WIN_ENTRIES][index%WIN_ENTRIES];
    @(negedge clk);
    cycle++;
    check_outputs();
    tab_req = '0;
    read_pending = -1;
    drive_traffic();
  endtask

  task automatic read_all_tables();
    for (int index = 0; index < PHASES * TAPS; index++) table_read(TAB_COEF, index);
    for (int index = 0; index < WIN_BANKS * WIN_ENTRIES; index++) table_read(TAB_WIN, index);
  endtask

  task automatic reset_reference();
    for (int phase = 0; phase < PHASES; phase++) begin
      for (int tap = 0; tap < TAPS; tap++) ref_coef[phase][tap] = lagrange(phase, tap);
    end
    for (int bank = 0; bank < WIN_BANKS; bank++) begin
      for (int entry = 0; entry < WIN_ENTRIES; entry++) ref_win[bank][entry] = WEIGHT_ONE;
    end
  endtask

  task automatic quiet(int cycles);
    int keep = slot_percent;
    slot_percent = 0;
    repeat (cycles) step();
    slot_percent = keep;
  endtask

  task automatic randomize_line_table();
    for (int entry = 0; entry < ENTRIES; entry++) line_tab[entry] = {$urandom(), $urandom()};
  endtask

  task automatic scenario_begin(string title);
    $display("%s", title);
    errors = 0;
    checks = 0;
  endtask

  task automatic scenario_end(string title);
    if (errors == 0 && checks > 0) begin
      passed++;
      $display("PASS %s (%0d checks)", title, checks);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors, %0d checks)", title, errors, checks);
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("interpolation testbench, seed %0d", seed);
    passed = 0;
    failed = 0;
    cycle = 0;
    latency = -1;
    saturate_last = 1'b0;
    saturations = 0;
    read_pending = -1;
    slot_percent = 0;
    valid_percent = 90;
    active_percent = 80;
    extreme_percent = 10;
    rst_n = 1'b0;
    tab_req = '0;
    slot_in = '0;
    for (int lane = 0; lane < LANES; lane++) req[lane] = '0;
    randomize_line_table();
    reset_reference();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Reset values against the Lagrange formula
    scenario_begin("reading every table entry after reset");
    read_all_tables();
    scenario_end("reset values of COEF and WIN");

    // Lagrange filter, unit window
    scenario_begin("traffic with the reset tables");
    slot_percent = 90;
    repeat (3000) step();
    quiet(12);
    scenario_end("arithmetic with the reset tables");

    // Random tables, then traffic
    scenario_begin("random coefficients and windows");
    slot_percent = 0;
    quiet(12);
    for (int index = 0; index < PHASES * TAPS; index++) begin
      table_write(TAB_COEF, index, random_range(0, 3) == 0 ? $urandom_range(0, 65535
                  ) : random_range(-9000, 20000));
    end
    for (int index = 0; index < WIN_BANKS * WIN_ENTRIES; index++) begin
      table_write(TAB_WIN, index, $urandom_range(0, 65535));
    end
    read_all_tables();
    quiet(12);
    randomize_line_table();
    slot_percent = 85;
    extreme_percent = 30;
    saturations = 0;
    repeat (4000) step();
    quiet(12);
    if (saturations == 0) error("no saturation was exercised");
    scenario_end($sformatf("arithmetic with random tables (%0d saturating contexts)", saturations));

    // Other tables on the bus leave these alone
    scenario_begin("writes to other tables and past the table ends");
    for (int index = 0; index < 64; index++) begin
      tab_req = '0;
      table_write(index % 2 ? TAB_FIR : TAB_ELEM, index, $urandom());
    end
    for (int index = PHASES * TAPS; index < 1024; index += 37) begin
      table_write(TAB_COEF, index, $urandom());
    end
    for (int index = WIN_BANKS * WIN_ENTRIES; index < 1024; index += 29) begin
      table_write(TAB_WIN, index, $urandom());
    end
    quiet(2);
    read_all_tables();
    scenario_end("table select and index decoding");

    // Rewrite one window bank while lines use the other
    scenario_begin("window writes under traffic");
    for (int bank = 0; bank < WIN_BANKS; bank++) begin
      quiet(12);
      for (int entry = 0; entry < ENTRIES; entry++) line_tab[entry].win_bank = !bank[0];
      slot_percent = 90;
      repeat (20) step();
      for (int entry = 0; entry < WIN_ENTRIES; entry++) begin
        table_write(TAB_WIN, bank * WIN_ENTRIES + entry, $urandom_range(0, 65535));
        step();
      end
      repeat (20) step();
      quiet(12);
    end
    read_all_tables();
    scenario_end("window bank rewritten while the other is in use");

    // Reset under traffic returns every table to its reset value
    scenario_begin("reset under traffic");
    slot_percent = 90;
    repeat (200) step();
    @(negedge clk);
    rst_n = 1'b0;
    expected.delete();
    saturate_last = 1'b0;
    slot_in = '0;
    for (int lane = 0; lane < LANES; lane++) req[lane].valid = 1'b0;
    repeat (2) @(negedge clk);
    checks++;
    if (slot_out.valid || evt != '0) error("outputs active in reset");
    for (int lane = 0; lane < LANES; lane++)
    if (term[lane] != '0) error("term not cleared in reset");
    rst_n = 1'b1;
    cycle += 3;
    latency = -1;
    reset_reference();
    slot_percent = 0;
    read_all_tables();
    slot_percent = 90;
    extreme_percent = 10;
    repeat (1000) step();
    quiet(12);
    scenario_end("reset under traffic");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "interpolation testbench failed");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("ERROR watchdog: %0d cycles without finishing", WATCHDOG_CYCLES);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "interpolation testbench timed out");
  end

endmodule
