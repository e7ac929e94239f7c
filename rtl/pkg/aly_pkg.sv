package aly_pkg;

  // geometry
  localparam int unsigned VLEN = 512;
  localparam int unsigned ELEN = 64;
  localparam int unsigned XLEN = 64;
  localparam int unsigned LANES = 4;
  localparam int unsigned LANE_W = 64;
  localparam int unsigned EG_W = LANES * LANE_W;
  localparam int unsigned EG_BYTES = EG_W / 8;
  localparam int unsigned EGS_PER_REG = VLEN / EG_W;
  localparam int unsigned NUM_VREGS = 32;
  localparam int unsigned NUM_EGS = NUM_VREGS * EGS_PER_REG;
  localparam int unsigned EG_IDX_W = $clog2(NUM_EGS);
  localparam int unsigned MAX_ELEMS_EG = EG_W / 8;
  localparam int unsigned MAX_ELEMS_LANE = LANE_W / 8;

  // vl holds 0..VLMAX (512 at SEW 8, LMUL 8); vstart reaches 511 for nf 8 whole-register at EEW 8
  localparam int unsigned VL_W = 10;
  localparam int unsigned VLMAX_MAX = 512;

  // window and buffers
  // the window's proof harness takes fewer entries through ALY_WINDOW_ENTRIES
`ifdef ALY_WINDOW_ENTRIES
  localparam int unsigned WINDOW = `ALY_WINDOW_ENTRIES;
