// Packed-struct fields in DPI bit vectors
#pragma once

#include <cstdint>

namespace gsc {

// Reads fields of a packed struct in declaration order, most significant first
class BitReader {
 public:
  BitReader(const uint32_t* words, unsigned total_bits) : words_(words), position_(total_bits) {}

  uint64_t take(unsigned width) {
    position_ -= width;
    return get(position_, width);
  }

  void take_words(unsigned width, uint32_t* out) {
    position_ -= width;
    for (unsigned i = 0; i < width / 32; i++) out[i] = static_cast<uint32_t>(get(position_ + 32 * i, 32));
  }

  void skip(unsigned width) { position_ -= width; }
  unsigned remaining() const { return position_; }

 private:
  uint64_t get(unsigned lsb, unsigned width) const {
    uint64_t value = 0;
    for (unsigned i = 0; i < width; i++) {
      unsigned bit = lsb + i;
      if ((words_[bit / 32] >> (bit % 32)) & 1u) value |= uint64_t{1} << i;
    }
    return value;
  }

  const uint32_t* words_;
  unsigned position_;
};

class BitWriter {
 public:
  BitWriter(uint32_t* words, unsigned total_bits) : words_(words), position_(total_bits) {
    for (unsigned i = 0; i < (total_bits + 31) / 32; i++) words_[i] = 0;
  }

  void put(unsigned width, uint64_t value) {
    position_ -= width;
    for (unsigned i = 0; i < width; i++)
      if ((value >> i) & 1u) set(position_ + i);
  }

  void put_words(unsigned width, const uint32_t* in) {
    position_ -= width;
    for (unsigned i = 0; i < width; i++)
      if ((in[i / 32] >> (i % 32)) & 1u) set(position_ + i);
  }

  unsigned remaining() const { return position_; }

 private:
  void set(unsigned bit) { words_[bit / 32] |= 1u << (bit % 32); }

  uint32_t* words_;
  unsigned position_;
};

inline unsigned popcount8(unsigned value) { return static_cast<unsigned>(__builtin_popcount(value & 0xffu)); }

}  // namespace gsc
