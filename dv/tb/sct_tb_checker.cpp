#include <algorithm>
#include <cstdio>

#include "sct_tb.h"

namespace sct {

namespace {

// UNIT CODES OF THE TRAP PROBE
constexpr int kUnitSched = 0;
constexpr int kUnitAlu = 1;
constexpr int kUnitLsu = 2;
constexpr int kUnitMma = 3;

// WRITEBACK PORTS
constexpr int kPortAlu = 0;
constexpr int kPortLsu = 3;

uint32_t pending_key(int slot, bool fp, int rd) {
  return (static_cast<uint32_t>(slot) << 6) | (fp ? 32u : 0u) | static_cast<uint32_t>(rd);
}

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof(text), "%08x", value);
  return text;
}

}  // namespace

Checker::Checker(Model& model, Report& report, const Options& options, History& history, int partitions,
                 int warps_per_partition)
    : model_(model),
      report_(report),
      options_(options),
      history_(history),
      partitions_(partitions),
      warps_per_partition_(warps_per_partition),
      slots_(static_cast<size_t>(partitions * warps_per_partition)) {}

int Checker::warp_slot(int part, int lwarp) const { return lwarp * partitions_ + part; }

uint32_t Checker::done_lanes(int warp) const {
  const ConvState& conv = model_.warps[static_cast<size_t>(warp)].conv;
  return conv.mask_of(ThreadState::EXITED) | conv.mask_of(ThreadState::UNLAUNCHED);
}

// SLOT BINDING
int Checker::bind(uint64_t cycle, int slot) {
  SlotState& s = slots_[static_cast<size_t>(slot)];
  if (s.warp >= 0) return s.warp;
  if (!s.ctx_seen || !s.init_seen) {
    report_.fail(cycle, "issue on warp slot " + std::to_string(slot) + " before its launch was seen");
    return -1;
  }
  warp_bound_.resize(model_.warps.size(), false);
  int found = -1;
  for (size_t c = 0; c < model_.ctas.size() && found < 0; c++) {
    const Cta& cta = model_.ctas[c];
    if (cta.rejected || cta.launch.cta != s.ctx_cta || s.ctx_warp >= cta.warps.size()) continue;
    int warp = cta.warps[s.ctx_warp];
    if (!warp_bound_[static_cast<size_t>(warp)]) found = warp;
  }
  if (found < 0) {
    report_.fail(cycle, "warp slot " + std::to_string(slot) + " holds CTA " + std::to_string(s.ctx_cta) +
                            " warp " + std::to_string(s.ctx_warp) + ", which no launch left unplaced");
    return -1;
  }
  Warp& w = model_.warps[static_cast<size_t>(found)];
  const Launch& l = model_.ctas[static_cast<size_t>(w.cta)].launch;
  if (s.init_mask != w.launch_mask || s.ctx_mask != w.launch_mask)
    report_.fail(cycle, "warp slot " + std::to_string(slot) + " launch mask " + hex(s.init_mask) + ", expected " +
                            hex(w.launch_mask));
  if (s.init_pc != l.pc || s.init_regs != l.regs || s.ctx_regs != l.regs || s.ctx_threads != l.threads)
    report_.fail(cycle, "warp slot " + std::to_string(slot) + " launched with the wrong PC, registers or size");
  warp_bound_[static_cast<size_t>(found)] = true;
  w.slot = slot;
  s.warp = found;
  return found;
}

void Checker::init(uint64_t cycle, int slot, uint32_t pc, uint32_t mask, uint32_t regs) {
  events++;
  if (options_.trace)
    std::printf("%8llu init  slot %d pc %s mask %s\n", static_cast<unsigned long long>(cycle), slot, hex(pc).c_str(),
                hex(mask).c_str());
  SlotState& s = slots_[static_cast<size_t>(slot)];
  if (s.warp >= 0) {
    const Warp& old = model_.warps[static_cast<size_t>(s.warp)];
    bool idle = s.no_result_inflight == 0;
    for (const auto& [key, pending] : pending_)
      if (static_cast<int>(key >> 6) == slot) idle = false;
    if (!(old.finished || old.stopped) || (!idle && !s.aborted))
      report_.fail(cycle, "warp slot " + std::to_string(slot) + " launched again while its warp is still running");
  }
  for (auto it = pending_.begin(); it != pending_.end();) {
    if (static_cast<int>(it->first >> 6) == slot) it = pending_.erase(it);
    else ++it;
  }
  s.warp = -1;
  s.init_seen = true;
  s.init_pc = pc;
  s.init_mask = mask;
  s.init_regs = regs;
  s.aborted = false;
  s.after_trap = false;
  s.precise = false;
  s.precise_pc = 0;
  s.no_result_inflight = 0;
  s.no_result.clear();
  s.no_result_unknown = 0;
  s.retiring.clear();
  s.memory_recent.clear();
  s.replay_run.clear();
  s.shared.clear();
}

