module aly_window_retire
  import aly_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // oldest entry as it retires
    input logic              i_retire,
    // only the fields that reach the result and the architectural state are read
    /* verilator lint_off UNUSEDSIGNAL */
    input insn_t             i_insn,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic              i_fault,
    input cause_e            i_cause,
    input logic   [VL_W-1:0] i_elem,
    input logic   [    63:0] i_tval,
    input fault_src_e        i_src,
    input logic   [  VL_W:0] i_written,
    input logic   [    63:0] i_data,
    input logic   [     4:0] i_fflags,
    input logic              i_trim,
    input logic              i_vxsat,
    input logic              i_mem,
    input logic              i_store,
    input logic              i_axi,

    // architectural state update
    output logic              o_retire_valid,
    output logic              o_retire_set_vl,
    output vtype_t            o_retire_vtype,
    output logic   [VL_W-1:0] o_retire_vl,
    output logic   [VL_W-1:0] o_retire_vstart,
    output logic              o_retire_vxsat,

    // result channel
    output logic                   o_result_valid,
    input  logic                   i_result_ready,
    output logic     [CP_ID_W-1:0] o_result_id,
    output rd_kind_e               o_result_rd_kind,
    output logic     [        4:0] o_result_rd,
    output logic     [       63:0] o_result_data,
    output logic     [        4:0] o_result_fflags,
    output logic                   o_result_exc,
    output cause_e                 o_result_cause,
    output logic     [   VL_W-1:0] o_result_vstart,
    output logic     [       63:0] o_result_tval,
    output fault_src_e             o_result_src,
    output logic     [     VL_W:0] o_result_written,

    // issue-to-result cycles of an indexed access wholly in TCM
    input  logic [STAMP_W-1:0] i_stamp,
    output logic               o_idx_valid,
    output logic               o_idx_store,
    output logic [       15:0] o_idx_latency
);

  logic                   res_valid_r;
  logic     [CP_ID_W-1:0] res_id_r;
  rd_kind_e               res_rd_kind_r;
  logic     [        4:0] res_rd_r;
  logic     [       63:0] res_data_r;
  logic     [        4:0] res_fflags_r;
  logic                   res_exc_r;
  cause_e                 res_cause_r;
  logic     [   VL_W-1:0] res_vstart_r;
  logic     [       63:0] res_tval_r;
  fault_src_e             res_src_r;
  logic     [     VL_W:0] res_written_r;
  logic                   ret_valid_r;
  logic                   ret_set_vl_r;
  vtype_t                 ret_vtype_r;
  logic     [   VL_W-1:0] ret_vl_r;
  logic     [   VL_W-1:0] ret_vstart_r;
  logic                   ret_vxsat_r;
  logic                   idx_valid_r;
  logic                   idx_store_r;
  logic     [STAMP_W-1:0] idx_latency_r;
  logic                   vset;
  logic                   indexed;

  assign vset = (i_insn.unit == U_CSR) && !i_insn.illegal &&
      ((i_insn.func == 8'(CSR_VSETVLI)) || (i_insn.func == 8'(CSR_VSETIVLI)) ||
       (i_insn.func == 8'(CSR_VSETVL)));
  assign indexed = (i_insn.mem_mode == MM_IDX_UNORD) || (i_insn.mem_mode == MM_IDX_ORD);

  // result message and architectural update
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_valid_r <= 1'b0;
      ret_valid_r <= 1'b0;
      idx_valid_r <= 1'b0;
    end else begin
      ret_valid_r <= i_retire;
      if (i_retire) begin
        res_valid_r <= 1'b1;
      end else if (i_result_ready) begin
        res_valid_r <= 1'b0;
      end
      idx_valid_r <= i_retire && i_mem && indexed && !i_fault && !i_axi;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_retire) begin
      res_id_r <= i_insn.id;
      res_rd_kind_r <= i_insn.rd_kind;
      res_rd_r <= i_insn.rd;
      res_data_r <= i_data;
      res_fflags_r <= i_fflags;
      res_exc_r <= i_fault;
      res_cause_r <= i_fault ? i_cause : CAUSE_NONE;
      res_vstart_r <= i_fault ? i_elem : '0;
      res_tval_r <= i_fault ? i_tval : '0;
      res_src_r <= i_fault ? i_src : FSRC_NONE;
      res_written_r <= i_fault ? i_written : '0;
      ret_set_vl_r <= (vset || i_trim) && !i_fault;
      ret_vtype_r <= vset ? i_insn.new_vtype : i_insn.vtype;
      ret_vl_r <= vset ? i_insn.new_vl : (i_trim ? i_elem : i_insn.vl);
      ret_vstart_r <= i_fault ? i_elem : '0;
      ret_vxsat_r <= i_vxsat;

      // the result reaches the core in the cycle after retire, hence the one
      idx_store_r <= i_store;
      idx_latency_r <= i_stamp - i_insn.stamp + STAMP_W'(1'b1);
    end
  end

  assign o_idx_valid = idx_valid_r;
  assign o_idx_store = idx_store_r;
  assign o_idx_latency = idx_latency_r;

  assign o_result_valid = res_valid_r && i_rst_n;
  assign o_result_id = res_id_r;
  assign o_result_rd_kind = res_rd_kind_r;
  assign o_result_rd = res_rd_r;
  assign o_result_data = res_data_r;
  assign o_result_fflags = res_fflags_r;
  assign o_result_exc = res_exc_r;
  assign o_result_cause = res_cause_r;
  assign o_result_vstart = res_vstart_r;
  assign o_result_tval = res_tval_r;
  assign o_result_src = res_src_r;
  assign o_result_written = res_written_r;
  assign o_retire_valid = ret_valid_r && i_rst_n;
  assign o_retire_set_vl = ret_set_vl_r;
  assign o_retire_vtype = ret_vtype_r;
  assign o_retire_vl = ret_vl_r;
  assign o_retire_vstart = ret_vstart_r;
  assign o_retire_vxsat = ret_vxsat_r;

  // assertions
  logic result_held;

  assign result_held = res_valid_r && !i_result_ready;

`ifndef FORMAL
  a_result_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) result_held |=> res_valid_r && $stable(
      res_id_r
  ));
`else
  a_result_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      result_held
  ) || (res_valid_r && (res_id_r == $past(
      res_id_r
  ))));
`endif  a_retire_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_retire || !result_held);

endmodule
