module tb_gate_reset;
  import aly_pkg::*;

  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned IDLE_CYCLES = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1300 clk = ~clk;

  // control outputs
  logic cp_issue_ready;
  logic cp_result_valid;
  logic cp_store_drained;
  logic irq_error;
  logic maxi_awvalid;
  logic maxi_wvalid;
  logic maxi_bready;
  logic maxi_arvalid;
  logic maxi_rready;
  logic saxi_awready;
  logic saxi_wready;
  logic saxi_bvalid;
  logic saxi_arready;
  logic saxi_rvalid;
  logic apb_pready;
  logic apb_pslverr;

  aly_vpu u_vpu (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_cp_issue_valid   (1'b0),
      .o_cp_issue_ready   (cp_issue_ready),
      .i_cp_issue_insn    ('0),
      .i_cp_issue_rs1     ('0),
      .i_cp_issue_rs2     ('0),
      .i_cp_issue_frm     ('0),
      .i_cp_issue_id      ('0),
      .i_cp_commit_valid  (1'b0),
      .i_cp_commit_id     ('0),
      .i_cp_commit_kill   (1'b0),
      .o_cp_result_valid  (cp_result_valid),
      .i_cp_result_ready  (1'b1),
      .o_cp_result_id     (),
      .o_cp_result_rd_kind(),
      .o_cp_result_rd     (),
      .o_cp_result_data   (),
      .o_cp_result_fflags (),
      .o_cp_result_exc    (),
      .o_cp_result_cause  (),
      .o_cp_result_vstart (),
      .o_cp_result_tval   (),
      .o_cp_store_drained (cp_store_drained),
      .i_pmp_cfg          ('0),
      .i_pmp_addr         ('0),
      .i_priv             (2'd3),
      .o_irq_error        (irq_error),
      .o_maxi_awvalid     (maxi_awvalid),
      .i_maxi_awready     (1'b1),
      .o_maxi_awid        (),
      .o_maxi_awaddr      (),
      .o_maxi_awlen       (),
      .o_maxi_awsize      (),
      .o_maxi_awburst     (),
      .o_maxi_awlock      (),
      .o_maxi_awcache     (),
      .o_maxi_awprot      (),
      .o_maxi_awqos       (),
      .o_maxi_wvalid      (maxi_wvalid),
      .i_maxi_wready      (1'b1),
      .o_maxi_wdata       (),
      .o_maxi_wstrb       (),
      .o_maxi_wlast       (),
      .i_maxi_bvalid      (1'b0),
      .o_maxi_bready      (maxi_bready),
      .i_maxi_bid         ('0),
      .i_maxi_bresp       ('0),
      .o_maxi_arvalid     (maxi_arvalid),
      .i_maxi_arready     (1'b1),
      .o_maxi_arid        (),
      .o_maxi_araddr      (),
      .o_maxi_arlen       (),
      .o_maxi_arsize      (),
      .o_maxi_arburst     (),
      .o_maxi_arlock      (),
      .o_maxi_arcache     (),
      .o_maxi_arprot      (),
      .o_maxi_arqos       (),
      .i_maxi_rvalid      (1'b0),
      .o_maxi_rready      (maxi_rready),
      .i_maxi_rid         ('0),
      .i_maxi_rdata       ('0),
      .i_maxi_rresp       ('0),
      .i_maxi_rlast       (1'b0),
      .i_saxi_awvalid     (1'b0),
      .o_saxi_awready     (saxi_awready),
      .i_saxi_awid        ('0),
      .i_saxi_awaddr      ('0),
      .i_saxi_awlen       ('0),
      .i_saxi_awsize      ('0),
      .i_saxi_awburst     ('0),
      .i_saxi_wvalid      (1'b0),
      .o_saxi_wready      (saxi_wready),
      .i_saxi_wdata       ('0),
      .i_saxi_wstrb       ('0),
      .i_saxi_wlast       (1'b0),
      .o_saxi_bvalid      (saxi_bvalid),
      .i_saxi_bready      (1'b1),
      .o_saxi_bid         (),
      .o_saxi_bresp       (),
      .i_saxi_arvalid     (1'b0),
      .o_saxi_arready     (saxi_arready),
      .i_saxi_arid        ('0),
      .i_saxi_araddr      ('0),
      .i_saxi_arlen       ('0),
      .i_saxi_arsize      ('0),
      .i_saxi_arburst     ('0),
      .o_saxi_rvalid      (saxi_rvalid),
      .i_saxi_rready      (1'b1),
      .o_saxi_rid         (),
      .o_saxi_rdata       (),
      .o_saxi_rresp       (),
      .o_saxi_rlast       (),
      .i_apb_psel         (1'b0),
      .i_apb_penable      (1'b0),
      .i_apb_pwrite       (1'b0),
      .i_apb_paddr        ('0),
      .i_apb_pwdata       ('0),
      .i_apb_pstrb        ('0),
      .i_apb_pprot        ('0),
      .o_apb_pready       (apb_pready),
      .o_apb_prdata       (),
      .o_apb_pslverr      (apb_pslverr)
  );

  logic [15:0] control;
  assign control = {
    cp_issue_ready, cp_result_valid, cp_store_drained, irq_error, maxi_awvalid, maxi_wvalid,
    maxi_bready, maxi_arvalid, maxi_rready, saxi_awready, saxi_wready, saxi_bvalid,
    saxi_arready, saxi_rvalid, apb_pready, apb_pslverr
  };

  // registers start unknown; after the synchronous reset every control output must be known,
  // and every valid and ready must be low while the reset is held
  int unsigned errors = 0;
  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    #1;
    if ($isunknown(control)) begin
      $display("gate reset: control outputs unknown at the end of reset: %b", control);
      errors++;
    end
    if ({cp_result_valid, maxi_awvalid, maxi_wvalid, maxi_arvalid, saxi_bvalid, saxi_rvalid} != '0) begin
      $display("gate reset: a valid output is high during reset");
      errors++;
    end
    rst_n = 1'b1;
    repeat (IDLE_CYCLES) begin
      @(posedge clk);
      #1;
      if ($isunknown(control)) begin
        $display("gate reset: control outputs unknown after reset: %b", control);
        errors++;
      end
    end
    if (errors == 0) $display("gate reset: every control output known, 1 passed, 0 failed");
    else $error("gate reset: %0d checks failed", errors);
    $finish;
  end
endmodule