void Checker::context(int slot, uint32_t cta, uint32_t warp_in_cta, uint32_t launch_mask, uint32_t regs,
                      uint32_t threads) {
  SlotState& s = slots_[static_cast<size_t>(slot)];
  s.ctx_seen = true;
  s.ctx_cta = cta;
  s.ctx_warp = warp_in_cta;
  s.ctx_mask = launch_mask;
  s.ctx_regs = regs;
  s.ctx_threads = threads;
}

void Checker::abort(uint64_t cycle, int slot, bool value) {
  events++;
  SlotState& s = slots_[static_cast<size_t>(slot)];
  if (!value) return;
  if (options_.trace) std::printf("%8llu abort slot %d\n", static_cast<unsigned long long>(cycle), slot);
  s.aborted = true;
  s.abort_cycle = cycle;
  if (s.warp >= 0) {
    const Warp& w = model_.warps[static_cast<size_t>(s.warp)];
    cta_abort_.emplace(w.cta, cycle);
    if (!model_.ctas[static_cast<size_t>(w.cta)].trapped)
      report_.fail(cycle, "warp slot " + std::to_string(slot) + " aborted, but the model sees no trap in its CTA");
    model_.abort_cta(w.cta);
  }
}

// ISSUE
void Checker::issue(uint64_t cycle, int part, int lwarp, uint32_t pc, uint32_t mask, bool replay, int rd,
                    bool rd_we, int trap, uint32_t fcsr, int pipe) {
  events++;
  issued[part]++;
  if (pipe >= 0 && pipe < 5) pipe_issues[part][pipe]++;
  int slot = warp_slot(part, lwarp);
  SlotState& s = slots_[static_cast<size_t>(slot)];
  std::string where = "slot " + std::to_string(slot) + " pc " + hex(pc) + " mask " + hex(mask);
  if (s.aborted && cycle > s.abort_cycle + 1) report_.fail(cycle, "issue after abort: " + where);
  if (options_.trace)
    std::printf("%8llu issue %s%s\n", static_cast<unsigned long long>(cycle), where.c_str(), replay ? " replay" : "");

  // A replay is of an older memory instruction, so only a new issue can be past the trap.
  if (s.precise && !replay)
    report_.fail(cycle, "issue after the precise trap at pc " + hex(s.precise_pc) + ": " + where);

  if (replay) {
    replays[pc]++;
    uint64_t& run = s.replay_run[pc];
    run++;
    replay_run[pc] = std::max(replay_run[pc], run);
    bool known = false;
    for (const auto& [recent_pc, recent_mask] : s.memory_recent)
      known = known || (recent_pc == pc && (mask & ~recent_mask) == 0);
    if (!known && !s.after_trap) report_.fail(cycle, "replay of a memory instruction that is not in flight: " + where);
    return;
  }

  int warp = bind(cycle, slot);
  if (warp < 0) return;
  Warp& w = model_.warps[static_cast<size_t>(warp)];

  // A slot launched after its CTA aborted may have no abort of its own, so the CTA's first abort
  // bounds its issue as well.
  auto cta_abort = cta_abort_.find(w.cta);
  if (!s.aborted && cta_abort != cta_abort_.end() && cycle > cta_abort->second + 1)
    report_.fail(cycle, "issue after the abort of its CTA at cycle " + std::to_string(cta_abort->second) + ": " +
                            where);

  // An issue in the cycle of the abort or the next was decided before it, so the model follows
  // it for that one instruction and its stores may or may not reach memory.
  struct Resume {
    Warp& warp;
    bool on;
    ~Resume() {
      if (on) warp.stopped = true;
    }
  } resume{w, w.stopped && w.aborted && s.aborted && cycle <= s.abort_cycle + 1};
  if (resume.on) w.stopped = false;
  if (w.stopped) {
    // Instructions after a misaligned jump or an abort are not followed. Their writebacks are
    // ignored, and final memory and the atomic port show any store or atomic.
    if (!model_.ctas[static_cast<size_t>(w.cta)].trapped)
      report_.fail(cycle, "issue on a warp that the model has stopped: " + where);
    s.after_trap = true;
    return;
  }
  if (on_issue) on_issue(slot, pc);

  uint32_t model_pc = 0;
  uint32_t model_mask = 0;
  bool has = model_.current_group(warp, model_pc, model_mask);
  if (!has || model_pc != pc || model_mask != mask) {
    if (!model_.take_alternative(warp, pc, mask)) {
      uint32_t trap_mask = 0;
      uint8_t model_trap = has ? model_.issue_trap(warp, trap_mask) : static_cast<uint8_t>(CAUSE_NONE);
      if (model_trap != CAUSE_NONE) {
        report_.fail(cycle, "issue after the precise trap at pc " + hex(model_pc) + " (cause " +
                                std::to_string(model_trap) + "): " + where);
        model_.raise_issue_trap(warp);
        return;
      }
      std::string expected = has ? ("pc " + hex(model_pc) + " mask " + hex(model_mask)) : "no group to run";
      report_.fail(cycle, "issue mismatch on " + where + ", model expects " + expected + " (CTA " +
                              std::to_string(model_.ctas[static_cast<size_t>(w.cta)].launch.cta) + " warp " +
                              std::to_string(w.warp_in_cta) + ", instruction " +
                              disassemble(decode(model_.mem.read32(pc))) + ")");
      w.stopped = true;
      return;
    }
  }

  uint32_t trap_mask = 0;
  uint8_t model_trap = model_.issue_trap(warp, trap_mask);
  if (trap != CAUSE_NONE || model_trap != CAUSE_NONE) {
    if (trap != model_trap)
      report_.fail(cycle, "issue-time trap cause " + std::to_string(trap) + ", model expects " +
                              std::to_string(model_trap) + ": " + where);
    model_.raise_issue_trap(warp);
    Retirement& seen = retirement(w.cta, static_cast<int>(model_.ctas[static_cast<size_t>(w.cta)].traps.size()) - 1);
    seen.earliest = seen.latest = cycle;
    s.precise = true;
    s.precise_pc = pc;
    return;
  }
  if (((fcsr >> 5) & 7) != ((w.fcsr >> 5) & 7u))
    report_.fail(cycle, "issue carries frm " + std::to_string((fcsr >> 5) & 7) + ", model has " +
                            std::to_string((w.fcsr >> 5) & 7) + ": " + where);

  size_t warnings_before = model_.warnings.size();
  ExecRecord rec = model_.step(warp);
  instructions++;
  if (runs_on_alu(rec.insn.op)) model_alu[part]++;
  for (size_t i = warnings_before; i < model_.warnings.size(); i++)
    report_.fail(cycle, model_.warnings[i] + ": " + where + " " + disassemble(rec.insn));

  if (rec.writes_rd && (!rd_we || rd != ((rec.rd_fp ? 32 : 0) | rec.rd)))
    report_.fail(cycle, "issued micro-op names destination " + std::to_string(rd) + ", model expects " +
                            std::to_string((rec.rd_fp ? 32 : 0) | rec.rd) + ": " + where);
  int trap_index = rec.trap_mask != 0 ? static_cast<int>(model_.ctas[static_cast<size_t>(w.cta)].traps.size()) - 1 : -1;
  if (rec.is_memory) {
    s.replay_run[pc] = 0;
    s.memory_recent.push_back({pc, mask});
    if (s.memory_recent.size() > 4) s.memory_recent.pop_front();
  }

  uint64_t serial = ++serial_;
  if (rec.is_shared && rec.shared_mask != 0) {
    if (model_.config.shared_at_start) s.shared.push_back(SharedAccess{rec, serial, rec.shared_mask});
    if (rec.insn.op == Op::AMOS || (rec.insn.op == Op::STS && rec.insn.size < 4)) {
      shared_rmw++;
    } else {
      // Lanes on one word share a round, and words of one bank take one round each.
      std::array<std::vector<uint32_t>, 32> words;
      for (int lane = 0; lane < kWarpSize; lane++) {
        if (!((rec.shared_mask >> lane) & 1)) continue;
        uint32_t word = rec.addr[static_cast<size_t>(lane)] / 4;
        std::vector<uint32_t>& bank = words[word % 32];
        if (std::find(bank.begin(), bank.end(), word) == bank.end()) bank.push_back(word);
      }
      size_t rounds = 0;
      for (const std::vector<uint32_t>& bank : words) rounds = std::max(rounds, bank.size());
      shared_issued++;
      shared_rounds += rounds;
    }
  }
  if (rec.atomic_mask != 0) {
    AtomicInstr& instr = atomic_instr_[serial];
    instr.expected = rec.atomic_mask;
    for (int lane = 0; lane < kWarpSize; lane++)
      if ((rec.atomic_mask >> lane) & 1) atomic_expect_[rec.atomic[lane].id].push_back(AtomicLane{serial, lane, rec.atomic[lane]});
  }
  // A matrix instruction of a partial warp retires with rd_we clear, as one without a result.
  bool result = rec.writes_rd && !(rec.insn.op == Op::MMA && rec.value_mask == 0);
  if (result) {
    uint32_t key = pending_key(slot, rec.rd_fp, rec.rd);
    if (pending_.count(key) != 0)
      report_.fail(cycle, "two instructions in flight write the same register: " + where);
    Pending& p = pending_[key];
    p.rec = rec;
    p.covered = 0;
    p.serial = serial;
    p.cycle = cycle;
    p.trap = trap_index;
  } else {
    s.no_result_inflight++;
    NoResult entry;
    entry.trap = trap_index;
    entry.issued = cycle;
    entry.port = rec.is_memory ? kPortLsu : runs_on_alu(rec.insn.op) ? kPortAlu : -1;
    if (rec.is_global_store) {
      for (int lane = 0; lane < kWarpSize; lane++) {
        uint32_t addr = rec.addr[static_cast<size_t>(lane)];
        if (!((rec.mask >> lane) & 1) || addr % rec.insn.size != 0) continue;
        uint32_t line = addr & ~127u;
        if (std::find(entry.lines.begin(), entry.lines.end(), line) == entry.lines.end()) entry.lines.push_back(line);
      }
    }
    s.no_result.push_back(entry);
  }
}

