#include <algorithm>

#include "aly_model_impl.h"
#include "aly_softfp.h"

namespace aly {
namespace {

constexpr unsigned kSlideUp = 0x0e, kSlideDown = 0x0f, kGather = 0x0c, kCompress = 0x17;
constexpr unsigned kWordMove = 0x10, kMaskUnary = 0x14;
constexpr unsigned kWidenSumU = 0x30, kWidenSum = 0x31;

}  // namespace

// slides, gathers, compress, reductions, scalar moves and the mask-unit instructions;
// false leaves the instruction to the arithmetic decoders
bool Model::Impl::exec_perm() {
  bool opi = funct3 == kOpIvv || funct3 == kOpIvx || funct3 == kOpIvi;
  bool opm = funct3 == kOpMvv || funct3 == kOpMvx;
  bool opf = funct3 == kOpFvv || funct3 == kOpFvf;
  if (opi && (funct6 == kGather || funct6 == kSlideUp || funct6 == kSlideDown)) {
    exec_perm_int();
  } else if (opi && (funct6 == kWidenSumU || funct6 == kWidenSum)) {
    exec_reduce_int();
  } else if (funct3 == kOpMvv && funct6 <= 0x07) {
    exec_reduce_int();
  } else if (opm && (funct6 == kSlideUp || funct6 == kSlideDown || funct6 == kWordMove ||
                     funct6 == kMaskUnary || funct6 == kCompress)) {
    exec_perm_mask();
  } else if (opf && (funct6 == kSlideUp || funct6 == kSlideDown || funct6 == kWordMove)) {
    exec_perm_fp();
  } else if (funct3 == kOpFvv && (funct6 <= 0x07 && (funct6 & 1))) {
    exec_reduce_fp();
  } else if (funct3 == kOpFvv && (funct6 == 0x31 || funct6 == 0x33)) {
    exec_reduce_fp();
  } else {
    return false;
  }
  return true;
}

// vrgather, vrgatherei16, vslideup, vslidedown
void Model::Impl::exec_perm_int() {
  require_vtype();
  bool vv = funct3 == kOpIvv;
  uint64_t offset = funct3 == kOpIvi ? vs1 : rs1;
  check_group(vd, lmul8);
  check_group(vs2, lmul8);
  check_masked_dst(vd);

  if (funct6 == kGather || (funct6 == kSlideUp && vv)) {
    bool ei16 = funct6 == kSlideUp;
    unsigned index_eew = ei16 ? 16 : sew;
    int index_emul8 = ei16 ? lmul8 * 16 / static_cast<int>(sew) : lmul8;
    check_no_overlap(vd, lmul8, vs2, lmul8);
    if (vv) {
      check_group(vs1, index_emul8);
      check_no_overlap(vd, lmul8, vs1, index_emul8);
    }
    for (uint64_t i = vstart; i < vl; ++i) {
      if (!active(i)) continue;
      uint64_t index = vv ? src(vs1, i, index_eew) : offset;
      put(vd, i, sew, index < vlmax ? src(vs2, index, sew) : 0);
    }
    return;
  }

  require(!vv);
  if (funct6 == kSlideUp) {
    check_no_overlap(vd, lmul8, vs2, lmul8);
    for (uint64_t i = std::max(vstart, offset); i < vl; ++i) {
      if (active(i)) put(vd, i, sew, src(vs2, i - offset, sew));
    }
    return;
  }
  for (uint64_t i = vstart; i < vl; ++i) {
    if (!active(i)) continue;
    bool inside = offset < vlmax && i < vlmax - offset;
    put(vd, i, sew, inside ? src(vs2, i + offset, sew) : 0);
  }
}

// vredsum..vredmax and vwredsum(u); vd and vs1 are single registers read and written at element 0
void Model::Impl::exec_reduce_int() {
  require_vtype();
  bool widening = funct6 == kWidenSumU || funct6 == kWidenSum;
  if (widening) require(funct3 == kOpIvv && sew < kElen);
  require(vstart == 0);
  check_group(vs2, lmul8);
  if (vl == 0) return;
  unsigned acc_width = widening ? 2 * sew : sew;
  uint64_t mask = width_mask(acc_width);
  uint64_t acc = src(vs1, 0, acc_width);
  for (uint64_t i = 0; i < vl; ++i) {
    if (!active(i)) continue;
    uint64_t a = src(vs2, i, sew);
    int64_t sa = as_signed(a, sew), sacc = as_signed(acc, sew);
    if (widening) {
      acc += funct6 == kWidenSum ? sext(a, sew) : a;
    } else {
      switch (funct6) {
        case 0: acc += a; break;
        case 1: acc &= a; break;
        case 2: acc |= a; break;
        case 3: acc ^= a; break;
        case 4: acc = std::min(acc, a); break;
        case 5: acc = sa < sacc ? a : acc; break;
        case 6: acc = std::max(acc, a); break;
        default: acc = sa > sacc ? a : acc; break;
      }
    }
    acc &= mask;
  }
  put(vd, 0, acc_width, acc);
}

// vfredusum, vfredosum, vfredmin, vfredmax, vfwredusum, vfwredosum, all in element order
void Model::Impl::exec_reduce_fp() {
  using namespace fp;
  require_vtype();
  check_fp(sew);
  bool widening = funct6 >= 0x30;
  bool unordered = funct6 == 0x01 || funct6 == 0x31;
  if (widening) require(sew == 32);
  require(vstart == 0);
  check_group(vs2, lmul8);
  if (vl == 0) return;
  int rm = frm;
  unsigned acc_width = widening ? 2 * sew : sew;
  Format format = format_for(acc_width);
  uint64_t acc = src(vs1, 0, acc_width);
  bool any = false;
  for (uint64_t i = 0; i < vl; ++i) {
    if (!active(i)) continue;
    any = true;
    uint64_t element = src(vs2, i, sew);
    if (widening) element = convert(kF64, kF32, element, rm, fflags);
    switch (funct6 & 0x07) {
      case 0x05: acc = fp::min(format, acc, element, fflags); break;
      case 0x07: acc = fp::max(format, acc, element, fflags); break;
      default: acc = add(format, acc, element, rm, fflags); break;
    }
  }
  // an unordered sum over no active element still goes through the adder
  if (!any && unordered && is_nan(format, acc)) {
    if (is_signaling(format, acc)) fflags |= kNv;
    acc = canonical_nan(format);
  }
  put(vd, 0, acc_width, acc);
}

// vslide1up, vslide1down, vmv.x.s, vmv.s.x, vcpop, vfirst, vmsbf, vmsif, vmsof, viota, vid, vcompress
void Model::Impl::exec_perm_mask() {
  require_vtype();
  bool vv = funct3 == kOpMvv;
  uint64_t mask = width_mask(sew);
  uint64_t scalar = rs1 & mask;

  if (funct6 == kSlideUp || funct6 == kSlideDown) {
    require(!vv);
    check_group(vd, lmul8);
    check_group(vs2, lmul8);
    if (funct6 == kSlideUp) check_no_overlap(vd, lmul8, vs2, lmul8);
    check_masked_dst(vd);
    for (uint64_t i = vstart; i < vl; ++i) {
      if (!active(i)) continue;
      uint64_t value;
      if (funct6 == kSlideUp) {
        value = i == 0 ? scalar : src(vs2, i - 1, sew);
      } else {
        value = i + 1 == vl ? scalar : src(vs2, i + 1, sew);
      }
      put(vd, i, sew, value);
    }
    return;
  }

  if (funct6 == kWordMove && !vv) {
    require(vm && vs2 == 0);
    if (vstart < vl) put(vd, 0, sew, scalar);
    return;
  }

  if (funct6 == kWordMove) {
    result.rd_kind = 1;
    result.rd = static_cast<uint8_t>(vd);
    if (vs1 == 0x00) {
      require(vm);
      result.data = sext(src(vs2, 0, sew), sew);
      return;
    }
    require(vs1 == 0x10 || vs1 == 0x11);
    require(vstart == 0);
    uint64_t count = 0;
    int64_t first = -1;
    for (uint64_t i = 0; i < vl; ++i) {
      if (!active(i) || !src_bit(vs2, i)) continue;
      if (first < 0) first = static_cast<int64_t>(i);
      ++count;
    }
    result.data = vs1 == 0x10 ? count : static_cast<uint64_t>(first);
    return;
  }

  if (funct6 == kCompress) {
    require(vv && vm);
    require(vstart == 0);
    check_group(vd, lmul8);
    check_group(vs2, lmul8);
    check_no_overlap(vd, lmul8, vs2, lmul8);
    check_no_overlap(vd, lmul8, vs1, 8);
    uint64_t packed = 0;
    for (uint64_t i = 0; i < vl; ++i) {
      if (src_bit(vs1, i)) put(vd, packed++, sew, src(vs2, i, sew));
    }
    return;
  }

  require(vv);
  switch (vs1) {
    case 0x01:
    case 0x02:
    case 0x03: {
      require(vstart == 0);
      require(vd != vs2);
      check_masked_dst(vd);
      bool found = false;
      for (uint64_t i = 0; i < vl; ++i) {
        if (!active(i)) continue;
        bool bit = src_bit(vs2, i);
        bool out;
        if (found) {
          out = false;
        } else if (bit) {
          found = true;
          out = vs1 != 0x01;
        } else {
          out = vs1 != 0x02;
        }
        put_bit(vd, i, out);
      }
      return;
    }
    case 0x10: {
      require(vstart == 0);
      check_group(vd, lmul8);
      check_no_overlap(vd, lmul8, vs2, 8);
      check_masked_dst(vd);
      uint64_t count = 0;
      for (uint64_t i = 0; i < vl; ++i) {
        if (!active(i)) continue;
        put(vd, i, sew, count & mask);
        if (src_bit(vs2, i)) ++count;
      }
      return;
    }
    case 0x11: {
      require(vs2 == 0);
      check_group(vd, lmul8);
      check_masked_dst(vd);
      for (uint64_t i = vstart; i < vl; ++i) {
        if (active(i)) put(vd, i, sew, i & mask);
      }
      return;
    }
    default: illegal();
  }
}

// vfslide1up, vfslide1down, vfmv.f.s, vfmv.s.f
void Model::Impl::exec_perm_fp() {
  require_vtype();
  check_fp(sew);
  bool vv = funct3 == kOpFvv;
  uint64_t scalar = rs1;
  if (sew == 32) scalar = (rs1 >> 32) == 0xffffffffull ? rs1 & 0xffffffffull : 0x7fc00000ull;

  if (funct6 == kWordMove) {
    require(vm);
    if (vv) {
      require(vs1 == 0);
      uint64_t value = src(vs2, 0, sew);
      if (sew == 32) value |= 0xffffffff00000000ull;
      result.rd_kind = 2;
      result.rd = static_cast<uint8_t>(vd);
      result.data = value;
    } else {
      require(vs2 == 0);
      if (vstart < vl) put(vd, 0, sew, scalar);
    }
    return;
  }

  require(!vv);
  check_group(vd, lmul8);
  check_group(vs2, lmul8);
  if (funct6 == kSlideUp) check_no_overlap(vd, lmul8, vs2, lmul8);
  check_masked_dst(vd);
  for (uint64_t i = vstart; i < vl; ++i) {
    if (!active(i)) continue;
    uint64_t value;
    if (funct6 == kSlideUp) {
      value = i == 0 ? scalar : src(vs2, i - 1, sew);
    } else {
      value = i + 1 == vl ? scalar : src(vs2, i + 1, sew);
    }
    put(vd, i, sew, value);
  }
}

}  // namespace aly
