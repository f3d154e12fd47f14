// DPI-C calls of the FPU testbench into Berkeley SoftFloat (exported by Spike's libriscv.so).
//
// Values cross the interface as raw bit patterns: int for binary32, long long for binary64.
// Flags are SoftFloat's exception flags, whose bit order {invalid, infinite, overflow,
// underflow, inexact} equals the RISC-V fflags order {NV, DZ, OF, UF, NX}; rounding-mode codes
// 0..4 equal RISC-V's RNE, RTZ, RDN, RUP, RMM.
//
// SoftFloat gives IEEE 754 arithmetic. What the RISC-V F and D chapters add on top and
// SoftFloat does not give by itself is written here from the specification: FMIN/FMAX (one NaN
// operand returns the other, two return the canonical NaN, -0 < +0, NV for a signalling NaN)
// and FCLASS. NaN boxing, FSGNJ and FMV live in the SystemVerilog reference model. The library
// is built with the RISC-V specialization: every NaN it returns is the canonical NaN and its
// integer conversions saturate as RISC-V specifies; the testbench's self-check confirms both.
#include <stdbool.h>
#include <stdint.h>

#include "softfloat.h"
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

static const uint32_t kCanonicalNanS = 0x7fc00000u;
static const uint64_t kCanonicalNanD = 0x7ff8000000000000ull;

static float32_t f32_of(int a) {
  float32_t f;
  f.v = (uint32_t)a;
  return f;
}

static float64_t f64_of(long long a) {
  float64_t f;
  f.v = (uint64_t)a;
  return f;
}

// ---------------------------------------------------------------------------------------------
// Rounding mode and flags
// ---------------------------------------------------------------------------------------------
void elm_sf_set_rm(int rm) { softfloat_roundingMode = (uint_fast8_t)rm; }

void elm_sf_clear_flags(void) { softfloat_exceptionFlags = 0; }

int elm_sf_get_flags(void) { return (int)(softfloat_exceptionFlags & 0x1f); }

// Tininess after rounding, as RISC-V specifies (the library default; set explicitly anyway).
void elm_sf_init(void) {
  softfloat_detectTininess = softfloat_tininess_afterRounding;
  softfloat_roundingMode = softfloat_round_near_even;
  softfloat_exceptionFlags = 0;
}

// ---------------------------------------------------------------------------------------------
// Classification written from the IEEE 754 encodings
// ---------------------------------------------------------------------------------------------
static bool is_nan_s(uint32_t a) { return ((a >> 23) & 0xffu) == 0xffu && (a & 0x7fffffu) != 0; }
static bool is_nan_d(uint64_t a) {
  return ((a >> 52) & 0x7ffu) == 0x7ffu && (a & 0xfffffffffffffull) != 0;
}
static bool is_snan_s(uint32_t a) { return is_nan_s(a) && ((a >> 22) & 1u) == 0; }
static bool is_snan_d(uint64_t a) { return is_nan_d(a) && ((a >> 51) & 1u) == 0; }

// ---------------------------------------------------------------------------------------------
// binary32 arithmetic
// ---------------------------------------------------------------------------------------------
int elm_sf_f32_add(int a, int b) { return (int)f32_add(f32_of(a), f32_of(b)).v; }
int elm_sf_f32_sub(int a, int b) { return (int)f32_sub(f32_of(a), f32_of(b)).v; }
int elm_sf_f32_mul(int a, int b) { return (int)f32_mul(f32_of(a), f32_of(b)).v; }
int elm_sf_f32_mul_add(int a, int b, int c) {
  return (int)f32_mulAdd(f32_of(a), f32_of(b), f32_of(c)).v;
}
int elm_sf_f32_div(int a, int b) { return (int)f32_div(f32_of(a), f32_of(b)).v; }
int elm_sf_f32_sqrt(int a) { return (int)f32_sqrt(f32_of(a)).v; }
int elm_sf_f32_eq(int a, int b) { return f32_eq(f32_of(a), f32_of(b)) ? 1 : 0; }
int elm_sf_f32_lt(int a, int b) { return f32_lt(f32_of(a), f32_of(b)) ? 1 : 0; }
int elm_sf_f32_le(int a, int b) { return f32_le(f32_of(a), f32_of(b)) ? 1 : 0; }

