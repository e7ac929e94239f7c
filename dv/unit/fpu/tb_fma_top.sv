module tb_fma_top
  import aly_pkg::*;
  import aly_fpu_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_valid,
    input  logic [63:0] i_a,
    input  logic [63:0] i_b,
    input  logic [63:0] i_c,
    input  logic        i_a32,
    input  logic        i_b32,
    input  logic        i_c32,
    input  logic        i_res32,
    input  logic        i_neg_prod,
    input  logic        i_neg_add,
    input  logic        i_no_add,
    input  logic [ 2:0] i_rm,
    output logic [63:0] o_value64,
    output logic [ 4:0] o_flags64,
    output logic [63:0] o_value32,
    output logic [ 4:0] o_flags32
);

  fp_res_t res64;
  fp_res_t res32;

  aly_fpu_fma #(
      .MAN_W(52)
  ) u_fma64 (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (i_valid),
      .i_a       (i_a),
      .i_b       (i_b),
      .i_c       (i_c),
      .i_a32     (i_a32),
      .i_b32     (i_b32),
      .i_c32     (i_c32),
      .i_res32   (i_res32),
      .i_neg_prod(i_neg_prod),
      .i_neg_add (i_neg_add),
      .i_no_add  (i_no_add),
      .i_rm      (i_rm),
      .o_res     (res64)
  );

  aly_fpu_fma #(
      .MAN_W(23)
  ) u_fma32 (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (i_valid),
      .i_a       ({32'd0, i_a[31:0]}),
      .i_b       ({32'd0, i_b[31:0]}),
      .i_c       ({32'd0, i_c[31:0]}),
      .i_a32     (1'b1),
      .i_b32     (1'b1),
      .i_c32     (1'b1),
      .i_res32   (1'b1),
      .i_neg_prod(i_neg_prod),
      .i_neg_add (i_neg_add),
      .i_no_add  (i_no_add),
      .i_rm      (i_rm),
      .o_res     (res32)
  );

  assign o_value64 = res64.value;
  assign o_flags64 = res64.flags;
  assign o_value32 = res32.value;
  assign o_flags32 = res32.flags;

endmodule
