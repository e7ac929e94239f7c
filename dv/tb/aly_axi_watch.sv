module aly_axi_watch (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_read_refused,
    input logic i_write_refused
);

  import "DPI-C" function void aly_axi_watch_refused(input int write);

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      if (i_read_refused) aly_axi_watch_refused(0);
      if (i_write_refused) aly_axi_watch_refused(1);
    end
  end

endmodule

// accesses refused in quarantine, by the manager or by the store unit before its release, which
// never reach the bus, so the harness times their faults from here
bind aly_axi aly_axi_watch u_axi_watch (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_read_refused (i_ar_valid && o_ar_ready && quarantine_r),
    .i_write_refused(i_aw_valid && o_aw_ready && quarantine_r)
);

bind aly_stu aly_axi_watch u_axi_watch (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_read_refused (1'b0),
    .i_write_refused(axi_refuse)
);
