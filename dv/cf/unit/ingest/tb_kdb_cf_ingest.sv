// Color-flow ingest unit testbench

module tb_kdb_cf_ingest;
  import kdb_cf_pkg::*;

  parameter int SEED = 1;
  parameter int RANDOM_ENSEMBLES = 40;

  localparam kdb_cf_cfg_t CFG = KDB_CF_CFG;
  localparam int WATCHDOG = 2_000_000;
  localparam int EVENTS = 10;
  localparam int WRITE_LATENCY = 2;

  typedef enum int {
    EV_IDLE,
    EV_STOPPED,
    EV_LOST,
    EV_TID,
    EV_NO_START,
    EV_CLOSED,
    EV_FILLED,
    EV_MARKED,
    EV_LONG,
    EV_SHORT
  } ev_e;

  typedef struct {
    logic [31:0] data;
    logic [1:0]  tid;
    logic        first;
    logic        mark;
    logic        last;
    int          gap;
  } beat_t;

  typedef struct {
    int          ens;
    int          addr;
    logic [31:0] data;
    int          due;
  } write_t;

  typedef struct {
    int          ens;
    logic [31:0] fault;
    kdb_cf_ens_t settings;
  } done_t;

  logic                    clk;
  logic                    rst_n;
  logic                    s_axis_tvalid;
  logic                    s_axis_tready;
  logic             [31:0] s_axis_tdata;
  logic             [ 1:0] s_axis_tid;
  logic             [ 1:0] s_axis_tuser;
  logic                    s_axis_tlast;
  kdb_cf_settings_t        settings;
  kdb_cf_wr_req_t          wr;
  kdb_cf_full_t            full;
  kdb_cf_read_ctl_t        read_ctl;
  kdb_cf_page_evt_t        page_evt;
  kdb_cf_events_t          events;
  kdb_cf_status_t          status;

  kdb_cf_ingest #(
      .CFG(CFG)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tid   (s_axis_tid),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tlast (s_axis_tlast),
      .settings_i   (settings),
      .wr_o         (wr),
      .full_o       (full),
      .read_ctl_i   (read_ctl),
      .page_evt_o   (page_evt),
      .events_o     (events),
      .status_o     (status)
  );

  int cycle = 0;
  int passed = 0;
  int failed = 0;
  int errors = 0;

  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("watchdog: no end after %0d cycles", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  // Report a mismatch
  function automatic void error(string text);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  // Shape of the test
  int N = 4, L = 2, B = 2, D = 8;

  function automatic void set_shape(int rounds, int lines, int beams, int gates);
    N = rounds;
    L = lines;
    B = beams;
    D = gates;
    settings.ens.rounds = N_W'(rounds);
    settings.ens.rows = N_W'(rounds);
    settings.ens.lines = L_W'(lines);
    settings.ens.beams = B_W'(beams);
    settings.ens.gates = D_W'(gates);
    settings.ens.window = W_W'(1);
  endfunction

  // Reference ingest, written from the line shape rules
  bit                 m_run;
  int                 m_mode;
  bit                 m_open;
  bit                 m_store;
  int                 m_ens;
  int                 m_round;
  int                 m_line;
  bit                 m_started  [     4];
  bit                 m_ended    [     4];
  bit                 m_long     [     4];
  bit                 m_marked   [     4];
  int                 m_gate     [     4];
  logic        [31:0] m_fault;
  kdb_cf_ens_t        m_settings;
  bit                 lost_plan  [     $];
  write_t             expected   [     $];
  done_t              completed  [     $];
  int                 m_events   [EVENTS];
  int                 m_claims;
  int                 m_releases;

  function automatic void m_clear_firing();
    for (int b = 0; b < 4; b++) begin
      m_started[b] = 0;
      m_ended[b]   = 0;
      m_long[b]    = 0;
      m_marked[b]  = 0;
      m_gate[b]    = 0;
    end
  endfunction

  function automatic void m_reset();
    m_run   = 0;
    m_mode  = 0;
    m_open  = 0;
    m_round = 0;
    m_line  = 0;
    m_clear_firing();
    lost_plan.delete();
    expected.delete();
    completed.delete();
    foreach (m_events[e]) m_events[e] = 0;
    m_claims   = 0;
    m_releases = 0;
  endfunction

  function automatic void m_set_fault(int b);
    if (m_store) m_fault[m_line*B+b] = 1'b1;
  endfunction

  // Expect a write, due a fixed latency after its beat or -1 for zero fill
  function automatic void m_write(int b, logic [31:0] data, int due);
    int slot = m_line * B + b;
    if (m_store) expected.push_back('{m_ens, (slot * D + m_gate[b]) * N + m_round, data, due});
    m_gate[b]++;
  endfunction

  function automatic void m_fill(int b);
    while (m_gate[b] < D) m_write(b, '0, -1);
    m_set_fault(b);
    m_started[b] = 1;
    m_ended[b]   = 1;
  endfunction

  function automatic void m_advance();
    m_clear_firing();
    m_line++;
    if (m_line == L) begin
      m_line = 0;
      m_round++;
      if (m_round == N) begin
        m_round = 0;
        m_open  = 0;
        if (m_store) completed.push_back('{m_ens, m_fault, m_settings});
      end
    end
  endfunction

  function automatic void m_check_close();
    for (int b = 0; b < B; b++) if (!m_ended[b]) return;
    m_advance();
  endfunction

  function automatic void m_start();
    bit lost = 0;
    if (lost_plan.size() > 0) lost = lost_plan.pop_front();
    m_open  = 1;
    m_round = 0;
    m_line  = 0;
    m_clear_firing();
    if (lost) begin
      m_store = 0;
      m_events[EV_LOST]++;
    end else begin
      m_store = 1;
      m_ens++;
      m_fault    = '0;
      m_settings = settings.ens;
      m_claims++;
    end
  endfunction

  function automatic void m_line_beat(beat_t beat);
    int b = beat.tid;
    m_started[b] = 1;
    if (m_gate[b] < D) begin
      m_write(b, beat.data, cycle + WRITE_LATENCY);
    end else begin
      m_set_fault(b);
      if (!m_long[b]) m_events[EV_LONG]++;
      m_long[b] = 1;
    end
    if (beat.mark) begin
      m_set_fault(b);
      if (!m_marked[b]) m_events[EV_MARKED]++;
      m_marked[b] = 1;
    end
    if (beat.last) begin
      if (m_gate[b] < D) begin
        m_events[EV_SHORT]++;
        m_set_fault(b);
        m_fill(b);
      end else begin
        m_ended[b] = 1;
      end
      m_check_close();
    end
  endfunction

  function automatic void m_beat(beat_t beat);
    int b = beat.tid;
    if (!m_run) begin
      m_events[EV_IDLE]++;
    end else if (m_mode != 2) begin
      if (beat.first && b == 0) begin
        m_mode = 2;
        m_start();
        m_line_beat(beat);
      end else begin
        m_events[EV_IDLE]++;
      end
    end else if (b >= B) begin
      m_events[EV_TID]++;
    end else if (beat.first && !m_open) begin
      m_start();
      m_line_beat(beat);
    end else if (beat.first && m_started[b]) begin
      m_events[EV_CLOSED]++;
      if (!m_ended[b] && m_gate[b] < D) m_events[EV_SHORT]++;
      for (int other = 0; other < B; other++) begin
        if (!m_ended[other]) begin
          m_events[EV_FILLED]++;
          m_fill(other);
        end
      end
      m_advance();
      if (!m_open) m_start();
      m_line_beat(beat);
    end else if (beat.first || (m_open && m_started[b] && !m_ended[b])) begin
      m_line_beat(beat);
    end else begin
      m_events[EV_NO_START]++;
    end
  endfunction

  function automatic void m_set_run(bit run);
    if (!run && m_run && m_mode == 2 && m_open && m_store) begin
      m_events[EV_STOPPED]++;
      m_releases++;
    end
    if (!run) begin
      m_mode = 0;
      m_open = 0;
      m_clear_firing();
    end else if (!m_run) begin
      m_mode = 1;
    end
    m_run = run;
  endfunction

  // Watch the port, the writes, the events and the page claims
  int   dut_events     [EVENTS];
  int   dut_claims;
  int   dut_releases;
  int   stall_cycles;
  int   writes_seen;
  int   late_writes;
  int   stall_run;
  int   longest_stall;
  int   write_buffer   [int];
  int   first_beat_cycle;
  int   lost_delay;
  bit   reading;
  logic reading_buffer;

  always @(posedge clk) begin
    if (rst_n) begin
      if (s_axis_tvalid && s_axis_tready) begin
        beat_t beat;
        beat.data  = s_axis_tdata;
        beat.tid   = s_axis_tid;
        beat.first = s_axis_tuser[0];
        beat.mark  = s_axis_tuser[1];
        beat.last  = s_axis_tlast;
        m_beat(beat);
      end
      if (s_axis_tvalid && s_axis_tready && s_axis_tuser[0] && s_axis_tid == '0) begin
        first_beat_cycle = cycle;
      end
      if (events.lost) lost_delay = cycle - first_beat_cycle;
      if (s_axis_tvalid && !s_axis_tready) begin
        stall_cycles++;
        stall_run++;
        if (stall_run > longest_stall) longest_stall = stall_run;
      end else begin
        stall_run = 0;
      end
      if (wr.we) begin
        writes_seen++;
        if (expected.size() == 0) begin
          error($sformatf("unexpected write addr %0d data %08h", wr.addr, wr.data));
        end else begin
          write_t want;
          want = expected.pop_front();
          if (wr.addr != ADDR_W'(want.addr) || wr.data != want.data) begin
            error($sformatf(
                  "write addr %0d data %08h, expected addr %0d data %08h (ensemble %0d)",
                  wr.addr,
                  wr.data,
                  want.addr,
                  want.data,
                  want.ens
                  ));
          end
          if (want.due >= 0 && cycle < want.due)
            error($sformatf(
                  "write addr %0d %0d cycles after its beat, before the latency of %0d",
                  wr.addr,
                  cycle - want.due + WRITE_LATENCY,
                  WRITE_LATENCY
                  ));
          if (want.due >= 0 && cycle != want.due) late_writes++;
          if (!write_buffer.exists(want.ens)) write_buffer[want.ens] = int'(wr.buffer);
          else if (write_buffer[want.ens] != int'(wr.buffer))
            error($sformatf("ensemble %0d writes two buffers", want.ens));
        end
        if (reading && wr.buffer == reading_buffer) error("write to the buffer being read");
      end
      if (events.idle_beat) dut_events[EV_IDLE]++;
      if (events.stopped) dut_events[EV_STOPPED]++;
      if (events.lost) dut_events[EV_LOST]++;
      if (events.bad_tid) dut_events[EV_TID]++;
      if (events.no_start) dut_events[EV_NO_START]++;
      if (events.closed) dut_events[EV_CLOSED]++;
      if (events.filled_line) dut_events[EV_FILLED]++;
      if (events.marked_line) dut_events[EV_MARKED]++;
      if (events.long_line) dut_events[EV_LONG]++;
      if (events.short_line) dut_events[EV_SHORT]++;
      if (events.delivered) error("delivered pulse from the ingest");
      if (page_evt.claim) begin
        dut_claims++;
        if (page_evt.page != settings.ens.page) error("page claim names another page");
      end
      if (page_evt.release_page) dut_releases++;
    end
  end

  // Reader: take each offered buffer, hold it a while, release it
  bit reader_enable = 1;
  int reader_take_max = 3;
  int reader_hold_max = 8;
  int taken = 0;
  int take_wait = 0;
  int hold_left = 0;

  always @(negedge clk) begin
    read_ctl = '0;
    if (!rst_n) begin
      reading   = 0;
      take_wait = 0;
    end else begin
      if (reading) begin
        if (hold_left == 0) begin
          read_ctl.release_buffer = 1'b1;
          reading = 0;
        end else begin
          hold_left--;
        end
      end
      if (!reading && full.valid && reader_enable && !read_ctl.release_buffer) begin
        if (take_wait > 0) begin
          take_wait--;
        end else begin
          read_ctl.take  = 1'b1;
          reading        = 1;
          reading_buffer = full.buffer;
          hold_left      = $urandom_range(reader_hold_max);
          take_wait      = $urandom_range(reader_take_max);
          taken++;
          check_full();
        end
      end
    end
  end

  // Compare an offered buffer with the reference ensemble
  function automatic void check_full();
    done_t want;
    if (completed.size() == 0) begin
      error("buffer offered with no ensemble complete in the reference");
      return;
    end
    want = completed.pop_front();
    if (expected.size() > 0 && expected[0].ens == want.ens)
      error($sformatf("ensemble %0d offered before its last write", want.ens));
    if (!write_buffer.exists(want.ens) || write_buffer[want.ens] != int'(full.buffer))
      error($sformatf(
            "ensemble %0d offered in buffer %0d, not the one written", want.ens, full.buffer));
    if (full.fault != want.fault)
      error($sformatf(
            "ensemble %0d fault bits %08h, expected %08h", want.ens, full.fault, want.fault));
    if (full.ens != want.settings) error($sformatf("ensemble %0d settings differ", want.ens));
  endfunction

  // Drive beats, each after its gap
  task automatic send(ref beat_t beats[$]);
    foreach (beats[k]) begin
      repeat (beats[k].gap) @(negedge clk);
      s_axis_tvalid = 1'b1;
      s_axis_tdata  = beats[k].data;
      s_axis_tid    = beats[k].tid;
      s_axis_tuser  = {beats[k].mark, beats[k].first};
      s_axis_tlast  = beats[k].last;
      do @(posedge clk); while (!(s_axis_tready && rst_n));
      @(negedge clk);
      s_axis_tvalid = 1'b0;
      s_axis_tdata  = 'x;
    end
    beats.delete();
  endtask

  // Build lines and firings
  beat_t stream[$];
  int    gap_max = 0;

  function automatic beat_t make_beat(int b, bit first, bit mark, bit last);
    beat_t beat;
    beat.data  = $urandom();
    beat.tid   = 2'(b);
    beat.first = first;
    beat.mark  = mark;
    beat.last  = last;
    beat.gap   = gap_max > 0 && $urandom_range(3) == 0 ? $urandom_range(gap_max) : 0;
    return beat;
  endfunction

  // One firing: length of each beam line, whether it starts, ends and is marked
  function automatic void add_firing(bit interleave, int length[4], bit starts[4], bit ends[4],
                                     bit marks[4]);
    beat_t lines[4][$];
    for (int b = 0; b < B; b++) begin
      for (int g = 0; g < length[b]; g++) begin
        bit is_last = g == length[b] - 1;
        lines[b].push_back(make_beat(b, g == 0 && starts[b], is_last && marks[b], is_last && ends[b]
                           ));
      end
    end
    if (interleave) begin
      bit more = 1;
      while (more) begin
        more = 0;
        for (int b = 0; b < B; b++) begin
          if (lines[b].size() > 0) begin
            stream.push_back(lines[b].pop_front());
            more = 1;
          end
        end
      end
    end else begin
      for (int b = 0; b < B; b++)
      while (lines[b].size() > 0) stream.push_back(lines[b].pop_front());
    end
  endfunction

  function automatic void add_clean(bit interleave, int firings);
    int length[4] = '{D, D, D, D};
    bit yes[4] = '{1, 1, 1, 1};
    bit no[4] = '{0, 0, 0, 0};
    repeat (firings) add_firing(interleave, length, yes, yes, no);
  endfunction

  // Wait until the stream and the zero fill are over and every write is seen
  task automatic settle();
    int quiet = 0;
    int limit = 0;
    while (quiet < 8 && limit < 100_000) begin
      @(posedge clk);
      limit++;
      if (s_axis_tready && expected.size() == 0) quiet++;
      else quiet = 0;
    end
    if (quiet < 8) error("input never settled");
  endtask

  // Wait for the reader to take every complete ensemble
  task automatic drain();
    int limit = 0;
    while ((completed.size() > 0 || reading) && limit < 100_000) begin
      @(posedge clk);
      limit++;
    end
    if (completed.size() > 0)
      error($sformatf("%0d complete ensembles never offered", completed.size()));
  endtask

  task automatic set_run(bit run);
    @(negedge clk);
    settings.run = run;
    m_set_run(run);
  endtask

  // Close a case: compare the event counts and report
  int case_errors;

  task automatic begin_case();
    case_errors = errors;
    taken = 0;
    writes_seen = 0;
    late_writes = 0;
    stall_cycles = 0;
    longest_stall = 0;
  endtask

  function automatic bit counts_match();
    bit ok = 1;
    for (int e = 0; e < EVENTS; e++) begin
      ev_e kind = ev_e'(e);
      if (dut_events[e] != m_events[e]) begin
        error($sformatf(
              "event %s counted %0d, expected %0d", kind.name(), dut_events[e], m_events[e]));
        ok = 0;
      end
    end
    if (dut_claims != m_claims || dut_releases != m_releases) begin
      error($sformatf(
            "page claims %0d releases %0d, expected %0d and %0d",
            dut_claims,
            dut_releases,
            m_claims,
            m_releases
            ));
      ok = 0;
    end
    return ok;
  endfunction

  task automatic wait_done();
    settle();
    drain();
  endtask

  task automatic end_case(string name, bit condition, string detail);
    wait_done();
    void'(counts_match());
    if (errors == case_errors && condition) begin
      passed++;
      $display("pass %s%s", name, detail);
    end else begin
      failed++;
      $display("FAIL %s%s (%0d errors, %0d taken, %0d stall cycles)", name, detail,
               errors - case_errors, taken, stall_cycles);
    end
  endtask

  // Reset the unit and the reference
  task automatic do_reset(int cycles);
    rst_n = 1'b0;
    s_axis_tvalid = 1'b0;
    settings.run = 1'b0;
    m_reset();
    foreach (dut_events[e]) dut_events[e] = 0;
    dut_claims   = 0;
    dut_releases = 0;
    write_buffer.delete();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  // Start a run on a fresh unit
  task automatic fresh(int rounds, int lines, int beams, int gates);
    do_reset(3);
    set_shape(rounds, lines, beams, gates);
    repeat (3) @(negedge clk);
    set_run(1);
  endtask

  int length[4];
  bit starts[4];
  bit ends  [4];
  bit marks [4];

  function automatic void plain_firing();
    for (int b = 0; b < 4; b++) begin
      length[b] = D;
      starts[b] = 1;
      ends[b]   = 1;
      marks[b]  = 0;
    end
  endfunction

  // Random firing with shape faults
  function automatic void random_firing(bit interleave, int fault_rate);
    plain_firing();
    for (int b = 0; b < B; b++) begin
      if ($urandom_range(99) < fault_rate) begin
        case ($urandom_range(
            5
        ))
          0: length[b] = $urandom_range(1, D - 1);
          1: length[b] = D + $urandom_range(1, 5);
          2: marks[b] = 1;
          3: ends[b] = 0;
          4: starts[b] = 0;
          default: length[b] = 0;
        endcase
      end
    end
    add_firing(interleave, length, starts, ends, marks);
    if ($urandom_range(99) < fault_rate / 4) begin
      beat_t stray = make_beat($urandom_range(3), $urandom_range(1), 0, $urandom_range(1));
      stream.push_back(stray);
    end
  endfunction

  initial begin
    int quiet_run;
    bit ok;
    void'($urandom(SEED));
    settings = '0;
    read_ctl = '0;
    s_axis_tvalid = 1'b0;
    s_axis_tdata = '0;
    s_axis_tid = '0;
    s_axis_tuser = '0;
    s_axis_tlast = 1'b0;
    settings.hold = 16'd200;
    rst_n = 1'b0;
    m_reset();

    // Reset holds the input off
    repeat (3) @(negedge clk);
    ok = s_axis_tready == 1'b0 && wr.we == 1'b0 && full.valid == 1'b0;
    if (ok) begin
      passed++;
      $display("pass reset: tready, write and offer low");
    end else begin
      failed++;
      $display("FAIL reset: tready %b we %b full %b", s_axis_tready, wr.we, full.valid);
    end

    // Interleaved beams, back to back, no stall
    begin_case();
    fresh(4, 2, 2, 8);
    add_clean(1, 4 * 2 * 3);
    send(stream);
    wait_done();
    end_case("interleaved beams", stall_cycles == 0 && taken == 3 && late_writes == 0, $sformatf(
             ": 3 ensembles, %0d stall cycles, %0d writes late", stall_cycles, late_writes));

    // Whole lines one after another
    begin_case();
    taken = 0;
    fresh(2, 1, 4, 16);
    add_clean(0, 2 * 3);
    send(stream);
    wait_done();
    end_case("line after line", stall_cycles == 0 && taken == 3 && late_writes == 0, $sformatf(
             ": 3 ensembles, %0d stall cycles, %0d writes late", stall_cycles, late_writes));

    // Line marked by the sender
    begin_case();
    fresh(2, 2, 2, 8);
    plain_firing();
    add_firing(1, length, starts, ends, marks);
    marks[1] = 1;
    add_firing(1, length, starts, ends, marks);
    add_clean(1, 2);
    send(stream);
    wait_done();
    end_case("marked line", m_events[EV_MARKED] == 1, ": slot 3 fault");

    // Short line, zero fill with tready low
    begin_case();
    fresh(2, 1, 2, 16);
    plain_firing();
    length[0] = 5;
    add_firing(0, length, starts, ends, marks);
    add_clean(0, 1);
    send(stream);
    wait_done();
    end_case("short line", m_events[EV_SHORT] == 1 && stall_cycles == 11, $sformatf(
             ": %0d stall cycles for 11 zero beats", stall_cycles));

    // Long line in the last firing of an ensemble
    begin_case();
    fresh(2, 1, 1, 8);
    add_clean(1, 1);
    plain_firing();
    length[0] = 9;
    add_firing(1, length, starts, ends, marks);
    add_clean(1, 2);
    send(stream);
    wait_done();
    end_case("long line in the last firing", m_events[EV_LONG] == 1 && taken >= 2,
             ": fault on slot 0");

    // Repeated first beat closes a firing with an open and a missing line
    begin_case();
    fresh(2, 1, 3, 8);
    plain_firing();
    length[0] = 4;
    ends[0]   = 0;
    length[1] = 0;
    add_firing(1, length, starts, ends, marks);
    add_clean(1, 3);
    send(stream);
    wait_done();
    end_case("repeated first beat",
             m_events[EV_CLOSED] == 1 && m_events[EV_FILLED] == 2 && stall_cycles == 4 + 8 + 1,
             $sformatf(": %0d stall cycles", stall_cycles));

    // Line ended short by its own beam's next first beat
    begin_case();
    fresh(2, 1, 2, 16);
    plain_firing();
    length[0] = 5;
    ends[0]   = 0;
    length[1] = 0;
    add_firing(0, length, starts, ends, marks);
    add_clean(0, 3);
    send(stream);
    wait_done();
    end_case("short line closed by its own beam",
             m_events[EV_SHORT] == 1 && m_events[EV_FILLED] == 2 && m_events[EV_CLOSED] == 1
             && stall_cycles == 11 + 16 + 1, $sformatf(": %0d stall cycles", stall_cycles));

    // Line with D beats and no tlast, closed by its own beam
    begin_case();
    fresh(2, 1, 2, 8);
    plain_firing();
    ends[0] = 0;
    add_firing(0, length, starts, ends, marks);
    add_clean(0, 3);
    send(stream);
    wait_done();
    end_case("whole line closed without tlast",
             m_events[EV_SHORT] == 0 && m_events[EV_FILLED] == 1 && stall_cycles == 1 + 1,
             $sformatf(": %0d stall cycles, slot 0 fault", stall_cycles));

    // Another beam's open line cut by a closure counts only as filled
    begin_case();
    fresh(2, 1, 2, 8);
    plain_firing();
    length[1] = 3;
    ends[1]   = 0;
    add_firing(0, length, starts, ends, marks);
    add_clean(0, 3);
    send(stream);
    wait_done();
    end_case("other beam cut by a closure",
             m_events[EV_SHORT] == 0 && m_events[EV_FILLED] == 1 && m_events[EV_CLOSED] == 1,
             $sformatf(": %0d stall cycles", stall_cycles));

    // First beat of an open line while another beam has not started
    begin_case();
    fresh(2, 1, 2, 8);
    stream.push_back(make_beat(0, 1, 0, 0));
    stream.push_back(make_beat(0, 0, 0, 0));
    stream.push_back(make_beat(0, 1, 0, 0));
    for (int g = 1; g < 8; g++) stream.push_back(make_beat(0, 0, 0, g == 7));
    for (int g = 0; g < 8; g++) stream.push_back(make_beat(1, g == 0, 0, g == 7));
    add_clean(1, 2);
    send(stream);
    wait_done();
    end_case("restart before another beam", m_events[EV_CLOSED] == 1 && m_events[EV_FILLED] == 2,
             "");

    // Beats of an ended line, a missing start and an out-of-range beam
    begin_case();
    fresh(2, 1, 2, 8);
    plain_firing();
    starts[1] = 0;
    add_firing(0, length, starts, ends, marks);
    stream.push_back(make_beat(0, 0, 0, 0));
    stream.push_back(make_beat(3, 1, 0, 0));
    stream.push_back(make_beat(2, 0, 0, 1));
    add_clean(0, 3);
    send(stream);
    wait_done();
    end_case("dropped beats", m_events[EV_NO_START] == 9 && m_events[EV_TID] == 2, "");

    // Arming discards until the first beat of beam 0
    begin_case();
    do_reset(3);
    set_shape(2, 2, 2, 8);
    set_run(1);
    stream.push_back(make_beat(1, 1, 0, 0));
    stream.push_back(make_beat(0, 0, 0, 1));
    add_clean(1, 4);
    send(stream);
    wait_done();
    end_case("arming", m_events[EV_IDLE] == 2 && taken >= 1, "");

    // Hold-off ends when the reader frees a buffer
    begin_case();
    fresh(2, 1, 1, 8);
    settings.hold = 16'd40;
    reader_enable = 0;
    add_clean(1, 4);
    send(stream);
    add_clean(1, 2);
    fork
      send(stream);
      begin
        repeat (20) @(negedge clk);
        reader_enable = 1;
      end
    join
    wait_done();
    end_case("hold-off released",
             longest_stall <= 40 && longest_stall >= 15 && m_events[EV_LOST] == 0, $sformatf(
             ": tready low %0d cycles", longest_stall));

    // Hold-off expires, the ensemble is lost and the order kept
    begin_case();
    fresh(2, 2, 1, 8);
    settings.hold = 16'd37;
    reader_enable = 0;
    add_clean(1, 8);
    send(stream);
    lost_plan.push_back(1);
    add_clean(1, 4);
    send(stream);
    reader_enable = 1;
    add_clean(1, 8);
    send(stream);
    wait_done();
    end_case("hold-off expired", longest_stall == 37 && m_events[EV_LOST] == 1, $sformatf(
             ": tready low %0d cycles of 37", longest_stall));

    // Hold-off of zero discards at once
    begin_case();
    fresh(2, 1, 2, 8);
    settings.hold = 16'd0;
    reader_enable = 0;
    add_clean(0, 4);
    send(stream);
    lost_plan.push_back(1);
    add_clean(0, 2);
    send(stream);
    reader_enable = 1;
    repeat (20) @(negedge clk);
    add_clean(0, 2);
    send(stream);
    wait_done();
    end_case("hold-off of zero", longest_stall == 0 && m_events[EV_LOST] == 1, "");

    // Line faults inside a lost ensemble are counted, nothing is written
    begin_case();
    fresh(2, 1, 2, 8);
    settings.hold = 16'd0;
    reader_enable = 0;
    add_clean(0, 4);
    send(stream);
    lost_plan.push_back(1);
    plain_firing();
    length[0] = 5;
    marks[1]  = 1;
    add_firing(0, length, starts, ends, marks);
    add_clean(0, 1);
    send(stream);
    reader_enable = 1;
    repeat (20) @(negedge clk);
    add_clean(0, 2);
    send(stream);
    wait_done();
    end_case("faults in a lost ensemble",
             m_events[EV_LOST] == 1 && m_events[EV_SHORT] == 1 && m_events[EV_MARKED] == 1
             && stall_cycles == 3, $sformatf(": %0d stall cycles for 3 zero beats", stall_cycles));

    // Lost ensemble counted when the hold-off expires, and not again at a stop
    begin_case();
    fresh(2, 1, 1, 8);
    settings.hold = 16'd10;
    reader_enable = 0;
    add_clean(1, 4);
    send(stream);
    lost_plan.push_back(1);
    lost_delay = -1;
    add_clean(1, 1);
    send(stream);
    settle();
    set_run(0);
    add_clean(1, 1);
    send(stream);
    reader_enable = 1;
    wait_done();
    end_case("lost ensemble stopped",
             m_events[EV_LOST] == 1 && m_events[EV_STOPPED] == 0 && lost_delay == 10 + 2,
             $sformatf(": lost event %0d cycles after the first beat, expected 12", lost_delay));

    // RUN cleared during a zero fill stops it
    begin_case();
    fresh(2, 1, 2, 64);
    settings.hold = 16'd200;
    plain_firing();
    length[1] = 0;
    add_firing(0, length, starts, ends, marks);
    stream.push_back(make_beat(0, 1, 0, 0));
    stream[$].gap = 0;
    send(stream);
    repeat (10) @(negedge clk);
    ok = s_axis_tready == 1'b0;
    set_run(0);
    @(negedge clk);
    ok = ok && s_axis_tready == 1'b1;
    repeat (4) @(negedge clk);
    expected.delete();
    m_events[EV_FILLED]--;
    m_events[EV_IDLE]++;
    wait_done();
    end_case("run cleared during zero fill",
             ok && m_events[EV_STOPPED] == 1 && m_events[EV_FILLED] == 0 && m_events[EV_IDLE] == 1,
             ": fill cut, closing beat idle, tready high the cycle after the clear");

    // PAGE_SEL written during a hold-off applies to the waiting ensemble
    begin_case();
    fresh(2, 1, 1, 8);
    settings.hold = 16'd60;
    settings.ens.page = 1'b0;
    reader_enable = 0;
    add_clean(1, 4);
    send(stream);
    add_clean(1, 2);
    fork
      send(stream);
      begin
        while (!status.holding) @(negedge clk);
        repeat (5) @(negedge clk);
        settings.ens.page = 1'b1;
        m_settings.page   = 1'b1;
        repeat (5) @(negedge clk);
        reader_enable = 1;
      end
    join
    wait_done();
    end_case("page selected during a hold-off",
             m_events[EV_LOST] == 0 && m_claims == 3 && longest_stall >= 10, $sformatf(
             ": tready low %0d cycles", longest_stall));
    settings.ens.page = 1'b0;
    settings.hold = 16'd200;

    // RUN cleared mid-ensemble, idle beats, then armed again
    begin_case();
    fresh(2, 2, 2, 8);
    add_clean(1, 4 + 3);
    send(stream);
    settle();
    set_run(0);
    add_clean(1, 2);
    send(stream);
    settle();
    set_run(1);
    stream.push_back(make_beat(1, 1, 0, 0));
    add_clean(1, 4);
    send(stream);
    wait_done();
    end_case("run cleared", m_events[EV_STOPPED] == 1 && m_events[EV_IDLE] == 33 && m_releases == 1,
             $sformatf(": %0d idle beats", m_events[EV_IDLE]));

    // Capacity edge
    begin_case();
    fresh(16, 1, 4, 256);
    add_clean(1, 16 * 2);
    send(stream);
    wait_done();
    end_case("capacity edge", stall_cycles == 0 && late_writes == 0, $sformatf(
             ": 16,384 beats an ensemble, %0d writes late", late_writes));

    // Random shapes, faults, gaps and resets in mid-traffic
    for (int group = 0; group < 4; group++) begin
      int ensembles;
      int resets;
      ensembles = 0;
      resets = 0;
      begin_case();
      gap_max = group == 0 ? 0 : 4;
      reader_take_max = 3;
      reader_hold_max = 8;
      while (ensembles < RANDOM_ENSEMBLES / 4) begin
        int beams;
        int lines;
        int rounds;
        int gates;
        bit interleave;
        beams = $urandom_range(1, 4);
        lines = $urandom_range(1, 8);
        rounds = $urandom_range(2, 16);
        gates = $urandom_range(8, 64);
        interleave = $urandom_range(1);
        if (rounds * lines * beams * gates > CFG.capacity) continue;
        fresh(rounds, lines, beams, gates);
        repeat ($urandom_range(1, 3) * rounds * lines) random_firing(interleave, group * 8);
        if (group == 3) begin
          fork
            send(stream);
            begin
              repeat ($urandom_range(20, 400)) @(negedge clk);
              $display("random group %0d: reset at cycle %0d", group, cycle);
              do_reset($urandom_range(1, 3));
              resets++;
            end
          join_any
          disable fork;
          stream.delete();
          set_shape(rounds, lines, beams, gates);
          set_run(1);
          repeat (2) random_firing(interleave, 0);
          add_clean(interleave, rounds * lines * 2);
          send(stream);
        end else begin
          send(stream);
        end
        settle();
        drain();
        void'(counts_match());
        ensembles++;
      end
      gap_max = 0;
      end_case($sformatf("random group %0d", group), 1, $sformatf(
               ": %0d settings, fault rate %0d%%, %0d resets, %0d writes, %0d buffers taken",
               ensembles,
               group * 8,
               resets,
               writes_seen,
               taken
               ));
    end

    $display("tb_kdb_cf_ingest: seed %0d, %0d cycles", SEED, cycle);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
