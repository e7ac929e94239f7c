module aly_lsu_report
  import aly_pkg::*;
  import aly_agu_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // queue head
    input logic       i_head_complete,
    // the head's queue bookkeeping is not reported
    /* verilator lint_off UNUSEDSIGNAL */
    input lsu_iq_t    i_head,
    // the field only orders faults inside one segment
    input mem_fault_t i_head_fault,
    /* verilator lint_on UNUSEDSIGNAL */

    // loads checked at their last read
    input logic             i_check_valid,
    input logic [TAG_W-1:0] i_check_tag,

    // TCM read responses
    input tcm_rsp_t [TCM_BANKS-1:0] i_tcm_rsp,

    // completion and events
    output done_t              o_done,
    output logic               o_checked_valid,
    output logic  [TAG_W-1:0]  o_checked_tag,
    output mem_event_t         o_event
);

  logic   fault_real;
  logic   wdog;
  logic   wdog_event;
  logic   ecc_corrected;
  logic   ecc_uncorrected;
  cause_e cause;

  // an aborted fault-only-first load faults, it does not trim
  assign fault_real = i_head_fault.valid &&
      !(i_head.fof && i_head_fault.elem != '0 && !i_head.aborted);
  assign wdog = i_head.aborted &&
      (i_head_fault.src == FSRC_WATCHDOG || i_head_fault.src == FSRC_TIMEOUT);
  assign cause = wdog ? (i_head.store ? CAUSE_STORE_ACCESS : CAUSE_LOAD_ACCESS) :
      i_head_fault.cause;

  // An abort is counted and flagged only when it is what the instruction reports. A fault found
  // at or below the abort's element, before the abort or in its drain, reports itself instead.
  assign wdog_event = i_head.aborted && (wdog || !fault_real);

  always_comb begin
    ecc_corrected   = 1'b0;
    ecc_uncorrected = 1'b0;
    for (int unsigned b = 0; b < TCM_BANKS; b++) begin
      ecc_corrected   = ecc_corrected || (i_tcm_rsp[b].valid && i_tcm_rsp[b].corrected);
      ecc_uncorrected = ecc_uncorrected || (i_tcm_rsp[b].valid && i_tcm_rsp[b].err);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_done          <= '0;
      o_checked_valid <= 1'b0;
      o_checked_tag   <= '0;
      o_event         <= '0;
    end else begin
      o_done                  <= '0;
      o_event                 <= '0;
      o_checked_valid         <= i_check_valid && !i_flush;
      o_checked_tag           <= i_check_tag;
      o_event.ecc_corrected   <= ecc_corrected;
      o_event.ecc_uncorrected <= ecc_uncorrected;
      if (i_head_complete && !i_flush) begin
        o_done.valid     <= 1'b1;
        o_done.tag       <= i_head.tag;
        o_done.axi       <= i_head.axi;
        o_done.fault     <= fault_real;
        o_done.trim      <= i_head_fault.valid && !fault_real;
        o_done.elem      <= i_head_fault.elem;
        o_done.tval      <= wdog ? '0 : i_head_fault.tval;
        o_done.written   <= fault_real ? i_head.unsure : '0;
        o_done.cause     <= fault_real ? cause : CAUSE_NONE;
        o_done.src       <= !fault_real ? FSRC_NONE : wdog ? FSRC_WATCHDOG : i_head_fault.src;
        if (!fault_real && !i_head.checked) begin
          o_checked_valid <= 1'b1;
          o_checked_tag   <= i_head.tag;
        end
        o_event.watchdog <= wdog_event;
        if (fault_real) begin
          o_event.fault  <= 1'b1;
          o_event.src    <= wdog ? FSRC_WATCHDOG : i_head_fault.src;
          o_event.slverr <= {1'b0, i_head_fault.src == FSRC_SLVERR};
          o_event.decerr <= {1'b0, i_head_fault.src == FSRC_DECERR};
        end
      end
    end
  end

  one_report_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_check_valid |-> !(i_head_complete && !i_head.checked));
  checked_no_fault_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_head_complete && i_head.checked |-> !fault_real);
  early_not_done_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_check_valid && i_head_complete |-> i_head.checked);
  abort_event_reported_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_event.watchdog |-> o_done.valid && (!o_done.fault || o_done.src == FSRC_WATCHDOG));
  fault_has_cause_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done.valid && o_done.fault |-> o_done.cause != CAUSE_NONE);

endmodule
