#pragma once

#include <cstdint>

namespace ilm {

using wide = __int128;

inline int sext(int value, int width) {
  int mask = (1 << width) - 1;
  int field = value & mask;
  return (field & (1 << (width - 1))) ? field - (1 << width) : field;
}

inline wide floor_shift(wide x, int n) {
  if (n <= 0) return x;
  if (n >= 126) return x < 0 ? -1 : 0;
  return x >> n;
}

// round right by n bits, half toward plus infinity
inline wide rnd(wide x, int n) {
  if (n <= 0) return x;
  if (n >= 126) return 0;
  return (x + (wide(1) << (n - 1))) >> n;
}

// left shift that saturates far outside any format instead of overflowing
inline wide shl(wide x, int n) {
  const wide limit = wide(1) << 100;
  if (x == 0 || n <= 0) return x;
  if (n >= 100) return x < 0 ? -limit : limit;
  wide value = x << n;
  if ((value >> n) != x) return x < 0 ? -limit : limit;
  return value;
}

inline wide sat(wide x, int width) {
  wide hi = (wide(1) << (width - 1)) - 1;
  wide lo = -(wide(1) << (width - 1));
  return x > hi ? hi : (x < lo ? lo : x);
}

inline wide usat(wide x, int width) {
  wide hi = (wide(1) << width) - 1;
  return x > hi ? hi : (x < 0 ? 0 : x);
}

}  // namespace ilm

namespace ilm {

struct Rsqrt {
  uint32_t mant;  // 24 bits, in [2^23, 2^24) for a nonzero input
  int exponent;   // value^(-1/2) ~ mant * 2^(exponent-23)
};

// shared reciprocal square root of the weight engine, bit for bit
Rsqrt rsqrt(uint64_t value);

}  // namespace ilm
