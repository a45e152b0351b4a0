#include <iostream>
#include <memory>

#include "rmr_harness.h"
#include "rmr_options.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

int main(int argc, char** argv) {
  rmr::Options options;
  std::string error;
  if (!options.parse(argc, argv, &error)) {
    std::cout << "RESULT FAIL " << error << std::endl;
    return 1;
  }

  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);

  rmr::Harness harness(options, context.get());
  const int status = harness.run();
#if VM_COVERAGE
  context->coveragep()->write();
#endif
  return status;
}
