#pragma once

#include <cstddef>
#include <cstdint>
#include <type_traits>

#include "verilated.h"

namespace lbn {

inline uint64_t word_bits(const uint32_t* words, unsigned lsb, unsigned width) {
  uint64_t value = 0;
  unsigned done = 0;
  while (done < width) {
    unsigned bit = lsb + done;
    unsigned shift = bit % 32;
    unsigned take = 32 - shift;
    if (take > width - done) take = width - done;
    uint64_t chunk = (words[bit / 32] >> shift) & ((take == 32) ? 0xffffffffull : ((1ull << take) - 1));
    value |= chunk << done;
    done += take;
  }
  return value;
}

inline void word_set_bits(uint32_t* words, unsigned lsb, unsigned width, uint64_t value) {
  unsigned done = 0;
  while (done < width) {
    unsigned bit = lsb + done;
    unsigned shift = bit % 32;
    unsigned take = 32 - shift;
    if (take > width - done) take = width - done;
    uint32_t field = (take == 32) ? 0xffffffffu : ((1u << take) - 1);
    uint32_t chunk = static_cast<uint32_t>(value >> done) & field;
    words[bit / 32] = (words[bit / 32] & ~(field << shift)) | (chunk << shift);
    done += take;
  }
}

// scalar ports
template <typename T, typename = std::enable_if_t<std::is_integral_v<T>>>
inline uint64_t get_bits(const T& port, unsigned lsb, unsigned width) {
  uint64_t value = static_cast<uint64_t>(port) >> lsb;
  return width >= 64 ? value : (value & ((1ull << width) - 1));
}

template <typename T, typename = std::enable_if_t<std::is_integral_v<T>>>
inline void set_bits(T& port, unsigned lsb, unsigned width, uint64_t value) {
  uint64_t field = (width >= 64 ? ~0ull : ((1ull << width) - 1)) << lsb;
  uint64_t current = static_cast<uint64_t>(port);
  port = static_cast<T>((current & ~field) | ((value << lsb) & field));
}

// wide ports
template <std::size_t N>
inline uint64_t get_bits(const VlWide<N>& port, unsigned lsb, unsigned width) {
  return word_bits(port.m_storage, lsb, width);
}

template <std::size_t N>
inline void set_bits(VlWide<N>& port, unsigned lsb, unsigned width, uint64_t value) {
  word_set_bits(port.m_storage, lsb, width, value);
}

template <std::size_t N>
inline const uint32_t* word_ptr(const VlWide<N>& port) {
  return port.m_storage;
}

template <std::size_t N>
inline uint32_t* word_ptr(VlWide<N>& port) {
  return port.m_storage;
}

}  // namespace lbn
