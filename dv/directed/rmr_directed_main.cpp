#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <string>

#include "Vrmr_tb_top.h"
#include "rmr_tests.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace {

bool build_config(const std::string& name, rmr::Config& cfg) {
  cfg = rmr::Config{};
  if (name == "plain") return true;
  if (name == "default") {
    cfg.movelim = true;
    cfg.membyp = true;
    return true;
  }
  if (name == "movelim") {
    cfg.movelim = true;
    return true;
  }
  if (name == "membyp") {
    cfg.membyp = true;
    return true;
  }
  if (name == "formal") {
    cfg.width = 2;
    cfg.int_arch = 4;
    cfg.fp_arch = 4;
    cfg.int_phys = 12;
    cfg.fp_phys = 12;
    cfg.rob_rows = 2;
    cfg.snapshots = 2;
    cfg.share_entries = 4;
    cfg.counter_bits = 2;
    cfg.share_ports = 1;
    cfg.movelim = true;
    cfg.membyp = true;
    return true;
  }
  return false;
}

int finish(bool pass, const std::string& reason) {
  if (pass) {
    std::printf("RESULT PASS\n");
    return 0;
  }
  std::printf("RESULT FAIL %s\n", reason.c_str());
  return 1;
}

}  // namespace

int main(int argc, char** argv) {
  std::string test;
  std::string build = "plain";
  uint64_t seed = 1;
  bool list = false;
  bool verbose = false;
  for (int i = 1; i < argc; i++) {
    const std::string arg = argv[i];
    if (arg == "--test" && i + 1 < argc) {
      test = argv[++i];
    } else if (arg == "--build" && i + 1 < argc) {
      build = argv[++i];
    } else if (arg == "--seed" && i + 1 < argc) {
      seed = std::strtoull(argv[++i], nullptr, 0);
    } else if (arg == "--verbose") {
      verbose = true;
    } else if (arg == "--list") {
      list = true;
    } else if (arg.rfind("+", 0) != 0) {
      return finish(false, "unknown argument " + arg);
    }
  }

  std::vector<rmr::TestCase> tests;
  rmr::add_rename_tests(tests);
  rmr::add_recovery_tests(tests);
  rmr::add_review_tests(tests);
  rmr::add_review2_tests(tests);
  rmr::add_review3_tests(tests);
  rmr::add_review4_tests(tests);
  rmr::add_review5_tests(tests);
  rmr::add_resource_tests(tests);
  rmr::add_reset_tests(tests);
  rmr::add_share_tests(tests);
  rmr::add_bypass_tests(tests);
  rmr::add_decline_tests(tests);
  rmr::add_port_tests(tests);
  rmr::add_p0_bypass_tests(tests);
  if (list) {
    for (const rmr::TestCase& t : tests) std::printf("%s\n", t.name);
    return 0;
  }

  const rmr::TestCase* chosen = nullptr;
  for (const rmr::TestCase& t : tests) {
    if (test == t.name) chosen = &t;
  }
  if (!chosen) return finish(false, "no test named '" + test + "'");
  rmr::Config cfg;
  if (!build_config(build, cfg)) return finish(false, "no build named '" + build + "'");
  if (chosen->six_wide && cfg.width != 6) return finish(false, "test is scripted for six-wide builds only");

  auto context = std::make_unique<VerilatedContext>();
  context->randReset(2);
  context->randSeed(static_cast<int>(seed % 0x7fffffff) + 1);
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  auto top = std::make_unique<Vrmr_tb_top>(context.get(), "top");

  rmr::Bench bench(context.get(), top.get(), cfg, seed);
  bench.verbose = verbose;
  bench.reset(4);
  if (!bench.failed()) chosen->body(bench);
  bench.drain();
  bench.run(2);
  if (!bench.failed() && bench.tlm().failed()) bench.check(false, "model: " + bench.tlm().error());
  top->final();
#if VM_COVERAGE
  context->coveragep()->write();
#endif

  std::printf("test %s build %s seed %llu cycles %llu groups checked %llu\n", chosen->name, build.c_str(),
              static_cast<unsigned long long>(seed), static_cast<unsigned long long>(bench.now()),
              static_cast<unsigned long long>(bench.tlm().groups_checked()));
  if (!bench.failed() && bench.tlm().groups_checked() == 0) bench.check(false, "no dispatched group was checked");
  return finish(!bench.failed(), bench.failure());
}