// SHARED MEMORY ORDER
// Accesses of different warps to one word are performed in the order shared memory takes them,
// which the specification leaves free. A warp's own accesses must be taken in issue order, each
// lane once.
void Checker::shared_start(uint64_t cycle, int part, int lwarp, uint32_t pc, uint32_t lanes) {
  events++;
  int slot = warp_slot(part, lwarp);
  SlotState& s = slots_[static_cast<size_t>(slot)];
  std::string where = "slot " + std::to_string(slot) + " pc " + hex(pc) + " lanes " + hex(lanes);
  if (options_.trace) std::printf("%8llu smem  %s\n", static_cast<unsigned long long>(cycle), where.c_str());
  if (!model_.config.shared_at_start || lanes == 0) return;
  if (s.shared.empty()) {
    if (!s.aborted && !s.after_trap)
      report_.fail(cycle, "shared memory took an access that is not in flight: " + where);
    return;
  }
  SharedAccess& access = s.shared.front();
  if (access.rec.pc != pc) {
    if (s.aborted || s.after_trap) return;
    report_.fail(cycle, "shared memory took " + where + " ahead of the older shared access at pc " +
                            hex(access.rec.pc) + " of its warp");
    return;
  }
  if ((lanes & ~access.left) != 0) {
    report_.fail(cycle, "shared memory took lanes " + hex(lanes & ~access.left) +
                            " that are performed already or never reach it: " + where);
    lanes &= access.left;
  }
  shared_started++;
  uint32_t undefined = model_.perform_shared(access.rec, lanes);
  access.left &= ~lanes;
  if (access.rec.writes_rd) {
    auto it = pending_.find(pending_key(slot, access.rec.rd_fp, access.rec.rd));
    if (it != pending_.end() && it->second.serial == access.serial) {
      Pending& p = it->second;
      for (int lane = 0; lane < kWarpSize; lane++)
        if ((lanes >> lane) & 1) p.rec.value[static_cast<size_t>(lane)] = access.rec.value[static_cast<size_t>(lane)];
      p.shared_done |= lanes;
      p.shared_undefined |= undefined;
    } else if (!s.aborted) {
      report_.fail(cycle, "shared memory took an access whose result has already retired: " + where);
    }
  }
  if (access.left == 0) s.shared.pop_front();
}

