#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "sct_kernel.h"
#include "sct_model.h"

using namespace sct;

namespace {

BuildConfig build_of(const std::string& name) {
  BuildConfig build;
  if (name == "large") {
    build.partitions = 2;
    build.warp_slots = 32;
    build.granules_per_partition = 64;
    build.smem_bytes = 65536;
  }
  return build;
}

void dump(const Model& model, const Memory& initial, FILE* out) {
  for (const Cta& cta : model.ctas) {
    if (cta.rejected) continue;
    for (int index : cta.warps) {
      const Warp& w = model.warps[index];
      for (int lane = 0; lane < kWarpSize; lane++) {
        if (!((w.launch_mask >> lane) & 1)) continue;
        std::fprintf(out, "thread %u %d", cta.launch.cta, 32 * w.warp_in_cta + lane);
        for (uint32_t r = 1; r < cta.launch.regs / 2; r++) std::fprintf(out, " x%u=%08x", r, w.x[r][lane]);
        for (uint32_t r = 0; r < cta.launch.regs / 2; r++) std::fprintf(out, " f%u=%08x", r, w.f[r][lane]);
        std::fprintf(out, "\n");
      }
      std::fprintf(out, "warp %u %d fcsr=%02x\n", cta.launch.cta, w.warp_in_cta, w.fcsr);
    }
  }
  for (const auto& [page, data] : model.mem.pages()) {
    for (uint32_t off = 0; off < Memory::kPageBytes; off += 4) {
      uint32_t addr = page * Memory::kPageBytes + off;
      uint32_t value = model.mem.read32(addr);
      if (value != initial.read32(addr)) std::fprintf(out, "mem %08x %08x\n", addr, value);
    }
  }
}

}  // namespace

int main(int argc, char** argv) {
  std::string elf;
  std::string dump_path;
  std::string build_name = "small";
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg == "--dump" && i + 1 < argc) dump_path = argv[++i];
    else if (arg == "--build" && i + 1 < argc) build_name = argv[++i];
    else elf = arg;
  }
  if (elf.empty()) {
    std::fprintf(stderr, "usage: sct_model_run KERNEL.elf [--dump FILE] [--build small|large]\n");
    return 2;
  }

  KernelImage image;
  std::string error;
  if (!load_kernel(elf, image, error)) {
    std::printf("ERROR: %s\nTEST FAILED\n", error.c_str());
    return 1;
  }
  Memory memory;
  memory.copy_from(image.memory);
  ModelConfig config;
  config.build = build_of(build_name);
  config.read_errors = image.read_errors;
  config.write_errors = image.write_errors;
  config.atomic_errors = image.atomic_errors;
  Model model(memory, config);

  int failures = 0;
  for (const Phase& phase : image.phases) {
    for (const CfgRecord& action : phase.actions) {
      if (action.type == CFG_COPY) {
        for (uint32_t k = 0; k < action.arg[2]; k++) memory.write8(action.arg[1] + k, memory.read8(action.arg[0] + k));
      } else if (action.type == CFG_APB_WRITE && action.arg[0] == 0x004) {
        model.config.yield_limit = action.arg[1] >> 16;
      }
    }
    for (const Launch& l : phase.launches) model.launch(l);
    if (!model.run_standalone(200000000ull, error)) {
      std::printf("ERROR: %s\n", error.c_str());
      failures++;
      break;
    }
  }
  for (const std::string& warning : model.warnings) std::printf("WARNING: %s\n", warning.c_str());

  // EXPECTATIONS WRITTEN IN THE KERNEL
  for (const CfgRecord& r : image.expect_words) {
    uint32_t value = memory.read32(r.arg[0]);
    if (value != r.arg[1]) {
      std::printf("ERROR: word %08x is %08x, kernel expects %08x\n", r.arg[0], value, r.arg[1]);
      failures++;
    }
  }
  for (const CfgRecord& r : image.expect_done) {
    bool seen = false;
    for (const Cta& cta : model.ctas) {
      if (cta.launch.cta != r.arg[0]) continue;
      seen = true;
      uint32_t status = cta.rejected ? DONE_REJECT : (cta.trapped ? DONE_TRAP : DONE_OK);
      uint32_t cause = cta.rejected ? cta.reject_cause : (cta.trapped ? cta.traps.front().cause : 0);
      if (status != r.arg[1] || cause != r.arg[2]) {
        std::printf("ERROR: CTA %u ends with status %u cause %u, kernel expects %u/%u\n", r.arg[0], status,
                    cause, r.arg[1], r.arg[2]);
        failures++;
      }
    }
    if (!seen) {
      std::printf("ERROR: CTA %u was never launched\n", r.arg[0]);
      failures++;
    }
  }
  for (const Cta& cta : model.ctas) {
    if (cta.trapped) {
      const TrapInfo& t = cta.traps.front();
      std::printf("CTA %u trapped: warp %d mask %08x pc %08x cause %u\n", cta.launch.cta, t.warp_in_cta, t.mask,
                  t.pc, t.cause);
    }
  }

  if (!dump_path.empty()) {
    FILE* out = std::fopen(dump_path.c_str(), "w");
    if (out == nullptr) {
      std::printf("ERROR: cannot write %s\n", dump_path.c_str());
      return 1;
    }
    dump(model, image.memory, out);
    std::fclose(out);
  }
  uint64_t retired = 0;
  for (const Warp& w : model.warps) retired += w.retired;
  std::printf("model: %zu CTAs, %zu warps, %llu warp instructions\n", model.ctas.size(), model.warps.size(),
              static_cast<unsigned long long>(retired));
  std::printf(failures == 0 ? "TEST PASSED\n" : "TEST FAILED\n");
  return failures == 0 ? 0 : 1;
}
