module aly_agu_check
  import aly_pkg::*;
  import aly_agu_pkg::*;
#(
    parameter logic [PA_WIDTH-1:0] TCM_BASE = 40'h00_1000_0000
) (
    input logic i_clk,
    input logic i_rst_n,

    // the checks read the addresses and kinds of the beat's slots
    /* verilator lint_off UNUSEDSIGNAL */
    input agu_beat_t i_beat,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic [PMP_REGIONS-1:0][           7:0] i_pmp_cfg,
    input logic [PMP_REGIONS-1:0][PMP_ADDR_W-1:0] i_pmp_addr,
    input logic [            1:0]                 i_priv,

    output agu_check_t o_check
);

  localparam int unsigned TCM_LSB = TCM_AW;

  // a segment word below EEW 64 is checked per 4-byte half, which no PMP boundary splits, so
  // every field is judged on its own range
  logic                                 split;
  logic [2*AGU_SLOTS-1:0][PA_WIDTH-1:0] pmp_lo;
  logic [2*AGU_SLOTS-1:0][PA_WIDTH-1:0] pmp_hi;
  logic [2*AGU_SLOTS-1:0]               pmp_pass;

  assign split = i_beat.seg_word && i_beat.eew != SEW64;

  always_comb begin
    for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
      logic [PA_WIDTH-1:0] lo;
      logic [PA_WIDTH-1:0] hi;
      lo            = i_beat.slot[k].addr[PA_WIDTH-1:0];
      hi            = i_beat.slot[k].addr_end[PA_WIDTH-1:0];
      pmp_lo[2*k]   = lo;
      pmp_hi[2*k]   = (split && !lo[2] && hi[2]) ? {hi[PA_WIDTH-1:3], 3'd3} : hi;
      pmp_lo[2*k+1] = (split && !lo[2] && hi[2]) ? {lo[PA_WIDTH-1:3], 3'd4} : lo;
      pmp_hi[2*k+1] = hi;
    end
  end

  aly_pmp #(
      .CHECKS(2 * AGU_SLOTS)
  ) u_pmp (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_pmp_cfg(i_pmp_cfg),
      .i_pmp_addr(i_pmp_addr),
      .i_priv(i_priv),
      .i_write(i_beat.store),
      .i_lo(pmp_lo),
      .i_hi(pmp_hi),
      .o_pass(pmp_pass)
  );

  always_comb begin
    logic stop;
    o_check = '0;
    stop = 1'b0;
    for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
      logic                    valid;
      logic                    range_ok;
      logic                    in_tcm;
      cause_e                  cause;
      fault_src_e              src;
      logic                    bad;
      logic                    bad_upper;
      logic                    keep_lower;
      logic       [63:TCM_LSB] addr;
      logic       [63:TCM_LSB] addr_end;
      addr = i_beat.slot[k].addr[63:TCM_LSB];
      addr_end = i_beat.slot[k].addr_end[63:TCM_LSB];
      valid = i_beat.slot[k].valid;
      range_ok = addr[63:PA_WIDTH] == '0 && addr_end[63:PA_WIDTH] == '0;
      in_tcm   = addr[PA_WIDTH-1:TCM_LSB] == TCM_BASE[PA_WIDTH-1:TCM_LSB] &&
          addr_end[PA_WIDTH-1:TCM_LSB] == TCM_BASE[PA_WIDTH-1:TCM_LSB];
      bad = i_beat.slot[k].misaligned || !range_ok || !pmp_pass[2*k];
      bad_upper = !pmp_pass[2*k+1];
      keep_lower = split && !i_beat.slot[k].addr[2] && i_beat.slot[k].addr_end[2];
      cause = i_beat.store ? CAUSE_STORE_ACCESS : CAUSE_LOAD_ACCESS;
      src = FSRC_PMP;
      if (i_beat.slot[k].misaligned) begin
        cause = i_beat.store ? CAUSE_STORE_MISALIGN : CAUSE_LOAD_MISALIGN;
        src   = FSRC_MISALIGN;
      end else if (!range_ok) begin
        src = FSRC_RANGE;
      end
      if (valid && !stop) begin
        if (i_beat.unit) begin
          if (bad || bad_upper) o_check.replay = 1'b1;
          o_check.go_tcm[k] = in_tcm;
          o_check.go_axi[k] = !in_tcm;
        end else if (bad || bad_upper) begin
          stop               = 1'b1;
          o_check.fault      = 1'b1;
          o_check.fault_slot = 2'(k);
          o_check.cause      = cause;
          o_check.src        = src;
          o_check.field      = i_beat.slot[k].field;
          o_check.tval       = i_beat.slot[k].addr;
          // the fields below the failing half are still written
          if (!bad && keep_lower) begin
            o_check.trim      = 1'b1;
            o_check.field     = i_beat.slot[k].field_hi;
            o_check.tval      = {i_beat.slot[k].addr[63:3], 3'd4};
            o_check.go_tcm[k] = in_tcm;
            o_check.go_axi[k] = !in_tcm;
          end
        end else begin
          o_check.go_tcm[k] = in_tcm;
          o_check.go_axi[k] = !in_tcm;
        end
      end
    end
  end

  fault_or_replay_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_check.fault && o_check.replay));
  trim_keeps_slot_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_check.trim |-> o_check.fault && (o_check.go_tcm[o_check.fault_slot] ||
      o_check.go_axi[o_check.fault_slot]));
  one_route_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_check.go_tcm & o_check.go_axi) == '0);

endmodule
