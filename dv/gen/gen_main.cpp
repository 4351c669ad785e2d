#include <cstdio>
#include <cstdlib>
#include <string>

#include "pds_gen.h"

int main(int argc, char** argv) {
  if (argc < 3) {
    std::fprintf(stderr, "usage: pds_gen SEED OUTPUT_PREFIX [BUNDLES]\n");
    return 2;
  }
  pds::gen::Options options;
  if (argc > 3) options.bundles = static_cast<unsigned>(std::strtoul(argv[3], nullptr, 0));
  pds::gen::Image image = pds::gen::generate(std::strtoull(argv[1], nullptr, 0), options);
  if (!pds::gen::write_image(image, argv[2])) {
    std::fprintf(stderr, "cannot write %s\n", argv[2]);
    return 1;
  }
  std::printf("seed %s: %zu words, %u bundles\n", argv[1], image.words.size(), image.bundles);
  return 0;
}