Checker::Retirement& Checker::retirement(int cta, int trap) { return retired_traps_[{cta, trap}]; }

// A global store cannot retire before every line it writes has had a write response since its
// issue, and memory and integer instructions retire on the LSU and ALU ports. When one in-flight
// instruction alone can have retired, and no earlier retirement is left unnamed, the retirement
// is its own. Otherwise each possible one may have retired now, and all
// have retired once the unnamed retirements match them in number.
void Checker::retire_no_result(uint64_t cycle, SlotState& s, int port) {
  if (s.warp < 0) return;
  int cta = model_.warps[static_cast<size_t>(s.warp)].cta;
  std::vector<NoResult*> possible;
  size_t open = 0;
  for (NoResult& entry : s.no_result) {
    if (entry.retired) continue;
    open++;
    // A store dropped by the abort retires without the bursts of its dropped lanes. A trapping
    // instruction cannot retire before its trap report while its CTA runs.
    bool unreported = entry.trap >= 0 && !s.aborted && retirement(cta, entry.trap).reported == kNever;
    bool other_port = entry.port >= 0 && entry.port != port;
    if ((entry.lines.empty() || s.aborted) && !unreported && !other_port) possible.push_back(&entry);
  }
  if (s.no_result_unknown == 0 && possible.size() == 1) {
    NoResult& entry = *possible.front();
    entry.retired = true;
    open--;
    if (entry.trap >= 0) {
      Retirement& r = retirement(cta, entry.trap);
      r.earliest = r.latest = cycle;
      retired_now_.push_back({cta, entry.trap});
    }
  } else {
    s.no_result_unknown++;
    for (NoResult* entry : possible) {
      if (entry->trap < 0) continue;
      Retirement& r = retirement(cta, entry->trap);
      if (r.earliest == kNever) r.earliest = cycle;
    }
  }
  if (open > s.no_result_unknown) return;
  for (NoResult& entry : s.no_result) {
    if (entry.retired || entry.trap < 0) continue;
    Retirement& r = retirement(cta, entry.trap);
    if (r.earliest == kNever) r.earliest = cycle;
    if (r.latest == kNever) {
      r.latest = cycle;
      retired_now_.push_back({cta, entry.trap});
    }
  }
  s.no_result.clear();
  s.no_result_unknown = 0;
}

void Checker::write_response(uint32_t line, uint64_t address_cycle) {
  for (SlotState& s : slots_) {
    for (NoResult& entry : s.no_result) {
      if (entry.retired || entry.issued >= address_cycle) continue;
      auto it = std::find(entry.lines.begin(), entry.lines.end(), line);
      if (it != entry.lines.end()) entry.lines.erase(it);
    }
  }
}

