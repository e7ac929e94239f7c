#include "dispatch_model.h"

#include <algorithm>
#include <vector>

namespace dispatch_model {
namespace {

constexpr unsigned kVlen = 512;
constexpr unsigned kElen = 64;

enum Shape {
  S_SSS,        // vd, vs2, vs1 at SEW
  S_SSS_ACC,    // multiply-add, vd also read
  S_CARRY,      // vadc, vsbc: v0 carry, vm = 0 only
  S_MSS,        // mask result from SEW sources
  S_MADC,       // mask result with optional carry
  S_MERGE,      // vmerge or vmv.v.*
  S_DSS,        // widening
  S_DSS_ACC,
  S_DDS,        // widening with a wide vs2
  S_SDS,        // narrowing
  S_RED,
  S_WRED,
  S_GATHER,
  S_GATHER16,
  S_SLIDEUP,
  S_SLIDEDN,
  S_MV_X_S,
  S_MV_S_X,
  S_CPOP,
  S_MSBF,
  S_IOTA,
  S_ID,
  S_COMPRESS,
  S_MLOGIC,
  S_EXT,
  S_MVNR,
  S_FCVT_W,     // widening convert
  S_FCVT_N      // narrowing convert
};

// FP element rules: which SEW values a form accepts with F and D only
enum FpRule { F_NONE, F_NORM, F_WIDE32, F_INT16_32, F_ONLY32 };

struct Entry {
  const char* name;
  unsigned funct6;
  char form;            // 'v' vv, 'x' vx, 'i' vi, 'f' vf
  int vs1_fixed;        // -1 free
  int vs2_fixed;
  int vm_fixed;         // -1 free
  Shape shape;
  int unit;
  int func;
  FpRule fp;
  bool uimm;
  unsigned ext;         // vzext factor log2
};

std::vector<Entry> build_table() {
  std::vector<Entry> t;
  auto opi = [&](const char* n, unsigned f6, const char* forms, Shape s, int unit, int func,
                 bool uimm = false) {
    for (const char* p = forms; *p; ++p)
      t.push_back({n, f6, *p, -1, -1, -1, s, unit, func, F_NONE, uimm, 0});
  };
  auto fpe = [&](const char* n, unsigned f6, const char* forms, Shape s, int unit, int func,
                 FpRule rule) {
    for (const char* p = forms; *p; ++p)
      t.push_back({n, f6, *p, -1, -1, -1, s, unit, func, rule, false, 0});
  };
  // OPI
  opi("vadd", 0x00, "vxi", S_SSS, kAlu, ALU_ADD);
  opi("vsub", 0x02, "vx", S_SSS, kAlu, ALU_SUB);
  opi("vrsub", 0x03, "xi", S_SSS, kAlu, ALU_RSUB);
  opi("vminu", 0x04, "vx", S_SSS, kAlu, ALU_MINU);
  opi("vmin", 0x05, "vx", S_SSS, kAlu, ALU_MIN);
  opi("vmaxu", 0x06, "vx", S_SSS, kAlu, ALU_MAXU);
  opi("vmax", 0x07, "vx", S_SSS, kAlu, ALU_MAX);
  opi("vand", 0x09, "vxi", S_SSS, kAlu, ALU_AND);
  opi("vor", 0x0a, "vxi", S_SSS, kAlu, ALU_OR);
  opi("vxor", 0x0b, "vxi", S_SSS, kAlu, ALU_XOR);
  opi("vrgather.vv", 0x0c, "v", S_GATHER, kPerm, PERM_RGATHER_VV);
  opi("vrgather", 0x0c, "xi", S_GATHER, kPerm, PERM_RGATHER_VX, true);
  opi("vrgatherei16", 0x0e, "v", S_GATHER16, kPerm, PERM_RGATHEREI16);
  opi("vslideup", 0x0e, "xi", S_SLIDEUP, kPerm, PERM_SLIDEUP, true);
  opi("vslidedown", 0x0f, "xi", S_SLIDEDN, kPerm, PERM_SLIDEDOWN, true);
  t.push_back({"vadc", 0x10, 'v', -1, -1, 0, S_CARRY, kAlu, ALU_ADC, F_NONE, false, 0});
  t.push_back({"vadc", 0x10, 'x', -1, -1, 0, S_CARRY, kAlu, ALU_ADC, F_NONE, false, 0});
  t.push_back({"vadc", 0x10, 'i', -1, -1, 0, S_CARRY, kAlu, ALU_ADC, F_NONE, false, 0});
  opi("vmadc", 0x11, "vxi", S_MADC, kAlu, ALU_MADC);
  t.push_back({"vsbc", 0x12, 'v', -1, -1, 0, S_CARRY, kAlu, ALU_SBC, F_NONE, false, 0});
  t.push_back({"vsbc", 0x12, 'x', -1, -1, 0, S_CARRY, kAlu, ALU_SBC, F_NONE, false, 0});
  opi("vmsbc", 0x13, "vx", S_MADC, kAlu, ALU_MSBC);
  for (char f : {'v', 'x', 'i'}) {
    t.push_back({"vmerge", 0x17, f, -1, -1, 0, S_MERGE, kAlu, ALU_MERGE, F_NONE, false, 0});
    t.push_back({"vmv.v", 0x17, f, -1, 0, 1, S_MERGE, kAlu, ALU_MV, F_NONE, false, 0});
  }
  opi("vmseq", 0x18, "vxi", S_MSS, kAlu, ALU_MSEQ);
  opi("vmsne", 0x19, "vxi", S_MSS, kAlu, ALU_MSNE);
  opi("vmsltu", 0x1a, "vx", S_MSS, kAlu, ALU_MSLTU);
  opi("vmslt", 0x1b, "vx", S_MSS, kAlu, ALU_MSLT);
  opi("vmsleu", 0x1c, "vxi", S_MSS, kAlu, ALU_MSLEU);
  opi("vmsle", 0x1d, "vxi", S_MSS, kAlu, ALU_MSLE);
  opi("vmsgtu", 0x1e, "xi", S_MSS, kAlu, ALU_MSGTU);
  opi("vmsgt", 0x1f, "xi", S_MSS, kAlu, ALU_MSGT);
  opi("vsaddu", 0x20, "vxi", S_SSS, kAlu, ALU_SADDU);
  opi("vsadd", 0x21, "vxi", S_SSS, kAlu, ALU_SADD);
  opi("vssubu", 0x22, "vx", S_SSS, kAlu, ALU_SSUBU);
  opi("vssub", 0x23, "vx", S_SSS, kAlu, ALU_SSUB);
  opi("vsll", 0x25, "vxi", S_SSS, kAlu, ALU_SLL, true);
  opi("vsmul", 0x27, "vx", S_SSS, kMul, MUL_SMUL);
  for (int n : {0, 1, 3, 7})
    t.push_back({"vmvnr", 0x27, 'i', n, -1, 1, S_MVNR, kAlu, ALU_MVR, F_NONE, false, 0});
  opi("vsrl", 0x28, "vxi", S_SSS, kAlu, ALU_SRL, true);
  opi("vsra", 0x29, "vxi", S_SSS, kAlu, ALU_SRA, true);
  opi("vssrl", 0x2a, "vxi", S_SSS, kAlu, ALU_SSRL, true);
  opi("vssra", 0x2b, "vxi", S_SSS, kAlu, ALU_SSRA, true);
  opi("vnsrl", 0x2c, "vxi", S_SDS, kAlu, ALU_NSRL, true);
  opi("vnsra", 0x2d, "vxi", S_SDS, kAlu, ALU_NSRA, true);
  opi("vnclipu", 0x2e, "vxi", S_SDS, kAlu, ALU_NCLIPU, true);
  opi("vnclip", 0x2f, "vxi", S_SDS, kAlu, ALU_NCLIP, true);
  opi("vwredsumu", 0x30, "v", S_WRED, kPerm, PERM_WREDSUMU);
  opi("vwredsum", 0x31, "v", S_WRED, kPerm, PERM_WREDSUM);

  // OPM (form 'v' means OPMVV, 'x' OPMVX; kept apart from OPI by the m flag below)
  const size_t opm_start = t.size();
  const int reds[] = {PERM_REDSUM, PERM_REDAND, PERM_REDOR, PERM_REDXOR,
                      PERM_REDMINU, PERM_REDMIN, PERM_REDMAXU, PERM_REDMAX};
  for (unsigned i = 0; i < 8; ++i) opi("vred", i, "v", S_RED, kPerm, reds[i]);
  opi("vaaddu", 0x08, "vx", S_SSS, kAlu, ALU_AADDU);
  opi("vaadd", 0x09, "vx", S_SSS, kAlu, ALU_AADD);
  opi("vasubu", 0x0a, "vx", S_SSS, kAlu, ALU_ASUBU);
  opi("vasub", 0x0b, "vx", S_SSS, kAlu, ALU_ASUB);
  opi("vslide1up", 0x0e, "x", S_SLIDEUP, kPerm, PERM_SLIDE1UP);
  opi("vslide1down", 0x0f, "x", S_SLIDEDN, kPerm, PERM_SLIDE1DOWN);
  t.push_back({"vmv.x.s", 0x10, 'v', 0x00, -1, 1, S_MV_X_S, kPerm, PERM_MV_X_S, F_NONE, false, 0});
  t.push_back({"vcpop", 0x10, 'v', 0x10, -1, -1, S_CPOP, kPerm, PERM_CPOP, F_NONE, false, 0});
  t.push_back({"vfirst", 0x10, 'v', 0x11, -1, -1, S_CPOP, kPerm, PERM_FIRST, F_NONE, false, 0});
  t.push_back({"vmv.s.x", 0x10, 'x', -1, 0, 1, S_MV_S_X, kPerm, PERM_MV_S_X, F_NONE, false, 0});
  t.push_back({"vzext.vf8", 0x12, 'v', 0x02, -1, -1, S_EXT, kAlu, ALU_ZEXT, F_NONE, false, 3});
  t.push_back({"vsext.vf8", 0x12, 'v', 0x03, -1, -1, S_EXT, kAlu, ALU_SEXT, F_NONE, false, 3});
  t.push_back({"vzext.vf4", 0x12, 'v', 0x04, -1, -1, S_EXT, kAlu, ALU_ZEXT, F_NONE, false, 2});
  t.push_back({"vsext.vf4", 0x12, 'v', 0x05, -1, -1, S_EXT, kAlu, ALU_SEXT, F_NONE, false, 2});
  t.push_back({"vzext.vf2", 0x12, 'v', 0x06, -1, -1, S_EXT, kAlu, ALU_ZEXT, F_NONE, false, 1});
  t.push_back({"vsext.vf2", 0x12, 'v', 0x07, -1, -1, S_EXT, kAlu, ALU_SEXT, F_NONE, false, 1});
  t.push_back({"vmsbf", 0x14, 'v', 0x01, -1, -1, S_MSBF, kPerm, PERM_MSBF, F_NONE, false, 0});
  t.push_back({"vmsof", 0x14, 'v', 0x02, -1, -1, S_MSBF, kPerm, PERM_MSOF, F_NONE, false, 0});
  t.push_back({"vmsif", 0x14, 'v', 0x03, -1, -1, S_MSBF, kPerm, PERM_MSIF, F_NONE, false, 0});
  t.push_back({"viota", 0x14, 'v', 0x10, -1, -1, S_IOTA, kPerm, PERM_IOTA, F_NONE, false, 0});
  t.push_back({"vid", 0x14, 'v', 0x11, 0, -1, S_ID, kPerm, PERM_ID, F_NONE, false, 0});
  t.push_back({"vcompress", 0x17, 'v', -1, -1, 1, S_COMPRESS, kPerm, PERM_COMPRESS, F_NONE, false,
               0});
  const int mlog[] = {ALU_MANDN, ALU_MAND, ALU_MOR, ALU_MXOR, ALU_MORN, ALU_MNAND, ALU_MNOR,
                      ALU_MXNOR};
  for (unsigned i = 0; i < 8; ++i)
    t.push_back({"vm.mm", 0x18 + i, 'v', -1, -1, 1, S_MLOGIC, kAlu, mlog[i], F_NONE, false, 0});
  opi("vdivu", 0x20, "vx", S_SSS, kMul, MUL_DIVU);
  opi("vdiv", 0x21, "vx", S_SSS, kMul, MUL_DIV);
  opi("vremu", 0x22, "vx", S_SSS, kMul, MUL_REMU);
  opi("vrem", 0x23, "vx", S_SSS, kMul, MUL_REM);
  opi("vmulhu", 0x24, "vx", S_SSS, kMul, MUL_MULHU);
  opi("vmul", 0x25, "vx", S_SSS, kMul, MUL_MUL);
  opi("vmulhsu", 0x26, "vx", S_SSS, kMul, MUL_MULHSU);
  opi("vmulh", 0x27, "vx", S_SSS, kMul, MUL_MULH);
  opi("vmadd", 0x29, "vx", S_SSS_ACC, kMul, MUL_MADD);
  opi("vnmsub", 0x2b, "vx", S_SSS_ACC, kMul, MUL_NMSUB);
  opi("vmacc", 0x2d, "vx", S_SSS_ACC, kMul, MUL_MACC);
  opi("vnmsac", 0x2f, "vx", S_SSS_ACC, kMul, MUL_NMSAC);
  opi("vwaddu", 0x30, "vx", S_DSS, kAlu, ALU_WADDU);
  opi("vwadd", 0x31, "vx", S_DSS, kAlu, ALU_WADD);
  opi("vwsubu", 0x32, "vx", S_DSS, kAlu, ALU_WSUBU);
  opi("vwsub", 0x33, "vx", S_DSS, kAlu, ALU_WSUB);
  opi("vwaddu.w", 0x34, "vx", S_DDS, kAlu, ALU_WADDU_W);
  opi("vwadd.w", 0x35, "vx", S_DDS, kAlu, ALU_WADD_W);
  opi("vwsubu.w", 0x36, "vx", S_DDS, kAlu, ALU_WSUBU_W);
  opi("vwsub.w", 0x37, "vx", S_DDS, kAlu, ALU_WSUB_W);
  opi("vwmulu", 0x38, "vx", S_DSS, kMul, MUL_WMULU);
  opi("vwmulsu", 0x3a, "vx", S_DSS, kMul, MUL_WMULSU);
  opi("vwmul", 0x3b, "vx", S_DSS, kMul, MUL_WMUL);
  opi("vwmaccu", 0x3c, "vx", S_DSS_ACC, kMul, MUL_WMACCU);
  opi("vwmacc", 0x3d, "vx", S_DSS_ACC, kMul, MUL_WMACC);
  opi("vwmaccus", 0x3e, "x", S_DSS_ACC, kMul, MUL_WMACCUS);
  opi("vwmaccsu", 0x3f, "vx", S_DSS_ACC, kMul, MUL_WMACCSU);
  for (size_t i = opm_start; i < t.size(); ++i) t[i].form = t[i].form == 'v' ? 'V' : 'X';

  // OPF ('w' marks OPFVV)
  const size_t opf_start = t.size();
  fpe("vfadd", 0x00, "vf", S_SSS, kFpu, FPU_ADD, F_NORM);
  fpe("vfredusum", 0x01, "v", S_RED, kPerm, PERM_FREDUSUM, F_NORM);
  fpe("vfsub", 0x02, "vf", S_SSS, kFpu, FPU_SUB, F_NORM);
  fpe("vfredosum", 0x03, "v", S_RED, kPerm, PERM_FREDOSUM, F_NORM);
  fpe("vfmin", 0x04, "vf", S_SSS, kFpu, FPU_MIN, F_NORM);
  fpe("vfredmin", 0x05, "v", S_RED, kPerm, PERM_FREDMIN, F_NORM);
  fpe("vfmax", 0x06, "vf", S_SSS, kFpu, FPU_MAX, F_NORM);
  fpe("vfredmax", 0x07, "v", S_RED, kPerm, PERM_FREDMAX, F_NORM);
  fpe("vfsgnj", 0x08, "vf", S_SSS, kFpu, FPU_SGNJ, F_NORM);
  fpe("vfsgnjn", 0x09, "vf", S_SSS, kFpu, FPU_SGNJN, F_NORM);
  fpe("vfsgnjx", 0x0a, "vf", S_SSS, kFpu, FPU_SGNJX, F_NORM);
  fpe("vfslide1up", 0x0e, "f", S_SLIDEUP, kPerm, PERM_FSLIDE1UP, F_NORM);
  fpe("vfslide1down", 0x0f, "f", S_SLIDEDN, kPerm, PERM_FSLIDE1DOWN, F_NORM);
  t.push_back({"vfmv.f.s", 0x10, 'v', 0, -1, 1, S_MV_X_S, kPerm, PERM_FMV_F_S, F_NORM, false, 0});
  t.push_back({"vfmv.s.f", 0x10, 'f', -1, 0, 1, S_MV_S_X, kPerm, PERM_FMV_S_F, F_NORM, false, 0});
  struct Cvt { int code; int func; Shape shape; FpRule rule; };
  const Cvt cvts[] = {
      {0x00, FPU_CVT_XU_F, S_SSS, F_NORM}, {0x01, FPU_CVT_X_F, S_SSS, F_NORM},
      {0x02, FPU_CVT_F_XU, S_SSS, F_NORM}, {0x03, FPU_CVT_F_X, S_SSS, F_NORM},
      {0x06, FPU_CVT_RTZ_XU_F, S_SSS, F_NORM}, {0x07, FPU_CVT_RTZ_X_F, S_SSS, F_NORM},
      {0x08, FPU_WCVT_XU_F, S_FCVT_W, F_ONLY32}, {0x09, FPU_WCVT_X_F, S_FCVT_W, F_ONLY32},
      {0x0a, FPU_WCVT_F_XU, S_FCVT_W, F_INT16_32}, {0x0b, FPU_WCVT_F_X, S_FCVT_W, F_INT16_32},
      {0x0c, FPU_WCVT_F_F, S_FCVT_W, F_ONLY32}, {0x0e, FPU_WCVT_RTZ_XU_F, S_FCVT_W, F_ONLY32},
      {0x0f, FPU_WCVT_RTZ_X_F, S_FCVT_W, F_ONLY32},
      {0x10, FPU_NCVT_XU_F, S_FCVT_N, F_INT16_32}, {0x11, FPU_NCVT_X_F, S_FCVT_N, F_INT16_32},
      {0x12, FPU_NCVT_F_XU, S_FCVT_N, F_ONLY32}, {0x13, FPU_NCVT_F_X, S_FCVT_N, F_ONLY32},
      {0x14, FPU_NCVT_F_F, S_FCVT_N, F_ONLY32}, {0x15, FPU_NCVT_ROD_F_F, S_FCVT_N, F_ONLY32},
      {0x16, FPU_NCVT_RTZ_XU_F, S_FCVT_N, F_INT16_32},
      {0x17, FPU_NCVT_RTZ_X_F, S_FCVT_N, F_INT16_32}};
  for (const Cvt& c : cvts)
    t.push_back({"vfcvt", 0x12, 'v', c.code, -1, -1, c.shape, kFpu, c.func, c.rule, false, 0});
  t.push_back({"vfsqrt", 0x13, 'v', 0x00, -1, -1, S_SSS, kFpu, FPU_SQRT, F_NORM, false, 0});
  t.push_back({"vfrsqrt7", 0x13, 'v', 0x04, -1, -1, S_SSS, kFpu, FPU_RSQRT7, F_NORM, false, 0});
  t.push_back({"vfrec7", 0x13, 'v', 0x05, -1, -1, S_SSS, kFpu, FPU_REC7, F_NORM, false, 0});
  t.push_back({"vfclass", 0x13, 'v', 0x10, -1, -1, S_SSS, kFpu, FPU_CLASS, F_NORM, false, 0});
  t.push_back({"vfmerge", 0x17, 'f', -1, -1, 0, S_MERGE, kFpu, FPU_MERGE, F_NORM, false, 0});
  t.push_back({"vfmv.v.f", 0x17, 'f', -1, 0, 1, S_MERGE, kFpu, FPU_MV, F_NORM, false, 0});
  fpe("vmfeq", 0x18, "vf", S_MSS, kFpu, FPU_MFEQ, F_NORM);
  fpe("vmfle", 0x19, "vf", S_MSS, kFpu, FPU_MFLE, F_NORM);
  fpe("vmflt", 0x1b, "vf", S_MSS, kFpu, FPU_MFLT, F_NORM);
  fpe("vmfne", 0x1c, "vf", S_MSS, kFpu, FPU_MFNE, F_NORM);
  fpe("vmfgt", 0x1d, "f", S_MSS, kFpu, FPU_MFGT, F_NORM);
  fpe("vmfge", 0x1f, "f", S_MSS, kFpu, FPU_MFGE, F_NORM);
  fpe("vfdiv", 0x20, "vf", S_SSS, kFpu, FPU_DIV, F_NORM);
  fpe("vfrdiv", 0x21, "f", S_SSS, kFpu, FPU_RDIV, F_NORM);
  fpe("vfmul", 0x24, "vf", S_SSS, kFpu, FPU_MUL, F_NORM);
  fpe("vfrsub", 0x27, "f", S_SSS, kFpu, FPU_RSUB, F_NORM);
  const int fma[] = {FPU_MADD, FPU_NMADD, FPU_MSUB, FPU_NMSUB, FPU_MACC, FPU_NMACC, FPU_MSAC,
                     FPU_NMSAC};
  for (unsigned i = 0; i < 8; ++i) fpe("vfma", 0x28 + i, "vf", S_SSS_ACC, kFpu, fma[i], F_NORM);
  fpe("vfwadd", 0x30, "vf", S_DSS, kFpu, FPU_WADD, F_WIDE32);
  fpe("vfwredusum", 0x31, "v", S_WRED, kPerm, PERM_FWREDUSUM, F_WIDE32);
  fpe("vfwsub", 0x32, "vf", S_DSS, kFpu, FPU_WSUB, F_WIDE32);
  fpe("vfwredosum", 0x33, "v", S_WRED, kPerm, PERM_FWREDOSUM, F_WIDE32);
  fpe("vfwadd.w", 0x34, "vf", S_DDS, kFpu, FPU_WADD_W, F_WIDE32);
  fpe("vfwsub.w", 0x36, "vf", S_DDS, kFpu, FPU_WSUB_W, F_WIDE32);
  fpe("vfwmul", 0x38, "vf", S_DSS, kFpu, FPU_WMUL, F_WIDE32);
  fpe("vfwmacc", 0x3c, "vf", S_DSS_ACC, kFpu, FPU_WMACC, F_WIDE32);
  fpe("vfwnmacc", 0x3d, "vf", S_DSS_ACC, kFpu, FPU_WNMACC, F_WIDE32);
  fpe("vfwmsac", 0x3e, "vf", S_DSS_ACC, kFpu, FPU_WMSAC, F_WIDE32);
  fpe("vfwnmsac", 0x3f, "vf", S_DSS_ACC, kFpu, FPU_WNMSAC, F_WIDE32);
  for (size_t i = opf_start; i < t.size(); ++i)
    if (t[i].form == 'v') t[i].form = 'w';
  return t;
}

unsigned funct3_of(char form) {
  switch (form) {
    case 'v': return 0;  // OPIVV
    case 'f': return 5;
    case 'i': return 3;
    case 'x': return 4;
    case 'V': return 2;  // OPMVV
    case 'X': return 6;
    case 'w': return 1;  // OPFVV
    default: return 7;
  }
}

const std::vector<Entry>& table() {
  static const std::vector<Entry> t = build_table();
  return t;
}

// register-group helpers with the semantics of the spec's overlap rules
bool is_overlapped(int astart, int asize, int bstart, int bsize) {
  asize = asize == 0 ? 1 : asize;
  bsize = bsize == 0 ? 1 : bsize;
  const int aend = astart + asize;
  const int bend = bstart + bsize;
  return std::max(aend, bend) - std::min(astart, bstart) < asize + bsize;
}

// widening destination a may hold source b only in its highest-numbered part
bool is_overlapped_widen(int astart, int asize, int bstart, int bsize) {
  asize = asize == 0 ? 1 : asize;
  bsize = bsize == 0 ? 1 : bsize;
  const int aend = astart + asize;
  const int bend = bstart + bsize;
  if (astart < bstart && is_overlapped(astart, asize, bstart, bsize) &&
      !is_overlapped(astart, asize, bstart + bsize, bsize))
    return false;
  return std::max(aend, bend) - std::min(astart, bstart) < asize + bsize;
}

struct Ctx {
  uint32_t insn;
  unsigned rd, rs1, rs2;
  bool vm;
  State s;
  unsigned sew;   // bits
  float lmul;
  bool ok = true;
  Expect e;
  void require(bool c) { ok = ok && c; }
  void require_align(int reg, float pos) {
    if (pos > 1) require(reg % (int)pos == 0);
  }
  void require_noover(int a, float asize, int b, float bsize) {
    require(!is_overlapped(a, (int)asize, b, (int)bsize));
  }
  void require_noover_widen(int a, float asize, int b, float bsize) {
    require(!is_overlapped_widen(a, (int)asize, b, (int)bsize));
  }
  void require_vm() { require(vm || rd != 0); }
};

unsigned egs_of(float emul) { return emul < 1 ? 1 : (unsigned)(emul * 2); }

Group grp(unsigned reg, float emul, unsigned shift = 0, bool whole = false) {
  Group g;
  g.valid = true;
  g.base = reg * 2;
  g.count = egs_of(emul);
  g.shift = shift;
  g.whole = whole;
  return g;
}

unsigned ceil_div(unsigned a, unsigned b) { return (a + b - 1) / b; }

unsigned body_ops(const Ctx& c, unsigned op_sew) {
  if (c.s.vstart >= c.s.vl) return 0;
  return ceil_div(c.s.vl, 256 / op_sew);
}

// permutes that collect the whole vs2 group before they emit the destination
unsigned two_pass_ops(const Ctx& c, unsigned sew, float lmul) {
  if (c.s.vstart >= c.s.vl) return 0;
  return egs_of(lmul) + body_ops(c, sew);
}

bool fp_sew_ok(FpRule r, unsigned sew) {
  switch (r) {
    case F_NORM: return sew == 32 || sew == 64;
    case F_WIDE32: return sew == 32;
    case F_INT16_32: return sew == 16 || sew == 32;
    case F_ONLY32: return sew == 32;
    default: return true;
  }
}

void decode_arith(Ctx& c, const Entry& en, uint64_t rs1v, unsigned frm) {
  Expect& e = c.e;
  e.name = en.name;
  e.unit = en.unit;
  e.func = en.func;
  e.mask_src = !c.vm;
  e.rd = c.rd;
  const bool vv = (en.form == 'v' || en.form == 'V' || en.form == 'w') && en.vs1_fixed < 0;
  const float l = c.lmul;
  const unsigned sew = c.sew;

  // scalar operand
  if (en.form == 'x' || en.form == 'X') {
    e.use_scalar = true;
    e.check_rs1 = true;
    e.rs1 = rs1v;
  } else if (en.form == 'i' && en.shape != S_MVNR) {
    e.use_scalar = true;
    e.check_rs1 = true;
    e.rs1 = en.uimm ? c.rs1 : (uint64_t)(int64_t)((int32_t)(c.rs1 << 27) >> 27);
  } else if (en.form == 'f') {
    e.use_scalar = true;
    e.check_rs1 = true;
    e.rs1 = (sew == 32 && (rs1v >> 32) != 0xffffffffull) ? 0xffffffff7fc00000ull : rs1v;
  }

  if (en.shape == S_MVNR) {
    const unsigned nreg = en.vs1_fixed + 1;
    c.require(c.rd % nreg == 0 && c.rs2 % nreg == 0);
    const unsigned eew = c.s.vtype.vill ? 8 : sew;
    const unsigned evl = nreg * kVlen / eew;
    e.nops = c.s.vstart >= evl ? 0 : nreg * 2;
    e.src2 = grp(c.rs2, (float)nreg);
    e.dst = grp(c.rd, (float)nreg);
    return;
  }

  // vtype must be valid for everything else
  c.require(!c.s.vtype.vill);
  if (en.fp != F_NONE) {
    c.require(frm < 5);
    c.require(fp_sew_ok(en.fp, sew));
  }
  const bool perm = en.unit == kPerm;

  switch (en.shape) {
    case S_SSS:
    case S_SSS_ACC:
    case S_CARRY:
      c.require_align(c.rd, l);
      c.require_align(c.rs2, l);
      if (vv) c.require_align(c.rs1, l);
      c.require_vm();
      e.dst = grp(c.rd, l);
      e.src2 = grp(c.rs2, l);
      if (vv) e.src1 = grp(c.rs1, l);
      if (en.shape == S_SSS_ACC) e.src3 = grp(c.rd, l);
      e.nops = body_ops(c, sew);
      break;
    case S_MERGE:
      c.require_align(c.rd, l);
      if (en.vs2_fixed < 0) c.require_align(c.rs2, l);
      if (vv) c.require_align(c.rs1, l);
      c.require_vm();
      e.dst = grp(c.rd, l);
      if (en.vs2_fixed < 0) e.src2 = grp(c.rs2, l);
      if (vv) e.src1 = grp(c.rs1, l);
      e.nops = body_ops(c, sew);
      break;
    case S_MSS:
    case S_MADC:
      if (c.rd != c.rs2) c.require_noover(c.rd, 1, c.rs2, l);
      c.require_align(c.rs2, l);
      if (vv) {
        if (c.rd != c.rs1) c.require_noover(c.rd, 1, c.rs1, l);
        c.require_align(c.rs1, l);
      }
      e.mask_dst = true;
      e.dst = grp(c.rd, 1);
      e.src2 = grp(c.rs2, l);
      if (vv) e.src1 = grp(c.rs1, l);
      e.nops = body_ops(c, sew);
      break;
    case S_DSS:
    case S_DSS_ACC:
    case S_FCVT_W:
      c.require(l <= 4);
      c.require(sew * 2 <= kElen);
      c.require_align(c.rd, l * 2);
      c.require_vm();
      c.require_align(c.rs2, l);
      if (l < 1) c.require_noover(c.rd, l * 2, c.rs2, l);
      else c.require_noover_widen(c.rd, l * 2, c.rs2, l);
      if (vv && en.shape != S_FCVT_W) {
        c.require_align(c.rs1, l);
        if (l < 1) c.require_noover(c.rd, l * 2, c.rs1, l);
        else c.require_noover_widen(c.rd, l * 2, c.rs1, l);
        e.src1 = grp(c.rs1, l, 1);
      }
      e.wide_dst = true;
      e.ext_log2 = 1;
      e.dst = grp(c.rd, l * 2);
      e.src2 = grp(c.rs2, l, 1);
      if (en.shape == S_DSS_ACC) e.src3 = grp(c.rd, l * 2);
      e.nops = body_ops(c, sew * 2);
      break;
    case S_DDS:
      c.require(l <= 4);
      c.require(sew * 2 <= kElen);
      c.require_align(c.rd, l * 2);
      c.require_vm();
      c.require_align(c.rs2, l * 2);
      if (vv) {
        c.require_align(c.rs1, l);
        if (l < 1) c.require_noover(c.rd, l * 2, c.rs1, l);
        else c.require_noover_widen(c.rd, l * 2, c.rs1, l);
        e.src1 = grp(c.rs1, l, 1);
      }
      e.wide_dst = true;
      e.wide_src2 = true;
      e.ext_log2 = 1;
      e.dst = grp(c.rd, l * 2);
      e.src2 = grp(c.rs2, l * 2);
      e.nops = body_ops(c, sew * 2);
      break;
    case S_SDS:
    case S_FCVT_N:
      c.require(l <= 4);
      c.require(sew * 2 <= kElen);
      c.require_align(c.rd, l);
      c.require_align(c.rs2, l * 2);
      if (vv && en.shape != S_FCVT_N) c.require_align(c.rs1, l);
      c.require_vm();
      if (c.rd != c.rs2) c.require_noover(c.rd, l, c.rs2, l * 2);
      e.wide_src2 = true;
      e.narrow_dst = true;
      e.dst = grp(c.rd, l, 1);
      e.src2 = grp(c.rs2, l * 2);
      if (vv && en.shape != S_FCVT_N) e.src1 = grp(c.rs1, l, 1);
      e.nops = body_ops(c, sew * 2);
      break;
    case S_RED:
    case S_WRED:
      if (en.shape == S_WRED) c.require(sew * 2 <= kElen);
      c.require_align(c.rs2, l);
      c.require(c.s.vstart == 0);
      e.wide_dst = en.shape == S_WRED;
      e.dst = grp(c.rd, 1);
      e.src1 = grp(c.rs1, 1, 0, true);
      e.src2 = grp(c.rs2, l, 0, true);
      e.nops = body_ops(c, sew);
      break;
    case S_GATHER:
      c.require_align(c.rd, l);
      c.require_align(c.rs2, l);
      if (vv) {
        c.require_align(c.rs1, l);
        c.require(c.rd != c.rs1);
        e.src1 = grp(c.rs1, l, 0, true);
      }
      c.require(c.rd != c.rs2);
      c.require_vm();
      e.dst = grp(c.rd, l);
      e.src2 = grp(c.rs2, l, 0, true);
      e.nops = two_pass_ops(c, sew, l);
      break;
    case S_GATHER16: {
      const float vemul = 16.0f / sew * l;
      c.require(vemul >= 0.125f && vemul <= 8);
      c.require_align(c.rd, l);
      c.require_align(c.rs2, l);
      c.require_align(c.rs1, vemul);
      c.require_noover(c.rd, l, c.rs1, vemul);
      c.require(c.rd != c.rs2);
      c.require_vm();
      e.dst = grp(c.rd, l);
      e.src2 = grp(c.rs2, l, 0, true);
      // the 16-bit indices of one destination EG: half, a quarter or an eighth of an EG at
      // SEW 16, 32, 64, two EGs at SEW 8 (the second on the vd port)
      e.src1 = grp(c.rs1, vemul, sew == 64 ? 2 : sew == 32 ? 1 : 0, true);
      if (sew == 8) e.src3 = e.src1;
      e.nops = two_pass_ops(c, sew, l);
      break;
    }
    case S_SLIDEUP:
    case S_SLIDEDN:
      c.require_align(c.rs2, l);
      c.require_align(c.rd, l);
      c.require_vm();
      if (en.shape == S_SLIDEUP) c.require(!is_overlapped(c.rd, (int)l, c.rs2, (int)l));
      e.dst = grp(c.rd, l);
      e.src2 = grp(c.rs2, l, 0, true);
      e.nops = en.shape == S_SLIDEUP ? body_ops(c, sew) : two_pass_ops(c, sew, l);
      break;
    case S_MV_X_S:
      e.rd_kind = en.func == PERM_FMV_F_S ? 2 : 1;
      e.src2 = grp(c.rs2, 1, 0, true);
      e.nops = 1;
      break;
    case S_MV_S_X:
      e.dst = grp(c.rd, 1);
      e.nops = c.s.vstart < c.s.vl ? 1 : 0;
      break;
    case S_CPOP:
      c.require(c.s.vstart == 0);
      e.rd_kind = 1;
      e.src2 = grp(c.rs2, 1, 0, true);
      if (!c.vm) e.src1 = grp(0, 1, 0, true);
      e.nops = c.s.vstart >= c.s.vl ? 0 : ceil_div(c.s.vl, 256);
      // the result of an empty body: no bits set, none found
      e.check_rs1 = true;
      e.rs1 = en.func == PERM_CPOP ? 0 : ~0ull;
      break;
    case S_MSBF:
      c.require(c.s.vstart == 0);
      c.require_vm();
      c.require(c.rd != c.rs2);
      e.mask_dst = true;
      e.dst = grp(c.rd, 1);
      e.src2 = grp(c.rs2, 1, 0, true);
      // masked: v0 on the vs1 port, the old destination on the vd port
      if (!c.vm) {
        e.src1 = grp(0, 1, 0, true);
        e.src3 = grp(c.rd, 1, 0, true);
      }
      e.nops = c.s.vstart >= c.s.vl ? 0 : ceil_div(c.s.vl, 256);
      break;
    case S_IOTA:
      c.require(c.s.vstart == 0);
      c.require_vm();
      c.require_align(c.rd, l);
      c.require_noover(c.rd, l, c.rs2, 1);
      e.dst = grp(c.rd, l);
      e.src2 = grp(c.rs2, 1, 0, true);
      e.nops = body_ops(c, sew);
      break;
    case S_ID:
      c.require_align(c.rd, l);
      c.require_vm();
      e.dst = grp(c.rd, l);
      e.nops = body_ops(c, sew);
      break;
    case S_COMPRESS:
      c.require(c.s.vstart == 0);
      c.require_align(c.rd, l);
      c.require_align(c.rs2, l);
      c.require(c.rd != c.rs2);
      c.require_noover(c.rd, l, c.rs1, 1);
      e.dst = grp(c.rd, l);
      e.src2 = grp(c.rs2, l, 0, true);
      e.src1 = grp(c.rs1, 1, 0, true);
      e.nops = body_ops(c, sew);
      break;
    case S_MLOGIC:
      e.mask_dst = true;
      e.dst = grp(c.rd, 1);
      e.src1 = grp(c.rs1, 1, 0, true);
      e.src2 = grp(c.rs2, 1, 0, true);
      e.nops = c.s.vstart >= c.s.vl ? 0 : ceil_div(c.s.vl, 256);
      break;
    case S_EXT: {
      const unsigned div = 1u << en.ext;
      c.require(c.rd != c.rs2);
      c.require_vm();
      const unsigned from = sew / div;
      c.require(from >= 8 && from <= 64);
      const float el = l / div;
      c.require(el >= 0.125f && el <= 8);
      c.require_align(c.rd, l);
      c.require_align(c.rs2, el);
      if (el < 1) c.require_noover(c.rd, l, c.rs2, el);
      else c.require_noover_widen(c.rd, l, c.rs2, el);
      e.ext_log2 = en.ext;
      e.dst = grp(c.rd, l);
      e.src2 = grp(c.rs2, el, en.ext);
      e.nops = body_ops(c, sew);
      break;
    }
    default:
      c.require(false);
  }
  if (perm) {
    if (e.src1.valid) e.src1.whole = true;
    if (e.src2.valid) e.src2.whole = true;
  }
  if (en.shape == S_FCVT_W || en.shape == S_FCVT_N) e.src1 = Group();
}

void decode_mem(Ctx& c, bool store, uint64_t rs1v) {
  Expect& e = c.e;
  const uint32_t in = c.insn;
  const unsigned nf = (in >> 29) & 7;
  const bool mew = (in >> 28) & 1;
  const unsigned mop = (in >> 26) & 3;
  const unsigned umop = c.rs2;
  const unsigned width = (in >> 12) & 7;
  unsigned eew;
  switch (width) {
    case 0: eew = 8; break;
    case 5: eew = 16; break;
    case 6: eew = 32; break;
    case 7: eew = 64; break;
    default: c.require(false); return;
  }
  c.require(!mew);
  e.name = store ? "vs" : "vl";
  e.is_mem = true;
  e.unit = store ? kSt : kLd;
  e.use_scalar = true;
  e.check_rs1 = true;
  e.rs1 = rs1v;
  e.mask_src = !c.vm;
  e.nf = nf;
  const unsigned nfields = nf + 1;
  const float l = c.lmul;
  const unsigned sew = c.sew;
  auto log2u = [](unsigned v) { unsigned r = 0; while (v > 1) { v >>= 1; ++r; } return r; };
  Group data;
  unsigned evl = c.s.vl;
  unsigned chunk_eew = eew;
  bool whole = false;

  if (mop == 0 && umop == 0x08) {
    // whole register
    whole = true;
    c.require(nfields == 1 || nfields == 2 || nfields == 4 || nfields == 8);
    c.require(c.vm);
    if (store) c.require(width == 0);
    c.require(c.rd % nfields == 0);
    e.mem_mode = MM_WHOLE;
    e.mem_eew = log2u(eew / 8);
    e.idx_eew = e.mem_eew;
    evl = nfields * kVlen / eew;
    data = grp(c.rd, (float)nfields);
  } else if (mop == 0 && umop == 0x0b) {
    c.require(width == 0 && nf == 0 && c.vm);
    c.require(!c.s.vtype.vill);
    e.mem_mode = MM_MASK;
    e.mem_eew = 0;
    e.idx_eew = 0;
    evl = ceil_div(c.s.vl, 8);
    data = grp(c.rd, 1);
  } else if (mop == 0 || mop == 2) {
    c.require(!c.s.vtype.vill);
    if (mop == 0) {
      c.require(umop == 0 || (umop == 0x10 && !store));
      e.mem_mode = umop == 0x10 ? MM_FOF : MM_UNIT;
      e.fof = umop == 0x10;
    } else {
      e.mem_mode = MM_STRIDE;
    }
    const float vemul = (float)eew / sew * l;
    c.require(vemul >= 0.125f && vemul <= 8);
    const unsigned emul = vemul < 1 ? 1 : (unsigned)vemul;
    c.require_align(c.rd, vemul);
    c.require(nfields * emul <= 8 && c.rd + nfields * emul <= 32);
    if (!store && !c.vm) c.require(c.rd != 0);
    e.mem_eew = log2u(eew / 8);
    e.idx_eew = e.mem_eew;
    data = grp(c.rd, vemul);
    if (vemul >= 1) data.count = nfields * emul * 2;
    else data.count = 2 * nf + 1;
    data.whole = nf != 0;
  } else {
    // indexed: data at SEW, index at the encoded width
    c.require(!c.s.vtype.vill);
    e.mem_mode = mop == 1 ? MM_IDX_UNORD : MM_IDX_ORD;
    const float vemul = (float)eew / sew * l;
    c.require(vemul >= 0.125f && vemul <= 8);
    const float flmul = l < 1 ? 1 : l;
    c.require_align(c.rd, l);
    c.require_align(c.rs2, vemul);
    c.require(nfields * flmul <= 8 && c.rd + nfields * flmul <= 32);
    if (!store) {
      for (unsigned f = 0; f < nfields; ++f) {
        const unsigned seg_vd = c.rd + (unsigned)flmul * f;
        if (eew > sew) {
          if (seg_vd != c.rs2) c.require_noover(seg_vd, l, c.rs2, vemul);
        } else if (eew < sew) {
          if (vemul < 1) c.require_noover(seg_vd, l, c.rs2, vemul);
          else c.require_noover_widen(seg_vd, l, c.rs2, vemul);
        }
        if (nfields >= 2) c.require_noover(seg_vd, l, c.rs2, vemul);
      }
      if (!c.vm) c.require(c.rd != 0);
    }
    e.mem_eew = log2u(sew / 8);
    e.idx_eew = log2u(eew / 8);
    chunk_eew = std::max(eew, sew);
    data = grp(c.rd, l);
    if (l >= 1) data.count = nfields * (unsigned)l * 2;
    else data.count = 2 * nf + 1;
    data.whole = nf != 0;
    e.src2 = grp(c.rs2, vemul, 0, eew != sew || nf != 0);
  }
  if (!whole && e.mem_mode != MM_IDX_UNORD && e.mem_mode != MM_IDX_ORD) chunk_eew = eew;
  const unsigned chunks = ceil_div(evl, 256 / chunk_eew);
  const unsigned ops = whole ? chunks : chunks * nfields;
  e.nops = c.s.vstart >= evl ? 0 : ops;
  if (store) {
    data.whole = nf != 0 || e.mem_mode == MM_MASK ||
                 ((e.mem_mode == MM_IDX_UNORD || e.mem_mode == MM_IDX_ORD) && eew > sew);
    if (whole) data.whole = false;
    e.src3 = data;
  } else {
    if (whole || e.mem_mode == MM_MASK) data.whole = false;
    e.dst = data;
  }
}

Vtype vtype_from(uint64_t raw, bool& reserved) {
  Vtype v;
  const unsigned vsew = (raw >> 3) & 7;
  const unsigned vlmul = raw & 7;
  float fl = vlmul < 4 ? (float)(1u << vlmul) : 1.0f / (1u << (8 - vlmul));
  reserved = (raw >> 8) != 0 || vsew > 3 || vlmul == 4;
  if (!reserved) {
    const unsigned sew = 8u << vsew;
    if (vlmul > 4 && sew > fl * kElen) reserved = true;
  }
  if (reserved) return Vtype();
  v.vill = false;
  v.vma = (raw >> 7) & 1;
  v.vta = (raw >> 6) & 1;
  v.vsew = vsew;
  v.vlmul = vlmul;
  return v;
}

unsigned vlmax_of(const Vtype& v) {
  if (v.vill) return 0;
  const unsigned sew = 8u << v.vsew;
  unsigned base = kVlen / sew;
  if (v.vlmul < 4) return base << v.vlmul;
  return base >> (8 - v.vlmul);
}

void decode_cfg(Ctx& c, uint64_t rs1v, uint64_t rs2v) {
  Expect& e = c.e;
  const uint32_t in = c.insn;
  uint64_t raw;
  uint64_t avl;
  int func;
  bool keep = false;
  if (((in >> 31) & 1) == 0) {
    func = CSR_VSETVLI;
    raw = (in >> 20) & 0x7ff;
  } else if (((in >> 30) & 3) == 3) {
    func = CSR_VSETIVLI;
    raw = (in >> 20) & 0x3ff;
  } else {
    func = CSR_VSETVL;
    raw = rs2v;
    c.require(((in >> 25) & 0x3f) == 0);
  }
  if (func == CSR_VSETIVLI) avl = c.rs1;
  else if (c.rs1 != 0) avl = rs1v;
  else if (c.rd != 0) avl = ~0ull;
  else keep = true;
  bool reserved;
  Vtype nv = vtype_from(raw, reserved);
  unsigned vl;
  if (keep && !nv.vill && (c.s.vtype.vill || vlmax_of(nv) != vlmax_of(c.s.vtype))) nv = Vtype();
  if (nv.vill) vl = 0;
  else if (keep) vl = c.s.vl;
  else vl = (unsigned)std::min<uint64_t>(avl, vlmax_of(nv));
  e.name = "vset";
  e.unit = kCsr;
  e.func = func;
  e.rd_kind = 1;
  e.rd = c.rd;
  e.is_vset = true;
  e.new_vl = vl;
  e.new_vtype = nv;
  e.check_rs1 = true;
  e.rs1 = vl;
}

void decode_sys(Ctx& c, uint64_t rs1v) {
  Expect& e = c.e;
  const unsigned f3 = (c.insn >> 12) & 7;
  const unsigned csr = c.insn >> 20;
  c.require(f3 != 0 && f3 != 4);
  const bool ro = csr == 0xc20 || csr == 0xc21 || csr == 0xc22;
  c.require(ro || csr == 0x008 || csr == 0x009 || csr == 0x00a || csr == 0x00f);
  const bool write = (f3 & 3) == 1 || c.rs1 != 0;
  c.require(!(ro && write));
  e.name = "csr";
  e.unit = kCsr;
  e.func = (f3 & 3) == 1 ? CSR_RW : (f3 & 3) == 2 ? CSR_RS : CSR_RC;
  e.rd_kind = 1;
  e.rd = c.rd;
  e.is_csr = true;
  e.csr = csr;
  e.csr_write = write;
  e.csr_operand = (f3 & 4) ? c.rs1 : rs1v;
}

}  // namespace

Expect decode(uint32_t insn, uint64_t rs1, uint64_t rs2, unsigned frm, const State& state) {
  Ctx c;
  c.insn = insn;
  c.rd = (insn >> 7) & 31;
  c.rs1 = (insn >> 15) & 31;
  c.rs2 = (insn >> 20) & 31;
  c.vm = (insn >> 25) & 1;
  c.s = state;
  c.sew = 8u << state.vtype.vsew;
  const unsigned vlmul = state.vtype.vlmul;
  c.lmul = vlmul < 4 ? (float)(1u << vlmul) : 1.0f / (1u << (8 - vlmul));
  const unsigned opcode = insn & 0x7f;
  const unsigned f3 = (insn >> 12) & 7;

  if (opcode == 0x57 && f3 != 7) {
    const unsigned f6 = insn >> 26;
    const Entry* hit = nullptr;
    for (const Entry& en : table()) {
      if (en.funct6 != f6 || funct3_of(en.form) != f3) continue;
      if (en.vs1_fixed >= 0 && (int)c.rs1 != en.vs1_fixed) continue;
      if (en.vs2_fixed >= 0 && (int)c.rs2 != en.vs2_fixed) continue;
      if (en.vm_fixed >= 0 && (int)c.vm != en.vm_fixed) continue;
      hit = &en;
      break;
    }
    if (!hit) {
      c.ok = false;
    } else {
      decode_arith(c, *hit, rs1, frm);
    }
  } else if (opcode == 0x57) {
    decode_cfg(c, rs1, rs2);
  } else if (opcode == 0x07 || opcode == 0x27) {
    decode_mem(c, opcode == 0x27, rs1);
  } else if (opcode == 0x73) {
    decode_sys(c, rs1);
  } else {
    c.ok = false;
  }
  c.e.illegal = !c.ok;
  return c.e;
}

std::vector<std::string> arith_names() {
  std::vector<std::string> names;
  for (const Entry& e : table()) names.push_back(e.name);
  std::sort(names.begin(), names.end());
  names.erase(std::unique(names.begin(), names.end()), names.end());
  return names;
}

uint64_t csr_read(unsigned csr, const State& a) {
  switch (csr) {
    case 0x008: return a.vstart;
    case 0x009: return a.vxsat;
    case 0x00a: return a.vxrm;
    case 0x00f: return (a.vxrm << 1) | a.vxsat;
    case 0xc20: return a.vl;
    case 0xc21: return a.vtype.csr();
    case 0xc22: return kVlen / 8;
    default: return 0;
  }
}

void csr_write(unsigned csr, uint64_t v, State& a) {
  switch (csr) {
    case 0x008: a.vstart = v & (kVlen - 1); break;
    case 0x009: a.vxsat = v & 1; break;
    case 0x00a: a.vxrm = v & 3; break;
    case 0x00f:
      a.vxrm = (v >> 1) & 3;
      a.vxsat = v & 1;
      break;
    default: break;
  }
}

}  // namespace dispatch_model
