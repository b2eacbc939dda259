// Entry point of the board testbench

#include <cstdio>
#include <string>

#include "board.h"

namespace board {

std::map<std::string, BoardTest>& board_tests() {
  static std::map<std::string, BoardTest> tests;
  return tests;
}

}  // namespace board

int main(int argc, char** argv) {
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  tb::Options options = tb::parse_options(argc, argv);
  auto found = board::board_tests().find(options.test);
  if (found == board::board_tests().end()) {
    std::printf("ERROR: no board test named '%s'\n", options.test.c_str());
    return 1;
  }
  std::printf("%s seed %llu, six chips at CORE %d\n", options.test.c_str(),
              static_cast<unsigned long long>(options.seed), board::kCore);
  return found->second(options, argc, argv);
}
