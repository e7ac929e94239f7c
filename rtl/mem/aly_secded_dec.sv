module aly_secded_dec
  import aly_pkg::*;
(
    input  logic [     63:0] i_data,
    input  logic [ECC_W-1:0] i_check,
    output logic [     63:0] o_data,
    output logic             o_corrected,
    output logic             o_uncorrectable
);

  localparam int unsigned DATA_W = 64;
  localparam int unsigned WEIGHT3_COLUMNS = 56;

  // same column table as aly_secded_enc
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

  logic [ ECC_W-1:0] recomputed;
  logic [ ECC_W-1:0] syndrome;
  logic [DATA_W-1:0] data_flip;
  logic [ ECC_W-1:0] check_flip;

  aly_secded_enc u_enc (
      .i_data (i_data),
      .o_check(recomputed)
  );

  assign syndrome = recomputed ^ i_check;

  // locate a single flipped bit
  always_comb begin
    for (int unsigned i = 0; i < DATA_W; i++) begin
      data_flip[i] = syndrome == H_COLUMNS[i];
    end
    for (int unsigned j = 0; j < ECC_W; j++) begin
      check_flip[j] = syndrome == ECC_W'(1'b1) << j;
    end
  end

  assign o_data          = i_data ^ data_flip;
  assign o_corrected     = |data_flip || |check_flip;
  assign o_uncorrectable = |syndrome && !o_corrected;

endmodule
