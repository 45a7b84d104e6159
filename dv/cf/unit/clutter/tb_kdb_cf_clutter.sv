// Clutter filter unit testbench

module tb_kdb_cf_clutter;
  import kdb_cf_pkg::*;

  parameter int SEED = 1;
  parameter int FIFO_DEPTH = 64;
  parameter int RANDOM_ENSEMBLES = 24;

  localparam kdb_cf_cfg_t CFG = '{
      capacity: 16384,
      macro_words: 2048,
      lanes: 16,
      fifo_depth: FIFO_DEPTH
  };
  localparam int CAPACITY = CFG.capacity;
  localparam int LANES = CFG.lanes;
  localparam int LATENCY = 5;
  localparam int PAGE_LATENCY = MEM_READ_LATENCY;
  localparam int CASE_LIMIT = 200_000;
  localparam int WATCHDOG = 2_000_000;

  // One ensemble as the ingest would offer it
  class ensemble;
    int rounds;
    int rows;
    int lines;
    int beams;
    int gates;
    int window;
    int page;
    int threshold;
    bit fault[SLOTS_MAX];
    int coef[ROUNDS_MAX][ROUNDS_MAX];
    int beat_i[];
    int beat_q[];
    int buffer;

    function int slots();
      return lines * beams;
    endfunction

    function int beats();
      return rounds * slots() * gates;
    endfunction
  endclass

  // One gate the filter owes
  typedef struct {
    int          y_i[ROUNDS_MAX];
    int          y_q[ROUNDS_MAX];
    int          rows;
    kdb_cf_tag_t tag;
    int          first_cycle;
  } gate_t;

  logic                 clk;
  logic                 rst_n;
  kdb_cf_full_t         full;
  kdb_cf_read_ctl_t     read_ctl;
  kdb_cf_rd_req_t       rd_req;
  kdb_cf_rd_rsp_t       rd_rsp;
  kdb_cf_coef_req_t     coef_req;
  kdb_cf_coef_rsp_t     coef_rsp;
  kdb_cf_page_evt_t     page_evt;
  logic                 credit_return;
  kdb_cf_y_t            y;
  logic                 busy;

  int                   cycle = 0;
  int                   passed = 0;
  int                   failed = 0;
  int                   errors = 0;
  int                   y_seen = 0;
  int                   reads_seen = 0;
  int                   same_cycle_returns = 0;
  int                   credit_waits = 0;

  // Memory and register models
  logic          [31:0] memory       [2][CAPACITY];
  int                   buffer_state [2];
  int                   page_users   [2];
  ensemble              page_owner   [2];
  logic                 read_valid   [1:2];
  logic          [31:0] read_data    [1:2];

  // Stimulus and expectations
  ensemble              to_fill      [$];
  ensemble              offered      [$];
  ensemble              reading;
  int                   next_addr;
  int                   last_read_cycle;
  int                   gap_until;
  gate_t                owed_gates   [$];
  int                   owed_releases[$];
  int                   owed_pages   [$];
  int                   credits_model;
  int                   credits_owed;
  int                   return_percent = 80;
  int                   fill_delay;
  bit                   checking = 1'b0;
  bit                   gate_started;

  localparam int FREE = 0;
  localparam int FULL = 1;
  localparam int READING = 2;

  kdb_cf_clutter #(
      .CFG       (CFG),
      .full_t    (kdb_cf_full_t),
      .read_ctl_t(kdb_cf_read_ctl_t),
      .rd_req_t  (kdb_cf_rd_req_t),
      .rd_rsp_t  (kdb_cf_rd_rsp_t),
      .coef_req_t(kdb_cf_coef_req_t),
      .coef_rsp_t(kdb_cf_coef_rsp_t),
      .page_evt_t(kdb_cf_page_evt_t),
      .y_t       (kdb_cf_y_t)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .full_i         (full),
      .read_ctl_o     (read_ctl),
      .rd_req_o       (rd_req),
      .rd_rsp_i       (rd_rsp),
      .coef_req_o     (coef_req),
      .coef_rsp_i     (coef_rsp),
      .page_evt_o     (page_evt),
      .credit_return_i(credit_return),
      .y_o            (y),
      .busy_o         (busy)
  );

  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  function automatic void mismatch(string text);
    errors++;
    if (errors <= 20) $display("  error at cycle %0d: %s", cycle, text);
  endfunction

  // Compute one gate from the datapath rules
  function automatic gate_t expect_gate(ensemble item, int slot, int gate);
    gate_t result;
    longint acc_i;
    longint acc_q;
    int addr;
    for (int m = 0; m < item.rows; m++) begin
      acc_i = 0;
      acc_q = 0;
      for (int n = 0; n < item.rounds; n++) begin
        addr = (slot * item.gates + gate) * item.rounds + n;
        acc_i += longint'(item.coef[m][n]) * longint'(item.beat_i[addr]);
        acc_q += longint'(item.coef[m][n]) * longint'(item.beat_q[addr]);
      end
      result.y_i[m] = int'((acc_i + 128) >>> 8);
      result.y_q[m] = int'((acc_q + 128) >>> 8);
    end
    result.rows           = item.rows;
    result.tag            = '0;
    result.tag.slot       = SLOT_W'(slot);
    result.tag.line_first = gate == 0;
    result.tag.line_last  = gate == item.gates - 1;
    result.tag.ens_first  = slot == 0 && gate == 0;
    result.tag.ens_last   = slot == item.slots() - 1 && gate == item.gates - 1;
    result.tag.fault      = item.fault[slot];
    result.tag.rows       = N_W'(item.rows);
    result.tag.window     = W_W'(item.window);
    result.tag.threshold  = POWER_W'(item.threshold);
    return result;
  endfunction

  function automatic int sign16(int value);
    return int'($signed(16'(value)));
  endfunction

  // Build an ensemble, its page shared with any user still holding it
  function automatic ensemble make_ensemble(int rounds, int rows, int lines, int beams, int gates,
                                            int window, int page, int sample_kind, int coef_kind);
    ensemble item = new();
    item.rounds = rounds;
    item.rows = rows;
    item.lines = lines;
    item.beams = beams;
    item.gates = gates;
    item.window = window;
    item.page = page;
    item.threshold = $urandom_range(65535, 0);
    foreach (item.fault[s]) item.fault[s] = $urandom_range(1, 0);
    foreach (item.coef[m, n]) begin
      case (coef_kind)
        1: item.coef[m][n] = -32768;
        2: item.coef[m][n] = (m + n) % 2 ? -32768 : 32767;
        default: item.coef[m][n] = sign16($urandom);
      endcase
    end
    item.beat_i = new[item.beats()];
    item.beat_q = new[item.beats()];
    foreach (item.beat_i[a]) begin
      case (sample_kind)
        1: begin
          item.beat_i[a] = -32768;
          item.beat_q[a] = -32768;
        end
        2: begin
          item.beat_i[a] = (a % item.rounds) % 2 ? -32768 : 32767;
          item.beat_q[a] = (a % item.rounds) % 2 ? 32767 : -32768;
        end
        default: begin
          item.beat_i[a] = sign16($urandom);
          item.beat_q[a] = sign16($urandom);
        end
      endcase
    end
    return item;
  endfunction

  function automatic ensemble random_ensemble();
    int rounds = $urandom_range(ROUNDS_MAX, ROUNDS_MIN);
    int lines = $urandom_range(LINES_MAX, 1);
    int beams = $urandom_range(BEAMS_MAX, 1);
    int most = CAPACITY / (rounds * lines * beams);
    int gates;
    if (most > GATES_MAX) most = GATES_MAX;
    gates = $urandom_range(3, 0) == 0 ? $urandom_range(most, GATES_MIN)
                                      : $urandom_range(most < 24 ? most : 24, GATES_MIN);
    return make_ensemble(rounds, $urandom_range(rounds, 2), lines, beams, gates,
                         $urandom_range(WINDOW_MAX, 1), $urandom_range(1, 0), 0, 0);
  endfunction

  // Answer reads two cycles later and columns one cycle later
  task automatic answer_requests();
    read_valid[2] <= read_valid[1];
    read_data[2]  <= read_data[1];
    read_valid[1] <= rd_req.re;
    read_data[1]  <= rd_req.re ? memory[rd_req.buffer][rd_req.addr] : $urandom;
    for (int m = 0; m < ROUNDS_MAX; m++) begin
      if (coef_req.valid && page_users[coef_req.page] != 0) begin
        coef_rsp.column[m] <= COEF_W'(page_owner[coef_req.page].coef[m][coef_req.column]);
      end else begin
        coef_rsp.column[m] <= COEF_W'($urandom);
      end
    end
  endtask

  function automatic bit same_coef(ensemble first, ensemble second);
    foreach (first.coef[m, n]) begin
      if (first.coef[m][n] != second.coef[m][n]) return 1'b0;
    end
    return 1'b1;
  endfunction

  assign rd_rsp.valid = read_valid[2];
  assign rd_rsp.data  = read_data[2];

  // Check every read against the buffer walk
  task automatic check_read();
    int rounds;
    int gate_index;
    int round;
    bit line_end;
    if (reading == null) begin
      mismatch("read with no buffer taken");
      return;
    end
    reads_seen++;
    rounds = reading.rounds;
    round = next_addr % rounds;
    gate_index = next_addr / rounds;
    if (rd_req.buffer != 1'(reading.buffer) || int'(rd_req.addr) != next_addr) begin
      mismatch($sformatf("read buffer %0d address %0d, expected buffer %0d address %0d",
                      rd_req.buffer, rd_req.addr, reading.buffer, next_addr));
    end
    if (round == 0) begin
      gate_started = 1'b1;
      if (credits_model == 0) mismatch("gate started without a credit");
      if (cycle < gap_until) mismatch($sformatf("gate started %0d cycles into the line gap",
                                             gap_until - cycle));
    end else if (cycle != last_read_cycle + 1) begin
      mismatch("gate read not in consecutive cycles");
    end
    if (read_ctl.release_buffer != (next_addr == reading.beats() - 1)) begin
      mismatch($sformatf("release_buffer %0d at address %0d of %0d", read_ctl.release_buffer,
                      next_addr, reading.beats()));
    end
    last_read_cycle = cycle;
    if (round == rounds - 1) begin
      gate_t item;
      item = expect_gate(reading, gate_index / reading.gates, gate_index % reading.gates);
      item.first_cycle = cycle + LATENCY;
      owed_gates.push_back(item);
      line_end = gate_index % reading.gates == reading.gates - 1;
      if (line_end) gap_until = cycle + 1 + (reading.window / 2) * rounds;
      if (next_addr == reading.beats() - 1) begin
        owed_releases.push_back(cycle + PAGE_LATENCY);
        owed_pages.push_back(reading.page);
      end
    end
    next_addr++;
  endtask

  // Check one filter output
  int row_index = 0;

  task automatic check_y();
    gate_t item;
    y_seen++;
    if (owed_gates.size() == 0) begin
      mismatch("y with no gate owed");
      return;
    end
    item = owed_gates[0];
    if (cycle != item.first_cycle + row_index) begin
      mismatch($sformatf("row %0d at cycle %0d, expected %0d", row_index, cycle,
                      item.first_cycle + row_index));
    end
    if (y.y_i != Y_W'(item.y_i[row_index]) || y.y_q != Y_W'(item.y_q[row_index])) begin
      mismatch($sformatf("slot %0d row %0d: y (%0d, %0d), expected (%0d, %0d)", item.tag.slot,
                      row_index, y.y_i, y.y_q, item.y_i[row_index], item.y_q[row_index]));
    end
    if (y.row_first != (row_index == 0) || y.row_last != (row_index == item.rows - 1)) begin
      mismatch($sformatf("row %0d marked first %0d last %0d", row_index, y.row_first, y.row_last));
    end
    if (y.tag != item.tag) begin
      mismatch($sformatf("tag %h, expected %h", y.tag, item.tag));
    end
    row_index++;
    if (row_index == item.rows) begin
      row_index = 0;
      void'(owed_gates.pop_front());
    end
  endtask

  // Put an ensemble into a free buffer
  task automatic fill_buffer();
    ensemble item;
    int buffer;
    if (to_fill.size() == 0) return;
    if (fill_delay > 0) begin
      fill_delay--;
      return;
    end
    buffer = buffer_state[0] == FREE ? 0 : buffer_state[1] == FREE ? 1 : -1;
    if (buffer < 0) return;
    item = to_fill[0];
    if (page_users[item.page] != 0 && !same_coef(page_owner[item.page], item)) return;
    void'(to_fill.pop_front());
    item.buffer = buffer;
    foreach (item.beat_i[a]) memory[buffer][a] = {16'(item.beat_q[a]), 16'(item.beat_i[a])};
    buffer_state[buffer] = FULL;
    page_users[item.page]++;
    page_owner[item.page] = item;
    offered.push_back(item);
  endtask

  // Model the ingest, the memory's owner and the output FIFO's credits
  always @(posedge clk) begin
    cycle <= cycle + 1;
    answer_requests();
    if (!rst_n) begin
      if (rd_req.re || read_ctl.take || y.valid || page_evt.release_page) begin
        mismatch("unit active in reset");
      end
    end else if (checking) begin
      if (read_ctl.take) begin
        if (offered.size() == 0 || !full.valid) begin
          mismatch("take with nothing offered");
        end else if (reading != null) begin
          mismatch("take while a buffer is being read");
        end else begin
          reading = offered.pop_front();
          buffer_state[reading.buffer] = READING;
          next_addr = 0;
          gap_until = 0;
        end
      end
      gate_started = 1'b0;
      if (rd_req.re) begin
        check_read();
      end else if (reading != null && next_addr < reading.beats() && next_addr > 0) begin
        if (next_addr % reading.rounds != 0) begin
          mismatch("gate read broken off");
        end else if (cycle >= gap_until && credits_model > 0 && cycle > last_read_cycle) begin
          mismatch("reader idle with a credit and a gate to read");
        end
      end
      if (read_ctl.release_buffer && reading != null) begin
        for (int a = 0; a < CAPACITY; a++) memory[reading.buffer][a] = $urandom;
        buffer_state[reading.buffer] = FREE;
        reading = null;
      end
      if (owed_releases.size() != 0 && cycle > owed_releases[0]) begin
        mismatch("page release missing");
        void'(owed_releases.pop_front());
        void'(owed_pages.pop_front());
      end
      if (page_evt.release_page) begin
        if (owed_releases.size() == 0 || owed_releases[0] != cycle) begin
          mismatch("page released at the wrong cycle");
        end else begin
          if (page_evt.page != 1'(owed_pages[0])) mismatch("wrong page released");
          page_users[owed_pages[0]]--;
          void'(owed_releases.pop_front());
          void'(owed_pages.pop_front());
        end
      end
      if (page_evt.claim) mismatch("page claimed by the reader");
      if (y.valid) check_y();
      if (owed_gates.size() != 0 && cycle > owed_gates[0].first_cycle + owed_gates[0].rows) begin
        mismatch("gate output missing");
        void'(owed_gates.pop_front());
        row_index = 0;
      end

      // Credits, a spend and a return may meet
      if (credit_return) begin
        credits_model++;
        credits_owed--;
        if (gate_started) same_cycle_returns++;
      end
      if (gate_started) begin
        credits_model--;
        credits_owed++;
      end
      if (reading != null && credits_model == 0) credit_waits++;
      credit_return <= credits_owed > 0 && $urandom_range(99, 0) < return_percent;
      full <= '0;
      fill_buffer();
      if (offered.size() != 0) begin
        full.valid     <= 1'b1;
        full.buffer    <= 1'(offered[0].buffer);
        full.ens.rounds <= N_W'(offered[0].rounds);
        full.ens.rows  <= N_W'(offered[0].rows);
        full.ens.lines <= L_W'(offered[0].lines);
        full.ens.beams <= B_W'(offered[0].beams);
        full.ens.gates <= D_W'(offered[0].gates);
        full.ens.window <= W_W'(offered[0].window);
        full.ens.page  <= 1'(offered[0].page);
        full.ens.threshold <= POWER_W'(offered[0].threshold);
        for (int s = 0; s < SLOTS_MAX; s++) full.fault[s] <= offered[0].fault[s];
      end
    end
  end

  // Forget every ensemble and owed output, as a reset of the unit does
  task automatic clear_model();
    to_fill.delete();
    offered.delete();
    owed_gates.delete();
    owed_releases.delete();
    owed_pages.delete();
    reading = null;
    buffer_state[0] = FREE;
    buffer_state[1] = FREE;
    page_users[0] = 0;
    page_users[1] = 0;
    credits_model = FIFO_DEPTH;
    credits_owed = 0;
    row_index = 0;
    fill_delay = 0;
  endtask

  task automatic wait_idle(string name);
    int start = cycle;
    while ((to_fill.size() != 0 || offered.size() != 0 || reading != null
            || owed_gates.size() != 0 || owed_releases.size() != 0 || busy
            || credits_owed != 0) && cycle - start < CASE_LIMIT) begin
      @(posedge clk);
    end
    if (cycle - start >= CASE_LIMIT) mismatch($sformatf("%s did not finish", name));
    repeat (4) @(posedge clk);
  endtask

  task automatic report(string name, int first_errors, int first_y, int first_reads);
    if (errors == first_errors && y_seen > first_y) begin
      passed++;
      $display("pass %s: %0d reads, %0d y", name, reads_seen - first_reads, y_seen - first_y);
    end else begin
      failed++;
      $display("FAIL %s: %0d errors, %0d reads, %0d y", name, errors - first_errors,
               reads_seen - first_reads, y_seen - first_y);
    end
  endtask

  // Run a list of ensembles and check what comes out
  task automatic run_case(string name, ensemble items[$], int percent);
    int e0 = errors;
    int y0 = y_seen;
    int r0 = reads_seen;
    return_percent = percent;
    foreach (items[k]) to_fill.push_back(items[k]);
    wait_idle(name);
    report(name, e0, y0, r0);
  endtask

  task automatic case_n2_stream();
    ensemble items[$];
    items.push_back(make_ensemble(2, 2, 1, 1, 64, 1, 0, 0, 0));
    items.push_back(make_ensemble(2, 2, 2, 3, 20, 8, 1, 0, 0));
    items.push_back(make_ensemble(2, 2, 8, 4, 8, 4, 0, 0, 0));
    run_case("N = 2, a gate every two cycles", items, 100);
  endtask

  task automatic case_capacity();
    ensemble items[$];
    items.push_back(make_ensemble(16, 14, 1, 4, 256, 5, 1, 0, 0));
    items.push_back(make_ensemble(2, 2, 8, 4, 64, 3, 0, 0, 0));
    run_case("capacity edge, 16,384 beats twice", items, 95);
  endtask

  task automatic case_extremes();
    ensemble items[$];
    items.push_back(make_ensemble(16, 16, 1, 1, 8, 2, 0, 1, 1));
    items.push_back(make_ensemble(16, 16, 1, 2, 8, 7, 1, 2, 2));
    items.push_back(make_ensemble(16, 16, 1, 1, 8, 8, 0, 2, 1));
    run_case("largest products and sums", items, 90);
  endtask

  task automatic case_credit_stall();
    ensemble items[$];
    int e0 = errors;
    int y0 = y_seen;
    int r0 = reads_seen;
    int waits = credit_waits;
    return_percent = 0;
    to_fill.push_back(make_ensemble(4, 3, 2, 2, 100, 6, 0, 0, 0));
    to_fill.push_back(make_ensemble(2, 2, 1, 4, 128, 5, 1, 0, 0));
    repeat (3000) @(posedge clk);
    for (int burst = 0; burst < 20; burst++) begin
      return_percent = burst % 2 ? 30 : 100;
      repeat ($urandom_range(200, 20)) @(posedge clk);
      return_percent = 0;
      repeat ($urandom_range(300, 50)) @(posedge clk);
    end
    return_percent = 70;
    wait_idle("credit stalls");
    if (credit_waits == waits) mismatch("credits never ran out");
    report("credit stalls and bursts", e0, y0, r0);
  endtask

  task automatic case_back_to_back();
    ensemble items[$];
    ensemble item;
    for (int k = 0; k < 8; k++) begin
      item = make_ensemble(k % 2 ? 3 : 2, 2, 1 + k % 3, 1 + k % 4, 8 + k, 1 + (k * 3) % 8,
                           (k / 3) % 2, 0, 0);
      if (k % 3 != 0) item.coef = items[k-1].coef;
      items.push_back(item);
    end
    run_case("back to back, shared and alternating pages", items, 100);
  endtask

  task automatic case_random();
    ensemble items[$];
    for (int k = 0; k < RANDOM_ENSEMBLES; k++) items.push_back(random_ensemble());
    run_case($sformatf("%0d random ensembles", RANDOM_ENSEMBLES), items, 75);
  endtask

  task automatic case_reset();
    int e0 = errors;
    int y0;
    int r0 = reads_seen;
    return_percent = 80;
    to_fill.push_back(make_ensemble(8, 5, 2, 2, 40, 5, 0, 0, 0));
    to_fill.push_back(make_ensemble(3, 3, 1, 3, 30, 3, 1, 0, 0));
    repeat ($urandom_range(1200, 400)) @(posedge clk);
    #0.3;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    clear_model();
    full <= '0;
    credit_return <= 1'b0;
    #0.3;
    rst_n = 1'b1;
    y0 = y_seen;
    to_fill.push_back(make_ensemble(5, 4, 3, 1, 16, 8, 1, 0, 0));
    to_fill.push_back(make_ensemble(2, 2, 1, 2, 12, 2, 1, 0, 0));
    wait_idle("reset");
    report("reset in mid-read, then two ensembles", e0, y0, r0);
  endtask

  initial begin
    void'($urandom(SEED));
    rst_n = 1'b0;
    full = '0;
    credit_return = 1'b0;
    coef_rsp = '0;
    read_valid[1] = 1'b0;
    read_valid[2] = 1'b0;
    clear_model();
    repeat (3) @(posedge clk);
    #0.3;
    rst_n = 1'b1;
    checking = 1'b1;
    $display("tb_kdb_cf_clutter: %0d lanes, %0d credits, seed %0d", LANES, FIFO_DEPTH, SEED);

    case_n2_stream();
    case_capacity();
    case_extremes();
    case_back_to_back();
    case_credit_stall();
    case_random();
    case_reset();

    $display("cycles %0d, credit returns meeting a spend %0d", cycle, same_cycle_returns);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_kdb_cf_clutter failed");
    $finish;
  end

  // Stop a hung run
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("watchdog: run did not finish in %0d cycles", WATCHDOG);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_kdb_cf_clutter watchdog");
  end

endmodule
