module aly_window_skip
  import aly_pkg::*;
  import aly_window_pkg::*;
(
    input  logic [  OPI_W-1:0] i_chunk,
    input  sew_e               i_wsew,
    input  logic [   VL_W-1:0] i_evl,
    input  logic [   VL_W-1:0] i_vstart,
    input  logic               i_vm,
    input  logic [   VLEN-1:0] i_v0,
    output logic               o_more,
    output logic [CHUNK_W-1:0] o_next,
    output logic               o_any,
    output logic [CHUNK_W-1:0] o_first
);

  localparam int unsigned GROUPS4 = VLEN / 4;

  logic [   VLEN-1:0] active;
  logic [GROUPS4-1:0] any4;
  logic [ CHUNKS-1:0] chunk_active;
  logic [ CHUNKS-1:0] after;

  // active elements of the body
  always_comb begin
    for (int unsigned e = 0; e < VLEN; e++) begin
      active[e] = (VL_W'(e) >= i_vstart) && (VL_W'(e) < i_evl) && (i_vm || i_v0[e]);
    end
    for (int unsigned g = 0; g < GROUPS4; g++) begin
      any4[g] = |active[4*g+:4];
    end
  end

  // a chunk holds 32, 16, 8 or 4 elements
  always_comb begin
    for (int unsigned k = 0; k < CHUNKS; k++) begin
      case (i_wsew)
        SEW8:    chunk_active[k] = |any4[8*k+:8];
        SEW16:   chunk_active[k] = |any4[4*k+:4];
        SEW32:   chunk_active[k] = |any4[2*k+:2];
        default: chunk_active[k] = any4[k];
      endcase
      after[k] = chunk_active[k] && (OPI_W'(k) > i_chunk);
    end
  end

  // lowest active chunk above the current one, and of all
  always_comb begin
    o_next  = '0;
    o_first = '0;
    for (int k = CHUNKS - 1; k >= 0; k--) begin
      if (after[k]) begin
        o_next = CHUNK_W'(unsigned'(k));
      end
      if (chunk_active[k]) begin
        o_first = CHUNK_W'(unsigned'(k));
      end
    end
  end

  assign o_more = |after;
  assign o_any  = |chunk_active;

  // assertions
  always_comb begin
    a_next_active : assert (!o_more || after[o_next]);
    a_first_active : assert (!o_any || chunk_active[o_first]);
  end

endmodule