// FMIN.S (is_max = 0) and FMAX.S (is_max = 1) per the RISC-V F chapter.
int elm_sf_f32_minmax(int a, int b, int is_max) {
  uint32_t ua = (uint32_t)a;
  uint32_t ub = (uint32_t)b;
  if (is_snan_s(ua) || is_snan_s(ub)) softfloat_raiseFlags(softfloat_flag_invalid);
  if (is_nan_s(ua) && is_nan_s(ub)) return (int)kCanonicalNanS;
  if (is_nan_s(ua)) return b;
  if (is_nan_s(ub)) return a;
  // Both numbers: quiet compare, with -0 ordered below +0.
  bool a_zero = (ua & 0x7fffffffu) == 0;
  bool b_zero = (ub & 0x7fffffffu) == 0;
  bool a_less;
  if (a_zero && b_zero) {
    a_less = (ua >> 31) != 0 && (ub >> 31) == 0;
  } else {
    a_less = f32_lt_quiet(f32_of(a), f32_of(b));
  }
  if (is_max) return a_less ? b : a;
  return a_less ? a : b;
}

// FCLASS.S: the 10-bit mask of the RISC-V F chapter.
int elm_sf_f32_class(int a) {
  uint32_t ua = (uint32_t)a;
  bool sign = (ua >> 31) != 0;
  uint32_t exp = (ua >> 23) & 0xffu;
  uint32_t man = ua & 0x7fffffu;
  if (exp == 0xffu) {
    if (man == 0) return sign ? (1 << 0) : (1 << 7);
    return ((man >> 22) & 1u) ? (1 << 9) : (1 << 8);
  }
  if (exp == 0) {
    if (man == 0) return sign ? (1 << 3) : (1 << 4);
    return sign ? (1 << 2) : (1 << 5);
  }
  return sign ? (1 << 1) : (1 << 6);
}

// Conversions: int_fmt 0 = W, 1 = WU, 2 = L, 3 = LU. Results as 64-bit integer register values
// (W and WU sign-extended from bit 31, as RV64 writes them).
long long elm_sf_f32_to_int(int a, int int_fmt, int rm) {
  float32_t f = f32_of(a);
  switch (int_fmt) {
    case 0:
      return (long long)(int32_t)f32_to_i32(f, (uint_fast8_t)rm, true);
    case 1:
      return (long long)(int32_t)(uint32_t)f32_to_ui32(f, (uint_fast8_t)rm, true);
    case 2:
      return (long long)f32_to_i64(f, (uint_fast8_t)rm, true);
    default:
      return (long long)f32_to_ui64(f, (uint_fast8_t)rm, true);
  }
}

int elm_sf_int_to_f32(long long x, int int_fmt) {
  switch (int_fmt) {
    case 0:
      return (int)i32_to_f32((int32_t)x).v;
    case 1:
      return (int)ui32_to_f32((uint32_t)x).v;
    case 2:
      return (int)i64_to_f32((int64_t)x).v;
    default:
      return (int)ui64_to_f32((uint64_t)x).v;
  }
}

long long elm_sf_f32_to_f64(int a) { return (long long)f32_to_f64(f32_of(a)).v; }

// ---------------------------------------------------------------------------------------------
// binary64 arithmetic
// ---------------------------------------------------------------------------------------------
long long elm_sf_f64_add(long long a, long long b) {
  return (long long)f64_add(f64_of(a), f64_of(b)).v;
}
long long elm_sf_f64_sub(long long a, long long b) {
  return (long long)f64_sub(f64_of(a), f64_of(b)).v;
}
long long elm_sf_f64_mul(long long a, long long b) {
  return (long long)f64_mul(f64_of(a), f64_of(b)).v;
}
long long elm_sf_f64_mul_add(long long a, long long b, long long c) {
  return (long long)f64_mulAdd(f64_of(a), f64_of(b), f64_of(c)).v;
}
long long elm_sf_f64_div(long long a, long long b) {
  return (long long)f64_div(f64_of(a), f64_of(b)).v;
}
long long elm_sf_f64_sqrt(long long a) { return (long long)f64_sqrt(f64_of(a)).v; }
int elm_sf_f64_eq(long long a, long long b) { return f64_eq(f64_of(a), f64_of(b)) ? 1 : 0; }
int elm_sf_f64_lt(long long a, long long b) { return f64_lt(f64_of(a), f64_of(b)) ? 1 : 0; }
int elm_sf_f64_le(long long a, long long b) { return f64_le(f64_of(a), f64_of(b)) ? 1 : 0; }

