module aly_decode_opv
  import aly_decode_pkg::*;
(
    input logic [31:0] i_insn,
    output opv_desc_t o_desc
);

  opv_desc_t opi_desc;
  opv_desc_t opm_desc;
  opv_desc_t opf_desc;

  aly_decode_opi u_opi (
      .i_insn(i_insn),
      .o_desc(opi_desc)
  );

  aly_decode_opm u_opm (
      .i_insn(i_insn),
      .o_desc(opm_desc)
  );

  aly_decode_opf u_opf (
      .i_insn(i_insn),
      .o_desc(opf_desc)
  );

  always_comb begin
    case (i_insn[14:12])
      F3_OPIVV, F3_OPIVX, F3_OPIVI: o_desc = opi_desc;
      F3_OPMVV, F3_OPMVX: o_desc = opm_desc;
      F3_OPFVV, F3_OPFVF: o_desc = opf_desc;
      default: o_desc = '0;
    endcase
  end

endmodule
