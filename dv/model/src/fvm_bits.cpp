// Fulmar-VENC reference model: bit writer, exp-Golomb codes, NAL writer, ring sink.
#include "fvm_bits.h"

#include <stdexcept>

namespace fvm {

void BitWriter::put_bits(int n, uint32_t value) {
  if (n < 0 || n > 32) throw std::invalid_argument("put_bits: bad length");
  for (int i = n - 1; i >= 0; --i) {
    cur_ = (cur_ << 1) | ((value >> i) & 1u);
    if (++nbits_ == 8) {
      buf_.push_back(uint8_t(cur_));
      cur_ = 0;
      nbits_ = 0;
    }
  }
}

int ue_bits(uint32_t v) {
  uint64_t x = uint64_t(v) + 1;
  int len = 0;
  while ((x >> len) > 1) ++len;
  return 2 * len + 1;
}

int se_bits(int32_t v) {
  uint32_t k = v > 0 ? uint32_t(2 * int64_t(v) - 1) : uint32_t(-2 * int64_t(v));
  return ue_bits(k);
}

void BitWriter::put_ue(uint32_t v) {
  uint64_t x = uint64_t(v) + 1;
  int len = 0;
  while ((x >> len) > 1) ++len;  // len = floor(log2(v + 1))
  put_bits(len, 0);
  // x has len + 1 significant bits (at most 33): write the leading one, then the rest.
  put_bits(1, 1);
  if (len > 0) put_bits(len, uint32_t(x & ((uint64_t(1) << len) - 1)));
}

void BitWriter::put_se(int32_t v) {
  uint32_t k = v > 0 ? uint32_t(2 * int64_t(v) - 1) : uint32_t(-2 * int64_t(v));
  put_ue(k);
}

void BitWriter::put_te(uint32_t v, uint32_t range) {
  if (range == 0) return;         // element absent: the value is inferred
  if (range == 1) {
    put_bits(1, v ? 0u : 1u);     // te(v) with range 1 is the inverted bit
  } else {
    put_ue(v);
  }
}

void BitWriter::align_zero() {
  while (nbits_ != 0) put_bits(1, 0);
}

void BitWriter::trailing_bits() {
  put_bits(1, 1);
  align_zero();
}

int BitWriter::bit(size_t i) const {
  size_t byte = i / 8;
  int pos = int(i % 8);
  if (byte < buf_.size()) return (buf_[byte] >> (7 - pos)) & 1;
  // Bit of the partial byte: cur_ holds nbits_ bits, the first one at position nbits_-1.
  return int((cur_ >> (nbits_ - 1 - pos)) & 1u);
}

void BitWriter::append(const BitWriter& other) {
  size_t n = other.bit_count();
  for (size_t i = 0; i < n; ++i) put_bits(1, uint32_t(other.bit(i)));
}

void BitWriter::clear() {
  buf_.clear();
  cur_ = 0;
  nbits_ = 0;
}

void RingSink::put(uint8_t b) {
  pending_.push_back(b);
  drain();
}

void RingSink::drain() {
  while (!pending_.empty() && free_space() > 0) {
    mem[wr] = pending_.front();
    pending_.pop_front();
    if (++wr == mem.size()) {
      wr = 0;
      ++wraps;
    }
  }
}

void RingSink::release(size_t n) {
  if (n > used()) throw std::invalid_argument("RingSink::release: more than used");
  rd = (rd + n) % mem.size();
  drain();
}

std::vector<uint8_t> RingSink::peek(size_t n) const {
  if (n > used()) throw std::invalid_argument("RingSink::peek: more than used");
  std::vector<uint8_t> out;
  out.reserve(n);
  for (size_t i = 0; i < n; ++i) out.push_back(mem[(rd + i) % mem.size()]);
  return out;
}

void EmulationPrevention::put(uint8_t b, ByteSink& sink) {
  if (zeros_ >= 2 && b <= 0x03) {
    sink.put(0x03);
    zeros_ = 0;
  }
  sink.put(b);
  zeros_ = (b == 0) ? zeros_ + 1 : 0;
  last_ = b;
}

void EmulationPrevention::finish(ByteSink& sink) {
  if (last_ == 0) sink.put(0x03);
  reset();
}

void NalWriter::begin(int nal_ref_idc, int nal_unit_type) {
  sink_.put(0x00);
  sink_.put(0x00);
  sink_.put(0x00);
  sink_.put(0x01);
  sink_.put(uint8_t(((nal_ref_idc & 3) << 5) | (nal_unit_type & 31)));
  ep_.reset();
}

void NalWriter::payload(const uint8_t* p, size_t n) {
  for (size_t i = 0; i < n; ++i) ep_.put(p[i], sink_);
}

void NalWriter::end() { ep_.finish(sink_); }

void NalWriter::write(int nal_ref_idc, int nal_unit_type, const BitWriter& rbsp) {
  if (!rbsp.aligned()) throw std::invalid_argument("NalWriter::write: RBSP not byte-aligned");
  begin(nal_ref_idc, nal_unit_type);
  payload(rbsp.bytes());
  end();
}

std::vector<uint8_t> escape_rbsp(const std::vector<uint8_t>& rbsp) {
  VectorSink s;
  EmulationPrevention ep;
  for (uint8_t b : rbsp) ep.put(b, s);
  ep.finish(s);
  return s.data;
}

}  // namespace fvm
