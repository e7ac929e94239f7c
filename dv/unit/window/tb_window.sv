module tb_window;

  import aly_pkg::*;
  import aly_window_pkg::*;

  localparam int CLK_HALF = 5;
  localparam int FAULT_BOUND = 16;
  localparam int NO_EG = -1;

  // kinds of generated instruction
  localparam int K_ARITH = 0;
  localparam int K_PERM = 1;
  localparam int K_LOAD = 2;
  localparam int K_STORE = 3;
  localparam int K_CSR = 4;
  localparam int K_NOP = 5;
  localparam int K_ILLEGAL = 6;

  // arithmetic forms
  localparam int F_NORMAL = 0;
  localparam int F_WIDE = 1;
  localparam int F_NARROW = 2;
  localparam int F_MASK = 3;
  localparam int F_MLOGIC = 4;

  logic                        clk;
  logic                        rst_n;

  // dut ports
  logic                        insn_valid;
  insn_t                       insn;
  logic                        insn_ready;
  logic                        retire_valid;
  logic                        retire_set_vl;
  vtype_t                      retire_vtype;
  logic     [        VL_W-1:0] retire_vl;
  logic     [        VL_W-1:0] retire_vstart;
  logic                        retire_vxsat;
  logic                        flush;
  logic                        window_empty;
  logic                        result_valid;
  logic                        result_ready;
  logic     [     CP_ID_W-1:0] result_id;
  rd_kind_e                    result_rd_kind;
  logic     [             4:0] result_rd;
  logic     [            63:0] result_data;
  logic     [             4:0] result_fflags;
  logic                        result_exc;
  cause_e                      result_cause;
  logic     [        VL_W-1:0] result_vstart;
  logic     [            63:0] result_tval;
  fault_src_e                  result_src;
  logic     [          VL_W:0] result_written;
  vrf_rd_t  [VRF_RD_PORTS-1:0] rd;
  logic     [        VLEN-1:0] v0;
  logic     [        VLEN-1:0] v0_next;
  vrf_wr_t  [VRF_WR_PORTS-1:0] wr;
  vrf_wr_t                     wr0;
  logic     [       UNITS-1:0] op_valid;
  eg_op_t   [       UNITS-1:0] op;
  logic     [       UNITS-1:0] unit_ready;
  logic                        mul_div_busy;
  logic                        fpu_div_busy;
  done_t                       perm_done;
  done_t                       mem_done;
  logic                        checked_valid;
  logic     [       TAG_W-1:0] checked_tag;
  logic     [      WINDOW-1:0] mem_clear;
  logic                        oldest_valid;
  logic     [       TAG_W-1:0] oldest_tag;
  vrf_wr_t                     ldu_wr;
  logic                        ldu_wr_gnt;
  vrf_wr_t                     perm_wr;
  logic                        perm_wr_gnt;
  vrf_wr_t                     wr1;
  logic                        store_pending;

  assign wr[0] = wr0;
  assign wr[1] = wr1;

  // divides and square roots take the divider, whose latency depends on the function and SEW
  // only: one cycle per quotient bit plus 5 for the integer divider, 60 cycles for FP64 and 31
  // for FP32
  function automatic bit is_div_op(eg_op_t o, int u);
    if (u == UQ_MUL) return o.func >= 8'(MUL_DIVU) && o.func <= 8'(MUL_REM);
    if (u == UQ_FPU) return o.func == 8'(FPU_DIV) || o.func == 8'(FPU_RDIV) || o.func == 8'(FPU_SQRT);
    return 0;
  endfunction

  function automatic int div_lat(eg_op_t o, int u);
    if (u == UQ_MUL) return is_div_op(o, u) ? (8 << int'(o.sew)) + 5 : LAT_MUL;
    if (is_div_op(o, u)) return (o.sew == SEW64) ? 60 : 31;
    return LAT_FMA;
  endfunction

  aly_window u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_insn_valid       (insn_valid),
      .i_insn             (insn),
      .o_insn_ready       (insn_ready),
      .o_retire_valid     (retire_valid),
      .o_retire_set_vl    (retire_set_vl),
      .o_retire_vtype     (retire_vtype),
      .o_retire_vl        (retire_vl),
      .o_retire_vstart    (retire_vstart),
      .o_retire_vxsat     (retire_vxsat),
      .o_flush            (flush),
      .o_window_empty     (window_empty),
      .o_result_valid     (result_valid),
      .i_result_ready     (result_ready),
      .o_result_id        (result_id),
      .o_result_rd_kind   (result_rd_kind),
      .o_result_rd        (result_rd),
      .o_result_data      (result_data),
      .o_result_fflags    (result_fflags),
      .o_result_exc       (result_exc),
      .o_result_cause     (result_cause),
      .o_result_vstart    (result_vstart),
      .o_result_tval      (result_tval),
      .o_result_src       (result_src),
      .o_result_written   (result_written),
      .o_rd               (rd),
      .i_v0               (v0),
      .i_v0_next          (v0_next),
      .i_wr0_pipes        (wr0),
      .o_alu_valid        (op_valid[UQ_ALU]),
      .o_alu_op           (op[UQ_ALU]),
      .i_alu_ready        (unit_ready[UQ_ALU]),
      .o_mul_valid        (op_valid[UQ_MUL]),
      .o_mul_op           (op[UQ_MUL]),
      .i_mul_div_busy     (mul_div_busy),
      .o_fpu_valid        (op_valid[UQ_FPU]),
      .o_fpu_op           (op[UQ_FPU]),
      .i_fpu_div_busy     (fpu_div_busy),
      .o_perm_valid       (op_valid[UQ_PERM]),
      .o_perm_op          (op[UQ_PERM]),
      .i_perm_ready       (unit_ready[UQ_PERM]),
      .o_mem_valid        (op_valid[UQ_MEM]),
      .o_mem_op           (op[UQ_MEM]),
      .i_mem_ready        (unit_ready[UQ_MEM]),
      .i_perm_done        (perm_done),
      .i_mem_done         (mem_done),
      .i_mem_checked_valid(checked_valid),
      .i_mem_checked_tag  (checked_tag),
      .o_mem_clear        (mem_clear),
      .i_store_chainable  ('0),
      .o_store_chain      (),
      .o_oldest_valid     (oldest_valid),
      .o_oldest_tag       (oldest_tag),
      .i_ldu_wr           (ldu_wr),
      .o_ldu_wr_gnt       (ldu_wr_gnt),
      .i_ldu_pair         ('0),
      .o_ldu_pair_gnt     (),
      .i_perm_wr          (perm_wr),
      .o_perm_wr_gnt      (perm_wr_gnt),
      .o_wr1              (wr1),
      .o_wr0_ldu          (),
      .o_store_pending    (store_pending),
      .o_head_fault       (),
      .i_stamp            ('0),
      .o_idx_valid        (),
      .o_idx_store        (),
      .o_idx_latency      ()
  );

  // random numbers
  int unsigned rng_state;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic int pick(int n);
    return int'(rnd() % n);
  endfunction

  function automatic bit chance(int percent);
    return pick(100) < percent;
  endfunction

  // expected EG op
  class OpM;
    int src_eg[SLOTS];
    int src_spread[SLOTS];
    int src_part[SLOTS];
    bit dst_valid;
    int dst_eg;
    int dst_mode;
    int dst_half;
    int dst_midx;
    int dst_done;
    int wr_eg;
    int kidx;
    int count;
    bit bits;
    bit collect;
    eg_op_t seen;
    bit issued;
    bit skipped;
    function new();
      for (int s = 0; s < SLOTS; s++) begin
        src_eg[s] = NO_EG;
        src_spread[s] = 0;
        src_part[s] = 0;
      end
      dst_valid = 0;
      wr_eg = NO_EG;
      bits = 0;
      collect = 0;
      issued = 0;
      skipped = 0;
    endfunction
  endclass

  class Instr;
    int seq;
    int kind;
    int form;
    int queue;
    insn_t insn;
    OpM ops[$];
    int wexp[NUM_EGS];
    int wact[NUM_EGS];
    int read_eg[$];
    int read_seq[$];
    int read_cnt[$];
    int tag;
    int next_op;
    int ops_recv;
    bit sparse;
    int fields;
    int data_log2;
    bit last_seen;
    bit fault_hit;
    bit fault;
    int fault_op;
    int fault_op0;
    int fault_elem;
    cause_e fault_cause;
    longint unsigned fault_tval;
    fault_src_e fault_src;
    int fault_written;
    bit trim;
    int trim_vl;
    bit scalar_valid;
    longint unsigned scalar;
    bit [4:0] fflags;
    bit vxsat;
    int evl;
    int elems_per_op;
    bit dut_retired;
    bit result_seen;
    int detect_cycle;
    int oldest_cycle;
    int free_count;
    int latency;
    bit checked;
    int checked_cycle;
    bit done_sent;
    int unit_ready_cycle;
    int writes_left;
    bit killed;
    function new();
      for (int e = 0; e < NUM_EGS; e++) begin
        wexp[e] = 0;
        wact[e] = 0;
      end
      next_op = 0;
      ops_recv = 0;
      sparse = 0;
      fields = 1;
      data_log2 = 0;
      last_seen = 0;
      fault_hit = 0;
      fault = 0;
      trim = 0;
      scalar_valid = 0;
      fflags = 0;
      vxsat = 0;
      dut_retired = 0;
      result_seen = 0;
      detect_cycle = -1;
      oldest_cycle = -1;
      free_count = 0;
      latency = -1;
      checked = 0;
      checked_cycle = -1;
      done_sent = 0;
      writes_left = 0;
      killed = 0;
    endfunction
  endclass

  typedef struct {
    int due;
    vrf_wr_t w;
  } pend_wr_t;

  typedef struct {
    Instr ins;
    int ready;
    vrf_wr_t w;
  } ld_wr_t;

  // testbench state
  int cycle;
  int reset_at;
  int st_resets;
  bit perf_mode;
  int fpu_first;
  int fpu_last;
  int errors;
  int seq_next;
  int n_insns;
  int tb_head;
  int tb_tail;
  Instr prog[$];
  Instr tag2ins[WINDOW];
  Instr cur;
  bit cur_valid;
  Instr stall_ins;
  Instr last_retired;
  bit stall_flush;

  int ver_seq[NUM_EGS];
  int ver_cnt[NUM_EGS];
  Instr ver_ins[NUM_EGS];
  int arch_seq[NUM_EGS];
  int arch_cnt[NUM_EGS];

  pend_wr_t fixed_q[FIXED_UNITS][$];
  Instr perm_q[$];
  int perm_wr_idx;
  ld_wr_t ld_q[$];
  Instr mem_q[$];
  Instr checked_q[$];

  // statistics
  int st_retired;
  int st_faults;
  int st_flushes;
  int st_ops[UNITS];
  int st_max_fault_lat;
  int st_bp_cycles;
  int st_killed;
  int st_reads;
  int st_dual_issue;
  int st_skipped;
  int st_empty;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  // register contents as seen through the v0 shadow
  function automatic logic [EG_W-1:0] eg_hash(int seq, int cnt, int eg);
    logic [EG_W-1:0] value;
    int unsigned h;
    h = 32'h9E37_79B9 ^ (seq * 32'h85EB_CA6B) ^ (cnt * 32'hC2B2_AE35) ^ (eg * 32'h27D4_EB2F);
    for (int k = 0; k < EG_W / 32; k++) begin
      h = h ^ (h << 13);
      h = h ^ (h >> 17);
      h = h ^ (h << 5);
      value[k*32+:32] = h;
      // about one bit in sixteen, so that masked memory accesses have chunks without an element
      if (seq % 3 == 0) value[k*32+:32] = h & (h >> 7) & (h >> 13) & (h >> 19);
    end
    return value;
  endfunction

  function automatic logic [VLEN-1:0] v0_value(int seq0, int cnt0, int seq1, int cnt1);
    return {eg_hash(seq1, cnt1, 1), eg_hash(seq0, cnt0, 0)};
  endfunction

  function automatic int regs_of(int lmul_log2);
    return (lmul_log2 <= 0) ? 1 : (1 << lmul_log2);
  endfunction

  function automatic int egs_of(int lmul_log2);
    return (lmul_log2 < 0) ? 1 : (EGS_PER_REG << lmul_log2);
  endfunction

  function automatic int pick_reg(int nregs);
    int r;
    if (chance(80)) r = pick(16);
    else r = pick(32);
    r = r - (r % nregs);
    if (r + nregs > 32) r = 0;
    return r;
  endfunction

  function automatic grp_t make_grp(int reg_base, int count, int shift, bit whole);
    grp_t g;
    g.valid = 1'b1;
    g.base  = EG_IDX_W'(reg_base * EGS_PER_REG);
    g.count = 5'(count);
    g.shift = 2'(shift);
    g.whole = whole;
    return g;
  endfunction

  function automatic bit grp_overlap(grp_t a, grp_t b);
    if (!a.valid || !b.valid) return 0;
    return (int'(a.base) < int'(b.base) + int'(b.count)) &&
           (int'(b.base) < int'(a.base) + int'(a.count));
  endfunction

  function automatic bit touches_v0(grp_t g);
    return g.valid && (int'(g.base) < EGS_PER_REG);
  endfunction

  // expected op sequence of an arithmetic or permute instruction
  function automatic void build_arith_ops(Instr x);
    insn_t n;
    int wsew;
    int count;
    n = x.insn;
    wsew = int'(n.vtype.sew);
    if ((n.wide_dst || n.narrow_dst || n.wide_src2) && x.kind != K_PERM) wsew = wsew + 1;
    count = 32 >> wsew;
    x.elems_per_op = count;
    if (x.kind == K_PERM && is_two_pass(n.unit, n.func)) begin
      build_two_pass_ops(x, count);
      return;
    end
    for (int i = 0; i < int'(n.nops); i++) begin
      OpM   m;
      grp_t g [SLOTS];
      m = new();
      g[SLOT_VS1] = n.src1;
      g[SLOT_VS2] = n.src2;
      g[SLOT_VD] = n.src3;
      for (int s = 0; s < SLOTS; s++) begin
        if (g[s].valid) begin
          m.src_eg[s] = int'(g[s].base) + (i >> g[s].shift);
          m.src_spread[s] = int'(g[s].shift);
          m.src_part[s] = i & ((1 << g[s].shift) - 1);
        end
      end
      m.kidx = i;
      m.count = count;
      m.dst_valid = n.dst.valid;
      m.dst_half = 0;
      m.dst_midx = 0;
      m.dst_done = 1;
      if (x.kind == K_PERM) begin
        m.dst_mode = int'(WM_FULL);
        m.dst_eg   = int'(n.dst.base) + i;
      end else if (x.form == F_MLOGIC) begin
        m.bits = 1;
        m.dst_mode = int'(WM_BITS);
        m.dst_eg = int'(n.dst.base) + i;
        m.wr_eg = m.dst_eg;
      end else if (x.form == F_MASK) begin
        m.dst_mode = int'(WM_MASK);
        m.dst_eg = int'(n.dst.base);
        m.dst_midx = i;
        m.wr_eg = m.dst_eg + ((i * count >= EG_W) ? 1 : 0);
      end else if (x.form == F_NARROW) begin
        m.dst_mode = int'(WM_NARROW);
        m.dst_eg = int'(n.dst.base) + (i >> 1);
        m.dst_half = i & 1;
        m.dst_done = ((i & 1) == 1 || i == int'(n.nops) - 1) ? 1 : 0;
        m.wr_eg = m.dst_eg;
      end else begin
        m.dst_mode = int'(WM_FULL);
        m.dst_eg = int'(n.dst.base) + i;
        m.wr_eg = m.dst_eg;
      end
      if (x.kind != K_PERM && m.wr_eg != NO_EG) x.wexp[m.wr_eg]++;
      x.ops.push_back(m);
    end
    if (x.kind == K_PERM && n.dst.valid) begin
      for (int e = 0; e < int'(n.dst.count); e++) x.wexp[int'(n.dst.base)+e] = 1;
    end
  endfunction

  // two-pass permutes: collect ops over the vs2 group, then one emit op per destination EG
  function automatic void build_two_pass_ops(Instr x, int count);
    insn_t n;
    int    g;
    n = x.insn;
    g = int'(n.src2.count);
    for (int i = 0; i < int'(n.nops); i++) begin
      OpM m;
      m = new();
      m.count = count;
      if (i < g) begin
        m.collect = 1;
        m.kidx = 0;
        m.src_eg[SLOT_VS2] = int'(n.src2.base) + i;
      end else begin
        int j;
        j = i - g;
        m.kidx = j;
        m.dst_valid = n.dst.valid;
        m.dst_eg = int'(n.dst.base) + j;
        m.dst_mode = int'(WM_FULL);
        m.dst_half = 0;
        m.dst_midx = 0;
        m.dst_done = 1;
        if (n.src3.valid) begin
          m.src_eg[SLOT_VS1] = int'(n.src1.base) + 2 * j;
          m.src_eg[SLOT_VD]  = int'(n.src3.base) + 2 * j + 1;
        end else if (n.src1.valid) begin
          m.src_eg[SLOT_VS1] = int'(n.src1.base) + (j >> n.src1.shift);
          m.src_spread[SLOT_VS1] = int'(n.src1.shift);
          m.src_part[SLOT_VS1] = j & ((1 << n.src1.shift) - 1);
        end
      end
      x.ops.push_back(m);
    end
    if (n.dst.valid) begin
      for (int e = 0; e < int'(n.dst.count); e++) x.wexp[int'(n.dst.base)+e] = 1;
    end
  endfunction

  // expected op sequence of a memory instruction, chunk by chunk and field by field
  function automatic void build_mem_ops(Instr x, int field_egs, int chunks, int data_log2,
                                        int index_log2, int elems);
    insn_t n;
    int fields;
    n = x.insn;
    fields = (n.mem_mode == MM_WHOLE || n.mem_mode == MM_MASK) ? 1 : int'(n.nf) + 1;
    x.elems_per_op = elems;
    x.fields = fields;
    x.data_log2 = data_log2;
    x.sparse = 1;
    for (int c = 0; c < chunks; c++) begin
      for (int f = 0; f < fields; f++) begin
        OpM m;
        int data_eg;
        m = new();
        m.kidx = c;
        m.count = elems;
        data_eg = int'((x.kind == K_STORE) ? n.src3.base : n.dst.base) + f * field_egs +
                  (c >> data_log2);
        if (n.src2.valid && f == 0) begin
          m.src_eg[SLOT_VS2] = int'(n.src2.base) + (c >> index_log2);
          m.src_spread[SLOT_VS2] = index_log2;
          m.src_part[SLOT_VS2] = c & ((1 << index_log2) - 1);
        end
        if (x.kind == K_STORE) begin
          m.src_eg[SLOT_VD] = data_eg;
          m.src_spread[SLOT_VD] = data_log2;
          m.src_part[SLOT_VD] = c & ((1 << data_log2) - 1);
        end else begin
          m.dst_valid = 1;
          m.dst_eg = data_eg;
          m.dst_mode = int'(WM_FULL);
          m.dst_half = 0;
          m.dst_midx = c & ((1 << data_log2) - 1);
          m.dst_done = (((c & ((1 << data_log2) - 1)) == (1 << data_log2) - 1) ||
                        c == chunks - 1) ? 1 : 0;
          m.wr_eg = data_eg;
        end
        x.ops.push_back(m);
      end
    end
  endfunction

  function automatic void gen_arith(Instr x);
    insn_t n;
    int sew;
    int lmul;
    int vlmax;
    int form;
    int unit;
    int dregs;
    int wsew;
    int count;
    n = x.insn;
    unit = pick(10);
    if (unit < 4) n.unit = U_ALU;
    else if (unit < 7) n.unit = U_MUL;
    else n.unit = U_FPU;
    sew  = (n.unit == U_FPU) ? 2 + pick(2) : pick(4);
    lmul = pick(5) - 1;
    form = pick(100);
    if (form < 55) form = F_NORMAL;
    else if (form < 67) form = F_WIDE;
    else if (form < 77) form = F_NARROW;
    else if (form < 92) form = F_MASK;
    else form = F_MLOGIC;
    if ((form == F_WIDE || form == F_NARROW) && (sew == 3 || lmul == 3)) form = F_NORMAL;
    if (form == F_MLOGIC) n.unit = U_ALU;
    x.form = form;
    n.vtype = '{vill: 1'b0, vma: 1'b0, vta: 1'b0, sew: sew_e'(sew), lmul: 3'(lmul)};
    vlmax = (VLEN << (lmul + 1)) >> (sew + 4);
    n.vl = VL_W'(chance(20) ? vlmax : 1 + pick(vlmax));
    n.vstart = chance(10) ? VL_W'(pick(int'(n.vl))) : '0;
    n.vm = chance(70);
    case (n.unit)
      U_ALU: n.func = 8'(pick(int'(ALU_MAX) + 1));
      U_MUL: n.func = 8'(chance(20) ? int'(MUL_DIVU) + pick(4) : pick(int'(MUL_NMSUB) + 1));
      default:
      n.func =
          8'(chance(15) ? (chance(50) ? int'(FPU_DIV) : int'(FPU_SQRT)) : int'(FPU_MACC) + pick(8));
    endcase
    n.src1 = '0;
    n.src2 = '0;
    n.src3 = '0;
    n.dst  = '0;
    wsew   = sew;
    case (form)
      F_WIDE: begin
        wsew = sew + 1;
        n.wide_dst = 1'b1;
        dregs = regs_of(lmul + 1);
        n.vd = 5'(pick_reg(dregs));
        n.dst = make_grp(int'(n.vd), egs_of(lmul + 1), 0, 1'b0);
        do begin
          n.vs2 = 5'(pick_reg(chance(50) ? dregs : regs_of(lmul)));
          n.wide_src2 = (int'(n.vs2) % dregs == 0) && chance(50);
          if (n.wide_src2) n.src2 = make_grp(int'(n.vs2), egs_of(lmul + 1), 0, chance(15));
          else n.src2 = make_grp(int'(n.vs2), egs_of(lmul), 1, chance(15));
        end while (grp_overlap(
            n.src2, n.dst
        ));
        if (chance(70)) begin
          do begin
            n.vs1  = 5'(pick_reg(regs_of(lmul)));
            n.src1 = make_grp(int'(n.vs1), egs_of(lmul), 1, chance(15));
          end while (grp_overlap(
              n.src1, n.dst
          ));
        end
      end
      F_NARROW: begin
        wsew = sew + 1;
        n.narrow_dst = 1'b1;
        n.wide_src2 = 1'b1;
        n.vd = 5'(pick_reg(regs_of(lmul)));
        n.dst = make_grp(int'(n.vd), egs_of(lmul), 0, 1'b0);
        do begin
          n.vs2  = 5'(pick_reg(regs_of(lmul + 1)));
          n.src2 = make_grp(int'(n.vs2), egs_of(lmul + 1), 0, chance(15));
        end while (grp_overlap(
            n.src2, n.dst
        ));
        if (chance(70)) begin
          do begin
            n.vs1  = 5'(pick_reg(regs_of(lmul)));
            n.src1 = make_grp(int'(n.vs1), egs_of(lmul), 1, chance(15));
          end while (grp_overlap(
              n.src1, n.dst
          ));
        end
      end
      F_MASK: begin
        n.mask_dst = 1'b1;
        n.vd = chance(40) ? 5'd0 : 5'(pick_reg(1));
        if (n.vd == 5'd0) n.vm = 1'b1;
        n.dst = make_grp(int'(n.vd), (int'(n.vl) > EG_W) ? 2 : 1, 0, 1'b0);
        do begin
          n.vs2  = 5'(pick_reg(regs_of(lmul)));
          n.src2 = make_grp(int'(n.vs2), egs_of(lmul), 0, chance(15));
        end while (grp_overlap(
            n.src2, n.dst
        ));
        if (chance(70)) begin
          do begin
            n.vs1  = 5'(pick_reg(regs_of(lmul)));
            n.src1 = make_grp(int'(n.vs1), egs_of(lmul), 0, chance(15));
          end while (grp_overlap(
              n.src1, n.dst
          ));
        end
      end
      F_MLOGIC: begin
        int egs;
        n.mask_dst = 1'b1;
        n.vm = 1'b1;
        n.func = 8'(int'(ALU_MAND) + pick(8));
        n.vl = VL_W'(1 + pick(VLEN));
        n.vstart = chance(10) ? VL_W'(pick(int'(n.vl))) : '0;
        egs = (int'(n.vl) + EG_W - 1) / EG_W;
        n.vd = 5'(pick_reg(1));
        n.dst = make_grp(int'(n.vd), egs, 0, 1'b0);
        n.vs2 = 5'(pick_reg(1));
        n.src2 = make_grp(int'(n.vs2), egs, 0, 1'b0);
        n.vs1 = 5'(pick_reg(1));
        n.src1 = make_grp(int'(n.vs1), egs, 0, 1'b0);
      end
      default: begin
        n.vd   = 5'(pick_reg(regs_of(lmul)));
        n.dst  = make_grp(int'(n.vd), egs_of(lmul), 0, 1'b0);
        n.vs2  = 5'(pick_reg(regs_of(lmul)));
        n.src2 = make_grp(int'(n.vs2), egs_of(lmul), 0, chance(15));
        if (chance(70)) begin
          n.vs1  = 5'(pick_reg(regs_of(lmul)));
          n.src1 = make_grp(int'(n.vs1), egs_of(lmul), 0, chance(15));
        end
        if (n.unit != U_ALU && chance(30)) begin
          n.src3 = n.dst;
        end
      end
    endcase
    if (!n.src1.valid) begin
      n.use_scalar = 1'b1;
      n.rs1 = {rnd(), rnd()};
    end
    if (!n.vm && touches_v0(n.dst) && !n.mask_dst) n.vm = 1'b1;
    n.mask_src = !n.vm;
    if (form == F_MLOGIC) begin
      n.nops = OPI_W'((int'(n.vl) + EG_W - 1) / EG_W);
    end else begin
      count  = 32 >> wsew;
      n.nops = OPI_W'((int'(n.vl) + count - 1) / count);
    end
    x.insn = n;
    x.evl  = int'(n.vl);
    build_arith_ops(x);
  endfunction

  function automatic void gen_perm(Instr x);
    insn_t n;
    int sew;
    int lmul;
    int vlmax;
    int srcegs;
    n = x.insn;
    n.unit = U_PERM;
    sew = pick(4);
    lmul = pick(4);
    n.vtype = '{vill: 1'b0, vma: 1'b0, vta: 1'b0, sew: sew_e'(sew), lmul: 3'(lmul)};
    vlmax = (VLEN << lmul) >> (sew + 3);
    n.vl = VL_W'(1 + pick(vlmax));
    n.vm = chance(70);
    n.func = 8'(pick(int'(PERM_FMV_S_F) + 1));
    // the 16-bit index group of vrgatherei16 at SEW 8 is twice the data group
    if (n.func == 8'(PERM_RGATHEREI16) && sew == 0 && lmul == 3) n.func = 8'(PERM_RGATHER_VV);
    srcegs = (int'(n.vl) * (8 << sew) + EG_W - 1) / EG_W;
    n.vs2 = 5'(pick_reg(regs_of(lmul)));
    n.src2 = make_grp(int'(n.vs2), egs_of(lmul), 0, 1'b1);
    if (is_two_pass(U_PERM, n.func)) begin
      int ilmul;
      n.nops = OPI_W'(int'(n.src2.count) + srcegs);
      if (n.func == 8'(PERM_RGATHER_VV)) begin
        n.vs1  = 5'(pick_reg(regs_of(lmul)));
        n.src1 = make_grp(int'(n.vs1), egs_of(lmul), 0, 1'b1);
      end else if (n.func == 8'(PERM_RGATHEREI16)) begin
        ilmul  = lmul + 1 - sew;
        n.vs1  = 5'(pick_reg(regs_of(ilmul)));
        n.src1 = make_grp(int'(n.vs1), egs_of(ilmul), (sew == 0) ? 0 : sew - 1, 1'b1);
        if (sew == 0) n.src3 = n.src1;
      end else if (n.func != 8'(PERM_SLIDEDOWN)) begin
        n.use_scalar = 1'b1;
        n.rs1 = {rnd(), rnd()};
      end
      do begin
        n.vd  = 5'(pick_reg(regs_of(lmul)));
        n.dst = make_grp(int'(n.vd), egs_of(lmul), 0, 1'b1);
      end while (grp_overlap(
          n.dst, n.src1
      ) || grp_overlap(
          n.dst, n.src2
      ));
      if (touches_v0(n.dst)) n.vm = 1'b1;
    end else if (chance(20)) begin
      n.rd_kind = RD_X;
      n.rd = 5'(pick(32));
      n.nops = 1;
      n.vm = 1'b1;
    end else begin
      n.nops = OPI_W'(srcegs);
      n.wide_dst = (n.func == 8'(PERM_WREDSUMU) || n.func == 8'(PERM_WREDSUM) ||
                    n.func == 8'(PERM_FWREDUSUM) || n.func == 8'(PERM_FWREDOSUM)) && sew != 3;
      if (chance(40)) begin
        n.vs1  = 5'(pick_reg(regs_of(lmul)));
        n.src1 = make_grp(int'(n.vs1), egs_of(lmul), 0, 1'b1);
      end
      do begin
        n.vd  = 5'(pick_reg(regs_of(lmul)));
        n.dst = make_grp(int'(n.vd), egs_of(lmul), 0, 1'b1);
      end while (grp_overlap(
          n.dst, n.src1
      ) || grp_overlap(
          n.dst, n.src2
      ));
      if (touches_v0(n.dst)) n.vm = 1'b1;
    end
    n.mask_src = !n.vm;
    x.insn = n;
    x.evl = int'(n.vl);
    if (n.rd_kind == RD_X) begin
      x.scalar_valid = 1;
      x.scalar = {rnd(), rnd()};
    end
    build_arith_ops(x);
  endfunction

  function automatic void gen_mem(Instr x, bit store);
    insn_t n;
    int sew;
    int lmul;
    int eew;
    int emul;
    int vlmax;
    int mode;
    int field_egs;
    int chunks;
    int data_log2;
    int index_log2;
    int elems;
    int widest;
    n = x.insn;
    n.unit = store ? U_ST : U_LD;
    sew = pick(4);
    lmul = pick(4);
    n.vtype = '{vill: 1'b0, vma: 1'b0, vta: 1'b0, sew: sew_e'(sew), lmul: 3'(lmul)};
    vlmax = (VLEN << lmul) >> (sew + 3);
    n.vl = VL_W'(1 + pick(vlmax));
    n.vm = chance(70);
    mode = pick(100);
    data_log2 = 0;
    index_log2 = 0;
    n.nf = 3'd0;
    if (mode < 55) n.mem_mode = MM_UNIT;
    else if (mode < 78) n.mem_mode = chance(50) ? MM_IDX_ORD : MM_IDX_UNORD;
    else if (mode < 88) n.mem_mode = MM_WHOLE;
    else if (mode < 94) n.mem_mode = MM_MASK;
    else n.mem_mode = store ? MM_UNIT : MM_FOF;
    eew  = pick(4);
    emul = lmul + eew - sew;
    if (emul < 0 || emul > 3) begin
      eew  = sew;
      emul = lmul;
    end
    case (n.mem_mode)
      MM_IDX_ORD, MM_IDX_UNORD: begin
        int iemul;
        n.mem_eew = sew_e'(sew);
        n.idx_eew = sew_e'(pick(4));
        iemul = lmul + int'(n.idx_eew) - sew;
        if (iemul < 0 || iemul > 3) begin
          n.idx_eew = sew_e'(sew);
          iemul = lmul;
        end
        widest = (int'(n.idx_eew) > sew) ? int'(n.idx_eew) : sew;
        data_log2 = widest - sew;
        index_log2 = widest - int'(n.idx_eew);
        elems = 32 >> widest;
        chunks = (int'(n.vl) + elems - 1) / elems;
        n.vd = 5'(pick_reg(regs_of(lmul)));
        n.dst = make_grp(int'(n.vd), egs_of(lmul), 0, 1'b0);
        do begin
          n.vs2  = 5'(pick_reg(regs_of(iemul)));
          n.src2 = make_grp(int'(n.vs2), egs_of(iemul), 0, 1'b0);
        end while (!store && grp_overlap(
            n.src2, n.dst
        ));
        field_egs = egs_of(lmul);
        x.evl = int'(n.vl);
      end
      MM_WHOLE: begin
        int regs;
        regs = 1 << pick(4);
        n.nf = 3'(regs - 1);
        n.mem_eew = sew_e'(eew);
        n.vm = 1'b1;
        n.vd = 5'(pick_reg(regs));
        n.dst = make_grp(int'(n.vd), regs * EGS_PER_REG, 0, 1'b0);
        elems = 32 >> eew;
        chunks = regs * EGS_PER_REG;
        field_egs = chunks;
        x.evl = regs * (64 >> eew);
        n.vstart = '0;
      end
      MM_MASK: begin
        n.mem_eew = SEW8;
        n.vm = 1'b1;
        n.vl = VL_W'(1 + pick(VLEN));
        x.evl = (int'(n.vl) + 7) / 8;
        elems = 32;
        chunks = (x.evl + 31) / 32;
        n.vd = 5'(pick_reg(1));
        n.dst = make_grp(int'(n.vd), chunks, 0, 1'b0);
        field_egs = chunks;
      end
      default: begin
        int regs;
        n.mem_eew = sew_e'(eew);
        if (mode >= 40 && mode < 55 && emul <= 1) begin
          n.nf = 3'(1 + pick(3));
        end
        regs = regs_of(emul);
        if ((int'(n.nf) + 1) * regs > 8) n.nf = 3'd0;
        elems = 32 >> eew;
        chunks = (int'(n.vl) + elems - 1) / elems;
        field_egs = regs * EGS_PER_REG;
        n.vd = 5'(pick_reg(regs));
        if (int'(n.vd) + (int'(n.nf) + 1) * regs > 32) n.vd = 5'd0;
        n.dst = make_grp(int'(n.vd), (int'(n.nf) + 1) * field_egs, 0, 1'b0);
        x.evl = int'(n.vl);
      end
    endcase
    if (n.mem_mode != MM_WHOLE) n.vstart = chance(10) ? VL_W'(pick(x.evl)) : '0;
    if (!store && !n.vm && touches_v0(n.dst)) n.vm = 1'b1;
    n.mask_src = !n.vm;
    if (store) begin
      n.src3 = n.dst;
      n.dst  = '0;
    end
    n.nops = OPI_W'(chunks * ((n.mem_mode == MM_WHOLE || n.mem_mode == MM_MASK) ? 1 :
                              int'(n.nf) + 1));
    x.insn = n;
    build_mem_ops(x, field_egs, chunks, data_log2, index_log2, elems);

    // faults and fault-only-first trims
    if (chance(store ? 5 : 8)) begin
      x.fault = 1;
      x.fault_op = pick(int'(n.nops));
      x.fault_op0 = x.fault_op;
      x.fault_elem = pick(VLMAX_MAX);
      x.fault_cause = store ? CAUSE_STORE_ACCESS : CAUSE_LOAD_ACCESS;
      x.fault_tval = {rnd(), rnd()};
      // source and count come from tval, so the random stream stays as it was
      x.fault_src = fault_src_e'(int'(FSRC_PMP) + int'(x.fault_tval % 8));
      x.fault_written = store ? int'((x.fault_tval >> 32) % (VLMAX_MAX + 1)) : 0;
    end else if (n.mem_mode == MM_FOF && chance(60)) begin
      x.trim = 1;
      x.trim_vl = 1 + pick(int'(n.vl));
    end
    if (!store) begin
      for (int i = 0; i < x.ops.size(); i++) begin
        if (x.fault && i >= x.fault_op) break;
        if (x.trim && x.ops[i].kidx * elems >= x.trim_vl) break;
        x.wexp[x.ops[i].wr_eg]++;
        x.writes_left++;
      end
    end
  endfunction

  // directed hazards ahead of the random stream
  function automatic void directed_arith(Instr x, unit_e unit, int func, int sew, int lmul,
                                         bit mask_dst, int vd, int vs2, int vl, bit vm);
    insn_t n;
    int count;
    n = x.insn;
    x.kind = K_ARITH;
    x.form = mask_dst ? F_MASK : F_NORMAL;
    n.unit = unit;
    n.func = 8'(func);
    n.vtype = '{vill: 1'b0, vma: 1'b0, vta: 1'b0, sew: sew_e'(sew), lmul: 3'(lmul)};
    n.vl = VL_W'(vl);
    n.vstart = '0;
    n.vm = vm;
    n.mask_src = !vm;
    n.mask_dst = mask_dst;
    n.vd = 5'(vd);
    n.vs2 = 5'(vs2);
    n.src2 = make_grp(vs2, egs_of(lmul), 0, 1'b0);
    n.use_scalar = 1'b1;
    n.dst = make_grp(vd, mask_dst ? 1 : egs_of(lmul), 0, 1'b0);
    count = 32 >> sew;
    n.nops = OPI_W'((vl + count - 1) / count);
    x.insn = n;
    x.evl = vl;
    build_arith_ops(x);
  endfunction

  function automatic void directed_insn(Instr x);
    case (x.seq)
      // LMUL 1 divide into v8 and an add into v9, read together at LMUL 2
      0: directed_arith(x, U_FPU, int'(FPU_DIV), 3, 0, 0, 8, 20, 8, 1);
      1: directed_arith(x, U_ALU, int'(ALU_ADD), 3, 0, 0, 9, 22, 8, 1);
      2: directed_arith(x, U_ALU, int'(ALU_ADD), 3, 1, 0, 16, 8, 16, 1);
      // LMUL 8 divide, a vl = 1 add into its first EG, then a reader of the whole group
      3: directed_arith(x, U_FPU, int'(FPU_DIV), 3, 3, 0, 8, 24, 64, 1);
      4: directed_arith(x, U_ALU, int'(ALU_ADD), 3, 3, 0, 8, 16, 1, 1);
      5: directed_arith(x, U_ALU, int'(ALU_ADD), 3, 3, 0, 16, 8, 64, 1);
      // mask producer, masked consumer at LMUL 4, next mask producer
      6: directed_arith(x, U_FPU, int'(FPU_MFLT), 2, 2, 1, 0, 8, 64, 1);
      7: directed_arith(x, U_ALU, int'(ALU_ADD), 2, 2, 0, 16, 20, 64, 0);
      default: directed_arith(x, U_FPU, int'(FPU_MFGT), 2, 2, 1, 0, 24, 64, 1);
    endcase
  endfunction

  localparam int DIRECTED = 9;

  function automatic Instr gen_insn();
    Instr x;
    int   r;
    x = new();
    x.seq = seq_next++;
    x.insn = '0;
    x.insn.id = CP_ID_W'(x.seq);
    x.insn.bits = rnd();
    x.insn.vxrm = 2'(pick(4));
    x.insn.frm = 3'(pick(5));
    x.insn.rs1 = {rnd(), rnd()};
    x.insn.rs2 = {rnd(), rnd()};
    r = pick(100);
    if (perf_mode) begin
      directed_arith(x, U_FPU, int'(FPU_MACC), 3, 3, 0, 8 + 8 * (x.seq % 2), 24, 64, 1);
      x.insn.src3 = x.insn.dst;
      x.ops.delete();
      for (int e = 0; e < NUM_EGS; e++) x.wexp[e] = 0;
      build_arith_ops(x);
    end else if (x.seq < DIRECTED) begin
      directed_insn(x);
    end else if (r < 2) begin
      x.kind = K_ILLEGAL;
      x.insn.illegal = 1'b1;
      x.insn.unit = unit_e'(pick(8));
      x.insn.vstart = VL_W'(pick(64));
      x.insn.nops = OPI_W'(pick(4));
    end else if (r < 6) begin
      x.kind = K_NOP;
      x.insn.unit = U_ALU;
      x.insn.nops = '0;
    end else if (r < 10) begin
      x.kind = K_CSR;
      x.insn.unit = U_CSR;
      x.insn.rd_kind = RD_X;
      x.insn.rd = 5'(pick(32));
      if (chance(60)) begin
        x.insn.func = 8'(CSR_VSETVLI);
        x.insn.new_vl = VL_W'(pick(VLMAX_MAX + 1));
        x.insn.new_vtype = '{
            vill: 1'b0,
            vma: 1'(pick(2)),
            vta: 1'(pick(2)),
            sew: sew_e'(pick(4)),
            lmul: 3'(pick(4))
        };
      end else begin
        x.insn.func = 8'(CSR_RS);
        x.insn.csr  = CSR_VSTART;
      end
    end else if (r < 18) begin
      x.kind = K_PERM;
      gen_perm(x);
    end else if (r < 32) begin
      x.kind = K_LOAD;
      gen_mem(x, 1'b0);
    end else if (r < 42) begin
      x.kind = K_STORE;
      gen_mem(x, 1'b1);
    end else begin
      x.kind = K_ARITH;
      gen_arith(x);
    end
    x.queue = int'(unit_queue(x.insn.unit));
    return x;
  endfunction

  // expected element enables of one op, from the v0 value the instruction must see
  function automatic void expect_elems(Instr x, OpM m, logic [VLEN-1:0] mask,
                                       output logic [MAX_ELEMS_EG-1:0] en,
                                       output logic [MAX_ELEMS_EG-1:0] raw);
    en  = '0;
    raw = '0;
    if (m.bits) begin
      int lo;
      int hi;
      lo = int'(x.insn.vstart) - m.kidx * EG_W;
      hi = x.evl - m.kidx * EG_W;
      if (lo < 0) lo = 0;
      if (lo > EG_W) lo = EG_W;
      if (hi < 0) hi = 0;
      if (hi > EG_W) hi = EG_W;
      if (lo > hi) lo = hi;
      en[8:0]  = 9'(lo);
      en[17:9] = 9'(hi);
      return;
    end
    for (int j = 0; j < m.count; j++) begin
      int e;
      e = m.kidx * m.count + j;
      raw[j] = (e < VLEN) ? mask[e] : 1'b0;
      en[j] = (e >= int'(x.insn.vstart)) && (e < x.evl) && (x.insn.vm || raw[j]);
    end
  endfunction

  // fake register file: write version tracking
  function automatic void vrf_write(vrf_wr_t w, int port);
    Instr x;
    int   e;
    x = tag2ins[w.tag];
    if (x == null) begin
      fail($sformatf("write port %0d: tag %0d has no entry", port, w.tag));
      return;
    end
    e = int'(w.dst.eg);
    if (w.dst.mode == WM_MASK) begin
      if (int'(w.dst.midx) * (32 >> int'(w.sew)) >= EG_W) e = e + 1;
    end
    if (x.wexp[e] == 0) begin
      fail($sformatf("seq %0d writes EG %0d outside its destination", x.seq, e));
    end
    if (ver_seq[e] > x.seq) begin
      fail($sformatf("WAW: seq %0d writes EG %0d after younger seq %0d", x.seq, e, ver_seq[e]));
    end else if (ver_seq[e] < x.seq) begin
      if (ver_ins[e] != null && ver_cnt[e] != ver_ins[e].wexp[e]) begin
        fail($sformatf(
             "WAW: seq %0d writes EG %0d before older seq %0d finished it", x.seq, e, ver_seq[e]));
      end
      ver_seq[e] = x.seq;
      ver_cnt[e] = 1;
      ver_ins[e] = x;
    end else begin
      ver_cnt[e]++;
    end
    x.wact[e]++;
    x.fflags |= w.fflags;
    x.vxsat |= w.vxsat;
  endfunction

  function automatic bit older_mem_unchecked(Instr x);
    foreach (prog[k]) begin
      if (prog[k] == x) return 0;
      if ((prog[k].kind == K_LOAD || prog[k].kind == K_STORE) && !prog[k].dut_retired) begin
        if (!(prog[k].checked && prog[k].checked_cycle < cycle) && !prog[k].done_sent) return 1;
        if (prog[k].done_sent && prog[k].fault) return 1;
      end
    end
    return 0;
  endfunction

  function automatic bit op_active(Instr x, int k, logic [VLEN-1:0] mask);
    logic [MAX_ELEMS_EG-1:0] en;
    logic [MAX_ELEMS_EG-1:0] raw;
    expect_elems(x, x.ops[k], mask, en, raw);
    return en != '0;
  endfunction

  // an op the window passes over is never written, so its write leaves the expected count
  function automatic void skip_op(Instr x, int k);
    x.ops[k].skipped = 1;
    st_skipped++;
    if (x.kind == K_LOAD && !(x.fault && k >= x.fault_op0) &&
        !(x.trim && x.ops[k].kidx * x.ops[k].count >= x.trim_vl)) begin
      x.wexp[x.ops[k].wr_eg]--;
      x.writes_left--;
    end
  endfunction

  // next op of a memory access under the mask the window sees: the following field, or field 0
  // of the next chunk with an active element; with nothing active at all, op 0 alone
  function automatic void sparse_expect(Instr x, inout int num, output bit last, output int done);
    int c;
    int nc;
    if (num % x.fields == 0) begin
      int k;
      k = num;
      while (k < x.ops.size() && !op_active(x, k, v0)) k += x.fields;
      if (k < x.ops.size()) num = k;
      else if (num != 0) num = -1;
    end
    last = 0;
    done = 0;
    if (num < 0) return;
    c  = x.ops[num].kidx;
    nc = -1;
    for (int k = (c + 1) * x.fields; k < x.ops.size() && nc < 0; k += x.fields) begin
      if (op_active(x, k, v0)) nc = x.ops[k].kidx;
    end
    last = nc < 0 && ((num % x.fields == x.fields - 1) || !op_active(x, num, v0));
    done = (x.ops[num].dst_done != 0 || nc < 0 || (nc >> x.data_log2) != (c >> x.data_log2)) ? 1 : 0;
  endfunction

  // issue monitor: op fields, read ports, barrier, then hand the op to the fake unit
  function automatic void see_issue(int u);
    eg_op_t o;
    Instr x;
    OpM m;
    int num;
    bit exp_first;
    bit exp_last;
    int exp_done;
    o = op[u];
    x = tag2ins[o.tag];
    st_ops[u]++;
    if (x == null) begin
      fail($sformatf("unit %0d issues for empty tag %0d", u, o.tag));
      return;
    end
    if (x.queue != u) fail($sformatf("seq %0d issued to unit %0d", x.seq, u));
    if (x.next_op >= x.ops.size()) begin
      fail($sformatf("seq %0d op %0d issued after its last op", x.seq, o.idx));
      return;
    end
    num = x.next_op;
    exp_last = num == x.ops.size() - 1;
    exp_done = -1;
    if (u == UQ_MEM && x.sparse) begin
      sparse_expect(x, num, exp_last, exp_done);
      if (num < 0) begin
        fail($sformatf("seq %0d chunk %0d issued with no active element left", x.seq, o.idx));
        return;
      end
    end

    // memory ops carry their chunk, every other op its number
    if ((u == UQ_MEM) ? (int'(o.idx) != x.ops[num].kidx) : (int'(o.idx) != num)) begin
      fail($sformatf(
           "seq %0d op %0d issued, expected op %0d of %0d", x.seq, o.idx, num, x.ops.size()));
      return;
    end
    exp_first = 1;
    for (int k = 0; k < num; k++) if (x.ops[k].issued) exp_first = 0;
    for (int k = x.next_op; k < num; k++) skip_op(x, k);
    m = x.ops[num];
    x.next_op = num + 1;
    m.seen   = o;
    m.issued = 1;
    if (o.first != exp_first || o.last != exp_last) begin
      fail($sformatf("seq %0d op %0d first/last %0d/%0d, expected %0d/%0d", x.seq, num, o.first,
                     o.last, exp_first, exp_last));
    end
    if (u == UQ_MEM && o.last) begin
      if (x.sparse && o.elem_en == '0) st_empty++;
      x.last_seen = 1;
      for (int k = num + 1; k < x.ops.size(); k++) skip_op(x, k);
      x.next_op = x.ops.size();
    end
    if (x.kind == K_PERM && o.wr != m.dst_valid) begin
      fail($sformatf("seq %0d op %0d wr %0d, expected %0d", x.seq, o.idx, o.wr, m.dst_valid));
    end
    if (m.dst_valid && (x.kind != K_PERM || is_two_pass(x.insn.unit, x.insn.func))) begin
      if (int'(o.dst.eg) != m.dst_eg || int'(o.dst.mode) != m.dst_mode ||
          int'(o.dst.half) != m.dst_half || int'(o.dst.midx) != m.dst_midx ||
          (m.dst_mode != int'(WM_MASK) && m.dst_mode != int'(WM_BITS) &&
           int'(o.dst.eg_done) != (exp_done >= 0 ? exp_done : m.dst_done))) begin
        fail($sformatf(
             "seq %0d op %0d dst eg %0d mode %0d half %0d midx %0d done %0d, expected %0d %0d %0d %0d %0d",
             x.seq,
             o.idx,
             o.dst.eg,
             o.dst.mode,
             o.dst.half,
             o.dst.midx,
             o.dst.eg_done,
             m.dst_eg,
             m.dst_mode,
             m.dst_half,
             m.dst_midx,
             exp_done >= 0 ? exp_done : m.dst_done
             ));
      end
    end
    for (int s = 0; s < SLOTS; s++) begin
      opnd_sel_t sel;
      case (s)
        SLOT_VS1: sel = o.opb;
        SLOT_VS2: sel = o.opa;
        default:  sel = o.opc;
      endcase
      if (sel.valid != (m.src_eg[s] != NO_EG)) begin
        fail($sformatf("seq %0d op %0d slot %0d operand valid %0d", x.seq, o.idx, s, sel.valid));
      end else if (sel.valid) begin
        vrf_rd_t r;
        r = rd[sel.port];
        if (!r.valid || int'(r.eg) != m.src_eg[s] || int'(r.spread) != m.src_spread[s] ||
            int'(r.part) != m.src_part[s]) begin
          fail($sformatf(
               "seq %0d op %0d slot %0d read eg %0d/%0d/%0d, expected %0d/%0d/%0d",
               x.seq,
               o.idx,
               s,
               r.eg,
               r.spread,
               r.part,
               m.src_eg[s],
               m.src_spread[s],
               m.src_part[s]
               ));
        end else begin
          x.read_eg.push_back(m.src_eg[s]);
          x.read_seq.push_back(ver_seq[m.src_eg[s]]);
          x.read_cnt.push_back(ver_cnt[m.src_eg[s]]);
          st_reads++;
        end
      end
    end
    if (u != UQ_MEM && older_mem_unchecked(x)) begin
      fail($sformatf("barrier: seq %0d op %0d issued behind an unchecked memory entry", x.seq, o.idx
           ));
    end

    // fake units
    if (u < FIXED_UNITS) begin
      pend_wr_t p;
      int lat;
      lat = (u == UQ_ALU) ? LAT_ALU : div_lat(o, u);
      p.due = cycle + lat;
      p.w = '0;
      p.w.valid = 1'b1;
      p.w.tag = o.tag;
      p.w.dst = o.dst;
      p.w.sew = o.sew;
      p.w.elem_en = o.elem_en;
      p.w.last = o.last;
      p.w.fflags = (u == UQ_FPU) ? 5'(rnd() & (chance(20) ? 5'h1f : 5'h0)) : '0;
      p.w.vxsat = (u == UQ_ALU) && chance(5);
      p.w.data = {8{rnd()}};
      fixed_q[u].push_back(p);
    end else if (u == UQ_PERM) begin
      x.ops_recv++;
      if (o.last) begin
        x.unit_ready_cycle = cycle + 2 + pick(10);
        perm_q.push_back(x);
      end
    end else begin
      x.ops_recv++;
      if (x.kind == K_LOAD) begin
        if (!(x.fault && num >= x.fault_op) && !(x.trim && m.kidx * m.count >= x.trim_vl)) begin
          ld_wr_t l;
          l.ins = x;
          l.ready = cycle + 2 + pick(6);
          l.w = '0;
          l.w.valid = 1'b1;
          l.w.tag = o.tag;
          l.w.dst = o.dst;
          l.w.elem_en = o.elem_en;
          l.w.data = {8{rnd()}};
          ld_q.push_back(l);
        end
      end
      if (o.first) mem_q.push_back(x);
      // a fault planted on a skipped op moves to the next op sent, or behind the last one
      if (x.fault && !x.fault_hit && (num >= x.fault_op || o.last)) begin
        x.fault_op = (num >= x.fault_op) ? num : num + 1;
        x.fault_hit = 1;
        x.unit_ready_cycle = cycle + 2 + pick(6);
      end
      if (o.last && !x.fault) x.unit_ready_cycle = cycle + 1 + pick(8);
    end
  endfunction

  // retire checks: reads against the in-order model, writes, enables
  function automatic void check_retire(Instr x);
    logic [VLEN-1:0] mask;
    for (int k = 0; k < x.read_eg.size(); k++) begin
      int e;
      e = x.read_eg[k];
      if (x.read_seq[k] != arch_seq[e] || x.read_cnt[k] != arch_cnt[e]) begin
        fail($sformatf(
             "seq %0d read EG %0d saw seq %0d/%0d, expected seq %0d/%0d",
             x.seq,
             e,
             x.read_seq[k],
             x.read_cnt[k],
             arch_seq[e],
             arch_cnt[e]
             ));
      end
    end
    mask = v0_value(arch_seq[0], arch_cnt[0], arch_seq[1], arch_cnt[1]);
    foreach (x.ops[i]) begin
      logic [MAX_ELEMS_EG-1:0] en;
      logic [MAX_ELEMS_EG-1:0] raw;
      if (x.ops[i].skipped) begin
        expect_elems(x, x.ops[i], mask, en, raw);
        if (en != '0) fail($sformatf("seq %0d op %0d passed over with elements %h", x.seq, i, en));
        continue;
      end
      if (!x.ops[i].issued) begin
        if (!x.fault && !x.trim) fail($sformatf("seq %0d op %0d never issued", x.seq, i));
        continue;
      end
      if (x.ops[i].collect) continue;
      expect_elems(x, x.ops[i], mask, en, raw);
      if (x.ops[i].seen.elem_en != en) begin
        fail($sformatf("seq %0d op %0d elem_en %h expected %h", x.seq, i, x.ops[i].seen.elem_en, en
             ));
      end
      if (!x.ops[i].bits && x.insn.mask_src && x.ops[i].seen.mask_bits != raw) begin
        fail($sformatf(
             "seq %0d op %0d mask_bits %h expected %h", x.seq, i, x.ops[i].seen.mask_bits, raw));
      end
    end
    for (int e = 0; e < NUM_EGS; e++) begin
      if (x.wact[e] != x.wexp[e]) begin
        fail($sformatf(
             "seq %0d wrote EG %0d %0d times, expected %0d", x.seq, e, x.wact[e], x.wexp[e]));
      end
      if (x.wexp[e] != 0) begin
        arch_seq[e] = x.seq;
        arch_cnt[e] = x.wexp[e];
      end
    end
    st_retired++;
  endfunction

  function automatic bit is_vset(Instr x);
    return x.kind == K_CSR && x.insn.func == 8'(CSR_VSETVLI);
  endfunction

  function automatic bit excepts(Instr x);
    return x.kind == K_ILLEGAL || (x.fault && (x.kind == K_LOAD || x.kind == K_STORE));
  endfunction

  function automatic void see_result();
    Instr x;
    longint unsigned data;
    x = null;
    foreach (prog[k]) begin
      if (!prog[k].result_seen) begin
        x = prog[k];
        break;
      end
    end
    if (x == null) begin
      fail($sformatf("result id %0d with no instruction outstanding", result_id));
      return;
    end
    if (result_id != x.insn.id) begin
      fail($sformatf("result id %0d, expected seq %0d id %0d", result_id, x.seq, x.insn.id));
    end
    x.result_seen = 1;
    if (result_exc != excepts(x)) fail($sformatf("seq %0d exc %0d", x.seq, result_exc));
    if (x.kind == K_ILLEGAL) begin
      if (result_cause != CAUSE_ILLEGAL || result_tval != 64'(x.insn.bits) ||
          result_vstart != x.insn.vstart || result_src != FSRC_ILLEGAL || result_written != 0) begin
        fail($sformatf("seq %0d illegal report wrong", x.seq));
      end
    end else if (excepts(x)) begin
      if (result_cause != x.fault_cause || result_tval != x.fault_tval ||
          int'(result_vstart) != x.fault_elem || result_src != x.fault_src ||
          int'(result_written) != x.fault_written) begin
        fail($sformatf(
             "seq %0d fault report cause %0d vstart %0d src %0d written %0d", x.seq, result_cause,
             result_vstart, result_src, result_written));
      end
    end else if (result_src != FSRC_NONE || result_written != 0) begin
      fail($sformatf("seq %0d src %0d written %0d without an exception", x.seq, result_src,
           result_written));
    end
    if (result_rd_kind != x.insn.rd_kind || result_rd != x.insn.rd) begin
      fail($sformatf("seq %0d rd wrong", x.seq));
    end
    data = 0;
    if (x.kind == K_CSR) data = is_vset(x) ? 64'(x.insn.new_vl) : x.insn.rs1;
    if (x.scalar_valid) data = x.scalar;
    if (x.insn.rd_kind != RD_NONE && !excepts(x) && result_data != data) begin
      fail($sformatf("seq %0d data %h expected %h", x.seq, result_data, data));
    end
    if (result_fflags != x.fflags) begin
      fail($sformatf("seq %0d fflags %h expected %h", x.seq, result_fflags, x.fflags));
    end
    if (excepts(x)) begin
      if (x.latency < 0) x.latency = x.free_count;
      if (x.latency > FAULT_BOUND) begin
        fail($sformatf("seq %0d fault reported after %0d cycles", x.seq, x.latency));
      end
      if (x.latency > st_max_fault_lat) st_max_fault_lat = x.latency;
      st_faults++;
    end
  endfunction

  function automatic void see_retire();
    Instr x;
    x = null;
    foreach (prog[k]) begin
      if (!prog[k].dut_retired) begin
        x = prog[k];
        break;
      end
    end
    if (x == null) begin
      fail("retire with no instruction outstanding");
      return;
    end
    x.dut_retired = 1;
    last_retired = x;
    tb_head = (tb_head + 1) % WINDOW;
    if (retire_set_vl != (is_vset(x) || (x.trim && !x.fault))) begin
      fail($sformatf("seq %0d set_vl %0d", x.seq, retire_set_vl));
    end else if (is_vset(
            x
        ) && (retire_vl != x.insn.new_vl || retire_vtype != x.insn.new_vtype)) begin
      fail($sformatf("seq %0d vset retire vl/vtype wrong", x.seq));
    end else if (x.trim && !x.fault && int'(retire_vl) != x.trim_vl) begin
      fail($sformatf("seq %0d trimmed vl %0d expected %0d", x.seq, retire_vl, x.trim_vl));
    end
    if (excepts(x)) begin
      int vs;
      vs = (x.kind == K_ILLEGAL) ? int'(x.insn.vstart) : x.fault_elem;
      if (int'(retire_vstart) != vs) fail($sformatf("seq %0d retire vstart wrong", x.seq));
    end else if (retire_vstart != '0) begin
      fail($sformatf("seq %0d retire vstart %0d", x.seq, retire_vstart));
    end
    if (retire_vxsat != x.vxsat) fail($sformatf("seq %0d vxsat %0d", x.seq, retire_vxsat));
  endfunction

  function automatic void see_flush();
    Instr last;
    Instr keep [$];
    last = null;
    st_flushes++;
    foreach (prog[k]) begin
      if (prog[k].dut_retired) begin
        last = prog[k];
        keep.push_back(prog[k]);
      end else begin
        prog[k].killed = 1;
        st_killed++;
        for (int e = 0; e < NUM_EGS; e++) begin
          if (prog[k].wact[e] != 0) begin
            fail($sformatf(
                 "flushed seq %0d kind %0d unit %0d had written EG %0d (fault seq %0d kind %0d)",
                 prog[k].seq,
                 prog[k].kind,
                 prog[k].queue,
                 e,
                 last_retired.seq,
                 last_retired.kind
                 ));
          end
        end
      end
    end
    if (last == null) last = last_retired;
    if (last == null || !excepts(last)) fail("flush without a faulting instruction retired");
    if (stall_ins != null && stall_ins.killed) stall_ins = null;
    prog = keep;
    for (int t = 0; t < WINDOW; t++) begin
      if (tag2ins[t] != null && tag2ins[t].killed) tag2ins[t] = null;
    end
    tb_tail = tb_head;
    for (int u = 0; u < FIXED_UNITS; u++) begin
      if (fixed_q[u].size() != 0) fail("flush with live writes in a fixed pipe");
      fixed_q[u].delete();
    end
    perm_q.delete();
    perm_wr_idx = 0;
    ld_q.delete();
    begin
      Instr mkeep[$];
      foreach (mem_q[k]) if (!mem_q[k].killed) mkeep.push_back(mem_q[k]);
      mem_q = mkeep;
    end
    begin
      Instr ckeep[$];
      foreach (checked_q[k]) if (!checked_q[k].killed) ckeep.push_back(checked_q[k]);
      checked_q = ckeep;
    end
    if (cur_valid) cur_valid = 0;
    if (stall_flush) stall_flush = 0;
  endfunction

  // per-cycle stimulus
  task automatic drive();
    vrf_wr_t merged;
    int writers;

    // dispatch
    if (!cur_valid && seq_next < n_insns && !stall_flush &&
        (stall_ins == null || stall_ins.result_seen) &&
        (perf_mode || chance(
            80
        ))) begin
      cur = gen_insn();
      cur_valid = 1;
    end
    insn_valid = cur_valid;
    insn = cur_valid ? cur.insn : '0;

    // units
    unit_ready[UQ_ALU] = perf_mode || chance(90);
    // the multiplier and FPU hold back only a divide, while their divider is busy
    unit_ready[UQ_MUL] = 1'b1;
    unit_ready[UQ_FPU] = 1'b1;
    mul_div_busy = !perf_mode && chance(15);
    fpu_div_busy = !perf_mode && chance(15);
    unit_ready[UQ_PERM] = perf_mode || chance(80);
    unit_ready[UQ_MEM] = perf_mode || chance(80);
    result_ready = perf_mode || chance(70);

    // write port 0: fixed pipes, exactly LAT after issue
    merged = '0;
    writers = 0;
    for (int u = 0; u < FIXED_UNITS; u++) begin
      if (fixed_q[u].size() != 0) begin
        int k;
        k = -1;
        foreach (fixed_q[u][j]) if (fixed_q[u][j].due == cycle) k = j;
        if (k >= 0) begin
          merged = merged | fixed_q[u][k].w;
          writers++;
          fixed_q[u].delete(k);
        end
      end
    end
    if (writers > 1) fail("write port 0 driven by more than one pipe");
    wr0 = merged;

    // write port 1 requests
    ldu_wr = '0;
    if (ld_q.size() != 0 && ld_q[0].ready <= cycle && mem_clear[ld_q[0].w.tag]) begin
      ldu_wr = ld_q[0].w;
    end
    perm_wr   = '0;
    perm_done = '0;
    if (perm_q.size() != 0 && perm_q[0].unit_ready_cycle <= cycle) begin
      Instr x;
      x = perm_q[0];
      if (x.insn.dst.valid && perm_wr_idx < int'(x.insn.dst.count)) begin
        perm_wr.valid = 1'b1;
        perm_wr.tag = TAG_W'(x.tag);
        perm_wr.dst.eg = EG_IDX_W'(int'(x.insn.dst.base) + perm_wr_idx);
        perm_wr.dst.mode = WM_FULL;
        perm_wr.dst.eg_done = 1'b1;
        perm_wr.last = perm_wr_idx == int'(x.insn.dst.count) - 1;
        perm_wr.data = {8{rnd()}};
      end else begin
        perm_done.valid = 1'b1;
        perm_done.tag = TAG_W'(x.tag);
        perm_done.scalar_valid = x.scalar_valid;
        perm_done.scalar = x.scalar;
        perm_done.fflags = chance(10) ? 5'(rnd()) : '0;
        x.fflags |= perm_done.fflags;
        x.done_sent = 1;
        perm_q.pop_front();
        perm_wr_idx = 0;
      end
    end

    // memory pipe: checked and done, in order
    checked_valid = 1'b0;
    checked_tag = '0;
    mem_done = '0;
    if (checked_q.size() != 0) begin
      checked_valid = 1'b1;
      checked_tag = TAG_W'(checked_q[0].tag);
      checked_q[0].checked = 1;
      checked_q[0].checked_cycle = cycle;
      checked_q.pop_front();
    end
    foreach (mem_q[k]) begin
      Instr x;
      bit   ops_done;
      x = mem_q[k];
      ops_done = x.fault ? x.fault_hit : x.last_seen;
      if (!ops_done || x.unit_ready_cycle > cycle) continue;
      if (!x.fault && !x.checked && !x.done_sent) begin
        bit queued;
        queued = 0;
        foreach (checked_q[j]) if (checked_q[j] == x) queued = 1;
        if (!queued && (x.kind == K_LOAD || mem_clear[x.tag])) checked_q.push_back(x);
        continue;
      end
      if (!x.fault && !(x.checked && x.checked_cycle < cycle)) continue;
      if (x.kind == K_LOAD && x.writes_left != 0) continue;
      if (!mem_done.valid && !x.done_sent && chance(70)) begin
        mem_done.valid = 1'b1;
        mem_done.tag = TAG_W'(x.tag);
        mem_done.fault = x.fault;
        mem_done.cause = x.fault ? x.fault_cause : CAUSE_NONE;
        mem_done.src = x.fault ? x.fault_src : FSRC_NONE;
        mem_done.written = x.fault ? (VL_W + 1)'(x.fault_written) : '0;
        mem_done.elem = x.fault ? VL_W'(x.fault_elem) : (x.trim ? VL_W'(x.trim_vl) : '0);
        mem_done.trim = x.trim;
        mem_done.tval = x.fault ? x.fault_tval : '0;
        x.done_sent = 1;
        if (x.fault) x.detect_cycle = cycle;
      end
    end
    begin
      Instr mkeep[$];
      foreach (mem_q[k]) if (!mem_q[k].done_sent) mkeep.push_back(mem_q[k]);
      mem_q = mkeep;
    end

    // v0 shadow from the versions landed so far
    v0 = v0_value(ver_seq[0], ver_cnt[0], ver_seq[1], ver_cnt[1]);
    v0_next = v0;
  endtask

  // per-cycle observation, after the outputs settle
  task automatic sample ();
    int used_ports;
    int issued;

    // writes land before same-cycle reads
    if (wr[0].valid) vrf_write(wr[0], 0);
    if (wr[1].valid) vrf_write(wr[1], 1);
    v0_next = v0_value(ver_seq[0], ver_cnt[0], ver_seq[1], ver_cnt[1]);
    if (ldu_wr_gnt) begin
      ld_q[0].ins.writes_left--;
      ld_q.pop_front();
    end
    if (perm_wr_gnt) perm_wr_idx++;
    if (ldu_wr.valid && perm_wr.valid && !ldu_wr_gnt && !perm_wr_gnt) fail("port 1 idle");

    // issues
    used_ports = 0;
    issued = 0;
    for (int p = 0; p < VRF_RD_PORTS; p++) if (rd[p].valid) used_ports++;
    begin
      int claimed;
      claimed = 0;
      for (int u = 0; u < UNITS; u++) begin
        if (op_valid[u]) begin
          if (u == UQ_FPU) begin
            if (fpu_first < 0) fpu_first = cycle;
            fpu_last = cycle;
          end
          if (!unit_ready[u]) fail($sformatf("unit %0d issued while not ready", u));
          if (is_div_op(op[u], u) && (u == UQ_MUL ? mul_div_busy : fpu_div_busy)) begin
            fail($sformatf("unit %0d took a divide while its divider was busy", u));
          end
          claimed += int'(op[u].opa.valid) + int'(op[u].opb.valid) + int'(op[u].opc.valid);
          see_issue(u);
          issued++;
        end
      end
      // a port may carry the read of an op that stalls, never an issued op without its read
      if (claimed > used_ports) fail("an issued op reads a port without a request");
      if (issued > 1) st_dual_issue++;
    end

    // a retired slot can be allocated again in the cycle of the retire pulse
    if (retire_valid) see_retire();

    // allocation
    if (insn_valid && insn_ready) begin
      cur.tag = tb_tail;
      if (tag2ins[tb_tail] != null && !tag2ins[tb_tail].dut_retired)
        fail("allocation over a live tag");
      tag2ins[tb_tail] = cur;
      tb_tail = (tb_tail + 1) % WINDOW;
      prog.push_back(cur);
      if (cur.kind == K_ILLEGAL) begin
        cur.detect_cycle = cycle;
        stall_flush = 1;
      end
      if (cur.insn.mem_mode == MM_FOF && cur.kind == K_LOAD) stall_ins = cur;
      cur_valid = 0;
    end

    // fault report latency, counted while the result channel is not held
    foreach (prog[k]) begin
      Instr x;
      x = prog[k];
      if (x.result_seen || !excepts(x)) continue;
      if (x.oldest_cycle < 0 && oldest_valid && tag2ins[oldest_tag] == x && !x.dut_retired) begin
        x.oldest_cycle = cycle;
      end
      if (x.dut_retired && x.oldest_cycle < 0) x.oldest_cycle = cycle;
      if (x.detect_cycle >= 0 && x.oldest_cycle >= 0) begin
        if (result_valid && result_id == x.insn.id) begin
          if (x.latency < 0) x.latency = x.free_count;
        end else if (!(result_valid && !result_ready)) begin
          x.free_count++;
        end
      end
      break;
    end

    // result channel and retire
    if (result_valid && !result_ready) st_bp_cycles++;
    if (result_valid && result_ready) see_result();
    while (prog.size() != 0 && prog[0].dut_retired && prog[0].result_seen) begin
      check_retire(prog[0]);
      prog.pop_front();
    end
    if (flush) see_flush();
  endtask

  // reset in mid-traffic: outputs stay quiet, in-flight work is dropped, and the instruction
  // held by dispatch enters in the first cycle after reset
  // In the first cycle of reset the ports to the units may still carry a transfer, which the
  // units, in reset themselves, never take; the allocation handshake is quiet throughout.
  task automatic reset_in_traffic();
    bit first;
    rst_n = 1'b0;
    unit_ready = '0;
    mul_div_busy = 1'b0;
    fpu_div_busy = 1'b0;
    result_ready = 1'b1;
    wr0 = '0;
    ldu_wr = '0;
    perm_wr = '0;
    perm_done = '0;
    mem_done = '0;
    checked_valid = 1'b0;
    first = 1;
    repeat (3) begin
      #1;
      if (insn_ready || flush || (!first && (|op_valid || result_valid || retire_valid ||
          ldu_wr_gnt || perm_wr_gnt || rd[0].valid || rd[1].valid || rd[2].valid ||
          |mem_clear))) begin
        fail("an output is active during reset");
      end
      first = 0;
      @(negedge clk);
    end
    for (int e = 0; e < NUM_EGS; e++) begin
      arch_seq[e] = ver_seq[e];
      arch_cnt[e] = ver_cnt[e];
      ver_ins[e]  = null;
    end
    st_killed += prog.size();
    prog.delete();
    for (int t = 0; t < WINDOW; t++) tag2ins[t] = null;
    for (int u = 0; u < FIXED_UNITS; u++) fixed_q[u].delete();
    perm_q.delete();
    perm_wr_idx = 0;
    ld_q.delete();
    mem_q.delete();
    checked_q.delete();
    tb_head = 0;
    tb_tail = 0;
    stall_ins = null;
    stall_flush = 0;
    last_retired = null;
    st_resets++;
    rst_n = 1'b1;
  endtask

  // final register state must equal in-order execution
  function automatic void check_final();
    for (int e = 0; e < NUM_EGS; e++) begin
      if (ver_seq[e] != arch_seq[e] || ver_cnt[e] != arch_cnt[e]) begin
        fail($sformatf(
             "final EG %0d holds seq %0d/%0d, expected %0d/%0d",
             e,
             ver_seq[e],
             ver_cnt[e],
             arch_seq[e],
             arch_cnt[e]
             ));
      end
    end
  endfunction

  initial begin
    clk = 1'b0;
    forever #CLK_HALF clk = !clk;
  end

  initial begin
    int seed;
    int limit;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("insns=%d", n_insns)) n_insns = 3000;
    perf_mode = $test$plusargs("perf");
    reset_at  = perf_mode ? -1 : n_insns * 3;
    st_resets = 0;
    fpu_first = -1;
    fpu_last  = -1;
    rng_state = 32'h1234_5677 ^ (seed * 32'h9E37_79B9);
    if (rng_state == 0) rng_state = 1;
    errors = 0;
    cycle = 0;
    seq_next = 0;
    tb_head = 0;
    tb_tail = 0;
    cur_valid = 0;
    stall_ins = null;
    stall_flush = 0;
    perm_wr_idx = 0;
    st_retired = 0;
    st_faults = 0;
    st_flushes = 0;
    st_max_fault_lat = 0;
    st_bp_cycles = 0;
    st_killed = 0;
    st_reads = 0;
    st_dual_issue = 0;
    st_skipped = 0;
    st_empty = 0;
    for (int u = 0; u < UNITS; u++) st_ops[u] = 0;
    for (int e = 0; e < NUM_EGS; e++) begin
      ver_seq[e]  = -1;
      ver_cnt[e]  = 0;
      ver_ins[e]  = null;
      arch_seq[e] = -1;
      arch_cnt[e] = 0;
    end
    for (int t = 0; t < WINDOW; t++) tag2ins[t] = null;

    // reset with idle inputs
    rst_n = 1'b0;
    insn_valid = 1'b0;
    insn = '0;
    unit_ready = '0;
    mul_div_busy = 1'b0;
    fpu_div_busy = 1'b0;
    result_ready = 1'b0;
    wr0 = '0;
    ldu_wr = '0;
    perm_wr = '0;
    perm_done = '0;
    mem_done = '0;
    checked_valid = 1'b0;
    checked_tag = '0;
    v0 = v0_value(-1, 0, -1, 0);
    v0_next = v0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    limit = n_insns * 80 + 20000;
    while (cycle < limit) begin
      @(negedge clk);
      if (cycle == reset_at) reset_in_traffic();
      drive();
      #1;
      sample ();
      cycle++;
      if (seq_next >= n_insns && !cur_valid && prog.size() == 0 && window_empty && !result_valid)
        break;
      if (errors > 20) break;
    end
    if (cycle >= limit) fail($sformatf("time-out: %0d instructions outstanding", prog.size()));
    check_final();

    $display("window seed %0d: %0d cycles, %0d instructions retired, %0d flushed", seed, cycle,
             st_retired, st_killed);
    $display(
        "  ops alu %0d mul %0d fpu %0d perm %0d mem %0d, reads checked %0d, multi-issue cycles %0d",
        st_ops[UQ_ALU], st_ops[UQ_MUL], st_ops[UQ_FPU], st_ops[UQ_PERM], st_ops[UQ_MEM], st_reads,
        st_dual_issue);
    $display("  faults %0d, flushes %0d, worst fault report %0d cycles, result stall cycles %0d",
             st_faults, st_flushes, st_max_fault_lat, st_bp_cycles);
    $display("  resets in traffic %0d, memory ops passed over %0d, accesses sent as one empty op %0d",
             st_resets, st_skipped, st_empty);
    if (!perf_mode && (st_skipped == 0 || st_empty == 0)) fail("no sparse memory access seen");
    if (!perf_mode && st_resets != 1) fail("the mid-traffic reset did not happen");
    if (perf_mode) begin
      int busy;
      busy = fpu_last - fpu_first + 1;
      $display("  back-to-back vfmacc: %0d FPU ops in %0d cycles (%0d%%)", st_ops[UQ_FPU], busy,
               st_ops[UQ_FPU] * 100 / busy);
      if (st_ops[UQ_FPU] * 100 < busy * 95) fail("FPU issue rate below 95% on independent FMAs");
    end
    if (errors != 0) begin
      $display("FAIL: %0d errors", errors);
      $fatal(1, "window testbench failed");
    end
    $display("PASS");
    $finish;
  end

endmodule
