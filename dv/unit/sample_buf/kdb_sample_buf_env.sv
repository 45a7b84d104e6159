// Sample buffer test environment

module kdb_sample_buf_env
  import kdb_pkg::*;
#(
    parameter kdb_cfg_t CFG = KDB_CFG_PRODUCT,
    parameter int SLOT_DELAY = 1,
    parameter string NAME = "product"
) (
    input  logic clk,
    input  int   seed,
    input  logic start,
    output logic done,
    output int   passed,
    output int   failed
);

  localparam int LANES = CFG.channels * CFG.beams / SLOTS;
  localparam int CHANNELS = CFG.channels;
  localparam int BEAMS = CFG.beams;
  localparam int LANE_CHANNELS = SLOTS / BEAMS;
  localparam int WINDOW_LOW = 1015;
  localparam int WINDOW_HIGH = 11;
  localparam int MAX_LINES = 64;

  typedef struct packed {
    int                       cycle;
    kdb_slot_t                slot;
    logic [LANES-1:0]         valid;
    kdb_tap_rsp_t [LANES-1:0] rsp;
  } expect_t;

  typedef struct packed {
    int   start_count;
    int   length;
    logic closed;
  } line_t;

  typedef struct packed {
    int start_cycle;
    int newest;
    int line;
  } period_t;

  // Design under test
  logic                                      rst_n;
  logic                                      sample_we;
  logic         [ RING_AW-1:0]               sample_addr;
  logic         [CHANNELS-1:0][SAMPLE_W-1:0] sample_data;
  kdb_slot_t                                 slot_in;
  kdb_tap_req_t                              req         [LANES];
  kdb_slot_t                                 slot_out;
  kdb_tap_rsp_t                              rsp         [LANES];

  kdb_sample_buf #(
      .CFG  (CFG),
      .req_t(kdb_tap_req_t),
      .rsp_t(kdb_tap_rsp_t)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .sample_we_i  (sample_we),
      .sample_addr_i(sample_addr),
      .sample_data_i(sample_data),
      .slot_i       (slot_in),
      .req_i        (req),
      .slot_o       (slot_out),
      .rsp_o        (rsp)
  );

  // Shadow ring: the sample count held at each address of each channel
  int                     shadow_count  [ CHANNELS] [RING_SAMPLES];
  logic    [SAMPLE_W-1:0] shadow_value  [ CHANNELS] [RING_SAMPLES];

  expect_t                expected      [        $];
  period_t                periods       [        $];
  line_t                  lines         [MAX_LINES];
  int                     line_count;
  int                     cycle;
  int                     count;
  int                     next_start;
  int                     last_start;
  int                     latency;
  int                     errors;
  int                     checks;
  int                     ring_wraps;
  int                     zeroed_low;
  int                     zeroed_high;
  int                     window_edges;

  // Scenario knobs
  int                     period_min;
  int                     period_max;
  int                     valid_percent;
  int                     trigger_min;
  int                     trigger_max;
  int                     end_bias;
  int                     next_trigger;

  function automatic int random_range(int low, int high);
    return low + int'($urandom_range(0, high - low));
  endfunction

  function automatic void error(string text);
    errors++;
    if (errors <= 10) $display("[%s] ERROR cycle %0d: %s", NAME, cycle, text);
  endfunction

  // Start a new line at the current sample
  function automatic void trigger_line();
    if (line_count > 0) begin
      lines[(line_count-1)%MAX_LINES].closed = 1'b1;
      lines[(line_count-1)%MAX_LINES].length = count - lines[(line_count-1)%MAX_LINES].start_count;
    end
    lines[line_count%MAX_LINES] = '{start_count: count, length: 0, closed: 1'b0};
    line_count++;
    next_trigger = count + random_range(trigger_min, trigger_max);
  endfunction

  // Pick a read position inside the buffer window
  function automatic int pick_tap(int newest_line_sample, line_t line);
    int low = newest_line_sample - WINDOW_LOW;
    int high = newest_line_sample - WINDOW_HIGH;
    int tap;
    int choice = random_range(0, 99);
    if (choice < end_bias / 2) begin
      tap = random_range(-4, 1);
    end else if (choice < end_bias && line.closed) begin
      tap = line.length + random_range(-4, 1);
    end else if (choice < end_bias + 10) begin
      tap = (choice % 2) ? low : high;
    end else begin
      tap = random_range(low, high);
    end
    if (tap < low || tap > high) tap = random_range(low, high);
    if (tap == low || tap == high) window_edges++;
    return tap;
  endfunction

  // Expected taps from the shadow ring
  function automatic kdb_tap_rsp_t model_taps(int channel, kdb_tap_req_t request, line_t line);
    kdb_tap_rsp_t result = '0;
    result.valid = request.valid;
    if (!request.valid) return result;
    result.phase   = request.phase;
    result.active  = request.active;
    result.win_idx = request.win_idx;
    result.dax_b   = request.dax_b;
    if ((line.start_count + int'(request.tap0)) % RING_SAMPLES > RING_SAMPLES - TAPS) ring_wraps++;
    for (int tap = 0; tap < TAPS; tap++) begin
      int sample = int'(request.tap0) + tap;
      int address = (line.start_count + sample) % RING_SAMPLES;
      if (sample < 0) begin
        zeroed_low++;
      end else if (line.closed && sample >= line.length) begin
        zeroed_high++;
      end else begin
        if (shadow_count[channel][address] != line.start_count + sample) begin
          error($sformatf(
                "channel %0d line sample %0d: ring holds count %0d, want %0d",
                channel,
                sample,
                shadow_count[channel][address],
                line.start_count + sample
                ));
        end
        result.taps[tap] = shadow_value[channel][address];
      end
    end
    return result;
  endfunction

  // Compare the outputs registered at the last edge
  task automatic check_outputs();
    if (!slot_out.valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (rsp[lane].valid) error($sformatf("lane %0d valid outside a slot", lane));
      end
      return;
    end
    if (expected.size() == 0) begin
      error("slot without a request");
      return;
    end
    begin
      expect_t item = expected.pop_front();
      checks++;
      if (latency < 0) latency = cycle - item.cycle;
      else if (cycle - item.cycle != latency)
        error($sformatf("latency %0d, was %0d", cycle - item.cycle, latency));
      if (slot_out != item.slot) error("slot sideband differs");
      for (int lane = 0; lane < LANES; lane++) begin
        kdb_tap_rsp_t want = item.rsp[lane];
        if (rsp[lane].valid != want.valid || rsp[lane].taps != want.taps) begin
          error($sformatf(
                "slot %0d lane %0d: taps %h valid %b, want %h valid %b",
                item.slot.slot,
                lane,
                rsp[lane].taps,
                rsp[lane].valid,
                want.taps,
                want.valid
                ));
        end else if (want.valid && (rsp[lane].phase != want.phase
            || rsp[lane].active != want.active || rsp[lane].win_idx != want.win_idx
            || rsp[lane].dax_b != want.dax_b)) begin
          error($sformatf("slot %0d lane %0d: context fields differ", item.slot.slot, lane));
        end
      end
    end
  endtask

  // Drive the inputs sampled at the next edge
  task automatic drive_inputs();
    sample_we   = 1'b0;
    sample_addr = $urandom();
    for (int channel = 0; channel < CHANNELS; channel++) sample_data[channel] = $urandom();
    slot_in = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      req[lane] = $urandom();
      req[lane].valid = 1'b0;
    end

    // Sample period
    if (cycle == next_start) begin
      if (line_count == 0 || count >= next_trigger) trigger_line();
      sample_we   = 1'b1;
      sample_addr = RING_AW'(count);
      for (int channel = 0; channel < CHANNELS; channel++) begin
        shadow_count[channel][count%RING_SAMPLES] = count;
        shadow_value[channel][count%RING_SAMPLES] = sample_data[channel];
      end
      begin
        int oldest = (line_count > 8) ? line_count - 8 : 0;
        periods.push_back('{start_cycle: cycle, newest: count,
                          line: random_range(oldest, line_count - 1)});
      end
      count++;
      last_start = cycle;
      next_start = cycle + random_range(period_min, period_max);
    end

    // Lane slots of the oldest period in flight
    while (periods.size() > 0 && cycle >= periods[0].start_cycle + SLOT_DELAY + SLOTS) begin
      void'(periods.pop_front());
    end
    if (periods.size() > 0 && cycle >= periods[0].start_cycle + SLOT_DELAY) begin
      period_t period = periods[0];
      line_t line = lines[period.line%MAX_LINES];
      int slot = cycle - period.start_cycle - SLOT_DELAY;
      int newest = period.newest - line.start_count;
      expect_t item = '0;
      slot_in.valid = 1'b1;
      slot_in.slot = SLOT_W'(slot);
      slot_in.tag = $urandom();
      slot_in.line_base = RING_AW'(line.start_count);
      slot_in.own_end = LSAMPLE_W'(line.length);
      slot_in.own_open = !line.closed;
      if (!line.closed) slot_in.own_end = LSAMPLE_W'($urandom());
      item.cycle = cycle;
      item.slot  = slot_in;
      for (int lane = 0; lane < LANES; lane++) begin
        int channel = lane * LANE_CHANNELS + slot / BEAMS;
        if (random_range(0, 99) < valid_percent) begin
          req[lane].valid = 1'b1;
          req[lane].tap0  = TAP_W'(pick_tap(newest, line));
        end
        item.rsp[lane] = model_taps(channel, req[lane], line);
      end
      expected.push_back(item);
    end
  endtask

  task automatic step();
    @(negedge clk);
    cycle++;
    check_outputs();
    drive_inputs();
  endtask

  task automatic restart();
    count = 0;
    line_count = 0;
    last_start = -100;
    next_start = cycle + 3;
    periods.delete();
    for (int channel = 0; channel < CHANNELS; channel++) begin
      for (int address = 0; address < RING_SAMPLES; address++) begin
        shadow_count[channel][address] = -1;
      end
    end
  endtask

  // Restart the period schedule without breaking the enable spacing
  task automatic resume();
    next_start = (last_start + period_min > cycle + 1) ? last_start + period_min : cycle + 1;
  endtask

  task automatic run_periods(int periods_to_run);
    int target = count + periods_to_run;
    while (count < target) step();
  endtask

  task automatic drain();
    int stop = cycle + SLOT_DELAY + SLOTS + 8;
    period_min = 1 << 30;
    period_max = 1 << 30;
    next_start = -1;
    while (cycle < stop) step();
    if (expected.size() != 0) error($sformatf("%0d slots never came out", expected.size()));
    expected.delete();
  endtask

  task automatic scenario_begin();
    errors = 0;
    checks = 0;
  endtask

  task automatic scenario_end(string title);
    if (errors == 0 && checks > 0) begin
      passed++;
      $display("[%s] PASS %s (%0d slots checked)", NAME, title, checks);
    end else begin
      failed++;
      $display("[%s] FAIL %s (%0d errors, %0d slots checked)", NAME, title, errors, checks);
    end
  endtask

  initial begin
    done = 1'b0;
    passed = 0;
    failed = 0;
    rst_n = 1'b0;
    cycle = 0;
    latency = -1;
    ring_wraps = 0;
    zeroed_low = 0;
    zeroed_high = 0;
    window_edges = 0;
    sample_we = 1'b0;
    slot_in = '0;
    for (int lane = 0; lane < LANES; lane++) req[lane] = '0;
    wait (start);
    void'($urandom(seed));
    restart();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Bank schedule at every period length, full load
    scenario_begin();
    valid_percent = 100;
    end_bias = 0;
    trigger_min = 400;
    trigger_max = 1500;
    for (int k = MIN_PERIOD; k <= 20; k++) begin
      $display("[%s] period of %0d cycles", NAME, k);
      period_min = k;
      period_max = k;
      resume();
      run_periods(100);
    end
    drain();
    scenario_end("bank schedule for k = 8 to 20 at full load");

    // Ring wrap with random spacing
    scenario_begin();
    $display("[%s] ring wrap, period length changing every sample", NAME);
    valid_percent = 80;
    end_bias = 20;
    trigger_min = 200;
    trigger_max = 1500;
    period_min = MIN_PERIOD;
    period_max = 20;
    resume();
    run_periods(2600);
    drain();
    scenario_end($sformatf("ring wrap over %0d samples", count));

    // Line ends with frequent triggers
    scenario_begin();
    $display("[%s] zero substitution at line ends", NAME);
    valid_percent = 90;
    end_bias = 80;
    trigger_min = 12;
    trigger_max = 300;
    period_min = MIN_PERIOD;
    period_max = 10;
    resume();
    zeroed_low  = 0;
    zeroed_high = 0;
    run_periods(800);
    drain();
    if (zeroed_low == 0 || zeroed_high == 0) error("no zeroed tap at one of the line ends");
    scenario_end($sformatf("line ends (%0d taps zeroed before, %0d after)", zeroed_low, zeroed_high
                 ));

    // Reset in the middle of a period, then a fresh ring
    scenario_begin();
    $display("[%s] reset under traffic", NAME);
    valid_percent = 90;
    end_bias = 30;
    trigger_min = 100;
    trigger_max = 900;
    period_min = MIN_PERIOD;
    period_max = 12;
    resume();
    run_periods(150);
    repeat (SLOT_DELAY + 3) step();
    @(negedge clk);
    rst_n = 1'b0;
    expected.delete();
    sample_we = 1'b0;
    slot_in   = '0;
    for (int lane = 0; lane < LANES; lane++) req[lane].valid = 1'b0;
    repeat (2) @(negedge clk);
    if (slot_out.valid) error("slot output valid in reset");
    for (int lane = 0; lane < LANES; lane++) if (rsp[lane].valid) error("response valid in reset");
    rst_n = 1'b1;
    cycle += 3;
    restart();
    latency = -1;
    run_periods(1200);
    drain();
    scenario_end("reset under traffic and refill");

    $display("[%s] %0d taps at a window edge, %0d reads across the ring end", NAME, window_edges,
             ring_wraps);
    done = 1'b1;
  end

endmodule