// WRITEBACK
void Checker::settle(uint64_t cycle, Pending& p, int slot, int lane, uint32_t value) {
  const ExecRecord& rec = p.rec;
  int warp = rec.warp;
  std::string where = "slot " + std::to_string(slot) + " pc " + hex(rec.pc) + " lane " + std::to_string(lane) +
                      " " + disassemble(rec.insn);
  uint32_t expected = rec.value[static_cast<size_t>(lane)];
  bool deferred = (rec.defer_mask >> lane) & 1;
  if (!deferred) {
    if (value != expected)
      report_.fail(cycle, "result " + hex(value) + ", model expects " + hex(expected) + ": " + where);
    return;
  }
  switch (rec.defer) {
    case Defer::ATOMIC: {
      auto it = atomic_instr_.find(p.serial);
      if (it == atomic_instr_.end() || !((it->second.seen >> lane) & 1)) {
        report_.fail(cycle, "atomic result written back before its request was performed: " + where);
        break;
      }
      if (value != it->second.response[static_cast<size_t>(lane)])
        report_.fail(cycle, "atomic result " + hex(value) + ", the L2 answered " +
                                hex(it->second.response[static_cast<size_t>(lane)]) + ": " + where);
      break;
    }
    case Defer::RACY_LOAD: {
      uint32_t addr = rec.addr[static_cast<size_t>(lane)];
      uint32_t shift = 8 * (addr & 3);
      uint32_t bytes = rec.insn.size;
      uint32_t word_mask = bytes == 4 ? 0xFFFFFFFFu : ((1u << (8 * bytes)) - 1);
      bool ok = value == expected;
      // Another thread's store may have reached the L2 first, or not yet.
      if (!ok) {
        for (uint32_t held : history_.values(addr & ~3u)) {
          uint32_t raw = (held >> shift) & word_mask;
          if (rec.insn.sign_ext && bytes < 4 && ((raw >> (8 * bytes - 1)) & 1)) raw |= ~word_mask;
          if (raw == value) ok = true;
        }
        if (ok) settled_racy++;
      }
      if (!ok) report_.fail(cycle, "load returned " + hex(value) + ", which the word never held (model " + hex(expected) + "): " + where);
      break;
    }
    case Defer::SHARED: {
      if (!((p.shared_done >> lane) & 1)) {
        report_.fail(cycle, "shared result written back before shared memory took the lane: " + where);
        break;
      }
      if ((p.shared_undefined >> lane) & 1) break;
      if (value != expected)
        report_.fail(cycle, "result " + hex(value) + ", model expects " + hex(expected) +
                                " in the order shared memory took the accesses: " + where);
      break;
    }
    case Defer::SFU_APPROX: {
      std::string why;
      if (!sfu_within_bounds(rec.insn.sfu, rec.source[static_cast<size_t>(lane)], value, why))
        report_.fail(cycle, "SFU result out of bounds, " + why + ": " + where);
      break;
    }
    default:
      break;
  }
  model_.settle(warp, rec.rd_fp, rec.rd, lane, value);
}

void Checker::writeback(uint64_t cycle, int part, int port, int lwarp, int rd, bool rd_we, uint32_t mask, bool whole,
                        bool last, uint32_t fflags, const uint32_t* data) {
  events++;
  int slot = warp_slot(part, lwarp);
  SlotState& s = slots_[static_cast<size_t>(slot)];
  bool fp = (rd & 32) != 0;
  int num = rd & 31;
  if (options_.trace)
    std::printf("%8llu wb    slot %d port %d rd %s%d mask %08x%s%s\n", static_cast<unsigned long long>(cycle), slot,
                port, fp ? "f" : "x", num, mask, whole ? " whole" : "", last ? " last" : "");
  if (!rd_we || (!fp && num == 0)) {
    if (!last) return;
    if (s.no_result_inflight <= 0) {
      if (!s.aborted && !s.after_trap)
        report_.fail(cycle, "retirement on slot " + std::to_string(slot) + " with no instruction in flight");
    } else {
      s.no_result_inflight--;
      s.retiring.push_back(port);
    }
    return;
  }
  auto it = pending_.find(pending_key(slot, fp, num));
  if (it == pending_.end()) {
    if (!s.aborted && !s.after_trap)
      report_.fail(cycle, "writeback of " + std::string(fp ? "f" : "x") + std::to_string(num) + " on slot " +
                              std::to_string(slot) + " with no instruction in flight for it");
    return;
  }
  Pending& p = it->second;
  const ExecRecord& rec = p.rec;
  std::string where = "slot " + std::to_string(slot) + " pc " + hex(rec.pc) + " " + disassemble(rec.insn);
  uint32_t outside = mask & ~rec.mask;
  if (outside != 0) {
    if (!whole || (outside & ~done_lanes(rec.warp)) != 0)
      report_.fail(cycle, "writeback mask " + hex(mask) + " covers lanes of another group (instruction mask " +
                              hex(rec.mask) + "): " + where);
  }
  bool control = is_control(rec.insn.op);
  if ((mask & rec.mask & ~rec.value_mask) != 0 && !control)
    report_.fail(cycle, "writeback mask " + hex(mask) + " writes lanes that trapped: " + where);
  if ((mask & p.covered) != 0 && port == 3 && !whole)
    report_.fail(cycle, "lanes " + hex(mask & p.covered) + " written back twice: " + where);
  for (int lane = 0; lane < kWarpSize; lane++) {
    if (((mask & rec.value_mask) >> lane) & 1) settle(cycle, p, slot, lane, data[lane]);
  }
  p.covered |= mask;
  if (!last) return;
  // An abort may drop the lanes a memory instruction still had to do.
  if ((rec.value_mask & ~p.covered) != 0 && !s.aborted)
    report_.fail(cycle, "instruction retired without writing lanes " + hex(rec.value_mask & ~p.covered) + ": " +
                            where);
  if (fflags != rec.fflags)
    report_.fail(cycle, "fflags " + hex(fflags) + ", model expects " + hex(rec.fflags) + ": " + where);
  model_.clear_pending(rec.warp, fp, num);
  if (p.trap >= 0) {
    int cta = model_.warps[static_cast<size_t>(rec.warp)].cta;
    Retirement& r = retirement(cta, p.trap);
    r.earliest = r.latest = cycle;
    retired_now_.push_back({cta, p.trap});
  }
  atomic_instr_.erase(p.serial);
  pending_.erase(it);
}

