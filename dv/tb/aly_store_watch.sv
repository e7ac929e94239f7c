module aly_store_watch
  import aly_pkg::*;
  import aly_agu_pkg::*;
(
    input logic                       i_clk,
    input logic                       i_rst_n,
    input tcm_req_t   [TCM_BANKS-1:0] i_req,
    input logic       [TCM_BANKS-1:0] i_ready,
    input store_rsp_t [TCM_BANKS-1:0] i_store_rsp
);

  import "DPI-C" function void aly_store_watch_grant(
    input int bank,
    input int word,
    input int id
  );
  import "DPI-C" function void aly_store_watch_answer(
    input int     bank,
    input int     err,
    input int     dropped,
    input int     iq,
    input int     elem,
    input int     joined,
    input int     field,
    input int     field_last,
    input int     flags,
    input int     size,
    input longint addr
  );

  import "DPI-C" function void aly_store_watch_register();

  initial aly_store_watch_register();

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int bank = 0; bank < TCM_BANKS; bank++) begin
        if (i_req[bank].valid && i_ready[bank] && i_req[bank].we) begin
          aly_store_watch_grant(bank, int'(i_req[bank].addr), int'(i_req[bank].id));
        end
        if (i_store_rsp[bank].valid) begin
          aly_store_watch_answer(bank, int'(i_store_rsp[bank].err), int'(i_store_rsp[bank].dropped),
                                 int'(i_store_rsp[bank].meta.iq), int'(i_store_rsp[bank].meta.elem),
                                 int'(i_store_rsp[bank].meta.joined), int'(i_store_rsp[bank].meta.field),
                                 int'(i_store_rsp[bank].meta.field_last),
                                 int'({i_store_rsp[bank].meta.partial, i_store_rsp[bank].meta.seg,
                                       i_store_rsp[bank].meta.word}),
                                 int'(i_store_rsp[bank].meta.size),
                                 longint'(i_store_rsp[bank].meta.addr));
        end
      end
    end
  end

endmodule

bind aly_bank_queue aly_store_watch u_store_watch (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_req      (o_tcm_req),
    .i_ready    (i_tcm_ready),
    .i_store_rsp(o_store_rsp)
);