`else
  localparam int unsigned WINDOW = 16;
`endif
  localparam int unsigned TAG_W = $clog2(WINDOW);
  localparam int unsigned IBUF = 4;
  localparam int unsigned CP_ID_W = 5;
  localparam int unsigned OPI_W = 8;

  // low bits of the cycle of an instruction's issue handshake, for the latency registers
  localparam int unsigned STAMP_W = 16;
  localparam int unsigned VRF_RD_PORTS = 3;
  localparam int unsigned VRF_WR_PORTS = 2;

  // memory
  localparam int unsigned PA_WIDTH = 40;
  localparam int unsigned TCM_BANKS = 8;
  localparam int unsigned TCM_BANK_W = $clog2(TCM_BANKS);
  localparam int unsigned TCM_WORDS = 2048;
  localparam int unsigned TCM_WORD_AW = $clog2(TCM_WORDS);
  localparam int unsigned TCM_BYTES = TCM_BANKS * TCM_WORDS * 8;
  localparam int unsigned TCM_AW = $clog2(TCM_BYTES);
  localparam int unsigned ECC_W = 8;
  // cycles from a bank accepting a vector request to its response, every request kind
  localparam int unsigned TCM_RSP_LAT = 2;
  localparam int unsigned PMP_REGIONS = 8;
  localparam int unsigned PMP_ADDR_W = 54;

  // external buses
  localparam int unsigned MAXI_DATA_W = 128;
  localparam int unsigned MAXI_ID_W = 4;
  localparam int unsigned MAXI_OUTSTANDING = 8;
  localparam int unsigned MAXI_BURST_BEATS = 8;
  localparam int unsigned SAXI_DATA_W = 64;
  localparam int unsigned SAXI_ID_W = 8;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // trap causes
  typedef enum logic [3:0] {
    CAUSE_NONE          = 4'd0,
    CAUSE_ILLEGAL       = 4'd2,
    CAUSE_LOAD_MISALIGN = 4'd4,
    CAUSE_LOAD_ACCESS   = 4'd5,
    CAUSE_STORE_MISALIGN = 4'd6,
    CAUSE_STORE_ACCESS  = 4'd7
  } cause_e;

  // fault sources, for the fault log and the error counters
  typedef enum logic [3:0] {
    FSRC_NONE     = 4'd0,
    FSRC_ILLEGAL  = 4'd1,
    FSRC_MISALIGN = 4'd2,
    FSRC_PMP      = 4'd3,
    FSRC_RANGE    = 4'd4,
    FSRC_ECC      = 4'd5,
    FSRC_SLVERR   = 4'd6,
    FSRC_DECERR   = 4'd7,
    FSRC_TIMEOUT  = 4'd8,
    FSRC_WATCHDOG = 4'd9,
    FSRC_QUARANTINE = 4'd10
  } fault_src_e;

  typedef enum logic [1:0] {
    SEW8  = 2'd0,
    SEW16 = 2'd1,
    SEW32 = 2'd2,
    SEW64 = 2'd3
  } sew_e;

  typedef enum logic [1:0] {
    VXRM_RNU = 2'd0,
    VXRM_RNE = 2'd1,
    VXRM_RDN = 2'd2,
    VXRM_ROD = 2'd3
  } vxrm_e;

  typedef enum logic [2:0] {
    FRM_RNE = 3'd0,
    FRM_RTZ = 3'd1,
    FRM_RDN = 3'd2,
    FRM_RUP = 3'd3,
    FRM_RMM = 3'd4,
    FRM_DYN = 3'd7
  } frm_e;

  // fflags bit order as in fcsr
  localparam int unsigned FFLAG_NX = 0;
  localparam int unsigned FFLAG_UF = 1;
  localparam int unsigned FFLAG_OF = 2;
  localparam int unsigned FFLAG_DZ = 3;
  localparam int unsigned FFLAG_NV = 4;

  typedef struct packed {
    logic       vill;
    logic       vma;
    logic       vta;
    sew_e       sew;
    logic [2:0] lmul;
  } vtype_t;

  localparam vtype_t VTYPE_RESET = '{vill: 1'b1, vma: 1'b0, vta: 1'b0, sew: SEW8, lmul: 3'd0};

  // execution targets of a decoded instruction
  typedef enum logic [2:0] {
    U_NONE = 3'd0,
    U_ALU  = 3'd1,
    U_MUL  = 3'd2,
    U_FPU  = 3'd3,
    U_PERM = 3'd4,
    U_LD   = 3'd5,
    U_ST   = 3'd6,
    U_CSR  = 3'd7
  } unit_e;

  typedef enum logic [7:0] {
    ALU_ADD, ALU_SUB, ALU_RSUB,
    ALU_AND, ALU_OR, ALU_XOR,
    ALU_SLL, ALU_SRL, ALU_SRA,
    ALU_MINU, ALU_MIN, ALU_MAXU, ALU_MAX,
    ALU_MSEQ, ALU_MSNE, ALU_MSLTU, ALU_MSLT, ALU_MSLEU, ALU_MSLE, ALU_MSGTU, ALU_MSGT,
    ALU_MERGE, ALU_MV,
    ALU_ADC, ALU_SBC, ALU_MADC, ALU_MSBC,
    ALU_ZEXT, ALU_SEXT,
    ALU_WADDU, ALU_WADD, ALU_WSUBU, ALU_WSUB,
    ALU_WADDU_W, ALU_WADD_W, ALU_WSUBU_W, ALU_WSUB_W,
    ALU_NSRL, ALU_NSRA,
    ALU_SADDU, ALU_SADD, ALU_SSUBU, ALU_SSUB,
    ALU_AADDU, ALU_AADD, ALU_ASUBU, ALU_ASUB,
    ALU_SSRL, ALU_SSRA, ALU_NCLIPU, ALU_NCLIP,
    ALU_MAND, ALU_MNAND, ALU_MANDN, ALU_MXOR, ALU_MOR, ALU_MNOR, ALU_MORN, ALU_MXNOR,
    ALU_MVR
  } alu_op_e;

  typedef enum logic [7:0] {
    MUL_MUL, MUL_MULH, MUL_MULHU, MUL_MULHSU,
    MUL_WMUL, MUL_WMULU, MUL_WMULSU,
    MUL_MACC, MUL_NMSAC, MUL_MADD, MUL_NMSUB,
    MUL_WMACCU, MUL_WMACC, MUL_WMACCSU, MUL_WMACCUS,
    MUL_SMUL,
    MUL_DIVU, MUL_DIV, MUL_REMU, MUL_REM
  } mul_op_e;

  typedef enum logic [7:0] {
    FPU_ADD, FPU_SUB, FPU_RSUB, FPU_MUL, FPU_DIV, FPU_RDIV, FPU_SQRT,
    FPU_MACC, FPU_NMACC, FPU_MSAC, FPU_NMSAC, FPU_MADD, FPU_NMADD, FPU_MSUB, FPU_NMSUB,
    FPU_WADD, FPU_WSUB, FPU_WADD_W, FPU_WSUB_W, FPU_WMUL,
    FPU_WMACC, FPU_WNMACC, FPU_WMSAC, FPU_WNMSAC,
    FPU_MIN, FPU_MAX, FPU_SGNJ, FPU_SGNJN, FPU_SGNJX, FPU_CLASS,
    FPU_MFEQ, FPU_MFNE, FPU_MFLT, FPU_MFLE, FPU_MFGT, FPU_MFGE,
    FPU_MERGE, FPU_MV,
    FPU_CVT_XU_F, FPU_CVT_X_F, FPU_CVT_RTZ_XU_F, FPU_CVT_RTZ_X_F, FPU_CVT_F_XU, FPU_CVT_F_X,
    FPU_WCVT_XU_F, FPU_WCVT_X_F, FPU_WCVT_RTZ_XU_F, FPU_WCVT_RTZ_X_F, FPU_WCVT_F_XU,
    FPU_WCVT_F_X, FPU_WCVT_F_F,
    FPU_NCVT_XU_F, FPU_NCVT_X_F, FPU_NCVT_RTZ_XU_F, FPU_NCVT_RTZ_X_F, FPU_NCVT_F_XU,
    FPU_NCVT_F_X, FPU_NCVT_F_F, FPU_NCVT_ROD_F_F,
    FPU_RSQRT7, FPU_REC7
  } fpu_op_e;

  typedef enum logic [7:0] {
    PERM_SLIDEUP, PERM_SLIDEDOWN, PERM_SLIDE1UP, PERM_SLIDE1DOWN,
    PERM_FSLIDE1UP, PERM_FSLIDE1DOWN,
    PERM_RGATHER_VV, PERM_RGATHER_VX, PERM_RGATHEREI16, PERM_COMPRESS,
    PERM_REDSUM, PERM_REDAND, PERM_REDOR, PERM_REDXOR,
    PERM_REDMINU, PERM_REDMIN, PERM_REDMAXU, PERM_REDMAX,
    PERM_WREDSUMU, PERM_WREDSUM,
    PERM_FREDUSUM, PERM_FREDOSUM, PERM_FREDMIN, PERM_FREDMAX,
    PERM_FWREDUSUM, PERM_FWREDOSUM,
    PERM_CPOP, PERM_FIRST, PERM_MSBF, PERM_MSIF, PERM_MSOF, PERM_IOTA, PERM_ID,
    PERM_MV_X_S, PERM_MV_S_X, PERM_FMV_F_S, PERM_FMV_S_F
  } perm_op_e;

  // memory addressing modes
  typedef enum logic [2:0] {
    MM_UNIT      = 3'd0,
    MM_STRIDE    = 3'd1,
    MM_IDX_UNORD = 3'd2,
    MM_IDX_ORD   = 3'd3,
    MM_WHOLE     = 3'd4,
    MM_MASK      = 3'd5,
    MM_FOF       = 3'd6
  } mem_mode_e;

  // window-resident instructions that no execution unit runs
  typedef enum logic [7:0] {
    CSR_VSETVLI, CSR_VSETIVLI, CSR_VSETVL,
    CSR_RW, CSR_RS, CSR_RC
  } csr_op_e;

  localparam logic [11:0] CSR_VSTART = 12'h008;
  localparam logic [11:0] CSR_VXSAT  = 12'h009;
  localparam logic [11:0] CSR_VXRM   = 12'h00A;
  localparam logic [11:0] CSR_VCSR   = 12'h00F;
  localparam logic [11:0] CSR_VL     = 12'hC20;
  localparam logic [11:0] CSR_VTYPE  = 12'hC21;
  localparam logic [11:0] CSR_VLENB  = 12'hC22;

  // one register-group operand as the scoreboard sees it
  typedef struct packed {
    logic                valid;
    logic [EG_IDX_W-1:0] base;     // absolute EG of the first EG
    logic [4:0]          count;    // EGs in the group, 1..16
    logic [1:0]          shift;    // op index i reads EG base + (i >> shift)
    logic                whole;    // whole-group read, waits for the producer to finish
  } grp_t;

  // scalar destination of an instruction's result
  typedef enum logic [1:0] {
    RD_NONE = 2'd0,
    RD_X    = 2'd1,
    RD_F    = 2'd2
  } rd_kind_e;

  // decoded instruction, dispatch to window
  typedef struct packed {
    logic [CP_ID_W-1:0] id;
    logic [31:0]        bits;
    logic               illegal;
    unit_e              unit;
    logic [7:0]         func;
    vtype_t             vtype;
    logic [VL_W-1:0]    vl;
    logic [VL_W-1:0]    vstart;
    logic [1:0]         vxrm;
    logic [2:0]         frm;
    logic               vm;          // 1: unmasked
    logic [4:0]         vd;
    logic [4:0]         vs1;
    logic [4:0]         vs2;
    logic [63:0]        rs1;         // scalar operand, immediate or NaN-boxed FP scalar
    logic [63:0]        rs2;         // stride, vsetvl vtype
    logic               use_scalar;
    grp_t               src1;        // vs1
    grp_t               src2;        // vs2, or the index group of an indexed access
    grp_t               src3;        // vd as a source: multiply-add, store data
    grp_t               dst;
    logic               mask_src;    // reads v0 as a mask or carry
    logic               mask_dst;    // writes a mask register
    logic [1:0]         ext_log2;    // vzext/vsext factor, also widening spread of narrow sources
    logic               wide_dst;    // destination EEW = 2 x SEW
    logic               wide_src2;   // vs2 EEW = 2 x SEW (.w forms and narrowing)
    logic               narrow_dst;  // destination EEW = SEW from a 2 x SEW source
    logic [OPI_W-1:0]   nops;        // EG ops to issue; 0 completes at dispatch
    rd_kind_e           rd_kind;
    logic [4:0]         rd;          // scalar destination register number, returned to the core
    mem_mode_e          mem_mode;
    sew_e               mem_eew;     // data EEW (index EEW for indexed forms is src2's)
    sew_e               idx_eew;
    logic [2:0]         nf;          // fields minus one
    logic [11:0]        csr;
    logic [VL_W-1:0]    new_vl;      // vset{i}vl{i} result
    vtype_t             new_vtype;
    logic [STAMP_W-1:0] stamp;
  } insn_t;

  // VRF read request: one EG, spread by 2^spread with part selecting the slice
  typedef struct packed {
    logic                valid;
    logic [EG_IDX_W-1:0] eg;
    logic [1:0]          spread;
    logic [2:0]          part;
  } vrf_rd_t;

  typedef enum logic [1:0] {
    WM_FULL   = 2'd0,
    WM_NARROW = 2'd1,
    WM_MASK   = 2'd2,
    WM_BITS   = 2'd3
  } wmode_e;

  // destination of one EG op
  typedef struct packed {
    logic [EG_IDX_W-1:0] eg;
    wmode_e              mode;
    logic                half;       // narrow: destination half
    logic [4:0]          midx;       // mask: source EG index, selects the packed bit field
    logic                eg_done;    // this write completes destination EG eg
  } vrf_dst_t;

  // operand routing: which read port carries an operand in the cycle after issue
  typedef struct packed {
    logic       valid;
    logic [1:0] port;
  } opnd_sel_t;

  // EG op, window to unit
  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    logic [OPI_W-1:0]   idx;
    logic               first;
    logic               last;
    unit_e              unit;
    logic [7:0]         func;
    sew_e               sew;
    logic [2:0]         lmul;
    logic [1:0]         ext_log2;
    logic [1:0]         vxrm;
    logic [2:0]         frm;
    logic               vm;
    logic [63:0]        scalar;
    logic [63:0]        scalar2;
    opnd_sel_t          opa;         // vs2
    opnd_sel_t          opb;         // vs1
    opnd_sel_t          opc;         // vd as a source
    logic [MAX_ELEMS_EG-1:0] elem_en; // body and mask, one bit per element of the op
    logic [MAX_ELEMS_EG-1:0] mask_bits; // raw v0 bits of the op's elements
    logic               wr;          // op writes the VRF
    vrf_dst_t           dst;
    logic [VL_W-1:0]    vl;
    logic [VL_W-1:0]    vstart;
    mem_mode_e          mem_mode;
    sew_e               mem_eew;
    sew_e               idx_eew;
    logic [2:0]         nf;
  } eg_op_t;

  // VRF write request; the VRF applies the narrow gather or mask packing
  typedef struct packed {
    logic                    valid;
    logic [TAG_W-1:0]        tag;
    vrf_dst_t                dst;
    sew_e                    sew;    // element size of elem_en
    logic [MAX_ELEMS_EG-1:0] elem_en;
    logic [EG_W-1:0]         data;
    logic                    last;   // final write of the instruction
    logic [4:0]              fflags;
    logic                    vxsat;
  } vrf_wr_t;

  // unit completion, for instructions that end without a VRF write or with a result or fault
  typedef struct packed {
    logic             valid;
    logic [TAG_W-1:0] tag;
    logic             fault;
    cause_e           cause;
    fault_src_e       src;
    logic [VL_W-1:0]  elem;          // faulting element, or trimmed vl for fault-only-first
    logic             trim;          // fault-only-first trimmed vl to elem
    logic [63:0]      tval;
    logic [VL_W:0]    written;       // elements at or after elem that may have been written
    logic             scalar_valid;
    logic [63:0]      scalar;
    logic [4:0]       fflags;
    logic             vxsat;
    logic             axi;           // a memory instruction reached the AXI manager
  } done_t;

  // TCM bank request from the vector side
  typedef struct packed {
    logic                   valid;
    logic                   we;
    logic [TCM_WORD_AW-1:0] addr;
    logic [63:0]            wdata;
    logic [7:0]             wstrb;
    logic [7:0]             id;      // returned with the response
    logic                   held;    // write of a held word, its base may be overtaken
  } tcm_req_t;

  typedef struct packed {
    logic        valid;
    logic        we;
    logic [7:0]  id;
    logic [63:0] rdata;
    logic        corrected;
    logic        err;                // uncorrectable: the access faults and a write is not performed
    // subordinate write to the macro two cycles earlier, for the bases of held words
    logic                   sub_we;
    logic [TCM_WORD_AW-1:0] sub_addr;
    logic [63:0]            sub_wdata;
  } tcm_rsp_t;

  // issue-to-write latencies of the fixed pipes: the op issues in cycle t and its
  // write request is presented to write port 0 in cycle t + LAT
  localparam int unsigned LAT_ALU = 3;
  localparam int unsigned LAT_MUL = 4;
  localparam int unsigned LAT_FMA = 6;

  // quotient and root bits of the iterative FP unit, and its fixed latencies
  localparam int unsigned DIV_STEPS64 = 55;
  localparam int unsigned DIV_STEPS32 = 26;
  localparam int unsigned DIV_EXTRA = 5;
  localparam int unsigned LAT_FDIV64 = DIV_STEPS64 + DIV_EXTRA;
  localparam int unsigned LAT_FDIV32 = DIV_STEPS32 + DIV_EXTRA;

  // the integer divider takes one cycle per quotient bit, and load, prepare, finish, write stage
  // and write register
  localparam int unsigned LAT_IDIV_EXTRA = 5;
  localparam int unsigned RESV_DEPTH = 128;

  // AXI manager requests from the memory pipe; responses return in request order
  typedef struct packed {
    logic [PA_WIDTH-1:0] addr;
    logic [7:0]          len;
    logic [2:0]          size;
  } axi_areq_t;

  typedef struct packed {
    logic [MAXI_DATA_W-1:0]   data;
    logic [MAXI_DATA_W/8-1:0] strb;
    logic                     last;
  } axi_wreq_t;

  typedef enum logic [1:0] {
    AXR_OKAY    = 2'd0,
    AXR_SLVERR  = 2'd1,
    AXR_DECERR  = 2'd2,
    AXR_TIMEOUT = 2'd3
  } axi_err_e;

  typedef struct packed {
    logic [MAXI_DATA_W-1:0] data;
    axi_err_e               err;
    logic                   refused;  // answered at once, the port was in quarantine
    logic                   last;
  } axi_rrsp_t;

  // control and events between the memory pipe and the register block
  typedef struct packed {
    logic        posted_writes;
    logic [31:0] wdog_budget;
    logic [31:0] axi_timeout;
  } mem_ctrl_t;

  typedef struct packed {
    logic             fault;         // a memory fault was reported to the window
    fault_src_e       src;
    logic             ecc_corrected;
    logic             ecc_uncorrected;
    logic             watchdog;
    logic             axi_timeout;
    logic [1:0]       slverr;        // per response delivered this cycle: bit 0 read, bit 1 write
    logic [1:0]       decerr;
    logic             gather_done;   // latency sample valid
    logic             scatter_done;
    logic [15:0]      idx_latency;
    logic             sub_wait_valid;
    logic [15:0]      sub_wait;
  } mem_event_t;

  // APB register offsets
  localparam logic [APB_ADDR_W-1:0] REG_ID          = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL        = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS      = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS  = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE  = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_WDOG_BUDGET = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_AXI_TIMEOUT = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_FLOG_INFO   = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_FLOG_ELEM   = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_FLOG_ADDR_LO = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_FLOG_ADDR_HI = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_FLOG_WRITTEN = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_ERRCNT_BASE = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_WCL_BASE    = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_PERF_BASE   = 12'h0C0;

  localparam logic [31:0] ALY_ID_VALUE = 32'h414C_5901;
  localparam logic [31:0] WDOG_BUDGET_RESET = 32'd4096;
  localparam logic [31:0] AXI_TIMEOUT_RESET = 32'd1024;

  // element count of one EG at a given SEW, as a shift
  function automatic logic [2:0] elems_log2(sew_e sew);
    return 3'd5 - {1'b0, sew};
  endfunction

  // write latency of a multiplier or FPU op, from the op alone
  // The window reserves write port 0 with these, so no latency comes back from the units.
  function automatic logic mul_is_div(logic [7:0] func);
    return (func == 8'(MUL_DIVU)) || (func == 8'(MUL_DIV)) || (func == 8'(MUL_REMU)) ||
        (func == 8'(MUL_REM));
  endfunction

  function automatic int unsigned mul_latency(logic [7:0] func, sew_e sew);
    return mul_is_div(func) ? (8 << sew) + LAT_IDIV_EXTRA : LAT_MUL;
  endfunction

  function automatic logic fpu_is_div(logic [7:0] func);
    return (func == 8'(FPU_DIV)) || (func == 8'(FPU_RDIV)) || (func == 8'(FPU_SQRT));
  endfunction

  function automatic int unsigned fpu_latency(logic [7:0] func, sew_e sew);
    if (fpu_is_div(func)) begin
      return (sew == SEW64) ? LAT_FDIV64 : LAT_FDIV32;
    end
    return LAT_FMA;
  endfunction

endpackage
