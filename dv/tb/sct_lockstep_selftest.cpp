#include <cstdio>
#include <string>

#include "sct_kernel.h"
#include "sct_model.h"
#include "sct_tb.h"

using namespace sct;

// The checker is fed by a second model instance that runs alone, standing in for a core that
// follows the specification exactly; any failure is a fault of the checker or the model.
int main(int argc, char** argv) {
  if (argc < 2) {
    std::printf("usage: sct_lockstep_selftest KERNEL.elf\nTEST FAILED\n");
    return 1;
  }
  KernelImage image;
  std::string error;
  if (!load_kernel(argv[1], image, error)) {
    std::printf("ERROR: %s\nTEST FAILED\n", error.c_str());
    return 1;
  }
  Options options;
  Report report;
  History history;
  Memory reference_memory;
  Memory checked_memory;
  reference_memory.copy_from(image.memory);
  checked_memory.copy_from(image.memory);
  history.watch(image.racy, reference_memory);

  ModelConfig config;
  config.read_errors = image.read_errors;
  config.write_errors = image.write_errors;
  config.atomic_errors = image.atomic_errors;
  config.racy = image.racy;
  Model reference(reference_memory, config);
  config.lockstep = true;
  config.shared_at_start = true;
  Model checked(checked_memory, config);
  Checker checker(checked, report, options, history, 1, 32);

  uint64_t cycle = 0;
  for (const Phase& phase : image.phases) {
    for (const CfgRecord& action : phase.actions) {
      if (action.type == CFG_APB_WRITE && action.arg[0] == 0x004) {
        reference.config.yield_limit = action.arg[1] >> 16;
        checked.config.yield_limit = action.arg[1] >> 16;
      } else if (action.type == CFG_COPY) {
        for (uint32_t k = 0; k < action.arg[2]; k++) {
          reference_memory.write8(action.arg[1] + k, reference_memory.read8(action.arg[0] + k));
          checked_memory.write8(action.arg[1] + k, checked_memory.read8(action.arg[0] + k));
        }
      }
    }
    size_t first_warp = reference.warps.size();
    for (const Launch& l : phase.launches) {
      reference.launch(l);
      checked.launch(l);
    }
    // one slot per warp of the phase, in launch order
    for (size_t index = first_warp; index < reference.warps.size(); index++) {
      Warp& w = reference.warps[index];
      int slot = static_cast<int>(index - first_warp);
      if (slot >= 32) {
        std::printf("self-test supports at most 32 warps per phase\nTEST FAILED\n");
        return 1;
      }
      w.slot = slot;
      const Launch& l = reference.ctas[static_cast<size_t>(w.cta)].launch;
      checker.context(slot, l.cta, static_cast<uint32_t>(w.warp_in_cta), w.launch_mask, l.regs, l.threads);
      checker.init(cycle, slot, l.pc, w.launch_mask, l.regs);
    }

    bool progress = true;
    while (progress) {
      progress = false;
      for (size_t index = first_warp; index < reference.warps.size(); index++) {
        int warp = static_cast<int>(index);
        uint32_t pc;
        uint32_t mask;
        if (!reference.current_group(warp, pc, mask)) continue;
        progress = true;
        cycle++;
        uint32_t trap_mask;
        uint8_t trap = reference.issue_trap(warp, trap_mask);
        int slot = reference.warps[index].slot;
        if (trap != CAUSE_NONE) {
          checker.issue(cycle, 0, slot, pc, mask, false, 0, false, trap, reference.warps[index].fcsr, 0);
          reference.raise_issue_trap(warp);
          continue;
        }
        uint32_t fcsr = reference.warps[index].fcsr;
        ExecRecord rec = reference.step(warp);
        int rd = (rec.rd_fp ? 32 : 0) | rec.rd;
        checker.issue(cycle, 0, slot, pc, mask, false, rd, rec.writes_rd, 0, fcsr, 0);
        for (int lane = 0; lane < kWarpSize; lane++) {
          if (!((rec.atomic_mask >> lane) & 1)) continue;
          const AtomicRequest& r = rec.atomic[static_cast<size_t>(lane)];
          bool fault = ((rec.trap_mask >> lane) & 1) != 0;
          checker.atomic(cycle, AtomicEvent{r.id, r.op, r.addr, r.data, rec.value[static_cast<size_t>(lane)], fault});
        }
        if (rec.is_shared) checker.shared_start(cycle, 0, slot, pc, rec.shared_mask);
        uint32_t data[kWarpSize];
        for (int lane = 0; lane < kWarpSize; lane++) data[lane] = rec.value[static_cast<size_t>(lane)];
        checker.writeback(cycle, 0, 0, slot, rd, rec.writes_rd, rec.value_mask, false, true, rec.fflags, data);
      }
    }
    for (size_t c = 0; c < reference.ctas.size(); c++) {
      if (reference.ctas[c].rejected) continue;
      if (reference.ctas[c].trapped) {
        for (int warp : reference.ctas[c].warps) checker.abort(cycle, reference.warps[static_cast<size_t>(warp)].slot, true);
      }
      checker.cta_reported(cycle, static_cast<int>(c), reference.ctas[c].trapped);
    }
  }
  checker.finish(cycle);
  for (size_t c = 0; c < reference.ctas.size(); c++) {
    if (reference.ctas[c].trapped != checked.ctas[c].trapped)
      report.fail(cycle, "CTA " + std::to_string(c) + " traps in one model only");
  }
  std::printf("self-test: %llu warp instructions checked, %d failures\n",
              static_cast<unsigned long long>(checker.instructions), report.failures());
  std::printf(report.failures() == 0 ? "TEST PASSED\n" : "TEST FAILED\n");
  return report.failures() == 0 ? 0 : 1;
}
