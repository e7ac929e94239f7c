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

  // cycles from acceptance to response
  localparam int unsigned LAT_READ = 2;
  localparam int unsigned LAT_WRITE = 2;
  localparam int unsigned LAT_PARTIAL = 2;

  // states of the subordinate's held word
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

  // the subordinate's held word, for its read-modify-write
  logic     [            1:0] hold_state_r;
  logic     [            1:0] hold_state_nxt;
  logic     [TCM_WORD_AW-1:0] hold_addr_r;
  logic     [TCM_WORD_AW-1:0] hold_addr_nxt;
  logic     [     DATA_W-1:0] hold_data_r;
  logic     [     DATA_W-1:0] hold_data_nxt;
  logic     [     STRB_W-1:0] hold_mask_r;
  logic     [     STRB_W-1:0] hold_mask_nxt;
  logic                       hold_ded_r;
  logic     [     DATA_W-1:0] hold_wb_data;

  // vector write taken in the subordinate's slot, written to the macro in the next cycle
  logic                       post_valid_r;
  logic     [TCM_WORD_AW-1:0] post_addr_r;
  logic     [     DATA_W-1:0] post_data_r;
  logic     [            7:0] post_id_r;
  logic                       post_rsp_r;
  logic     [            7:0] post_rsp_id_r;

  // macro port
  logic                       ram_ce;
  logic                       ram_we;
  logic     [TCM_WORD_AW-1:0] ram_addr;
  logic     [     WORD_W-1:0] ram_wdata;
  logic     [     WORD_W-1:0] ram_rdata;
  logic     [     DATA_W-1:0] write_word;
  logic     [      ECC_W-1:0] write_check;

  // decode of the previous cycle's read
  logic     [     DATA_W-1:0] dec_data;
  logic                       dec_sec;
  logic                       dec_ded;

  // request selection
  logic                       sub_dirty;
  logic                       sub_gnt;
  logic                       slot_busy;
  logic                       post_ok;
  logic                       vec_acc;
  logic                       vec_post;
  logic                       vec_now;
  logic                       acc;
  // the held flag of the chosen request is checked on the vector port alone
  /* verilator lint_off UNUSEDSIGNAL */
  tcm_req_t                   req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       req_full;
  logic                       vec_hit;
  logic                       sub_hit;
  logic                       hit;
  logic                       hit_fill;
  logic                       req_read_miss;
  logic                       req_read_hit;
  logic                       req_rmw;
  logic                       req_write_direct;
  logic                       req_write_hold;

  // write-back
  logic                       fill_ok;
  logic                       wb_want;
  logic                       wb_gnt;

  // response pipe
  logic                       s1_valid_r;
  logic                       s1_side_r;
  logic                       s1_we_r;
  logic                       s1_full_r;
  logic     [            7:0] s1_id_r;
  logic     [            1:0] s1_src_r;
  logic                       s1_hit_fill_r;
  logic                       read_done_r;
  logic                       rsp_valid_r;
  logic                       rsp_side_r;
  logic                       rsp_we_r;
  logic     [            7:0] rsp_id_r;
  logic     [     DATA_W-1:0] rsp_rdata_r;
  logic                       rsp_corrected_r;
  logic                       rsp_err_r;
  logic                       ecc_corrected_r;
  logic                       ecc_uncorrected_r;
  logic     [     DATA_W-1:0] rsp_rdata_nxt;
  logic                       rsp_err_nxt;

  // subordinate writes to the macro, reported with the response latency
  logic                       sub_write;
  logic     [            1:0] sub_wr_valid_r;
  logic     [TCM_WORD_AW-1:0] sub_wr_addr_r     [2];
  logic     [     DATA_W-1:0] sub_wr_data_r     [2];
  logic                       held_wait;

  // a held word's write carries a base read before the subordinate's latest write to it, so it
  // waits until that write has reached the vector side's copy
  always_comb begin
    held_wait = i_req.held && i_req.we && hold_state_r inside {HOLD_FILL, HOLD_DIRTY} &&
        hold_addr_r == i_req.addr;
    for (int unsigned d = 0; d < 2; d++) begin
      if (i_req.held && sub_wr_valid_r[d] && sub_wr_addr_r[d] == i_req.addr) held_wait = 1'b1;
    end
  end

  // every vector write is a whole word: a held word's strobes name the store's bytes, its
  // data is the whole word
  tcm_req_t vec_req;

  always_comb begin
    vec_req = i_req;
    if (i_req.held) vec_req.wstrb = '1;
  end

  // compare both ports with the held word before the port is chosen, to keep the compare and
  // merge off the slot decision
  assign vec_hit = hold_state_r != HOLD_IDLE && hold_addr_r == i_req.addr;
  assign sub_hit = hold_state_r != HOLD_IDLE && hold_addr_r == i_sub_req.addr;

  // slot and ready: a vector write meets the slot in the write register, unless the slot's own
  // access or the held word is the same word; the register takes the macro in the next cycle
  assign sub_dirty = hold_state_r == HOLD_DIRTY;
  assign sub_gnt = i_rst_n && i_slot && i_sub_req.valid && !sub_dirty;
  assign slot_busy = i_slot && (i_sub_req.valid || sub_dirty);
  assign post_ok = i_req.we && !vec_hit && !(i_sub_req.valid && i_sub_req.addr == i_req.addr);
  assign o_ready = i_rst_n && !post_valid_r && !held_wait && (!slot_busy || post_ok);
  assign vec_acc = i_req.valid && o_ready;
  assign vec_post = vec_acc && slot_busy;
  assign vec_now = vec_acc && !slot_busy;
  assign acc = sub_gnt || vec_now;
  assign req = sub_gnt ? i_sub_req : vec_req;
  assign req_full = &req.wstrb;
  assign o_sub_gnt = sub_gnt;
  assign o_sub_held = hold_state_r == HOLD_FILL || sub_dirty;

  assign hit = sub_gnt ? sub_hit : vec_hit;
  assign hit_fill = hit && hold_state_r == HOLD_FILL;

  assign req_read_miss = acc && !req.we && !hit;
  assign req_read_hit = acc && !req.we && hit;
  assign req_rmw = sub_gnt && req.we && !req_full && !hit;
  assign req_write_direct = acc && req.we && (hit ? hold_state_r == HOLD_CLEAN : req_full);
  assign req_write_hold = acc && req.we && hit && hold_state_r != HOLD_CLEAN;

  // a fill survives a double-bit error only when a full write covers it in the same cycle
  assign fill_ok = !dec_ded || (acc && req.we && req_full && hit_fill);

  assign hold_wb_data = hold_state_r == HOLD_FILL ? merge(
      dec_data, hold_data_r, hold_mask_r
  ) : hold_data_r;
  assign wb_want = hold_state_r == HOLD_DIRTY || (hold_state_r == HOLD_FILL && fill_ok && i_rst_n);

  // port order: subordinate slot, write register, vector request, subordinate write-back
  assign wb_gnt = wb_want && !sub_gnt && !post_valid_r && !vec_now;

  // macro access
  assign ram_ce = post_valid_r || wb_gnt || req_read_miss || req_rmw || req_write_direct;
  assign ram_we = post_valid_r || wb_gnt || req_write_direct;
  assign ram_addr = post_valid_r ? post_addr_r : wb_gnt ? hold_addr_r : req.addr;

  always_comb begin
    if (post_valid_r) begin
      write_word = post_data_r;
    end else if (wb_gnt) begin
      write_word = hold_wb_data;
    end else if (sub_gnt) begin
      write_word = merge(hold_data_r, i_sub_req.wdata, i_sub_req.wstrb);
    end else begin
      write_word = vec_req.wdata;
    end
  end

  assign sub_write = wb_gnt || (sub_gnt && req_write_direct);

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

  // held word update
  always_comb begin
    hold_state_nxt = hold_state_r;
    hold_addr_nxt  = hold_addr_r;
    hold_data_nxt  = hold_data_r;
    hold_mask_nxt  = hold_mask_r;
    case (hold_state_r)
      HOLD_FILL: begin
        hold_data_nxt = hit && acc && req.we ? merge(hold_wb_data, req.wdata, req.wstrb) :
            hold_wb_data;
        if (!fill_ok) begin
          hold_state_nxt = HOLD_IDLE;
        end else if (wb_gnt) begin
          hold_state_nxt = HOLD_CLEAN;
        end else begin
          hold_state_nxt = HOLD_DIRTY;
        end
      end
      HOLD_DIRTY: begin
        if (hit && acc && req.we) begin
          hold_data_nxt = merge(hold_data_r, req.wdata, req.wstrb);
        end
        if (wb_gnt) begin
          hold_state_nxt = HOLD_CLEAN;
        end
      end
      default: begin
        if (req_rmw) begin
          hold_state_nxt = HOLD_FILL;
          hold_addr_nxt  = req.addr;
          hold_data_nxt  = req.wdata;
          hold_mask_nxt  = req.wstrb;
        end else if (hit && acc && req.we) begin
          hold_data_nxt = merge(hold_data_r, req.wdata, req.wstrb);
        end
      end
    endcase
  end

  // a dirty word and the write register are written in the first reset cycle, since their
  // macro writes do not depend on the reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_state_r <= HOLD_IDLE;
      post_valid_r <= 1'b0;
      post_rsp_r   <= 1'b0;
    end else begin
      hold_state_r <= hold_state_nxt;
      post_valid_r <= vec_post;
      post_rsp_r   <= post_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    hold_addr_r <= hold_addr_nxt;
    hold_data_r <= hold_data_nxt;
    hold_mask_r <= hold_mask_nxt;
    hold_ded_r  <= dec_ded;
    if (vec_post) begin
      post_addr_r <= i_req.addr;
      post_data_r <= vec_req.wdata;
      post_id_r   <= i_req.id;
    end
    post_rsp_id_r <= post_id_r;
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
          rsp_err_nxt = s1_hit_fill_r && hold_ded_r && !(s1_we_r && s1_full_r);
          if (!s1_we_r) begin
            rsp_rdata_nxt = hold_data_r;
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

  // a write taken into the register answers with the same latency as one taken by the macro;
  // the slot's own access then answers on the subordinate side
  always_comb begin
    o_rsp.valid         = i_rst_n && ((rsp_valid_r && !rsp_side_r) || post_rsp_r);
    o_rsp.we            = post_rsp_r || rsp_we_r;
    o_rsp.id            = post_rsp_r ? post_rsp_id_r : rsp_id_r;
    o_rsp.rdata         = post_rsp_r ? '0 : rsp_rdata_r;
    o_rsp.corrected     = !post_rsp_r && rsp_corrected_r;
    o_rsp.err           = !post_rsp_r && rsp_err_r;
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
  assert property (@(posedge i_clk) $onehot0({sub_gnt, vec_now, post_valid_r, wb_gnt}));

  // slot ownership
  a_sub_in_slot :
  assert property (@(posedge i_clk) sub_gnt |-> i_slot);
  a_vec_not_in_claimed_slot :
  assert property (@(posedge i_clk) vec_now |-> !(i_slot && i_sub_req.valid));
  a_req_valid :
  assert property (@(posedge i_clk) acc |-> req.valid);
  a_no_accept_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !acc && !vec_post);

  // the vector side writes whole words only, so it never starts a read-modify-write
  a_vec_whole_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req.valid && i_req.we |-> i_req.held || &i_req.wstrb);

  // the write register holds another word than the slot's access and the held word, and it
  // is written in the cycle after the slot, which is never a slot of this bank
  a_post_other_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      vec_post |-> i_req.we && !vec_hit && !(i_sub_req.valid && i_sub_req.addr == i_req.addr));
  a_post_off_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) post_valid_r |-> !i_slot);
  a_post_rsp_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      post_rsp_r |-> !(rsp_valid_r && !rsp_side_r));

  // the held word fills only after its read, never in a slot
  a_fill_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hold_state_r == HOLD_FILL |-> read_done_r);
  a_sub_fill_off_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_state_r == HOLD_FILL |-> !i_slot);

  // a request never reaches the macro copy of a word held ahead of it
  a_rmw_atomic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      acc && ram_ce |-> !(hit && hold_state_r inside {HOLD_FILL, HOLD_DIRTY}));
  a_rmw_start_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req_rmw |-> !(hold_state_r inside {HOLD_FILL, HOLD_DIRTY}));

  // the first reset cycle writes the dirty word or the write register, never both are due
  a_one_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(post_valid_r && sub_dirty));
  a_dirty_written_in_reset :
  assert property (@(posedge i_clk) !i_rst_n && (sub_dirty || post_valid_r) |-> ram_we);

  // the held word is written back in its slot at the latest
  a_sub_dirty_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sub_dirty && i_slot |=> hold_state_r != HOLD_DIRTY);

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
  a_lat_post :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) vec_post |-> ##LAT_WRITE o_rsp.valid);

  // response fields are clear between responses
  a_rsp_side_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_side_r |-> rsp_valid_r);

endmodule
