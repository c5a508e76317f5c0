// Fulmar-VENC reference model: standalone encoder.
//
//   fvm_enc -i src.yuv -o out.264 --width W --height H [options]
//
// Reads raw 4:2:0 frames (I420, or NV12 with --fmt nv12) of W x H pixels, codes the crop
// rectangle (default the whole picture) with the transaction-level model of one channel and
// writes the Annex B stream and the reconstruction (deblocked, cropped, yuv420p, display
// order). The GOP is an IDR frame then P frames (--gop sets the IDR period), with
// --bframes N non-reference B frames between references; --bsame N codes the N frames after
// each IDR frame as B frames that name the IDR frame in both lists (L0 and L1 one picture).
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <string>
#include <vector>

#include "fvm_enc.h"

namespace {

void usage() {
  std::fprintf(stderr,
               "usage: fvm_enc -i SRC.yuv -o OUT.264 --width W --height H [options]\n"
               "  --fmt i420|nv12         source layout (default i420)\n"
               "  --crop X,Y,W,H          coded picture inside the source (default all)\n"
               "  --frames N              frames to code (default all in the file)\n"
               "  --gop N                 IDR period in frames (0: first frame only)\n"
               "  --bframes N             B frames between reference frames (default 0)\n"
               "  --bsame N               B frames after each IDR frame, L0 = L1 = the IDR\n"
               "                          frame (default 0)\n"
               "  --qp Q                  fixed QP of every frame type (default 28)\n"
               "  --qp-i/--qp-p/--qp-b Q  fixed or nominal QP per frame type\n"
               "  --rc fixed|cbr|vbr      rate-control mode (default fixed)\n"
               "  --bitrate B --fps F --buffer BITS --qp-min Q --qp-max Q --dqp-row D\n"
               "  --slice row|group|frame slice height (default frame)\n"
               "  --idc 0|1|2             disable_deblocking_filter_idc (default 0)\n"
               "  --alpha A --beta B      slice_alpha_c0_offset_div2, slice_beta_offset_div2\n"
               "  --cqpo C                chroma_qp_index_offset\n"
               "  --level L               level_idc (default 40)\n"
               "  --max-ref N             SPS max_num_ref_frames (default 2, the stream\n"
               "                          syntax)\n"
               "  --config multicam|sensor\n"
               "  --fme 0|1               fractional-search enable (default 1)\n"
               "  --recon REC.yuv         reconstruction output\n"
               "  --stats                 per-frame summary on stdout\n"
               "  --dump 1                per-MB decisions on stdout\n");
}

bool parse_int(const char* s, int* v) {
  char* e = nullptr;
  long x = std::strtol(s, &e, 0);
  if (!e || *e) return false;
  *v = int(x);
  return true;
}

}  // namespace

