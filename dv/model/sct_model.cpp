#include "sct_model.h"

#include <cmath>
#include <cstring>
#include <map>

#include "sct_fp.h"
#include "sct_mma.h"

namespace sct {

namespace {

int popcount(uint32_t mask) { return __builtin_popcount(mask); }

uint32_t sign_extend(uint32_t value, int bytes) {
  if (bytes == 1) return static_cast<uint32_t>(static_cast<int32_t>(static_cast<int8_t>(value)));
  if (bytes == 2) return static_cast<uint32_t>(static_cast<int32_t>(static_cast<int16_t>(value)));
  return value;
}

// Trap priority when lanes of one instruction trap with different causes.
int cause_rank(uint8_t cause) {
  switch (cause) {
    case CAUSE_LOAD_MISALIGNED:
    case CAUSE_STORE_MISALIGNED: return 0;
    case CAUSE_SHARED_RANGE: return 1;
    default: return 2;
  }
}

void apply_pending(ConvState& conv) {
  for (int lane = 0; lane < kWarpSize; lane++) {
    if (((conv.bar_pending >> lane) & 1) && conv.state[lane] == ThreadState::BLOCKED_BAR)
      conv.state[lane] = ThreadState::READY;
  }
  conv.bar_pending = 0;
}

bool same_group(const ConvState& a, const ConvState& b) {
  return a.group_mask == b.group_mask && (a.group_mask == 0 || a.group_pc == b.group_pc);
}

}  // namespace

uint32_t amo_apply(uint8_t op, uint32_t old, uint32_t data) {
  int32_t old_signed = static_cast<int32_t>(old);
  int32_t data_signed = static_cast<int32_t>(data);
  switch (op) {
    case AMO_SWAP: return data;
    case AMO_ADD: return old + data;
    case AMO_XOR: return old ^ data;
    case AMO_AND: return old & data;
    case AMO_OR: return old | data;
    case AMO_MIN: return old_signed < data_signed ? old : data;
    case AMO_MAX: return old_signed > data_signed ? old : data;
    case AMO_MINU: return old < data ? old : data;
    case AMO_MAXU: return old > data ? old : data;
    default: return old;
  }
}

Model::Model(Memory& memory, const ModelConfig& model_config) : mem(memory), config(model_config) {}

uint8_t Model::launch_check(const Launch& l, const BuildConfig& build) {
  bool regs_ok = l.regs >= 8 && l.regs <= 64 && (l.regs % 8) == 0;
  if ((l.pc % 4) != 0 || l.threads == 0 || l.threads > 1024 || !regs_ok || l.smem > 65536)
    return CAUSE_LAUNCH_INVALID;
  // A CTA whose warps need more register granules than one partition holds can never be
  // resident either, so it is rejected like one whose single warp does not fit.
  int warps_needed = static_cast<int>((l.threads + 31) / 32);
  int warps_per_partition = (warps_needed + build.partitions - 1) / build.partitions;
  if (l.smem > build.smem_bytes || warps_needed > build.warp_slots ||
      warps_per_partition * static_cast<int>(l.regs / 8) > build.granules_per_partition)
    return CAUSE_LAUNCH_NO_FIT;
  return CAUSE_NONE;
}

int Model::launch(const Launch& l) {
  Cta cta;
  cta.launch = l;
  cta.sequence = static_cast<int>(ctas.size());
  cta.reject_cause = launch_check(l, config.build);
  int index = static_cast<int>(ctas.size());
  if (cta.reject_cause != CAUSE_NONE) {
    cta.rejected = true;
    ctas.push_back(cta);
    return index;
  }
  cta.smem.assign(l.smem, 0);
  cta.smem_written.assign(l.smem, 0);
  cta.live = l.threads;
  int warp_count = static_cast<int>((l.threads + 31) / 32);
  for (int k = 0; k < warp_count; k++) {
    Warp w;
    w.cta = index;
    w.warp_in_cta = k;
    uint32_t remaining = l.threads - 32u * static_cast<uint32_t>(k);
    w.launch_mask = remaining >= 32 ? 0xFFFFFFFFu : ((1u << remaining) - 1);
    for (int lane = 0; lane < kWarpSize; lane++) {
      bool on = (w.launch_mask >> lane) & 1;
      w.conv.state[lane] = on ? ThreadState::GROUP : ThreadState::UNLAUNCHED;
      w.conv.pc[lane] = l.pc;
    }
    w.conv.group_mask = w.launch_mask;
    w.conv.group_pc = l.pc;
    cta.warps.push_back(static_cast<int>(warps.size()));
    warps.push_back(w);
  }
  ctas.push_back(cta);
  return index;
}

// REGISTERS
uint32_t Model::read_reg(Warp& w, RegKind kind, int reg, int lane, bool& pending_read) {
  if (kind == RegKind::X) {
    if (reg == 0) return 0;
    if ((w.pending_x >> reg) & 1) pending_read = true;
    return w.x[reg][lane];
  }
  if ((w.pending_f >> reg) & 1) pending_read = true;
  return w.f[reg][lane];
}

void Model::write_reg(Warp& w, bool fp, int reg, int lane, uint32_t value) {
  if (fp) {
    w.f[reg][lane] = value;
  } else if (reg != 0) {
    w.x[reg][lane] = value;
  }
}

void Model::settle(int warp, bool fp, int reg, int lane, uint32_t value) {
  write_reg(warps[warp], fp, reg, lane, value);
}

void Model::clear_pending(int warp, bool fp, int reg) {
  if (fp) warps[warp].pending_f &= ~(1u << reg);
  else warps[warp].pending_x &= ~(1u << reg);
}

void Model::apply_atomic(uint8_t op, uint32_t addr, uint32_t data, uint32_t old, bool sc_success) {
  if (op == AMO_LR) return;
  if (op == AMO_SC) {
    if (sc_success) mem.write32(addr, data);
    return;
  }
  mem.write32(addr, amo_apply(op, old, data));
}

// GROUPS
void Model::select(ConvState& conv) {
  uint32_t ready = conv.mask_of(ThreadState::READY);
  if (ready == 0) {
    uint32_t yielded = conv.mask_of(ThreadState::YIELDED);
    for (int lane = 0; lane < kWarpSize; lane++)
      if ((yielded >> lane) & 1) conv.state[lane] = ThreadState::READY;
    ready = yielded;
  }
  conv.group_mask = 0;
  if (ready == 0) return;
  uint32_t lowest = 0xFFFFFFFFu;
  for (int lane = 0; lane < kWarpSize; lane++)
    if (((ready >> lane) & 1) && conv.pc[lane] < lowest) lowest = conv.pc[lane];
  for (int lane = 0; lane < kWarpSize; lane++) {
    if (((ready >> lane) & 1) && conv.pc[lane] == lowest) {
      conv.state[lane] = ThreadState::GROUP;
      conv.group_mask |= 1u << lane;
    }
  }
  conv.group_pc = lowest;
}

void Model::settle_waiting(Warp& w) {
  if (w.conv.group_mask != 0 || w.conv.bar_pending == 0) return;
  apply_pending(w.conv);
  select(w.conv);
}

bool Model::current_group(int warp, uint32_t& pc, uint32_t& mask) {
  Warp& w = warps[warp];
  if (w.stopped || w.finished) return false;
  settle_waiting(w);
  if (w.conv.group_mask == 0) return false;
  pc = w.conv.group_pc;
  mask = w.conv.group_mask;
  return true;
}

bool Model::take_alternative(int warp, uint32_t pc, uint32_t mask) {
  Warp& w = warps[warp];
  if (!w.has_alternative) return false;
  ConvState alt = w.alternative;
  if (alt.group_mask == 0) {
    apply_pending(alt);
    select(alt);
  }
  if (alt.group_mask != mask || alt.group_pc != pc) return false;
  w.conv = alt;
  w.has_alternative = false;
  return true;
}

void Model::release_cta_barrier(Cta& cta) {
  cta.bar_count = 0;
  for (int index : cta.warps) {
    Warp& w = warps[index];
    w.conv.bar_pending |= w.conv.mask_of(ThreadState::BLOCKED_BAR);
  }
}

void Model::check_cb_after_exit(ConvState& conv) {
  uint32_t exited = conv.mask_of(ThreadState::EXITED);
  for (int b = 0; b < kNumCb; b++) {
    if ((conv.participation[b] | conv.arrival[b]) == 0) continue;
    if ((conv.participation[b] & ~exited & ~conv.arrival[b]) != 0) continue;
    uint32_t released = conv.arrival[b] & ~exited;
    conv.participation[b] = 0;
    conv.arrival[b] = 0;
    for (int lane = 0; lane < kWarpSize; lane++) {
      if (((released >> lane) & 1) && conv.state[lane] == ThreadState::BLOCKED_CB && conv.cb_of[lane] == b)
        conv.state[lane] = ThreadState::READY;
    }
  }
}

void Model::exit_threads(Warp& w, uint32_t mask) {
  for (int lane = 0; lane < kWarpSize; lane++)
    if ((mask >> lane) & 1) w.conv.state[lane] = ThreadState::EXITED;
  Cta& cta = ctas[w.cta];
  cta.live -= static_cast<uint32_t>(popcount(mask));
  if (w.conv.mask_of(ThreadState::EXITED) == w.launch_mask) w.finished = true;
  check_cb_after_exit(w.conv);
  if (cta.bar_count != 0 && cta.bar_count >= cta.live) release_cta_barrier(cta);
  bool all_done = true;
  for (int index : cta.warps) all_done = all_done && warps[index].finished;
  cta.finished = all_done;
}

void Model::resolve_control(Warp& w, const Insn& insn, uint32_t pc, uint32_t group,
                            const std::array<uint32_t, kWarpSize>& next, bool backward) {
  ConvState& conv = w.conv;
  Cta& cta = ctas[w.cta];
  enum class Decision { BRANCH, CONTINUE, SELECT, SET } decision = Decision::SELECT;

  // THREAD STATE CHANGES
  switch (insn.op) {
    case Op::CB_ADD:
      conv.participation[insn.imm] |= group;
      decision = Decision::CONTINUE;
      break;
    case Op::CB_WAIT: {
      int b = insn.imm;
      conv.arrival[b] |= group;
      uint32_t exited = conv.mask_of(ThreadState::EXITED);
      if ((conv.participation[b] & ~exited & ~conv.arrival[b]) == 0) {
        uint32_t released = conv.arrival[b] & ~exited;
        conv.participation[b] = 0;
        conv.arrival[b] = 0;
        // Threads that waited at another cb.wait of this barrier leave with the releasing one.
        uint32_t resume = pc + 4;
        for (int lane = 0; lane < kWarpSize; lane++) {
          if (!((released >> lane) & 1)) continue;
          if (!((group >> lane) & 1) && (conv.state[lane] != ThreadState::BLOCKED_CB || conv.cb_of[lane] != b)) {
            warnings.push_back("cb.wait released a thread that was not waiting on the barrier");
            released &= ~(1u << lane);
            continue;
          }
          conv.pc[lane] = resume;
          conv.state[lane] = ThreadState::GROUP;
        }
        conv.group_mask = released;
        conv.group_pc = resume;
        decision = Decision::SET;
      } else {
        for (int lane = 0; lane < kWarpSize; lane++) {
          if ((group >> lane) & 1) {
            conv.state[lane] = ThreadState::BLOCKED_CB;
            conv.cb_of[lane] = static_cast<uint8_t>(b);
            conv.pc[lane] = pc + 4;
          }
        }
        conv.group_mask = 0;
      }
      break;
    }
    case Op::YIELD:
      for (int lane = 0; lane < kWarpSize; lane++) {
        if ((group >> lane) & 1) {
          conv.state[lane] = ThreadState::YIELDED;
          conv.pc[lane] = pc + 4;
        }
      }
      conv.yield_count = 0;
      conv.group_mask = 0;
      break;
    case Op::EXIT:
      conv.group_mask = 0;
      exit_threads(w, group);
      break;
    case Op::BAR_SYNC:
      for (int lane = 0; lane < kWarpSize; lane++) {
        if ((group >> lane) & 1) {
          conv.state[lane] = ThreadState::BLOCKED_BAR;
          conv.pc[lane] = pc + 4;
        }
      }
      conv.group_mask = 0;
      cta.bar_count += static_cast<uint32_t>(popcount(group));
      if (cta.bar_count >= cta.live) release_cta_barrier(cta);
      break;
    default:
      if (backward) conv.yield_count++;
      decision = Decision::BRANCH;
      break;
  }

  // Standalone runs see a CTA-barrier release at once, in every warp of the CTA.
  if (!config.lockstep) {
    for (int index : cta.warps) {
      Warp& other = warps[index];
      if (other.conv.bar_pending == 0) continue;
      apply_pending(other.conv);
      if (&other != &w && other.conv.group_mask == 0 && !other.stopped) select(other.conv);
    }
  }

  // DECISION
  uint32_t limit = config.yield_limit == 0 ? 1 : config.yield_limit;
  auto decide = [&](ConvState& state) {
    switch (decision) {
      case Decision::SET:
        break;
      case Decision::CONTINUE:
        state.group_pc = pc + 4;
        break;
      case Decision::SELECT:
        select(state);
        break;
      case Decision::BRANCH: {
        uint32_t others = state.mask_of(ThreadState::READY) | state.mask_of(ThreadState::YIELDED);
        bool uniform = true;
        for (int lane = 0; lane < kWarpSize; lane++)
          if (((group >> lane) & 1) && next[lane] != next[__builtin_ctz(group)]) uniform = false;
        if (backward && state.yield_count >= limit && others != 0) {
          for (int lane = 0; lane < kWarpSize; lane++) {
            if ((group >> lane) & 1) {
              state.state[lane] = ThreadState::YIELDED;
              state.pc[lane] = next[lane];
            }
          }
          state.yield_count = 0;
          state.group_mask = 0;
          if (&state == &conv) limit_yields++;
          select(state);
        } else if (uniform) {
          state.group_pc = next[__builtin_ctz(group)];
        } else {
          for (int lane = 0; lane < kWarpSize; lane++) {
            if ((group >> lane) & 1) {
              state.state[lane] = ThreadState::READY;
              state.pc[lane] = next[lane];
            }
          }
          state.group_mask = 0;
          select(state);
        }
        break;
      }
    }
  };

  ConvState before = conv;
  decide(conv);
  w.has_alternative = false;
  if (before.bar_pending != 0) {
    ConvState alt = before;
    apply_pending(alt);
    decide(alt);
    if (!same_group(alt, conv) || conv.group_mask == 0) {
      w.alternative = alt;
      w.has_alternative = true;
    }
  }
}

// TRAPS
// A trap found at retirement lets younger instructions of the warp run on, so the model keeps
// the warp going in lockstep. Which trap counts is left to retirement order. A misaligned jump
// stops the warp, because no next group is specified for it.
void Model::record_trap(Warp& w, uint32_t mask, uint32_t pc, uint8_t cause, bool at_issue) {
  Cta& cta = ctas[w.cta];
  TrapInfo trap;
  trap.cta = w.cta;
  trap.warp_in_cta = w.warp_in_cta;
  trap.mask = mask;
  trap.pc = pc;
  trap.cause = cause;
  trap.at_issue = at_issue;
  cta.traps.push_back(trap);
  cta.trapped = true;
  bool runs_on = (config.lockstep || config.run_past_traps) && !at_issue && cause != CAUSE_FETCH_MISALIGNED;
  if (!runs_on) w.stopped = true;
  if (!config.lockstep && !config.run_past_traps) abort_cta(w.cta);
}

void Model::log_write(int cta, uint32_t addr, uint32_t value, int bytes) {
  for (int i = 0; i < bytes; i++)
    writes_[addr + static_cast<uint32_t>(i)].push_back(
        ByteWrite{cta, mem.read8(addr + static_cast<uint32_t>(i)), static_cast<uint8_t>(value >> (8 * i))});
}

// Stores of an aborted CTA may or may not reach memory, so such a byte may hold the value that
// any of them wrote or the one it replaced.
bool Model::byte_allowed(uint32_t addr, uint8_t value) const {
  if (mem.read8(addr) == value) return true;
  auto it = writes_.find(addr);
  if (it == writes_.end()) return false;
  for (const ByteWrite& write : it->second) {
    if (!ctas[static_cast<size_t>(write.cta)].trapped) continue;
    if (write.before == value || write.value == value) return true;
  }
  return false;
}

void Model::abort_cta(int cta) {
  for (int index : ctas[cta].warps) {
    Warp& w = warps[index];
    if (!w.stopped && !w.finished) w.aborted = true;
    w.stopped = true;
  }
}

void Model::clear_reservations(uint32_t word, uint32_t except_thread) {
  for (auto it = reservations_.begin(); it != reservations_.end();) {
    if (it->second == word && it->first != except_thread) it = reservations_.erase(it);
    else ++it;
  }
}

bool Model::in_ranges(const std::vector<AddrRange>& ranges, uint32_t addr, uint32_t bytes) const {
  for (const AddrRange& range : ranges)
    if (range.overlaps(addr, bytes)) return true;
  return false;
}

bool Model::read_error(uint32_t addr, uint32_t bytes) const {
  uint32_t first = addr & ~31u;
  uint32_t last = (addr + bytes - 1) & ~31u;
  for (uint32_t beat = first;; beat += 32) {
    if (in_ranges(config.read_errors, beat, 32)) return true;
    if (beat == last) break;
  }
  return false;
}

uint8_t Model::issue_trap(int warp, uint32_t& trap_mask) {
  Warp& w = warps[warp];
  trap_mask = w.conv.group_mask;
  uint32_t pc = w.conv.group_pc;
  if (read_error(pc & ~127u, 128)) return CAUSE_FETCH_FAULT;
  Insn insn = decode(mem.read32(pc));
  if (insn.op == Op::ILLEGAL) return CAUSE_ILLEGAL_INSN;
  uint32_t regs = ctas[w.cta].launch.regs / 2;
  if ((insn.rd_kind != RegKind::NONE && insn.rd >= regs) ||
      (insn.rs1_kind != RegKind::NONE && insn.rs1 >= regs) ||
      (insn.rs2_kind != RegKind::NONE && insn.rs2 >= regs) ||
      (insn.rs3_kind != RegKind::NONE && insn.rs3 >= regs))
    return CAUSE_ILLEGAL_REG;
  if (insn.uses_rm && insn.rm == 7 && (w.fcsr >> 5) > 4) return CAUSE_ILLEGAL_INSN;
  if (insn.op == Op::ECALL) return CAUSE_ECALL;
  if (insn.op == Op::EBREAK) return CAUSE_EBREAK;
  return CAUSE_NONE;
}

void Model::raise_issue_trap(int warp) {
  uint32_t mask;
  uint8_t cause = issue_trap(warp, mask);
  record_trap(warps[warp], mask, warps[warp].conv.group_pc, cause, true);
}

// EXECUTION
ExecRecord Model::step(int warp) {
  Warp& w = warps[warp];
  ConvState& conv = w.conv;
  ExecRecord rec;
  rec.warp = warp;
  rec.pc = conv.group_pc;
  rec.mask = conv.group_mask;
  const uint32_t pc = rec.pc;
  const uint32_t group = rec.mask;
  const Insn insn = decode(mem.read32(pc));
  rec.insn = insn;
  rec.writes_rd = insn.rd_kind == RegKind::F || (insn.rd_kind == RegKind::X && insn.rd != 0);
  rec.rd_fp = insn.rd_kind == RegKind::F;
  rec.rd = insn.rd;
  w.has_alternative = false;

  bool pending_read = false;
  std::array<uint32_t, kWarpSize> a{};
  std::array<uint32_t, kWarpSize> b{};
  std::array<uint32_t, kWarpSize> c{};
  for (int lane = 0; lane < kWarpSize; lane++) {
    if (!((group >> lane) & 1)) continue;
    if (insn.rs1_kind != RegKind::NONE) a[lane] = read_reg(w, insn.rs1_kind, insn.rs1, lane, pending_read);
    if (insn.rs2_kind != RegKind::NONE) b[lane] = read_reg(w, insn.rs2_kind, insn.rs2, lane, pending_read);
    if (insn.rs3_kind != RegKind::NONE) c[lane] = read_reg(w, insn.rs3_kind, insn.rs3, lane, pending_read);
  }
  if (pending_read) warnings.push_back("instruction read a register with a result still pending");

  std::array<uint32_t, kWarpSize> next{};
  bool control = is_control(insn.op);
  bool backward = false;
  Cta& cta = ctas[w.cta];
  const Launch& l = cta.launch;
  if (rec.writes_rd) rec.value_mask = group;

  auto each = [&](auto body) {
    for (int lane = 0; lane < kWarpSize; lane++)
      if ((group >> lane) & 1) rec.value[lane] = body(lane);
  };
  const uint32_t imm = static_cast<uint32_t>(insn.imm);

  switch (insn.op) {
    // INTEGER
    case Op::LUI: each([&](int) { return imm; }); break;
    case Op::AUIPC: each([&](int) { return pc + imm; }); break;
    case Op::ADDI: each([&](int i) { return a[i] + imm; }); break;
    case Op::SLTI: each([&](int i) { return static_cast<uint32_t>(static_cast<int32_t>(a[i]) < insn.imm); }); break;
    case Op::SLTIU: each([&](int i) { return static_cast<uint32_t>(a[i] < imm); }); break;
    case Op::XORI: each([&](int i) { return a[i] ^ imm; }); break;
    case Op::ORI: each([&](int i) { return a[i] | imm; }); break;
    case Op::ANDI: each([&](int i) { return a[i] & imm; }); break;
    case Op::SLLI: each([&](int i) { return a[i] << (imm & 31); }); break;
    case Op::SRLI: each([&](int i) { return a[i] >> (imm & 31); }); break;
    case Op::SRAI: each([&](int i) { return static_cast<uint32_t>(static_cast<int32_t>(a[i]) >> (imm & 31)); }); break;
    case Op::ADD: each([&](int i) { return a[i] + b[i]; }); break;
    case Op::SUB: each([&](int i) { return a[i] - b[i]; }); break;
    case Op::SLL: each([&](int i) { return a[i] << (b[i] & 31); }); break;
    case Op::SLT: each([&](int i) { return static_cast<uint32_t>(static_cast<int32_t>(a[i]) < static_cast<int32_t>(b[i])); }); break;
    case Op::SLTU: each([&](int i) { return static_cast<uint32_t>(a[i] < b[i]); }); break;
    case Op::XOR: each([&](int i) { return a[i] ^ b[i]; }); break;
    case Op::SRL: each([&](int i) { return a[i] >> (b[i] & 31); }); break;
    case Op::SRA: each([&](int i) { return static_cast<uint32_t>(static_cast<int32_t>(a[i]) >> (b[i] & 31)); }); break;
    case Op::OR: each([&](int i) { return a[i] | b[i]; }); break;
    case Op::AND: each([&](int i) { return a[i] & b[i]; }); break;
    case Op::MUL: each([&](int i) { return a[i] * b[i]; }); break;
    case Op::MULH:
      each([&](int i) {
        int64_t p = static_cast<int64_t>(static_cast<int32_t>(a[i])) * static_cast<int32_t>(b[i]);
        return static_cast<uint32_t>(static_cast<uint64_t>(p) >> 32);
      });
      break;
    case Op::MULHSU:
      each([&](int i) {
        int64_t p = static_cast<int64_t>(static_cast<int32_t>(a[i])) * static_cast<int64_t>(b[i]);
        return static_cast<uint32_t>(static_cast<uint64_t>(p) >> 32);
      });
      break;
    case Op::MULHU:
      each([&](int i) { return static_cast<uint32_t>((static_cast<uint64_t>(a[i]) * b[i]) >> 32); });
      break;
    case Op::DIV:
      each([&](int i) {
        int32_t x = static_cast<int32_t>(a[i]);
        int32_t y = static_cast<int32_t>(b[i]);
        if (y == 0) return 0xFFFFFFFFu;
        if (x == INT32_MIN && y == -1) return a[i];
        return static_cast<uint32_t>(x / y);
      });
      break;
    case Op::DIVU: each([&](int i) { return b[i] == 0 ? 0xFFFFFFFFu : a[i] / b[i]; }); break;
    case Op::REM:
      each([&](int i) {
        int32_t x = static_cast<int32_t>(a[i]);
        int32_t y = static_cast<int32_t>(b[i]);
        if (y == 0) return a[i];
        if (x == INT32_MIN && y == -1) return 0u;
        return static_cast<uint32_t>(x % y);
      });
      break;
    case Op::REMU: each([&](int i) { return b[i] == 0 ? a[i] : a[i] % b[i]; }); break;

    // CONTROL
    case Op::JAL:
    case Op::JALR:
    case Op::BEQ: case Op::BNE: case Op::BLT: case Op::BGE: case Op::BLTU: case Op::BGEU: {
      uint32_t misaligned = 0;
      for (int lane = 0; lane < kWarpSize; lane++) {
        if (!((group >> lane) & 1)) continue;
        bool taken = true;
        uint32_t target = pc + imm;
        int32_t sa = static_cast<int32_t>(a[lane]);
        int32_t sb = static_cast<int32_t>(b[lane]);
        switch (insn.op) {
          case Op::BEQ: taken = a[lane] == b[lane]; break;
          case Op::BNE: taken = a[lane] != b[lane]; break;
          case Op::BLT: taken = sa < sb; break;
          case Op::BGE: taken = sa >= sb; break;
          case Op::BLTU: taken = a[lane] < b[lane]; break;
          case Op::BGEU: taken = a[lane] >= b[lane]; break;
          case Op::JALR: target = (a[lane] + imm) & ~1u; break;
          default: break;
        }
        next[lane] = taken ? target : pc + 4;
        if (taken && (target & 3) != 0) misaligned |= 1u << lane;
        if (next[lane] <= pc) backward = true;
        rec.value[lane] = pc + 4;
      }
      if (misaligned != 0) {
        rec.trap_mask = misaligned;
        rec.trap_cause = CAUSE_FETCH_MISALIGNED;
      }
      break;
    }
    case Op::CB_ADD: case Op::CB_WAIT: case Op::YIELD: case Op::EXIT: case Op::BAR_SYNC:
    case Op::FENCE:
      break;

    // SIMT
    case Op::SCT_ID:
      each([&](int i) -> uint32_t {
        switch (insn.imm) {
          case 0: return static_cast<uint32_t>(i);
          case 1: return 32u * static_cast<uint32_t>(w.warp_in_cta) + static_cast<uint32_t>(i);
          case 2: return static_cast<uint32_t>(w.warp_in_cta);
          case 3: return l.cta;
          case 4: return l.threads;
          case 5: return l.param;
          default: return (l.threads + 31) / 32;
        }
      });
      break;
    case Op::VOTE_ALL: case Op::VOTE_ANY: case Op::VOTE_UNI: case Op::BALLOT: {
      uint32_t ballot = 0;
      bool uniform = true;
      uint32_t first = a[__builtin_ctz(group)];
      for (int lane = 0; lane < kWarpSize; lane++) {
        if (!((group >> lane) & 1)) continue;
        if (a[lane] != 0) ballot |= 1u << lane;
        if (a[lane] != first) uniform = false;
      }
      uint32_t result = 0;
      if (insn.op == Op::VOTE_ALL) result = ballot == group;
      else if (insn.op == Op::VOTE_ANY) result = ballot != 0;
      else if (insn.op == Op::VOTE_UNI) result = uniform;
      else result = ballot;
      each([&](int) { return result; });
      break;
    }
    case Op::SHFL_IDX: case Op::SHFL_UP: case Op::SHFL_DOWN: case Op::SHFL_XOR:
      each([&](int i) {
        int64_t source = -1;
        uint32_t delta = b[i];
        if (insn.op == Op::SHFL_IDX) source = delta <= 31 ? static_cast<int64_t>(delta) : -1;
        else if (insn.op == Op::SHFL_UP) source = static_cast<int64_t>(i) - static_cast<int64_t>(delta);
        else if (insn.op == Op::SHFL_DOWN) source = static_cast<int64_t>(i) + static_cast<int64_t>(delta);
        else source = delta <= 31 ? static_cast<int64_t>(static_cast<uint32_t>(i) ^ delta) : -1;
        if (source < 0 || source > 31 || !((group >> source) & 1)) return a[i];
        return a[static_cast<int>(source)];
      });
      break;

    // CSR
    case Op::CSRRW: case Op::CSRRS: case Op::CSRRC: case Op::CSRRWI: case Op::CSRRSI: case Op::CSRRCI: {
      uint32_t old = 0;
      if (insn.csr == 1) old = w.fcsr & 0x1F;
      else if (insn.csr == 2) old = (w.fcsr >> 5) & 7;
      else old = w.fcsr;
      each([&](int) { return old; });
      bool immediate = insn.op == Op::CSRRWI || insn.op == Op::CSRRSI || insn.op == Op::CSRRCI;
      int highest = 31 - __builtin_clz(group);
      uint32_t source = immediate ? insn.rs1 : a[highest];
      bool writes = insn.op == Op::CSRRW || insn.op == Op::CSRRWI || insn.rs1 != 0;
      if (writes) {
        uint32_t value = source;
        if (insn.op == Op::CSRRS || insn.op == Op::CSRRSI) value = old | source;
        if (insn.op == Op::CSRRC || insn.op == Op::CSRRCI) value = old & ~source;
        if (insn.csr == 1) w.fcsr = static_cast<uint8_t>((w.fcsr & 0xE0) | (value & 0x1F));
        else if (insn.csr == 2) w.fcsr = static_cast<uint8_t>((w.fcsr & 0x1F) | ((value & 7) << 5));
        else w.fcsr = static_cast<uint8_t>(value & 0xFF);
      }
      break;
    }

    // MEMORY
    case Op::LB: case Op::LH: case Op::LW: case Op::LBU: case Op::LHU:
    case Op::SB: case Op::SH: case Op::SW: case Op::FLW: case Op::FSW:
    case Op::LR: case Op::SC: case Op::AMO:
      std::memcpy(rec.addr.data(), a.data(), sizeof(a));
      std::memcpy(rec.source.data(), b.data(), sizeof(b));
      execute_memory(w, insn, rec);
      break;
    case Op::LDS: case Op::STS: case Op::AMOS:
      std::memcpy(rec.addr.data(), a.data(), sizeof(a));
      std::memcpy(rec.source.data(), b.data(), sizeof(b));
      execute_shared(w, insn, rec);
      break;

    // FLOATING POINT
    case Op::MMA:
      execute_mma(w, insn, rec, a, b, c);
      break;
    default:
      std::memcpy(rec.addr.data(), a.data(), sizeof(a));
      std::memcpy(rec.source.data(), b.data(), sizeof(b));
      rec.third = c;
      execute_fp(w, insn, rec);
      break;
  }

  // RESULTS
  rec.value_mask &= ~rec.trap_mask;
  rec.defer_mask &= rec.value_mask;
  if (rec.writes_rd) {
    for (int lane = 0; lane < kWarpSize; lane++) {
      if (!((rec.value_mask >> lane) & 1)) continue;
      if (((rec.defer_mask >> lane) & 1) && config.lockstep) continue;
      write_reg(w, rec.rd_fp, rec.rd, lane, rec.value[lane]);
    }
    if (config.lockstep && rec.defer_mask != 0) {
      if (rec.rd_fp) w.pending_f |= 1u << rec.rd;
      else w.pending_x |= 1u << rec.rd;
    }
  }
  w.fcsr |= rec.fflags;
  w.retired++;

  if (rec.trap_mask != 0) {
    record_trap(w, rec.trap_mask, pc, rec.trap_cause, false);
    if (w.stopped) return rec;
  }
  if (control) {
    resolve_control(w, insn, pc, group, next, backward);
  } else {
    conv.group_pc = pc + 4;
  }
  return rec;
}

void Model::execute_memory(Warp& w, const Insn& insn, ExecRecord& rec) {
  const uint32_t group = rec.mask;
  bool is_load = insn.op == Op::LB || insn.op == Op::LH || insn.op == Op::LW || insn.op == Op::LBU ||
                 insn.op == Op::LHU || insn.op == Op::FLW;
  bool is_store = insn.op == Op::SB || insn.op == Op::SH || insn.op == Op::SW || insn.op == Op::FSW;
  bool is_atomic = insn.op == Op::LR || insn.op == Op::SC || insn.op == Op::AMO;
  rec.is_memory = true;
  rec.is_global_store = is_store;
  const uint32_t bytes = insn.size;
  std::array<uint8_t, kWarpSize> cause{};

  for (int lane = 0; lane < kWarpSize; lane++) {
    if (!((group >> lane) & 1)) continue;
    uint32_t addr = is_atomic ? rec.addr[lane] : rec.addr[lane] + static_cast<uint32_t>(insn.imm);
    rec.addr[lane] = addr;
    if ((addr % bytes) != 0) {
      cause[lane] = is_load ? CAUSE_LOAD_MISALIGNED : CAUSE_STORE_MISALIGNED;
      continue;
    }
    if (is_load) {
      if (read_error(addr, bytes)) {
        cause[lane] = CAUSE_LOAD_FAULT;
        continue;
      }
      uint32_t value = mem.read(addr, static_cast<int>(bytes));
      rec.value[lane] = insn.sign_ext ? sign_extend(value, static_cast<int>(bytes)) : value;
      if (in_ranges(config.racy, addr, bytes)) {
        rec.defer_mask |= 1u << lane;
        rec.defer = Defer::RACY_LOAD;
      }
    } else if (is_store) {
      if (in_ranges(config.write_errors, addr, bytes)) {
        cause[lane] = CAUSE_STORE_FAULT;
        continue;
      }
    } else {
      AtomicRequest& request = rec.atomic[lane];
      request.id = (static_cast<uint32_t>(w.slot < 0 ? 0 : w.slot) << 5) | static_cast<uint32_t>(lane);
      request.op = insn.op == Op::LR ? static_cast<uint8_t>(AMO_LR)
                                    : (insn.op == Op::SC ? static_cast<uint8_t>(AMO_SC) : insn.amo);
      request.addr = addr;
      request.data = insn.op == Op::LR ? 0 : rec.source[lane];
      rec.atomic_mask |= 1u << lane;
      // The request still goes out; the L2 answers it with an error.
      if (in_ranges(config.atomic_errors, addr, 4)) {
        cause[lane] = CAUSE_ATOMIC_FAULT;
        continue;
      }
      rec.defer_mask |= 1u << lane;
      rec.defer = Defer::ATOMIC;
    }
  }

  // Stores and standalone atomics act in increasing lane order.
  for (int lane = 0; lane < kWarpSize; lane++) {
    if (!((group >> lane) & 1) || cause[lane] != 0) continue;
    if (is_store) {
      log_write(w.cta, rec.addr[lane], rec.source[lane], static_cast<int>(bytes));
      mem.write(rec.addr[lane], rec.source[lane], static_cast<int>(bytes));
    } else if (is_atomic && !config.lockstep) {
      const AtomicRequest& request = rec.atomic[lane];
      uint32_t old = mem.read32(request.addr);
      uint32_t thread = static_cast<uint32_t>(rec.warp) * 32u + static_cast<uint32_t>(lane);
      if (request.op == AMO_LR) {
        reservations_[thread] = request.addr;
        rec.value[lane] = old;
      } else if (request.op == AMO_SC) {
        auto it = reservations_.find(thread);
        bool success = it != reservations_.end() && it->second == request.addr;
        reservations_.erase(thread);
        if (success) {
          log_write(w.cta, request.addr, request.data, 4);
          mem.write32(request.addr, request.data);
          clear_reservations(request.addr, thread);
        }
        rec.value[lane] = success ? 0 : 1;
      } else {
        log_write(w.cta, request.addr, amo_apply(request.op, old, request.data), 4);
        mem.write32(request.addr, amo_apply(request.op, old, request.data));
        clear_reservations(request.addr, thread);
        rec.value[lane] = old;
      }
    }
    if (is_store) clear_reservations(rec.addr[lane] & ~3u, 0xFFFFFFFFu);
  }

  // TRAPPING LANES
  int best = -1;
  for (int lane = 0; lane < kWarpSize; lane++) {
    if (cause[lane] == 0) continue;
    if (best < 0 || cause_rank(cause[lane]) < cause_rank(cause[best])) best = lane;
  }
  if (best >= 0) {
    rec.trap_cause = cause[best];
    for (int lane = 0; lane < kWarpSize; lane++) {
      if (cause[lane] == rec.trap_cause) rec.trap_mask |= 1u << lane;
      if (cause[lane] != 0) rec.value_mask &= ~(1u << lane);
    }
  }
}

void Model::execute_shared(Warp& w, const Insn& insn, ExecRecord& rec) {
  Cta& cta = ctas[w.cta];
  const uint32_t group = rec.mask;
  const uint32_t bytes = insn.size;
  const uint32_t size = cta.launch.smem;
  rec.is_memory = true;
  std::array<uint8_t, kWarpSize> cause{};
  for (int lane = 0; lane < kWarpSize; lane++) {
    if (!((group >> lane) & 1)) continue;
    uint32_t addr = insn.op == Op::AMOS ? rec.addr[lane] : rec.addr[lane] + static_cast<uint32_t>(insn.imm);
    rec.addr[lane] = addr;
    if ((addr % bytes) != 0) {
      cause[lane] = insn.op == Op::LDS ? CAUSE_LOAD_MISALIGNED : CAUSE_STORE_MISALIGNED;
    } else if (static_cast<uint64_t>(addr) + bytes > size) {
      cause[lane] = CAUSE_SHARED_RANGE;
    }
  }
  for (int lane = 0; lane < kWarpSize; lane++)
    if (((group >> lane) & 1) && cause[lane] == 0) rec.shared_mask |= 1u << lane;
  rec.is_shared = true;
  if (config.shared_at_start) {
    // Values come when the checker performs the access in the core's order.
    if (insn.op != Op::STS && rec.shared_mask != 0) {
      rec.defer_mask |= rec.shared_mask;
      rec.defer = Defer::SHARED;
    }
  } else {
    uint32_t undefined = perform_shared(rec, rec.shared_mask);
    if (undefined != 0) {
      rec.defer_mask |= undefined;
      rec.defer = Defer::SMEM_UNDEFINED;
    }
  }
  int best = -1;
  for (int lane = 0; lane < kWarpSize; lane++) {
    if (cause[lane] == 0) continue;
    if (best < 0 || cause_rank(cause[lane]) < cause_rank(cause[best])) best = lane;
  }
  if (best >= 0) {
    rec.trap_cause = cause[best];
    for (int lane = 0; lane < kWarpSize; lane++) {
      if (cause[lane] == rec.trap_cause) rec.trap_mask |= 1u << lane;
      if (cause[lane] != 0) rec.value_mask &= ~(1u << lane);
    }
  }
}

uint32_t Model::perform_shared(ExecRecord& rec, uint32_t lanes) {
  Cta& cta = ctas[static_cast<size_t>(warps[static_cast<size_t>(rec.warp)].cta)];
  const Insn& insn = rec.insn;
  const uint32_t bytes = insn.size;
  uint32_t undefined = 0;
  lanes &= rec.shared_mask;
  for (int lane = 0; lane < kWarpSize; lane++) {
    if (!((lanes >> lane) & 1)) continue;
    uint32_t addr = rec.addr[lane];
    if (insn.op == Op::LDS) {
      uint32_t value = 0;
      bool written = true;
      for (uint32_t i = 0; i < bytes; i++) {
        value |= static_cast<uint32_t>(cta.smem[addr + i]) << (8 * i);
        written = written && cta.smem_written[addr + i];
      }
      rec.value[lane] = insn.sign_ext ? sign_extend(value, static_cast<int>(bytes)) : value;
      if (!written) undefined |= 1u << lane;
    } else if (insn.op == Op::STS) {
      for (uint32_t i = 0; i < bytes; i++) {
        cta.smem[addr + i] = static_cast<uint8_t>(rec.source[lane] >> (8 * i));
        cta.smem_written[addr + i] = 1;
      }
    } else {
      uint32_t old = 0;
      for (uint32_t i = 0; i < 4; i++) old |= static_cast<uint32_t>(cta.smem[addr + i]) << (8 * i);
      uint32_t value = amo_apply(insn.amo, old, rec.source[lane]);
      for (uint32_t i = 0; i < 4; i++) {
        cta.smem[addr + i] = static_cast<uint8_t>(value >> (8 * i));
        cta.smem_written[addr + i] = 1;
      }
      rec.value[lane] = old;
    }
  }
  return undefined;
}

void Model::execute_fp(Warp& w, const Insn& insn, ExecRecord& rec) {
  const uint32_t group = rec.mask;
  int rm = insn.rm == 7 ? ((w.fcsr >> 5) & 7) : insn.rm;
  for (int lane = 0; lane < kWarpSize; lane++) {
    if (!((group >> lane) & 1)) continue;
    uint32_t a = rec.addr[lane];
    uint32_t b = rec.source[lane];
    uint32_t c = rec.third[lane];
    FpResult r{0, 0};
    switch (insn.op) {
      case Op::FADD: r = fp_add(a, b, rm); break;
      case Op::FSUB: r = fp_sub(a, b, rm); break;
      case Op::FMUL: r = fp_mul(a, b, rm); break;
      case Op::FDIV: r = fp_div(a, b, rm); break;
      case Op::FSQRT: r = fp_sqrt(a, rm); break;
      case Op::FMADD: r = fp_fma(a, b, c, false, false, rm); break;
      case Op::FMSUB: r = fp_fma(a, b, c, false, true, rm); break;
      case Op::FNMSUB: r = fp_fma(a, b, c, true, false, rm); break;
      case Op::FNMADD: r = fp_fma(a, b, c, true, true, rm); break;
      case Op::FSGNJ: r.value = (a & 0x7FFFFFFFu) | (b & 0x80000000u); break;
      case Op::FSGNJN: r.value = (a & 0x7FFFFFFFu) | (~b & 0x80000000u); break;
      case Op::FSGNJX: r.value = a ^ (b & 0x80000000u); break;
      case Op::FMIN: r = fp_min(a, b); break;
      case Op::FMAX: r = fp_max(a, b); break;
      case Op::FCVT_W_S: r = fp_to_i32(a, rm); break;
      case Op::FCVT_WU_S: r = fp_to_u32(a, rm); break;
      case Op::FCVT_S_W: r = fp_from_i32(a, rm); break;
      case Op::FCVT_S_WU: r = fp_from_u32(a, rm); break;
      case Op::FMV_X_W: r.value = a; break;
      case Op::FMV_W_X: r.value = a; break;
      case Op::FEQ: r = fp_eq(a, b); break;
      case Op::FLT: r = fp_lt(a, b); break;
      case Op::FLE: r = fp_le(a, b); break;
      case Op::FCLASS: r.value = fp_class(a); break;
      case Op::PACKED: r = fp_packed(insn.packed, insn.bf16 ? kBf16 : kFp16, rm, a, b, c, insn.rs2); break;
      case Op::SFU:
        r.value = sfu_reference(insn.sfu, a);
        rec.source[lane] = a;
        rec.defer_mask |= 1u << lane;
        rec.defer = Defer::SFU_APPROX;
        break;
      default: break;
    }
    rec.value[lane] = r.value;
    rec.fflags |= r.flags;
  }
}

// A matrix instruction runs only in a group of all 32 threads. Any other group traps when the
// instruction retires, and writes no register and no flag.
void Model::execute_mma(Warp& w, const Insn& insn, ExecRecord& rec, const std::array<uint32_t, kWarpSize>& a,
                        const std::array<uint32_t, kWarpSize>& b, const std::array<uint32_t, kWarpSize>& c) {
  if (rec.mask != 0xFFFFFFFFu) {
    rec.trap_mask = rec.mask;
    rec.trap_cause = CAUSE_ILLEGAL_INSN;
    return;
  }
  int rm = insn.rm == 7 ? ((w.fcsr >> 5) & 7) : insn.rm;
  std::array<uint32_t, kWarpSize> d{};
  uint8_t flags = 0;
  mma_tile(insn.bf16 ? kBf16 : kFp16, insn.upper_half, rm, a, b, c, d, flags);
  for (int lane = 0; lane < kWarpSize; lane++) rec.value[lane] = d[lane];
  rec.fflags |= flags;
}

// STANDALONE RUN
bool Model::run_standalone(uint64_t max_steps, std::string& error) {
  uint64_t steps = 0;
  bool progress = true;
  while (progress) {
    progress = false;
    for (size_t index = 0; index < warps.size(); index++) {
      int warp = static_cast<int>(index);
      uint32_t pc;
      uint32_t mask;
      if (!current_group(warp, pc, mask)) continue;
      uint32_t trap_mask;
      if (issue_trap(warp, trap_mask) != CAUSE_NONE) {
        raise_issue_trap(warp);
        progress = true;
        continue;
      }
      step(warp);
      progress = true;
      if (++steps > max_steps) {
        error = "standalone run exceeded its step limit";
        return false;
      }
    }
  }
  // A warp left waiting on one that trapped ends with the abort of its CTA.
  for (Cta& cta : ctas)
    if (cta.trapped) abort_cta(static_cast<int>(&cta - ctas.data()));
  for (const Warp& w : warps) {
    if (!w.finished && !w.stopped) {
      error = "standalone run deadlocked: a warp has no group to run";
      return false;
    }
  }
  return true;
}

// SFU
namespace {

double bits_to_double(uint32_t bits) {
  float value;
  std::memcpy(&value, &bits, 4);
  return static_cast<double>(value);
}

uint32_t double_to_bits(double value) {
  float narrow = static_cast<float>(value);
  uint32_t bits;
  std::memcpy(&bits, &narrow, 4);
  if (fp_is_nan(bits)) bits = kCanonicalNan;
  return bits;
}

// Results fixed by the specification for special inputs; false when the input is ordinary.
bool sfu_special(int func, uint32_t input, uint32_t& result) {
  bool sign = (input >> 31) != 0;
  bool nan = fp_is_nan(input);
  bool inf = (input & 0x7FFFFFFFu) == 0x7F800000u;
  bool zero = (input & 0x7FFFFFFFu) == 0;
  const uint32_t pos_inf = 0x7F800000u;
  const uint32_t neg_inf = 0xFF800000u;
  if (nan) {
    result = kCanonicalNan;
    return true;
  }
  switch (func) {
    case SFU_RCP:
      if (zero) result = sign ? neg_inf : pos_inf;
      else if (inf) result = sign ? 0x80000000u : 0u;
      else return false;
      return true;
    case SFU_RSQRT:
      if (zero) result = sign ? neg_inf : pos_inf;
      else if (sign) result = kCanonicalNan;
      else if (inf) result = 0;
      else return false;
      return true;
    case SFU_EXP2:
      if (inf) result = sign ? 0u : pos_inf;
      else return false;
      return true;
    case SFU_LOG2:
      if (zero) result = neg_inf;
      else if (sign) result = kCanonicalNan;
      else if (inf) result = pos_inf;
      else return false;
      return true;
    default:
      if (inf) {
        result = kCanonicalNan;
        return true;
      }
      return false;
  }
}

double sfu_exact(int func, double x) {
  switch (func) {
    case SFU_RCP: return 1.0 / x;
    case SFU_RSQRT: return 1.0 / std::sqrt(x);
    case SFU_EXP2: return std::exp2(x);
    case SFU_LOG2: return std::log2(x);
    case SFU_SIN: return std::sin(x);
    default: return std::cos(x);
  }
}

}  // namespace

uint32_t sfu_reference(int func, uint32_t input) {
  uint32_t special;
  if (sfu_special(func, input, special)) return special;
  return double_to_bits(sfu_exact(func, bits_to_double(input)));
}

bool sfu_within_bounds(int func, uint32_t input, uint32_t result, std::string& why) {
  uint32_t special;
  char text[160];
  if (sfu_special(func, input, special)) {
    if (result == special) return true;
    std::snprintf(text, sizeof(text), "special input %08x gives %08x, expected %08x", input, result, special);
    why = text;
    return false;
  }
  double x = bits_to_double(input);
  double exact = sfu_exact(func, x);
  double got = bits_to_double(result);
  if (fp_is_nan(result)) {
    why = "NaN for an ordinary input";
    return false;
  }
  if (func == SFU_SIN || func == SFU_COS) {
    double error = std::fabs(got - exact);
    double bound = std::ldexp(1.0, -22);
    if (std::fabs(x) <= 3.14159265358979323846) {
      if (error <= bound) return true;
      std::snprintf(text, sizeof(text), "input %08x error %.3g above 2^-22", input, error);
    } else {
      if (std::fabs(got) <= 1.0) return true;
      std::snprintf(text, sizeof(text), "input %08x result %g outside [-1, 1]", input, got);
    }
    why = text;
    return false;
  }
  double max_finite = 3.4028234663852886e38;
  if (std::fabs(exact) > max_finite) {
    bool same_sign = (got < 0) == (exact < 0);
    if (same_sign && std::fabs(got) >= max_finite) return true;
    why = "overflowing result not at the top of the range";
    return false;
  }
  int exponent = exact == 0.0 ? -126 : std::ilogb(exact);
  if (exponent < -126) exponent = -126;
  double ulp = std::ldexp(1.0, exponent - 23);
  double ulps = std::fabs(got - exact) / ulp;
  double bound = (func == SFU_RCP || func == SFU_RSQRT) ? 1.0 : 2.0;
  if (ulps <= bound) return true;
  std::snprintf(text, sizeof(text), "input %08x result %08x is %.2f ulp from %.9g (bound %.0f)", input,
                result, ulps, exact, bound);
  why = text;
  return false;
}

}  // namespace sct
