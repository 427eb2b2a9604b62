#include <cstdlib>
#include <cstring>
#include <exception>
#include <string>

#include "bench.h"
#include "tests.h"
#include "verilated.h"

namespace bss {

std::map<std::string, TestFunction>& test_registry() {
  static std::map<std::string, TestFunction> registry;
  return registry;
}

}  // namespace bss

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::string name;
  uint64_t seed = 1;
  int port = 0;
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], "+test=", 6) == 0) name = argv[i] + 6;
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = std::strtoull(argv[i] + 6, nullptr, 0);
    if (std::strncmp(argv[i], "+port=", 6) == 0) port = std::atoi(argv[i] + 6);
    if (std::strcmp(argv[i], "+verbose") == 0) bss::report().verbose = true;
  }

  auto& registry = bss::test_registry();
  auto found = registry.find(name);
  if (found == registry.end()) {
    std::printf("FAIL: no test named '%s'; tests:", name.c_str());
    for (auto& [test, function] : registry) std::printf(" %s", test.c_str());
    std::printf("\n");
    return 2;
  }

  if (port < 0 || port >= bss::kPorts) {
    std::printf("FAIL: no upstream port %d\n", port);
    return 2;
  }

  std::printf("test %s seed %llu port %d\n", name.c_str(), (unsigned long long)seed, port);
  int status = 1;
  {
    bss::Bench bench(seed, port);
    try {
      found->second(bench);
    } catch (const bss::Abort& abort) {
      bss::report().info("stopped: %s", abort.what());
    } catch (const std::exception& exception) {
      bss::report().error("test stopped by an exception: %s", exception.what());
    }
    status = bench.finish();
  }
  std::printf("%s %s seed %llu port %d, %d errors\n", status ? "FAIL" : "PASS", name.c_str(),
              (unsigned long long)seed, port, bss::report().errors);
  return status;
}
