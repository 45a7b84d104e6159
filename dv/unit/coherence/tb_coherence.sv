// Coherence weighting testbench

module tb_coherence;
  import kdb_pkg::*;

  parameter bit LAYOUT = 1'b0;
  parameter bit ENABLE = 1'b1;
  parameter int SEED = 1;
  parameter string DATA_DIR = ".";

  localparam kdb_cfg_t CFG = LAYOUT ? KDB_CFG_LAYOUT : KDB_CFG_PRODUCT;
  localparam int BEAMS = CFG.beams;

  typedef struct {
    kdb_out_tag_t tag;
    logic [MAX_BEAMS-1:0][SUM_W-1:0] main;
  } expect_t;

  logic                             clk;
  logic                             rst_n;
  kdb_line_t [CFG.line_entries-1:0] line_tab;
  kdb_sum_t                         sums;
  kdb_wsum_t                        weighted;
  kdb_evt_t                         evt;

  expect_t                          expected           [$];
  int                               ticks_total;
  int                               narrowing_expected;
  int                               narrowing_seen = 0;
  int                               saturate_seen = 0;
  int                               passed = 0;
  int                               failed = 0;
  int                               checked = 0;
  bit                               done = 0;

  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  kdb_coherence #(
      .CFG  (CFG),
      .req_t(kdb_sum_t),
      .rsp_t(kdb_wsum_t)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable_i  (ENABLE),
      .line_tab_i(line_tab),
      .sum_i     (sums),
      .wsum_o    (weighted),
      .evt_o     (evt)
  );

  function automatic kdb_out_tag_t make_tag(int fields[8]);
    kdb_out_tag_t tag;
    tag.valid   = fields[0][0];
    tag.first   = fields[1][0];
    tag.last    = fields[2][0];
    tag.drop    = fields[3][0];
    tag.mark    = fields[4][0];
    tag.entry   = 3'(fields[5]);
    tag.line_id = LINE_ID_W'(fields[6]);
    tag.n       = IDX_W'(fields[7]);
    return tag;
  endfunction

  // Read the line table and the expected results
  task automatic load_files();
    int file;
    int window;
    int eps;
    int coh_en;
    int fields[8];
    logic [SUM_W-1:0] value;
    expect_t exp;

    line_tab = '0;
    file = $fopen({DATA_DIR, "/line_table.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open %s/line_table.txt", DATA_DIR);
    for (int entry = 0; entry < CFG.line_entries; entry++) begin
      if ($fscanf(file, "%d %d %d", window, eps, coh_en) != 3) $fatal(1, "bad line table");
      // An entry that holds no line stays unknown, as in the sequencer
      if (window < 0) begin
        line_tab[entry] = 'x;
        continue;
      end
      line_tab[entry].line_id    = LINE_ID_W'(entry);
      line_tab[entry].coh_window = 6'(window);
      line_tab[entry].coh_eps    = WEIGHT_W'(eps);
      line_tab[entry].coh_en     = coh_en[0];
      line_tab[entry].beams      = 3'(BEAMS);
    end
    $fclose(file);

    file = $fopen({DATA_DIR, "/expected.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open %s/expected.txt", DATA_DIR);
    if ($fscanf(file, "%d %d", ticks_total, narrowing_expected) != 2)
      $fatal(1, "bad expected header");
    for (int tick = 0; tick < ticks_total; tick++) begin
      for (int field = 0; field < 8; field++) begin
        if ($fscanf(file, "%d", fields[field]) != 1) $fatal(1, "bad expected line %0d", tick);
      end
      exp.tag  = make_tag(fields);
      exp.main = '0;
      for (int beam = 0; beam < BEAMS; beam++) begin
        if ($fscanf(file, "%h", value) != 1) $fatal(1, "bad expected line %0d", tick);
        exp.main[beam] = value;
      end
      expected.push_back(exp);
    end
    $fclose(file);
  endtask

  // Compare every weighted tick in order
  always @(posedge clk) begin
    if (rst_n && weighted.valid) begin
      if (expected.size() == 0) begin
        failed++;
        $error("weighted tick with no expected result");
      end else begin
        expect_t exp;
        exp = expected.pop_front();
        if (weighted.tag == exp.tag && weighted.main == exp.main) begin
          passed++;
        end else begin
          failed++;
          if (failed <= 10) begin
            $error("tick %0d: tag %p main %h, expected tag %p main %h", checked, weighted.tag,
                   weighted.main, exp.tag, exp.main);
          end
        end
        checked++;
        if (checked % 500 == 0)
          $display("%0d ticks checked: %0d passed, %0d failed", checked, passed, failed);
      end
    end
    if (rst_n && evt.flag[FLAG_SATURATE]) saturate_seen++;
  end

  // Drive the ticks at random spacing of 8 to 12 cycles
  initial begin
    int file;
    int fields[8];
    logic [SUM_W-1:0] main_value;
    logic [SUM_W-1:0] a_value;
    logic [SUM_W-1:0] b_value;
    int driven;

    void'($urandom(SEED));
    rst_n = 1'b0;
    sums  = '0;
    load_files();
    $display("tb_coherence: %0d beams, enable %0d, %0d ticks", BEAMS, ENABLE, ticks_total);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    file = $fopen({DATA_DIR, "/stimulus.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open %s/stimulus.txt", DATA_DIR);
    driven = 0;
    while (driven < ticks_total) begin
      kdb_sum_t tick;
      tick = '0;
      for (int field = 0; field < 8; field++) begin
        if ($fscanf(file, "%d", fields[field]) != 1) $fatal(1, "bad stimulus line %0d", driven);
      end
      tick.valid = 1'b1;
      tick.tag   = make_tag(fields);
      for (int beam = 0; beam < BEAMS; beam++) begin
        if ($fscanf(file, "%h %h %h", main_value, a_value, b_value) != 3) begin
          $fatal(1, "bad stimulus line %0d", driven);
        end
        tick.main[beam]  = main_value;
        tick.dax_a[beam] = a_value;
        tick.dax_b[beam] = b_value;
      end
      sums <= tick;
      @(posedge clk);
      sums <= '0;
      repeat ($urandom_range(7, 11)) @(posedge clk);
      driven++;
    end
    $fclose(file);
    repeat (200) @(posedge clk);

    if (checked == ticks_total && expected.size() == 0) begin
      passed++;
    end else begin
      failed++;
      $error("%0d weighted ticks for %0d sum ticks", checked, ticks_total);
    end
    if (saturate_seen == narrowing_expected) begin
      passed++;
    end else begin
      failed++;
      $error("%0d saturate events, expected %0d", saturate_seen, narrowing_expected);
    end
    $display("%0d ticks checked, %0d saturate events", checked, saturate_seen);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_coherence failed");
    $finish;
  end

  // Stop a hung run
  initial begin
    repeat (400000) @(posedge clk);
    $display("watchdog: run did not finish");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_coherence watchdog");
  end

endmodule
