module aly_fpu_norm
  import aly_fpu_pkg::*;
#(
    parameter int unsigned WIDTH  = 66,
    parameter int unsigned KEEP_W = 71
) (
    input  logic        [  WIDTH-1:0] i_mag,
    input  logic signed [EXP_I_W-1:0] i_top_exp,
    input  logic        [  WIDTH-1:0] i_floor,
    input  logic                      i_sticky,
    output logic        [ KEEP_W-1:0] o_coarse,
    output logic        [        2:0] o_fine,
    output logic signed [EXP_I_W-1:0] o_exp,
    output logic                      o_sticky
);

  localparam int unsigned SHIFT_W = $clog2(WIDTH + 1);
  localparam int unsigned LEVELS = $clog2(WIDTH);
  localparam int unsigned PAD = 1 << LEVELS;
  // a window narrower than the kept bits is extended with zeros below
  localparam int unsigned MAG_W = (WIDTH > KEEP_W) ? WIDTH : KEEP_W;
  localparam int unsigned LOW_W = MAG_W - KEEP_W;

  logic [  SHIFT_W:0] tree;
  logic [SHIFT_W-1:0] shift;
  logic [SHIFT_W-1:0] coarse_shift;
  logic [  MAG_W-1:0] mag_ext;
  logic [  MAG_W-1:0] coarse_full;
  logic               low_sticky;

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
  // only the multiples of 8 are shifted here, and the last three places wait for the next stage
  // to keep the count and the shift apart in time; a zero magnitude shifts to zero by any count
  always_comb begin
    tree = count_zeros(PAD'(i_mag | i_floor) << (PAD - WIDTH));
    shift = tree[SHIFT_W] ? tree[SHIFT_W-1:0] : SHIFT_W'(WIDTH);
    coarse_shift = {tree[SHIFT_W-1:3], 3'd0};
    coarse_full = mag_ext << coarse_shift;
    o_coarse = coarse_full[MAG_W-1-:KEEP_W];
    o_fine = tree[2:0];
    o_exp = exp_minus(i_top_exp, EXP_I_W'(shift));
    o_sticky = i_sticky || low_sticky;
  end

  if (MAG_W > WIDTH) begin : g_extend
    assign mag_ext = {i_mag, (MAG_W - WIDTH)'(0)};
  end else begin : g_same
    assign mag_ext = i_mag;
  end

  if (LOW_W > 0) begin : g_low
    assign low_sticky = coarse_full[LOW_W-1:0] != '0;
  end else begin : g_no_low
    assign low_sticky = 1'b0;
  end

endmodule
