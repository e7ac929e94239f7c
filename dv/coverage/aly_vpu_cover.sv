// test plan cover points seen at the top-level ports
module aly_vpu_cover #(
    parameter int unsigned APB_ADDR_W = 12,
    parameter int unsigned APB_DATA_W = 32
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_apb_psel,
    input logic                  i_apb_penable,
    input logic                  i_apb_pwrite,
    input logic [APB_ADDR_W-1:0] i_apb_paddr,
    input logic                  o_apb_pready,
    input logic [APB_DATA_W-1:0] o_apb_prdata,
    input logic                  i_maxi_bvalid,
    input logic                  o_maxi_bready,
    input logic [           1:0] i_maxi_bresp,
    input logic                  i_maxi_rvalid,
    input logic                  o_maxi_rready,
    input logic [           1:0] i_maxi_rresp,
    input logic                  i_cp_issue_valid,
    input logic                  o_cp_issue_ready,
    input logic                  i_cp_commit_valid,
    input logic                  i_cp_commit_kill,
    input logic                  o_cp_result_valid,
    input logic                  o_cp_result_exc,
    input logic                  i_cp_result_ready,
    input logic                  i_saxi_awvalid,
    input logic                  i_saxi_arvalid
);

  localparam logic [APB_ADDR_W-1:0] FLOG_INFO = 'h020;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // fault log read back with a valid entry
  logic       flog_read;
  logic [3:0] flog_cause;
  logic [3:0] flog_source;

  assign flog_read = i_apb_psel && i_apb_penable && o_apb_pready && !i_apb_pwrite &&
      i_apb_paddr == FLOG_INFO && o_apb_prdata[0];
  assign flog_cause = o_apb_prdata[7:4];
  assign flog_source = o_apb_prdata[11:8];

  // causes 2, 4 and 6 each have one source
  cover_flog_c2_illegal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) flog_read && flog_cause == 2 && flog_source == 1);
  cover_flog_c4_misaligned :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) flog_read && flog_cause == 4 && flog_source == 2);
  cover_flog_c6_misaligned :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) flog_read && flog_cause == 6 && flog_source == 2);

  // load access faults by source
  cover_flog_c5_pmp :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) flog_read && flog_cause == 5 && flog_source == 3);
  cover_flog_c5_range :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) flog_read && flog_cause == 5 && flog_source == 4);
  cover_flog_c5_ecc :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) flog_read && flog_cause == 5 && flog_source == 5);
  cover_flog_c5_slverr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) flog_read && flog_cause == 5 && flog_source == 6);
  cover_flog_c5_decerr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) flog_read && flog_cause == 5 && flog_source == 7);
  cover_flog_c5_timeout :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) flog_read && flog_cause == 5 && flog_source == 8);
  cover_flog_c5_watchdog :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) flog_read && flog_cause == 5 && flog_source == 9);
  cover_flog_c5_quarantine :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) flog_read && flog_cause == 5 && flog_source == 10);

  // store access faults by source
  cover_flog_c7_pmp :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) flog_read && flog_cause == 7 && flog_source == 3);
  cover_flog_c7_range :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) flog_read && flog_cause == 7 && flog_source == 4);
  cover_flog_c7_ecc :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) flog_read && flog_cause == 7 && flog_source == 5);
  cover_flog_c7_slverr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) flog_read && flog_cause == 7 && flog_source == 6);
  cover_flog_c7_decerr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) flog_read && flog_cause == 7 && flog_source == 7);
  cover_flog_c7_timeout :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) flog_read && flog_cause == 7 && flog_source == 8);
  cover_flog_c7_watchdog :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) flog_read && flog_cause == 7 && flog_source == 9);
  cover_flog_c7_quarantine :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) flog_read && flog_cause == 7 && flog_source == 10);

  // error responses of the AXI manager port
  cover_axi_b_slverr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_maxi_bvalid && o_maxi_bready && i_maxi_bresp == RESP_SLVERR);
  cover_axi_b_decerr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_maxi_bvalid && o_maxi_bready && i_maxi_bresp == RESP_DECERR);
  cover_axi_r_slverr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_maxi_rvalid && o_maxi_rready && i_maxi_rresp == RESP_SLVERR);
  cover_axi_r_decerr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_maxi_rvalid && o_maxi_rready && i_maxi_rresp == RESP_DECERR);

  // coprocessor port requests that meet
  cover_cp_kill_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cp_commit_valid && i_cp_commit_kill && !o_cp_issue_ready);
  cover_cp_commit_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cp_commit_valid && !i_cp_commit_kill && !o_cp_issue_ready);
  cover_cp_issue_kill :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cp_issue_valid && o_cp_issue_ready && i_cp_commit_valid && i_cp_commit_kill);
  cover_cp_trap_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cp_result_valid && o_cp_result_exc && !i_cp_result_ready && $past(o_cp_result_valid && !i_cp_result_ready));

  // transfers offered in the first cycle after reset
  cover_reset_first_issue :
  cover property (@(posedge i_clk) !$past(i_rst_n) && i_rst_n && i_cp_issue_valid);
  cover_reset_first_apb :
  cover property (@(posedge i_clk) !$past(i_rst_n) && i_rst_n && i_apb_psel);
  cover_reset_first_sub :
  cover property (@(posedge i_clk) !$past(i_rst_n) && i_rst_n && (i_saxi_awvalid || i_saxi_arvalid));
endmodule
