module aly_tcm_watch
  import aly_pkg::*;
(
    input logic                     i_clk,
    input logic                     i_rst_n,
    input tcm_req_t [TCM_BANKS-1:0] i_req,
    input logic     [TCM_BANKS-1:0] i_ready,
    input tcm_rsp_t [TCM_BANKS-1:0] i_rsp
);

  import "DPI-C" function void aly_tcm_watch_grant(
    input int     bank,
    input int     write,
    input int     word,
    input longint data,
    input int     strb
  );
  import "DPI-C" function void aly_tcm_watch_response(
    input int bank,
    input int write,
    input int err
  );
  import "DPI-C" function void aly_tcm_watch_wait(input int bank);

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int bank = 0; bank < TCM_BANKS; bank++) begin
        if (i_req[bank].valid && i_ready[bank]) begin
          aly_tcm_watch_grant(bank, int'(i_req[bank].we), int'(i_req[bank].addr),
                              longint'(i_req[bank].wdata), int'(i_req[bank].wstrb));
        end else if (i_req[bank].valid) begin
          aly_tcm_watch_wait(bank);
        end
        if (i_rsp[bank].valid) begin
          aly_tcm_watch_response(bank, int'(i_rsp[bank].we), int'(i_rsp[bank].err));
        end
      end
    end
  end

endmodule

bind aly_tcm aly_tcm_watch u_watch (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_req  (i_req),
    .i_ready(o_ready),
    .i_rsp  (o_rsp)
);
