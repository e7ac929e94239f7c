module aly_fpu_norm
  import aly_fpu_pkg::*;
#(
    parameter int unsigned WIDTH = 66
) (
    input  logic        [  WIDTH-1:0] i_mag,
    input  logic signed [EXP_I_W-1:0] i_top_exp,
    input  logic        [  WIDTH-1:0] i_floor,
    input  logic                      i_sign,
    input  logic                      i_sticky,
    output fp_raw_t                   o_raw
);

  localparam int unsigned SHIFT_W = $clog2(WIDTH + 1);
  localparam int unsigned LEVELS = $clog2(WIDTH);
  localparam int unsigned PAD = 1 << LEVELS;

  typedef logic signed [EXP_I_W-1:0] exp_t;

  logic [  SHIFT_W:0] tree;
  logic [SHIFT_W-1:0] shift;
  logic [  WIDTH-1:0] normalized;

  // leading zeros by a tree of halves, because a loop with a running value becomes a chain
  // as long as the window
  function automatic logic [SHIFT_W:0] count_zeros(logic [PAD-1:0] value);
    logic [PAD-1:0]              found;
    logic [PAD-1:0][SHIFT_W-1:0] count;
    found = value;
    count = '0;
    for (int unsigned level = 0; level < LEVELS; level++) begin
      for (int unsigned n = 0; n < (PAD >> (level + 1)); n++) begin
        if (found[2*n+1]) begin
          count[n] = count[2*n+1];
        end else begin
          count[n] = count[2*n];
          count[n][level] = 1'b1;
        end
        found[n] = found[2*n+1] || found[2*n];
      end
    end
    return {found[0], count[0]};
  endfunction

  // the floor bit marks the smallest exponent, so the count stops there without a compare
  always_comb begin
    tree = count_zeros(PAD'(i_mag | i_floor) << (PAD - WIDTH));
    shift = tree[SHIFT_W] ? tree[SHIFT_W-1:0] : SHIFT_W'(WIDTH);
    normalized = i_mag << shift;
    o_raw.sign = i_sign;
    o_raw.exp = exp_minus(i_top_exp, EXP_I_W'(shift));
    o_raw.sig = normalized[WIDTH-1-:64];
    o_raw.sticky = i_sticky || (normalized[WIDTH-65:0] != '0);
  end

endmodule
