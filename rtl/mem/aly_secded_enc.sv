module aly_secded_enc
  import aly_pkg::*;
(
    input  logic [     63:0] i_data,
    output logic [ECC_W-1:0] o_check
);

  localparam int unsigned DATA_W = 64;
  localparam int unsigned WEIGHT3_COLUMNS = 56;

  // hsiao columns: the 56 weight-3 patterns in lexicographic order, then
  // eight rotations of a weight-5 pattern, so every row has weight 26
  function automatic logic [DATA_W-1:0][ECC_W-1:0] columns();
    logic        [DATA_W-1:0][ECC_W-1:0] table_out;
    int unsigned                         index;
    table_out = '0;
    index = 0;
    for (int unsigned a = 0; a < ECC_W; a++) begin
      for (int unsigned b = a + 1; b < ECC_W; b++) begin
        for (int unsigned c = b + 1; c < ECC_W; c++) begin
          table_out[index][a] = 1'b1;
          table_out[index][b] = 1'b1;
          table_out[index][c] = 1'b1;
          index++;
        end
      end
    end
    for (int unsigned k = 0; k < DATA_W - WEIGHT3_COLUMNS; k++) begin
      for (int unsigned j = 0; j < 5; j++) begin
        table_out[WEIGHT3_COLUMNS+k][(k+j)%ECC_W] = 1'b1;
      end
    end
    return table_out;
  endfunction

  localparam logic [DATA_W-1:0][ECC_W-1:0] H_COLUMNS = columns();

  always_comb begin
    o_check = '0;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      if (i_data[i]) begin
        o_check = o_check ^ H_COLUMNS[i];
      end
    end
  end

endmodule
