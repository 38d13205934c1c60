#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <string>
#include <unordered_map>
#include <vector>

#include "sct_decode.h"
#include "sct_mem.h"

namespace sct {

constexpr int kWarpSize = 32;
constexpr int kNumCb = 16;

// Trap cause codes of the completion port
enum Cause : uint8_t {
  CAUSE_NONE = 0,
  CAUSE_ILLEGAL_INSN = 1,
  CAUSE_ILLEGAL_REG = 2,
  CAUSE_FETCH_MISALIGNED = 3,
  CAUSE_FETCH_FAULT = 4,
  CAUSE_LOAD_MISALIGNED = 5,
  CAUSE_STORE_MISALIGNED = 6,
  CAUSE_LOAD_FAULT = 7,
  CAUSE_STORE_FAULT = 8,
  CAUSE_ATOMIC_FAULT = 9,
  CAUSE_SHARED_RANGE = 10,
  CAUSE_ECALL = 11,
  CAUSE_EBREAK = 12,
  CAUSE_LAUNCH_INVALID = 13,
  CAUSE_LAUNCH_NO_FIT = 14,
};

enum DoneStatus : uint8_t { DONE_OK = 0, DONE_TRAP = 1, DONE_REJECT = 2 };

enum class ThreadState : uint8_t { UNLAUNCHED, GROUP, READY, BLOCKED_CB, BLOCKED_BAR, YIELDED, EXITED };

struct Launch {
  uint32_t pc = 0;
  uint32_t cta = 0;
  uint32_t threads = 0;
  uint32_t regs = 0;
  uint32_t smem = 0;
  uint32_t param = 0;
};

// Sizes of one build, from the interface specification.
struct BuildConfig {
  int partitions = 1;
  int warp_slots = 8;
  int granules_per_partition = 32;
  uint32_t smem_bytes = 16384;
  int cta_slots = 16;
};

struct AddrRange {
  uint32_t lo;
  uint32_t hi;  // exclusive
  uint32_t resp;
  bool overlaps(uint32_t addr, uint32_t bytes) const { return addr < hi && addr + bytes > lo; }
};

struct ModelConfig {
  BuildConfig build;
  uint32_t yield_limit = 64;
  std::vector<AddrRange> read_errors;   // beat-granular SLVERR/DECERR
  std::vector<AddrRange> write_errors;  // burst-granular
  std::vector<AddrRange> atomic_errors;
  std::vector<AddrRange> racy;          // global words whose loads may see other threads' timing
  bool lockstep = false;                // values of atomics, racy loads and SFU approximations come from the core
  bool run_past_traps = false;          // standalone: a warp runs on after a trap found at retirement
  bool shared_at_start = false;         // shared accesses wait for perform_shared instead of acting at issue
};

struct TrapInfo {
  int cta = -1;
  int warp_in_cta = 0;
  uint32_t mask = 0;
  uint32_t pc = 0;
  uint8_t cause = 0;
  bool at_issue = false;
};

// A global store byte, or a standalone atomic's, with the byte it replaced.
struct ByteWrite {
  int cta;
  uint8_t before;
  uint8_t value;
};

// How a destination lane's value is settled when the model cannot know it at issue.
enum class Defer : uint8_t { NONE, ATOMIC, RACY_LOAD, SFU_APPROX, SMEM_UNDEFINED, SHARED };

struct AtomicRequest {
  uint32_t id = 0;  // {warp slot, lane}
  uint8_t op = 0;
  uint32_t addr = 0;
  uint32_t data = 0;
};

// What one warp instruction did, as the checker needs it.
struct ExecRecord {
  int warp = -1;
  uint32_t pc = 0;
  uint32_t mask = 0;
  Insn insn;
  bool writes_rd = false;
  bool rd_fp = false;
  uint8_t rd = 0;
  std::array<uint32_t, kWarpSize> value{};
  uint32_t value_mask = 0;  // lanes with a result
  uint32_t defer_mask = 0;  // lanes among them settled later
  Defer defer = Defer::NONE;
  std::array<AtomicRequest, kWarpSize> atomic{};
  uint32_t atomic_mask = 0;  // lanes that send a request on the atomic port
  std::array<uint32_t, kWarpSize> addr{};
  std::array<uint32_t, kWarpSize> source{};  // rs2, or the SFU input
  std::array<uint32_t, kWarpSize> third{};   // rs3
  uint32_t trap_mask = 0;
  uint8_t trap_cause = 0;
  uint8_t fflags = 0;
  bool is_memory = false;
  bool is_global_store = false;
  bool is_shared = false;
  uint32_t shared_mask = 0;  // lanes that reach shared memory
};

struct ConvState {
  std::array<uint32_t, kWarpSize> pc{};
  std::array<ThreadState, kWarpSize> state{};
  std::array<uint8_t, kWarpSize> cb_of{};
  uint32_t group_mask = 0;
  uint32_t group_pc = 0;
  std::array<uint32_t, kNumCb> participation{};
  std::array<uint32_t, kNumCb> arrival{};
  uint32_t yield_count = 0;
  uint32_t bar_pending = 0;  // released at the CTA barrier, not yet seen by this warp

