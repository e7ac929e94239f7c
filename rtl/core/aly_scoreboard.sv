module aly_scoreboard
  import aly_pkg::*;
  import aly_window_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // allocation
    input logic              i_alloc,
    input logic  [TAG_W-1:0] i_alloc_tag,
    input insn_t             i_alloc_insn,
    input logic              i_alloc_issues,

    // entry state
    input logic [WINDOW-1:0] i_valid,
    input logic [WINDOW-1:0] i_complete,
    input logic [WINDOW-1:0] i_all_issued,
    input logic [WINDOW-1:0] i_complete_set,

    // progress
    input vrf_wr_t [VRF_WR_PORTS-1:0] i_wr,
    input logic    [       UNITS-1:0] i_issue,
    input cand_t   [       UNITS-1:0] i_cand,
    input logic    [       UNITS-1:0] i_last,
    input logic                       i_retire,
    input logic    [       TAG_W-1:0] i_retire_tag,
    input logic    [      WINDOW-1:0] i_retire_oh,

    output logic [ UNITS-1:0] o_ready,
    output logic [ UNITS-1:0] o_ready_whole,
    output logic [ UNITS-1:0] o_mask_ready,
    output logic [WINDOW-1:0] o_mask_final,
    output logic [WINDOW-1:0] o_mask_final_next,
    output logic              o_alloc_mask_final
);

  typedef logic [WINDOW-1:0] vec_t;

  // group ranges per entry
  logic [WINDOW-1:0][  GROUPS-1:0]               src_valid_r;
  logic [WINDOW-1:0][  GROUPS-1:0][EG_IDX_W-1:0] src_base_r;
  logic [WINDOW-1:0][  GROUPS-1:0][   EGP_W-1:0] src_end_r;
  logic [WINDOW-1:0][  GROUPS-1:0][   EGP_W-1:0] rd_ptr_r;
  logic [WINDOW-1:0]                             dst_valid_r;
  logic [WINDOW-1:0][EG_IDX_W-1:0]               dst_base_r;
  logic [WINDOW-1:0][   EGP_W-1:0]               dst_end_r;
  logic [WINDOW-1:0]                             at_end_r;
  logic [WINDOW-1:0][   EGP_W-1:0]               wr_ptr_r;

  // dependency vectors
  vec_t [WINDOW-1:0][  GROUPS-1:0]               raw_r;
  vec_t [WINDOW-1:0]                             waw_r;
  vec_t [WINDOW-1:0]                             war_r;

  logic [GROUPS-1:0]                             new_valid;
  logic [GROUPS-1:0][EG_IDX_W-1:0]               new_base;
  logic [GROUPS-1:0][   EGP_W-1:0]               new_end;
  logic                                          new_dst_valid;
  logic [ EGP_W-1:0]                             new_dst_end;
  logic                                          new_at_end;
  vec_t [GROUPS-1:0]                             new_raw;
  vec_t                                          new_waw;
  vec_t                                          new_war;
  vec_t                                          writer;
  vec_t                                          retire_mask;
  logic [ UNITS-1:0][  GROUPS-1:0][   EGP_W-1:0] rd_after;
  logic [ UNITS-1:0]                             rd_issue_r;
  logic [ UNITS-1:0][   TAG_W-1:0]               rd_tag_r;
  logic [ UNITS-1:0][  GROUPS-1:0][   EGP_W-1:0] rd_after_r;

  function automatic logic overlap(logic [EG_IDX_W-1:0] a_base, logic [EGP_W-1:0] a_end,
                                   logic [EG_IDX_W-1:0] b_base, logic [EGP_W-1:0] b_end);
    return (EGP_W'(a_base) < b_end) && (EGP_W'(b_base) < a_end);
  endfunction

  function automatic logic in_range(logic [EG_IDX_W-1:0] eg, logic [EGP_W-1:0] low,
                                    logic [EGP_W-1:0] high);
    return (low <= EGP_W'(eg)) && (EGP_W'(eg) < high);
  endfunction

  // groups of the new instruction
  always_comb begin
    // the scoreboard needs the groups only
    /* verilator lint_off UNUSEDSIGNAL */
    insn_t insn;
    /* verilator lint_on UNUSEDSIGNAL */
    insn = i_alloc_insn;
    new_valid[SLOT_VS1] = insn.src1.valid && i_alloc_issues;
    new_base[SLOT_VS1] = insn.src1.base;
    new_end[SLOT_VS1] = EGP_W'(insn.src1.base) + EGP_W'(insn.src1.count);
    new_valid[SLOT_VS2] = insn.src2.valid && i_alloc_issues;
    new_base[SLOT_VS2] = insn.src2.base;
    new_end[SLOT_VS2] = EGP_W'(insn.src2.base) + EGP_W'(insn.src2.count);
    new_valid[SLOT_VD] = insn.src3.valid && i_alloc_issues;
    new_base[SLOT_VD] = insn.src3.base;
    new_end[SLOT_VD] = EGP_W'(insn.src3.base) + EGP_W'(insn.src3.count);
    new_valid[SLOT_V0] = insn.mask_src && i_alloc_issues;
    new_base[SLOT_V0] = '0;
    new_end[SLOT_V0] = EGP_W'(EGS_PER_REG);
    new_dst_valid = insn.dst.valid && i_alloc_issues && (insn.unit != U_ST);
    new_dst_end = EGP_W'(insn.dst.base) + EGP_W'(insn.dst.count);
    new_at_end = insn.mask_dst ||
                 ((insn.unit == U_LD) && (insn.nf != 3'd0) &&
                  (insn.mem_mode != MM_WHOLE) && (insn.mem_mode != MM_MASK));
  end

  // older producers and consumers of the new instruction's groups
  always_comb begin
    retire_mask = i_retire ? i_retire_oh : '0;
    writer = i_valid & ~i_complete & dst_valid_r & ~retire_mask;
    for (int unsigned w = 0; w < WINDOW; w++) begin
      for (int unsigned g = 0; g < GROUPS; g++) begin
        new_raw[g][w] = writer[w] && new_valid[g] &&
            overlap(new_base[g], new_end[g], dst_base_r[w], dst_end_r[w]);
      end
      new_waw[w] = writer[w] && new_dst_valid &&
          overlap(i_alloc_insn.dst.base, new_dst_end, dst_base_r[w], dst_end_r[w]);
      new_war[w] = 1'b0;
      for (int unsigned g = 0; g < GROUPS; g++) begin
        new_war[w] = new_war[w] ||
            (src_valid_r[w][g] &&
             overlap(i_alloc_insn.dst.base, new_dst_end, src_base_r[w][g], src_end_r[w][g]));
      end
      new_war[w] = new_war[w] && new_dst_valid && i_valid[w] && !i_all_issued[w] && !retire_mask[w];
    end
  end

  // read progress after an op issues
  always_comb begin
    for (int unsigned u = 0; u < UNITS; u++) begin
      for (int unsigned g = 0; g < SLOTS; g++) begin
        // the operand's own valid bit does not matter once the op has issued
        /* verilator lint_off UNUSEDSIGNAL */
        cand_src_t src;
        /* verilator lint_on UNUSEDSIGNAL */
        src = i_cand[u].src[g];
        if (i_last[u]) begin
          rd_after[u][g] = src.bound;
        end else if (src.whole || i_cand[u].mem) begin
          rd_after[u][g] = EGP_W'(src.base);
        end else if (src.part == 3'((4'd1 << src.shift) - 4'd1)) begin
          rd_after[u][g] = EGP_W'(src.eg) + EGP_W'(1'b1);
        end else begin
          rd_after[u][g] = EGP_W'(src.eg);
        end
      end
      rd_after[u][SLOT_V0] = i_last[u] ? EGP_W'(EGS_PER_REG) : '0;
    end
  end

  // read progress is recorded a cycle late, which only holds a younger writer back a cycle longer
  // and keeps the issue decision off the pointer enables
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      rd_issue_r <= '0;
    end else begin
      rd_issue_r <= i_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned u = 0; u < UNITS; u++) begin
      rd_tag_r[u] <= i_cand[u].tag;
    end
    rd_after_r <= rd_after;
  end

  // state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      src_valid_r <= '0;
      dst_valid_r <= '0;
      raw_r <= '0;
      waw_r <= '0;
      war_r <= '0;
    end else begin
      if (i_alloc) begin
        src_valid_r[i_alloc_tag] <= new_valid;
        dst_valid_r[i_alloc_tag] <= new_dst_valid;
        raw_r[i_alloc_tag] <= new_raw;
        waw_r[i_alloc_tag] <= new_waw;
        war_r[i_alloc_tag] <= new_war;
      end
      for (int unsigned w = 0; w < WINDOW; w++) begin
        if (retire_mask[w]) begin
          for (int unsigned t = 0; t < WINDOW; t++) begin
            for (int unsigned g = 0; g < GROUPS; g++) begin
              raw_r[t][g][w] <= 1'b0;
            end
            waw_r[t][w] <= 1'b0;
            war_r[t][w] <= 1'b0;
          end
          dst_valid_r[w] <= 1'b0;
          src_valid_r[w] <= '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      src_base_r <= '0;
      src_end_r  <= '0;
      rd_ptr_r   <= '0;
      dst_base_r <= '0;
      dst_end_r  <= '0;
      at_end_r   <= '0;
      wr_ptr_r   <= '0;
    end else begin
      if (i_alloc) begin
        src_base_r[i_alloc_tag] <= new_base;
        src_end_r[i_alloc_tag]  <= new_end;
        for (int unsigned g = 0; g < GROUPS; g++) begin
          rd_ptr_r[i_alloc_tag][g] <= EGP_W'(new_base[g]);
        end
        dst_base_r[i_alloc_tag] <= i_alloc_insn.dst.base;
        dst_end_r[i_alloc_tag]  <= new_dst_end;
        at_end_r[i_alloc_tag]   <= new_at_end;
        wr_ptr_r[i_alloc_tag]   <= EGP_W'(i_alloc_insn.dst.base);
      end

      // reads advance in the cycle after issue
      for (int unsigned u = 0; u < UNITS; u++) begin
        if (rd_issue_r[u]) begin
          rd_ptr_r[rd_tag_r[u]] <= rd_after_r[u];
        end
      end

      // writes advance on completed EGs
      for (int unsigned p = 0; p < VRF_WR_PORTS; p++) begin
        if (i_wr[p].valid && i_wr[p].dst.eg_done && !at_end_r[i_wr[p].tag]) begin
          wr_ptr_r[i_wr[p].tag] <= EGP_W'(i_wr[p].dst.eg) + EGP_W'(1'b1);
        end
      end
      for (int unsigned t = 0; t < WINDOW; t++) begin
        if (i_complete_set[t]) begin
          wr_ptr_r[t] <= dst_end_r[t];
        end
      end
    end
  end

  // readiness of each queue's next op
  always_comb begin
    for (int unsigned u = 0; u < UNITS; u++) begin
      // op payload fields play no part in the hazard checks
      /* verilator lint_off UNUSEDSIGNAL */
      cand_t cand;
      /* verilator lint_on UNUSEDSIGNAL */
      logic  blocked;
      logic  whole_blocked;
      logic  mask_blocked;
      vec_t  raw_row;
      cand = i_cand[u];
      blocked = 1'b0;
      whole_blocked = 1'b0;

      // read after write
      for (int unsigned s = 0; s < SLOTS; s++) begin
        raw_row = raw_r[cand.tag][s];
        if (cand.src[s].valid) begin
          for (int unsigned w = 0; w < WINDOW; w++) begin
            if (raw_row[w]) begin
              whole_blocked = whole_blocked || !i_complete[w];
              if (cand.src[s].whole) begin
                blocked = blocked || !i_complete[w];
              end else begin
                blocked = blocked || in_range(cand.src[s].eg, wr_ptr_r[w], dst_end_r[w]);
              end
            end
          end
        end
      end
      mask_blocked = cand.mask_src && |(raw_r[cand.tag][SLOT_V0] & ~i_complete);
      blocked = blocked || mask_blocked;
      whole_blocked = whole_blocked || mask_blocked;

      // write after write and write after read
      if (cand.dst.valid) begin
        for (int unsigned w = 0; w < WINDOW; w++) begin
          if (waw_r[cand.tag][w]) begin
            whole_blocked = whole_blocked || !i_complete[w];
            if (cand.dst.whole) begin
              blocked = blocked || !i_complete[w];
            end else begin
              blocked = blocked || in_range(cand.dst.eg, wr_ptr_r[w], dst_end_r[w]);
            end
          end
          if (war_r[cand.tag][w]) begin
            whole_blocked = whole_blocked || !i_all_issued[w];
            if (cand.dst.whole) begin
              blocked = blocked || !i_all_issued[w];
            end else begin
              for (int unsigned g = 0; g < GROUPS; g++) begin
                blocked = blocked ||
                    (src_valid_r[w][g] && in_range(cand.dst.eg, rd_ptr_r[w][g], src_end_r[w][g]));
              end
            end
          end
        end
      end
      o_ready[u] = cand.valid && !blocked;
      // every group taken whole, for an op whose EGs are not known early in the cycle
      o_ready_whole[u] = cand.valid && !whole_blocked;
      o_mask_ready[u] = cand.valid && !mask_blocked;
    end
  end

  // v0 as a mask is final once every older writer of it has completed
  always_comb begin
    for (int unsigned t = 0; t < WINDOW; t++) begin
      o_mask_final[t] = (raw_r[t][SLOT_V0] & ~i_complete) == '0;
      o_mask_final_next[t] = (raw_r[t][SLOT_V0] & ~(i_complete | i_complete_set)) == '0;
    end
  end

  assign o_alloc_mask_final = new_raw[SLOT_V0] == '0;

  // assertions

  // every older writer still in flight that overlaps a source group or the destination is recorded
  logic [WINDOW-1:0] raw_missing;
  logic [WINDOW-1:0] waw_missing;

  always_comb begin
    for (int unsigned t = 0; t < WINDOW; t++) begin
      raw_missing[t] = 1'b0;
      waw_missing[t] = 1'b0;
      for (int unsigned w = 0; w < WINDOW; w++) begin
        logic in_flight;
        in_flight = i_valid[t] && i_valid[w] && !i_complete[w] && dst_valid_r[w] &&
            ((TAG_W'(w) - i_retire_tag) < (TAG_W'(t) - i_retire_tag));
        for (int unsigned g = 0; g < GROUPS; g++) begin
          if (in_flight && src_valid_r[t][g] && !raw_r[t][g][w] && overlap(
                  src_base_r[t][g], src_end_r[t][g], dst_base_r[w], dst_end_r[w]
              )) begin
            raw_missing[t] = 1'b1;
          end
        end
        if (in_flight && dst_valid_r[t] && !waw_r[t][w] && overlap(
                dst_base_r[t], dst_end_r[t], dst_base_r[w], dst_end_r[w]
            )) begin
          waw_missing[t] = 1'b1;
        end
      end
    end
  end

  a_raw_recorded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) raw_missing == '0);
  a_waw_recorded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) waw_missing == '0);
  // written as one expression each, which the proof tools also read
  for (genvar u = 0; u < UNITS; u++) begin : g_rd_assert
    a_read_progress_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !rd_issue_r[u] || (i_valid[rd_tag_r[u]] && !(i_alloc && (i_alloc_tag == rd_tag_r[u]))));
  end
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_alloc || !i_valid[i_alloc_tag]);
  a_retire_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_retire || (i_valid[i_retire_tag] &&
                  (i_complete[i_retire_tag] || i_complete_set[i_retire_tag])));
  a_retire_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_retire_oh == (WINDOW'(1) << i_retire_tag));
  a_no_self_dep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_alloc || (!new_waw[i_alloc_tag] && !new_war[i_alloc_tag]));

endmodule
