#pragma once

#include <cstdint>
#include <string>
#include <vector>

namespace dispatch_model {

// unit and function codes in the order of the package enums
enum Unit { kNone = 0, kAlu, kMul, kFpu, kPerm, kLd, kSt, kCsr };

enum Alu {
  ALU_ADD, ALU_SUB, ALU_RSUB, ALU_AND, ALU_OR, ALU_XOR, ALU_SLL, ALU_SRL, ALU_SRA,
  ALU_MINU, ALU_MIN, ALU_MAXU, ALU_MAX,
  ALU_MSEQ, ALU_MSNE, ALU_MSLTU, ALU_MSLT, ALU_MSLEU, ALU_MSLE, ALU_MSGTU, ALU_MSGT,
  ALU_MERGE, ALU_MV, ALU_ADC, ALU_SBC, ALU_MADC, ALU_MSBC, ALU_ZEXT, ALU_SEXT,
  ALU_WADDU, ALU_WADD, ALU_WSUBU, ALU_WSUB, ALU_WADDU_W, ALU_WADD_W, ALU_WSUBU_W, ALU_WSUB_W,
  ALU_NSRL, ALU_NSRA, ALU_SADDU, ALU_SADD, ALU_SSUBU, ALU_SSUB,
  ALU_AADDU, ALU_AADD, ALU_ASUBU, ALU_ASUB, ALU_SSRL, ALU_SSRA, ALU_NCLIPU, ALU_NCLIP,
  ALU_MAND, ALU_MNAND, ALU_MANDN, ALU_MXOR, ALU_MOR, ALU_MNOR, ALU_MORN, ALU_MXNOR, ALU_MVR
};

enum Mul {
  MUL_MUL, MUL_MULH, MUL_MULHU, MUL_MULHSU, MUL_WMUL, MUL_WMULU, MUL_WMULSU,
  MUL_MACC, MUL_NMSAC, MUL_MADD, MUL_NMSUB, MUL_WMACCU, MUL_WMACC, MUL_WMACCSU, MUL_WMACCUS,
  MUL_SMUL, MUL_DIVU, MUL_DIV, MUL_REMU, MUL_REM
};

enum Fpu {
  FPU_ADD, FPU_SUB, FPU_RSUB, FPU_MUL, FPU_DIV, FPU_RDIV, FPU_SQRT,
  FPU_MACC, FPU_NMACC, FPU_MSAC, FPU_NMSAC, FPU_MADD, FPU_NMADD, FPU_MSUB, FPU_NMSUB,
  FPU_WADD, FPU_WSUB, FPU_WADD_W, FPU_WSUB_W, FPU_WMUL,
  FPU_WMACC, FPU_WNMACC, FPU_WMSAC, FPU_WNMSAC,
  FPU_MIN, FPU_MAX, FPU_SGNJ, FPU_SGNJN, FPU_SGNJX, FPU_CLASS,
  FPU_MFEQ, FPU_MFNE, FPU_MFLT, FPU_MFLE, FPU_MFGT, FPU_MFGE, FPU_MERGE, FPU_MV,
  FPU_CVT_XU_F, FPU_CVT_X_F, FPU_CVT_RTZ_XU_F, FPU_CVT_RTZ_X_F, FPU_CVT_F_XU, FPU_CVT_F_X,
  FPU_WCVT_XU_F, FPU_WCVT_X_F, FPU_WCVT_RTZ_XU_F, FPU_WCVT_RTZ_X_F, FPU_WCVT_F_XU,
  FPU_WCVT_F_X, FPU_WCVT_F_F,
  FPU_NCVT_XU_F, FPU_NCVT_X_F, FPU_NCVT_RTZ_XU_F, FPU_NCVT_RTZ_X_F, FPU_NCVT_F_XU,
  FPU_NCVT_F_X, FPU_NCVT_F_F, FPU_NCVT_ROD_F_F, FPU_RSQRT7, FPU_REC7
};

enum Perm {
  PERM_SLIDEUP, PERM_SLIDEDOWN, PERM_SLIDE1UP, PERM_SLIDE1DOWN, PERM_FSLIDE1UP, PERM_FSLIDE1DOWN,
  PERM_RGATHER_VV, PERM_RGATHER_VX, PERM_RGATHEREI16, PERM_COMPRESS,
  PERM_REDSUM, PERM_REDAND, PERM_REDOR, PERM_REDXOR, PERM_REDMINU, PERM_REDMIN, PERM_REDMAXU,
  PERM_REDMAX, PERM_WREDSUMU, PERM_WREDSUM, PERM_FREDUSUM, PERM_FREDOSUM, PERM_FREDMIN,
  PERM_FREDMAX, PERM_FWREDUSUM, PERM_FWREDOSUM, PERM_CPOP, PERM_FIRST, PERM_MSBF, PERM_MSIF,
  PERM_MSOF, PERM_IOTA, PERM_ID, PERM_MV_X_S, PERM_MV_S_X, PERM_FMV_F_S, PERM_FMV_S_F
};

enum Csr { CSR_VSETVLI, CSR_VSETIVLI, CSR_VSETVL, CSR_RW, CSR_RS, CSR_RC };

enum MemMode { MM_UNIT, MM_STRIDE, MM_IDX_UNORD, MM_IDX_ORD, MM_WHOLE, MM_MASK, MM_FOF };

// vtype as the CSR reads it
struct Vtype {
  bool vill = true;
  bool vma = false;
  bool vta = false;
  unsigned vsew = 0;   // 0..3
  unsigned vlmul = 0;  // raw 3-bit field
  uint64_t csr() const {
    return vill ? (1ull << 63) : ((uint64_t)vma << 7 | (uint64_t)vta << 6 | vsew << 3 | vlmul);
  }
  bool operator==(const Vtype& o) const { return csr() == o.csr(); }
};

struct State {
  Vtype vtype;
  unsigned vl = 0;
  unsigned vstart = 0;
  unsigned vxrm = 0;
  bool vxsat = false;
};

struct Group {
  bool valid = false;
  unsigned base = 0;
  unsigned count = 0;
  unsigned shift = 0;
  bool whole = false;
};

struct Expect {
  std::string name;
  bool illegal = true;
  int unit = kNone;
  int func = 0;
  unsigned nops = 0;
  int rd_kind = 0;
  unsigned rd = 0;
  bool mask_src = false;
  bool mask_dst = false;
  bool wide_dst = false;
  bool wide_src2 = false;
  bool narrow_dst = false;
  unsigned ext_log2 = 0;
  Group src1, src2, src3, dst;
  bool use_scalar = false;
  bool check_rs1 = false;
  uint64_t rs1 = 0;
  bool is_mem = false;
  int mem_mode = 0;
  unsigned mem_eew = 0;
  unsigned idx_eew = 0;
  unsigned nf = 0;
  bool is_vset = false;
  unsigned new_vl = 0;
  Vtype new_vtype;
  bool is_csr = false;
  bool csr_write = false;
  unsigned csr = 0;
  uint64_t csr_operand = 0;
  bool fof = false;
};

// decode of one instruction under the speculative state, from the vector spec
Expect decode(uint32_t insn, uint64_t rs1, uint64_t rs2, unsigned frm, const State& state);

// names of every arithmetic table entry, for coverage
std::vector<std::string> arith_names();

// CSR access: value read and state after the write
uint64_t csr_read(unsigned csr, const State& arch);
void csr_write(unsigned csr, uint64_t value, State& arch);

}  // namespace dispatch_model
