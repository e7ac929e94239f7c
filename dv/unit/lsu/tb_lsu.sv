module tb_lsu;
  import aly_pkg::*;

  localparam logic [PA_WIDTH-1:0] TCM_BASE = 40'h00_1000_0000;
  localparam longint unsigned TCM_SIZE = 131072;
  localparam longint unsigned AXI_BASE = 64'h2000_0000;
  localparam longint unsigned AXI_SIZE = 65536;
  localparam longint unsigned AXI_ERR_BASE = 64'h2000_8000;
  localparam longint unsigned AXI_ERR_SIZE = 4096;
  localparam int unsigned BATCH_TIMEOUT = 40000;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  // dut connections
  logic                                          op_valid;
  eg_op_t                                        op;
  logic                                          op_ready;
  logic       [VRF_RD_PORTS-1:0][      EG_W-1:0] rd_data;
  vrf_wr_t                                       wr;
  logic                                          wr_gnt;
  logic                                          gnt_en;
  vrf_wr_t                                       wr_pair;
  logic                                          pair_gnt;
  logic                                          wr0_free;
  done_t                                         done;
  logic                                          checked_valid;
  logic       [       TAG_W-1:0]                 checked_tag;
  logic       [      WINDOW-1:0]                 mem_clear;
  logic       [      WINDOW-1:0]                 store_chainable;
  logic       [      WINDOW-1:0]                 store_chain;
  logic                                          flush;
  logic       [ PMP_REGIONS-1:0][           7:0] pmp_cfg;
  logic       [ PMP_REGIONS-1:0][PMP_ADDR_W-1:0] pmp_addr;
  logic       [             1:0]                 priv;
  tcm_req_t   [   TCM_BANKS-1:0]                 tcm_req;
  logic       [   TCM_BANKS-1:0]                 tcm_ready;
  tcm_rsp_t   [   TCM_BANKS-1:0]                 tcm_rsp;
  logic                                          ar_valid;
  logic                                          ar_ready;
  axi_areq_t                                     ar;
  logic                                          r_valid;
  logic                                          r_ready;
  axi_rrsp_t                                     r;
  logic                                          aw_valid;
  logic                                          aw_ready;
  axi_areq_t                                     aw;
  logic                                          w_valid;
  logic                                          w_ready;
  axi_wreq_t                                     w;
  logic                                          b_valid;
  logic                                          b_ready;
  axi_err_e                                      b_err;
  logic                                          axi_abort;
  mem_ctrl_t                                     ctrl;
  mem_event_t                                    event_out;
  logic                                          store_busy;
  logic                                          oldest_valid;
  logic       [       TAG_W-1:0]                 oldest_tag;
  logic                                          found;
  logic       [       TAG_W-1:0]                 found_tag;
  fault_src_e                                    found_src;
  logic                                          found_store;

  assign wr_gnt = wr.valid && gnt_en;
  assign pair_gnt = wr_gnt && wr_pair.valid && wr0_free;

  aly_lsu #(
      .TCM_BASE(TCM_BASE)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_op_valid     (op_valid),
      .i_op           (op),
      .o_op_ready     (op_ready),
      .i_rd_data      (rd_data),
      .o_wr           (wr),
      .i_wr_gnt       (wr_gnt),
      .o_wr_pair      (wr_pair),
      .i_wr_pair_gnt  (pair_gnt),
      .o_done         (done),
      .o_checked_valid(checked_valid),
      .o_checked_tag  (checked_tag),
      .o_fault_found      (found),
      .o_fault_found_tag  (found_tag),
      .o_fault_found_src  (found_src),
      .o_fault_found_store(found_store),
      .i_mem_clear    (mem_clear),
      .o_store_chainable(store_chainable),
      .i_store_chain  (store_chain),
      .i_oldest_valid (oldest_valid),
      .i_oldest_tag   (oldest_tag),
      .i_flush        (flush),
      .i_pmp_cfg      (pmp_cfg),
      .i_pmp_addr     (pmp_addr),
      .i_priv         (priv),
      .o_tcm_req      (tcm_req),
      .i_tcm_ready    (tcm_ready),
      .i_tcm_rsp      (tcm_rsp),
      .o_ar_valid     (ar_valid),
      .i_ar_ready     (ar_ready),
      .o_ar           (ar),
      .i_ar_refused   (1'b0),
      .i_r_valid      (r_valid),
      .o_r_ready      (r_ready),
      .i_r            (r),
      .o_aw_valid     (aw_valid),
      .i_aw_ready     (aw_ready),
      .o_aw           (aw),
      .i_aw_refused   (1'b0),
      .o_w_valid      (w_valid),
      .i_w_ready      (w_ready),
      .o_w            (w),
      .i_b_valid      (b_valid),
      .o_b_ready      (b_ready),
      .i_b_err        (b_err),
      .i_b_refused    (1'b0),
      .i_axi_quarantine(1'b0),
      .o_axi_abort    (axi_abort),
      .o_axi_abort_fill(),
      .i_ctrl         (ctrl),
      .o_event        (event_out),
      .o_store_busy   (store_busy)
  );

  // memories: the models the dut talks to, and the reference copies
  byte unsigned               tcm_mem            [  TCM_SIZE];
  byte unsigned               ref_tcm            [  TCM_SIZE];
  bit                         ecc_bad            [TCM_SIZE/8];
  bit                         ecc_bad_model      [TCM_SIZE/8];
  byte unsigned               axi_mem            [  AXI_SIZE];
  byte unsigned               ref_axi            [  AXI_SIZE];
  logic            [EG_W-1:0] vrf                [   NUM_EGS];
  logic            [EG_W-1:0] ref_vrf            [   NUM_EGS];

  int unsigned                errors = 0;
  bit                         debug = 1'b0;
  bit                         verbose = 1'b0;
  longint unsigned            watch = 0;
  int unsigned                checks = 0;
  longint unsigned            cycle = 0;
  int unsigned                tcm_ready_pct = 80;
  int unsigned                gnt_pct = 60;
  // write port 0 left free by the fixed pipes: 0 at random, 1 always, 2 never, 3 every other cycle
  int unsigned                wr0_mode = 0;
  int unsigned                pair_writes = 0;
  int unsigned                issue_pct = 80;

  function automatic void fail(string msg);
    errors++;
    if (errors < 20) $display("ERROR @%0d: %s", cycle, msg);
  endfunction

  // one vector memory instruction as the window sees it
  class insn_c;
    bit              store;
    mem_mode_e       mode;
    int unsigned     eew;
    int unsigned     ieew;
    int unsigned     nf;
    int unsigned     dregs;
    int unsigned     vl;
    int unsigned     vstart;
    bit              vm;
    longint unsigned base;
    longint unsigned stride;
    int unsigned     vd;
    int unsigned     vs2;
    int unsigned     tag;
    bit              cancelled;
    bit              checked;
    bit              found;
    eg_op_t          ops          [$];
    int unsigned     next_wr;
    bit              exp_fault;
    bit              exp_trim;
    int unsigned     exp_elem;
    cause_e          exp_cause;
    longint unsigned exp_tval;
    bit              seen_done;
    longint unsigned issue_cycle;
    longint unsigned done_cycle;
    // a watchdog run: any first element not performed is accepted and checked afterwards
    bit              wdog;
    bit              got_fault;
    int unsigned     got_elem;
    bit              got_watchdog;
    int unsigned     got_written;
    bit              oldest_seen;
    longint unsigned oldest_cycle;
    // field of the op last handed to the pipe, counted as the window sends fields in a row
    int              sent_chunk = -1;
    int unsigned     sent_field;
  endclass

  insn_c           inflight          [$];
  eg_op_t          op_queue          [$];
  insn_c           op_owner          [$];
  int unsigned     next_tag = 0;
  int unsigned     flush_wait = 0;
  int unsigned     flush_recent = 0;
  bit              hold_clear = 1'b0;
  int unsigned     fake_oldest = 0;
  bit              axi_loose = 1'b0;
  longint unsigned wdog_worst = 0;

  // reference helpers
  function automatic bit v0_bit(int unsigned e);
    return ref_vrf[e/256][e%256];
  endfunction

  function automatic int unsigned elem_count(insn_c x);
    int unsigned eb;
    eb = 1 << x.eew;
    if (x.mode == MM_WHOLE) return (x.nf + 1) * 64 / eb;
    if (x.mode == MM_MASK) return (x.vl + 7) / 8;
    return x.vl;
  endfunction

  function automatic int unsigned field_count(insn_c x);
    if (x.mode == MM_WHOLE || x.mode == MM_MASK) return 1;
    return x.nf + 1;
  endfunction

  function automatic bit indexed(insn_c x);
    return x.mode == MM_IDX_ORD || x.mode == MM_IDX_UNORD;
  endfunction

  function automatic byte unsigned vreg_byte(int unsigned reg_base, longint unsigned byte_index);
    longint unsigned pos;
    pos = longint'(reg_base) * 64 + byte_index;
    return ref_vrf[pos/32][(pos%32)*8+:8];
  endfunction

  function automatic longint unsigned elem_addr(insn_c x, int unsigned e, int unsigned f);
    longint unsigned eb;
    longint unsigned index;
    eb = 1 << x.eew;
    case (x.mode)
      MM_STRIDE: return x.base + longint'(e) * x.stride + f * eb;
      MM_IDX_ORD, MM_IDX_UNORD: begin
        index = 0;
        for (int b = 0; b < (1 << x.ieew); b++) begin
          index |= longint'(vreg_byte(x.vs2, longint'(e) * (1 << x.ieew) + b)) << (8 * b);
        end
        return x.base + index + f * eb;
      end
      default:   return x.base + longint'(e) * (field_count(x)) * eb + f * eb;
    endcase
  endfunction

  function automatic bit pmp_allows(longint unsigned a, int unsigned n, bit write);
    for (int r = 0; r < PMP_REGIONS; r++) begin
      logic            [1:0] kind;
      longint unsigned       lo;
      longint unsigned       hi;
      int unsigned           ones;
      bit                    any;
      bit                    all;
      kind = pmp_cfg[r][4:3];
      if (kind == 2'd0) continue;
      if (kind == 2'd1) begin
        lo = (r == 0) ? 0 : longint'(pmp_addr[r-1]) << 2;
        hi = longint'(pmp_addr[r]) << 2;
      end else if (kind == 2'd2) begin
        lo = longint'(pmp_addr[r]) << 2;
        hi = lo + 4;
      end else begin
        ones = 0;
        while (ones < PMP_ADDR_W && pmp_addr[r][ones]) ones++;
        lo = (longint'(pmp_addr[r]) >> (ones + 1)) << (ones + 3);
        hi = lo + (64'd1 << (ones + 3));
      end
      any = 1'b0;
      all = 1'b1;
      for (int b = 0; b < n; b++) begin
        if (a + b >= lo && a + b < hi) any = 1'b1;
        else all = 1'b0;
      end
      if (any) begin
        if (!all) return 1'b0;
        if (priv == 2'd3 && !pmp_cfg[r][7]) return 1'b1;
        return write ? pmp_cfg[r][1] : pmp_cfg[r][0];
      end
    end
    return priv == 2'd3;
  endfunction

  function automatic bit in_tcm(longint unsigned a);
    return a >= TCM_BASE && a < TCM_BASE + TCM_SIZE;
  endfunction

  function automatic bit in_axi(longint unsigned a);
    return a >= AXI_BASE && a < AXI_BASE + AXI_SIZE;
  endfunction

  function automatic bit axi_bad(longint unsigned a);
    return a >= AXI_ERR_BASE && a < AXI_ERR_BASE + AXI_ERR_SIZE;
  endfunction

  // a unit-stride store merges the active bytes of one 32-byte group into each word
  function automatic bit store_full_word(insn_c x, int unsigned e, longint unsigned a);
    int unsigned eb;
    int unsigned chunk;
    longint unsigned word;
    eb = 1 << x.eew;
    if (!(x.mode == MM_WHOLE || x.mode == MM_MASK ||
          ((x.mode == MM_UNIT || x.mode == MM_FOF) && x.nf == 0))) begin
      // a segment store merges its own fields into each word
      if (x.nf != 0) begin
        longint unsigned first;
        first = elem_addr(x, e, 0);
        word  = a & ~64'h7;
        return word >= first && word + 8 <= first + field_count(x) * eb;
      end
      return eb == 8;
    end
    chunk = e * eb / 32;
    word  = a & ~64'h7;
    for (int b = 0; b < 8; b++) begin
      longint unsigned byte_addr;
      longint unsigned offset;
      int unsigned     elem;
      byte_addr = word + b;
      if (byte_addr < x.base) return 1'b0;
      offset = byte_addr - x.base;
      elem   = int'(offset / eb);
      if (elem / (32 / eb) != chunk) return 1'b0;
      if (elem < x.vstart || elem >= elem_count(x)) return 1'b0;
      if (!x.vm && !v0_bit(elem)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // architectural execution in element order, stopping at the first fault
  function automatic void ref_run(insn_c x);
    int unsigned eb;
    int unsigned evl;
    int unsigned fields;
    eb          = 1 << x.eew;
    evl         = elem_count(x);
    fields      = field_count(x);
    x.exp_fault = 1'b0;
    x.exp_trim  = 1'b0;
    for (int unsigned e = x.vstart; e < evl; e++) begin
      bit              bad;
      int unsigned     bad_field;
      cause_e          cause;
      longint unsigned tval;
      if (!x.vm && !v0_bit(e)) continue;
      // every field is checked on its own, the fields before the first failing one are performed
      bad       = 1'b0;
      bad_field = 0;
      for (int unsigned f = 0; f < fields && !bad; f++) begin
        longint unsigned a;
        a    = elem_addr(x, e, f);
        tval = a;
        bad_field = f;
        if (a % eb != 0) begin
          bad   = 1'b1;
          cause = x.store ? CAUSE_STORE_MISALIGN : CAUSE_LOAD_MISALIGN;
        end else if ((a >> PA_WIDTH) != 0 || ((a + eb - 1) >> PA_WIDTH) != 0 || !pmp_allows(
                a, eb, x.store
            )) begin
          bad   = 1'b1;
          cause = x.store ? CAUSE_STORE_ACCESS : CAUSE_LOAD_ACCESS;
        end else if (in_tcm(a) && ecc_bad[(a-TCM_BASE)/8] && (!x.store || !store_full_word(x, e, a))) begin
          bad       = 1'b1;
          bad_field = f;
          cause     = x.store ? CAUSE_STORE_ACCESS : CAUSE_LOAD_ACCESS;
        end else if (in_axi(a) && axi_bad(a)) begin
          bad       = 1'b1;
          bad_field = f;
          cause     = x.store ? CAUSE_STORE_ACCESS : CAUSE_LOAD_ACCESS;
        end
      end
      if (bad) begin
        for (int unsigned f = 0; f < bad_field; f++) ref_field(x, e, f);
      end
      if (bad) begin
        if (x.mode == MM_FOF && e != 0) begin
          x.exp_trim = 1'b1;
        end else begin
          x.exp_fault = 1'b1;
          x.exp_cause = cause;
          x.exp_tval  = tval;
        end
        x.exp_elem = e;
        return;
      end
      for (int unsigned f = 0; f < fields; f++) ref_field(x, e, f);
    end
  endfunction

  // one field of one element, performed in the reference copies
  function automatic void ref_field(insn_c x, int unsigned e, int unsigned f);
    int unsigned     eb;
    longint unsigned a;
    eb = 1 << x.eew;
    a  = elem_addr(x, e, f);
    for (int b = 0; b < eb; b++) begin
      if (x.store) begin
        byte unsigned value;
        value = vreg_byte(x.vd + f * x.dregs, longint'(e) * eb + b);
        if (in_tcm(a)) begin
          ref_tcm[a-TCM_BASE+b] = value;
        end else if (in_axi(a)) begin
          ref_axi[a-AXI_BASE+b] = value;
        end
      end else begin
        byte unsigned    value;
        longint unsigned pos;
        value = 8'h00;
        if (in_tcm(a)) value = ref_tcm[a-TCM_BASE+b];
        else if (in_axi(a)) value = ref_axi[a-AXI_BASE+b];
        pos = longint'(x.vd + f * x.dregs) * 64 + longint'(e) * eb + b;
        ref_vrf[pos/32][(pos%32)*8+:8] = value;
      end
    end
    if (x.store && in_tcm(a) && store_full_word(x, e, a)) ecc_bad[(a-TCM_BASE)/8] = 1'b0;
  endfunction

  // EG ops in the window's order: ops carry their chunk, and every access leaves out chunks
  // without an active element, or sends only field 0 of chunk 0 when none is active
  function automatic void make_ops(insn_c x);
    int unsigned eb;
    int unsigned ib;
    int unsigned wide;
    int unsigned chunk_elems;
    int unsigned evl;
    int unsigned chunks;
    int unsigned fields;
    int unsigned i;
    bit          sent         [$];
    int          next_sent    [$];
    bit          none;
    eb          = 1 << x.eew;
    ib          = 1 << x.ieew;
    wide        = (indexed(x) && ib > eb) ? ib : eb;
    chunk_elems = 32 / wide;
    evl         = elem_count(x);
    chunks      = (evl + chunk_elems - 1) / chunk_elems;
    if (chunks == 0) chunks = 1;
    fields = field_count(x);
    i      = 0;
    x.ops.delete();
    for (int unsigned c = 0; c < chunks; c++) begin
      bit any;
      any = 1'b0;
      for (int unsigned j = 0; j < chunk_elems; j++) begin
        int unsigned e;
        e = c * chunk_elems + j;
        if (e >= x.vstart && e < evl && (x.vm || v0_bit(e))) any = 1'b1;
      end
      sent.push_back(any);
    end
    none = 1'b1;
    foreach (sent[c]) if (sent[c]) none = 1'b0;
    if (none) sent[0] = 1'b1;
    for (int unsigned c = 0; c < chunks; c++) next_sent.push_back(-1);
    for (int c = int'(chunks) - 2; c >= 0; c--) begin
      next_sent[c] = sent[c+1] ? c + 1 : next_sent[c+1];
    end
    for (int unsigned c = 0; c < chunks; c++) begin
      bit only;
      if (!sent[c]) continue;
      only = none;
      for (int unsigned f = 0; f < fields; f++) begin
        eg_op_t o;
        int unsigned reg_base;
        int unsigned ports[3];
        int unsigned at;
        if (only && f != 0) break;
        o          = '0;
        o.tag      = TAG_W'(x.tag);
        o.idx      = OPI_W'(c);
        o.first    = i == 0;
        o.last     = next_sent[c] < 0 && (f == fields - 1 || only);
        o.unit     = x.store ? U_ST : U_LD;
        o.sew      = sew_e'(x.eew);
        o.vm       = x.vm;
        o.scalar   = x.base;
        o.scalar2  = x.stride;
        o.wr       = !x.store;
        o.vl       = VL_W'(x.vl);
        o.vstart   = VL_W'(x.vstart);
        o.mem_mode = x.mode;
        o.mem_eew  = sew_e'(x.eew);
        o.idx_eew  = sew_e'(x.ieew);
        o.nf       = 3'(x.nf);
        for (int j = 0; j < chunk_elems; j++) begin
          int unsigned e;
          e = c * chunk_elems + j;
          o.elem_en[j] = e >= x.vstart && e < evl && (x.vm || v0_bit(e));
          o.mask_bits[j] = e < 512 ? v0_bit(e) : 1'b0;
        end
        ports[0] = 0;
        ports[1] = 1;
        ports[2] = 2;
        ports.shuffle();
        reg_base = x.vd + f * x.dregs;
        o.dst.eg = EG_IDX_W'(2 * reg_base + (c * chunk_elems * eb) / 32);
        o.dst.mode = WM_FULL;
        at = next_sent[c] < 0 ? chunks : next_sent[c];
        o.dst.eg_done = next_sent[c] < 0 ||
            ((at * chunk_elems * eb) / 32 != (c * chunk_elems * eb) / 32);
        if (x.store) begin
          o.opc.valid = 1'b1;
          o.opc.port  = 2'(ports[2]);
        end
        if (indexed(x) && f == 0) begin
          o.opa.valid = 1'b1;
          o.opa.port  = 2'(ports[0]);
        end
        x.ops.push_back(o);
        i++;
      end
    end
  endfunction

  // operand read as the VRF returns it, spread when narrower than the chunk element
  function automatic logic [EG_W-1:0] read_operand(int unsigned eg, int unsigned spread_log,
                                                   int unsigned part);
    logic        [EG_W-1:0] value;
    logic        [EG_W-1:0] result;
    int unsigned            k;
    value  = vrf[eg];
    result = '0;
    k      = 1 << spread_log;
    for (int l = 0; l < LANES; l++) begin
      for (int b = 0; b < 8 / k; b++) begin
        int unsigned src;
        src = part * 32 / k + l * 8 / k + b;
        result[l*64+b*8+:8] = value[src*8+:8];
      end
    end
    return result;
  endfunction

  // window: issue, read data, barrier, completion, flush
  int unsigned issued_ops = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      op_valid <= 1'b0;
      rd_data  <= '0;
      flush    <= 1'b0;
    end else begin
      logic [VRF_RD_PORTS-1:0][EG_W-1:0] next_rd;
      next_rd = '0;
      flush <= 1'b0;
      if (op_valid && op_ready) begin
        insn_c       x;
        eg_op_t      o;
        int unsigned eb;
        int unsigned ib;
        int unsigned wide;
        int unsigned chunk;
        int unsigned chunk_elems;
        int unsigned field;
        o = op_queue.pop_front();
        x = op_owner.pop_front();
        if (o.first) x.issue_cycle = cycle;
        eb          = 1 << x.eew;
        ib          = 1 << x.ieew;
        wide        = (indexed(x) && ib > eb) ? ib : eb;
        chunk_elems = 32 / wide;
        chunk       = o.idx;
        field       = (int'(chunk) == x.sent_chunk && !o.first) ? x.sent_field + 1 : 0;
        x.sent_chunk = int'(chunk);
        x.sent_field = field;
        if (o.opa.valid) begin
          next_rd[o.opa.port] = read_operand(2 * x.vs2 + chunk * chunk_elems * ib / 32,
                                             $clog2(wide / ib), chunk % (wide / ib));
        end
        if (o.opc.valid) begin
          next_rd[o.opc.port] = read_operand(
            2 * (x.vd + field * x.dregs) + chunk * chunk_elems * eb / 32,
            $clog2(
                wide / eb
            ),
            chunk % (wide / eb)
          );
        end
        issued_ops++;
      end
      rd_data <= next_rd;

      // flush once the faulting instruction has left
      if (flush_recent != 0) flush_recent--;
      if (flush_wait != 0) begin
        flush_recent = 4;
        flush_wait--;
        if (flush_wait == 0) begin
          op_valid <= 1'b0;
          flush <= 1'b1;
          foreach (inflight[k]) inflight[k].cancelled = 1'b1;
          inflight.delete();
          op_queue.delete();
          op_owner.delete();
        end
      end

      if (flush_wait != 0) begin
        op_valid <= 1'b0;
      end else if (!(op_valid && !op_ready)) begin
        if (op_queue.size() != 0 && $urandom_range(99) < issue_pct) begin
          op_valid <= 1'b1;
          op       <= op_queue[0];
        end else begin
          op_valid <= 1'b0;
        end
      end
    end
  end

  // completion and barrier
  always @(posedge clk) begin
    if (rst_n) begin
      if (checked_valid) begin
        foreach (inflight[k]) begin
          if (inflight[k].tag == checked_tag) inflight[k].checked = 1'b1;
        end
      end
      // the detection flag names a live instruction with its own source and direction
      if (found) begin
        bit known;
        known = 1'b0;
        foreach (inflight[k]) begin
          if (inflight[k].tag == found_tag && !inflight[k].seen_done) begin
            known = 1'b1;
            inflight[k].found = 1'b1;
            checks++;
            if (found_store != inflight[k].store)
              fail($sformatf("tag %0d: detection flag with store %0d", found_tag, found_store));
            if (!inflight[k].wdog && !inflight[k].cancelled && inflight[k].exp_fault &&
                found_src == FSRC_NONE)
              fail($sformatf("tag %0d: detection flag without a source", found_tag));
          end
        end
        if (!known && flush_recent == 0)
          fail($sformatf("detection flag for tag %0d, which is not in flight", found_tag));
      end
      if (done.valid) begin
        insn_c x;
        bit cancelled_done;
        cancelled_done = 1'b0;
        foreach (inflight[k]) begin
          if (inflight[k].tag == done.tag && inflight[k].cancelled) cancelled_done = 1'b1;
        end
        // a younger instruction may still finish between a fault and the flush
        if (cancelled_done || inflight.size() == 0 && flush_recent != 0 ||
            inflight.size() != 0 && inflight[0].seen_done && inflight[0].tag != done.tag) begin
          checks++;
        end else if (inflight.size() == 0 || inflight[0].tag != done.tag || inflight[0].seen_done) begin
          fail($sformatf(
               "done for tag %0d out of order (oldest %0d, %0d live, fault %0d)",
               done.tag,
               inflight.size() ? inflight[0].tag : 99,
               inflight.size(),
               done.fault
               ));
        end else begin
          x = inflight[0];
          x.seen_done = 1'b1;
          x.done_cycle = cycle;
          checks++;
          x.got_written = done.written;
          if (done.fault != event_out.fault || done.fault && done.src != event_out.src ||
              !done.fault && done.written != 0) begin
            fail($sformatf("tag %0d: done fault %0d src %0d written %0d, event fault %0d src %0d",
                           x.tag, done.fault, done.src, done.written, event_out.fault,
                           event_out.src));
          end
          if (x.wdog) begin
            x.got_fault    = done.fault;
            x.got_elem     = done.elem;
            x.got_watchdog = event_out.watchdog;
            x.got_written  = done.written;
            if (done.fault && (done.src != FSRC_WATCHDOG || done.tval != 0 ||
                done.cause != (x.store ? CAUSE_STORE_ACCESS : CAUSE_LOAD_ACCESS) ||
                !event_out.fault || event_out.src != FSRC_WATCHDOG)) begin
              fail($sformatf(
                   "tag %0d: watchdog fault reported as cause %0d src %0d tval %h",
                   x.tag,
                   done.cause,
                   done.src,
                   done.tval
                   ));
            end
            if (done.trim) fail($sformatf("tag %0d: an aborted instruction trimmed vl", x.tag));
          end else if (event_out.watchdog) begin
            fail($sformatf("tag %0d: watchdog fired on a healthy instruction", x.tag));
          end else if (done.fault != x.exp_fault || done.trim != x.exp_trim ||
              ((x.exp_fault || x.exp_trim) && done.elem != VL_W'(x.exp_elem)) ||
              (x.exp_fault && (done.cause != x.exp_cause || done.tval != x.exp_tval))) begin
            fail($sformatf(
                 "tag %0d mode %0d st %0d eew %0d: done fault %0d trim %0d elem %0d cause %0d tval %h, expected %0d %0d %0d %0d %h",
                 x.tag,
                 x.mode,
                 x.store,
                 x.eew,
                 done.fault,
                 done.trim,
                 done.elem,
                 done.cause,
                 done.tval,
                 x.exp_fault,
                 x.exp_trim,
                 x.exp_elem,
                 x.exp_cause,
                 x.exp_tval
                 ));
          end
          if (!done.fault && !x.checked) fail("done without checked");
          // a fault or a trim is detected by its completion at the latest, and nothing else is
          if ((done.fault || done.trim) && !x.found && !(found && found_tag == x.tag))
            fail($sformatf("tag %0d: done with a fault that was never flagged detected", x.tag));
          if (!done.fault && !done.trim && x.found)
            fail($sformatf("tag %0d: flagged detected, done without a fault", x.tag));
          if (done.fault && x.checked) fail($sformatf("tag %0d: checked, then faulted", x.tag));
          if (x.cancelled) fail($sformatf("done for cancelled tag %0d", x.tag));
          // a faulting entry stays oldest until the flush
          if (done.fault) flush_wait = 2;
          else void'(inflight.pop_front());
        end
      end
    end
  end

  always @(posedge clk) begin
    bit older_clear;
    logic [WINDOW-1:0] clear;
    clear       = '0;
    older_clear = !hold_clear;
    foreach (inflight[k]) begin
      if (older_clear) clear[inflight[k].tag] = 1'b1;
      if (!inflight[k].checked) older_clear = 1'b0;
    end
    mem_clear <= rst_n ? clear : '0;
  end

  // store barrier: stores may also follow older stores that the unit calls chainable
  always @(posedge clk) begin
    bit older_chain;
    logic [WINDOW-1:0] chain;
    chain       = '0;
    older_chain = !hold_clear;
    foreach (inflight[k]) begin
      if (older_chain) chain[inflight[k].tag] = 1'b1;
      if (!inflight[k].checked && !store_chainable[inflight[k].tag]) older_chain = 1'b0;
    end
    store_chain <= rst_n ? chain : '0;
  end

  // oldest window entry: a long arithmetic instruction first when asked, then the oldest memory one
  always @(posedge clk) begin
    if (!rst_n) begin
      oldest_valid <= 1'b0;
      oldest_tag   <= '0;
    end else if (fake_oldest != 0) begin
      fake_oldest--;
      oldest_valid <= 1'b1;
      oldest_tag   <= TAG_W'(next_tag + 8);
    end else begin
      oldest_valid <= inflight.size() != 0;
      oldest_tag   <= inflight.size() != 0 ? TAG_W'(inflight[0].tag) : '0;
      if (inflight.size() != 0 && !inflight[0].oldest_seen) begin
        inflight[0].oldest_seen  = 1'b1;
        inflight[0].oldest_cycle = cycle;
      end
    end
  end

  // write ports with random grants, checked for order and barrier; the pair's second field is
  // taken after the head, as the next write of the same load
  always @(posedge clk) begin
    if (!rst_n) begin
      gnt_en   <= 1'b0;
      wr0_free <= 1'b0;
    end else begin
      gnt_en <= $urandom_range(99) < gnt_pct;
      case (wr0_mode)
        1: wr0_free <= 1'b1;
        2: wr0_free <= 1'b0;
        3: wr0_free <= !wr0_free;
        default: wr0_free <= $urandom_range(1) == 1;
      endcase
      if (wr_pair.valid && !wr.valid) fail("pair write without the head");
      if (pair_gnt) pair_writes++;
      for (int unsigned port = 0; port < 2; port++) begin
        vrf_wr_t taken;
        taken = port == 0 ? wr : wr_pair;
        if (port == 0 ? wr_gnt : pair_gnt) begin
          insn_c       x;
          bit          found;
          int unsigned eb;
          found = 1'b0;
          foreach (inflight[k]) begin
            if (inflight[k].tag == taken.tag) begin
              x     = inflight[k];
              found = 1'b1;
            end
          end
          if (!found || x.store) begin
            fail($sformatf("write for tag %0d that is not a live load", taken.tag));
          end else begin
            bit matched;
            if (!mem_clear[taken.tag]) fail("write before the barrier cleared");
            matched = 1'b0;
            for (int unsigned k = x.next_wr; k < x.ops.size() && !matched; k++) begin
              if (x.ops[k].dst.eg == taken.dst.eg && x.ops[k].dst.eg_done == taken.dst.eg_done) begin
                matched   = 1'b1;
                x.next_wr = k + 1;
              end
            end
            if (!matched)
              fail($sformatf("write to EG %0d out of order for tag %0d", taken.dst.eg, taken.tag));
            eb = 1 << taken.sew;
            for (int p = 0; p < 32; p++) begin
              if (p < 32 / eb && taken.elem_en[p]) begin
                for (int b = 0; b < eb; b++) begin
                  vrf[taken.dst.eg][(p*eb+b)*8+:8] <= taken.data[(p*eb+b)*8+:8];
                end
              end
            end
          end
        end
      end
    end
  end

  // TCM banks: two-cycle reads, full and held-word writes, partial writes hold the bank a slot longer
  typedef struct {
    longint unsigned due;
    tcm_rsp_t        rsp;
  } pend_t;

  pend_t       pend                 [ TCM_BANKS] [$];
  bit          bank_busy            [ TCM_BANKS];
  int unsigned bank_writes          [TCM_SIZE/8];
  int unsigned byte_writes          [  TCM_SIZE];
  bit          tcm_slot_mode = 1'b0;

  always @(posedge clk) begin
    for (int b = 0; b < TCM_BANKS; b++) begin
      if (!rst_n) begin
        pend[b].delete();
        tcm_rsp[b]   <= '0;
        tcm_ready[b] <= 1'b0;
        bank_busy[b] = 1'b0;
      end else begin
        tcm_rsp_t next;
        next = '0;
        if (tcm_req[b].valid && tcm_ready[b]) begin
          pend_t           p;
          longint unsigned offset;
          offset      = longint'(tcm_req[b].addr) * 64 + b * 8;
          p.rsp       = '0;
          p.rsp.valid = 1'b1;
          p.rsp.we    = tcm_req[b].we;
          p.rsp.id    = tcm_req[b].id;
          p.due       = cycle + 2;
          if (!tcm_req[b].we) begin
            for (int k = 0; k < 8; k++) p.rsp.rdata[k*8+:8] = tcm_mem[offset+k];
            p.rsp.err       = ecc_bad_model[offset/8];
            p.rsp.corrected = $urandom_range(15) == 0;
          end else if (tcm_req[b].wstrb == 8'hff || tcm_req[b].held) begin
            // a held word is written whole, its strobes name the store's own bytes
            for (int k = 0; k < 8; k++) tcm_mem[offset+k] = tcm_req[b].wdata[k*8+:8];
            for (int k = 0; k < 8; k++) if (tcm_req[b].wstrb[k]) byte_writes[offset+k]++;
            ecc_bad_model[offset/8] = 1'b0;
            bank_writes[offset/8]++;
          end else begin
            p.due        = cycle + 3;
            bank_busy[b] = 1'b1;
            if (ecc_bad_model[offset/8]) begin
              p.rsp.err = 1'b1;
            end else begin
              for (int k = 0; k < 8; k++) begin
                if (tcm_req[b].wstrb[k]) tcm_mem[offset+k] = tcm_req[b].wdata[k*8+:8];
                if (tcm_req[b].wstrb[k]) byte_writes[offset+k]++;
              end
              bank_writes[offset/8]++;
            end
          end
          if (watch != 0 && offset / 8 == watch / 8) begin
            $display("%0d: bank %0d accept we %0d strb %h data %h id %0d old %h", cycle, b,
                     tcm_req[b].we, tcm_req[b].wstrb, tcm_req[b].wdata, tcm_req[b].id, p.rsp.rdata);
          end
          pend[b].push_back(p);
        end else begin
          bank_busy[b] = 1'b0;
        end
        if (pend[b].size() != 0 && pend[b][0].due == cycle + 1) begin
          next = pend[b].pop_front().rsp;
        end
        tcm_rsp[b] <= next;
        // the subordinate port owns bank b in every cycle t with t mod 8 = b
        tcm_ready[b] <= !bank_busy[b] && $urandom_range(
            99
        ) < tcm_ready_pct && !(tcm_slot_mode && (cycle + 1) % 8 == b);
      end
    end
  end

  // AXI manager as the memory pipe sees it: in order, every accepted address owes its W beats,
  // a hung target never answers, and an abort answers every open transaction with a timeout
  typedef struct {
    longint unsigned due;
    axi_areq_t       req;
    bit              lost;
    int unsigned     beats;
  } axi_pend_t;

  axi_pend_t   rq                    [$];
  axi_pend_t   wq                    [$];
  axi_pend_t   aw_hold               [$];
  bit          axi_hang = 1'b0;
  bit          axi_quarantine = 1'b0;
  int unsigned axi_reads_max = 0;
  int unsigned axi_writes_max = 0;
  int unsigned axi_aborts = 0;

  int unsigned axi_bursts = 0;

  // bursts carry 16-byte beats and stay inside one 4 KiB page
  function automatic void axi_burst_check(axi_areq_t a);
    if (a.len != 0) begin
      axi_bursts++;
      if (a.size != 3'd4) fail($sformatf("burst of %0d beats with size %0d", a.len + 1, a.size));
      if ((a.addr & 40'hfff) / 16 + a.len >= 256)
        fail($sformatf("burst at %h of %0d beats crosses 4 KiB", a.addr, a.len + 1));
    end
    if (a.size > 3'd4 || (a.addr & ((40'd1 << a.size) - 1)) != 0 && a.len == 0)
      fail($sformatf("transfer at %h of size %0d is not aligned", a.addr, a.size));
  endfunction

  function automatic axi_err_e axi_status(longint unsigned a);
    if (axi_bad(a)) return AXR_SLVERR;
    return AXR_OKAY;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rq.delete();
      wq.delete();
      aw_hold.delete();
      axi_quarantine = 1'b0;
      r_valid  <= 1'b0;
      b_valid  <= 1'b0;
      ar_ready <= 1'b0;
      aw_ready <= 1'b0;
      w_ready  <= 1'b0;
    end else begin
      if (axi_abort && (rq.size() != 0 || wq.size() != 0 || aw_hold.size() != 0)) begin
        axi_quarantine = 1'b1;
        axi_aborts++;
        foreach (rq[k]) rq[k].lost = 1'b1;
        foreach (wq[k]) wq[k].lost = 1'b1;
        foreach (aw_hold[k]) aw_hold[k].lost = 1'b1;
      end
      if (ar_valid && ar_ready && !axi_abort) begin
        axi_pend_t p;
        p.due   = cycle + 2 + $urandom_range(6);
        p.req   = ar;
        p.lost  = axi_quarantine;
        p.beats = 0;
        rq.push_back(p);
        if (rq.size() > axi_reads_max) axi_reads_max = rq.size();
        if (rq.size() > MAXI_OUTSTANDING) fail($sformatf("%0d reads in flight", rq.size()));
        axi_burst_check(ar);
      end
      if (ar_valid && ar_ready && axi_abort) fail("read address taken in the abort cycle");
      if (aw_valid && aw_ready) begin
        axi_pend_t p;
        if (axi_abort) fail("write address taken in the abort cycle");
        axi_burst_check(aw);
        p.req   = aw;
        p.lost  = axi_quarantine;
        p.beats = 0;
        aw_hold.push_back(p);
      end
      if (w_valid && w_ready) begin
        int unsigned     n;
        longint unsigned block;
        n = 0;
        while (n < aw_hold.size() && aw_hold[n].beats > int'(aw_hold[n].req.len)) n++;
        if (n == aw_hold.size()) begin
          fail("W beat without an address");
        end else begin
          if (w.last != (aw_hold[n].beats == int'(aw_hold[n].req.len)))
            fail($sformatf(
                 "WLAST %0d on beat %0d of %0d", w.last, aw_hold[n].beats, aw_hold[n].req.len + 1));
          block = (longint'(aw_hold[n].req.addr) & ~64'hf) + 16 * aw_hold[n].beats;
          if (!aw_hold[n].lost && !axi_hang && axi_status(block) == AXR_OKAY) begin
            for (int k = 0; k < 16; k++) begin
              if (w.strb[k] && in_axi(block + k)) axi_mem[block+k-AXI_BASE] = w.data[k*8+:8];
            end
          end
          aw_hold[n].beats++;
        end
      end
      while (aw_hold.size() != 0 && aw_hold[0].beats > int'(aw_hold[0].req.len)) begin
        axi_pend_t p;
        p     = aw_hold.pop_front();
        p.due = cycle + 2 + $urandom_range(6);
        wq.push_back(p);
      end
      if (wq.size() + aw_hold.size() > axi_writes_max) axi_writes_max = wq.size() + aw_hold.size();
      if (wq.size() + aw_hold.size() > MAXI_OUTSTANDING)
        fail($sformatf("%0d writes in flight", wq.size() + aw_hold.size()));
      if (!ctrl.posted_writes && wq.size() + aw_hold.size() > 1)
        fail("a second write in flight without posted writes");
      // a beat not taken is held
      if (!r_valid || r_ready) begin
        r_valid <= 1'b0;
        if (rq.size() != 0 && (rq[0].lost || (!axi_hang && rq[0].due <= cycle))) begin
          longint unsigned block;
          block = (longint'(rq[0].req.addr) & ~64'hf) + 16 * rq[0].beats;
          r_valid <= 1'b1;
          r.err   <= rq[0].lost ? AXR_TIMEOUT : axi_status(block);
          r.last  <= rq[0].beats == int'(rq[0].req.len);
          for (int k = 0; k < 16; k++) begin
            r.data[k*8+:8] <= in_axi(block + k) ? axi_mem[block+k-AXI_BASE] : 8'h00;
          end
          rq[0].beats++;
          if (rq[0].beats > int'(rq[0].req.len)) void'(rq.pop_front());
        end
      end
      b_valid <= 1'b0;
      if (wq.size() != 0 && (wq[0].lost || (!axi_hang && wq[0].due <= cycle))) begin
        axi_pend_t p;
        p = wq.pop_front();
        b_valid <= 1'b1;
        b_err   <= p.lost ? AXR_TIMEOUT : axi_status(p.req.addr);
      end
      // quarantine ends once every abandoned transaction has been answered
      if (axi_quarantine) begin
        bit open;
        open = 1'b0;
        foreach (rq[k]) open = open || rq[k].lost;
        foreach (wq[k]) open = open || wq[k].lost;
        foreach (aw_hold[k]) open = open || aw_hold[k].lost;
        if (!open && !axi_hang) axi_quarantine = 1'b0;
      end
      ar_ready <= $urandom_range(99) < 70;
      aw_ready <= $urandom_range(99) < 70;
      // beats are taken only for an address already accepted
      w_ready  <= $urandom_range(99) < 70 && (aw_hold.size() != 0 || (aw_valid && aw_ready));
    end
  end

  // stimulus helpers
  function automatic void sync_models();
    for (int unsigned a = 0; a < TCM_SIZE; a++) ref_tcm[a] = tcm_mem[a];
    for (int unsigned a = 0; a < AXI_SIZE; a++) ref_axi[a] = axi_mem[a];
    for (int unsigned a = 0; a < TCM_SIZE / 8; a++) ecc_bad[a] = ecc_bad_model[a];
    for (int unsigned g = 0; g < NUM_EGS; g++) ref_vrf[g] = vrf[g];
  endfunction

  function automatic void set_ecc(longint unsigned addr);
    ecc_bad[(addr-TCM_BASE)/8]       = 1'b1;
    ecc_bad_model[(addr-TCM_BASE)/8] = 1'b1;
  endfunction

  function automatic void pmp_open();
    pmp_cfg  = '0;
    pmp_addr = '0;
    priv     = 2'd3;
  endfunction

  function automatic logic [PMP_ADDR_W-1:0] napot(longint unsigned base, longint unsigned size);
    return PMP_ADDR_W'((base >> 2) | ((size >> 3) - 1));
  endfunction

  insn_c batch[$];

  function automatic insn_c new_insn(bit store, mem_mode_e mode, int unsigned eew);
    insn_c x;
    x        = new();
    x.store  = store;
    x.mode   = mode;
    x.eew    = eew;
    x.ieew   = eew;
    x.nf     = 0;
    x.dregs  = 1;
    x.vl     = 0;
    x.vstart = 0;
    x.vm     = 1'b1;
    x.base   = TCM_BASE;
    x.stride = 0;
    x.vd     = store ? 8 : 16;
    x.vs2    = 4;
    return x;
  endfunction

  // random instruction inside TCM, given its kind
  function automatic insn_c rand_insn(bit store, mem_mode_e mode, int unsigned eew);
    insn_c       x;
    int unsigned eb;
    int unsigned ib;
    int unsigned vlmax;
    x       = new_insn(store, mode, eew);
    eb      = 1 << eew;
    x.dregs = 1 << $urandom_range(3);
    if (mode == MM_IDX_ORD || mode == MM_IDX_UNORD) begin
      x.ieew = $urandom_range(3);
      ib     = 1 << x.ieew;
      while (x.dregs * ib > 4 * eb && x.dregs > 1) x.dregs = x.dregs / 2;
      if (x.dregs * ib > 4 * eb) x.ieew = eew;
    end
    if ((mode == MM_STRIDE || mode == MM_IDX_ORD || mode == MM_IDX_UNORD || mode == MM_UNIT) &&
        $urandom_range(
            3
        ) == 0) begin
      x.nf = $urandom_range(1, 7);
      while ((x.nf + 1) * x.dregs > 8 && x.dregs > 1) x.dregs = x.dregs / 2;
      if ((x.nf + 1) * x.dregs > 8) x.nf = 7;
    end
    if (mode == MM_WHOLE) begin
      x.nf    = (1 << $urandom_range(3)) - 1;
      x.dregs = 1;
    end
    if (mode == MM_MASK) begin
      x.eew   = 0;
      eb      = 1;
      x.dregs = 1;
    end
    vlmax = x.dregs * 64 / eb;
    if (mode == MM_MASK) vlmax = 512;
    x.vl     = $urandom_range(4) == 0 ? vlmax : $urandom_range(vlmax);
    x.vstart = ($urandom_range(5) == 0 && x.vl != 0) ? $urandom_range(x.vl - 1) : 0;
    x.vm     = (mode == MM_WHOLE || mode == MM_MASK) ? 1'b1 : $urandom_range(2) != 0;
    x.vd     = store ? 8 : ((x.nf + 1) * x.dregs <= 8 && $urandom_range(1) == 1 ? 24 : 16);
    if (!store && x.vd == 24 && (x.nf + 1) * x.dregs > 8) x.vd = 16;
    x.base = TCM_BASE + 8192 + ($urandom_range(TCM_SIZE - 16384) & ~(eb - 1));
    if ($urandom_range(3) == 0) x.base = x.base & ~64'h1f;
    if (mode == MM_STRIDE) begin
      longint signed s;
      s = longint'($urandom_range(16)) * eb - 8 * eb;
      if ($urandom_range(5) == 0) s = 0;
      if ($urandom_range(5) == 0) s = longint'(x.nf + 1) * eb;
      // overlapping segment stores have no single element order to check against
      if (store && x.nf != 0)
        s = longint'(x.nf + 1) * eb * $urandom_range(1, 3) * ($urandom_range(1) ? 1 : -1);
      x.stride = longint'(s);
    end
    return x;
  endfunction

  // indices for an indexed access, written straight into both register files
  function automatic void fill_index(insn_c x, int unsigned window_bytes, bit same);
    int unsigned ib;
    int unsigned eb;
    ib = 1 << x.ieew;
    eb = 1 << x.eew;
    if (x.store && same) x.nf = 0;
    if (x.store && ib == 1 && !same) begin
      x.mode = MM_IDX_ORD;
      x.nf   = 0;
    end
    for (int unsigned e = 0; e < 512 && e * ib < 8 * 64 - x.vs2 * 64; e++) begin
      longint unsigned value;
      value = same ? 64'd24 * eb : (longint'($urandom_range(window_bytes / eb - 1)) * eb);
      // unordered and segment scatters get distinct, non-overlapping targets
      if (x.store && !same && (x.mode == MM_IDX_UNORD || x.nf != 0)) begin
        value = longint'(e) * 64 + longint'($urandom_range(7 - x.nf)) * eb;
      end
      if (ib == 1) value = value & 8'hff & ~(eb - 1);
      if (ib == 2) value = value & 16'hffff;
      for (int b = 0; b < ib; b++) begin
        longint unsigned pos;
        pos                            = longint'(x.vs2) * 64 + longint'(e) * ib + b;
        vrf[pos/32][(pos%32)*8+:8]     = value[b*8+:8];
        ref_vrf[pos/32][(pos%32)*8+:8] = value[b*8+:8];
      end
    end
  endfunction

  function automatic void randomize_regs();
    for (int unsigned g = 0; g < NUM_EGS; g++) begin
      logic [EG_W-1:0] value;
      for (int k = 0; k < EG_W / 32; k++) value[k*32+:32] = $urandom();
      if (g >= 8 && g < 16) continue;
      vrf[g]     = value;
      ref_vrf[g] = value;
    end
  endfunction

  // run a batch: reference first, then the dut, then compare
  task automatic run_batch(string name);
    int unsigned waited;
    bit          faulted;
    faulted = 1'b0;
    foreach (batch[k]) begin
      batch[k].tag = next_tag;
      next_tag     = (next_tag + 1) % WINDOW;
      if (!faulted) begin
        ref_run(batch[k]);
        if (batch[k].exp_fault) faulted = 1'b1;
      end else begin
        batch[k].cancelled = 1'b1;
      end
      make_ops(batch[k]);
      if (debug) begin
        $display("%0d: %s tag %0d st %0d mode %0d eew %0d ieew %0d nf %0d vl %0d vstart %0d vm %0d ops %0d",
                 cycle, name, batch[k].tag, batch[k].store, batch[k].mode, batch[k].eew,
                 batch[k].ieew, batch[k].nf, batch[k].vl, batch[k].vstart, batch[k].vm,
                 batch[k].ops.size());
      end
    end
    @(posedge clk);
    foreach (batch[k]) begin
      inflight.push_back(batch[k]);
      foreach (batch[k].ops[j]) begin
        op_queue.push_back(batch[k].ops[j]);
        op_owner.push_back(batch[k]);
      end
    end
    waited = 0;
    while ((inflight.size() != 0 || op_queue.size() != 0 || flush_wait != 0 || flush) &&
           waited < BATCH_TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    repeat (8) @(posedge clk);
    if (waited >= BATCH_TIMEOUT) begin
      fail($sformatf("%s: batch timed out with %0d instructions left", name, inflight.size()));
      inflight.delete();
      op_queue.delete();
      op_owner.delete();
      flush_wait = 1;
      repeat (4) @(posedge clk);
    end
    foreach (batch[k]) begin
      if (!batch[k].cancelled && !batch[k].seen_done) begin
        fail($sformatf("%s: tag %0d never completed", name, batch[k].tag));
      end
    end
    compare(name);
    batch.delete();
  endtask

  function automatic void compare(string name);
    int unsigned bad;
    bad = 0;
    for (int unsigned g = 0; g < NUM_EGS; g++) begin
      if (vrf[g] !== ref_vrf[g]) begin
        bad++;
        if (bad < 4) fail($sformatf("%s: EG %0d is %h, expected %h", name, g, vrf[g], ref_vrf[g]));
      end
    end
    for (int unsigned a = 0; a < TCM_SIZE; a++) begin
      if (tcm_mem[a] != ref_tcm[a]) begin
        bad++;
        if (bad < 4)
          fail($sformatf("%s: TCM byte %h is %h, expected %h", name, a, tcm_mem[a], ref_tcm[a]));
      end
    end
    for (int unsigned a = 0; a < AXI_SIZE && !axi_loose; a++) begin
      if (axi_mem[a] != ref_axi[a]) begin
        bad++;
        if (bad < 4)
          fail($sformatf("%s: AXI byte %h is %h, expected %h", name, a, axi_mem[a], ref_axi[a]));
      end
    end
    checks++;
    if (bad != 0) begin
      $display("  %s: %0d mismatches", name, bad);
      foreach (batch[k]) begin
        $display(
            "    tag %0d st %0d mode %0d eew %0d ieew %0d nf %0d regs %0d vl %0d vstart %0d vm %0d base %h stride %h vd %0d fault %0d/%0d cancel %0d",
            batch[k].tag, batch[k].store, batch[k].mode, batch[k].eew, batch[k].ieew, batch[k].nf,
            batch[k].dregs, batch[k].vl, batch[k].vstart, batch[k].vm, batch[k].base,
            batch[k].stride, batch[k].vd, batch[k].exp_fault, batch[k].exp_elem,
            batch[k].cancelled);
      end
      sync_models();
    end
    if (verbose) $display("%0d: %s done", cycle, name);
  endfunction

  task automatic reset_dut(int unsigned cycles);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  // test cases
  task automatic test_unit_sweep();
    for (int unsigned eew = 0; eew < 4; eew++) begin
      for (int unsigned lmul = 0; lmul < 4; lmul++) begin
        for (int unsigned rep = 0; rep < 2; rep++) begin
          insn_c st;
          insn_c ld;
          st = rand_insn(1'b1, MM_UNIT, eew);
          st.nf = 0;
          st.dregs = 1 << lmul;
          st.vl = rep == 0 ? st.dregs * 64 / (1 << eew) :
              $urandom_range(st.dregs * 64 / (1 << eew));
          st.vstart = rep == 0 ? 0 : (st.vl > 2 ? $urandom_range(st.vl / 2) : 0);
          st.vm = rep == 0;
          ld = new_insn(1'b0, MM_UNIT, eew);
          ld.dregs = st.dregs;
          ld.vl = st.vl;
          ld.vm = rep != 0;
          ld.base = st.base;
          ld.vd = 16;
          batch.push_back(st);
          batch.push_back(ld);
          run_batch($sformatf("unit eew %0d lmul %0d", 8 << eew, 1 << lmul));
        end
      end
    end
  endtask

  task automatic test_random(int unsigned batches, int unsigned mix);
    for (int unsigned n = 0; n < batches; n++) begin
      int unsigned count;
      bit          scatter;
      count   = $urandom_range(1, 10);
      // every instruction of a batch reads the indices last written, which must keep the
      // one scatter's targets apart, so that scatter writes them last
      scatter = 1'b0;
      for (int unsigned k = 0; k < count; k++) begin
        mem_mode_e   mode;
        int unsigned pick;
        pick = $urandom_range(mix);
        case (pick)
          0, 1, 2: mode = MM_UNIT;
          3: mode = MM_WHOLE;
          4: mode = MM_MASK;
          5: mode = MM_FOF;
          6: mode = MM_STRIDE;
          7: mode = MM_IDX_UNORD;
          default: mode = MM_IDX_ORD;
        endcase
        batch.push_back(rand_insn($urandom_range(1) == 1 && mode != MM_FOF, mode, $urandom_range(3)
                        ));
        if (mode == MM_IDX_ORD || mode == MM_IDX_UNORD) begin
          batch[$].base = TCM_BASE + 4096 * $urandom_range(20);
          if (scatter && batch[$].store) begin
            batch[$].store = 1'b0;
            batch[$].vd    = 16;
            batch[$].nf    = 0;
          end
          if (!scatter) fill_index(batch[$], 4096, $urandom_range(7) == 0);
          if (batch[$].store) scatter = 1'b1;
        end
      end
      run_batch($sformatf("random %0d", n));
    end
  endtask

  task automatic test_empty();
    insn_c x;
    x = new_insn(1'b0, MM_UNIT, 2);
    x.vl = 0;
    batch.push_back(x);
    x = new_insn(1'b1, MM_UNIT, 1);
    x.vl = 0;
    batch.push_back(x);
    x = new_insn(1'b0, MM_UNIT, 0);
    x.vl = 20;
    x.vstart = 30;
    batch.push_back(x);
    x = new_insn(1'b1, MM_STRIDE, 3);
    x.vl = 4;
    x.vstart = 4;
    x.stride = 64;
    batch.push_back(x);
    run_batch("vl zero and vstart past vl");
  endtask

  task automatic test_faults();
    insn_c x;
    // misaligned unit-stride, load and store
    x = new_insn(1'b0, MM_UNIT, 2);
    x.vl = 9;
    x.base = TCM_BASE + 4098;
    batch.push_back(x);
    run_batch("misaligned load");
    x = new_insn(1'b1, MM_STRIDE, 3);
    x.vl = 6;
    x.stride = 64'd4;
    x.base = TCM_BASE + 8192;
    batch.push_back(x);
    run_batch("misaligned strided store");

    // address past the physical width
    x = new_insn(1'b0, MM_STRIDE, 3);
    x.vl = 8;
    x.stride = 64'h0000_0100_0000_0000;
    batch.push_back(x);
    run_batch("address past PA width");

    // PMP in supervisor mode: a hole inside an open region
    pmp_open();
    priv        = 2'd1;
    pmp_cfg[0]  = 8'h18;
    pmp_addr[0] = napot(TCM_BASE + 12288 + 64, 64);
    pmp_cfg[1]  = 8'h1b;
    pmp_addr[1] = napot(TCM_BASE, TCM_SIZE);
    pmp_cfg[2]  = 8'h1b;
    pmp_addr[2] = napot(AXI_BASE, AXI_SIZE);
    repeat (2) @(posedge clk);
    for (int unsigned eew = 0; eew < 4; eew++) begin
      x = new_insn(eew[0], MM_UNIT, eew);
      x.dregs = 8;
      x.vl = 512 >> eew;
      x.base = TCM_BASE + 12288;
      batch.push_back(x);
      run_batch($sformatf("pmp hole unit eew %0d", 8 << eew));
    end

    // only the last active element reaches the hole
    for (int unsigned e = 0; e < 32; e++) begin
      ref_vrf[0][e] = e == 20;
      vrf[0][e]     = e == 20;
    end
    x = new_insn(1'b0, MM_UNIT, 2);
    x.vl = 24;
    x.vm = 1'b0;
    x.base = TCM_BASE + 12288 + 64 - 80;
    batch.push_back(x);
    run_batch("pmp fault on the last active element");
    x = new_insn(1'b0, MM_UNIT, 2);
    x.vl = 24;
    x.vm = 1'b0;
    x.base = TCM_BASE + 12288 + 64 - 84;
    batch.push_back(x);
    run_batch("masked-off element in the hole does not fault");

    // read-only TOR region, store faults and load passes
    pmp_cfg[0]  = 8'h00;
    pmp_addr[0] = PMP_ADDR_W'((TCM_BASE + 20480) >> 2);
    pmp_cfg[1]  = 8'h09;
    pmp_addr[1] = PMP_ADDR_W'((TCM_BASE + 20480 + 256) >> 2);
    pmp_cfg[2]  = 8'h1b;
    pmp_addr[2] = napot(TCM_BASE, TCM_SIZE);
    repeat (2) @(posedge clk);
    x = new_insn(1'b1, MM_UNIT, 3);
    x.vl = 16;
    x.dregs = 2;
    x.base = TCM_BASE + 20480 - 64;
    batch.push_back(x);
    x = new_insn(1'b0, MM_UNIT, 3);
    x.vl = 16;
    x.dregs = 2;
    x.base = TCM_BASE + 20480 - 64;
    batch.push_back(x);
    run_batch("store into read-only TOR region");

    // locked region applies in machine mode
    pmp_open();
    pmp_cfg[3]  = 8'h99;
    pmp_addr[3] = napot(TCM_BASE + 24576, 256);
    repeat (2) @(posedge clk);
    x = new_insn(1'b1, MM_STRIDE, 1);
    x.vl = 30;
    x.stride = 64;
    x.base = TCM_BASE + 24576 - 640;
    batch.push_back(x);
    run_batch("locked region in machine mode");
    pmp_open();
    repeat (2) @(posedge clk);

    // fault-only-first at element 0 and later
    x = new_insn(1'b0, MM_FOF, 2);
    x.vl = 20;
    x.base = TCM_BASE + 30000 + 2;
    batch.push_back(x);
    run_batch("fof at element 0");
    priv        = 2'd1;
    pmp_cfg[0]  = 8'h18;
    pmp_addr[0] = napot(TCM_BASE + 32768, 256);
    pmp_cfg[1]  = 8'h1b;
    pmp_addr[1] = napot(TCM_BASE, TCM_SIZE);
    repeat (2) @(posedge clk);
    x = new_insn(1'b0, MM_FOF, 1);
    x.vl = 64;
    x.dregs = 2;
    x.base = TCM_BASE + 32768 - 44;
    batch.push_back(x);
    x = new_insn(1'b0, MM_UNIT, 3);
    x.vl = 8;
    x.base = TCM_BASE + 1024;
    x.vd = 24;
    batch.push_back(x);
    run_batch("fof trims vl");
    pmp_open();
    repeat (2) @(posedge clk);
  endtask

  // the op after a fault that trims vl starts without the advance set-up; here it is a segment
  // load or store, whose field stride comes from that start
  task automatic test_fof_then_segment();
    insn_c x;
    for (int unsigned store = 0; store < 2; store++) begin
      priv        = 2'd1;
      pmp_cfg[0]  = 8'h18;
      pmp_addr[0] = napot(TCM_BASE + 32768, 256);
      pmp_cfg[1]  = 8'h1b;
      pmp_addr[1] = napot(TCM_BASE, TCM_SIZE);
      repeat (2) @(posedge clk);
      // the fault falls in the last op of the load, so the next op in the queue is a first op
      x = new_insn(1'b0, MM_FOF, 1);
      x.vl = 32;
      x.dregs = 1;
      x.base = TCM_BASE + 32768 - 44;
      batch.push_back(x);
      x = seg_insn(store[0], MM_UNIT, 1, 3, 0);
      x.base = TCM_BASE + 1024;
      batch.push_back(x);
      run_batch(store ? "fof trims vl, then a segment store" : "fof trims vl, then a segment load");
      pmp_open();
      repeat (2) @(posedge clk);
    end
  endtask

  task automatic test_ecc();
    insn_c x;
    // load hits a double-bit error in the middle
    set_ecc(TCM_BASE + 40960 + 200);
    x = new_insn(1'b0, MM_UNIT, 3);
    x.vl = 64;
    x.dregs = 8;
    x.base = TCM_BASE + 40960;
    batch.push_back(x);
    x = new_insn(1'b0, MM_UNIT, 3);
    x.vl = 8;
    x.base = TCM_BASE;
    batch.push_back(x);
    run_batch("double-bit error mid-load");
    // the last read of a load fails, the younger load behind it must not write
    set_ecc(TCM_BASE + 36864 + 504);
    x = new_insn(1'b0, MM_UNIT, 3);
    x.vl = 64;
    x.dregs = 8;
    x.base = TCM_BASE + 36864;
    batch.push_back(x);
    x = new_insn(1'b0, MM_UNIT, 3);
    x.vl = 64;
    x.dregs = 8;
    x.base = TCM_BASE + 53248;
    batch.push_back(x);
    run_batch("double-bit error on the last read");
    // strided narrow load
    x = new_insn(1'b0, MM_STRIDE, 1);
    x.vl = 40;
    x.stride = 8;
    x.base = TCM_BASE + 40960;
    batch.push_back(x);
    run_batch("double-bit error strided load");
    // partial store into the bad word faults, full words go through
    x = new_insn(1'b1, MM_STRIDE, 0);
    x.vl = 40;
    x.stride = 5;
    x.base = TCM_BASE + 40960 + 100;
    batch.push_back(x);
    run_batch("double-bit error partial store");
    x = new_insn(1'b1, MM_UNIT, 3);
    x.vl = 32;
    x.dregs = 4;
    x.base = TCM_BASE + 40960 + 64;
    batch.push_back(x);
    x = new_insn(1'b0, MM_UNIT, 3);
    x.vl = 32;
    x.dregs = 4;
    x.base = TCM_BASE + 40960 + 64;
    batch.push_back(x);
    run_batch("full-word store clears the error");
    // unaligned unit store whose first word is partial and bad
    set_ecc(TCM_BASE + 45056);
    x = new_insn(1'b1, MM_UNIT, 1);
    x.vl = 50;
    x.dregs = 2;
    x.base = TCM_BASE + 45056 + 6;
    batch.push_back(x);
    run_batch("double-bit error on the first partial word");
    // segment loads: a later field's error stops the earlier fields at the faulting segment
    set_ecc(TCM_BASE + 49152 + 64);
    x = new_insn(1'b0, MM_UNIT, 2);
    x.nf = 2;
    x.vl = 12;
    x.base = TCM_BASE + 49152;
    batch.push_back(x);
    run_batch("double-bit error on field 1 of a segment");
    x = new_insn(1'b0, MM_STRIDE, 1);
    x.nf = 3;
    x.vl = 20;
    x.stride = 24;
    x.base = TCM_BASE + 49152 + 64 - 24 * 2 - 4;
    batch.push_back(x);
    run_batch("double-bit error on field 2 of a strided segment");
    x = new_insn(1'b0, MM_UNIT, 3);
    x.nf = 1;
    x.vl = 8;
    x.base = TCM_BASE + 49152 + 64 - 32;
    batch.push_back(x);
    run_batch("double-bit error on field 0 of a segment");
    // scrub, so later random traffic meets no error it cannot order precisely
    for (int unsigned w = 0; w < TCM_SIZE / 8; w++) begin
      ecc_bad[w]       = 1'b0;
      ecc_bad_model[w] = 1'b0;
    end
  endtask

  task automatic test_overlap();
    for (int unsigned n = 0; n < 12; n++) begin
      insn_c st;
      insn_c ld;
      insn_c other;
      int unsigned eew;
      eew = $urandom_range(3);
      st = rand_insn(1'b1, MM_UNIT, eew);
      st.nf = 0;
      st.vstart = 0;
      batch.push_back(st);
      ld = rand_insn(1'b0, n % 2 == 0 ? MM_UNIT : MM_STRIDE, $urandom_range(3));
      ld.nf = 0;
      ld.base = st.base + ($urandom_range(64) & ~((1 << ld.eew) - 1));
      batch.push_back(ld);
      other = rand_insn(1'b0, MM_UNIT, eew);
      other.nf = 0;
      batch.push_back(other);
      st = rand_insn(1'b1, MM_STRIDE, 3);
      st.nf = 0;
      st.base = ld.base;
      batch.push_back(st);
      ld = new_insn(1'b0, MM_UNIT, 3);
      ld.vl = 8;
      ld.base = st.base;
      ld.vd = 24;
      batch.push_back(ld);
      run_batch($sformatf("store then overlapping load %0d", n));
    end
  endtask

  task automatic test_indexed();
    for (int unsigned n = 0; n < 24; n++) begin
      insn_c x;
      insn_c y;
      x = rand_insn(n % 2 == 0, n % 4 < 2 ? MM_IDX_ORD : MM_IDX_UNORD, $urandom_range(3));
      x.base = TCM_BASE + 65536;
      x.vd = x.store ? 8 : 16;
      fill_index(x, 8192, n % 6 == 0);
      batch.push_back(x);
      y = new_insn(1'b0, MM_UNIT, 3);
      y.vl = 32;
      y.dregs = 4;
      y.base = TCM_BASE + 65536 + 24 * 8 - 64;
      y.vd = 24;
      batch.push_back(y);
      run_batch($sformatf("indexed %0d", n));
    end
  endtask

  task automatic test_strided_segment();
    for (int unsigned n = 0; n < 24; n++) begin
      insn_c x;
      x = rand_insn(n % 2 == 1, n % 3 == 0 ? MM_UNIT : MM_STRIDE, $urandom_range(3));
      if (x.mode == MM_UNIT && x.nf == 0) begin
        x.nf = 1 + n % 3;
        x.dregs = 1;
        // keep the fields inside their own registers
        if (x.vl > 64 / (1 << x.eew)) x.vl = 64 / (1 << x.eew);
        if (x.vstart >= x.vl) x.vstart = 0;
        if (x.store) x.vd = 8;
      end
      batch.push_back(x);
      run_batch($sformatf("strided or segment %0d", n));
    end
    begin
      insn_c x;
      x = new_insn(1'b0, MM_STRIDE, 2);
      x.nf = 2;
      x.vl = 10;
      x.stride = 12;
      x.base = TCM_BASE + 50000 + 2;
      batch.push_back(x);
      run_batch("misaligned segment");
    end
  endtask

  task automatic test_whole_mask();
    for (int unsigned n = 0; n < 12; n++) begin
      insn_c x;
      insn_c y;
      x = rand_insn(1'b1, n % 2 ? MM_WHOLE : MM_MASK, $urandom_range(3));
      x.vd = 8;
      batch.push_back(x);
      y = rand_insn(1'b0, n % 2 ? MM_WHOLE : MM_MASK, $urandom_range(3));
      y.base = x.base;
      batch.push_back(y);
      run_batch($sformatf("whole and mask %0d", n));
    end
  endtask

  task automatic test_axi();
    insn_c x;
    x = new_insn(1'b1, MM_UNIT, 2);
    x.vl = 16;
    x.dregs = 2;
    x.base = AXI_BASE + 256;
    batch.push_back(x);
    x = new_insn(1'b0, MM_UNIT, 2);
    x.vl = 16;
    x.dregs = 2;
    x.base = AXI_BASE + 256 + 4;
    batch.push_back(x);
    x = new_insn(1'b0, MM_STRIDE, 3);
    x.vl = 8;
    x.stride = 64'h100;
    x.base = AXI_BASE + 1024;
    x.vd = 24;
    batch.push_back(x);
    run_batch("axi loads and stores");
    // SLVERR on the third element of a strided store
    x = new_insn(1'b1, MM_STRIDE, 3);
    x.vl = 6;
    x.stride = 64'h10;
    x.base = AXI_ERR_BASE - 32;
    batch.push_back(x);
    x = new_insn(1'b0, MM_UNIT, 3);
    x.vl = 4;
    x.base = TCM_BASE + 256;
    batch.push_back(x);
    run_batch("slverr on the third element of a strided store");
    x = new_insn(1'b0, MM_UNIT, 1);
    x.vl = 32;
    x.base = AXI_ERR_BASE - 20;
    batch.push_back(x);
    run_batch("slverr on a load");
    // TCM and AXI elements mixed in one gather
    x = new_insn(1'b0, MM_IDX_UNORD, 3);
    x.vl = 8;
    x.ieew = 3;
    x.base = 0;
    for (int e = 0; e < 8; e++) begin
      longint unsigned addr;
      addr                         = e % 2 ? TCM_BASE + 8 * e : AXI_BASE + 64 * e;
      ref_vrf[8+e/4][(e%4)*64+:64] = addr;
      vrf[8+e/4][(e%4)*64+:64]     = addr;
    end
    x.vs2 = 4;
    batch.push_back(x);
    run_batch("gather across TCM and AXI");
  endtask

  // unit-stride runs outside the TCM: bursts split at every 4 KiB page
  task automatic test_axi_burst();
    int unsigned bursts_seen;
    bursts_seen = axi_bursts;
    for (int unsigned n = 0; n < 16; n++) begin
      insn_c st;
      insn_c ld;
      int unsigned eew;
      eew = n % 4;
      st = new_insn(1'b1, MM_UNIT, eew);
      st.dregs = 1 << $urandom_range(3);
      st.vl = $urandom_range(1) ? st.dregs * 64 / (1 << eew) :
          $urandom_range(1, st.dregs * 64 / (1 << eew));
      st.vstart = $urandom_range(3) == 0 ? $urandom_range(st.vl - 1) : 0;
      st.vm = $urandom_range(2) != 0;
      // start a little below a page boundary so the run crosses it
      st.base = AXI_BASE + 4096 * $urandom_range(1, 6) -
          (($urandom_range(300)) & ~((1 << eew) - 1));
      batch.push_back(st);
      ld = clone(st);
      ld.store = 1'b0;
      ld.vd = 16;
      ld.vm = $urandom_range(1);
      ld.vstart = 0;
      batch.push_back(ld);
      run_batch($sformatf("axi burst %0d", n));
    end
    // an error page in the middle of a burst run, for a load and a store
    begin
      insn_c x;
      x = new_insn(1'b0, MM_UNIT, 1);
      x.vl = 128;
      x.dregs = 4;
      x.base = AXI_ERR_BASE - 70;
      batch.push_back(x);
      run_batch("axi burst into an error page");
      x = new_insn(1'b1, MM_UNIT, 3);
      x.vl = 32;
      x.dregs = 4;
      x.base = AXI_ERR_BASE - 96;
      batch.push_back(x);
      run_batch("axi store into an error page");
    end
    if (axi_bursts == bursts_seen) fail("no AXI burst was seen");
    $display("axi: %0d bursts, at most %0d reads in flight", axi_bursts - bursts_seen,
             axi_reads_max);
  endtask

  // posted writes: up to 8 in flight, a failing write leaves later ones counted as possibly written
  task automatic test_posted();
    insn_c x;
    ctrl.posted_writes = 1'b1;
    axi_writes_max     = 0;
    for (int unsigned n = 0; n < 6; n++) begin
      x = new_insn(1'b1, n % 2 ? MM_STRIDE : MM_UNIT, $urandom_range(3));
      x.dregs = 4;
      x.vl = 4 * 64 / (1 << x.eew);
      x.stride = 64'h40;
      x.base = AXI_BASE + 4096 * $urandom_range(1, 6) - 40 * (1 << x.eew);
      batch.push_back(x);
      x = clone(x);
      x.store = 1'b0;
      x.vd = 16;
      batch.push_back(x);
      run_batch($sformatf("posted writes %0d", n));
    end
    if (axi_writes_max < 2) fail($sformatf("posted writes kept %0d in flight", axi_writes_max));
    // element 1 fails, later elements above the error page may land before its response
    for (int unsigned n = 0; n < 4; n++) begin
      int unsigned extra;
      x = new_insn(1'b1, MM_STRIDE, 3);
      x.vl = 12;
      x.stride = 4096;
      x.base = AXI_ERR_BASE - 4096 + 8 * n;
      batch.push_back(x);
      axi_loose = 1'b1;
      run_batch($sformatf("posted write error %0d", n));
      axi_loose = 1'b0;
      extra = 0;
      for (int unsigned e = 2; e < x.vl; e++) begin
        longint unsigned a;
        a = x.base + e * x.stride;
        if (in_axi(a) && axi_mem[a-AXI_BASE] != ref_axi[a-AXI_BASE]) extra++;
      end
      if (extra > x.got_written)
        fail($sformatf(
             "posted write error: %0d later elements written, %0d counted", extra, x.got_written));
      if (verbose)
        $display(
            "posted write error: %0d written after the fault, %0d counted", extra, x.got_written
        );
      for (int unsigned a = 0; a < AXI_SIZE; a++) ref_axi[a] = axi_mem[a];
    end
    ctrl.posted_writes = 1'b0;
    $display("posted writes: at most %0d in flight", axi_writes_max);
  endtask

  // throughput of back-to-back unit-stride loads, printed for information
  task automatic test_perf();
    insn_c first;
    insn_c second;
    tcm_ready_pct = 100;
    gnt_pct       = 100;
    issue_pct     = 100;
    for (int unsigned eew = 0; eew < 4; eew++) begin
      first        = new_insn(1'b0, MM_UNIT, eew);
      first.vl     = 512 >> eew;
      first.dregs  = 8;
      first.base   = TCM_BASE + 4096;
      second       = new_insn(1'b0, MM_UNIT, eew);
      second.vl    = 512 >> eew;
      second.dregs = 8;
      second.base  = TCM_BASE + 8192;
      second.vd    = 24;
      batch.push_back(first);
      batch.push_back(second);
      run_batch("perf");
      $display(
          "perf: unit-stride load of 16 EGs at EEW %0d, issue to done %0d cycles, next load done %0d cycles later",
          8 << eew, first.done_cycle - first.issue_cycle, second.done_cycle - first.done_cycle);
    end
    tcm_ready_pct = 80;
    gnt_pct       = 60;
    issue_pct     = 80;
  endtask

  task automatic test_flush();
    for (int unsigned n = 0; n < 6; n++) begin
      int unsigned count;
      hold_clear = 1'b1;
      count = $urandom_range(2, 8);
      for (int unsigned k = 0; k < count; k++) begin
        insn_c x;
        x = rand_insn($urandom_range(1), k % 2 ? MM_STRIDE : MM_UNIT, $urandom_range(3));
        x.cancelled = 1'b1;
        x.tag = next_tag;
        next_tag = (next_tag + 1) % WINDOW;
        make_ops(x);
        inflight.push_back(x);
        foreach (x.ops[j]) begin
          op_queue.push_back(x.ops[j]);
          op_owner.push_back(x);
        end
      end
      repeat ($urandom_range(5, 60)) @(posedge clk);
      flush_wait = 1;
      @(posedge clk);
      hold_clear = 1'b0;
      repeat (12) @(posedge clk);
      compare($sformatf("flush %0d", n));
      test_random(1, 8);
    end
  endtask

  function automatic insn_c clone(insn_c x);
    insn_c y;
    y        = new_insn(x.store, x.mode, x.eew);
    y.ieew   = x.ieew;
    y.nf     = x.nf;
    y.dregs  = x.dregs;
    y.vl     = x.vl;
    y.vstart = x.vstart;
    y.vm     = x.vm;
    y.base   = x.base;
    y.stride = x.stride;
    y.vd     = x.vd;
    y.vs2    = x.vs2;
    return y;
  endfunction

  // one instruction under a watchdog budget: the first element not performed is taken from the
  // report, memory and registers must hold exactly the elements before it, and the resume from
  // that element completes the instruction with every byte written once
  int unsigned wdog_faults = 0;
  int unsigned wdog_clean = 0;
  int unsigned wdog_quiet = 0;

  task automatic run_wdog(insn_c x, int unsigned budget, string name, bit hung, bit resume);
    insn_c           y;
    int unsigned     waited;
    longint unsigned took;
    for (int unsigned a = 0; a < TCM_SIZE; a++) byte_writes[a] = 0;
    ctrl.wdog_budget = budget;
    x.wdog           = 1'b1;
    x.tag            = next_tag;
    next_tag         = (next_tag + 1) % WINDOW;
    make_ops(x);
    @(posedge clk);
    inflight.push_back(x);
    foreach (x.ops[j]) begin
      op_queue.push_back(x.ops[j]);
      op_owner.push_back(x);
    end
    waited = 0;
    while ((inflight.size() != 0 || op_queue.size() != 0 || flush_wait != 0 || flush) &&
           waited < BATCH_TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    repeat (8) @(posedge clk);
    ctrl.wdog_budget = WDOG_BUDGET_RESET;
    if (!x.seen_done) begin
      fail($sformatf("%s: never completed", name));
      inflight.delete();
      op_queue.delete();
      op_owner.delete();
      reset_dut(3);
      sync_models();
      return;
    end
    took = x.done_cycle - x.oldest_cycle;
    // released TCM writes drain at the banks' pace, so the bound holds for banks that meet
    // their own (the vector side gets 7 of every 8 cycles)
    if (x.got_watchdog && tcm_ready_pct == 100) begin
      if (took > budget && took - budget > wdog_worst) wdog_worst = took - budget;
      if (took > budget + 32)
        fail($sformatf("%s: abort took %0d cycles, budget %0d", name, took, budget));
    end
    if (x.got_fault && !x.got_watchdog) fail($sformatf("%s: fault without the watchdog", name));
    if (hung && !x.got_fault) fail($sformatf("%s: completed against a hung target", name));
    if (hung && x.got_fault && x.got_elem != x.vstart)
      fail($sformatf("%s: fault at element %0d, nothing was acknowledged", name, x.got_elem));
    if (hung && x.store && budget >= 16 && x.got_written == 0)
      fail($sformatf("%s: the abandoned write is not counted as possibly written", name));
    if (!x.store && x.got_written != 0)
      fail($sformatf("%s: a load reports %0d elements written", name, x.got_written));
    if (x.got_fault) wdog_faults++;
    else if (x.got_watchdog) wdog_clean++;
    else wdog_quiet++;
    if (verbose)
      $display(
          "%0d: %s: budget %0d watchdog %0d fault %0d elem %0d of %0d written %0d in %0d cycles",
          cycle,
          name,
          budget,
          x.got_watchdog,
          x.got_fault,
          x.got_elem,
          x.vl,
          x.got_written,
          took
      );

    // reference up to the reported element
    y = clone(x);
    if (x.got_fault) y.vl = x.got_elem;
    ref_run(y);
    if (hung) begin
      reset_dut(3);
      axi_hang = 1'b0;
    end
    compare(name);
    for (int unsigned a = 0; a < TCM_SIZE; a++) begin
      if (byte_writes[a] > 1)
        fail($sformatf("%s: TCM byte %h written %0d times", name, a, byte_writes[a]));
    end

    // resume from the reported element
    if (resume && x.got_fault) begin
      y = clone(x);
      y.vstart = x.got_elem;
      batch.push_back(y);
      run_batch({name, " resumed"});
      for (int unsigned a = 0; a < TCM_SIZE; a++) begin
        if (byte_writes[a] > 1)
          fail($sformatf(
               "%s: TCM byte %h written %0d times across the resume", name, a, byte_writes[a]));
      end
    end
  endtask

  task automatic test_watchdog();
    insn_c x;
    gnt_pct       = 100;
    issue_pct     = 100;
    tcm_ready_pct = 100;

    // hung AXI target: load, load behind a long arithmetic instruction, store
    axi_hang      = 1'b1;
    x             = new_insn(1'b0, MM_STRIDE, 3);
    x.vl          = 8;
    x.stride      = 64'h40;
    x.base        = AXI_BASE + 2048;
    run_wdog(x, 40, "watchdog on a hung AXI load", 1'b1, 1'b1);
    axi_hang = 1'b1;
    fake_oldest = 240;
    x = new_insn(1'b0, MM_UNIT, 2);
    x.vl = 32;
    x.dregs = 2;
    x.base = AXI_BASE + 4096 + 12;
    run_wdog(x, 64, "watchdog on a hung AXI load behind arithmetic", 1'b1, 1'b1);
    axi_hang = 1'b1;
    x = new_insn(1'b1, MM_STRIDE, 2);
    x.vl = 6;
    x.stride = 64'h24;
    x.base = AXI_BASE + 8192;
    run_wdog(x, 40, "watchdog on a hung AXI store", 1'b1, 1'b1);
    axi_hang = 1'b1;
    x = new_insn(1'b1, MM_UNIT, 3);
    x.vl = 16;
    x.dregs = 2;
    x.vstart = 3;
    x.base = AXI_BASE + 12288;
    run_wdog(x, 0, "watchdog at once on a hung AXI store", 1'b1, 1'b1);
    axi_hang = 1'b1;
    x = new_insn(1'b0, MM_IDX_UNORD, 3);
    x.vl = 16;
    x.dregs = 4;
    x.ieew = 3;
    x.base = AXI_BASE;
    for (int e = 0; e < 16; e++) begin
      longint unsigned addr;
      addr                         = 64 * e + 8 * (e % 3);
      ref_vrf[8+e/4][(e%4)*64+:64] = addr;
      vrf[8+e/4][(e%4)*64+:64]     = addr;
    end
    run_wdog(x, 24, "watchdog on a hung AXI gather", 1'b1, 1'b1);

    // slow TCM: the subordinate port holds its slot and the banks stall at random
    tcm_slot_mode = 1'b1;
    for (int unsigned n = 0; n < 48; n++) begin
      mem_mode_e   mode;
      bit          store;
      int unsigned budget;
      mode = n % 3 == 0 ? MM_UNIT : (n % 3 == 1 ? MM_STRIDE : MM_IDX_UNORD);
      store = n % 2 == 1;
      x = rand_insn(store, mode, $urandom_range(3));
      x.nf = 0;
      if (x.vl == 0) x.vl = 1;
      if (x.vstart >= x.vl) x.vstart = 0;
      if (mode == MM_STRIDE) begin
        x.stride = longint'((1 << x.eew) * $urandom_range(1, 4)) * ($urandom_range(1) ? 1 : -1);
      end
      if (mode == MM_IDX_UNORD && store && x.ieew == 0) x.store = 1'b0;
      if (mode == MM_IDX_UNORD) begin
        x.base = TCM_BASE + 4096 * $urandom_range(20);
        x.vd   = x.store ? 8 : 16;
        fill_index(x, 4096, 1'b0);
        x.nf   = 0;
        x.mode = MM_IDX_UNORD;
      end
      tcm_ready_pct = n % 4 < 2 ? 100 : $urandom_range(20, 99);
      budget = $urandom_range(3) == 0 ? $urandom_range(4) : $urandom_range(5, 60);
      run_wdog(x, budget, $sformatf("watchdog on slow TCM %0d", n), 1'b0, 1'b1);
    end
    tcm_slot_mode = 1'b0;
    tcm_ready_pct = 80;
    gnt_pct       = 60;
    issue_pct     = 80;
    $display(
        "watchdog: %0d aborts with a fault, %0d without, %0d completed first, oldest to done at most budget + %0d cycles",
        wdog_faults, wdog_clean, wdog_quiet, wdog_worst);
  endtask

  task automatic test_reset();
    for (int unsigned n = 0; n < 4; n++) begin
      int unsigned count;
      count = $urandom_range(2, 8);
      for (int unsigned k = 0; k < count; k++) begin
        insn_c x;
        x = rand_insn($urandom_range(1), MM_UNIT, $urandom_range(3));
        x.tag = next_tag;
        next_tag = (next_tag + 1) % WINDOW;
        make_ops(x);
        inflight.push_back(x);
        foreach (x.ops[j]) begin
          op_queue.push_back(x.ops[j]);
          op_owner.push_back(x);
        end
      end
      repeat ($urandom_range(5, 80)) @(posedge clk);
      #1 rst_n = 1'b0;
      inflight.delete();
      op_queue.delete();
      op_owner.delete();
      flush_wait = 0;
      repeat (3) @(posedge clk);
      #1 rst_n = 1'b1;
      sync_models();
      test_random(1, 8);
    end
  endtask

  int unsigned seed;
  string       only;

  always @(negedge clk) begin
    if (watch != 0 && rst_n && u_dut.take) begin
      for (int k = 0; k < 4; k++) begin
        if (u_dut.beat.slot[k].valid && (u_dut.beat.slot[k].addr - TCM_BASE) / 8 == watch / 8) begin
          $display("%0d: stage2 st %0d slot %0d elem %0d fire %0d overlap %0d sdq count %0d go %b",
                   cycle, u_dut.beat.store, k, u_dut.beat.slot[k].elem, u_dut.fire, u_dut.overlap,
                   u_dut.u_stu.count_r, u_dut.go);
          for (int e = 0; e < 16; e++) begin
            $display("   sdq %0d bank %0d word %0d axi %0d", e, u_dut.u_stu.sdq_r[e].bank,
                     u_dut.u_stu.sdq_r[e].req.word, u_dut.u_stu.sdq_r[e].axi);
          end
          $display("   head %0d probe bank %0d word %0d valid %0d", u_dut.u_stu.head_r,
                   u_dut.u_stu.i_probe[k].bank, u_dut.u_stu.i_probe[k].req.word,
                   u_dut.u_stu.i_probe[k].valid);
        end
      end
    end
    if (debug && rst_n) begin
      $display(
          "%0d: s1 ptr %0d ph %0d | s2 v %0d ptr %0d tag %0d unit %0d disc %0d bf %0d bl %0d ol %0d | head %0d wr %0d | take %0d acc %0d replay %0d fault %0d",
          cycle, u_dut.u_agu.u_opq.ptr_r, u_dut.u_agu.phase_r, u_dut.u_agu.u_route.s3_r.valid,
          u_dut.u_agu.u_route.s3_r.ptr, u_dut.u_agu.u_route.s3_r.tag, u_dut.u_agu.u_route.s3_r.unit,
          u_dut.u_agu.u_route.s3_r.discard, u_dut.u_agu.u_route.s3_r.beat_first, u_dut.u_agu.u_route.s3_r.beat_last,
          u_dut.u_agu.u_route.s3_r.op_last, u_dut.u_agu.u_opq.head_r, u_dut.u_agu.u_opq.wr_ptr_r, u_dut.take,
          u_dut.accept, u_dut.check.replay, u_dut.check.fault);
      $display(
          "      s1 emit %0d init %0d setup %0d dead %0d/%0d optag %0d first %0d last %0d avail %0d free %0d red %0d/%0d",
          u_dut.u_agu.s1_emit, u_dut.u_agu.s1_init, u_dut.u_agu.s1_setup, u_dut.u_agu.dead_r,
          u_dut.u_agu.dead_tag_r, u_dut.u_agu.op.tag, u_dut.u_agu.op.first, u_dut.u_agu.op.last,
          u_dut.u_agu.op_avail, u_dut.u_agu.free_op, u_dut.u_agu.redirect_replay,
          u_dut.u_agu.redirect_fault);
    end
  end

  `include "tb_lsu_seg.svh"
  `include "tb_lsu_stream.svh"

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    debug   = $test$plusargs("debug");
    verbose = $test$plusargs("verbose");
    void'($value$plusargs("watch=%h", watch));
    void'($urandom(seed));
    wr0_mode         = seed % 4;
    rst_n            = 1'b0;
    ctrl             = '0;
    ctrl.wdog_budget = WDOG_BUDGET_RESET;
    ctrl.axi_timeout = AXI_TIMEOUT_RESET;
    b_err            = AXR_OKAY;
    r                = '0;
    pmp_open();
    for (int unsigned a = 0; a < TCM_SIZE; a++) begin
      tcm_mem[a] = 8'($urandom());
      ref_tcm[a] = tcm_mem[a];
    end
    for (int unsigned a = 0; a < AXI_SIZE; a++) begin
      axi_mem[a] = 8'($urandom());
      ref_axi[a] = axi_mem[a];
    end
    for (int unsigned g = 0; g < NUM_EGS; g++) begin
      vrf[g]     = '0;
      ref_vrf[g] = '0;
    end
    randomize_regs();
    for (int unsigned g = 8; g < 16; g++) begin
      for (int k = 0; k < EG_W / 32; k++) vrf[g][k*32+:32] = $urandom();
      ref_vrf[g] = vrf[g];
    end
    reset_dut(4);
    if ($value$plusargs("only=%s", only)) begin
      case (only)
        "indexed": test_indexed();
        "overlap": test_overlap();
        "segment": test_strided_segment();
        "random": test_random(40, 8);
        "flush": test_flush();
        "reset": test_reset();
        "axi": begin
          test_axi();
          test_axi_burst();
          test_posted();
        end
        "perf": test_perf();
        "stream": test_stream();
        "watchdog": test_watchdog();
        "seg": test_segment_cases();
        "seg_load_words": test_seg_words(1'b1);
        "sparse": begin
          test_sparse();
          test_sparse_forms();
        end
        "fof_segment": test_fof_then_segment();
        default: ;
      endcase
      $display("tb_lsu only %s: %0d checks, %0d errors", only, checks, errors);
      if (errors != 0) $fatal(1, "tb_lsu failed");
      $finish;
    end
    // first access right after reset
    test_empty();
    test_unit_sweep();
    test_faults();
    test_ecc();
    test_overlap();
    test_whole_mask();
    test_strided_segment();
    test_segment_cases();
    test_indexed();
    test_axi();
    test_axi_burst();
    test_posted();
    test_watchdog();
    tcm_ready_pct = 40;
    gnt_pct = 30;
    wr0_mode = (seed + 1) % 4;
    test_random(20, 8);
    tcm_ready_pct = 95;
    gnt_pct = 95;
    issue_pct = 100;
    wr0_mode = (seed + 2) % 4;
    test_random(20, 8);
    tcm_ready_pct = 80;
    gnt_pct = 60;
    issue_pct = 80;
    test_perf();
    test_flush();
    test_reset();
    test_random(40, 8);
    test_fof_then_segment();
    $display("tb_lsu seed %0d: %0d checks, %0d errors, %0d ops, %0d pair writes: %s", seed, checks,
             errors, issued_ops, pair_writes, errors == 0 ? "PASS" : "FAIL");
    if (errors != 0) $fatal(1, "tb_lsu failed");
    $finish;
  end

  initial begin
    #50000000;
    $display("tb_lsu: global timeout");
    $fatal(1, "tb_lsu timed out");
  end

endmodule
