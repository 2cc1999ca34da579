// ============================================================================
// jx_cover_dump.cpp : coverage file writer called from jx_cover_dump
// ============================================================================

#include <cstdlib>
#include <string>

#include "verilated.h"
#include "verilated_cov.h"

// JX_COVER_FILE names the data file. A final call writes a numbered file and
// clears the points, because a testbench may build several models in turn on
// one context and the next model registers its points again.
extern "C" void jx_cover_write(int final_call) {
  static int models = 0;
  VerilatedContext* ctx = Verilated::threadContextp();
  const char* env = std::getenv("JX_COVER_FILE");
  std::string base = env ? env : "coverage";
  if (final_call) {
    ctx->coveragep()->write(base + "_" + std::to_string(models++) + ".dat");
    ctx->coveragep()->clear();
  } else {
    ctx->coveragep()->write(base + "_run.dat");
  }
}
