#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "bench.h"

using namespace kb;

static std::string plusarg(int argc, char** argv, const char* name, const char* fallback) {
  std::string key = std::string("+") + name + "=";
  for (int i = 1; i < argc; i++)
    if (std::strncmp(argv[i], key.c_str(), key.size()) == 0) return argv[i] + key.size();
  return fallback;
}

int main(int argc, char** argv) {
  Options opt;
  opt.test = plusarg(argc, argv, "test", "");
  opt.seed = std::strtoull(plusarg(argc, argv, "seed", "1").c_str(), nullptr, 0);
  opt.pclk_ps = std::strtoull(plusarg(argc, argv, "pclk_ps", "9973").c_str(), nullptr, 0);
  opt.case_file = plusarg(argc, argv, "case", "");
  opt.trials = std::atoi(plusarg(argc, argv, "trials", "1").c_str());
  opt.symbols = std::strtoll(plusarg(argc, argv, "symbols", "0").c_str(), nullptr, 0);
  opt.trace = std::strtoll(plusarg(argc, argv, "trace", "0").c_str(), nullptr, 0);

  const std::map<std::string, std::function<int(int, char**, const Options&)>>& tests = test_table();
  auto it = tests.find(opt.test);
  if (it == tests.end()) {
    std::printf("FAIL %s: no such test\n", opt.test.c_str());
    return 2;
  }
  try {
    // plusargs named by the case file go to the simulator as if given on the command line
    std::vector<char*> args(argv, argv + argc);
    std::vector<std::string> extra;
    if (!opt.case_file.empty()) extra = load_case(opt.case_file, KB_SYMS, opt.seed).plusargs;
    for (std::string& e : extra) args.push_back(&e[0]);
    args.push_back(nullptr);
    return it->second(int(args.size()) - 1, args.data(), opt);
  } catch (const Watchdog&) {
    std::printf("FAIL %s: watchdog\n", opt.test.c_str());
    return 1;
  } catch (const std::exception& e) {
    std::printf("FAIL %s: %s\n", opt.test.c_str(), e.what());
    return 1;
  }
}
