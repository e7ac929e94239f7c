module aly_rdport_alloc
  import aly_pkg::*;
  import aly_window_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic [UNITS-1:0]             i_req,
    input  logic [UNITS-1:0][PORT_W-1:0] i_ports,
    input  logic [UNITS-1:0][ UNITS-1:0] i_older,
    output logic [UNITS-1:0]             o_grant,
    output logic [UNITS-1:0][PORT_W-1:0] o_base
);

  localparam int unsigned SUM_W = PORT_W + unsigned'($clog2(UNITS));

  logic [UNITS-1:0][SUM_W-1:0] taken;

  // older requesters take the low ports, whether or not they issue
  always_comb begin
    for (int unsigned u = 0; u < UNITS; u++) begin
      taken[u] = '0;
      for (int unsigned v = 0; v < UNITS; v++) begin
        if (i_older[u][v] && i_req[v]) begin
          taken[u] = taken[u] + SUM_W'(i_ports[v]);
        end
      end
      o_grant[u] = i_req[u] && ((taken[u] + SUM_W'(i_ports[u])) <= SUM_W'(VRF_RD_PORTS));
      o_base[u]  = PORT_W'(taken[u]);
    end
  end

  // assertions
  logic [SUM_W+1:0] granted_ports;
  always_comb begin
    granted_ports = '0;
    for (int unsigned u = 0; u < UNITS; u++) begin
      if (o_grant[u]) begin
        granted_ports = granted_ports + (SUM_W + 2)'(i_ports[u]);
      end
    end
  end

  a_port_budget :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    granted_ports <= (SUM_W + 2)'(VRF_RD_PORTS));

endmodule
