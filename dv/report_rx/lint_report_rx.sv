// ==========================================================================
// lint_report_rx.sv : both report parsers and the FIFO, for lint
// ==========================================================================

module lint_report_rx
  import jsn_pkg::*;
#(
    parameter jsn_cfg_t Cfg = JsnCfgFull
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           cfg_wr_valid_i,
    input  cfg_write_t                     cfg_wr_i,
    input  logic         [            1:0] s_tvalid_i,
    output logic         [            1:0] s_tready_o,
    input  logic         [EgressDataW-1:0] s_tdata_i       [2],
    input  logic         [EgressKeepW-1:0] s_tkeep_i       [2],
    input  logic         [            1:0] s_tlast_i,
    input  logic         [            1:0] s_tuser_i,
    output swq_status_t                    swq_status_o    [2],
    input  logic         [            1:0] swq_read_i,
    input  logic         [            9:0] swq_word_i      [2],
    output logic         [            1:0] swq_data_valid_o,
    output logic         [           31:0] swq_data_o      [2],
    input  logic         [            1:0] swq_pop_i,
    output count_pulse_t                   count_o,
    output logic                           out_valid_o,
    input  logic                           out_ready_i,
    output report_t                        out_o,
    output logic         [            2:0] active_o
);

  logic         [1:0] report_valid;
  report_t            report       [2];
  count_pulse_t       port_count   [2];
  count_pulse_t       fifo_count;

  for (genvar port = 0; port < 2; port++) begin : g_port
    jsn_report_rx #(
        .Cfg      (Cfg),
        .PortIndex(port)
    ) u_report_rx (
        .clk             (clk),
        .rst_n           (rst_n),
        .cfg_wr_valid_i  (cfg_wr_valid_i),
        .cfg_wr_i        (cfg_wr_i),
        .s_tvalid_i      (s_tvalid_i[port]),
        .s_tready_o      (s_tready_o[port]),
        .s_tdata_i       (s_tdata_i[port]),
        .s_tkeep_i       (s_tkeep_i[port]),
        .s_tlast_i       (s_tlast_i[port]),
        .s_tuser_i       (s_tuser_i[port]),
        .report_valid_o  (report_valid[port]),
        .report_o        (report[port]),
        .swq_status_o    (swq_status_o[port]),
        .swq_read_i      (swq_read_i[port]),
        .swq_word_i      (swq_word_i[port]),
        .swq_data_valid_o(swq_data_valid_o[port]),
        .swq_data_o      (swq_data_o[port]),
        .swq_pop_i       (swq_pop_i[port]),
        .count_o         (port_count[port]),
        .active_o        (active_o[port])
    );
  end

  jsn_report_fifo #(
      .Cfg(Cfg)
  ) u_report_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (report_valid),
      .in_i       (report),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_o      (out_o),
      .count_o    (fifo_count),
      .active_o   (active_o[2])
  );

  assign count_o = port_count[0] | port_count[1] | fifo_count;

endmodule
