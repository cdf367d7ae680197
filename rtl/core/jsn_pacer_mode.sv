// ==========================================================================
// jsn_pacer_mode.sv : committed mode per stream
// ==========================================================================

module jsn_pacer_mode
  import jsn_pkg::*;
  import jsn_pacer_pkg::*;
#(
    parameter  jsn_cfg_t    Cfg           = JsnCfgDefault,
    parameter  type         mode_commit_t = jsn_pkg::mode_commit_t,
    localparam int unsigned IndexW        = $clog2(Cfg.num_streams)
) (
    input logic clk,
    input logic rst_n,

    // Mode commits as the buffer manager takes them
    input logic         commit_valid_i,
    input mode_commit_t commit_i,

    output logic [          PathW-1:0] path_o    [Cfg.num_streams],
    output logic [          PathW-1:0] path_b_o  [Cfg.num_streams],
    output logic [Cfg.num_streams-1:0] two_path_o,
    output logic                       ipv6_o    [Cfg.num_streams],
    output logic                       vlan_o    [Cfg.num_streams]
);

  localparam int unsigned NumStreams = Cfg.num_streams;

  logic [IndexW-1:0] commit_stream;

  assign commit_stream = IndexW'(commit_i.stream);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned stream = 0; stream < NumStreams; stream++) begin
        path_o[stream]    <= '0;
        path_b_o[stream]  <= '0;
        ipv6_o[stream]    <= 1'b0;
        vlan_o[stream]    <= 1'b0;
      end
      two_path_o <= '0;
    end else begin
      if (commit_valid_i) begin
        path_o[commit_stream]     <= commit_i.mode.path_a;
        path_b_o[commit_stream]   <= commit_i.mode.path_b;
        two_path_o[commit_stream] <= commit_i.mode.two_path;
        ipv6_o[commit_stream]     <= (commit_i.mode.ip_version == IpV6);
        vlan_o[commit_stream]     <= commit_i.mode.vlan;
      end
    end
  end

endmodule