  uint32_t mask_of(ThreadState s) const {
    uint32_t mask = 0;
    for (int lane = 0; lane < kWarpSize; lane++)
      if (state[lane] == s) mask |= 1u << lane;
    return mask;
  }
};

struct Warp {
  int cta = -1;  // index in Model::ctas
  int warp_in_cta = 0;
  int slot = -1;  // core warp slot, -1 until bound
  uint32_t launch_mask = 0;
  std::array<std::array<uint32_t, kWarpSize>, 32> x{};  // [register][lane]
  std::array<std::array<uint32_t, kWarpSize>, 32> f{};
  uint32_t pending_x = 0;  // registers whose value is settled later
  uint32_t pending_f = 0;
  ConvState conv;
  bool has_alternative = false;
  ConvState alternative;  // outcome had the CTA-barrier release been seen before the last decision
  uint8_t fcsr = 0;
  bool stopped = false;  // precise or control trap, or its CTA aborted
  bool aborted = false;  // stopped by the abort of its CTA while it still ran
  bool finished = false;
  uint64_t retired = 0;
};

struct Cta {
  Launch launch;
  int sequence = 0;
  std::vector<int> warps;
  std::vector<uint8_t> smem;
  std::vector<uint8_t> smem_written;
  uint32_t bar_count = 0;
  uint32_t live = 0;
  bool trapped = false;
  std::vector<TrapInfo> traps;  // every trap the model computed, in the order it computed them
  bool finished = false;        // all threads exited
  bool rejected = false;
  uint8_t reject_cause = 0;
};

class Model {
 public:
  Model(Memory& memory, const ModelConfig& config);

  // Returns the CTA index; a rejected launch gets its cause set and runs nothing.
  int launch(const Launch& launch);
  static uint8_t launch_check(const Launch& launch, const BuildConfig& build);

  // Current group of a warp, settling a pending CTA-barrier release when the warp would wait.
  bool current_group(int warp, uint32_t& pc, uint32_t& mask);
  // Accept the alternative outcome of the last decision if it yields this group.
  bool take_alternative(int warp, uint32_t pc, uint32_t mask);
  // A trap that the next instruction raises before it issues, if any.
  uint8_t issue_trap(int warp, uint32_t& trap_mask);
  // Record the issue-time trap and stop the warp.
  void raise_issue_trap(int warp);

  ExecRecord step(int warp);

  // Settle a deferred destination lane with the value the core produced.
  void settle(int warp, bool fp, int reg, int lane, uint32_t value);
  void clear_pending(int warp, bool fp, int reg);
  // Apply a settled atomic's effect to the model memory (old value seen at the L2).
  void apply_atomic(uint8_t op, uint32_t addr, uint32_t data, uint32_t old, bool sc_success);

  // Performs lanes of a shared access held back by shared_at_start, in increasing lane order, and
  // returns the load lanes that read a byte never written.
  uint32_t perform_shared(ExecRecord& rec, uint32_t lanes);

  // Run every CTA to the end without a core, for the standalone runs.
  bool run_standalone(uint64_t max_steps, std::string& error);

  void abort_cta(int cta);

  // A final byte that differs from the model's may still come from a store of an aborted CTA.
  bool byte_allowed(uint32_t addr, uint8_t value) const;

  std::vector<Warp> warps;
  std::vector<Cta> ctas;
  Memory& mem;
  ModelConfig config;
  uint64_t limit_yields = 0;  // groups yielded at the yield limit, alternatives not counted
  std::vector<std::string> warnings;

 private:
  uint32_t read_reg(Warp& w, RegKind kind, int reg, int lane, bool& pending_read);
  void write_reg(Warp& w, bool fp, int reg, int lane, uint32_t value);
  void select(ConvState& conv);
  void settle_waiting(Warp& w);
  void resolve_control(Warp& w, const Insn& insn, uint32_t pc, uint32_t group,
                       const std::array<uint32_t, kWarpSize>& next, bool backward);
  void release_cta_barrier(Cta& cta);
  void check_cb_after_exit(ConvState& conv);
  void record_trap(Warp& w, uint32_t mask, uint32_t pc, uint8_t cause, bool at_issue);
  void log_write(int cta, uint32_t addr, uint32_t value, int bytes);
  void exit_threads(Warp& w, uint32_t mask);
  void execute_memory(Warp& w, const Insn& insn, ExecRecord& rec);
  void execute_shared(Warp& w, const Insn& insn, ExecRecord& rec);
  void execute_fp(Warp& w, const Insn& insn, ExecRecord& rec);
  void execute_mma(Warp& w, const Insn& insn, ExecRecord& rec, const std::array<uint32_t, kWarpSize>& a,
                   const std::array<uint32_t, kWarpSize>& b, const std::array<uint32_t, kWarpSize>& c);
  bool in_ranges(const std::vector<AddrRange>& ranges, uint32_t addr, uint32_t bytes) const;
  bool read_error(uint32_t addr, uint32_t bytes) const;
  void clear_reservations(uint32_t word, uint32_t except_thread);

  std::map<uint32_t, uint32_t> reservations_;  // standalone LR/SC, thread to word
  std::unordered_map<uint32_t, std::vector<ByteWrite>> writes_;  // byte address to every write, in order
};

// Approximations for the standalone runs and the error bounds that the core's SFU must meet.
uint32_t sfu_reference(int func, uint32_t input);
bool sfu_within_bounds(int func, uint32_t input, uint32_t result, std::string& why);

uint32_t amo_apply(uint8_t op, uint32_t old, uint32_t data);

}  // namespace sct
