// Delay calculator unit testbench

module tb_delay_calc;
  import kdb_tx_pkg::*;

  parameter string VECTORS = "vectors.txt";
  parameter string TAUS = "taus.txt";
  parameter int WATCHDOG = 400000;

  localparam int ELEMENTS = KDB_TX_CFG.elements;
  localparam int KIND_ABANDON = 1;
  localparam int DRAIN = 300;
  localparam int IDLE = 128;
  localparam int SHOW_ERRORS = 20;
  localparam longint HALF = 64'sd1 << (TAU_FRAC - 1);

  typedef struct {
    string  group;
    int     kind;
    int     gap;
    int     position;
    int     mode;
    int     first;
    int     last;
    longint t_ref;
    longint scale;
    longint term_x;
    longint term_z;
    int     disabled[ELEMENTS];
    longint x[ELEMENTS];
    longint z[ELEMENTS];
    int     enable[ELEMENTS];
    int     delay[ELEMENTS];
    longint tau16[ELEMENTS];
    int     saturated[ELEMENTS];
    int     largest;
    int     any_enabled;
    int     saturations;
  } case_t;

  typedef struct {
    int errors;
    int writes;
    int saturations;
    int done;
    int abandoned;
    int latency;
    bit written[ELEMENTS];
  } result_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.25 clk = ~clk;

  // Unit under test
  logic             [POSITION_W-1:0] position;
  kdb_tx_calc_req_t                  req;
  kdb_tx_calc_rsp_t                  rsp;
  kdb_tx_elem_req_t                  elem_req;
  kdb_tx_elem_rsp_t                  elem_rsp;
  kdb_tx_delay_wr_t                  delay_wr;
  kdb_tx_evt_t                       evt;

  kdb_tx_delay_calc #(
      .CFG       (KDB_TX_CFG),
      .req_t     (kdb_tx_calc_req_t),
      .rsp_t     (kdb_tx_calc_rsp_t),
      .elem_req_t(kdb_tx_elem_req_t),
      .elem_rsp_t(kdb_tx_elem_rsp_t),
      .wr_t      (kdb_tx_delay_wr_t),
      .evt_t     (kdb_tx_evt_t)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .position  (position),
      .req_i     (req),
      .rsp_o     (rsp),
      .elem_req_o(elem_req),
      .elem_rsp_i(elem_rsp),
      .delay_wr_o(delay_wr),
      .evt_o     (evt)
  );

  // Answer element reads one cycle later from a register
  kdb_tx_elem_t table_entry[ELEMENTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elem_rsp <= '0;
    end else begin
      elem_rsp.valid <= elem_req.valid;
      elem_rsp.index <= elem_req.index;
      elem_rsp.entry <= table_entry[elem_req.index];
    end
  end

  case_t   cases         [$];
  result_t results       [$];
  string   groups        [$];
  int      total_errors;
  int      current;
  int      request_cycle;
  int      cycle;
  int      taus_fd;
  int      idle_errors;

  function automatic void report_error(int index, string message);
    total_errors++;
    if (index >= 0) results[index].errors++;
    if (total_errors <= SHOW_ERRORS)
      $display("error: cycle %0d request %0d: %s", cycle, index, message);
  endfunction

  function automatic bit known_group(string name);
    foreach (groups[g]) if (groups[g] == name) return 1'b1;
    return 1'b0;
  endfunction

  // Read the requests and their expected delays
  task automatic read_vectors();
    int fd;
    int count;
    int got;
    fd = $fopen(VECTORS, "r");
    if (fd == 0) $fatal(1, "cannot open %s", VECTORS);
    got = $fscanf(fd, "%d", count);
    if (got != 1) $fatal(1, "no request count in %s", VECTORS);
    for (int n = 0; n < count; n++) begin
      case_t   entry;
      result_t blank;
      got = $fscanf(
          fd,
          "%s %d %d %d %d %d %d %d %d %d %d",
          entry.group,
          entry.kind,
          entry.gap,
          entry.position,
          entry.mode,
          entry.first,
          entry.last,
          entry.t_ref,
          entry.scale,
          entry.term_x,
          entry.term_z
      );
      if (got != 11) $fatal(1, "request %0d: header unreadable", n);
      for (int i = 0; i < ELEMENTS; i++) begin
        got = $fscanf(fd, "%d %d %d", entry.disabled[i], entry.x[i], entry.z[i]);
        if (got != 3) $fatal(1, "request %0d: element %0d unreadable", n, i);
      end
      for (int i = 0; i < ELEMENTS; i++) begin
        got = $fscanf(fd, "%d %d %d %d", entry.enable[i], entry.delay[i], entry.tau16[i],
                      entry.saturated[i]);
        if (got != 4) $fatal(1, "request %0d: expected delay %0d unreadable", n, i);
      end
      got = $fscanf(fd, "%d %d %d", entry.largest, entry.any_enabled, entry.saturations);
      if (got != 3) $fatal(1, "request %0d: summary unreadable", n);
      blank = '{default: 0};
      cases.push_back(entry);
      results.push_back(blank);
      if (!known_group(entry.group)) groups.push_back(entry.group);
    end
    $fclose(fd);
    $display("tb_delay_calc: %0d requests read from %s", count, VECTORS);
  endtask

  // Drive one request and load its element table
  task automatic issue(int index);
    case_t entry;
    entry                   = cases[index];
    req                     = '0;
    req.valid               = 1'b1;
    req.desc.mode           = kdb_tx_mode_e'(entry.mode);
    req.desc.first_element  = GLOBAL_ELEM_W'(entry.first);
    req.desc.last_element   = GLOBAL_ELEM_W'(entry.last);
    req.desc.t_ref          = TREF_W'(entry.t_ref);
    req.desc.scale          = SCALE_W'(entry.scale);
    req.desc.term_x         = TERM_W'(entry.term_x);
    req.desc.term_z         = TERM_W'(entry.term_z);
    // Fill the fields that the calculator ignores with noise
    req.desc.pri            = PRI_W'($urandom);
    req.desc.repeats        = REPEAT_W'($urandom);
    req.desc.trigger_offset = OFFSET_W'($urandom);
    req.desc.reserved7      = $urandom;
    position                = POSITION_W'(entry.position);
    for (int i = 0; i < ELEMENTS; i++) begin
      table_entry[i].disable_element = entry.disabled[i][0];
      table_entry[i].x               = COORD_W'(entry.x[i]);
      table_entry[i].z               = COORD_W'(entry.z[i]);
    end
    if (current >= 0 && results[current].done == 0) results[current].abandoned = 1;
    current       = index;
    request_cycle = cycle;
  endtask

  // Check the outputs of one cycle against the current request
  task automatic monitor();
    kdb_tx_evt_t others;
    others                     = evt;
    others.saturated           = 1'b0;
    others.flag[FLAG_SATURATE] = 1'b0;
    if (others != '0) report_error(current, "event field other than saturation raised");
    if (evt.flag[FLAG_SATURATE] != evt.saturated)
      report_error(current, "saturation flag and count differ");

    // Tau before rounding, as the calculator's register holds it
    if (u_dut.tau_side_q.valid && current >= 0) begin
      int i;
      longint tau;
      i   = int'(u_dut.tau_side_q.index);
      tau = longint'(u_dut.tau_q);
      $fdisplay(taus_fd, "%0d %0d %0d", current, i, tau);
      if (tau - HALF != cases[current].tau16[i]) begin
        report_error(current, $sformatf(
                     "element %0d tau16 %0d, expected %0d", i, tau - HALF, cases[current].tau16[i]
                     ));
      end
    end

    if (delay_wr.valid) begin
      int i;
      i = int'(delay_wr.index);
      if (current < 0 || results[current].done != 0) begin
        report_error(current, "delay written outside a request");
      end else begin
        results[current].writes++;
        if (results[current].written[i])
          report_error(current, $sformatf("element %0d written twice", i));
        results[current].written[i] = 1'b1;
        if (delay_wr.enable != cases[current].enable[i][0] || int'(delay_wr.delay) != cases[current].delay[i]) begin
          report_error(current, $sformatf(
                       "element %0d enable %0d delay %0d, expected %0d %0d",
                       i,
                       delay_wr.enable,
                       delay_wr.delay,
                       cases[current].enable[i],
                       cases[current].delay[i]
                       ));
        end
        if (evt.saturated != cases[current].saturated[i][0]) begin
          report_error(current, $sformatf(
                       "element %0d saturation event %0d, expected %0d",
                       i,
                       evt.saturated,
                       cases[current].saturated[i]
                       ));
        end
      end
    end else if (evt.saturated) begin
      report_error(current, "saturation event without a write");
    end
    if (evt.saturated && current >= 0) results[current].saturations++;

    if (rsp.done) begin
      if (current < 0 || results[current].done != 0) begin
        report_error(current, "done outside a request");
      end else begin
        results[current].done    = 1;
        results[current].latency = cycle - request_cycle;
        if (results[current].writes != ELEMENTS) begin
          report_error(current, $sformatf("done after %0d writes", results[current].writes));
        end
        if (int'(rsp.largest) != cases[current].largest || rsp.any_enabled != cases[current].any_enabled[0]) begin
          report_error(current, $sformatf(
                       "largest %0d any %0d, expected %0d %0d",
                       rsp.largest,
                       rsp.any_enabled,
                       cases[current].largest,
                       cases[current].any_enabled
                       ));
        end
        if (results[current].saturations != cases[current].saturations) begin
          report_error(current, $sformatf(
                       "%0d saturation events, expected %0d",
                       results[current].saturations,
                       cases[current].saturations
                       ));
        end
        if (results[current].latency > CALC_LIMIT - 2) begin
          report_error(current, $sformatf(
                       "done %0d cycles after the request", results[current].latency));
        end
      end
    end
  endtask

  // Check the outputs between reset and the first request
  // The element answers are held at zero, so an unknown bit of the delay
  // write can only come from a register that reset missed.
  task automatic idle();
    idle_errors = 0;
    for (int n = 1; n <= IDLE; n++) begin
      @(negedge clk);
      if (rsp !== '0 || elem_req !== '0 || evt !== '0 || delay_wr.valid !== 1'b0
          || $isunknown(delay_wr)) begin
        idle_errors++;
        if (idle_errors <= SHOW_ERRORS)
          $display("error: idle cycle %0d: rsp %0h elem_req %0h delay_wr %0h evt %0h", n, rsp, elem_req,
                   delay_wr, evt);
      end
    end
  endtask

  // Report each group, the cycle budget and the totals
  task automatic summarize(bit timed_out);
    int passed;
    int failed;
    int latency_max[2];
    int latency_min[2];
    int completed;
    passed      = 0;
    failed      = 0;
    completed   = 0;
    if (idle_errors == 0) begin
      passed++;
      $display("pass idle after reset: %0d cycles, outputs at rest and known", IDLE);
    end else begin
      failed++;
      $display("FAIL idle after reset: %0d of %0d cycles wrong", idle_errors, IDLE);
    end
    latency_max = '{0, 0};
    latency_min = '{1 << 30, 1 << 30};
    foreach (groups[g]) begin
      int members;
      int bad;
      members = 0;
      bad     = 0;
      foreach (cases[n]) begin
        if (cases[n].group != groups[g]) continue;
        members++;
        if (results[n].abandoned) begin
          if (results[n].errors != 0 || results[n].done != 0) bad++;
        end else if (results[n].errors != 0 || results[n].done != 1) begin
          bad++;
        end
      end
      if (bad == 0) begin
        passed++;
        $display("pass %s: %0d requests", groups[g], members);
      end else begin
        failed++;
        $display("FAIL %s: %0d of %0d requests wrong", groups[g], bad, members);
      end
    end
    foreach (cases[n]) begin
      if (results[n].done && !results[n].abandoned) begin
        int mode;
        mode = cases[n].mode;
        completed++;
        if (results[n].latency > latency_max[mode]) latency_max[mode] = results[n].latency;
        if (results[n].latency < latency_min[mode]) latency_min[mode] = results[n].latency;
      end
    end
    if (completed > 0 && latency_max[0] <= CALC_LIMIT - 2 && latency_max[1] <= CALC_LIMIT - 2) begin
      passed++;
      $display(
          "pass cycle budget: request to done %0d to %0d cycles focused, %0d to %0d plane, limit %0d",
          latency_min[0], latency_max[0], latency_min[1], latency_max[1], CALC_LIMIT - 2);
    end else begin
      failed++;
      $display("FAIL cycle budget: request to done up to %0d focused, %0d plane, limit %0d",
               latency_max[0], latency_max[1], CALC_LIMIT - 2);
    end
    if (timed_out) begin
      failed++;
      $display("FAIL watchdog: %0d cycles without finishing", WATCHDOG);
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("delay calculator test failed");
  endtask

  initial begin
    int next;
    int issue_at;
    int finished_at;
    bit timed_out;
    read_vectors();
    taus_fd = $fopen(TAUS, "w");
    if (taus_fd == 0) $fatal(1, "cannot open %s", TAUS);
    req         = '0;
    position    = '0;
    current     = -1;
    cycle       = 0;
    next        = 0;
    issue_at    = 4;
    finished_at = -1;
    timed_out   = 1'b0;

    // Hold every element answer at zero until the first request
    foreach (table_entry[i]) table_entry[i] = '0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    idle();
    forever begin
      @(negedge clk);
      cycle++;
      req.valid = 1'b0;
      monitor();

      // Schedule the next request after a done, or at once after an abandoned one
      if (current >= 0 && rsp.done && cases[current].kind != KIND_ABANDON) begin
        issue_at = cycle + 1 + cases[current].gap;
      end
      if (next < cases.size() && cycle == issue_at) begin
        issue(next);
        if (cases[next].kind == KIND_ABANDON) issue_at = cycle + cases[next].gap;
        next++;
        if (next % 100 == 0)
          $display("tb_delay_calc: request %0d issued at cycle %0d", next, cycle);
      end
      if (next == cases.size() && finished_at < 0 && results[current].done) finished_at = cycle;
      if (finished_at >= 0 && cycle >= finished_at + DRAIN) break;
      if (cycle >= WATCHDOG) begin
        timed_out = 1'b1;
        break;
      end
    end
    $fclose(taus_fd);
    summarize(timed_out);
    $finish;
  end

endmodule