// FMIN.D (is_max = 0) and FMAX.D (is_max = 1) per the RISC-V D chapter.
long long elm_sf_f64_minmax(long long a, long long b, int is_max) {
  uint64_t ua = (uint64_t)a;
  uint64_t ub = (uint64_t)b;
  if (is_snan_d(ua) || is_snan_d(ub)) softfloat_raiseFlags(softfloat_flag_invalid);
  if (is_nan_d(ua) && is_nan_d(ub)) return (long long)kCanonicalNanD;
  if (is_nan_d(ua)) return b;
  if (is_nan_d(ub)) return a;
  bool a_zero = (ua & 0x7fffffffffffffffull) == 0;
  bool b_zero = (ub & 0x7fffffffffffffffull) == 0;
  bool a_less;
  if (a_zero && b_zero) {
    a_less = (ua >> 63) != 0 && (ub >> 63) == 0;
  } else {
    a_less = f64_lt_quiet(f64_of(a), f64_of(b));
  }
  if (is_max) return a_less ? b : a;
  return a_less ? a : b;
}

// FCLASS.D.
int elm_sf_f64_class(long long a) {
  uint64_t ua = (uint64_t)a;
  bool sign = (ua >> 63) != 0;
  uint64_t exp = (ua >> 52) & 0x7ffu;
  uint64_t man = ua & 0xfffffffffffffull;
  if (exp == 0x7ffu) {
    if (man == 0) return sign ? (1 << 0) : (1 << 7);
    return ((man >> 51) & 1u) ? (1 << 9) : (1 << 8);
  }
  if (exp == 0) {
    if (man == 0) return sign ? (1 << 3) : (1 << 4);
    return sign ? (1 << 2) : (1 << 5);
  }
  return sign ? (1 << 1) : (1 << 6);
}

long long elm_sf_f64_to_int(long long a, int int_fmt, int rm) {
  float64_t f = f64_of(a);
  switch (int_fmt) {
    case 0:
      return (long long)(int32_t)f64_to_i32(f, (uint_fast8_t)rm, true);
    case 1:
      return (long long)(int32_t)(uint32_t)f64_to_ui32(f, (uint_fast8_t)rm, true);
    case 2:
      return (long long)f64_to_i64(f, (uint_fast8_t)rm, true);
    default:
      return (long long)f64_to_ui64(f, (uint_fast8_t)rm, true);
  }
}

long long elm_sf_int_to_f64(long long x, int int_fmt) {
  switch (int_fmt) {
    case 0:
      return (long long)i32_to_f64((int32_t)x).v;
    case 1:
      return (long long)ui32_to_f64((uint32_t)x).v;
    case 2:
      return (long long)i64_to_f64((int64_t)x).v;
    default:
      return (long long)ui64_to_f64((uint64_t)x).v;
  }
}

int elm_sf_f64_to_f32(long long a) { return (int)f64_to_f32(f64_of(a)).v; }

// ---------------------------------------------------------------------------------------------
// The library's own RISC-V helpers, used only by the self-check to cross-check the functions
// above (they are not the reference).
// ---------------------------------------------------------------------------------------------
int elm_sf_lib_f32_minmax(int a, int b, int is_max) {
  return (int)(is_max ? f32_max(f32_of(a), f32_of(b)) : f32_min(f32_of(a), f32_of(b))).v;
}
long long elm_sf_lib_f64_minmax(long long a, long long b, int is_max) {
  return (long long)(is_max ? f64_max(f64_of(a), f64_of(b)) : f64_min(f64_of(a), f64_of(b))).v;
}
int elm_sf_lib_f32_class(int a) { return (int)f32_classify(f32_of(a)); }
int elm_sf_lib_f64_class(long long a) { return (int)f64_classify(f64_of(a)); }

#ifdef __cplusplus
}
#endif
