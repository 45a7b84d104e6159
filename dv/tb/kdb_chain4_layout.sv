// Four layout slices in a chain for the testbench

module kdb_chain4_layout
  import kdb_pkg::*;
#(
    parameter int SLICES = 4
) (
    input  logic                                                        clk,
    input  logic                                                        rst_n,
    input  logic [             SLICES-1:0]                              slice_rst_n,
    input  logic                                                        sample_en,
    input  logic [SLICES*KDB_CFG_LAYOUT.channels-1:0][    SAMPLE_W-1:0] sample_data,
    input  logic                                                        trigger,
    input  logic [             SLICES-1:0]                              s_apb_psel,
    input  logic                                                        s_apb_penable,
    input  logic                                                        s_apb_pwrite,
    input  logic [             APB_AW-1:0]                              s_apb_paddr,
    input  logic [             APB_DW-1:0]                              s_apb_pwdata,
    input  logic [           APB_DW/8-1:0]                              s_apb_pstrb,
    input  logic [                    2:0]                              s_apb_pprot,
    output logic [             SLICES-1:0][      APB_DW-1:0]            s_apb_prdata,
    output logic [             SLICES-1:0]                              s_apb_pready,
    output logic [             SLICES-1:0]                              s_apb_pslverr,
    output logic                                                        cascade_out_valid,
    output logic [          CASCADE_W-1:0]                              cascade_out_data,
    output logic [          LINE_ID_W-1:0]                              cascade_out_tag,
    output logic                                                        cascade_out_first,
    output logic                                                        cascade_out_mark,
    output logic                                                        m_axis_tvalid,
    input  logic                                                        m_axis_tready,
    output logic [             2*IQ_W-1:0]                              m_axis_tdata,
    output logic [             BEAM_W-1:0]                              m_axis_tid,
    output logic [                    1:0]                              m_axis_tuser,
    output logic                                                        m_axis_tlast,
    output logic [             SLICES-1:0]                              irq
);

  kdb_chain4 #(
      .CFG   (KDB_CFG_LAYOUT),
      .SLICES(SLICES)
  ) u_chain (
      .*
  );

endmodule
