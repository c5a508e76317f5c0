// Fulmar-VENC reference model: frame encoder of one channel.
#include "fvm_enc.h"

#include <cstring>
#include <stdexcept>

#include "fvm_deblock.h"
#include "fvm_headers.h"
#include "fvm_mvpred.h"

namespace fvm {

namespace {

void copy_bits(BitWriter& dst, const BitWriter& src, size_t from, size_t to) {
  for (size_t i = from; i < to; ++i) dst.put_bits(1, uint32_t(src.bit(i)));
}

int sext14(uint32_t v) {
  v &= 0x3fffu;
  return (v & 0x2000u) ? int(v) - 0x4000 : int(v);
}

bool kind_intra(MbKind k) { return k == MbKind::I4x4 || k == MbKind::I16x16 || k == MbKind::IPCM; }
bool kind_skip(MbKind k) { return k == MbKind::PSkip || k == MbKind::BSkip; }

// Per-row coding state while the row's MBs arrive in coding order.
struct RowState {
  bool coded_any = false;
  int pending = 0;
  bool carrier_found = false;
};

void stage_mb(RowStage& row, RowState& rs, const MbDecision& d, SliceType st) {
  if (kind_skip(d.kind)) {
    if (!rs.coded_any) {
      ++row.lead;
    } else {
      ++rs.pending;
    }
    return;
  }
  if (row.segs.empty()) row.segs.emplace_back();
  RowStage::Segment* seg = &row.segs.back();
  if (rs.coded_any && st != SliceType::I) seg->bits.put_ue(uint32_t(rs.pending));
  rs.pending = 0;
  rs.coded_any = true;
  row.all_skip = false;
  size_t n = d.bits.bit_count();
  size_t split = n;
  int action = RowStage::END;
  if (d.winfo.is_pcm) {
    split = d.winfo.pcm_align_pos;
    action = RowStage::ALIGN;
    ++row.pcm_points;
  } else if (d.carrier) {
    if (!d.winfo.has_qp_delta) throw std::logic_error("carrier without mb_qp_delta");
    split = d.winfo.qp_delta_pos;
    action = RowStage::QPD;
  }
  copy_bits(seg->bits, d.bits, 0, split);
  if (action != RowStage::END) {
    seg->action = action;
    row.segs.emplace_back();
    copy_bits(row.segs.back().bits, d.bits, split, n);
  }
}

}  // namespace

int RowStage::body_bits() const {
  int n = 0;
  for (const Segment& s : segs) n += int(s.bits.bit_count());
  return n;
}

int RowStage::qpd_pos() const {
  int n = 0;
  for (const Segment& s : segs) {
    n += int(s.bits.bit_count());
    if (s.action == QPD) return n;
  }
  return 0;
}

std::vector<uint8_t> RowStage::slot_image(int mb_count, int tag, int seq) const {
  std::vector<uint8_t> img(32, 0);
  auto put32 = [&](size_t off, uint32_t v) {
    for (int i = 0; i < 4; ++i) img[off + size_t(i)] = uint8_t(v >> (8 * i));
  };
  int bits = body_bits();
  put32(0x00, uint32_t(bits));
  put32(0x04, (uint32_t(lead) & 0xffffu) | ((uint32_t(trail) & 0xffffu) << 16));
  put32(0x08, (uint32_t(mb_count) & 0xffffu) | ((uint32_t(mby) & 0xffu) << 16) |
                  ((uint32_t(tag) & 3u) << 24));
  put32(0x0c, has_carrier ? uint32_t(qpd_pos()) : 0u);
  put32(0x10, (uint32_t(qp) & 63u) | ((uint32_t(end_qp) & 63u) << 8) |
                  (has_carrier ? 1u << 16 : 0u) | (first_of_slice ? 1u << 17 : 0u) |
                  (last_of_slice ? 1u << 18 : 0u));
  put32(0x14, uint32_t(seq) & 0xffffu);
  BitWriter body;
  for (const Segment& s : segs) body.append(s.bits);
  while (!body.aligned()) body.put_bits(1, 0);
  img.insert(img.end(), body.bytes().begin(), body.bytes().end());
  return img;
}

Frame source_fetch(const uint8_t* y, const uint8_t* cb, const uint8_t* cr, int y_stride,
                   int c_stride, bool nv12, int crop_x, int crop_y, int crop_w, int crop_h) {
  int wmb = (crop_w + 15) / 16;
  int hmb = (crop_h + 15) / 16;
  Frame f(16 * wmb, 16 * hmb);
  for (int j = 0; j < 16 * hmb; ++j) {
    int jj = j < crop_h - 1 ? j : crop_h - 1;
    for (int i = 0; i < 16 * wmb; ++i) {
      int ii = i < crop_w - 1 ? i : crop_w - 1;
      f.y.at(i, j) = y[size_t(crop_y + jj) * y_stride + crop_x + ii];
    }
  }
  for (int j = 0; j < 8 * hmb; ++j) {
    int jj = j < crop_h / 2 - 1 ? j : crop_h / 2 - 1;
    size_t row = size_t(crop_y / 2 + jj);
    for (int i = 0; i < 8 * wmb; ++i) {
      int ii = i < crop_w / 2 - 1 ? i : crop_w / 2 - 1;
      size_t col = size_t(crop_x / 2 + ii);
      if (nv12) {
        f.cb.at(i, j) = cb[row * c_stride + 2 * col];
        f.cr.at(i, j) = cb[row * c_stride + 2 * col + 1];
      } else {
        f.cb.at(i, j) = cb[row * c_stride + col];
        f.cr.at(i, j) = cr[row * c_stride + col];
      }
    }
  }
  return f;
}

size_t ring_place(std::vector<uint8_t>& ring, size_t start, const std::vector<uint8_t>& bytes) {
  size_t w = start;
  for (uint8_t b : bytes) {
    ring[w] = b;
    ++w;
    if (w == ring.size()) w = 0;
  }
  return w;
}

ChannelEncoder::ChannelEncoder(const EncConfig& cfg, const ChannelParams& ch)
    : cfg_(cfg), ch_(ch) {}

EncodedFrame ChannelEncoder::encode(const Frame& src, FrameParams p) {
  EncodedFrame out;
  const int wmb = src.width() / 16;
  const int hmb = src.height() / 16;
  if (wmb * 16 != src.width() || hmb * 16 != src.height() || wmb < 1 || hmb < 1) {
    throw std::invalid_argument("encode: source must have the coded size");
  }
  if (16 * wmb > cfg_.max_width || 16 * hmb > cfg_.max_height) {
    throw std::invalid_argument("encode: frame larger than the configuration's maximum");
  }
  if (p.crop_w <= 0) p.crop_w = src.width();
  if (p.crop_h <= 0) p.crop_h = src.height();
  const SliceType st = p.type == 0 ? SliceType::I : (p.type == 1 ? SliceType::P : SliceType::B);
  if (p.idr) {
    frame_num_ = 0;
    rc_.reset();
    p.sps_pps = true;
  }
  if (auto_frame_num_) p.frame_num = frame_num_;
  rc_.frame_start();
  out.type = p.type;
  out.wmb = wmb;
  out.hmb = hmb;

  const RefPicture* r0 = nullptr;
  const RefPicture* r1 = nullptr;
  if (st == SliceType::P) {
    r0 = last_.get();
    if (!r0) throw std::logic_error("encode: P frame without a reference");
  } else if (st == SliceType::B) {
    r0 = p.same_ref ? last_.get() : prev_.get();
    r1 = last_.get();
    if (!r0 || !r1) throw std::logic_error("encode: B frame without two references");
  }
  SubPlane sub0;
  SubPlane sub1;
  Frame rec(16 * wmb, 16 * hmb);

  FrameState fs;
  fs.cfg = &cfg_;
  fs.st = st;
  fs.wmb = wmb;
  fs.hmb = hmb;
  fs.cqpo = ch_.cqpo;
  fs.level_idc = ch_.level_idc;
  fs.fme_on = p.fme_on;
  fs.src = &src;
  fs.rec = &rec;
  if (r0) {
    if (r0->rec.width() != src.width() || r0->rec.height() != src.height()) {
      throw std::invalid_argument("encode: reference size differs");
    }
    sub0 = SubPlane(r0->rec.y);
    fs.ref[0] = &r0->rec;
    fs.ref6[0] = &sub0;
  }
  if (r1) {
    sub1 = SubPlane(r1->rec.y);
    fs.ref[1] = &r1->rec;
    fs.ref6[1] = &sub1;
    fs.col.resize(size_t(wmb) * hmb);
    for (size_t m = 0; m < fs.col.size(); ++m) {
      for (int q = 0; q < 4; ++q) {
        uint32_t w = r1->col[4 * m + size_t(q)];
        bool l0 = (w >> 28) & 1u;
        bool intra = (w >> 29) & 1u;
        if (l0 && !intra) {
          fs.col[m].ref_idx[q] = 0;
          fs.col[m].mv[q] = Mv(sext14(w), sext14(w >> 14));
        }
      }
    }
  }
  fs.mf_me = MotionField(wmb, hmb);
  fs.mf_cf = MotionField(wmb, hmb);
  fs.nz = NzMap(wmb, hmb);
  fs.i4mode.assign(size_t(16) * wmb * hmb, -1);
  fs.mb_slice.resize(size_t(wmb) * hmb);
  for (int y = 0; y < hmb; ++y) {
    for (int x = 0; x < wmb; ++x) {
      fs.mb_slice[size_t(y) * wmb + x] = slice_of_row(y, p.slice_h, cfg_.group_rows);
    }
  }
  for (int l = 0; l < 2; ++l) {
    fs.row_bt[l].assign(size_t(hmb), 0);
    out.d16[l].assign(size_t((hmb + cfg_.group_rows - 1) / cfg_.group_rows), 0);
  }

  out.rows.resize(size_t(hmb));
  std::vector<RowState> rstate(static_cast<size_t>(hmb));
  out.row_qp.assign(size_t(hmb), 0);
  for (int y = 0; y < hmb; ++y) {
    out.rows[size_t(y)].mby = y;
    out.rows[size_t(y)].first_of_slice = row_starts_slice(y, p.slice_h, cfg_.group_rows);
  }

  // Belt averaging: per list, the vertical MVs of the counted MBs of the previous group.
  struct AvgEntry {
    int index;
    bool counted[2];
    int mvy[2];
  };
  std::vector<AvgEntry> prev_group;
  std::vector<AvgEntry> cur_group;
  int cur_group_n = 0;

  const std::vector<MbOrder> order = coding_order(cfg_, wmb, hmb);
  out.mb_index.assign(size_t(wmb) * hmb, -1);
  const bool counted = !p.qp_ovr && (ch_.rc.mode == RC_CBR || ch_.rc.mode == RC_VBR);
  int group = -1;
  for (const MbOrder& m : order) {
    if (m.group != group) {
      group = m.group;
      prev_group.swap(cur_group);
      cur_group.clear();
      int prev_n = cur_group_n;
      cur_group_n = 0;
      if (st != SliceType::I) {
        const bool bf = st == SliceType::B;
        const EncConfig::Belt& bt = cfg_.belt(bf);
        for (int l = 0; l < (bf ? 2 : 1); ++l) {
          int d16 = 0;
          if (group > 0) {
            int64_t s = 0;
            int n = 0;
            for (const AvgEntry& e : prev_group) {
              if (e.index >= prev_n - cfg_.avg_excl) continue;
              if (!e.counted[l]) continue;
              s += e.mvy[l];
              ++n;
            }
            d16 = belt_d16(s, n);
          }
          out.d16[l][size_t(group)] = d16;
          int y_top = cfg_.group_rows * group;
          for (int r = 0; r < cfg_.group_rows && y_top + r < hmb; ++r) {
            int ys = cfg_.rows_in_turn ? 16 * (y_top + r) : 16 * y_top;
            fs.row_bt[l][size_t(y_top + r)] = belt_top(bt, ys, d16, hmb);
          }
        }
      }
    }
    RowStage& row = out.rows[size_t(m.mby)];
    RowState& rs = rstate[size_t(m.mby)];
    if (m.mbx == 0) {
      int qp = rc_.row_qp(ch_.rc, p.type, row.first_of_slice, p.qp_ovr, p.qp);
      row.qp = qp;
      out.row_qp[size_t(m.mby)] = qp;
    }
    bool carrier = !row.first_of_slice && !rs.carrier_found;
    MbDecision d = code_mb(fs, m.mbx, m.mby, m.pos, row.qp, carrier);
    if (d.carrier) {
      rs.carrier_found = true;
      row.has_carrier = true;
    }
    rc_.add_size(d.size_bits, p.type, ch_.rc, counted);
    stage_mb(row, rs, d, st);
    AvgEntry e;
    e.index = cur_group_n++;
    for (int l = 0; l < 2; ++l) {
      e.counted[l] = !kind_intra(d.kind) && d.ref[l][0] >= 0;
      e.mvy[l] = d.mv[l][0].y;
    }
    cur_group.push_back(e);
    out.mb_index[size_t(m.mby) * wmb + m.mbx] = int(out.mbs.size());
    out.mbs.push_back(std::move(d));
  }
  int end_qp = 26;
  for (int y = 0; y < hmb; ++y) {
    RowStage& row = out.rows[size_t(y)];
    RowState& rs = rstate[size_t(y)];
    row.trail = rs.coded_any ? rs.pending : 0;
    if (row.segs.empty()) row.segs.emplace_back();
    row.last_of_slice = y == hmb - 1 || out.rows[size_t(y + 1)].first_of_slice;
    if (row.first_of_slice || row.has_carrier) end_qp = row.qp;
    row.end_qp = end_qp;
  }
  for (int l = 0; l < 2; ++l) out.row_bt[l] = fs.row_bt[l];

  // Byte stream: parameter sets, then the slices with their joined rows.
  VectorSink sink;
  NalWriter nw(sink);
  bool first_slice = true;
  const int nal_ref = st == SliceType::B ? 0 : (p.idr ? 3 : 2);
  const int nut = p.idr ? NAL_IDR : NAL_SLICE;
  for (int y0 = 0; y0 < hmb;) {
    int y1 = y0 + 1;
    while (y1 < hmb && !out.rows[size_t(y1)].first_of_slice) ++y1;
    SliceRecord sr;
    sr.offset = sink.data.size();
    sr.first_mb = y0 * wmb;
    sr.num_mbs = (y1 - y0) * wmb;
    sr.qp = out.rows[size_t(y0)].qp;
    if (first_slice && p.sps_pps) {
      BitWriter sps;
      SpsParams spp = sps_for_size(p.crop_w, p.crop_h, ch_.level_idc);
      spp.max_num_ref_frames = ch_.max_num_ref_frames;
      write_sps(sps, spp);
      nw.write(3, NAL_SPS, sps);
      BitWriter pps;
      PpsParams pp;
      pp.chroma_qp_index_offset = ch_.cqpo;
      write_pps(pps, pp);
      nw.write(3, NAL_PPS, pps);
      sr.sps_pps = true;
    }
    first_slice = false;
    BitWriter bw;
    SliceHeader sh;
    sh.first_mb_in_slice = sr.first_mb;
    sh.type = st;
    sh.idr = p.idr;
    sh.nal_ref_idc = nal_ref;
    sh.frame_num = p.frame_num & 255;
    sh.idr_pic_id = p.idr_pic_id;
    sh.pic_order_cnt_lsb = p.poc & 255;
    sh.slice_qp = sr.qp;
    sh.disable_deblocking_filter_idc = p.dbf_idc;
    sh.slice_alpha_c0_offset_div2 = p.alpha;
    sh.slice_beta_offset_div2 = p.beta;
    write_slice_header(bw, sh);
    int s_pend = 0;
    int qpcur = sr.qp;
    for (int y = y0; y < y1; ++y) {
      const RowStage& row = out.rows[size_t(y)];
      if (row.all_skip) {
        s_pend += row.lead;
        continue;
      }
      if (st != SliceType::I) bw.put_ue(uint32_t(s_pend + row.lead));
      for (const RowStage::Segment& seg : row.segs) {
        bw.append(seg.bits);
        if (seg.action == RowStage::QPD) {
          bw.put_se(row.qp - qpcur);
          qpcur = row.qp;
        } else if (seg.action == RowStage::ALIGN) {
          bw.align_zero();
        }
      }
      s_pend = row.trail;
    }
    if (st != SliceType::I && s_pend > 0) bw.put_ue(uint32_t(s_pend));
    bw.trailing_bits();
    nw.write(nal_ref, nut, bw);
    sr.length = sink.data.size() - sr.offset;
    out.slices.push_back(sr);
    y0 = y1;
  }
  out.bytes = std::move(sink.data);

  // Deblocking of the whole frame (equal to the MB-by-MB process in raster order).
  std::vector<DbfMbInfo> dbi(size_t(wmb) * hmb);
  for (int a = 0; a < wmb * hmb; ++a) {
    const MbDecision& d = out.mbs[size_t(out.mb_index[size_t(a)])];
    DbfMbInfo& di = dbi[size_t(a)];
    di.intra = kind_intra(d.kind);
    di.pcm = d.kind == MbKind::IPCM;
    di.qp = d.qp;
    di.slice = fs.mb_slice[size_t(a)];
    di.nz = 0;
    for (int b = 0; b < 16; ++b) {
      if (d.nzc.luma[b] > 0) di.nz = uint16_t(di.nz | (1u << b));
      for (int l = 0; l < 2; ++l) {
        // Picture identity: list l names picture l, or picture 0 in both lists when L0 and
        // L1 are one picture (the standard compares pictures, not lists).
        di.ref_pic[l][b] = d.ref[l][b] >= 0 ? (p.same_ref ? 0 : l) : -1;
        di.mv[l][b] = d.mv[l][b];
      }
    }
  }
  int nslices = slice_of_row(hmb - 1, p.slice_h, cfg_.group_rows) + 1;
  std::vector<DbfSliceParams> sps(static_cast<size_t>(nslices));
  for (DbfSliceParams& s : sps) {
    s.disable_deblocking_filter_idc = p.dbf_idc;
    s.slice_alpha_c0_offset_div2 = p.alpha;
    s.slice_beta_offset_div2 = p.beta;
  }
  out.recon_unfiltered = rec;
  deblock_frame(rec, dbi, sps, ch_.cqpo);
  out.recon = rec;

  // Colocated motion data (I and P frames).
  if (st != SliceType::B) {
    out.col.assign(size_t(4) * wmb * hmb, 0);
    static const int corner[4] = {0, 3, 12, 15};
    for (int a = 0; a < wmb * hmb; ++a) {
      const MbDecision& d = out.mbs[size_t(out.mb_index[size_t(a)])];
      for (int q = 0; q < 4; ++q) {
        uint32_t w;
        if (kind_intra(d.kind)) {
          w = 0x20000000u;
        } else {
          const Mv& v = d.mv[0][corner[q]];
          w = (uint32_t(v.x) & 0x3fffu) | ((uint32_t(v.y) & 0x3fffu) << 14) |
              (d.ref[0][corner[q]] >= 0 ? (1u << 28) : 0u);
        }
        out.col[size_t(4 * a + q)] = w;
      }
    }
    auto ref = std::make_shared<RefPicture>();
    ref->rec = out.recon;
    ref->col = out.col;
    prev_ = last_;
    last_ = ref;
    frame_num_ = (frame_num_ + 1) & 255;
  }
  return out;
}

}  // namespace fvm
