module aly_window_issue
  import aly_pkg::*;
  import aly_window_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input logic i_block,

    // allocation
    input logic              i_alloc,
    input logic  [TAG_W-1:0] i_alloc_tag,
    input insn_t             i_alloc_insn,
    input logic              i_alloc_issues,

    // entries
    input  insn_t [WINDOW-1:0] i_entry_insn,
    input  logic  [WINDOW-1:0] i_valid,
    input  logic  [WINDOW-1:0] i_complete,
    input  logic  [WINDOW-1:0] i_all_issued,
    input  logic  [WINDOW-1:0] i_complete_set,
    input  logic               i_mem_done_valid,
    input  logic  [WINDOW-1:0] i_mem_clear,
    input  logic  [ TAG_W-1:0] i_head,
    input  logic  [WINDOW-1:0] i_head_oh,
    input  logic  [WINDOW-1:0][WINDOW-1:0] i_older,
    input  logic               i_retire,
    output logic  [WINDOW-1:0] o_issued_set,

    // register file
    output vrf_rd_t [VRF_RD_PORTS-1:0] o_rd,
    input  logic    [        VLEN-1:0] i_v0,
    input  logic    [        VLEN-1:0] i_v0_next,
    input  vrf_wr_t [VRF_WR_PORTS-1:0] i_wr,
    input  logic                       i_wr0_load,
    output logic                       o_wr0_free,

    // execution units
    output logic   [UNITS-1:0] o_valid,
    output eg_op_t [UNITS-1:0] o_op,
    input  logic   [UNITS-1:0] i_unit_ready,
    input  logic               i_mul_div_busy,
    input  logic               i_fpu_div_busy
);

  logic   [      UNITS-1:0]                   uq_push;
  logic   [      UNITS-1:0]                   alloc_load;
  logic   [      UNITS-1:0]                   seq_free;
  logic   [      UNITS-1:0]                   uq_pop;
  logic   [      UNITS-1:0]                   uq_valid;
  logic   [      UNITS-1:0][       TAG_W-1:0] uq_tag;
  cand_t  [      UNITS-1:0]                   cand;
  cand_t  [      UNITS-1:0]                   held;
  logic   [      UNITS-1:0]                   sb_ready;
  logic   [      UNITS-1:0]                   sb_ready_eg;
  logic   [      UNITS-1:0]                   sb_ready_whole;
  logic   [      UNITS-1:0]                   req;
  logic   [      UNITS-1:0]                   go;
  logic   [      UNITS-1:0]                   unit_ready;
  logic   [      UNITS-1:0]                   pre_req;
  logic   [      UNITS-1:0]                   port_fit;
  logic   [      UNITS-1:0][      PORT_W-1:0] port_base;
  logic   [      UNITS-1:0][      PORT_W-1:0] port_need;
  logic   [      UNITS-1:0][       UNITS-1:0] older;
  logic   [      UNITS-1:0]                   issue;
  logic   [      UNITS-1:0]                   drop;
  logic   [FIXED_UNITS-1:0]                   slot_ok;
  logic   [FIXED_UNITS-1:0][       LAT_W-1:0] lat;
  logic   [FIXED_UNITS-1:0][ FIXED_UNITS-1:0] fixed_older;
  eg_op_t [      UNITS-1:0]                   op;
  logic   [      UNITS-1:0]                   last;
  logic   [      UNITS-1:0]                   eg_done;
  logic   [      UNITS-1:0]                   active;
  logic   [      UNITS-1:0]                   jump;
  logic   [      UNITS-1:0][      CHUNKS-1:0] chunks;
  logic   [      UNITS-1:0]                   load_jump;
  logic   [      UNITS-1:0][     CHUNK_W-1:0] load_chunk;
  logic   [      UNITS-1:0]                   hollow;
  logic   [      UNITS-1:0]                   known;
  // only the memory queue's bit is read, by an assertion on the chunk summary
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [      UNITS-1:0]                   mask_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   [     WINDOW-1:0]                   mask_final;
  logic   [     WINDOW-1:0]                   mask_final_next;
  logic                                       alloc_mask_final;
  logic                                       alloc_final;
  logic   [      UNITS-1:0][MAX_ELEMS_EG-1:0] elem_en;
  logic   [      UNITS-1:0][MAX_ELEMS_EG-1:0] mask_bits;

  // a head that retires on its memory completion no longer counts as a v0 writer in that cycle,
  // though its last write may still be in this cycle's v0 update, which the allocation's summary
  // from v0 misses; such a mask is taken as final only from the next cycle
  assign alloc_final = alloc_mask_final && !i_mem_done_valid;

  // queue of each new instruction
  // a memory access allocated into an empty queue goes straight to the candidate register, a
  // cycle ahead of the queue
  always_comb begin
    logic [2:0] queue;
    queue = unit_queue(i_alloc_insn.unit);
    for (int unsigned u = 0; u < UNITS; u++) begin
      alloc_load[u] = (u == UQ_MEM) && i_alloc && i_alloc_issues && (queue == 3'(u)) &&
          !uq_valid[u] && seq_free[u] &&
          (!i_alloc_insn.mask_src || alloc_final);
      uq_push[u] = i_alloc && i_alloc_issues && (queue == 3'(u)) && !alloc_load[u];
    end
  end

  // an instruction has issued with its last op
  always_comb begin
    o_issued_set = '0;
    for (int unsigned u = 0; u < UNITS; u++) begin
      if (issue[u] && last[u]) begin
        o_issued_set[cand[u].tag] = 1'b1;
      end
    end
  end

  // issue queues and op sequencers
  for (genvar u = 0; u < UNITS; u++) begin : g_queue
    aly_window_uq u_queue (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_flush   (i_flush),
        .i_push    (uq_push[u]),
        .i_push_tag(i_alloc_tag),
        .i_pop     (uq_pop[u]),
        .o_valid   (uq_valid[u]),
        .o_tag     (uq_tag[u])
    );

    aly_issue_seq u_seq (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_flush      (i_flush),
        .i_load_valid (uq_valid[u]),
        .i_load_tag   (uq_tag[u]),
        .i_load_insn  (i_entry_insn[uq_tag[u]]),
        .o_load_pop   (uq_pop[u]),
        .i_alloc_load (alloc_load[u]),
        .i_alloc_tag  (i_alloc_tag),
        .i_alloc_insn (i_alloc_insn),
        .o_free       (seq_free[u]),
        .i_cand_insn  (i_entry_insn[cand[u].tag]),
        .i_issue      (issue[u]),
        .i_drop       (drop[u]),
        .i_chunks     (chunks[u]),
        .i_known      (known[u]),
        .i_load_jump  (load_jump[u]),
        .i_load_chunk (load_chunk[u]),
        .o_held       (held[u]),
        .o_cand       (cand[u]),
        .o_jump       (jump[u]),
        .o_active     (active[u]),
        .o_last       (last[u]),
        .o_eg_done    (eg_done[u])
    );

    aly_window_elem u_elem (
        .i_kidx     (cand[u].kidx),
        .i_wsew     (cand[u].wsew),
        .i_bits     (cand[u].bits),
        .i_evl      (cand[u].evl),
        .i_vstart   (cand[u].vstart),
        .i_vm       (cand[u].vm || v0_operand(cand[u].unit, cand[u].func)),
        .i_v0       (i_v0),
        .o_elem_en  (elem_en[u]),
        .o_mask_bits(mask_bits[u])
    );

    // memory accesses pass over chunks without an active element
    if (u == UQ_MEM) begin : g_skip
      insn_t               load_insn;
      logic  [ CHUNKS-1:0] cand_chunks;
      logic  [ CHUNKS-1:0] load_chunks;
      logic  [ CHUNKS-1:0] chunks_r;
      logic                chunks_ok_r;
      logic                from_alloc;
      logic                head_final;
      logic  [ CHUNKS-1:0] alloc_chunks;
      logic  [ CHUNKS-1:0] head_chunks;
      logic                head_jump_r;
      logic  [  TAG_W-1:0] head_tag_r;
      logic  [CHUNK_W-1:0] head_chunk_r;

      // the issue decision and the next chunk come from a registered summary of the candidate's
      // chunks, so v0 reaches no read request and no candidate field in its own cycle; it is
      // taken from the v0 of the next cycle and counts when the mask is final in that cycle,
      // the cycle in which the raw v0 would have served
      assign load_insn = i_entry_insn[uq_tag[u]];

      aly_window_skip u_skip (
          .i_wsew  (held[u].wsew),
          .i_below (elems_below(held[u].evl)),
          .i_vstart(held[u].vstart),
          .i_vm    (held[u].vm),
          .i_v0    (i_v0_next),
          .o_chunks(cand_chunks)
      );

      aly_window_skip u_load_skip (
          .i_wsew  (mem_span_sew(load_insn)),
          .i_below (mem_span_below(load_insn)),
          .i_vstart(load_insn.vstart),
          .i_vm    (load_insn.vm),
          .i_v0    (i_v0_next),
          .o_chunks(load_chunks)
      );

      always_ff @(posedge i_clk) begin
        if (!i_rst_n || i_flush) begin
          chunks_ok_r <= 1'b0;
        end else if (uq_pop[u]) begin
          chunks_ok_r <= !load_insn.mask_src || mask_final_next[uq_tag[u]];
        end else if (alloc_load[u]) begin
          chunks_ok_r <= 1'b1;
        end else if (held[u].valid && !(issue[u] && last[u]) && !drop[u]) begin
          chunks_ok_r <= !held[u].mask_src || mask_final_next[held[u].tag];
        end else begin
          chunks_ok_r <= 1'b0;
        end
      end

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          chunks_r <= '0;
        end else if (uq_pop[u]) begin
          chunks_r <= load_chunks;
        end else if (alloc_load[u]) begin
          chunks_r <= alloc_chunks;
        end else begin
          chunks_r <= cand_chunks;
        end
      end

      assign known[u]  = chunks_ok_r;
      assign chunks[u] = chunks_r;

      // first active chunk of the instruction that the queue offers next, a cycle before its load:
      // the head that stays, else the instruction allocated into this queue now; it counts only
      // under a final mask, which no younger instruction can change before this one has read it
      // both summaries are formed ahead of the pop, which is known late in the cycle, and the
      // head's own is the load summary, equal to the raw v0's under a final mask
      assign from_alloc = !uq_valid[u] || uq_pop[u];
      assign head_final = from_alloc ? alloc_final : mask_final[uq_tag[u]];
      assign head_chunks = from_alloc ? alloc_chunks : load_chunks;

      aly_window_skip u_head_skip (
          .i_wsew  (mem_span_sew(i_alloc_insn)),
          .i_below (mem_span_below(i_alloc_insn)),
          .i_vstart(i_alloc_insn.vstart),
          .i_vm    (i_alloc_insn.vm),
          .i_v0    (i_v0),
          .o_chunks(alloc_chunks)
      );

      always_ff @(posedge i_clk) begin
        if (!i_rst_n || i_flush) begin
          head_jump_r <= 1'b0;
        end else begin
          head_jump_r <= (!from_alloc || uq_push[u]) && head_final &&
              (lowest_chunk(head_chunks) != '0);
        end
        head_tag_r   <= from_alloc ? i_alloc_tag : uq_tag[u];
        head_chunk_r <= lowest_chunk(head_chunks);
      end

      assign load_jump[u]  = head_jump_r && head_tag_r == uq_tag[u];
      assign load_chunk[u] = head_chunk_r;

      // the summary agrees with the raw v0 whenever it counts
      logic  [ CHUNKS-1:0] live_chunks;

      aly_window_skip u_check_skip (
          .i_wsew  (held[u].wsew),
          .i_below (elems_below(held[u].evl)),
          .i_vstart(held[u].vstart),
          .i_vm    (held[u].vm),
          .i_v0    (i_v0),
          .o_chunks(live_chunks)
      );

      a_chunks_current :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(cand[u].valid && chunks_ok_r) || (chunks_r == live_chunks));
      a_chunk_enables :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(cand[u].valid && chunks_ok_r) || (active[u] == (elem_en[u] != '0)));
      a_mask_ready_summary :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(cand[u].valid && mask_ready[u]) || chunks_ok_r);
    end else begin : g_no_skip
      // ops of the other queues are never passed over, so v0 stays off their issue decision
      assign known[u]      = 1'b1;
      assign chunks[u]     = '1;
      assign load_jump[u]  = 1'b0;
      assign load_chunk[u] = '0;
    end
  end

  aly_scoreboard u_scoreboard (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_flush           (i_flush),
      .i_alloc           (i_alloc),
      .i_alloc_tag       (i_alloc_tag),
      .i_alloc_insn      (i_alloc_insn),
      .i_alloc_issues    (i_alloc_issues),
      .i_valid           (i_valid),
      .i_complete        (i_complete),
      .i_all_issued      (i_all_issued),
      .i_complete_set    (i_complete_set),
      .i_wr              (i_wr),
      .i_issue           (issue),
      .i_cand            (held),
      .i_last            (last),
      .i_retire          (i_retire),
      .i_retire_tag      (i_head),
      .i_retire_oh       (i_head_oh),
      .o_ready           (sb_ready_eg),
      .o_ready_whole     (sb_ready_whole),
      .o_mask_ready      (mask_ready),
      .o_mask_final      (mask_final),
      .o_mask_final_next (mask_final_next),
      .o_alloc_mask_final(alloc_mask_final)
  );

  // issue decision
  // The scoreboard checks the EGs of the held candidate. An op offered at a jump is checked with
  // its groups taken whole instead, to keep the encoder out of the EG compares; if a producer
  // still owes one of them, the held candidate moves to the jump and waits on its own EGs.
  always_comb begin
    for (int unsigned u = 0; u < UNITS; u++) begin
      logic barrier_ok;
      barrier_ok = (u == UQ_MEM) || i_mem_clear[cand[u].tag];

      pre_req[u] = cand[u].valid && barrier_ok && !i_block && !i_complete[cand[u].tag];

      // a memory op issues only with an active element, or as the lone op of an empty access
      hollow[u] = cand[u].mem && !cand[u].lone && !active[u];
      sb_ready[u] = jump[u] ? sb_ready_whole[u] : sb_ready_eg[u];
      req[u] = pre_req[u] && sb_ready[u] && !hollow[u];
      go[u] = req[u] && unit_ready[u];
      drop[u] = cand[u].valid && i_complete[cand[u].tag];
      port_need[u] = PORT_W'(cand[u].src[SLOT_VS1].valid) + PORT_W'(cand[u].src[SLOT_VS2].valid) +
                     PORT_W'(cand[u].src[SLOT_VD].valid);
      for (int unsigned v = 0; v < UNITS; v++) begin
        older[u][v] = (v != u) && i_older[cand[u].tag][cand[v].tag];
      end
    end
    for (int unsigned u = 0; u < FIXED_UNITS; u++) begin
      for (int unsigned v = 0; v < FIXED_UNITS; v++) begin
        fixed_older[u][v] = older[u][v];
      end
    end
  end

  // latencies and the divider's hold come from the held candidate, a register
  assign lat[UQ_ALU] = LAT_W'(LAT_ALU);
  assign lat[UQ_MUL] = LAT_W'(mul_latency(held[UQ_MUL].func, held[UQ_MUL].sew));
  assign lat[UQ_FPU] = LAT_W'(fpu_latency(held[UQ_FPU].func, held[UQ_FPU].sew));

  always_comb begin
    unit_ready = i_unit_ready;
    unit_ready[UQ_MUL] = i_unit_ready[UQ_MUL] &&
        !(i_mul_div_busy && mul_is_div(held[UQ_MUL].func));
    unit_ready[UQ_FPU] = i_unit_ready[UQ_FPU] &&
        !(i_fpu_div_busy && fpu_is_div(held[UQ_FPU].func));
  end

  aly_wresv u_wresv (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_flush   (i_flush),
      .i_req     (go[FIXED_UNITS-1:0]),
      .i_lat     (lat),
      .i_older   (fixed_older),
      .i_issue   (issue[FIXED_UNITS-1:0]),
      .i_wr_valid(i_wr[0].valid && !i_wr0_load),
      .i_load_wr (i_wr0_load),
      .o_slot_ok (slot_ok),
      .o_free    (o_wr0_free)
  );

  // read ports are placed from registered state alone, before the hazard checks and the units'
  // ready signals are known, so the read addresses leave early in the cycle; an older queue that
  // then stalls leaves its ports idle
  aly_rdport_alloc u_rdport_alloc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (pre_req),
      .i_ports(port_need),
      .i_older(older),
      .o_grant(port_fit),
      .o_base (port_base)
  );

  always_comb begin
    for (int unsigned u = 0; u < UNITS; u++) begin
      issue[u] = go[u] && port_fit[u] && ((u >= FIXED_UNITS) || slot_ok[u]);
    end
  end

  // EG ops
  always_comb begin
    for (int unsigned u = 0; u < UNITS; u++) begin
      logic [PORT_W-1:0] next_port;
      op[u] = '0;
      op[u].tag = cand[u].tag;
      // memory ops carry their chunk, the fields of a chunk follow each other from field 0
      op[u].idx = cand[u].mem ? cand[u].kidx : cand[u].idx;
      op[u].first = cand[u].fresh;
      op[u].last = last[u];
      op[u].unit = cand[u].unit;
      op[u].func = cand[u].func;
      op[u].sew = cand[u].sew;
      op[u].lmul = cand[u].lmul;
      op[u].ext_log2 = cand[u].ext_log2;
      op[u].vxrm = cand[u].vxrm;
      op[u].frm = cand[u].frm;
      op[u].vm = cand[u].vm;
      op[u].scalar = cand[u].scalar;
      op[u].scalar2 = cand[u].scalar2;
      op[u].elem_en = elem_en[u];
      op[u].mask_bits = mask_bits[u];
      op[u].wr = cand[u].dst.valid;
      op[u].dst.eg = cand[u].dst.eg;
      op[u].dst.mode = cand[u].dst.mode;
      op[u].dst.half = cand[u].dst.half;
      op[u].dst.midx = cand[u].dst.midx;
      op[u].dst.eg_done = eg_done[u];
      op[u].vl = cand[u].vl;
      op[u].vstart = cand[u].vstart;
      op[u].mem_mode = cand[u].mem_mode;
      op[u].mem_eew = cand[u].mem_eew;
      op[u].idx_eew = cand[u].idx_eew;
      op[u].nf = cand[u].nf;

      // operands take consecutive ports from the queue's base
      next_port = port_base[u];
      op[u].opa.valid = cand[u].src[SLOT_VS2].valid;
      op[u].opa.port = next_port;
      next_port = next_port + PORT_W'(cand[u].src[SLOT_VS2].valid);
      op[u].opb.valid = cand[u].src[SLOT_VS1].valid;
      op[u].opb.port = next_port;
      next_port = next_port + PORT_W'(cand[u].src[SLOT_VS1].valid);
      op[u].opc.valid = cand[u].src[SLOT_VD].valid;
      op[u].opc.port = next_port;
    end
  end

  // read requests
  // a port carries its placed read whether or not the op then issues, so that no input of the
  // window reaches it; the register file reads every port in every cycle
  always_comb begin
    o_rd = '0;
    for (int unsigned u = 0; u < UNITS; u++) begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        opnd_sel_t sel;
        case (s)
          SLOT_VS1: sel = op[u].opb;
          SLOT_VS2: sel = op[u].opa;
          default:  sel = op[u].opc;
        endcase
        if (port_fit[u] && sel.valid) begin
          o_rd[sel.port].valid = 1'b1;
          o_rd[sel.port].eg = cand[u].src[s].eg;
          o_rd[sel.port].spread = cand[u].src[s].shift;
          o_rd[sel.port].part = cand[u].src[s].part;
        end
      end
    end
  end

  assign o_valid = issue;
  assign o_op = op;

  // assertions, one expression each, which the proof tools also read

  // an instruction whose first op has issued and whose last has not, per unit
  logic [UNITS-1:0]            seq_open_r;
  logic [UNITS-1:0][TAG_W-1:0] seq_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      seq_open_r <= '0;
    end else begin
      for (int unsigned u = 0; u < UNITS; u++) begin
        if (issue[u]) begin
          seq_open_r[u] <= !last[u];
        end else if (drop[u]) begin
          seq_open_r[u] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned u = 0; u < UNITS; u++) begin
      if (issue[u]) begin
        seq_tag_r[u] <= cand[u].tag;
      end
    end
  end

  for (genvar u = 0; u < UNITS; u++) begin : g_issue_assert
    // each unit gets the ops of one instruction back to back, from its first op to its last
    a_ops_back_to_back :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !issue[u] || (cand[u].fresh ? !seq_open_r[u] :
                    (seq_open_r[u] && (seq_tag_r[u] == cand[u].tag))));
    a_issue_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !issue[u] || (cand[u].valid && sb_ready[u] && i_valid[cand[u].tag] &&
                    !i_complete[cand[u].tag]));
    // a permutation is never left with its ops half sent, which its FP sum would wait on
    if (u == UQ_PERM) begin : g_perm_whole
      a_perm_no_drop_open :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) !(drop[u] && seq_open_r[u]));
    end
    if (u != UQ_MEM) begin : g_barrier
      a_issue_barrier :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !issue[u] || i_mem_clear[cand[u].tag]);
    end
  end

endmodule
