// Fulmar-VENC reference model: MSB-first bit writer with exp-Golomb codes, and the NAL unit
// writer (start codes, NAL header, emulation prevention) with vector and ring-buffer sinks.
#ifndef FVM_BITS_H
#define FVM_BITS_H

#include <cstddef>
#include <cstdint>
#include <deque>
#include <vector>

namespace fvm {

// Bit string, written MSB first. Bytes are complete once eight bits have been put.
class BitWriter {
 public:
  void put_bits(int n, uint32_t value);   // n in 0..32, value's low n bits, MSB first
  void put_flag(bool b) { put_bits(1, b ? 1u : 0u); }
  void put_ue(uint32_t v);                // ue(v)
  void put_se(int32_t v);                 // se(v)
  void put_te(uint32_t v, uint32_t range);// te(v), range = largest value of the element
  void align_zero();                      // zero bits up to the next byte boundary
  void trailing_bits();                   // rbsp_trailing_bits()
  void append(const BitWriter& other);    // append another bit string (not byte-aligned)
  void clear();

  bool aligned() const { return nbits_ == 0; }
  size_t bit_count() const { return buf_.size() * 8 + size_t(nbits_); }
  // Complete bytes; the partial last byte is not included (call only when aligned()).
  const std::vector<uint8_t>& bytes() const { return buf_; }
  // Bit i (0 = first written).
  int bit(size_t i) const;

 private:
  std::vector<uint8_t> buf_;
  uint32_t cur_ = 0;
  int nbits_ = 0;
};

// Number of bits of ue(v) and se(v) codewords.
int ue_bits(uint32_t v);
int se_bits(int32_t v);

// Byte consumer of the NAL writer.
class ByteSink {
 public:
  virtual ~ByteSink() = default;
  virtual void put(uint8_t b) = 0;
};

class VectorSink : public ByteSink {
 public:
  void put(uint8_t b) override { data.push_back(b); }
  std::vector<uint8_t> data;
};

// Bitstream ring: bytes go to mem[wr] with wraparound. When the ring is full (wr would meet
// rd), further bytes wait in an ordered backlog and drain as the reader releases space; this
// models the full-buffer backpressure of the packer. One byte is kept free so that
// wr == rd means empty.
class RingSink : public ByteSink {
 public:
  explicit RingSink(size_t size) : mem(size, 0) {}
  void put(uint8_t b) override;
  // The reader consumed n bytes from rd; backlog bytes then drain into the freed space.
  void release(size_t n);
  size_t used() const { return (wr + mem.size() - rd) % mem.size(); }
  size_t free_space() const { return mem.size() - 1 - used(); }
  size_t backlog() const { return pending_.size(); }
  // Copy out n bytes starting at rd (does not release them).
  std::vector<uint8_t> peek(size_t n) const;

  std::vector<uint8_t> mem;
  size_t wr = 0;
  size_t rd = 0;
  uint64_t wraps = 0;   // times wr wrapped to 0

 private:
  void drain();
  std::deque<uint8_t> pending_;
};

// Emulation prevention as a byte-serial filter. State persists between calls, so a payload
// may be fed in pieces (across buffer or ring boundaries).
class EmulationPrevention {
 public:
  void reset() { zeros_ = 0; last_ = -1; }
  // Put one RBSP byte; writes 0x03 first when two zero bytes precede a byte <= 0x03.
  void put(uint8_t b, ByteSink& sink);
  // At the end of a NAL unit: the standard appends 0x03 when the last RBSP byte is 0x00.
  void finish(ByteSink& sink);
  int zero_run() const { return zeros_; }

 private:
  int zeros_ = 0;
  int last_ = -1;
};

// NAL unit writer: 00 00 00 01, header byte, escaped payload.
class NalWriter {
 public:
  explicit NalWriter(ByteSink& sink) : sink_(sink) {}
  void begin(int nal_ref_idc, int nal_unit_type);
  void payload(const uint8_t* p, size_t n);
  void payload(const std::vector<uint8_t>& v) { payload(v.data(), v.size()); }
  void end();
  // One complete NAL unit from a byte-aligned RBSP.
  void write(int nal_ref_idc, int nal_unit_type, const BitWriter& rbsp);

 private:
  ByteSink& sink_;
  EmulationPrevention ep_;
};

// Escape a byte string in one call (no start code, no header), for unit checks.
std::vector<uint8_t> escape_rbsp(const std::vector<uint8_t>& rbsp);

// NAL unit types used by the encoder.
enum NalType {
  NAL_SLICE = 1,
  NAL_IDR = 5,
  NAL_SPS = 7,
  NAL_PPS = 8
};

}  // namespace fvm

#endif
