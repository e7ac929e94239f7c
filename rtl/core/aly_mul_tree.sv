module aly_mul_tree #(
    parameter int unsigned WIDTH    = 128,
    parameter int unsigned IN_ROWS  = 68,
    parameter int unsigned LEVELS   = 5,
    parameter int unsigned OUT_ROWS = 10
) (
    input  logic [WIDTH-1:0] i_rows[ IN_ROWS],
    input  logic [WIDTH-1:0] i_kill,
    output logic [WIDTH-1:0] o_rows[OUT_ROWS]
);

  // rows left after some levels of 3:2 compression
  function automatic int unsigned rows_after(int unsigned levels);
    int unsigned count;
    count = IN_ROWS;
    for (int unsigned l = 0; l < levels; l++) begin
      count = (count / 3) * 2 + (count % 3);
    end
    return count;
  endfunction

  function automatic int unsigned level_base(int unsigned level);
    int unsigned base;
    base = 0;
    for (int unsigned l = 0; l < level; l++) begin
      base += rows_after(l);
    end
    return base;
  endfunction

  localparam int unsigned SLOTS = level_base(LEVELS + 1);
  localparam int LAST = int'(level_base(LEVELS));

  logic [WIDTH-1:0] slot[SLOTS];

  for (genvar r = 0; r < IN_ROWS; r++) begin : g_in
    assign slot[r] = i_rows[r];
  end

  // a carry that would cross into the next product field is dropped, so every field
  // sums modulo its own width
  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    localparam int IN_BASE = int'(level_base(l));
    localparam int OUT_BASE = int'(level_base(l + 1));
    localparam int GROUPS = int'(rows_after(l) / 3);
    localparam int SPARE = int'(rows_after(l) % 3);

    for (genvar g = 0; g < GROUPS; g++) begin : g_csa
      logic [WIDTH-1:0] a;
      logic [WIDTH-1:0] b;
      logic [WIDTH-1:0] c;
      logic [WIDTH-2:0] majority;

      assign a = slot[IN_BASE+3*g];
      assign b = slot[IN_BASE+3*g+1];
      assign c = slot[IN_BASE+3*g+2];
      assign majority = (a[WIDTH-2:0] & b[WIDTH-2:0]) | (a[WIDTH-2:0] & c[WIDTH-2:0]) |
          (b[WIDTH-2:0] & c[WIDTH-2:0]);
      assign slot[OUT_BASE+2*g] = a ^ b ^ c;
      assign slot[OUT_BASE+2*g+1] = {majority, 1'b0} & ~i_kill;
    end

    for (genvar s = 0; s < SPARE; s++) begin : g_pass
      assign slot[OUT_BASE+2*GROUPS+s] = slot[IN_BASE+3*GROUPS+s];
    end
  end

  for (genvar r = 0; r < OUT_ROWS; r++) begin : g_out
    assign o_rows[r] = slot[LAST+r];
  end

  if (rows_after(LEVELS) != OUT_ROWS) begin : g_bad_rows
    $error("aly_mul_tree: OUT_ROWS does not match the levels");
  end

endmodule
