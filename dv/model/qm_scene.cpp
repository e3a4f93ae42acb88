// =============================================================================
// qm_scene.cpp : text scene reader for directed cases
// =============================================================================
#include <cmath>
#include <fstream>
#include <sstream>

#include "qm_ref.h"

namespace qm {

namespace {

const char *const kCompareNames[8] = {"never", "less", "equal", "lequal",
                                      "greater", "notequal", "gequal", "always"};
const char *const kStencilOpNames[8] = {"keep", "zero", "replace", "incr_sat",
                                        "decr_sat", "invert", "incr_wrap", "decr_wrap"};
const char *const kFactorNames[15] = {"zero", "one", "src_color", "inv_src_color",
                                      "dst_color", "inv_dst_color", "src_alpha",
                                      "inv_src_alpha", "dst_alpha", "inv_dst_alpha",
                                      "const_color", "inv_const_color", "const_alpha",
                                      "inv_const_alpha", "src_alpha_sat"};
const char *const kOpNames[5] = {"add", "sub", "rev_sub", "min", "max"};
const char *const kCullNames[4] = {"none", "back", "front", "both"};

bool lookup(const std::string &word, const char *const *names, int count, uint64_t &out) {
  for (int i = 0; i < count; i++)
    if (word == names[i]) {
      out = (uint64_t)i;
      return true;
    }
  try {
    size_t used = 0;
    out = std::stoull(word, &used, 0);
    return used == word.size();
  } catch (...) {
    return false;
  }
}

std::vector<std::string> split(const std::string &text, char by) {
  std::vector<std::string> parts;
  std::stringstream stream(text);
  std::string part;
  while (std::getline(stream, part, by)) parts.push_back(part);
  return parts;
}

// A coordinate is 1/256 pixel, or pixels with a trailing p (12.5p)
bool parse_coord(const std::string &word, int32_t &out) {
  try {
    if (!word.empty() && word.back() == 'p') {
      double pixels = std::stod(word.substr(0, word.size() - 1));
      double fixed = pixels * 256.0;
      if (fixed != std::floor(fixed)) return false;
      out = (int32_t)fixed;
      return true;
    }
    size_t used = 0;
    out = (int32_t)std::stol(word, &used, 0);
    return used == word.size();
  } catch (...) {
    return false;
  }
}

bool parse_face(const std::string &text, StencilFace &face) {
  auto parts = split(text, ',');
  if (parts.size() != 7) return false;
  uint64_t v[7];
  if (!lookup(parts[0], kCompareNames, 8, v[0])) return false;
  for (int i = 1; i < 4; i++)
    if (!lookup(parts[i], nullptr, 0, v[i])) return false;
  for (int i = 4; i < 7; i++)
    if (!lookup(parts[i], kStencilOpNames, 8, v[i])) return false;
  face.func  = (uint8_t)v[0];
  face.ref   = (uint8_t)v[1];
  face.rmask = (uint8_t)v[2];
  face.wmask = (uint8_t)v[3];
  face.fail  = (uint8_t)v[4];
  face.zfail = (uint8_t)v[5];
  face.zpass = (uint8_t)v[6];
  return true;
}

bool parse_state(std::istringstream &in, StateEntry &st, std::string &error) {
  std::string item;
  while (in >> item) {
    size_t eq = item.find('=');
    if (eq == std::string::npos) {
      error = "expected key=value: " + item;
      return false;
    }
    std::string key = item.substr(0, eq), value = item.substr(eq + 1);
    auto parts = split(value, ',');
    uint64_t n = 0;
    bool ok = true;
    if (key == "cull") {
      ok = lookup(value, kCullNames, 4, n);
      st.cull = (uint8_t)n;
    } else if (key == "front_cw") {
      ok = lookup(value, nullptr, 0, n);
      st.front_cw = n;
    } else if (key == "scissor") {
      ok = parts.size() == 4;
      uint64_t s[4] = {0, 0, 0, 0};
      for (size_t i = 0; ok && i < 4; i++) ok = lookup(parts[i], nullptr, 0, s[i]);
      st.scissor_en = true;
      st.sx0 = (uint16_t)s[0];
      st.sy0 = (uint16_t)s[1];
      st.sx1 = (uint16_t)s[2];
      st.sy1 = (uint16_t)s[3];
    } else if (key == "ztest") {
      ok = lookup(value, kCompareNames, 8, n);
      st.ztest = true;
      st.zfunc = (uint8_t)n;
    } else if (key == "zwrite") {
      ok = lookup(value, nullptr, 0, n);
      st.zwrite = n;
    } else if (key == "sfront" || key == "sback" || key == "stencil") {
      st.sten = true;
      if (key != "sback") ok = parse_face(value, st.sfront);
      if (ok && key != "sfront") ok = parse_face(value, st.sback);
    } else if (key == "discard") {
      ok = lookup(value, nullptr, 0, n);
      st.discard = n;
    } else if (key == "zout") {
      ok = lookup(value, nullptr, 0, n);
      st.zout = n;
    } else if (key == "blend") {
      ok = parts.size() == 6;
      uint64_t b[6] = {0, 0, 0, 0, 0, 0};
      for (int i = 0; ok && i < 6; i++)
        ok = (i == 2 || i == 5) ? lookup(parts[i], kOpNames, 5, b[i]) : lookup(parts[i], kFactorNames, 15, b[i]);
      st.blend_en = true;
      st.srcc = (uint8_t)b[0];
      st.dstc = (uint8_t)b[1];
      st.opc  = (uint8_t)b[2];
      st.srca = (uint8_t)b[3];
      st.dsta = (uint8_t)b[4];
      st.opa  = (uint8_t)b[5];
    } else if (key == "wmask") {
      ok = lookup(value, nullptr, 0, n);
      st.wmask = (uint8_t)n;
    } else if (key == "const") {
      ok = parts.size() == 4;
      for (int i = 0; ok && i < 4; i++) {
        ok = lookup(parts[i], nullptr, 0, n);
        st.constant[i] = (uint16_t)n;
      }
    } else {
      ok = false;
    }
    if (!ok) {
      error = "bad state item: " + item;
      return false;
    }
  }
  return true;
}

bool parse_range(const std::string &value, float &lo, float &hi) {
  auto parts = split(value, ',');
  if (parts.size() != 2) return false;
  lo = std::stof(parts[0]);
  hi = std::stof(parts[1]);
  return true;
}

}  // namespace

// -----------------------------------------------------------------------------
// Scene reader
// -----------------------------------------------------------------------------
bool load_scene(const std::string &path, Job &job, std::string &error) {
  std::ifstream file(path);
  if (!file) {
    error = "cannot open " + path;
    return false;
  }
  std::string line;
  int number = 0;
  while (std::getline(file, line)) {
    number++;
    size_t hash = line.find('#');
    if (hash != std::string::npos) line.resize(hash);
    std::istringstream in(line);
    std::string word;
    if (!(in >> word)) continue;
    std::string where = path + ":" + std::to_string(number) + ": ";
    bool ok = true;

    if (word == "target") {
      std::string format;
      in >> job.desc.width >> job.desc.height >> format;
      job.desc.format = format == "rgba16f" ? kFormatRgba16f : kFormatRgba8;
      ok = !in.fail() && (format == "rgba8" || format == "rgba16f");
    } else if (word == "flags") {
      job.desc.flags = 0;
      std::string flag;
      while (in >> flag) {
        if (flag == "color_load") job.desc.flags |= kFlagColorLoad;
        else if (flag == "zs_load") job.desc.flags |= kFlagZsLoad;
        else if (flag == "store_color") job.desc.flags |= kFlagStoreColor;
        else if (flag == "store_samp") job.desc.flags |= kFlagStoreSamp;
        else if (flag == "store_zs") job.desc.flags |= kFlagStoreZs;
        else ok = false;
      }
    } else if (word == "insts") {
      unsigned n = 0;
      in >> n;
      job.desc.insts = (uint8_t)n;
      ok = n == 1 || n == 2 || n == 4;
    } else if (word == "window") {
      in >> job.desc.window;
    } else if (word == "clear") {
      std::string color, depth, stencil;
      in >> color >> depth >> stencil;
      try {
        job.desc.clear = std::stoull(color, nullptr, 0);
        job.desc.zclear = (uint32_t)std::stoul(depth, nullptr, 0) & 0xffffff;
        job.desc.sclear = (uint8_t)std::stoul(stencil, nullptr, 0);
      } catch (...) {
        ok = false;
      }
    } else if (word == "shader") {
      std::string item;
      while (ok && in >> item) {
        size_t eq = item.find('=');
        std::string key = item.substr(0, eq), value = eq == std::string::npos ? "" : item.substr(eq + 1);
        if (key == "seed") job.shader.seed = std::stoull(value, nullptr, 0);
        else if (key == "color") ok = parse_range(value, job.shader.color_min, job.shader.color_max);
        else if (key == "alpha") ok = parse_range(value, job.shader.alpha_min, job.shader.alpha_max);
        else if (key == "special") job.shader.special_rate = std::stod(value);
        else if (key == "discard") job.shader.discard_rate = std::stod(value);
        else if (key == "bad_discard") job.shader.bad_discard_rate = std::stod(value);
        else if (key == "depth") {
          auto parts = split(value, ',');
          ok = parts.size() == 2;
          if (ok) {
            job.shader.depth_min = (uint32_t)std::stoul(parts[0], nullptr, 0);
            job.shader.depth_max = (uint32_t)std::stoul(parts[1], nullptr, 0);
          }
        } else ok = false;
      }
    } else if (word == "state") {
      unsigned index = 0;
      in >> index;
      if (in.fail() || index > 255) {
        ok = false;
      } else {
        if (job.states.size() <= index) job.states.resize(index + 1);
        job.states[index] = StateEntry();
        ok = parse_state(in, job.states[index], error);
        job.desc.st_count = (uint16_t)job.states.size();
      }
    } else if (word == "tri") {
      unsigned inst = 0, state = 0;
      InputBeat beat;
      in >> inst >> beat.seq >> state;
      beat.state = (uint8_t)state;
      for (int k = 0; ok && k < 3; k++) {
        std::string x, y, z;
        in >> x >> y >> z;
        uint64_t depth = 0;
        ok = parse_coord(x, beat.v[k].x) && parse_coord(y, beat.v[k].y) && lookup(z, nullptr, 0, depth);
        beat.v[k].z = (uint32_t)depth & 0xffffff;
      }
      ok = ok && !in.fail() && inst < kMaxInstances;
      if (ok) job.stream[inst].push_back(beat);
    } else if (word == "marker") {
      unsigned inst = 0;
      InputBeat beat;
      beat.marker = true;
      in >> inst >> beat.seq;
      ok = !in.fail() && inst < kMaxInstances;
      if (ok) job.stream[inst].push_back(beat);
    } else if (word == "last") {
      unsigned inst = 0;
      in >> inst;
      ok = !in.fail() && inst < kMaxInstances;
      if (ok) {
        if (job.stream[inst].empty()) {
          InputBeat beat;
          beat.marker = true;
          job.stream[inst].push_back(beat);
        }
        job.stream[inst].back().last = true;
      }
    } else if (word == "cut") {
      uint32_t seq = 0;
      in >> seq;
      ok = !in.fail();
      job.cuts.push_back(seq);
    } else {
      ok = false;
    }

    if (!ok) {
      if (error.empty()) error = "cannot read: " + line;
      error = where + error;
      return false;
    }
  }
  return true;
}

}  // namespace qm
