module aly_window_skip
  import aly_pkg::*;
  import aly_window_pkg::*;
(
    input  sew_e              i_wsew,
    input  logic [  VLEN-1:0] i_below,
    input  logic [  VL_W-1:0] i_vstart,
    input  logic              i_vm,
    input  logic [  VLEN-1:0] i_v0,
    output logic [CHUNKS-1:0] o_chunks
);

  localparam int unsigned GROUPS4 = VLEN / 4;

  logic [   VLEN-1:0] active;
  logic [GROUPS4-1:0] any4;

  // active elements of the body
  always_comb begin
    for (int unsigned e = 0; e < VLEN; e++) begin
      active[e] = (VL_W'(e) >= i_vstart) && i_below[e] && (i_vm || i_v0[e]);
    end
    for (int unsigned g = 0; g < GROUPS4; g++) begin
      any4[g] = |active[4*g+:4];
    end
  end

  // a chunk holds 32, 16, 8 or 4 elements
  always_comb begin
    for (int unsigned k = 0; k < CHUNKS; k++) begin
      case (i_wsew)
        SEW8:    o_chunks[k] = |any4[8*k+:8];
        SEW16:   o_chunks[k] = |any4[4*k+:4];
        SEW32:   o_chunks[k] = |any4[2*k+:2];
        default: o_chunks[k] = any4[k];
      endcase
    end
  end

endmodule
