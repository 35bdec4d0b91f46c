#include <cstdio>
#include <memory>

#include "env.h"
#include "harness.h"
#include "tests.h"

int main(int argc, char** argv) {
  setvbuf(stdout, nullptr, _IOLBF, 0);
  const tb::Options options = tb::Options::parse(argc, argv);
  const auto& registry = tb::test_registry();
  if (!registry.count(options.test)) {
    printf("usage: Vmk_emb +test=NAME [+seed=N] [+latency=zero|short|fast|long|perf] [+ready=P] [+valid=P]\n");
    printf("tests:");
    for (const auto& [name, function] : registry) printf(" %s", name.c_str());
    printf("\n");
    return 2;
  }

  std::unique_ptr<tb::Harness> harness;
  try {
    harness = std::make_unique<tb::Harness>(options, argc, argv);
    tb::Env env(*harness);
    printf("test %s seed %llu\n", options.test.c_str(), static_cast<unsigned long long>(options.seed));
    registry.at(options.test)(env);
    printf("%s: %llu cycles\n", options.test.c_str(), static_cast<unsigned long long>(harness->cycle));
  } catch (const tb::TestFailure& failure) {
    printf("FAIL %s seed %llu cycle %llu: %s\n", options.test.c_str(), static_cast<unsigned long long>(options.seed),
           static_cast<unsigned long long>(harness ? harness->cycle : 0), failure.message.c_str());
    fflush(stdout);
    return 1;
  }
  printf("PASS\n");
  return 0;
}
