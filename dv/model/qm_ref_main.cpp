// =============================================================================
// qm_ref_main.cpp : run the reference model on a scene file
// =============================================================================
#include <cstdio>
#include <cstring>
#include <string>

#include "qm_ref.h"

static void write_ppm(const qm::RefModel &model, const char *path) {
  const qm::JobDesc &d = model.job().desc;
  FILE *file = std::fopen(path, "wb");
  if (!file) return;
  std::fprintf(file, "P6\n%d %d\n255\n", d.width, d.height);
  for (int y = 0; y < d.height; y++)
    for (int x = 0; x < d.width; x++) {
      uint64_t pixel = model.resolved(x, y);
      for (int c = 0; c < 3; c++) {
        uint8_t value = d.format == qm::kFormatRgba8 ? (uint8_t)(pixel >> (8 * c))
                                                      : qm::f16_to_unorm8((uint16_t)(pixel >> (16 * c)));
        std::fputc(value, file);
      }
    }
  std::fclose(file);
}

int main(int argc, char **argv) {
  if (argc < 2) {
    std::fprintf(stderr, "usage: qm_ref SCENE [--lists] [--ppm FILE]\n");
    return 2;
  }
  qm::Job job;
  std::string error;
  if (!qm::load_scene(argv[1], job, error)) {
    std::fprintf(stderr, "%s\n", error.c_str());
    return 1;
  }
  bool lists = false;
  const char *ppm = nullptr;
  for (int i = 2; i < argc; i++) {
    if (!std::strcmp(argv[i], "--lists")) lists = true;
    if (!std::strcmp(argv[i], "--ppm") && i + 1 < argc) ppm = argv[++i];
  }

  qm::RefModel model(job);
  model.run();
  std::printf("accepted %zu, bad discard quads %u\n", model.accepted().size(), model.bad_discard_quads());
  for (int i = 0; i < job.desc.insts; i++) {
    const qm::ErrorCounts &e = model.errors(i);
    std::printf("binner %d: %u sequence drops, %u state drops\n", i, e.seq_drops, e.state_drops);
    for (int epoch = 0; epoch < model.epochs(); epoch++) {
      const qm::BinnerEpoch &be = model.binned(i, epoch);
      std::printf("  epoch %d: %zu primitive blocks, %zu lists\n", epoch, be.blocks.size(), be.lists.size());
      if (!lists) continue;
      for (const auto &list : be.lists) {
        std::printf("    tile (%u, %u):", list.first & 255, list.first >> 8);
        for (const qm::ListEntry &entry : list.second) std::printf(" %u/%u.%u", entry.seq, entry.ref >> 3, entry.ref & 7);
        std::printf("\n");
      }
    }
  }
  if (ppm) write_ppm(model, ppm);
  return 0;
}
