module aly_dispatch
  import aly_pkg::*;
  import aly_decode_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // issue from the core
    input  logic               i_issue_valid,
    output logic               o_issue_ready,
    input  logic [       31:0] i_issue_insn,
    input  logic [       63:0] i_issue_rs1,
    input  logic [       63:0] i_issue_rs2,
    input  logic [        2:0] i_issue_frm,
    input  logic [CP_ID_W-1:0] i_issue_id,

    // commit from the core
    input logic               i_commit_valid,
    input logic [CP_ID_W-1:0] i_commit_id,
    input logic               i_commit_kill,

    // decoded instruction to the window
    output logic  o_insn_valid,
    output insn_t o_insn,
    input  logic  i_insn_ready,

    // architectural state from the window
    input logic              i_retire_valid,
    input logic              i_retire_set_vl,
    input vtype_t            i_retire_vtype,
    input logic   [VL_W-1:0] i_retire_vl,
    input logic   [VL_W-1:0] i_retire_vstart,
    input logic              i_retire_vxsat,
    input logic              i_flush,
    input logic              i_window_empty,

    output logic o_ibuf_store,
    output logic o_busy,

    // free-running cycle count, the time base of the latency registers
    output logic [STAMP_W-1:0] o_stamp
);

  localparam int unsigned INFLIGHT_W = $clog2(WINDOW + 2);
  localparam int unsigned VSTART_BITS = $clog2(VLMAX_MAX);

  // instruction buffer
  logic               head_valid;
  logic               head_pop;
  logic [       31:0] head_insn;
  logic [       63:0] head_rs1;
  logic [       63:0] head_rs2;
  logic [        2:0] head_frm;
  logic [CP_ID_W-1:0] head_id;
  logic [STAMP_W-1:0] head_stamp;
  logic               ibuf_store;
  logic               ibuf_empty;
  logic [STAMP_W-1:0] stamp_r;

  // cycle count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) stamp_r <= '0;
    else stamp_r <= stamp_r + STAMP_W'(1'b1);
  end

  assign o_stamp = stamp_r;

  aly_ibuf u_ibuf (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_issue_valid (i_issue_valid),
      .o_issue_ready (o_issue_ready),
      .i_issue_insn  (i_issue_insn),
      .i_issue_rs1   (i_issue_rs1),
      .i_issue_rs2   (i_issue_rs2),
      .i_issue_frm   (i_issue_frm),
      .i_issue_id    (i_issue_id),
      .i_commit_valid(i_commit_valid),
      .i_commit_id   (i_commit_id),
      .i_commit_kill (i_commit_kill),
      .o_head_valid  (head_valid),
      .i_head_pop    (head_pop),
      .o_head_insn   (head_insn),
      .o_head_rs1    (head_rs1),
      .o_head_rs2    (head_rs2),
      .o_head_frm    (head_frm),
      .o_head_id     (head_id),
      .i_issue_stamp (stamp_r),
      .o_head_stamp  (head_stamp),
      .i_flush       (i_flush),
      .o_store       (ibuf_store),
      .o_empty       (ibuf_empty)
  );

  // speculative and architectural vector state
  vtype_t                  spec_vtype_r;
  logic      [   VL_W-1:0] spec_vl_r;
  logic      [   VL_W-1:0] spec_vstart_r;
  logic      [        1:0] spec_vxrm_r;
  vtype_t                  spec_vtype_nxt;
  logic      [   VL_W-1:0] spec_vl_nxt;
  logic      [   VL_W-1:0] spec_vstart_nxt;
  logic      [        1:0] spec_vxrm_nxt;
  vtype_t                  arch_vtype_r;
  logic      [   VL_W-1:0] arch_vl_r;
  logic      [   VL_W-1:0] arch_vstart_r;
  logic      [        1:0] arch_vxrm_r;
  logic                    arch_vxsat_r;
  vtype_t                  arch_vtype_nxt;
  logic      [   VL_W-1:0] arch_vl_nxt;
  logic      [   VL_W-1:0] arch_vstart_nxt;
  logic      [        1:0] arch_vxrm_nxt;
  logic                    arch_vxsat_nxt;

  // decode stage
  logic                    dec_valid_r;
  logic      [       31:0] dec_bits_r;
  opv_desc_t               dec_desc_r;
  mem_desc_t               dec_mem_desc_r;
  logic      [       63:0] dec_rs1_r;
  logic      [       63:0] dec_rs2_r;
  logic      [        2:0] dec_frm_r;
  logic      [CP_ID_W-1:0] dec_id_r;
  logic      [STAMP_W-1:0] dec_stamp_r;
  insn_t                   dec_insn;
  logic                    dec_vset;
  logic                    dec_fof;
  logic                    dec_csr;
  logic                    dec_csr_write;
  logic      [       63:0] dec_csr_operand;
  logic                    dec_advance;

  aly_decode u_decode (
      .i_bits       (dec_bits_r),
      .i_desc       (dec_desc_r),
      .i_mem_desc   (dec_mem_desc_r),
      .i_rs1        (dec_rs1_r),
      .i_rs2        (dec_rs2_r),
      .i_frm        (dec_frm_r),
      .i_id         (dec_id_r),
      .i_vtype      (spec_vtype_r),
      .i_vl         (spec_vl_r),
      .i_vstart     (spec_vstart_r),
      .i_vxrm       (spec_vxrm_r),
      .o_insn       (dec_insn),
      .o_vset       (dec_vset),
      .o_fof        (dec_fof),
      .o_csr        (dec_csr),
      .o_csr_write  (dec_csr_write),
      .o_csr_operand(dec_csr_operand)
  );

  // dispatch control
  logic                    out_valid_r;
  insn_t                   out_insn_r;
  insn_t                   out_insn_nxt;
  logic                    out_free;
  logic                    stop_illegal_r;
  logic                    stop_fof_r;
  logic                    csr_retire_r;
  logic                    csr_write_r;
  logic  [           11:0] csr_addr_r;
  logic  [VSTART_BITS-1:0] csr_value_r;
  logic  [ INFLIGHT_W-1:0] inflight_r;
  logic  [ INFLIGHT_W-1:0] inflight_nxt;
  logic                    csr_blocked;
  logic                    fof_done;

  assign out_free = !out_valid_r || i_insn_ready;

  // a CSR access runs alone, so it reads the architectural copy directly
  assign csr_blocked = dec_csr && !(i_window_empty && (inflight_r == '0));

  assign dec_advance = dec_valid_r && out_free && !stop_illegal_r && !stop_fof_r &&
      !csr_blocked && !i_flush;
  assign head_pop = head_valid && (!dec_valid_r || dec_advance) && !i_flush;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) dec_valid_r <= 1'b0;
    else if (i_flush) dec_valid_r <= 1'b0;
    else if (head_pop) dec_valid_r <= 1'b1;
    else if (dec_advance) dec_valid_r <= 1'b0;
  end

  // the encoding table and the memory fields need only the instruction bits, so they run a stage
  // early
  opv_desc_t head_desc;

  aly_decode_opv u_opv (
      .i_insn(head_insn),
      .o_desc(head_desc)
  );

  always_ff @(posedge i_clk) begin
    if (head_pop) begin
      dec_desc_r <= head_desc;
      dec_mem_desc_r <= mem_desc(
          head_insn[6:0], head_insn[14:12], head_insn[27:26], head_insn[24:20], head_insn[31:29]
      );
      dec_bits_r <= head_insn;
      dec_rs1_r <= head_rs1;
      dec_rs2_r <= head_rs2;
      dec_frm_r <= head_frm;
      dec_id_r <= head_id;
      dec_stamp_r <= head_stamp;
    end
  end

  // CSR read and write
  logic [63:0] csr_old;
  // only the writable bits of the new value are kept
  /* verilator lint_off UNUSEDSIGNAL */
  logic [63:0] csr_new;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    case (dec_insn.csr)
      CSR_VSTART: csr_old = {{(64 - VL_W) {1'b0}}, arch_vstart_r};
      CSR_VXSAT: csr_old = {63'd0, arch_vxsat_r};
      CSR_VXRM: csr_old = {62'd0, arch_vxrm_r};
      CSR_VCSR: csr_old = {61'd0, arch_vxrm_r, arch_vxsat_r};
      CSR_VL: csr_old = {{(64 - VL_W) {1'b0}}, arch_vl_r};
      CSR_VTYPE:
      csr_old = {
        arch_vtype_r.vill,
        55'd0,
        arch_vtype_r.vma,
        arch_vtype_r.vta,
        1'b0,
        arch_vtype_r.sew,
        arch_vtype_r.lmul
      };
      CSR_VLENB: csr_old = 64'(VLEN / 8);
      default: csr_old = '0;
    endcase
  end

  always_comb begin
    case (dec_insn.func)
      8'(CSR_RW): csr_new = dec_csr_operand;
      8'(CSR_RS): csr_new = csr_old | dec_csr_operand;
      default: csr_new = csr_old & ~dec_csr_operand;
    endcase
  end

  always_comb begin
    out_insn_nxt = dec_insn;
    out_insn_nxt.stamp = dec_stamp_r;
    if (dec_csr) out_insn_nxt.rs1 = csr_old;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) out_valid_r <= 1'b0;
    else if (i_flush) out_valid_r <= 1'b0;
    else if (dec_advance) out_valid_r <= 1'b1;
    else if (i_insn_ready) out_valid_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (dec_advance) out_insn_r <= out_insn_nxt;
  end

  assign o_insn_valid = out_valid_r;
  assign o_insn = out_insn_r;

  // instructions dispatched and not yet retired
  always_comb begin
    inflight_nxt = inflight_r;
    if (dec_advance) inflight_nxt = inflight_nxt + INFLIGHT_W'(1'b1);
    if (i_retire_valid) inflight_nxt = inflight_nxt - INFLIGHT_W'(1'b1);
    if (i_flush) inflight_nxt = '0;
  end

  // the fault-only-first load is the youngest while dispatch waits for it
  assign fof_done = stop_fof_r && i_retire_valid && (inflight_r == INFLIGHT_W'(1'b1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inflight_r     <= '0;
      stop_illegal_r <= 1'b0;
      stop_fof_r     <= 1'b0;
      csr_retire_r   <= 1'b0;
      csr_write_r    <= 1'b0;
    end else begin
      inflight_r <= inflight_nxt;
      if (i_flush) begin
        stop_illegal_r <= 1'b0;
        stop_fof_r     <= 1'b0;
        csr_retire_r   <= 1'b0;
        csr_write_r    <= 1'b0;
      end else begin
        if (dec_advance && dec_insn.illegal) stop_illegal_r <= 1'b1;
        if (dec_advance && dec_fof) stop_fof_r <= 1'b1;
        else if (fof_done) stop_fof_r <= 1'b0;
        if (dec_advance && dec_csr) begin
          csr_retire_r <= 1'b1;
          csr_write_r  <= dec_csr_write;
        end else if (i_retire_valid) begin
          csr_retire_r <= 1'b0;
          csr_write_r  <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (dec_advance && dec_csr) begin
      csr_addr_r  <= dec_insn.csr;
      csr_value_r <= csr_new[VSTART_BITS-1:0];
    end
  end

  // architectural copy
  always_comb begin
    arch_vtype_nxt  = arch_vtype_r;
    arch_vl_nxt     = arch_vl_r;
    arch_vstart_nxt = arch_vstart_r;
    arch_vxrm_nxt   = arch_vxrm_r;
    arch_vxsat_nxt  = arch_vxsat_r;

    if (i_retire_valid) begin
      if (!csr_retire_r) arch_vstart_nxt = i_retire_vstart;
      if (i_retire_set_vl) begin
        arch_vtype_nxt = i_retire_vtype;
        arch_vl_nxt    = i_retire_vl;
      end
      arch_vxsat_nxt = arch_vxsat_r || i_retire_vxsat;
    end

    // a CSR write lands at its own retire, because a fault flush may still remove it
    if (i_retire_valid && csr_write_r) begin
      case (csr_addr_r)
        CSR_VSTART: arch_vstart_nxt = VL_W'(csr_value_r);
        CSR_VXSAT: arch_vxsat_nxt = csr_value_r[0];
        CSR_VXRM: arch_vxrm_nxt = csr_value_r[1:0];
        CSR_VCSR: begin
          arch_vxrm_nxt  = csr_value_r[2:1];
          arch_vxsat_nxt = csr_value_r[0];
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arch_vtype_r  <= VTYPE_RESET;
      arch_vl_r     <= '0;
      arch_vstart_r <= '0;
      arch_vxrm_r   <= VXRM_RNU;
      arch_vxsat_r  <= 1'b0;
    end else begin
      arch_vtype_r  <= arch_vtype_nxt;
      arch_vl_r     <= arch_vl_nxt;
      arch_vstart_r <= arch_vstart_nxt;
      arch_vxrm_r   <= arch_vxrm_nxt;
      arch_vxsat_r  <= arch_vxsat_nxt;
    end
  end

  // speculative copy
  always_comb begin
    spec_vtype_nxt  = spec_vtype_r;
    spec_vl_nxt     = spec_vl_r;
    spec_vstart_nxt = spec_vstart_r;
    spec_vxrm_nxt   = spec_vxrm_r;

    // a CSR access leaves vstart as it was or as it wrote it
    if (dec_advance) begin
      if (dec_csr) begin
        if (dec_csr_write && (dec_insn.csr == CSR_VSTART))
          spec_vstart_nxt = VL_W'(csr_new[VSTART_BITS-1:0]);
        if (dec_csr_write && (dec_insn.csr == CSR_VXRM)) spec_vxrm_nxt = csr_new[1:0];
        if (dec_csr_write && (dec_insn.csr == CSR_VCSR)) spec_vxrm_nxt = csr_new[2:1];
      end else begin
        spec_vstart_nxt = '0;
      end
      if (dec_vset) begin
        spec_vtype_nxt = dec_insn.new_vtype;
        spec_vl_nxt    = dec_insn.new_vl;
      end
    end

    if (fof_done) spec_vl_nxt = arch_vl_nxt;

    if (i_flush) begin
      spec_vtype_nxt  = arch_vtype_nxt;
      spec_vl_nxt     = arch_vl_nxt;
      spec_vstart_nxt = arch_vstart_nxt;
      spec_vxrm_nxt   = arch_vxrm_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spec_vtype_r  <= VTYPE_RESET;
      spec_vl_r     <= '0;
      spec_vstart_r <= '0;
      spec_vxrm_r   <= VXRM_RNU;
    end else begin
      spec_vtype_r  <= spec_vtype_nxt;
      spec_vl_r     <= spec_vl_nxt;
      spec_vstart_r <= spec_vstart_nxt;
      spec_vxrm_r   <= spec_vxrm_nxt;
    end
  end

  assign o_ibuf_store = ibuf_store || (dec_valid_r && (dec_bits_r[6:0] == OPC_STORE_FP)) ||
      (out_valid_r && (out_insn_r.bits[6:0] == OPC_STORE_FP));
  assign o_busy = !ibuf_empty || dec_valid_r || out_valid_r;

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   dec_advance |-> !stop_illegal_r && !stop_fof_r)
  else $error("dispatch while stopped");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({stop_illegal_r, stop_fof_r}))
  else $error("two dispatch stops at once");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   out_valid_r && !i_insn_ready && !i_flush |=> out_valid_r && $stable(
      out_insn_r
  ))
  else $error("dispatched instruction changed while held");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_retire_valid |-> inflight_r != '0)
  else $error("retire with nothing dispatched");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inflight_r <= INFLIGHT_W'(WINDOW + 1))
  else $error("more instructions in flight than the window holds");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   dec_advance && dec_csr |-> i_window_empty && !out_valid_r)
  else $error("CSR access with instructions in flight");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   dec_advance && !dec_insn.illegal |-> dec_insn.unit != U_NONE)
  else $error("legal instruction without a unit");

endmodule
