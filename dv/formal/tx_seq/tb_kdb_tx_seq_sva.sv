// Transmit sequencer properties in the simulator

`timescale 1ns / 1ps

module tb_kdb_tx_seq_sva;
  import kdb_tx_pkg::*;

  localparam int INSTANCES = 2;
  localparam int CYCLES = 200000;
  localparam int REPORT_EVERY = 50000;
  localparam int EVENTS = 4;
  localparam int SINCE_W = PRI_W + 1;
  localparam int WAVE_CLOCKS = 40;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   fails = 0;
  int   spaced = 0;
  int   slave_starts = 0;
  int   halts = 0;
  int   fetches = 0;

  always #1.25 clk = ~clk;

  // Event table of both pages, the same for every instance
  kdb_tx_desc_t table_q[2][EVENTS];

  task automatic load_table();
    for (int page = 0; page < 2; page++) begin
      for (int index = 0; index < EVENTS; index++) begin
        kdb_tx_desc_t desc;
        desc                = '0;
        desc.mode           = MODE_FOCUSED;
        desc.waveform       = WAVE_SEL_W'($urandom_range(0, 3));
        desc.trigger_enable = $urandom_range(0, 1);
        desc.last_in_frame  = index == EVENTS - 1;
        desc.repeats        = REPEAT_W'($urandom_range(0, 2));
        desc.first_element  = '0;
        desc.last_element   = 8'd3;
        desc.pri            = PRI_W'($urandom_range(PRI_MIN, PRI_MIN + 200));
        desc.trigger_offset = OFFSET_W'($urandom_range(0, int'(desc.pri) - 1));
        if ($urandom_range(0, 49) == 0) begin
          desc.pri = PRI_W'($urandom_range(100, PRI_MIN - 1));
        end
        table_q[page][index] = desc;
      end
    end
  endtask

  // Instances and their environment: 0 is the master, 1 a slave on its link
  logic                sync_master  [INSTANCES];
  logic                fault        [INSTANCES];
  kdb_tx_ctrl_t        ctrl         [INSTANCES];
  kdb_tx_seq_status_t  status       [INSTANCES];
  kdb_tx_evt_t         evt          [INSTANCES];
  kdb_tx_fetch_req_t   fetch_req    [INSTANCES];
  kdb_tx_fetch_rsp_t   fetch_rsp    [INSTANCES];
  kdb_tx_calc_req_t    calc_req     [INSTANCES];
  kdb_tx_calc_rsp_t    calc_rsp     [INSTANCES];
  kdb_tx_fire_ctrl_t   fire_ctrl    [INSTANCES];
  kdb_tx_fire_status_t fire_status  [INSTANCES];
  logic [SYNC_W-1:0]   sync_out     [INSTANCES];
  logic [SYNC_W-1:0]   sync_in      [INSTANCES];
  logic                ready_out    [INSTANCES];
  logic                ready_in     [INSTANCES];
  logic                halt_out     [INSTANCES];
  logic                halt_in      [INSTANCES];
  logic                line_trigger [INSTANCES];
  logic [EVENT_W-1:0]  line_event   [INSTANCES];
  logic [KDB_TX_CFG.waveforms-1:0][WAVE_LEN_W-1:0] wave_len;

  assign wave_len = {KDB_TX_CFG.waveforms{WAVE_LEN_W'(WAVE_CLOCKS)}};
  assign sync_in[0] = '0;
  assign sync_in[1] = sync_out[0];
  assign ready_in[0] = ready_out[1];
  assign ready_in[1] = 1'b1;
  assign halt_in[0] = halt_out[1];
  assign halt_in[1] = halt_out[0];

  for (genvar i = 0; i < INSTANCES; i++) begin : g_instance
    assign sync_master[i] = i == 0;

    kdb_tx_sequencer u_dut (
        .clk           (clk),
        .rst_n         (rst_n),
        .sync_master   (sync_master[i]),
        .fault_i       (fault[i]),
        .ctrl_i        (ctrl[i]),
        .status_o      (status[i]),
        .evt_o         (evt[i]),
        .fetch_req_o   (fetch_req[i]),
        .fetch_rsp_i   (fetch_rsp[i]),
        .calc_req_o    (calc_req[i]),
        .calc_rsp_i    (calc_rsp[i]),
        .wave_len_i    (wave_len),
        .fire_ctrl_o   (fire_ctrl[i]),
        .fire_status_i (fire_status[i]),
        .sync_o        (sync_out[i]),
        .sync_i        (sync_in[i]),
        .ready_o       (ready_out[i]),
        .ready_i       (ready_in[i]),
        .halt_o        (halt_out[i]),
        .halt_i        (halt_in[i]),
        .line_trigger_o(line_trigger[i]),
        .line_event_o  (line_event[i])
    );

    // Answer each fetch in the next cycle, as the register file does
    logic              answer_q;
    logic [PAGE_W-1:0] answer_page_q;
    logic [EVENT_W-1:0] answer_index_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        answer_q       <= 1'b0;
        answer_page_q  <= '0;
        answer_index_q <= '0;
      end else begin
        answer_q       <= fetch_req[i].valid;
        answer_page_q  <= fetch_req[i].page;
        answer_index_q <= fetch_req[i].index;
      end
    end

    assign fetch_rsp[i] = '{valid: answer_q,
                            desc: table_q[answer_page_q][answer_index_q % EVENTS]};

    // Delays some cycles after each request
    int calc_wait;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        calc_wait   <= 0;
        calc_rsp[i] <= '0;
      end else begin
        calc_rsp[i] <= '0;
        if (calc_req[i].valid) begin
          calc_wait <= $urandom_range(3, 40);
        end else if (calc_wait > 1) begin
          calc_wait <= calc_wait - 1;
        end else if (calc_wait == 1) begin
          calc_wait               <= 0;
          calc_rsp[i].done        <= 1'b1;
          calc_rsp[i].any_enabled <= 1'b1;
          calc_rsp[i].largest     <= DELAY_W'($urandom_range(0, 100));
        end
      end
    end

    // Channels play for a while after a start, a busy error now and then
    int playing;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        playing <= 0;
      end else if (fire_ctrl[i].clamp) begin
        playing <= 0;
      end else if (fire_ctrl[i].start) begin
        playing <= 141 + WAVE_CLOCKS;
      end else if (playing > 0) begin
        playing <= playing - 1;
      end
    end

    always_comb begin
      fire_status[i]            = '0;
      fire_status[i].idle       = playing == 0;
      fire_status[i].busy_error = fire_ctrl[i].start && playing > 0;
    end

    // Track fetches, the PRI of each answer and the spacing of the starts
    logic               outstanding_q;
    logic [  PRI_W-1:0] answered_pri_q;
    logic [  PRI_W-1:0] started_pri_q;
    logic [SINCE_W-1:0] since_q;
    logic               started_q;
    kdb_tx_sync_t       sync_in_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        outstanding_q  <= 1'b0;
        answered_pri_q <= '0;
        started_pri_q  <= '0;
        since_q        <= '0;
        started_q      <= 1'b0;
        sync_in_q      <= '0;
      end else begin
        sync_in_q <= kdb_tx_sync_t'(sync_in[i]);
        if (fetch_req[i].valid) begin
          outstanding_q <= 1'b1;
        end else if (fetch_rsp[i].valid) begin
          outstanding_q <= 1'b0;
        end
        if (fetch_rsp[i].valid) begin
          answered_pri_q <= fetch_rsp[i].desc.pri;
        end
        if (fire_ctrl[i].start) begin
          started_pri_q <= answered_pri_q;
          since_q       <= SINCE_W'(1);
          started_q     <= 1'b1;
        end else if (since_q != '1) begin
          since_q <= since_q + 1'b1;
        end
        if (!status[i].running) begin
          started_q <= 1'b0;
        end
      end
    end

    // Properties
    a_master_spacing :
    assert property (@(posedge clk) disable iff (!rst_n)
        fire_ctrl[i].start && started_q && sync_master[i] |-> since_q == SINCE_W'(started_pri_q))
    else begin
      fails++;
      $error("a_master_spacing: start %0d clocks after the last, PRI %0d", since_q, started_pri_q);
    end

    a_start_not_halted :
    assert property (@(posedge clk) disable iff (!rst_n)
        fire_ctrl[i].start |-> !fire_ctrl[i].clamp && !halt_out[i] && !evt[i].halt)
    else begin
      fails++;
      $error("a_start_not_halted: instance %0d started while halted or clamped", i);
    end

    a_slave_on_word :
    assert property (@(posedge clk) disable iff (!rst_n)
        fire_ctrl[i].start && !sync_master[i] |-> sync_in_q.command == SYNC_START)
    else begin
      fails++;
      $error("a_slave_on_word: slave started without a start word");
    end

    a_fetch_answered :
    assert property (@(posedge clk) disable iff (!rst_n) fetch_req[i].valid |-> !outstanding_q)
    else begin
      fails++;
      $error("a_fetch_answered: instance %0d fetched before its last fetch was answered", i);
    end

    c_spacing :
    cover property (@(posedge clk) disable iff (!rst_n)
        fire_ctrl[i].start && started_q && sync_master[i]) spaced++;
    c_slave_start :
    cover property (@(posedge clk) disable iff (!rst_n)
        fire_ctrl[i].start && !sync_master[i]) slave_starts++;
    c_halt :
    cover property (@(posedge clk) disable iff (!rst_n) evt[i].halt && status[i].running) halts++;
    c_fetch :
    cover property (@(posedge clk) disable iff (!rst_n) fetch_req[i].valid) fetches++;
  end

  // Host of each instance: set RUN while idle, clear it, abort and flip now and then
  // A RUN write that meets the end of a run is not taken, and the register file
  // then reads it back as 0, so the host clears its copy.
  int idle_cycles[INSTANCES] = '{default: 0};

  initial begin
    for (int i = 0; i < INSTANCES; i++) begin
      ctrl[i]  = '0;
      fault[i] = 1'b0;
    end
    load_table();
    $display("transmit sequencer properties, %0d cycles", CYCLES);
    repeat (3) @(posedge clk);
    #0.3 rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      for (int i = 0; i < INSTANCES; i++) begin
        ctrl[i].run_set       = 1'b0;
        ctrl[i].abort_request = 1'b0;
        ctrl[i].flip          = 1'b0;
        fault[i]              = 1'b0;
        if (evt[i].run_clear) begin
          ctrl[i].run = 1'b0;
        end
        idle_cycles[i] = status[i].running ? 0 : idle_cycles[i] + 1;
        if (ctrl[i].run && idle_cycles[i] > 4) begin
          ctrl[i].run = 1'b0;
        end
        if (!ctrl[i].run && idle_cycles[i] > 2 && $urandom_range(0, 299) == 0) begin
          ctrl[i].run     = 1'b1;
          ctrl[i].run_set = 1'b1;
          ctrl[i].frames  = FRAMES_W'($urandom_range(0, 3));
        end else if (ctrl[i].run && $urandom_range(0, 39999) == 0) begin
          ctrl[i].run = 1'b0;
        end
        ctrl[i].abort_request = status[i].running && $urandom_range(0, 59999) == 0;
        ctrl[i].flip          = i == 0 && status[i].running && $urandom_range(0, 4999) == 0;
        fault[i]              = $urandom_range(0, 79999) == 0;
      end
      if ($urandom_range(0, 19999) == 0) load_table();
      if (cycle % REPORT_EVERY == REPORT_EVERY - 1) begin
        $display("cycle %0d: %0d assertion failures, %0d spacings checked", cycle + 1, fails, spaced);
      end
    end

    // Every cover must be hit
    $display("covers: spacings %0d, slave starts %0d, halts %0d, fetches %0d", spaced,
             slave_starts, halts, fetches);
    if (spaced == 0 || slave_starts == 0 || halts == 0 || fetches == 0) begin
      fails++;
      $error("a cover was not reached");
    end
    $display("%0d passed, %0d failed", fails == 0 ? 1 : 0, fails == 0 ? 0 : 1);
    $finish;
  end

endmodule
