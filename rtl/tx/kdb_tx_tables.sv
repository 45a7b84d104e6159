// Element and waveform tables

module kdb_tx_tables
  import kdb_tx_pkg::*;
#(
    parameter kdb_tx_cfg_t CFG = KDB_TX_CFG,
    parameter type req_t = kdb_tx_table_req_t,
    parameter type rsp_t = kdb_tx_table_rsp_t,
    parameter type elem_req_t = kdb_tx_elem_req_t,
    parameter type elem_rsp_t = kdb_tx_elem_rsp_t
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  req_t                                            req_i,
    output rsp_t                                            rsp_o,
    input  elem_req_t                                       elem_req_i,
    output elem_rsp_t                                       elem_rsp_o,
    output kdb_tx_run_t [CFG.waveforms-1:0][  CFG.runs-1:0] wave_o,
    output logic        [CFG.waveforms-1:0][WAVE_LEN_W-1:0] wave_len_o
);

  // Name the element entry words
  localparam logic [1:0] WORD_X = 2'd0;
  localparam logic [1:0] WORD_Z = 2'd1;

  // Sum the runs in groups of eight
  localparam int GROUP_RUNS = 8;
  localparam int GROUPS = CFG.runs / GROUP_RUNS;
  localparam int GROUP_W = $clog2(GROUPS + 1);
  localparam int GROUP_INDEX_W = $clog2(GROUPS);
  localparam int SLOT_W = $clog2(GROUP_RUNS);
  localparam int QUAD_W = RUN_LEN_W + 2;
  localparam int DELTA_W = RUN_LEN_W + 2;

  // Index the element table with the bits of its own size. The register
  // decode refuses an entry at or above the element count, so the upper bits
  // of the index are zero in a build with fewer elements.
  localparam int ENTRY_W = $clog2(CFG.elements);

  localparam kdb_tx_run_t RUN_RESET = '{level: LEVEL_END, length: '0};

  typedef logic [WAVE_LEN_W-1:0] length_t;
  typedef logic signed [DELTA_W-1:0] delta_t;

  // Count the clocks of one run
  function automatic delta_t run_clocks(input kdb_tx_run_t run);
    if (run.level == LEVEL_END) begin
      return '0;
    end
    return delta_t'({1'b0, run.length}) + delta_t'(1);
  endfunction

  // Hold the element table
  kdb_tx_elem_t elem_q[CFG.elements];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < CFG.elements; i++) begin
        elem_q[i] <= '0;
      end
    end else if (req_i.write && !req_i.wave) begin
      case (req_i.word)
        WORD_X:  elem_q[req_i.entry[ENTRY_W-1:0]].x <= req_i.wdata[COORD_W-1:0];
        WORD_Z:  elem_q[req_i.entry[ENTRY_W-1:0]].z <= req_i.wdata[COORD_W-1:0];
        default: elem_q[req_i.entry[ENTRY_W-1:0]].disable_element <= req_i.wdata[0];
      endcase
    end
  end

  // Answer the delay calculator one cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elem_rsp_o <= '0;
    end else begin
      elem_rsp_o.valid <= elem_req_i.valid;
      elem_rsp_o.index <= elem_req_i.index;
      if (elem_req_i.valid) begin
        elem_rsp_o.entry <= elem_q[elem_req_i.index[ENTRY_W-1:0]];
      end
    end
  end

  // Hold the waveform tables and lengths
  kdb_tx_run_t  [CFG.waveforms-1:0][CFG.runs-1:0] wave_q;
  length_t      [CFG.waveforms-1:0]               length_q;
  length_t      [CFG.waveforms-1:0][  GROUPS-1:0] group_base_q;

  // Read the addressed word
  kdb_tx_run_t                                    addressed_run;
  kdb_tx_elem_t                                   addressed_elem;

  assign addressed_run  = wave_q[req_i.bank][req_i.run];
  assign addressed_elem = elem_q[req_i.entry[ENTRY_W-1:0]];

  always_comb begin
    rsp_o = '0;
    if (req_i.wave) begin
      rsp_o.rdata[RUN_W-1:0] = addressed_run;
    end else begin
      case (req_i.word)
        WORD_X:  rsp_o.rdata = APB_DW'(addressed_elem.x);
        WORD_Z:  rsp_o.rdata = APB_DW'(addressed_elem.z);
        default: rsp_o.rdata[0] = addressed_elem.disable_element;
      endcase
    end
  end

  // Build the bank as written
  kdb_tx_run_t                new_run;
  kdb_tx_run_t [CFG.runs-1:0] next_runs;
  logic        [CFG.runs-1:0] end_code;
  logic        [CFG.runs-1:0] ended;
  logic        [  GROUPS-1:0] group_ended;

  assign new_run = kdb_tx_run_t'(req_i.wdata[RUN_W-1:0]);

  always_comb begin
    next_runs = wave_q[req_i.bank];
    next_runs[req_i.run] = new_run;
    for (int k = 0; k < CFG.runs; k++) begin
      end_code[k] = next_runs[k].level == LEVEL_END;
    end
  end

  // Mark runs from the first end code
  always_comb begin
    ended = end_code;
    for (int step = 1; step < CFG.runs; step = step * 2) begin
      ended = ended | (ended << step);
    end
    for (int g = 0; g < GROUPS; g++) begin
      group_ended[g] = |end_code[g*GROUP_RUNS+:GROUP_RUNS];
    end
  end

  // Find the end group
  logic [      GROUP_W-1:0] end_group;
  logic [GROUP_INDEX_W-1:0] end_index;
  logic                     end_found;

  always_comb begin
    end_group = GROUP_W'(GROUPS);
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (group_ended[g]) end_group = GROUP_W'(g);
    end
  end

  assign end_found = |group_ended;
  assign end_index = GROUP_INDEX_W'(end_group);

  // Pick its live runs
  logic [GROUP_RUNS-1:0][RUN_LEN_W-1:0] group_length;
  logic [GROUP_RUNS-1:0]                group_end_code;
  logic [    SLOT_W-1:0]                end_slot;

  always_comb begin
    for (int j = 0; j < GROUP_RUNS; j++) begin
      group_length[j]   = next_runs[int'(end_index)*GROUP_RUNS+j].length;
      group_end_code[j] = end_code[int'(end_index)*GROUP_RUNS+j];
      if (!end_found || ended[int'(end_index)*GROUP_RUNS+j]) group_length[j] = '0;
    end
    end_slot = '0;
    for (int j = GROUP_RUNS - 1; j >= 0; j--) begin
      if (group_end_code[j]) end_slot = SLOT_W'(j);
    end
  end

  // Take the change and the base
  logic    [RUN_IDX_W-SLOT_W-1:0] write_group;
  delta_t                         delta;
  length_t                        base;

  assign write_group = req_i.run[RUN_IDX_W-1:SLOT_W];
  assign delta = run_clocks(new_run) - run_clocks(addressed_run);
  assign base = end_group == '0 ? '0 : group_base_q[req_i.bank][GROUP_INDEX_W'(end_group-1'b1)];

  typedef struct packed {
    length_t                              base;
    logic [SLOT_W-1:0]                    live_runs;
    delta_t                               base_delta;
    logic [GROUP_RUNS-1:0][RUN_LEN_W-1:0] group_length;
    delta_t                               delta;
    logic [RUN_IDX_W-SLOT_W-1:0]          write_group;
  } stage_t;

  stage_t stage_q;

  // Register the first stage
  // The stage loads every cycle, and APB holds the request through the access,
  // so in the cycle of the write it holds the values of that write. The run
  // lengths are summed after the stage, because the end group search and its
  // mux take most of the first cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else begin
      stage_q.base         <= base;
      stage_q.live_runs    <= end_slot;
      stage_q.base_delta   <= GROUP_W'(write_group) < end_group ? delta : '0;
      stage_q.group_length <= group_length;
      stage_q.delta        <= delta;
      stage_q.write_group  <= write_group;
    end
  end

  // Sum the live runs in quads
  logic [QUAD_W-1:0] quad_low;
  logic [QUAD_W-1:0] quad_high;

  assign quad_low = (QUAD_W'(stage_q.group_length[0]) + QUAD_W'(stage_q.group_length[1]))
      + (QUAD_W'(stage_q.group_length[2]) + QUAD_W'(stage_q.group_length[3]));
  assign quad_high = (QUAD_W'(stage_q.group_length[4]) + QUAD_W'(stage_q.group_length[5]))
      + (QUAD_W'(stage_q.group_length[6]) + QUAD_W'(stage_q.group_length[7]));

  // Apply the write
  length_t next_length;

  // The quads add length fields, which are one short of the clocks of each
  // run, so the number of live runs in the end group is added back.
  assign next_length = (stage_q.base + length_t'(stage_q.base_delta) + length_t'(stage_q.live_runs))
      + (length_t'(quad_low) + length_t'(quad_high));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int w = 0; w < CFG.waveforms; w++) begin
        wave_q[w] <= {CFG.runs{RUN_RESET}};
      end
      length_q     <= '0;
      group_base_q <= '0;
    end else if (req_i.write && req_i.wave) begin
      wave_q[req_i.bank][req_i.run] <= new_run;
      length_q[req_i.bank] <= next_length;
      for (int g = 0; g < GROUPS; g++) begin
        if (g >= int'(stage_q.write_group)) begin
          group_base_q[req_i.bank][g] <= group_base_q[req_i.bank][g] + length_t'(stage_q.delta);
        end
      end
    end
  end

  assign wave_o     = wave_q;
  assign wave_len_o = length_q;

`ifndef SYNTHESIS
  // Check the request is held
  a_request_stable :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) req_i.write |-> $stable(
      req_i.wave
  ) && $stable(
      req_i.bank
  ) && $stable(
      req_i.run
  ) && $stable(
      req_i.entry
  ) && $stable(
      req_i.word
  ) && $stable(
      req_i.wdata
  ))
  else $error("table request changed under its write");

  // Sum the table plainly
  length_t reference_length[CFG.waveforms];
  length_t reference_base  [CFG.waveforms] [GROUPS];

  always_comb begin
    for (int w = 0; w < CFG.waveforms; w++) begin
      logic live;
      reference_length[w] = '0;
      live = 1'b1;
      for (int g = 0; g < GROUPS; g++) begin
        reference_base[w][g] = '0;
      end
      for (int k = 0; k < CFG.runs; k++) begin
        if (wave_q[w][k].level == LEVEL_END) live = 1'b0;
        if (live) reference_length[w] = reference_length[w] + length_t'(run_clocks(wave_q[w][k]));
        for (int g = 0; g < GROUPS; g++) begin
          if (k < (g + 1) * GROUP_RUNS) begin
            reference_base[w][g] = reference_base[w][g] + length_t'(run_clocks(wave_q[w][k]));
          end
        end
      end
    end
  end

  for (genvar w = 0; w < CFG.waveforms; w++) begin : g_check
    a_length_current :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1) length_q[w] == reference_length[w])
    else $error("waveform %0d length %0d, table sums to %0d", w, length_q[w], reference_length[w]);

    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      a_base_current :
      assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
          group_base_q[w][g] == reference_base[w][g])
      else $error("waveform %0d group %0d base out of step", w, g);
    end
  end

  initial begin
    assert (CFG.runs == GROUPS * GROUP_RUNS && GROUPS == 1 << (RUN_IDX_W - SLOT_W))
    else $error("runs must fill the groups of the run index");
  end
`endif

endmodule
