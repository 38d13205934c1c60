#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "sct_mem.h"
#include "sct_model.h"

namespace sct {

// Record types of the .sct_cfg section (eight words each), written by the sct.inc macros.
enum CfgType : uint32_t {
  CFG_LAUNCH = 1,
  CFG_PHASE = 2,
  CFG_RDERR = 3,
  CFG_WRERR = 4,
  CFG_ATOMERR = 5,
  CFG_RACY = 6,
  CFG_EXPECT_WORD = 7,
  CFG_COPY = 8,
  CFG_APB_WRITE = 9,
  CFG_POKE_ON_AR = 10,
  CFG_PERF_FMA = 11,
  CFG_PERF_COPY = 12,
  CFG_EXPECT_DONE = 13,
  CFG_SPIKE = 14,
  CFG_FILL = 15,
  CFG_PERF_ALU = 16,
  CFG_EXPECT_REPLAY = 17,
  CFG_EXPECT_APB = 18,
  CFG_PERF_SMEM = 19,
  CFG_PERF_MMA = 20,
  CFG_EXPECT_YIELDS = 21,
  CFG_SLOW_READ = 22,
};

struct CfgRecord {
  uint32_t type;
  uint32_t arg[7];
};

struct Phase {
  std::vector<Launch> launches;
  std::vector<CfgRecord> actions;  // COPY and APB_WRITE, done before the phase's first launch
};

struct KernelImage {
  Memory memory;
  std::vector<CfgRecord> records;
  std::vector<Phase> phases;
  std::vector<AddrRange> read_errors;
  std::vector<AddrRange> write_errors;
  std::vector<AddrRange> atomic_errors;
  std::vector<AddrRange> racy;
  std::vector<CfgRecord> expect_words;
  std::vector<CfgRecord> expect_done;
  std::vector<CfgRecord> pokes;
  std::vector<CfgRecord> perf;
  std::vector<CfgRecord> expect_replays;
  std::vector<CfgRecord> expect_apb;
  std::vector<CfgRecord> expect_yields;
  std::vector<CfgRecord> slow_reads;
  bool spike_eligible = false;
  uint32_t entry = 0;
};

bool load_kernel(const std::string& path, KernelImage& image, std::string& error);

// Deterministic fill pattern of a FILL record.
uint32_t fill_word(uint32_t seed, uint32_t index);

}  // namespace sct