// ATOMIC PORT
void Checker::atomic(uint64_t cycle, const AtomicEvent& event) {
  auto& queue = atomic_expect_[event.id];
  char text[200];
  if (queue.empty()) {
    std::snprintf(text, sizeof(text), "atomic request id %u op %u addr %08x data %08x that no instruction made",
                  event.id, event.op, event.addr, event.data);
    report_.fail(cycle, text);
    return;
  }
  AtomicLane expect = queue.front();
  queue.pop_front();
  const AtomicRequest& r = expect.request;
  if (r.op != event.op || r.addr != event.addr || r.data != event.data) {
    std::snprintf(text, sizeof(text),
                  "atomic request id %u op %u addr %08x data %08x, model expects op %u addr %08x data %08x", event.id,
                  event.op, event.addr, event.data, r.op, r.addr, r.data);
    report_.fail(cycle, text);
  }
  auto it = atomic_instr_.find(expect.serial);
  if (it != atomic_instr_.end()) {
    it->second.seen |= 1u << expect.lane;
    it->second.response[static_cast<size_t>(expect.lane)] = event.response;
  }
  if (!event.error) model_.apply_atomic(event.op, event.addr, event.data, event.response, event.response == 0);
}

// TRAP REPORTS
// The model does not follow a warp past its misaligned jump, so reports after the jump's own
// report or retirement are not checked.
bool Checker::past_misaligned_jump(const Warp& w) const {
  if (!w.stopped || w.aborted) return false;
  const std::vector<TrapInfo>& traps = model_.ctas[static_cast<size_t>(w.cta)].traps;
  for (size_t i = 0; i < traps.size(); i++) {
    if (traps[i].warp_in_cta != w.warp_in_cta || traps[i].cause != CAUSE_FETCH_MISALIGNED) continue;
    auto it = retired_traps_.find({w.cta, static_cast<int>(i)});
    if (it != retired_traps_.end() && (it->second.reported != kNever || it->second.latest != kNever)) return true;
  }
  return false;
}

void Checker::trap(uint64_t cycle, int unit, int part, int slot, uint32_t mask, uint32_t pc, uint32_t cause) {
  events++;
  static const char* const kUnits[] = {"scheduler", "ALU", "LSU", "matrix pipe"};
  if (unit < kUnitSched || unit > kUnitMma) {
    report_.fail(cycle, "trap report of unknown unit " + std::to_string(unit));
    return;
  }
  std::string where = std::string(kUnits[unit]) + " trap report on slot " + std::to_string(slot) + " pc " + hex(pc) +
                      " mask " + hex(mask) + " cause " + std::to_string(cause);
  if (options_.trace) std::printf("%8llu %s\n", static_cast<unsigned long long>(cycle), where.c_str());
  if (slot < 0 || slot >= static_cast<int>(slots_.size())) {
    report_.fail(cycle, where + ": no such slot");
    return;
  }
  if ((unit == kUnitSched || unit == kUnitAlu || unit == kUnitMma) && slot % partitions_ != part)
    report_.fail(cycle, where + ": the slot is not in partition " + std::to_string(part));
  SlotState& s = slots_[static_cast<size_t>(slot)];
  int warp = bind(cycle, slot);
  if (warp < 0) return;
  if (unit == kUnitSched) precise_trap(cycle, s, warp, mask, pc, cause, where);
  else retired_trap(cycle, warp, mask, pc, cause, where);
}

