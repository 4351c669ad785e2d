#include <cstdio>
#include <cstring>
#include <fstream>
#include <sstream>
#include <string>

#include "../softfp.h"

using namespace pds::softfp;

int main(int argc, char** argv) {
  if (argc < 2) {
    std::fprintf(stderr, "usage: softfp_test VECTORS\n");
    return 2;
  }
  std::ifstream in(argv[1]);
  if (!in) {
    std::fprintf(stderr, "cannot open %s\n", argv[1]);
    return 2;
  }
  unsigned long passed = 0, failed = 0, unparsed = 0;
  std::string line;
  while (std::getline(in, line)) {
    if (line.empty()) continue;
    std::istringstream fields(line);
    std::string op;
    unsigned rm;
    uint32_t a, b, c, expected, expected_flags;
    if (!(fields >> op >> rm >> std::hex >> a >> b >> c >> expected >> expected_flags)) {
      ++unparsed;
      continue;
    }
    bool single = op.back() == 's';
    const Format& f = single ? kSingle : kHalf;
    std::string name = op.substr(0, op.size() - 2);
    Round mode = static_cast<Round>(rm);
    uint32_t flags = 0, result = 0;
    if (name == "fma") result = fma(f, a, b, c, false, false, mode, flags);
    else if (name == "fms") result = fma(f, a, b, c, false, true, mode, flags);
    else if (name == "fnma") result = fma(f, a, b, c, true, false, mode, flags);
    else if (name == "fnms") result = fma(f, a, b, c, true, true, mode, flags);
    else if (name == "add") result = add(f, a, b, mode, flags);
    else if (name == "sub") result = sub(f, a, b, mode, flags);
    else if (name == "mul") result = mul(f, a, b, mode, flags);
    else if (name == "eq") result = compare(f, a, b, eq, flags);
    else if (name == "lt") result = compare(f, a, b, lt, flags);
    else if (name == "le") result = compare(f, a, b, le, flags);
    else if (name == "toint") {
      int bits = single ? 32 : 16;
      result = static_cast<uint32_t>(to_int(f, a, bits, mode, flags));
      if (bits == 16) result &= 0xFFFF;
    } else if (name == "fromint") {
      int32_t v = single ? static_cast<int32_t>(a) : static_cast<int16_t>(a);
      result = from_int(f, v, mode, flags);
    } else if (name == "narrow") result = narrow(a, mode, flags);
    else if (name == "widen") result = widen(a, flags);
    else {
      ++unparsed;
      continue;
    }
    if (result == expected && flags == expected_flags) {
      ++passed;
    } else {
      if (failed < 20) {
        std::printf("FAIL %s rm %u a %x b %x c %x: expected %x flags %x, got %x flags %x\n", op.c_str(), rm, a,
                    b, c, expected, expected_flags, result, flags);
      }
      ++failed;
    }
  }
  if (unparsed) std::printf("%lu unparsed lines\n", unparsed);
  std::printf("softfp: %lu passed, %lu failed\n", passed, failed + unparsed);
  return (failed || unparsed || passed == 0) ? 1 : 0;
}
