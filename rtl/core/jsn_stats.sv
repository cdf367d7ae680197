// ==========================================================================
// jsn_stats.sv : statistics counter RAM
// ==========================================================================

module jsn_stats
  import jsn_pkg::*;
#(
    parameter jsn_cfg_t Cfg           = JsnCfgDefault,
    parameter type      stat_stream_t = jsn_pkg::stat_stream_t,
    parameter type      stat_read_t   = jsn_pkg::stat_read_t,
    parameter type      depart_t      = jsn_pkg::depart_t,
    parameter type      event_t       = jsn_pkg::event_t
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            commit_valid_i,
    input  stat_stream_t                                    commit_i,
    input  logic                                            protocol_valid_i,
    input  stat_stream_t                                    protocol_i,
    input  logic                                            reclaim_valid_i,
    input  stat_stream_t                                    reclaim_i,
    input  logic                                            drop_valid_i,
    input  event_t                                          drop_i,
    input  logic                                            unrec_valid_i,
    input  event_t                                          unrec_i,
    input  logic                                            decrease_valid_i,
    input  logic         [            PathW-1:0]            decrease_path_i,
    input  logic         [    Cfg.num_ports-1:0]            depart_valid_i,
    input  depart_t                                         depart_i         [Cfg.num_ports],
    input  logic         [    Cfg.num_ports-1:0]            egress_beat_i,
    input  logic         [    Cfg.num_ports-1:0][EgressKeepW-1:0] egress_keep_i,
    input  logic         [    Cfg.num_ports-1:0]            egress_last_i,
    input  logic         [    Cfg.num_ports-1:0]            egress_user_i,
    input  logic                                            read_valid_i,
    input  stat_read_t                                      read_i,
    output logic                                            read_rsp_valid_o,
    output logic         [            StatW-1:0]            read_data_o,
    output logic                                            active_o
);

  // Placeholder until the counter RAM is in
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{commit_valid_i, commit_i, protocol_valid_i, protocol_i, reclaim_valid_i,
                    reclaim_i, drop_valid_i, drop_i, unrec_valid_i, unrec_i, decrease_valid_i,
                    decrease_path_i, depart_valid_i, egress_beat_i, egress_keep_i,
                    egress_last_i, egress_user_i, read_valid_i, read_i, depart_i[0], clk, rst_n};
  /* verilator lint_on UNUSEDSIGNAL */
  assign read_rsp_valid_o = 1'b0;
  assign read_data_o = '0;
  assign active_o = 1'b0;

endmodule