int main(int argc, char** argv) {
  std::map<std::string, std::string> opt;
  bool stats = false;
  for (int i = 1; i < argc; ++i) {
    std::string a = argv[i];
    if (a == "--stats") {
      stats = true;
      continue;
    }
    if (a == "-h" || a == "--help") {
      usage();
      return 0;
    }
    if (i + 1 >= argc) {
      std::fprintf(stderr, "fvm_enc: option %s needs a value\n", a.c_str());
      usage();
      return 2;
    }
    opt[a] = argv[++i];
  }
  auto get = [&](const char* k, int def) {
    auto it = opt.find(k);
    if (it == opt.end()) return def;
    int v;
    if (!parse_int(it->second.c_str(), &v)) {
      std::fprintf(stderr, "fvm_enc: bad value for %s\n", k);
      std::exit(2);
    }
    return v;
  };
  auto gets = [&](const char* k, const char* def) {
    auto it = opt.find(k);
    return it == opt.end() ? std::string(def) : it->second;
  };
  std::string in_path = gets("-i", "");
  std::string out_path = gets("-o", "");
  int width = get("--width", 0);
  int height = get("--height", 0);
  if (in_path.empty() || out_path.empty() || width <= 0 || height <= 0) {
    usage();
    return 2;
  }
  bool nv12 = gets("--fmt", "i420") == "nv12";
  int cx = 0, cy = 0, cw = width, ch = height;
  if (opt.count("--crop")) {
    if (std::sscanf(opt["--crop"].c_str(), "%d,%d,%d,%d", &cx, &cy, &cw, &ch) != 4) {
      std::fprintf(stderr, "fvm_enc: --crop X,Y,W,H\n");
      return 2;
    }
  }
  if (cw <= 0 || ch <= 0 || (cw & 1) || (ch & 1) || (cx & 1) || (cy & 1) || cx + cw > width ||
      cy + ch > height) {
    std::fprintf(stderr, "fvm_enc: crop rectangle outside the source or odd\n");
    return 2;
  }
  std::string cfgname = gets("--config", "multicam");
  fvm::EncConfig cfg;
  if (cfgname == "multicam") {
    cfg = fvm::EncConfig::multicam();
  } else if (cfgname == "sensor") {
    cfg = fvm::EncConfig::sensor_node();
  } else {
    std::fprintf(stderr, "fvm_enc: --config multicam|sensor\n");
    return 2;
  }

  FILE* fi = std::fopen(in_path.c_str(), "rb");
  if (!fi) {
    std::fprintf(stderr, "fvm_enc: cannot open %s\n", in_path.c_str());
    return 1;
  }
  size_t fsize = size_t(width) * height * 3 / 2;
  std::vector<std::vector<uint8_t>> raw;
  int max_frames = get("--frames", 1 << 30);
  while (int(raw.size()) < max_frames) {
    std::vector<uint8_t> b(fsize);
    if (std::fread(b.data(), 1, fsize, fi) != fsize) break;
    raw.push_back(std::move(b));
  }
  std::fclose(fi);
  if (raw.empty()) {
    std::fprintf(stderr, "fvm_enc: no complete frame in %s\n", in_path.c_str());
    return 1;
  }
  int nframes = int(raw.size());

  fvm::ChannelParams chp;
  chp.level_idc = get("--level", 40);
  chp.cqpo = get("--cqpo", 0);
  chp.max_num_ref_frames = get("--max-ref", 2);
  int qp = get("--qp", 28);
  int qpi = get("--qp-i", qp), qpp = get("--qp-p", qp), qpb = get("--qp-b", qp);
  std::string rcm = gets("--rc", "fixed");
  int gop = get("--gop", 0);
  int nb = get("--bframes", 0);
  int mbs = ((cw + 15) / 16) * ((ch + 15) / 16);
  if (rcm == "fixed") {
    chp.rc.mode = fvm::RC_FIXED;
    chp.rc.qp[0] = qpi;
    chp.rc.qp[1] = qpp;
    chp.rc.qp[2] = qpb;
  } else if (rcm == "cbr" || rcm == "vbr") {
    int br = get("--bitrate", 500000);
    int fps = get("--fps", 30);
    int buf = get("--buffer", br / fps * 2);
    int period = gop > 0 ? gop : nframes;
    int n_b = nb > 0 ? (period - 1) * nb / (nb + 1) : 0;
    int n_p = period - 1 - n_b;
    chp.rc = fvm::rc_settings_for_rate(rcm == "cbr" ? fvm::RC_CBR : fvm::RC_VBR, br, fps, mbs, 1,
                                       n_p, n_b, buf, qpi, qpp, qpb, get("--qp-min", 10),
                                       get("--qp-max", 51), get("--dqp-row", 2));
  } else {
    std::fprintf(stderr, "fvm_enc: --rc fixed|cbr|vbr\n");
    return 2;
  }
  std::string slh = gets("--slice", "frame");
  int slice_h = slh == "row" ? 0 : (slh == "group" ? 1 : 2);

  // Coding order with B frames: each reference, then the B frames before it.
  struct Job {
    int display;
    int type;
    bool same_ref;
  };
  int nsame = get("--bsame", 0);
  std::vector<Job> jobs;
  {
    int d = 0;
    while (d < nframes) {
      bool idr = d == 0 || (gop > 0 && d % gop == 0);
      if (idr) {
        jobs.push_back({d, 0, false});
        ++d;
        for (int k = 0; k < nsame && d < nframes && !(gop > 0 && d % gop == 0); ++k, ++d) {
          jobs.push_back({d, 2, true});
        }
        continue;
      }
      int next_idr = gop > 0 ? ((d + gop - 1) / gop) * gop : nframes;
      int ref = d + nb;
      if (ref >= nframes || ref >= next_idr) {
        // Tail: code the remaining frames as P.
        jobs.push_back({d, 1, false});
        ++d;
        continue;
      }
      jobs.push_back({ref, 1, false});
      for (int b = d; b < ref; ++b) jobs.push_back({b, 2, false});
      d = ref + 1;
    }
  }

  fvm::ChannelEncoder enc(cfg, chp);
  FILE* fo = std::fopen(out_path.c_str(), "wb");
  if (!fo) {
    std::fprintf(stderr, "fvm_enc: cannot write %s\n", out_path.c_str());
    return 1;
  }
  std::vector<std::vector<uint8_t>> recon(static_cast<size_t>(nframes));
  int idr_id = 0;
  int frames_since_idr_poc = 0;
  for (const Job& j : jobs) {
    const std::vector<uint8_t>& b = raw[size_t(j.display)];
    const uint8_t* py = b.data();
    const uint8_t* pu = py + size_t(width) * height;
    const uint8_t* pv = pu + size_t(width / 2) * (height / 2);
    fvm::Frame src = nv12 ? fvm::source_fetch(py, pu, nullptr, width, width, true, cx, cy, cw, ch)
                          : fvm::source_fetch(py, pu, pv, width, width / 2, false, cx, cy, cw, ch);
    fvm::FrameParams fp;
    fp.type = j.type;
    fp.idr = j.type == 0;
    if (fp.idr) frames_since_idr_poc = j.display;
    fp.crop_w = cw;
    fp.crop_h = ch;
    fp.slice_h = slice_h;
    fp.dbf_idc = get("--idc", 0);
    fp.alpha = get("--alpha", 0);
    fp.beta = get("--beta", 0);
    fp.poc = 2 * (j.display - frames_since_idr_poc);
    fp.idr_pic_id = idr_id & 0xffff;
    if (fp.idr) ++idr_id;
    fp.fme_on = get("--fme", 1) != 0;
    fp.same_ref = j.same_ref;
    fvm::EncodedFrame ef;
    try {
      ef = enc.encode(src, fp);
    } catch (const std::exception& e) {
      std::fprintf(stderr, "fvm_enc: frame %d: %s\n", j.display, e.what());
      std::fclose(fo);
      return 1;
    }
    std::fwrite(ef.bytes.data(), 1, ef.bytes.size(), fo);
    std::vector<uint8_t>& r = recon[size_t(j.display)];
    r.reserve(size_t(cw) * ch * 3 / 2);
    for (int y = 0; y < ch; ++y) {
      for (int x = 0; x < cw; ++x) r.push_back(ef.recon.y.at(x, y));
    }
    for (int y = 0; y < ch / 2; ++y) {
      for (int x = 0; x < cw / 2; ++x) r.push_back(ef.recon.cb.at(x, y));
    }
    for (int y = 0; y < ch / 2; ++y) {
      for (int x = 0; x < cw / 2; ++x) r.push_back(ef.recon.cr.at(x, y));
    }
    if (opt.count("--dump")) {
      for (const fvm::MbDecision& d : ef.mbs) {
        std::printf("f%d mb %d,%d pos %d qp %d kind %d dec %d cbp %d bits %d", j.display, d.mbx,
                    d.mby, d.pos, d.qp, int(d.kind), int(d.decided), d.syn.cbp, d.size_bits);
        for (int l = 0; l < 2; ++l) {
          std::printf(" L%d", l);
          for (int b : {0, 3, 12, 15}) {
            std::printf(" %d:(%d,%d)", d.ref[l][b], d.mv[l][b].x, d.mv[l][b].y);
          }
        }
        std::printf("\n");
      }
    }
    if (stats) {
      int kinds[14] = {};
      for (const fvm::MbDecision& d : ef.mbs) ++kinds[int(d.kind)];
      std::printf("frame %d type %c bytes %zu slices %zu qp0 %d  I4 %d I16 %d PCM %d skip %d "
                  "inter %d\n",
                  j.display, "IPB"[j.type], ef.bytes.size(), ef.slices.size(), ef.row_qp[0],
                  kinds[int(fvm::MbKind::I4x4)], kinds[int(fvm::MbKind::I16x16)],
                  kinds[int(fvm::MbKind::IPCM)],
                  kinds[int(fvm::MbKind::PSkip)] + kinds[int(fvm::MbKind::BSkip)],
                  int(ef.mbs.size()) - kinds[0] - kinds[1] - kinds[2] -
                      kinds[int(fvm::MbKind::PSkip)] - kinds[int(fvm::MbKind::BSkip)]);
      std::printf("  row QP:");
      for (int q : ef.row_qp) std::printf(" %d", q);
      std::printf("\n  belt d16 L0:");
      for (int v : ef.d16[0]) std::printf(" %d", v);
      std::printf("  L1:");
      for (int v : ef.d16[1]) std::printf(" %d", v);
      std::printf("\n");
    }
  }
  std::fclose(fo);
  if (opt.count("--recon")) {
    FILE* fr = std::fopen(opt["--recon"].c_str(), "wb");
    if (!fr) {
      std::fprintf(stderr, "fvm_enc: cannot write %s\n", opt["--recon"].c_str());
      return 1;
    }
    for (const auto& r : recon) std::fwrite(r.data(), 1, r.size(), fr);
    std::fclose(fr);
  }
  return 0;
}
