module aly_tcm_bank
  import aly_pkg::*;
(
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  logic     i_slot,
    input  tcm_req_t i_req,
    output logic     o_ready,
    output tcm_rsp_t o_rsp,
    input  tcm_req_t i_sub_req,
    output logic     o_sub_gnt,
    output tcm_rsp_t o_sub_rsp,
    output logic     o_sub_held,
    output logic     o_ecc_corrected,
    output logic     o_ecc_uncorrected
);

  localparam int unsigned DATA_W = 64;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned WORD_W = DATA_W + ECC_W;
  localparam int unsigned HOLDERS = 2;
  localparam int unsigned VEC = 0;
  localparam int unsigned SUB = 1;

  // cycles from acceptance to response
  localparam int unsigned LAT_READ = 2;
  localparam int unsigned LAT_WRITE = 2;
  localparam int unsigned LAT_PARTIAL = 2;

  // holder states
  localparam logic [1:0] HOLD_IDLE = 2'd0;
  localparam logic [1:0] HOLD_FILL = 2'd1;
  localparam logic [1:0] HOLD_DIRTY = 2'd2;
  localparam logic [1:0] HOLD_CLEAN = 2'd3;

  // response data sources
  localparam logic [1:0] SRC_NONE = 2'd0;
  localparam logic [1:0] SRC_MACRO = 2'd1;
  localparam logic [1:0] SRC_HOLDER = 2'd2;

  function automatic logic [DATA_W-1:0] merge(input logic [DATA_W-1:0] base,
                                              input logic [DATA_W-1:0] update,
                                              input logic [STRB_W-1:0] strb);
    logic [DATA_W-1:0] result;
    for (int unsigned i = 0; i < STRB_W; i++) begin
      result[8*i+:8] = strb[i] ? update[8*i+:8] : base[8*i+:8];
    end
    return result;
  endfunction

  // word holders, one per port
  logic     [    HOLDERS-1:0][            1:0] hold_state_r;
  logic     [    HOLDERS-1:0][            1:0] hold_state_nxt;
  logic     [    HOLDERS-1:0][TCM_WORD_AW-1:0] hold_addr_r;
  logic     [    HOLDERS-1:0][TCM_WORD_AW-1:0] hold_addr_nxt;
  logic     [    HOLDERS-1:0][     DATA_W-1:0] hold_data_r;
  logic     [    HOLDERS-1:0][     DATA_W-1:0] hold_data_nxt;
  logic     [    HOLDERS-1:0][     STRB_W-1:0] hold_mask_r;
  logic     [    HOLDERS-1:0][     STRB_W-1:0] hold_mask_nxt;
  logic     [    HOLDERS-1:0]                  hold_ded_r;
  logic     [    HOLDERS-1:0]                  hold_ded_nxt;
  logic     [    HOLDERS-1:0][     DATA_W-1:0] hold_wb_data;

  // macro port
  logic                                        ram_ce;
  logic                                        ram_we;
  logic     [TCM_WORD_AW-1:0]                  ram_addr;
  logic     [     WORD_W-1:0]                  ram_wdata;
  logic     [     WORD_W-1:0]                  ram_rdata;
  logic     [     DATA_W-1:0]                  write_word;
  logic     [      ECC_W-1:0]                  write_check;

  // decode of the previous cycle's read
  logic     [     DATA_W-1:0]                  dec_data;
  logic                                        dec_sec;
  logic                                        dec_ded;

  // request selection
  logic                                        sub_dirty;
  logic                                        sub_gnt;
  logic                                        slot_busy;
  logic                                        vec_busy;
  logic                                        vec_acc;
  logic                                        acc;
  // the held flag of the chosen request is checked on the vector port alone
  /* verilator lint_off UNUSEDSIGNAL */
  tcm_req_t                                    req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                        req_full;
  logic     [    HOLDERS-1:0]                  hit;
  logic     [    HOLDERS-1:0]                  vec_hit;
  logic     [    HOLDERS-1:0]                  sub_hit;
  logic     [     DATA_W-1:0]                  vec_word;
  logic     [     DATA_W-1:0]                  sub_word;
  logic                                        hit_any;
  logic                                        hit_index;
  logic     [            1:0]                  hit_state;
  logic                                        hit_fill;
  logic                                        req_read_miss;
  logic                                        req_read_hit;
  logic                                        req_rmw;
  logic                                        req_write_direct;
  logic                                        req_write_hold;

  // write-back
  logic                                        fill_ok;
  logic     [    HOLDERS-1:0]                  wb_want;
  logic     [    HOLDERS-1:0]                  wb_gnt;
  logic                                        slot_taken;
  logic                                        wb_any;
  logic                                        wb_index;

  // response pipe
  logic                                        s1_valid_r;
  logic                                        s1_side_r;
  logic                                        s1_we_r;
  logic                                        s1_full_r;
  logic     [            7:0]                  s1_id_r;
  logic     [            1:0]                  s1_src_r;
  logic                                        s1_holder_r;
  logic                                        s1_hit_fill_r;
  logic                                        read_done_r;
  logic                                        rsp_valid_r;
  logic                                        rsp_side_r;
  logic                                        rsp_we_r;
  logic     [            7:0]                  rsp_id_r;
  logic     [     DATA_W-1:0]                  rsp_rdata_r;
  logic                                        rsp_corrected_r;
  logic                                        rsp_err_r;
  logic                                        ecc_corrected_r;
  logic                                        ecc_uncorrected_r;
  logic     [     DATA_W-1:0]                  rsp_rdata_nxt;
  logic                                        rsp_err_nxt;

  // subordinate writes to the macro, reported with the response latency
  logic                   sub_write;
  logic [            1:0] sub_wr_valid_r;
  logic [TCM_WORD_AW-1:0] sub_wr_addr_r   [2];
  logic [     DATA_W-1:0] sub_wr_data_r   [2];
  logic                   held_wait;

  // a held word's write carries a base read before the subordinate's latest write to it, so it
  // waits until that write has reached the vector side's copy
  always_comb begin
    held_wait = i_req.held && i_req.we && hold_state_r[SUB] inside {HOLD_FILL, HOLD_DIRTY} &&
        hold_addr_r[SUB] == i_req.addr;
    for (int unsigned d = 0; d < 2; d++) begin
      if (i_req.held && sub_wr_valid_r[d] && sub_wr_addr_r[d] == i_req.addr) held_wait = 1'b1;
    end
  end

  // a held word's strobes name the store's bytes, its data is the whole word
  tcm_req_t vec_req;

  always_comb begin
    vec_req = i_req;
    if (i_req.held) vec_req.wstrb = '1;
  end

  // slot and ready
  assign sub_dirty  = hold_state_r[SUB] == HOLD_DIRTY;
  assign sub_gnt    = i_rst_n && i_slot && i_sub_req.valid && !sub_dirty;
  assign slot_busy  = i_slot && (i_sub_req.valid || sub_dirty);
  assign vec_busy   = hold_state_r[VEC] == HOLD_FILL || hold_state_r[VEC] == HOLD_DIRTY;
  assign o_ready    = i_rst_n && !slot_busy && !vec_busy && !held_wait;
  assign vec_acc    = i_req.valid && o_ready;
  assign acc        = sub_gnt || vec_acc;
  assign req        = sub_gnt ? i_sub_req : vec_req;
  assign req_full   = &req.wstrb;
  assign o_sub_gnt  = sub_gnt;
  assign o_sub_held = hold_state_r[SUB] == HOLD_FILL || sub_dirty;

  // compare both ports with the held words before the port is chosen, to keep the
  // compare and merge off the slot decision
  always_comb begin
    for (int unsigned h = 0; h < HOLDERS; h++) begin
      vec_hit[h] = hold_state_r[h] != HOLD_IDLE && hold_addr_r[h] == i_req.addr;
      sub_hit[h] = hold_state_r[h] != HOLD_IDLE && hold_addr_r[h] == i_sub_req.addr;
    end
  end

  assign vec_word         = merge(hold_data_r[vec_hit[SUB]], vec_req.wdata, vec_req.wstrb);
  assign sub_word         = merge(hold_data_r[sub_hit[SUB]], i_sub_req.wdata, i_sub_req.wstrb);
  assign hit              = sub_gnt ? sub_hit : vec_hit;

  assign hit_any          = |hit;
  assign hit_index        = hit[SUB];
  assign hit_state        = hold_state_r[hit_index];
  assign hit_fill         = hit_any && hit_state == HOLD_FILL;

  assign req_read_miss    = acc && !req.we && !hit_any;
  assign req_read_hit     = acc && !req.we && hit_any;
  assign req_rmw          = acc && req.we && !req_full && !hit_any;
  assign req_write_direct = acc && req.we && (hit_any ? hit_state == HOLD_CLEAN : req_full);
  assign req_write_hold   = acc && req.we && hit_any && hit_state != HOLD_CLEAN;

  // a fill survives a double-bit error only when a full write covers it in the same cycle
  assign fill_ok          = !dec_ded || (acc && req.we && req_full && hit_fill);

  always_comb begin
    for (int unsigned h = 0; h < HOLDERS; h++) begin
      hold_wb_data[h] = hold_state_r[h] == HOLD_FILL ?
          merge(dec_data, hold_data_r[h], hold_mask_r[h]) : hold_data_r[h];
      wb_want[h] = hold_state_r[h] == HOLD_DIRTY ||
          (hold_state_r[h] == HOLD_FILL && fill_ok && i_rst_n);
    end
  end

  // port order: subordinate slot, vector write-back, vector request, subordinate write-back
  assign slot_taken = i_slot && (sub_gnt || sub_dirty);
  assign wb_gnt[VEC] = wb_want[VEC] && !slot_taken;
  assign wb_gnt[SUB] = wb_want[SUB] && !sub_gnt && !wb_gnt[VEC] && !vec_acc;
  assign wb_any = |wb_gnt;
  assign wb_index = wb_gnt[SUB];

  // macro access
  assign ram_ce = wb_any || req_read_miss || req_rmw || req_write_direct;
  assign ram_we = wb_any || req_write_direct;
  assign ram_addr = wb_any ? hold_addr_r[wb_index] : req.addr;
  assign write_word = wb_any ? hold_wb_data[wb_index] : sub_gnt ? sub_word : vec_word;

  assign sub_write = ram_we && (wb_gnt[SUB] || (sub_gnt && req_write_direct));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sub_wr_valid_r <= '0;
    end else begin
      sub_wr_valid_r <= {sub_wr_valid_r[0], sub_write};
    end
  end

  always_ff @(posedge i_clk) begin
    sub_wr_addr_r[0] <= ram_addr;
    sub_wr_data_r[0] <= write_word;
    sub_wr_addr_r[1] <= sub_wr_addr_r[0];
    sub_wr_data_r[1] <= sub_wr_data_r[0];
  end

  aly_secded_enc u_enc (
      .i_data (write_word),
      .o_check(write_check)
  );

  // check bits in word bits 7:0, so the lower macro holds them with data bits 30:0
  assign ram_wdata = {write_word, write_check};

  aly_ram_2048x72 u_ram (
      .i_clk  (i_clk),
      .i_ce   (ram_ce),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  aly_secded_dec u_dec (
      .i_data         (ram_rdata[WORD_W-1:ECC_W]),
      .i_check        (ram_rdata[ECC_W-1:0]),
      .o_data         (dec_data),
      .o_corrected    (dec_sec),
      .o_uncorrectable(dec_ded)
  );

  // holder update
  always_comb begin
    hold_state_nxt = hold_state_r;
    hold_addr_nxt  = hold_addr_r;
    hold_data_nxt  = hold_data_r;
    hold_mask_nxt  = hold_mask_r;
    hold_ded_nxt   = hold_ded_r;
    for (int unsigned h = 0; h < HOLDERS; h++) begin
      case (hold_state_r[h])
        HOLD_FILL: begin
          hold_data_nxt[h] = hit[h] && acc && req.we ?
              merge(hold_wb_data[h], req.wdata, req.wstrb) : hold_wb_data[h];
          hold_ded_nxt[h] = dec_ded;
          if (!fill_ok) begin
            hold_state_nxt[h] = HOLD_IDLE;
          end else if (wb_gnt[h]) begin
            hold_state_nxt[h] = HOLD_CLEAN;
          end else begin
            hold_state_nxt[h] = HOLD_DIRTY;
          end
        end
        HOLD_DIRTY: begin
          if (hit[h] && acc && req.we) begin
            hold_data_nxt[h] = merge(hold_data_r[h], req.wdata, req.wstrb);
          end
          if (wb_gnt[h]) begin
            hold_state_nxt[h] = HOLD_CLEAN;
          end
        end
        default: begin
          if (req_rmw && sub_gnt == (h == SUB)) begin
            hold_state_nxt[h] = HOLD_FILL;
            hold_addr_nxt[h]  = req.addr;
            hold_data_nxt[h]  = req.wdata;
            hold_mask_nxt[h]  = req.wstrb;
          end else if (hit[h] && acc && req.we) begin
            hold_data_nxt[h] = merge(hold_data_r[h], req.wdata, req.wstrb);
          end
        end
      endcase
    end
  end

  // a dirty word is written back in the first reset cycle, since its write-back
  // request does not depend on the reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_state_r <= '{default: HOLD_IDLE};
    end else begin
      hold_state_r <= hold_state_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    hold_addr_r <= hold_addr_nxt;
    hold_data_r <= hold_data_nxt;
    hold_mask_r <= hold_mask_nxt;
    hold_ded_r  <= hold_ded_nxt;
  end

  // access stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r  <= 1'b0;
      read_done_r <= 1'b0;
    end else begin
      s1_valid_r  <= acc;
      read_done_r <= ram_ce && !ram_we;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_side_r     <= sub_gnt;
    s1_we_r       <= req.we;
    s1_full_r     <= req_full;
    s1_id_r       <= req.id;
    s1_holder_r   <= hit_index;
    s1_hit_fill_r <= hit_fill;
    if (req_read_miss || req_rmw) begin
      s1_src_r <= SRC_MACRO;
    end else if (req_read_hit || req_write_hold) begin
      s1_src_r <= SRC_HOLDER;
    end else begin
      s1_src_r <= SRC_NONE;
    end
  end

  // response stage
  always_comb begin
    rsp_rdata_nxt = '0;
    rsp_err_nxt   = 1'b0;
    if (s1_valid_r) begin
      case (s1_src_r)
        SRC_MACRO: begin
          rsp_err_nxt = dec_ded;
          if (!s1_we_r) begin
            rsp_rdata_nxt = dec_data;
          end
        end
        SRC_HOLDER: begin
          rsp_err_nxt = s1_hit_fill_r && hold_ded_r[s1_holder_r] && !(s1_we_r && s1_full_r);
          if (!s1_we_r) begin
            rsp_rdata_nxt = hold_data_r[s1_holder_r];
          end
        end
        default: ;
      endcase
    end
  end

  // response fields cleared between responses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r       <= 1'b0;
      rsp_side_r        <= 1'b0;
      rsp_we_r          <= 1'b0;
      rsp_id_r          <= '0;
      rsp_corrected_r   <= 1'b0;
      rsp_err_r         <= 1'b0;
      ecc_corrected_r   <= 1'b0;
      ecc_uncorrected_r <= 1'b0;
    end else begin
      rsp_valid_r       <= s1_valid_r;
      rsp_side_r        <= s1_valid_r && s1_side_r;
      rsp_we_r          <= s1_valid_r && s1_we_r;
      rsp_id_r          <= s1_valid_r ? s1_id_r : '0;
      rsp_corrected_r   <= s1_valid_r && s1_src_r == SRC_MACRO && dec_sec;
      rsp_err_r         <= rsp_err_nxt;
      ecc_corrected_r   <= read_done_r && dec_sec;
      ecc_uncorrected_r <= read_done_r && dec_ded;
    end
  end

  always_ff @(posedge i_clk) begin
    rsp_rdata_r <= rsp_rdata_nxt;
  end

  always_comb begin
    o_rsp.valid         = i_rst_n && rsp_valid_r && !rsp_side_r;
    o_rsp.we            = rsp_we_r;
    o_rsp.id            = rsp_id_r;
    o_rsp.rdata         = rsp_rdata_r;
    o_rsp.corrected     = rsp_corrected_r;
    o_rsp.err           = rsp_err_r;
    o_rsp.sub_we        = i_rst_n && sub_wr_valid_r[1];
    o_rsp.sub_addr      = sub_wr_addr_r[1];
    o_rsp.sub_wdata     = sub_wr_data_r[1];
    o_sub_rsp.valid     = i_rst_n && rsp_valid_r && rsp_side_r;
    o_sub_rsp.we        = rsp_we_r;
    o_sub_rsp.id        = rsp_id_r;
    o_sub_rsp.rdata     = rsp_rdata_r;
    o_sub_rsp.corrected = rsp_corrected_r;
    o_sub_rsp.err       = rsp_err_r;
    o_sub_rsp.sub_we    = 1'b0;
    o_sub_rsp.sub_addr  = '0;
    o_sub_rsp.sub_wdata = '0;
  end

  assign o_ecc_corrected   = ecc_corrected_r;
  assign o_ecc_uncorrected = ecc_uncorrected_r;

  // one macro access per cycle
  a_one_access :
  assert property (@(posedge i_clk) $onehot0({sub_gnt, vec_acc, wb_gnt[VEC], wb_gnt[SUB]}));

  // slot ownership
  a_sub_in_slot :
  assert property (@(posedge i_clk) sub_gnt |-> i_slot);
  a_vec_not_in_claimed_slot :
  assert property (@(posedge i_clk) vec_acc |-> !(i_slot && i_sub_req.valid));
  a_req_valid :
  assert property (@(posedge i_clk) acc |-> req.valid);
  a_no_accept_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !acc);

  // held words are distinct and fill one at a time
  a_distinct_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hold_state_r[VEC] != HOLD_IDLE && hold_state_r[SUB] != HOLD_IDLE
      |-> hold_addr_r[VEC] != hold_addr_r[SUB]);
  a_one_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(hold_state_r[VEC] == HOLD_FILL && hold_state_r[SUB] == HOLD_FILL));
  a_fill_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hold_state_r[VEC] == HOLD_FILL || hold_state_r[SUB] == HOLD_FILL |-> read_done_r);
  a_sub_fill_off_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hold_state_r[SUB] == HOLD_FILL |-> !i_slot);

  // a request never reaches the macro copy of a word held ahead of it
  a_rmw_atomic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      acc && ram_ce |-> !(hit_any && hit_state inside {HOLD_FILL, HOLD_DIRTY}));
  a_rmw_start_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req_rmw |-> !(hold_state_r[sub_gnt] inside {HOLD_FILL, HOLD_DIRTY}));

  // both words are never dirty together, so the first reset cycle writes back the dirty one
  a_one_dirty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(hold_state_r[VEC] == HOLD_DIRTY && hold_state_r[SUB] == HOLD_DIRTY));
  a_dirty_written_in_reset :
  assert property (@(posedge i_clk)
      !i_rst_n && (hold_state_r[VEC] == HOLD_DIRTY || sub_dirty) |-> wb_any);

  // held words are written back in bounded time
  a_vec_dirty_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hold_state_r[VEC] == HOLD_DIRTY |=> hold_state_r[VEC] != HOLD_DIRTY);
  a_sub_dirty_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hold_state_r[SUB] == HOLD_DIRTY && i_slot |=> hold_state_r[SUB] != HOLD_DIRTY);

  // a held word is written whole, and never while the subordinate's copy is newer
  a_held_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) vec_acc && i_req.held |-> i_req.we);
  a_held_after_sub :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      vec_acc && i_req.held |-> !(sub_wr_valid_r[0] && sub_wr_addr_r[0] == i_req.addr));

  // fixed response latency
  a_lat_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      acc && !req.we |-> ##LAT_READ rsp_valid_r);
  a_lat_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      acc && req.we && req_full |-> ##LAT_WRITE rsp_valid_r);
  a_lat_partial :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      acc && req.we && !req_full |-> ##LAT_PARTIAL rsp_valid_r);

  // response fields are clear between responses
  a_rsp_side_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_side_r |-> rsp_valid_r);

endmodule