// A precise trap is taken in the cycle the scheduler reports it. The report must name the group
// that the model's warp stands at and the trap that its instruction raises before issue.
void Checker::precise_trap(uint64_t cycle, SlotState& s, int warp, uint32_t mask, uint32_t pc, uint32_t cause,
                           const std::string& where) {
  Warp& w = model_.warps[static_cast<size_t>(warp)];
  const Cta& cta = model_.ctas[static_cast<size_t>(w.cta)];
  if (past_misaligned_jump(w)) {
    s.precise = true;
    s.precise_pc = pc;
    return;
  }
  // The warp of an aborted CTA stands where its last issue left it, and the report, which can
  // only come after its CTA's first trap, is checked there.
  bool resume = w.stopped && w.aborted && s.aborted;
  if (resume) w.stopped = false;
  uint32_t model_pc = 0;
  uint32_t model_mask = 0;
  uint32_t trap_mask = 0;
  bool has = model_.current_group(warp, model_pc, model_mask);
  if (has && (model_pc != pc || model_mask != mask) && model_.take_alternative(warp, pc, mask)) {
    model_pc = pc;
    model_mask = mask;
  }
  uint8_t model_cause = has ? model_.issue_trap(warp, trap_mask) : static_cast<uint8_t>(CAUSE_NONE);
  if (!has || model_pc != pc || trap_mask != mask || model_cause != cause) {
    std::string expected = !has ? "has no group to run"
                                : "is at pc " + hex(model_pc) + " mask " + hex(model_mask) + " with " +
                                      (model_cause == CAUSE_NONE ? std::string("no trap before issue")
                                                                 : "cause " + std::to_string(model_cause));
    report_.fail(cycle, where + ": the model's warp " + expected);
    if (resume) w.stopped = true;
    return;
  }
  model_.raise_issue_trap(warp);
  int index = static_cast<int>(cta.traps.size()) - 1;
  Retirement& r = retirement(w.cta, index);
  r.earliest = r.latest = r.reported = cycle;
  s.precise = true;
  s.precise_pc = pc;
}

// A unit reports a trap found at retirement in the cycle its instruction retires, which the
// retire trace gives as the collector's take of the last writeback.
void Checker::retired_trap(uint64_t cycle, int warp, uint32_t mask, uint32_t pc, uint32_t cause,
                           const std::string& where) {
  const Warp& w = model_.warps[static_cast<size_t>(warp)];
  const std::vector<TrapInfo>& traps = model_.ctas[static_cast<size_t>(w.cta)].traps;
  int found = -1;
  for (size_t i = 0; i < traps.size(); i++) {
    const TrapInfo& t = traps[i];
    if (t.at_issue || t.warp_in_cta != w.warp_in_cta || t.pc != pc || t.mask != mask || t.cause != cause) continue;
    const Retirement& r = retirement(w.cta, static_cast<int>(i));
    if (r.reported != kNever) continue;
    if (found < 0) found = static_cast<int>(i);
    if (r.latest == kNever || r.latest >= cycle) {
      found = static_cast<int>(i);
      break;
    }
  }
  if (found < 0 && past_misaligned_jump(w)) return;
  if (found < 0) {
    report_.fail(cycle, where + ": the model computed no such trap for CTA " +
                            std::to_string(model_.ctas[static_cast<size_t>(w.cta)].launch.cta) + " warp " +
                            std::to_string(w.warp_in_cta));
    return;
  }
  Retirement& r = retirement(w.cta, found);
  r.reported = cycle;
  if (r.latest != kNever && r.latest < cycle) {
    report_.fail(cycle, where + ": its instruction retired by cycle " + std::to_string(r.latest));
    return;
  }
  // Retirements before the report that may have been its own were not.
  if (r.latest == kNever) r.earliest = kNever;
}

// Every trapping instruction that retires while its CTA runs must have been reported by then, and
// one whose retirement is known to the cycle must not have been reported earlier.
void Checker::settle_retirements(uint64_t cycle) {
  for (SlotState& s : slots_) {
    for (int port : s.retiring) retire_no_result(cycle, s, port);
    s.retiring.clear();
  }
  for (const auto& [cta, index] : retired_now_) {
    const TrapInfo& t = model_.ctas[static_cast<size_t>(cta)].traps[static_cast<size_t>(index)];
    const Retirement& r = retirement(cta, index);
    auto abort = cta_abort_.find(cta);
    bool running = abort == cta_abort_.end() || abort->second > cycle;
    if (!t.at_issue && r.reported != kNever && r.reported < cycle && r.earliest == r.latest)
      report_.fail(cycle, "the trap of warp " + std::to_string(t.warp_in_cta) + " pc " + hex(t.pc) + " of CTA " +
                              std::to_string(model_.ctas[static_cast<size_t>(cta)].launch.cta) + " was reported " +
                              std::to_string(cycle - r.reported) + " cycles before its retirement");
    if (t.at_issue || r.reported != kNever || !running) continue;
    report_.fail(cycle, "the instruction of trap warp " + std::to_string(t.warp_in_cta) + " mask " + hex(t.mask) +
                            " pc " + hex(t.pc) + " cause " + std::to_string(t.cause) + " of CTA " +
                            std::to_string(model_.ctas[static_cast<size_t>(cta)].launch.cta) +
                            " retired without a trap report");
  }
  retired_now_.clear();
}

