// =============================================================================
// qm_blend_cli.cpp : model blend and resolve on stdin operand lines
// =============================================================================
#include <cstdio>
#include <cstring>

#include "qm_ref.h"

// Input lines, hexadecimal fields:
//   blend opc srcc dstc opa srca dsta src dst const
//   resolve s0 s1 s2 s3
// Each line prints one 64-bit RGBA16F result.
int main() {
  char line[512];
  while (std::fgets(line, sizeof line, stdin)) {
    char word[16] = {0};
    if (std::sscanf(line, "%15s", word) != 1) continue;

    if (!std::strcmp(word, "blend")) {
      unsigned opc, srcc, dstc, opa, srca, dsta;
      unsigned long long src, dst, cst;
      if (std::sscanf(line, "%*s %x %x %x %x %x %x %llx %llx %llx", &opc, &srcc, &dstc, &opa, &srca,
                      &dsta, &src, &dst, &cst) != 9) {
        std::fprintf(stderr, "bad line: %s", line);
        return 1;
      }
      qm::StateEntry st;
      st.blend_en = true;
      st.opc = (uint8_t)opc;
      st.srcc = (uint8_t)srcc;
      st.dstc = (uint8_t)dstc;
      st.opa = (uint8_t)opa;
      st.srca = (uint8_t)srca;
      st.dsta = (uint8_t)dsta;
      for (int c = 0; c < 4; c++) st.constant[c] = (uint16_t)(cst >> (16 * c));
      std::printf("%016llx\n", (unsigned long long)qm::blend_rgba16f(st, src, dst));
    } else if (!std::strcmp(word, "resolve")) {
      unsigned long long s[4];
      if (std::sscanf(line, "%*s %llx %llx %llx %llx", &s[0], &s[1], &s[2], &s[3]) != 4) {
        std::fprintf(stderr, "bad line: %s", line);
        return 1;
      }
      uint64_t samples[4] = {s[0], s[1], s[2], s[3]};
      std::printf("%016llx\n", (unsigned long long)qm::resolve_rgba16f(samples));
    } else {
      std::fprintf(stderr, "bad line: %s", line);
      return 1;
    }
  }
  return 0;
}