void Checker::cta_reported(uint64_t cycle, int cta, bool trapped) {
  for (size_t slot = 0; slot < slots_.size(); slot++) {
    SlotState& s = slots_[slot];
    if (s.warp < 0 || model_.warps[static_cast<size_t>(s.warp)].cta != cta) continue;
    int inflight = s.no_result_inflight;
    for (const auto& [key, pending] : pending_)
      if ((key >> 6) == slot) inflight++;
    if (inflight != 0 && !trapped)
      report_.fail(cycle, "CTA completion reported with " + std::to_string(inflight) +
                              " instructions still in flight on slot " + std::to_string(slot));
  }
}

// CTA TRAP REPORT
// The reported trap must be one the model computed, its instruction must have retired by the
// abort of its CTA, and no other trap of the CTA may have retired before it, nor in the same
// cycle in a lower warp. A precise trap is timed at the scheduler's report, and the others by
// the retire trace, which gives only bounds for some instructions without a result.
std::string Checker::check_trap_report(int cta, uint32_t warp, uint32_t mask, uint32_t pc, uint32_t cause) const {
  const std::vector<TrapInfo>& traps = model_.ctas[static_cast<size_t>(cta)].traps;
  std::vector<Retirement> seen(traps.size());
  for (size_t i = 0; i < traps.size(); i++) {
    auto it = retired_traps_.find({cta, static_cast<int>(i)});
    if (it != retired_traps_.end()) seen[i] = it->second;
    else if (traps[i].at_issue) seen[i].earliest = 0;
  }
  auto describe = [&](size_t i) {
    const TrapInfo& t = traps[i];
    std::string text = "warp " + std::to_string(t.warp_in_cta) + " mask " + hex(t.mask) + " pc " + hex(t.pc) +
                       " cause " + std::to_string(t.cause);
    return text;
  };

  size_t first = traps.size();
  for (size_t i = 0; i < traps.size(); i++) {
    if (seen[i].latest == kNever) continue;
    if (first == traps.size() || seen[i].latest < seen[first].latest ||
        (seen[i].latest == seen[first].latest && traps[i].warp_in_cta < traps[first].warp_in_cta))
      first = i;
  }
  std::string expected = first < traps.size() ? ", first retired trap " + describe(first) + " by cycle " +
                                                    std::to_string(seen[first].latest)
                                              : "";
  size_t retired = 0;
  for (const Retirement& r : seen) retired += r.earliest != kNever ? 1 : 0;
  std::printf("trap report of CTA %u checked against %zu model traps, %zu retired\n",
              model_.ctas[static_cast<size_t>(cta)].launch.cta, traps.size(), retired);

  size_t found = traps.size();
  for (size_t i = 0; i < traps.size(); i++) {
    const TrapInfo& t = traps[i];
    if (static_cast<uint32_t>(t.warp_in_cta) != warp || t.mask != mask || t.pc != pc || t.cause != cause) continue;
    if (found == traps.size() || seen[i].earliest < seen[found].earliest) found = i;
  }
  if (found == traps.size()) return "the model computed no such trap" + expected;
  const Retirement& chosen = seen[found];
  if (chosen.earliest == kNever) return "the trapping instruction had not retired" + expected;
  auto abort = cta_abort_.find(cta);
  if (abort != cta_abort_.end() && chosen.earliest > abort->second)
    return "the trapping instruction retired no earlier than cycle " + std::to_string(chosen.earliest) +
           ", after its CTA aborted in cycle " + std::to_string(abort->second) + expected;
  for (size_t i = 0; i < traps.size(); i++) {
    if (i == found || seen[i].latest == kNever) continue;
    bool before = seen[i].latest < chosen.earliest;
    bool same_cycle_lower = seen[i].latest == chosen.earliest && chosen.latest == chosen.earliest &&
                            traps[i].warp_in_cta < traps[found].warp_in_cta;
    if (before || same_cycle_lower)
      return "trap " + describe(i) + " retired by cycle " + std::to_string(seen[i].latest) +
             ", the reported one no earlier than cycle " + std::to_string(chosen.earliest);
  }
  return "";
}

void Checker::finish(uint64_t cycle) {
  for (const auto& [key, p] : pending_) {
    int slot = static_cast<int>(key >> 6);
    if (slots_[static_cast<size_t>(slot)].aborted) continue;
    report_.fail(cycle, "instruction never retired: slot " + std::to_string(slot) + " pc " + hex(p.rec.pc) + " " +
                            disassemble(p.rec.insn));
  }
  for (size_t slot = 0; slot < slots_.size(); slot++) {
    const SlotState& s = slots_[slot];
    if (s.aborted || s.shared.empty()) continue;
    report_.fail(cycle, "shared access never reached shared memory: slot " + std::to_string(slot) + " pc " +
                            hex(s.shared.front().rec.pc) + " lanes " + hex(s.shared.front().left));
  }
  for (const auto& [id, queue] : atomic_expect_) {
    for (const AtomicLane& lane : queue) {
      int slot = static_cast<int>(id >> 5);
      if (slot < static_cast<int>(slots_.size()) && slots_[static_cast<size_t>(slot)].aborted) continue;
      report_.fail(cycle, "atomic request of thread " + std::to_string(id) + " at " + hex(lane.request.addr) +
                              " never reached the atomic port");
    }
  }
}

}  // namespace sct
